// dnb_pack_tb_harness: the units of the packer and unpacker tests (dnb_flit_packer and
// dnb_flit_unpacker, with their bound checkers), connected back to back through the test bench
// interface: the packer's inputs and FDI transmit side, the unpacker's FDI receive side and
// outputs, zero-extended to the interface widths. It generates the 500 MHz clock.
// Parameters: CFG_SEL 0 Baseband-DFE, 1 RF-control.
module dnb_pack_tb_harness #(
    parameter int CFG_SEL = 0
) (
    // Test bench signals
    dnb_pack_tb_if tbif,
    // Reset of both units, synchronous, active low
    input logic    rst_n
);

  localparam
      dnb_pkg::cfg_t CFG = (CFG_SEL == 1) ? dnb_pkg::CFG_RF_CONTROL : dnb_pkg::CFG_BASEBAND_DFE;
  localparam int M = dnb_pkg::max_msg_units(CFG);
  localparam int S = dnb_pkg::fdi_units(CFG);
  localparam int CW = $clog2(M + 1);

  logic clk;

  // ---------------------------------------------------------------------------------------------
  // Unit interfaces and their connection to the test bench interface
  // ---------------------------------------------------------------------------------------------

  dnb_msg_if #(.CFG(CFG)) req_msg ();
  dnb_msg_if #(.CFG(CFG)) rsp_msg ();
  dnb_msg_if #(.CFG(CFG)) strm_msg ();
  dnb_msg_if #(.CFG(CFG)) cred_msg ();
  dnb_fdi_if #(.CFG(CFG)) fdi_tx ();
  dnb_fdi_if #(.CFG(CFG)) fdi_rx ();
  dnb_msg_rx_if #(.CFG(CFG)) req_rx ();
  dnb_msg_rx_if #(.CFG(CFG)) rsp_rx ();
  dnb_msg_rx_if #(.CFG(CFG)) strm_rx ();
  dnb_credit_if credit_rx ();

  assign tbif.clk           = clk;

  // Packer inputs
  assign req_msg.valid      = tbif.msg_valid[0];
  assign req_msg.data       = tbif.msg_data[0][M*64-1:0];
  assign req_msg.num_units  = tbif.msg_units[0][CW-1:0];
  assign tbif.msg_ready[0]  = req_msg.ready;
  assign rsp_msg.valid      = tbif.msg_valid[1];
  assign rsp_msg.data       = tbif.msg_data[1][M*64-1:0];
  assign rsp_msg.num_units  = tbif.msg_units[1][CW-1:0];
  assign tbif.msg_ready[1]  = rsp_msg.ready;
  assign strm_msg.valid     = tbif.msg_valid[2];
  assign strm_msg.data      = tbif.msg_data[2][M*64-1:0];
  assign strm_msg.num_units = tbif.msg_units[2][CW-1:0];
  assign tbif.msg_ready[2]  = strm_msg.ready;
  assign cred_msg.valid     = tbif.msg_valid[3];
  assign cred_msg.data      = tbif.msg_data[3][M*64-1:0];
  assign cred_msg.num_units = tbif.msg_units[3][CW-1:0];
  assign tbif.msg_ready[3]  = cred_msg.ready;

  // FDI transmit side; its receive half is not used
  assign tbif.lp_valid      = fdi_tx.lp_valid;
  assign tbif.lp_proto_id   = fdi_tx.lp_proto_id;
  assign tbif.lp_stack_id   = fdi_tx.lp_stack_id;
  assign fdi_tx.pl_trdy     = tbif.pl_trdy;
  assign fdi_tx.pl_valid    = 1'b0;
  assign fdi_tx.pl_data     = '0;
  assign fdi_tx.pl_proto_id = 2'd0;
  assign fdi_tx.pl_stack_id = 1'b0;

  // FDI receive side; its transmit half is not used
  assign fdi_rx.pl_valid    = tbif.pl_valid;
  assign fdi_rx.pl_data     = tbif.pl_data[S*64-1:0];
  assign fdi_rx.pl_proto_id = tbif.pl_proto_id;
  assign fdi_rx.pl_stack_id = tbif.pl_stack_id;
  assign fdi_rx.lp_valid    = 1'b0;
  assign fdi_rx.lp_data     = '0;
  assign fdi_rx.lp_proto_id = 2'd0;
  assign fdi_rx.lp_stack_id = 1'b0;
  assign fdi_rx.pl_trdy     = 1'b0;

  // FDI transmit data and unpacker outputs, zero-extended to the test bench widths
  always_comb begin
    tbif.lp_data = '0;
    tbif.lp_data[S*64-1:0] = fdi_tx.lp_data;
    tbif.rx_data = '0;
    tbif.rx_units = '0;
    for (int s = 0; s < 2; s++) begin
      tbif.rx_valid[0][s] = req_rx.valid[s];
      tbif.rx_data[0][s][M*64-1:0] = req_rx.data[s];
      tbif.rx_units[0][s][CW-1:0] = req_rx.num_units[s];
      tbif.rx_valid[1][s] = rsp_rx.valid[s];
      tbif.rx_data[1][s][M*64-1:0] = rsp_rx.data[s];
      tbif.rx_units[1][s][CW-1:0] = rsp_rx.num_units[s];
      tbif.rx_valid[2][s] = strm_rx.valid[s];
      tbif.rx_data[2][s][M*64-1:0] = strm_rx.data[s];
      tbif.rx_units[2][s][CW-1:0] = strm_rx.num_units[s];
    end
  end
  assign tbif.cred_valid  = credit_rx.valid;
  assign tbif.cred_counts = credit_rx.credits;

  // ---------------------------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------------------------

  dnb_flit_packer #(
      .CFG(CFG)
  ) u_packer (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_msg         (req_msg),
      .rsp_msg         (rsp_msg),
      .strm_msg        (strm_msg),
      .cred_msg        (cred_msg),
      .fdi             (fdi_tx),
      .flit_fmt        (dnb_pkg::flit_fmt_e'(tbif.flit_fmt)),
      .fec             (tbif.fec),
      .link_up         (tbif.link_up),
      .stack_id        (tbif.stack_id),
      .class_weight    (tbif.class_weight),
      .partial_timeout (tbif.partial_timeout),
      .evt_flit_sent   (tbif.evt_flit_sent),
      .evt_partial_flit(tbif.evt_partial_flit)
  );

  dnb_flit_unpacker #(
      .CFG(CFG)
  ) u_unpacker (
      .clk               (clk),
      .rst_n             (rst_n),
      .fdi               (fdi_rx),
      .flit_fmt          (dnb_pkg::flit_fmt_e'(tbif.flit_fmt)),
      .fec               (tbif.fec),
      .link_up           (tbif.link_up),
      .stack_id          (tbif.stack_id),
      .narrow_log2       ('0),
      .req_rx            (req_rx),
      .rsp_rx            (rsp_rx),
      .strm_rx           (strm_rx),
      .credit_rx         (credit_rx),
      .evt_unsupported_id(tbif.evt_unsupported_id),
      .evt_msg_type_error(tbif.evt_msg_type_error)
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = !clk;
  end

endmodule
