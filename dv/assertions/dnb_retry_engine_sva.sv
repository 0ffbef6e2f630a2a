// dnb_retry_engine_sva: bound checker of dnb_retry_engine.
//
// Checks: the retry buffer is written only while an entry is free (never over an unacknowledged
//   flit: also per entry, against the sequence number each entry was last written with), only at
//   entry next_seq mod retry_flits, and never read and written in one cycle; retry_empty exactly
//   when nothing is outstanding (the properties that dv/formal/dnb_retry_tx_ctrl.sby proves); reads
//   happen only during a replay and return the flit numbered as requested; at most retry_flits
//   flits are outstanding; pl_trdy only while ACTIVE, not held, with a free entry and no replay;
//   the FDI transmit beat and the transmit flit hold until taken; payload flits are delivered with
//   strictly consecutive sequence numbers from 0 after link reset, and only while link_active; the
//   two escalation requests never coincide.
// Coverage (cg_format, cg_replay, cg_ack, cg_occupancy): format of each transmitted flit; replay
//   cause (nak, replay timer, return to ACTIVE) crossed with a running replay (a nak during a
//   replay); distance of each valid ack from the oldest outstanding flit; retry buffer occupancy
//   at each FDI intake. The replay causes, the
//   naks during a replay, the escalation requests and link_active are also recorded per die in
//   dnb_adapter_sva_pkg for the tests.
// Measurement: cycles from the decision on a flit carrying a nak (one cycle before the transmit
//   controller applies it) to tx_flit_valid of the first replayed flit, printed at the end as a
//   LATENCY line (replays restarted or stopped before their first flit are not counted).
// Attached to every dnb_retry_engine by the bind at the end of this file.
module dnb_retry_engine_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int FDI_W = CFG.fdi_bytes * 8,
    localparam int ADDR_W = $clog2(CFG.retry_flits)
) (
    input logic                                           clk,
    input logic                                           rst_n,
    // Link control
    input logic                                           link_active,
    input logic                                           tx_hold,
    input logic                                           link_reset,
    input logic                                           seq_fmt,
    // FDI
    input logic                                           lp_valid,
    input logic               [                FDI_W-1:0] lp_data,
    input logic                                           pl_trdy,
    input logic                                           pl_valid,
    // Transmit flit stream
    input logic                                           tx_flit_valid,
    input logic                                           tx_flit_ready,
    input logic               [dnb_retry_pkg::FLIT_W-1:0] tx_flit,
    input logic                                           tx_flit_replay_start,
    // Escalation
    input logic                                           escalate_retrain,
    input logic                                           escalate_linkerror,
    // Retry buffer port and transmit state
    input logic                                           buf_wr_en,
    input logic               [               ADDR_W-1:0] buf_wr_addr,
    input logic                                           retry_empty,
    input logic                                           buf_rd_en,
    input logic               [               ADDR_W-1:0] buf_rd_addr,
    input logic               [       dnb_pkg::SEQ_W-1:0] rd_entry_seq,
    input logic               [       dnb_pkg::SEQ_W-1:0] next_seq,
    input logic               [       dnb_pkg::SEQ_W-1:0] una,
    input logic               [       dnb_pkg::SEQ_W-1:0] rd_seq,
    input logic                                           replay,
    // Replay starts by cause and the acks applied (transmit controller)
    input logic                                           nak_replay,
    input logic                                           timer_replay,
    input logic                                           resume_replay,
    input logic                                           ack_ok,
    input logic               [       dnb_pkg::SEQ_W-1:0] ack_dist,
    input dnb_pkg::flit_fmt_e                             fmt,
    // Receiver: number of the flit delivered
    input logic               [       dnb_pkg::SEQ_W-1:0] rx_seq_num
);

  import dnb_pkg::*;

  localparam logic [SEQ_W-1:0] SEQ_DEPTH = SEQ_W'(CFG.retry_flits);

  logic [SEQ_W-1:0] out;
  logic [SEQ_W-1:0] deliver_expected_q;
  logic [SEQ_W-1:0] rd_seq_q;
  logic             rd_valid_q;

  assign out = next_seq - una;

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) out <= SEQ_DEPTH);

  // A write goes to entry next_seq mod retry_flits; it is free only while out < retry_flits.
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) buf_wr_en |-> (out < SEQ_DEPTH));

  a_write_addr :
  assert property (
      @(posedge clk) disable iff (!rst_n) buf_wr_en |-> (buf_wr_addr == next_seq[ADDR_W-1:0]));

  a_retry_empty :
  assert property (@(posedge clk) disable iff (!rst_n) retry_empty == (out == '0));

  // Per entry: the number of the flit it holds and whether it has been written since link reset.
  // The entry holds an unacknowledged flit while that number is inside [una, next_seq).
  logic [SEQ_W-1:0] entry_seq_q   [CFG.retry_flits];
  logic             entry_live_q  [CFG.retry_flits];
  logic [SEQ_W-1:0] wr_entry_seq;
  logic             wr_entry_live;

  always_ff @(posedge clk) begin
    for (int i = 0; i < CFG.retry_flits; i++) begin
      if (!rst_n || link_reset) begin
        entry_live_q[i] <= 1'b0;
      end else if (buf_wr_en && (buf_wr_addr == ADDR_W'(unsigned'(i)))) begin
        entry_live_q[i] <= 1'b1;
        entry_seq_q[i]  <= next_seq;
      end
    end
  end

  always_comb begin
    wr_entry_seq  = entry_seq_q[buf_wr_addr];
    wr_entry_live = entry_live_q[buf_wr_addr] && ((wr_entry_seq - una) < out);
  end

  a_no_overwrite_entry :
  assert property (@(posedge clk) disable iff (!rst_n) buf_wr_en |-> !wr_entry_live);

  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(buf_wr_en && buf_rd_en));

  a_read_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rd_en |-> replay);

  a_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rd_en |-> ((rd_seq - una) < out));

  // The entry read back carries the sequence number that was asked for.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= buf_rd_en;
    end
    if (buf_rd_en) begin
      rd_seq_q <= rd_seq;
    end
  end

  a_read_entry_seq :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_q |-> (rd_entry_seq == rd_seq_q));

  a_read_addr :
  assert property (
      @(posedge clk) disable iff (!rst_n) buf_rd_en |-> (buf_rd_addr == rd_seq[ADDR_W-1:0]));

  // FDI transmit: pl_trdy only when a beat may be taken.
  a_trdy_allowed :
  assert property (
      @(posedge clk) disable iff (!rst_n) pl_trdy |->
          (link_active && !tx_hold && !link_reset && !replay && (!seq_fmt || (out < SEQ_DEPTH))));

  // The protocol layer holds its beat until taken (valid/ready rule of the FDI).
  a_fdi_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) (lp_valid && !pl_trdy) |=>
                   (lp_valid && $stable(
      lp_data
  )));

  // The transmit flit holds until taken, unless link_active falls and drops the pipeline.
  a_tx_flit_held :
  assert property (@(posedge clk) disable
                   iff (!rst_n || link_reset) (tx_flit_valid && !tx_flit_ready && link_active) |=>
                   (!link_active || (tx_flit_valid && $stable(
      tx_flit
  ))));

  a_no_delivery_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) pl_valid |-> (link_active && !link_reset));

  // Delivered payload flits are numbered 0, 1, 2, ... from link reset.
  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      deliver_expected_q <= '0;
    end else if (pl_valid && seq_fmt) begin
      deliver_expected_q <= deliver_expected_q + 1'b1;
    end
  end

  a_delivery_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) (pl_valid && seq_fmt) |->
                   (rx_seq_num == deliver_expected_q));

  a_escalation_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(escalate_retrain && escalate_linkerror));

  // -------------------------------------------------------------------------------------------
  // Coverage and the per-die record of replay starts
  // -------------------------------------------------------------------------------------------

  localparam logic [1:0] CAUSE_NAK = 2'd0;
  localparam logic [1:0] CAUSE_TIMER = 2'd1;
  localparam logic [1:0] CAUSE_RESUME = 2'd2;
  localparam logic [SEQ_W-1:0] DIST_QUARTER = SEQ_W'(CFG.retry_flits / 4);

  int die_idx;
  logic [1:0] cause;
  logic [SEQ_W-1:0] ack_dist_s;
  logic [SEQ_W-1:0] out_s;
  flit_fmt_e fmt_s;

  covergroup cg_format;
    cp_fmt: coverpoint fmt_s {bins raw = {FMT_RAW}; bins f68 = {FMT_F68}; bins f256 = {FMT_F256};}
  endgroup

  covergroup cg_replay;
    cp_cause: coverpoint cause {
      bins nak = {CAUSE_NAK}; bins timer = {CAUSE_TIMER}; bins resume = {CAUSE_RESUME};
    }
    cp_running: coverpoint replay {bins idle = {1'b0}; bins running = {1'b1};}
    x_cause_running: cross cp_cause, cp_running;
  endgroup

  covergroup cg_ack;
    cp_dist: coverpoint ack_dist_s {
      bins repeat_ack = {0};
      bins one = {1};
      bins near = {[2 : DIST_QUARTER]};
      bins far = {[DIST_QUARTER + 1 : SEQ_DEPTH]};
    }
  endgroup

  covergroup cg_occupancy;
    cp_out: coverpoint out_s {
      bins empty = {0};
      bins low = {[1 : DIST_QUARTER]};
      bins high = {[DIST_QUARTER + 1 : SEQ_DEPTH - 1]};
      bins full = {SEQ_DEPTH};
    }
  endgroup

  // Nak to first replayed flit: the count starts when the nak is applied (decision + 1).
  logic   nak_wait_q;
  longint nak_wait_cycles_q;
  longint nak_lat_min = 0;
  longint nak_lat_max = 0;
  longint nak_lat_sum = 0;
  longint nak_lat_n = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1 || link_reset === 1'b1 || link_active !== 1'b1) begin
      nak_wait_q <= 1'b0;
    end else if (nak_replay === 1'b1) begin
      nak_wait_q        <= 1'b1;
      nak_wait_cycles_q <= 1;
    end else if (timer_replay === 1'b1 || resume_replay === 1'b1) begin
      nak_wait_q <= 1'b0;
    end else if (nak_wait_q) begin
      if (tx_flit_valid === 1'b1 && tx_flit_replay_start === 1'b1) begin
        longint lat;
        lat = nak_wait_cycles_q + 1;
        if (nak_lat_n == 0 || lat < nak_lat_min) nak_lat_min = lat;
        if (lat > nak_lat_max) nak_lat_max = lat;
        nak_lat_sum += lat;
        nak_lat_n++;
        nak_wait_q <= 1'b0;
      end else begin
        nak_wait_cycles_q <= nak_wait_cycles_q + 1;
      end
    end
  end

  final begin
    if (nak_lat_n > 0) begin
      $display("LATENCY nak decision to first replayed flit (%m): min %0d max %0d mean %0.1f %s",
               nak_lat_min, nak_lat_max, real'(nak_lat_sum) / real'(nak_lat_n),
               $sformatf("lclk cycles, %0d replays", nak_lat_n));
    end
  end

  cg_format cg_fmt = new();
  cg_replay cg_rep = new();
  cg_ack cg_ak = new();
  cg_occupancy cg_occ = new();

  // The die of this instance: die B when the path names u_die_b, else die A.
  initial begin
    string path;
    die_idx = 0;
    path = $sformatf("%m");
    for (int i = 0; i + 7 <= path.len(); i++) begin
      if (path.substr(i, i + 6) == "u_die_b") die_idx = 1;
    end
  end

  always @(posedge clk) begin
    dnb_adapter_sva_pkg::link_active[die_idx] = (rst_n === 1'b1) && (link_active === 1'b1);
    if (rst_n === 1'b1 && escalate_retrain === 1'b1) dnb_adapter_sva_pkg::escalations[die_idx][0]++;
    if (rst_n === 1'b1 && escalate_linkerror === 1'b1) begin
      dnb_adapter_sva_pkg::escalations[die_idx][1]++;
    end
    if (rst_n === 1'b1 && link_reset === 1'b0) begin
      if (tx_flit_valid && tx_flit_ready) begin
        fmt_s = fmt;
        cg_fmt.sample();
      end
      if (nak_replay || timer_replay || resume_replay) begin
        cause = nak_replay ? CAUSE_NAK : (timer_replay ? CAUSE_TIMER : CAUSE_RESUME);
        cg_rep.sample();
        dnb_adapter_sva_pkg::count_replay(die_idx, int'(cause), replay);
      end
      if (ack_ok) begin
        ack_dist_s = ack_dist;
        cg_ak.sample();
      end
      if (buf_wr_en) begin
        out_s = out;
        cg_occ.sample();
      end
    end
  end

endmodule

bind dnb_retry_engine dnb_retry_engine_sva #(
    .CFG(CFG)
) u_dnb_retry_engine_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .link_active         (link_active),
    .tx_hold             (tx_hold),
    .link_reset          (link_reset),
    .seq_fmt             (seq_fmt),
    .lp_valid            (fdi.lp_valid),
    .lp_data             (fdi.lp_data),
    .pl_trdy             (fdi.pl_trdy),
    .pl_valid            (fdi.pl_valid),
    .tx_flit_valid       (tx_flit_valid),
    .tx_flit_ready       (tx_flit_ready),
    .tx_flit             (tx_flit),
    .tx_flit_replay_start(tx_flit_replay_start),
    .escalate_retrain    (escalate_retrain),
    .escalate_linkerror  (escalate_linkerror),
    .buf_wr_en           (buf_wr_en),
    .buf_wr_addr         (buf_wr_addr),
    .retry_empty         (retry_empty),
    .buf_rd_en           (buf_rd_en),
    .buf_rd_addr         (buf_rd_addr),
    .rd_entry_seq        (rd_entry[ENTRY_W-1-:dnb_pkg::SEQ_W]),
    .next_seq            (u_tx_ctrl.next_seq_q),
    .una                 (u_tx_ctrl.una_q),
    .rd_seq              (u_tx_ctrl.rd_seq_q),
    .replay              (u_tx_ctrl.replay_q),
    .nak_replay          (u_tx_ctrl.nak_replay),
    .timer_replay        (u_tx_ctrl.timer_replay),
    .resume_replay       (u_tx_ctrl.resume_replay),
    .ack_ok              (u_tx_ctrl.ack_ok),
    .ack_dist            (u_tx_ctrl.ack_dist),
    .fmt                 (fmt),
    .rx_seq_num          (u_rx.seq_num)
);
