// dnb_tx_ax_intake: s_axi AW or AR acceptance, AXI rule check and AW/AR message build.
//
// Function: AxREADY is high when a tag is free, the crossing queue of the channel has space, the
//   side queue has space (writes: the W intake queue, which always has while a tag is free) and,
//   for a read that will be forwarded, the tracker reports enough unreserved reorder space
//   (rob_space_ok). At the handshake the tag is allocated and, when the link is usable and the
//   request passes the AXI rule checks, the AW/AR message (2 units) with the aclk epoch is written
//   into the crossing queue (for a read this write is also the reservation). Otherwise the request
//   is answered locally (tracker flags); a rule error also reports ERR_AXI_RULE. A stale piece
//   (planned by the width converter under an earlier epoch or ratio) is answered locally like a
//   request seen while the link is not usable.
// Latency: the message is written on the edge of the handshake.
// Handshakes: valid/ready. ax_ready of a read depends on ARLEN through rob_space_ok and on the
//   address, length, size and burst through the rule check, so the TX bridge feeds the read
//   instance from a register slice and s_axi ARREADY stays a function of registers. The queue
//   write is an enable of the handshake cycle and the queue's ready is a function of its
//   registers, so it never waits.
// Reset: no state; run holds AxREADY low while the domain is in reset.
module dnb_tx_ax_intake #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    parameter bit IS_READ = 1'b0
) (
    // Domain state
    input  logic                                                 run,
    input  logic                                                 send_ok,
    input  logic [                      dnb_tx_pkg::EPOCH_W-1:0] epoch,
    // AXI4 subordinate AW or AR channel
    input  logic                                                 ax_valid,
    input  logic                                                 ax_stale,
    output logic                                                 ax_ready,
    input  logic [                             CFG.axi_id_w-1:0] ax_id,
    input  logic [                           CFG.axi_addr_w-1:0] ax_addr,
    input  logic [                                          7:0] ax_len,
    input  logic [                                          2:0] ax_size,
    input  logic [                                          1:0] ax_burst,
    input  logic                                                 ax_lock,
    input  logic [                                          3:0] ax_cache,
    input  logic [                                          2:0] ax_prot,
    input  logic [                                          3:0] ax_qos,
    input  logic [                                          3:0] ax_region,
    input  logic [                           CFG.axi_user_w-1:0] ax_user,
    // Tag allocation
    input  logic                                                 tag_ready,
    input  logic [                     dnb_pkg::TAG_FIELD_W-1:0] tag,
    output logic                                                 alloc_valid,
    output logic                                                 alloc_local,
    output logic                                                 alloc_failed,
    // Side queue (writes: W intake queue; reads: tie high)
    input  logic                                                 side_ready,
    // Reorder space for this read is unreserved (reads; writes tie high)
    input  logic                                                 rob_space_ok,
    // Crossing queue of the channel
    input  logic                                                 fifo_ready,
    output logic                                                 fifo_valid,
    output logic [dnb_tx_pkg::entry_w(dnb_tx_pkg::AX_UNITS)-1:0] fifo_data,
    // AXI rule error report
    output logic                                                 rule_valid,
    output logic [                   dnb_tx_pkg::RULE_CTX_W-1:0] rule_context
);

  localparam logic [2:0] MAX_SIZE = dnb_tx_pkg::max_axi_size(CFG.axi_data_w);
  localparam int ID_W = CFG.axi_id_w;
  localparam int ADDR_W = CFG.axi_addr_w;
  localparam int USER_W = CFG.axi_user_w;

  dnb_tx_pkg::rule_result_t                       rule;
  dnb_pkg::ax_hdr_t                               hdr;
  logic                     [dnb_pkg::UNIT_W-1:0] addr_unit;
  logic                     [                7:0] id_field;
  logic                                           forward;
  logic                                           space_ok;
  logic                                           fire;

  // A forwarded read needs its reservation; a local answer or a write needs none.
  always_comb begin
    rule = dnb_tx_pkg::axi_rule_check(MAX_SIZE, ax_addr[11:0], ax_len, ax_size, ax_burst);
    forward = send_ok && !ax_stale && !rule.error;
    space_ok = !forward || rob_space_ok;
    id_field = '0;
    id_field[ID_W-1:0] = ax_id;
  end

  always_comb begin
    ax_ready     = run && tag_ready && fifo_ready && side_ready && space_ok;
    fire         = ax_valid && ax_ready;
    alloc_valid  = fire;
    alloc_local  = !forward;
    alloc_failed = (!send_ok || ax_stale) && !rule.error;
    fifo_valid   = fire && forward;
    rule_valid   = fire && rule.error;
    rule_context = dnb_tx_pkg::rule_context(rule.rule, !IS_READ, id_field);
  end

  always_comb begin
    hdr                   = '0;
    hdr.msg_type          = IS_READ ? dnb_pkg::MSG_AR : dnb_pkg::MSG_AW;
    hdr.tag               = tag;
    hdr.len               = ax_len;
    hdr.size              = ax_size;
    hdr.burst             = ax_burst;
    hdr.lock              = ax_lock;
    hdr.cache             = ax_cache;
    hdr.prot              = ax_prot;
    hdr.qos               = ax_qos;
    hdr.region            = ax_region;
    hdr.user[USER_W-1:0]  = ax_user;
    addr_unit             = '0;
    addr_unit[ADDR_W-1:0] = ax_addr;
    fifo_data             = {epoch, addr_unit, hdr};
  end

endmodule
