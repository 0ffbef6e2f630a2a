// dnb_retry_tx_ctrl_formal: SymbiYosys harness of the retry buffer's pointer logic in
// dnb_retry_tx_ctrl (proof, dv/formal/dnb_retry_tx_ctrl.sby).
//
// Function: drives the transmit controller's inputs freely: FDI beats, acks and naks with any
//   number, link_active, tx_hold, link_reset, the framer's slot and queue flags and the replay
//   timeout. The one environment rule is that of chapter "Die-to-die adapter": the flit format is
//   NONE during link_reset and fixed between link resets. The harness keeps its own sequence
//   space from the spec (next number written, oldest unacknowledged: an ack a moves it when
//   (a - (una - 1)) mod 256 <= outstanding) and proves: at most retry_flits flits outstanding; a
//   write only with a free entry, to entry next mod retry_flits; never a write and a read in one
//   cycle; a read only of an outstanding entry; retry_empty exactly when nothing is outstanding;
//   and the retry buffer invariant itself: a tracked entry (any address, fixed for the run) that
//   holds an unacknowledged flit is never written.
// Properties: immediate assertions, one expression each (the form Yosys's formal flow takes);
//   the same properties are concurrent SVA in dv/assertions/dnb_retry_engine_sva.sv.
module dnb_retry_tx_ctrl_formal #(
    parameter int unsigned CFG_SEL = 1,  // 1: RF-control, 0: Baseband-DFE
    localparam
        dnb_pkg::cfg_t CFG = (CFG_SEL == 1) ? dnb_pkg::CFG_RF_CONTROL : dnb_pkg::CFG_BASEBAND_DFE,
    localparam int ADDR_W = $clog2(CFG.retry_flits)
) (
    // Clock and reset
    input logic                            clk,
    input logic                            rst_n,
    // Free stimulus: link control
    input logic                            seq_fmt,
    input logic                            fmt_valid,
    input logic                            link_active,
    input logic                            tx_hold,
    input logic                            link_reset,
    // Free stimulus: FDI, acks, framer and timer
    input logic                            lp_valid,
    input logic                            ack_valid,
    input logic                            ack_nak,
    input logic [      dnb_pkg::SEQ_W-1:0] ack_seq,
    input logic                            read_slot_ok,
    input logic                            queue_busy_d,
    input logic [dnb_reg_pkg::TIMER_W-1:0] replay_timeout
);

  localparam int SEQ_W = dnb_pkg::SEQ_W;
  localparam int DEPTH = CFG.retry_flits;
  localparam logic [SEQ_W-1:0] SEQ_DEPTH = SEQ_W'(DEPTH);

  logic                                  pl_trdy;
  logic                                  fdi_take;
  logic                     [ SEQ_W-1:0] take_seq;
  logic                                  buf_wr_en;
  logic                     [ADDR_W-1:0] buf_wr_addr;
  logic                                  buf_rd_en;
  logic                     [ADDR_W-1:0] buf_rd_addr;
  logic                                  rd_first;
  logic                                  flush_queue;
  logic                                  seq_break;
  logic                                  nak_answer;
  logic                                  retry_empty;
  logic                                  tx_progress;
  logic                                  replay_counted;
  logic                                  evt_nak_rx;
  logic                                  evt_replay;
  dnb_reg_pkg::err_report_t              err_report;

  logic                                  init_q = 1'b1;
  logic                                  prev_link_reset_q;
  logic                                  prev_seq_fmt_q;
  logic                                  prev_fmt_valid_q;
  logic                     [ SEQ_W-1:0] next_m_q;
  logic                     [ SEQ_W-1:0] una_m_q;
  logic                     [ SEQ_W-1:0] out_m;
  logic                     [ SEQ_W-1:0] ack_dist_m;
  logic                                  ack_moves;
  logic                     [ADDR_W-1:0] track_addr_q;
  logic                                  live_q;
  logic                     [ SEQ_W-1:0] live_seq_q;
  logic                                  live_unacked;
  logic                     [ADDR_W-1:0] rd_offset;

  dnb_retry_tx_ctrl #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_fmt       (seq_fmt),
      .fmt_valid     (fmt_valid),
      .link_active   (link_active),
      .tx_hold       (tx_hold),
      .link_reset    (link_reset),
      .lp_valid      (lp_valid),
      .pl_trdy       (pl_trdy),
      .fdi_take      (fdi_take),
      .take_seq      (take_seq),
      .ack_valid     (ack_valid),
      .ack_nak       (ack_nak),
      .ack_seq       (ack_seq),
      .buf_wr_en     (buf_wr_en),
      .buf_wr_addr   (buf_wr_addr),
      .buf_rd_en     (buf_rd_en),
      .buf_rd_addr   (buf_rd_addr),
      .rd_first      (rd_first),
      .read_slot_ok  (read_slot_ok),
      .queue_busy_d  (queue_busy_d),
      .flush_queue   (flush_queue),
      .seq_break     (seq_break),
      .nak_answer    (nak_answer),
      .replay_timeout(replay_timeout),
      .retry_empty   (retry_empty),
      .tx_progress   (tx_progress),
      .replay_counted(replay_counted),
      .evt_nak_rx    (evt_nak_rx),
      .evt_replay    (evt_replay),
      .err_report    (err_report)
  );

  // The run starts in reset; the tracked address holds its initial value for the whole run.
  always_ff @(posedge clk) begin
    init_q       <= 1'b0;
    track_addr_q <= track_addr_q;
    if (!rst_n) begin
      prev_link_reset_q <= 1'b1;
    end else begin
      prev_link_reset_q <= link_reset;
    end
    prev_seq_fmt_q   <= seq_fmt;
    prev_fmt_valid_q <= fmt_valid;
  end

  // Format: NONE during link_reset, fixed between link resets; F256 and F68 are valid formats.
  always_comb begin
    if (init_q) assume (!rst_n);
    if (link_reset) assume (!seq_fmt && !fmt_valid);
    assume (!seq_fmt || fmt_valid);
    if (!link_reset && !prev_link_reset_q) begin
      assume ((seq_fmt == prev_seq_fmt_q) && (fmt_valid == prev_fmt_valid_q));
    end
  end

  // Sequence space of the spec: a valid ack moves the oldest unacknowledged number.
  assign out_m      = next_m_q - una_m_q;
  assign ack_dist_m = ack_seq - una_m_q + 1'b1;
  assign ack_moves  = ack_valid && seq_fmt && (ack_dist_m <= out_m) && (ack_dist_m != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      next_m_q <= '0;
      una_m_q  <= '0;
      live_q   <= 1'b0;
    end else begin
      next_m_q <= next_m_q + SEQ_W'(buf_wr_en);
      if (ack_moves) una_m_q <= ack_seq + 1'b1;
      if (buf_wr_en && (buf_wr_addr == track_addr_q)) begin
        live_q     <= 1'b1;
        live_seq_q <= next_m_q;
      end
    end
  end

  assign live_unacked = live_q && ((live_seq_q - una_m_q) < out_m);
  assign rd_offset    = buf_rd_addr - una_m_q[ADDR_W-1:0];

  always_comb begin
    if (rst_n) begin
      a_out_bound : assert (out_m <= SEQ_DEPTH);
      a_write_free : assert (!buf_wr_en || (out_m < SEQ_DEPTH));
      a_write_addr : assert (!buf_wr_en || (buf_wr_addr == next_m_q[ADDR_W-1:0]));
      a_no_overwrite : assert (!(buf_wr_en && (buf_wr_addr == track_addr_q) && live_unacked));
      a_one_access : assert (!(buf_wr_en && buf_rd_en));
      a_read_outstanding : assert (!buf_rd_en || (SEQ_W'(rd_offset) < out_m));
      a_retry_empty : assert (retry_empty == (out_m == '0));
      // Strengthening so that k-induction closes: the design's pointers equal the model's, the
      // tracked flit is numbered for its entry and is one of the last retry_flits written, a
      // registered pl_trdy always had room and never coincides with a replay, and a running
      // replay's read pointer is inside the window.
      l_next : assert (u_dut.next_seq_q == next_m_q);
      l_una : assert (u_dut.una_q == una_m_q);
      l_live_entry : assert (!live_q || (live_seq_q[ADDR_W-1:0] == track_addr_q));
      l_live_recent : assert (!live_q || ((next_m_q - live_seq_q - 1'b1) < SEQ_DEPTH));
      l_trdy_room : assert (!u_dut.pl_trdy_q || !seq_fmt || (out_m < SEQ_DEPTH));
      l_trdy_no_replay : assert (!(u_dut.pl_trdy_q && u_dut.replay_q));
      l_replay_window : assert (!u_dut.replay_q || ((u_dut.rd_seq_q - una_m_q) < out_m));
    end
  end

endmodule
