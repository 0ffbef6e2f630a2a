// dnb_pack_tb_if: signals of the flit packer and unpacker test bench, at the widths of the
// largest shipped configuration (messages of up to 21 units, FDI beats of 32 units). The test top
// connects the units' own interfaces to the low bits and ties the rest to zero, so that the
// classes of the test bench are independent of the configuration.
// Timing: the classes drive inputs after the falling clock edge and sample everything shortly
// after, so a sampled valid and ready pair is the handshake of the next rising edge.
interface dnb_pack_tb_if;
  localparam int MAXU = dnb_pack_tb_defs_pkg::MAXU;
  localparam int FDIU = dnb_pack_tb_defs_pkg::FDIU;
  localparam int NCLS = 4;
  localparam int NRX = 3;
  localparam int SLOTS = 2;
  localparam int CNT_W = dnb_pack_tb_defs_pkg::CNT_W;

  logic                                                      clk;

  // Control of both units
  logic                                                      link_up;
  logic                                                      stack_id;
  logic [                     1:0]                           flit_fmt;
  logic                                                      fec;  // F256 with FEC
  logic [                     3:0][        7:0]              class_weight;
  logic [dnb_reg_pkg::TIMER_W-1:0]                           partial_timeout;

  // Packer inputs, index = class (REQ, RSP, STRM, CRED)
  logic [                NCLS-1:0]                           msg_valid;
  logic [                NCLS-1:0]                           msg_ready;
  logic [                NCLS-1:0][MAXU*64-1:0]              msg_data;
  logic [                NCLS-1:0][  CNT_W-1:0]              msg_units;

  // FDI transmit side (packer) and receive side (unpacker)
  logic                                                      lp_valid;
  logic [             FDIU*64-1:0]                           lp_data;
  logic [                     1:0]                           lp_proto_id;
  logic                                                      lp_stack_id;
  logic                                                      pl_trdy;
  logic                                                      pl_valid;
  logic [             FDIU*64-1:0]                           pl_data;
  logic [                     1:0]                           pl_proto_id;
  logic                                                      pl_stack_id;

  // Unpacker outputs, index = class (REQ, RSP, STRM)
  logic [                 NRX-1:0][  SLOTS-1:0]              rx_valid;
  logic [                 NRX-1:0][  SLOTS-1:0][MAXU*64-1:0] rx_data;
  logic [                 NRX-1:0][  SLOTS-1:0][  CNT_W-1:0] rx_units;
  logic                                                      cred_valid;
  logic [                    47:0]                           cred_counts;

  // Events
  logic                                                      evt_flit_sent;
  logic                                                      evt_partial_flit;
  logic                                                      evt_unsupported_id;
  logic                                                      evt_msg_type_error;
endinterface
