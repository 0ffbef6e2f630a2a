// dnb_retry_tx_ctrl: sequence space, ack processing and replay control of the retry transmitter.
//
// Function: keeps next_seq and una (oldest unacknowledged; out = next_seq - una flits are
//   outstanding), takes FDI beats into the retry buffer (entry next_seq mod retry_flits) while
//   out < retry_flits, and applies the acks and naks decoded by the receiver (TR3..TR5 of the
//   chapter "Die-to-die adapter"): a valid ack moves una, a valid nak moves una and starts a
//   go-back-N replay from it, restarting one that runs. The replay timer replays everything
//   outstanding after replay_timeout cycles without progress; a return to ACTIVE with flits
//   outstanding resumes with a replay from una. A valid nak with nothing to replay asks the framer
//   for a NOP with the next sequence number (nak_answer). Replays read the buffer one entry per
//   cycle while the framer has room; an ack that overtakes the read pointer moves it to una. New
//   beats are not taken during a replay or while the framer holds a replayed flit.
// Latency: an ack or nak event is applied in the cycle it arrives; the first replay read follows
//   one cycle after the replay start.
// Handshakes: FDI transmit (pl_trdy registered, gated by link_active and tx_hold); the buffer is
//   written only with pl_trdy high and read only during a replay, never both in one cycle.
module dnb_retry_tx_ctrl #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int ADDR_W = $clog2(CFG.retry_flits)
) (
    // Clock and reset
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Link control
    input  logic                                                seq_fmt,
    input  logic                                                fmt_valid,
    input  logic                                                link_active,
    input  logic                                                tx_hold,
    input  logic                                                link_reset,
    // FDI transmit handshake
    input  logic                                                lp_valid,
    output logic                                                pl_trdy,
    output logic                                                fdi_take,
    output logic                     [      dnb_pkg::SEQ_W-1:0] take_seq,
    // Acks and naks received in good flits (from the receiver)
    input  logic                                                ack_valid,
    input  logic                                                ack_nak,
    input  logic                     [      dnb_pkg::SEQ_W-1:0] ack_seq,
    // Retry buffer
    output logic                                                buf_wr_en,
    output logic                     [              ADDR_W-1:0] buf_wr_addr,
    output logic                                                buf_rd_en,
    output logic                     [              ADDR_W-1:0] buf_rd_addr,
    output logic                                                rd_first,
    // Transmit framer
    input  logic                                                read_slot_ok,
    input  logic                                                queue_busy_d,
    output logic                                                flush_queue,
    output logic                                                seq_break,
    output logic                                                nak_answer,
    // Timer
    input  logic                     [dnb_reg_pkg::TIMER_W-1:0] replay_timeout,
    // Status, escalation inputs, events and error report
    output logic                                                retry_empty,
    output logic                                                tx_progress,
    output logic                                                replay_counted,
    output logic                                                evt_nak_rx,
    output logic                                                evt_replay,
    output dnb_reg_pkg::err_report_t                            err_report
);

  import dnb_pkg::*;
  import dnb_reg_pkg::*;

  localparam int DEPTH = CFG.retry_flits;
  localparam logic [SEQ_W-1:0] SEQ_DEPTH = SEQ_W'(DEPTH);

  if (DEPTH < 4 || DEPTH > dnb_retry_pkg::SEQ_HALF ||
      (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error(
        "dnb_retry_tx_ctrl: retry_flits must be a power of 2 from 4 to %0d", dnb_retry_pkg::SEQ_HALF
    );
  end

  // Control state
  logic        [  SEQ_W-1:0] next_seq_q;
  logic        [  SEQ_W-1:0] una_q;
  logic                      replay_q;  // replay reads remain
  logic        [  SEQ_W-1:0] rd_seq_q;  // next flit to read
  logic                      rd_first_q;  // the next read is the first of a replay
  logic        [TIMER_W-1:0] timer_q;
  logic                      link_active_q;
  logic                      pl_trdy_q;
  logic                      reposition_q;  // the read pointer was repositioned last cycle
  logic                      break_q;  // explicit number needed after a jump or a resume
  logic                      evt_nak_rx_q;
  logic                      evt_replay_q;
  err_report_t               err_q;

  logic        [  SEQ_W-1:0] next_seq_d;
  logic        [  SEQ_W-1:0] una_d;
  logic                      replay_d;
  logic        [  SEQ_W-1:0] rd_seq_d;
  logic                      rd_first_d;
  logic        [TIMER_W-1:0] timer_d;
  logic                      pl_trdy_d;
  err_report_t               err_d;

  // Ack window and replay starts
  logic        [  SEQ_W-1:0] out;
  logic        [  SEQ_W-1:0] out_d;
  logic        [  SEQ_W-1:0] ack_dist;
  logic                      ack_in_window;
  logic                      ack_ok;
  logic                      ack_bad;
  logic                      progress;
  logic                      nak_ok;
  logic        [  SEQ_W-1:0] una_ack;
  logic        [  SEQ_W-1:0] out_ack;
  logic                      resume;
  logic                      timer_expired;
  logic                      nak_replay;
  logic                      timer_replay;
  logic                      resume_replay;
  logic                      replay_start;
  logic                      jump;

  // -------------------------------------------------------------------------------------------
  // Acks and naks (TR3..TR5): a is valid when (a - (una - 1)) mod 256 <= out
  // -------------------------------------------------------------------------------------------

  assign out = next_seq_q - una_q;
  assign ack_dist = ack_seq - una_q + 1'b1;
  assign ack_in_window = ack_dist <= out;
  assign ack_ok = ack_valid && seq_fmt && ack_in_window;
  assign ack_bad = ack_valid && seq_fmt && !ack_in_window;
  assign progress = ack_ok && (ack_dist != '0);
  assign nak_ok = ack_ok && ack_nak;
  assign una_ack = progress ? ack_seq + 1'b1 : una_q;
  assign out_ack = next_seq_q - una_ack;

  // -------------------------------------------------------------------------------------------
  // Replay starts: nak, replay timer, return to ACTIVE; and the read pointer overtaken by an ack
  // -------------------------------------------------------------------------------------------

  assign resume = link_active && !link_active_q;
  assign timer_expired = link_active && (out != '0) && (timer_q >= replay_timeout);
  assign nak_replay = link_active && nak_ok && (out_ack != '0);
  assign timer_replay = timer_expired && !progress && !nak_replay;
  assign resume_replay = resume && seq_fmt && (out_ack != '0);
  assign replay_start = nak_replay || timer_replay || resume_replay;
  // A nak with nothing outstanding: the partner's receiver is in NAK_SENT after a flit error that
  // cost it no payload flit (a NOP, or a flit it already has). It learns that from a NOP with
  // next_seq (TF5), which the framer sends at once.
  assign nak_answer = link_active && nak_ok && (out_ack == '0) && !link_reset;

  // The read pointer is behind the new una when una moved further than the pointer is ahead.
  assign jump = replay_q && progress && !replay_start && ((rd_seq_q - una_q) < (una_ack - una_q));

  always_comb begin
    replay_d   = replay_q;
    rd_seq_d   = rd_seq_q;
    rd_first_d = rd_first_q;
    if (link_reset || !link_active) begin
      replay_d = 1'b0;
    end else if (replay_start || jump) begin
      rd_seq_d   = una_ack;
      rd_first_d = 1'b1;
      replay_d   = (una_ack != next_seq_q);
    end else if (buf_rd_en) begin
      rd_seq_d   = rd_seq_q + 1'b1;
      rd_first_d = 1'b0;
      replay_d   = (rd_seq_q + 1'b1 != next_seq_q);
    end
  end

  // No read in a cycle that repositions the pointer; the framer must have room for the result.
  assign buf_rd_en = (replay_q && link_active && !link_reset) &&
      (read_slot_ok && !replay_start && !jump);
  assign buf_rd_addr = rd_seq_q[ADDR_W-1:0];
  assign rd_first = rd_first_q;

  // The framer drops what it holds of the old order the cycle after the pointer is repositioned
  // (registered, so that the ack path does not reach the flit datapath; a flit that enters the
  // pipeline in between is harmless: an older one the receiver drops, or one it takes in order)
  // and, in F256 and F68, while the link stops. The next payload flit then needs an explicit
  // number (F68), as after link up. Raw beats are kept across a retrain.
  assign flush_queue = reposition_q || (!link_active && seq_fmt) || link_reset;
  assign seq_break = break_q || link_reset;

  // -------------------------------------------------------------------------------------------
  // FDI intake and sequence space
  // -------------------------------------------------------------------------------------------

  assign pl_trdy = pl_trdy_q && link_active && !tx_hold;
  assign fdi_take = lp_valid && pl_trdy;
  assign take_seq = next_seq_q;
  assign buf_wr_en = fdi_take && seq_fmt;
  assign buf_wr_addr = next_seq_q[ADDR_W-1:0];

  assign next_seq_d = link_reset ? '0 : next_seq_q + SEQ_W'(buf_wr_en);
  assign una_d = link_reset ? '0 : una_ack;
  assign out_d = next_seq_d - una_d;

  // A beat is taken only with a free entry, no replay pending and an empty framer queue, so new
  // flits never overtake replayed ones.
  // Nor in the cycle after a pointer jump, whose framer flush would drop the beat.
  assign pl_trdy_d = !link_reset && fmt_valid && link_active && !tx_hold && !replay_d && !jump &&
      !queue_busy_d && (!seq_fmt || (out_d < SEQ_DEPTH));

  // -------------------------------------------------------------------------------------------
  // Replay timer (TR7): runs while flits are outstanding, held outside ACTIVE
  // -------------------------------------------------------------------------------------------

  always_comb begin
    timer_d = timer_q;
    if (link_reset || progress || replay_start || (out_ack == '0)) begin
      timer_d = '0;
    end else if (link_active && (timer_q != '1)) begin
      timer_d = timer_q + 1'b1;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Error report: the lower code wins; the other error of the cycle counts in its further errors
  // -------------------------------------------------------------------------------------------

  always_comb begin
    err_d = '0;
    if (ack_bad) begin
      err_d.valid       = 1'b1;
      err_d.code        = ERR_ACK_INVALID;
      err_d.err_context = {16'h0, una_q, ack_seq};
      err_d.more        = ERR_MORE_W'(timer_replay);
    end else if (timer_replay) begin
      err_d.valid       = 1'b1;
      err_d.code        = ERR_REPLAY_TIMEOUT;
      err_d.err_context = {24'h0, una_q};
    end
  end

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq_q    <= '0;
      una_q         <= '0;
      replay_q      <= 1'b0;
      rd_seq_q      <= '0;
      rd_first_q    <= 1'b0;
      timer_q       <= '0;
      link_active_q <= 1'b0;
      pl_trdy_q     <= 1'b0;
      reposition_q  <= 1'b0;
      break_q       <= 1'b0;
      evt_nak_rx_q  <= 1'b0;
      evt_replay_q  <= 1'b0;
      err_q         <= '0;
    end else begin
      next_seq_q    <= next_seq_d;
      una_q         <= una_d;
      replay_q      <= replay_d;
      rd_seq_q      <= rd_seq_d;
      rd_first_q    <= rd_first_d;
      timer_q       <= timer_d;
      link_active_q <= link_active && !link_reset;
      pl_trdy_q     <= pl_trdy_d;
      reposition_q  <= (replay_start || jump) && !link_reset;
      break_q       <= (jump || resume) && !link_reset;
      evt_nak_rx_q  <= nak_ok;
      evt_replay_q  <= nak_replay || timer_replay;
      err_q         <= err_d;
    end
  end

  assign retry_empty    = (out == '0);
  assign tx_progress    = progress;
  assign replay_counted = nak_replay || timer_replay;
  assign evt_nak_rx     = evt_nak_rx_q;
  assign evt_replay     = evt_replay_q;
  assign err_report     = err_q;

endmodule
