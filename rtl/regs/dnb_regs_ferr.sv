// dnb_regs_ferr: first-error capture (FERR_STATUS, FERR_CODE, FERR_TIME_LO/HI, FERR_CONTEXT,
// FERR_STATE, FERR_MORE_COUNT).
//
// Function: the four error reports (index dnb_reg_pkg::err_src_e) and the coincidence flags (a
//   second report of the same group in that cycle, which the top level does not forward) are
//   registered. When VALID is 0 and a report is valid, the one of lowest source index is captured
//   with its source, the TIME counter and the link state of the same cycle, and VALID rises
//   (capture pulse toward IRQ_STATUS.FIRST_ERROR). A valid report stands for 1 + more errors, a
//   coincidence flag for one more. Every other error of the capture cycle and every error while
//   VALID is 1 sets MORE and adds to FERR_MORE_COUNT (saturating), so no error goes unnoticed.
//   The errors of a cycle are added in the next one. Writing 1 to VALID clears VALID, MORE and
//   the count and re-arms the capture; a report in that same cycle is captured and its errors
//   counted (the set wins). Writing 1 to MORE clears MORE and the count unless an error adds to
//   them in that cycle.
// Latency: a report of cycle n is captured at the end of cycle n + 1 (capture pulse high in
//   cycle n + 1); VALID and the FERR_* values show in cycle n + 2, MORE and FERR_MORE_COUNT in
//   cycle n + 3.
// Handshakes: none.
module dnb_regs_ferr (
    // lclk domain
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    // Error reports of the units (not registered)
    input  dnb_reg_pkg::err_reports_t                                        err_reports,
    input  dnb_reg_pkg::err_src_mask_t                                       err_coincident,
    // Link state and time, registered once like the reports here
    input  logic                       [dnb_reg_pkg::LTSM_STATE_FIELD_W-1:0] ltsm_state,
    input  dnb_pkg::lsm_state_e                                              lsm_state,
    input  dnb_pkg::rate_e                                                   rate,
    input  dnb_pkg::flit_fmt_e                                               format,
    input  logic                                                             link_up,
    input  logic                       [       dnb_reg_pkg::TIMESTAMP_W-1:0] time_now,
    // Write bus (register select and the bits of FERR_STATUS)
    input  dnb_regs_pkg::wr_sel_t                                            wr_sel,
    input  logic                       [    dnb_regs_pkg::FERR_STATUS_W-1:0] wr_data,
    input  logic                       [    dnb_regs_pkg::FERR_STATUS_W-1:0] wr_mask,
    // Capture pulse (IRQ_STATUS.FIRST_ERROR)
    output logic                                                             capture,
    // Read values
    output dnb_regs_pkg::word_t                                              rd_status,
    output dnb_regs_pkg::word_t                                              rd_code,
    output dnb_regs_pkg::word_t                                              rd_time_lo,
    output dnb_regs_pkg::word_t                                              rd_time_hi,
    output dnb_regs_pkg::word_t                                              rd_context,
    output dnb_regs_pkg::word_t                                              rd_state,
    output dnb_regs_pkg::word_t                                              rd_more_count
);

  import dnb_regs_pkg::*;
  import dnb_reg_pkg::FERR_MORE_COUNT_W;

  localparam int NS = dnb_reg_pkg::NUM_ERR_SRC;

  // ---------------------------------------------------------------------------------------------
  // Registered reports
  // ---------------------------------------------------------------------------------------------

  logic                      [NS-1:0] rep_valid_q;
  logic                      [NS-1:0] rep_extra_q;
  dnb_reg_pkg::err_reports_t          rep_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rep_valid_q <= '0;
      rep_extra_q <= '0;
    end else begin
      for (int s = 0; s < NS; s++) begin
        rep_valid_q[s] <= err_reports[s].valid;
        rep_extra_q[s] <= err_reports[s].valid && err_coincident[s];
      end
    end
  end

  // Datapath register: code and context of every report, sampled each cycle.
  always_ff @(posedge clk) begin
    rep_q <= err_reports;
  end

  // ---------------------------------------------------------------------------------------------
  // Selection and capture
  // ---------------------------------------------------------------------------------------------

  logic                                                   any_report;
  dnb_reg_pkg::err_src_e                                  pick_src;
  logic                  [   dnb_reg_pkg::ERR_CODE_W-1:0] pick_code;
  logic                  [dnb_reg_pkg::ERR_CONTEXT_W-1:0] pick_context;
  logic                                                   valid_q;
  logic                                                   more_q;
  logic                                                   clear_valid;
  logic                                                   clear_more;
  logic                  [             FERR_STATUS_W-1:0] status_ones;

  always_comb begin
    pick_src = dnb_reg_pkg::ERR_SRC_ADAPTER;
    for (int s = NS - 1; s >= 0; s--) begin
      if (rep_valid_q[s]) begin
        pick_src = dnb_reg_pkg::err_src_e'(s);
      end
    end
  end

  assign any_report   = (rep_valid_q != '0);
  assign pick_code    = rep_q[pick_src].code;
  assign pick_context = rep_q[pick_src].err_context;
  assign status_ones  = wr_hit(wr_sel, dnb_reg_pkg::ADDR_FERR_STATUS) ? (wr_data & wr_mask) : '0;
  assign clear_valid  = status_ones[dnb_reg_pkg::FERR_STATUS_VALID_LSB];
  assign clear_more   = status_ones[dnb_reg_pkg::FERR_STATUS_MORE_LSB];
  assign capture      = any_report && (!valid_q || clear_valid);

  // Errors of the cycle beyond the captured one: all of them while VALID stays, all but one in
  // a capture cycle (with VALID 0 and no capture there is no report). Each source gives its
  // report, its coincidence flag and the report's further errors; the further errors are summed
  // in a tree of two levels, the reports and flags counted beside it, the captured one taken off
  // that small count. The sum is registered (more_add_q) and added to the count in the next
  // cycle, where a clear drops it with the count: those errors came before the write.
  localparam int MORE_W = dnb_reg_pkg::ERR_MORE_W;
  localparam int NUM_W = MORE_W + 3;  // four sources of 1 + 1 + 255 errors: at most 1,028
  localparam int FLAG_W = $clog2(2 * NS + 1);
  localparam logic [FERR_MORE_COUNT_W-1:0] MORE_MAX = '1;

  if (NS != 4) begin : g_bad_sources
    $error("dnb_regs_ferr: the sum of further errors is written for four sources");
  end
  if (NUM_W > FERR_MORE_COUNT_W) begin : g_bad_count_w
    $error("dnb_regs_ferr: the errors of one cycle must fit FERR_MORE_COUNT");
  end

  logic [               NS-1:0][MORE_W-1:0] rep_more;
  logic [             MORE_W:0]             more_pair0;
  logic [             MORE_W:0]             more_pair1;
  logic [           MORE_W+1:0]             more_all;
  logic [           FLAG_W-1:0]             num_flags;
  logic [           FLAG_W-1:0]             flags_more;
  logic [            NUM_W-1:0]             num_more;
  logic [            NUM_W-1:0]             more_add_q;
  logic [FERR_MORE_COUNT_W-1:0]             more_cnt_q;
  logic [  FERR_MORE_COUNT_W:0]             more_sum;

  always_comb begin
    num_flags = '0;
    for (int s = 0; s < NS; s++) begin
      rep_more[s] = rep_valid_q[s] ? rep_q[s].more : '0;
      num_flags   = num_flags + FLAG_W'(rep_valid_q[s]) + FLAG_W'(rep_extra_q[s]);
    end
    more_pair0 = {1'b0, rep_more[0]} + {1'b0, rep_more[1]};
    more_pair1 = {1'b0, rep_more[2]} + {1'b0, rep_more[3]};
    more_all   = {1'b0, more_pair0} + {1'b0, more_pair1};
    // A capture has at least one report in num_flags.
    flags_more = capture ? (num_flags - 1'b1) : num_flags;
    num_more   = NUM_W'(more_all) + NUM_W'(flags_more);
  end

  assign more_sum = {1'b0, more_cnt_q} + (FERR_MORE_COUNT_W + 1)'(more_add_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      more_q     <= 1'b0;
      more_add_q <= '0;
      more_cnt_q <= '0;
    end else begin
      valid_q    <= capture || (valid_q && !clear_valid);
      more_add_q <= num_more;
      if (clear_valid || clear_more) begin
        more_q     <= 1'b0;
        more_cnt_q <= '0;
      end else begin
        more_q     <= more_q || (more_add_q != '0);
        more_cnt_q <= more_sum[FERR_MORE_COUNT_W] ? MORE_MAX : more_sum[FERR_MORE_COUNT_W-1:0];
      end
    end
  end

  // Captured values (reset 0: the FERR_* registers read 0 before the first capture)
  logic                  [   dnb_reg_pkg::ERR_CODE_W-1:0] code_q;
  dnb_reg_pkg::err_src_e                                  src_q;
  logic                  [  dnb_reg_pkg::TIMESTAMP_W-1:0] time_q;
  logic                  [dnb_reg_pkg::ERR_CONTEXT_W-1:0] context_q;
  word_t                                                  state_q;
  word_t                                                  state_now;

  always_comb begin
    state_now = '0;
    state_now[dnb_reg_pkg::FERR_STATE_LTSM_STATE_LSB+:dnb_reg_pkg::FERR_STATE_LTSM_STATE_W] =
        ltsm_state;
    state_now[dnb_reg_pkg::FERR_STATE_LSM_STATE_LSB+:dnb_reg_pkg::FERR_STATE_LSM_STATE_W] =
        lsm_state;
    state_now[dnb_reg_pkg::FERR_STATE_RATE_LSB+:dnb_reg_pkg::FERR_STATE_RATE_W] = rate;
    state_now[dnb_reg_pkg::FERR_STATE_FORMAT_LSB+:dnb_reg_pkg::FERR_STATE_FORMAT_W] = format;
    state_now[dnb_reg_pkg::FERR_STATE_LINK_UP_LSB] = link_up;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_q    <= '0;
      src_q     <= dnb_reg_pkg::ERR_SRC_ADAPTER;
      time_q    <= '0;
      context_q <= '0;
      state_q   <= '0;
    end else if (capture) begin
      code_q    <= pick_code;
      src_q     <= pick_src;
      time_q    <= time_now;
      context_q <= pick_context;
      state_q   <= state_now;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read values
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    rd_status = '0;
    rd_status[dnb_reg_pkg::FERR_STATUS_VALID_LSB] = valid_q;
    rd_status[dnb_reg_pkg::FERR_STATUS_MORE_LSB] = more_q;
    rd_code = '0;
    rd_code[dnb_reg_pkg::FERR_CODE_CODE_LSB+:dnb_reg_pkg::FERR_CODE_CODE_W] = code_q;
    rd_code[dnb_reg_pkg::FERR_CODE_SOURCE_LSB+:dnb_reg_pkg::FERR_CODE_SOURCE_W] = src_q;
  end

  assign rd_time_lo = time_q[DATA_W-1:0];
  assign rd_time_hi = time_q[2*DATA_W-1:DATA_W];
  assign rd_context = context_q;
  assign rd_state   = state_q;

  always_comb begin
    rd_more_count = '0;
    rd_more_count[FERR_MORE_COUNT_W-1:0] = more_cnt_q;
  end

endmodule
