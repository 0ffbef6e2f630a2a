// dnb_phy_rx_margin: margin engine of the receive path (per-lane eye sweeps).
//
// Function: chapter "Logical PHY", "Margin engine". start (pulse) sweeps every lane of lane_mask
//   in module module_sel, one lane after another in increasing order; per lane the directions
//   left, right, down, up; per direction steps 1, 2, ... outward: set the lane's receiver offset
//   (afe_rx_phase_ofs or afe_rx_vref_ofs, the other axis 0), wait settle cycles, run one PRBS
//   compare of cmp_length cycles, read the lane's error counter. A step passes with at most
//   err_limit error words; a direction ends at its first failing step or its last step. The
//   results RAM (dnb_ram_1r1w, one per bank of 8 lanes) keeps per {lane, direction, step} the
//   error count and at step 0 the direction's summary (dnb_margin_pkg). In MARGIN_ACTIVE a lane
//   not in idle_lanes is skipped (summaries SKIPPED, refused). sweep_abort or reset returns every
//   offset to 0 at once.
//   under_margin marks the lane under margin; sum_valid pulses with each measured summary.
// Latency: per step settle + compare window + cmp_done + 6 cycles; per direction one settle more;
//   res_data and res_valid 3 cycles after res_rd (per-bank read register, RAM, output register).
// Handshakes: start (ignored while busy, which includes a compare still running after an
//   abort), sweep_abort, done, cmp_start, cmp_done and res_rd are one-cycle pulses; cmp_done
//   answers cmp_start; the counter on cmp_err_count (selected by cmp_sel_*) is read 2 cycles
//   after cmp_done and must hold until the next cmp_start (dnb_phy_rx_err_cnt).
module dnb_phy_rx_margin #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int OFS_W = dnb_margin_pkg::MARGIN_OFS_W,
    localparam int STEP_W = dnb_margin_pkg::MARGIN_STEP_W,
    localparam int CNT_W = dnb_margin_pkg::MARGIN_CNT_W,
    localparam int LEN_W = dnb_margin_pkg::MARGIN_LEN_W,
    localparam int SET_W = dnb_margin_pkg::MARGIN_SETTLE_W,
    localparam int MOD_W = dnb_phy_pkg::PHY_MODULE_IDX_W,
    localparam int LANE_W = (P > 1) ? $clog2(P) : 1,
    localparam int ADDR_W = LANE_W + 2 + STEP_W
) (
    // Clock and reset
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // Sweep control (register block or LTSM), sampled at start
    input  logic                                                 start,
    input  logic                                                 sweep_abort,
    input  dnb_margin_pkg::margin_mode_e                         mode,
    input  logic                         [     MOD_W-1:0]        module_sel,
    input  logic                         [         P-1:0]        lane_mask,
    input  logic                         [    STEP_W-1:0]        phase_steps,
    input  logic                         [    STEP_W-1:0]        vref_steps,
    input  logic                         [     CNT_W-1:0]        err_limit,
    input  logic                         [     LEN_W-1:0]        words,
    input  logic                         [     SET_W-1:0]        settle,
    // Lanes that carry no data (spares, lanes outside the width), per module, receive numbering
    input  logic                         [        NM-1:0][P-1:0] idle_lanes,
    // Sweep status
    output logic                                                 busy,
    output logic                                                 done,
    output logic                                                 aborted,
    output logic                                                 refused,
    output logic                         [    LANE_W-1:0]        cur_lane,
    // Lane under margin (one-hot while busy) and the summary of a measured direction (pulse
    // sum_valid with its margin, lane cur_lane of module cmp_sel_module)
    output logic                         [        NM-1:0][P-1:0] under_margin,
    output logic                                                 sum_valid,
    output logic                         [    STEP_W-1:0]        sum_margin,
    // Receiver offsets toward the AFE (chapter "Analog front-end ports"), signed steps
    output logic                         [NM*P*OFS_W-1:0]        afe_rx_phase_ofs,
    output logic                         [NM*P*OFS_W-1:0]        afe_rx_vref_ofs,
    // PRBS compare and the selected lane's error counter
    output logic                                                 cmp_start,
    output logic                         [     LEN_W-1:0]        cmp_length,
    output logic                         [     MOD_W-1:0]        cmp_sel_module,
    output logic                         [    LANE_W-1:0]        cmp_sel_lane,
    input  logic                                                 cmp_done,
    input  logic                         [     CNT_W-1:0]        cmp_err_count,
    // Results read port (register side)
    input  logic                                                 res_rd,
    input  logic                         [    LANE_W-1:0]        res_lane,
    input  dnb_margin_pkg::margin_dir_e                          res_dir,
    input  logic                         [    STEP_W-1:0]        res_step,
    output logic                                                 res_valid,
    output logic                         [     CNT_W-1:0]        res_data
);

  import dnb_margin_pkg::*;

  if (NM < 1 || NM > (1 << MOD_W)) begin : g_bad_nm
    $error("dnb_phy_rx_margin: module count out of range");
  end
  if (P < 2 || P > (1 << MARGIN_LANE_W)) begin : g_bad_p
    $error("dnb_phy_rx_margin: lane count out of range");
  end
  if (STEP_W + 1 > OFS_W) begin : g_bad_ofs
    $error("dnb_phy_rx_margin: offset too narrow for the signed step range");
  end

  // Results RAM banks: RES_BANK_LANES lanes each, as many as cover the P lanes.
  localparam int RES_BANK_LANES = 8;
  localparam int BANK_LANE_W = $clog2(RES_BANK_LANES);
  localparam int BANK_W = LANE_W - BANK_LANE_W;
  localparam int BADDR_W = ADDR_W - BANK_W;
  localparam int BANK_DEPTH = 1 << BADDR_W;
  localparam int NB = (P + RES_BANK_LANES - 1) / RES_BANK_LANES;

  // The bank index needs at least one lane bit above the lane within the bank.
  if (P <= RES_BANK_LANES) begin : g_bad_bank
    $error("dnb_phy_rx_margin: lane count must exceed the lanes of one results bank");
  end

  localparam int READ_WAIT = 2;  // cycles from cmp_done to the counter read
  localparam logic [1:0] READ_LAST = 2'(unsigned'(READ_WAIT - 1));
  localparam logic [SET_W-1:0] TIMER_ONE = SET_W'(1'b1);

  typedef enum logic [3:0] {
    MS_IDLE,
    MS_SCAN,    // look at the next lane of the mask
    MS_CHECK,   // lane selected: idle-lane check of ACTIVE
    MS_SET,     // drive the step's offset
    MS_SETTLE,  // front-end settle time
    MS_CMP,     // compare running
    MS_READ,    // counter read after cmp_done
    MS_JUDGE,   // record the count, pass or fail
    MS_NEXT,    // next step or end of direction
    MS_SUM,     // summary written, offsets back to 0
    MS_RETURN,  // settle at the trained point
    MS_SKIP,    // summaries of a refused lane
    MS_END
  } ms_state_e;

  ms_state_e                 state_q;
  ms_state_e                 state_d;
  margin_mode_e              mode_q;
  logic         [ MOD_W-1:0] mod_q;
  logic         [     P-1:0] left_q;  // lanes of the mask not yet visited, lane_q at bit 0
  logic         [LANE_W-1:0] lane_q;
  margin_dir_e               dir_q;
  logic         [STEP_W-1:0] step_q;
  logic         [STEP_W-1:0] margin_q;
  logic         [STEP_W-1:0] phase_max_q;
  logic         [STEP_W-1:0] vref_max_q;
  logic         [ CNT_W-1:0] limit_q;
  logic         [ LEN_W-1:0] words_q;
  logic         [ SET_W-1:0] settle_q;
  logic         [ SET_W-1:0] timer_q;
  logic         [       1:0] wait_q;
  logic         [ CNT_W-1:0] cnt_q;
  logic                      pass_q;
  logic                      idle_bit_q;
  logic                      cmp_start_q;
  logic                      cmp_out_q;  // a compare is outstanding (also after an sweep_abort)
  logic                      done_q;
  logic                      aborted_q;
  logic                      refused_q;
  logic         [STEP_W-1:0] dir_max;
  logic                      last_step;
  logic                      dir_last;

  assign dir_max   = dir_q[1] ? vref_max_q : phase_max_q;
  assign last_step = (step_q == dir_max);
  assign dir_last  = (dir_q == DIR_UP);

  // Sweep sequence
  always_comb begin
    state_d = state_q;
    case (state_q)
      MS_IDLE:   if (start && !cmp_out_q) state_d = MS_SCAN;
      MS_SCAN: begin
        if (left_q == '0) begin
          state_d = MS_END;
        end else if (left_q[0]) begin
          state_d = MS_CHECK;
        end
      end
      MS_CHECK:  state_d = (mode_q == MARGIN_ACTIVE && !idle_bit_q) ? MS_SKIP : MS_SET;
      MS_SET:    state_d = MS_SETTLE;
      MS_SETTLE: if (timer_q <= TIMER_ONE) state_d = MS_CMP;
      MS_CMP:    if (cmp_done && !cmp_start_q) state_d = MS_READ;
      MS_READ:   if (wait_q == READ_LAST) state_d = MS_JUDGE;
      MS_JUDGE:  state_d = MS_NEXT;
      MS_NEXT:   state_d = (pass_q && !last_step) ? MS_SET : MS_SUM;
      MS_SUM:    state_d = MS_RETURN;
      MS_RETURN: begin
        if (timer_q <= TIMER_ONE) state_d = dir_last ? MS_SCAN : MS_SET;
      end
      MS_SKIP:   if (dir_last) state_d = MS_SCAN;
      MS_END:    state_d = MS_IDLE;
      default:   state_d = MS_IDLE;
    endcase
    if (sweep_abort) state_d = MS_IDLE;
  end

  // Sweep configuration, sampled at start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q      <= MARGIN_TRAIN;
      mod_q       <= '0;
      phase_max_q <= STEP_W'(1);
      vref_max_q  <= STEP_W'(1);
      limit_q     <= '0;
      words_q     <= LEN_W'(1);
      settle_q    <= '0;
    end else if (state_q == MS_IDLE && start && !cmp_out_q) begin
      mode_q      <= mode;
      mod_q       <= module_sel;
      phase_max_q <= (phase_steps == '0) ? STEP_W'(1) : phase_steps;
      vref_max_q  <= (vref_steps == '0) ? STEP_W'(1) : vref_steps;
      limit_q     <= err_limit;
      words_q     <= (words == '0) ? LEN_W'(1) : words;
      settle_q    <= settle;
    end
  end

  // Lane, direction and step counters
  logic lane_adv;
  assign lane_adv = (state_q == MS_SCAN && left_q != '0 && !left_q[0]) ||
      (state_q == MS_RETURN && state_d == MS_SCAN) || (state_q == MS_SKIP && dir_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_q <= '0;
      lane_q <= '0;
      dir_q  <= DIR_LEFT;
      step_q <= STEP_W'(1);
    end else begin
      if (state_q == MS_IDLE && start && !cmp_out_q) begin
        left_q <= lane_mask;
        lane_q <= '0;
      end else if (lane_adv) begin
        left_q <= left_q >> 1;
        lane_q <= lane_q + 1'b1;
      end
      if (state_q == MS_CHECK) begin
        dir_q  <= DIR_LEFT;
        step_q <= STEP_W'(1);
      end else if (state_q == MS_NEXT && state_d == MS_SET) begin
        step_q <= step_q + 1'b1;
      end else if ((state_q == MS_RETURN && state_d == MS_SET) || state_q == MS_SKIP) begin
        dir_q  <= margin_dir_e'(2'(dir_q) + 2'd1);
        step_q <= STEP_W'(1);
      end
    end
  end

  // Idle-lane bit of the current lane (registered mux; read in MS_CHECK, a cycle after MS_SCAN)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_bit_q <= 1'b0;
    end else begin
      idle_bit_q <= 1'b0;
      for (int m = 0; m < NM; m++) begin
        for (int x = 0; x < P; x++) begin
          if (int'(mod_q) == m && int'(lane_q) == x) idle_bit_q <= idle_lanes[m][x];
        end
      end
    end
  end

  // Settle timer, compare request, counter read, judgement
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q     <= '0;
      wait_q      <= '0;
      cnt_q       <= '0;
      pass_q      <= 1'b0;
      margin_q    <= '0;
      cmp_start_q <= 1'b0;
      cmp_out_q   <= 1'b0;
    end else begin
      if (state_q == MS_SET || state_q == MS_SUM) begin
        timer_q <= settle_q;
      end else if (timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end
      cmp_start_q <= (state_q == MS_SETTLE) && (state_d == MS_CMP);
      // An aborted compare still ends with cmp_done; no new sweep starts before it, so a late
      // cmp_done can never be taken for the next sweep's compare.
      if (cmp_start_q) begin
        cmp_out_q <= 1'b1;
      end else if (cmp_done) begin
        cmp_out_q <= 1'b0;
      end
      if (state_q != MS_READ) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + 1'b1;
      end
      if (state_q == MS_READ && state_d == MS_JUDGE) begin
        cnt_q <= cmp_err_count;
      end
      if (state_q == MS_JUDGE) begin
        pass_q <= (cnt_q <= limit_q);
      end
      if (state_q == MS_CHECK || (state_q == MS_RETURN && state_d == MS_SET)) begin
        margin_q <= '0;
      end else if (state_q == MS_NEXT && pass_q) begin
        margin_q <= step_q;
      end
    end
  end

  // Receiver offsets: the lane under margin is selected one-hot at MS_CHECK; its offset is
  // loaded at MS_SET and cleared at MS_SUM, sweep_abort and the end.
  logic [   NM-1:0][P-1:0]            hot_q;
  logic [   NM-1:0][P-1:0][OFS_W-1:0] phase_q;
  logic [   NM-1:0][P-1:0][OFS_W-1:0] vref_q;
  logic [OFS_W-1:0]                   ofs_val;
  logic                               ofs_load;
  logic                               ofs_clear;

  assign ofs_val   = dir_q[0] ? OFS_W'(step_q) : (~OFS_W'(step_q) + OFS_W'(1'b1));
  assign ofs_load  = (state_q == MS_SET) && !sweep_abort;
  assign ofs_clear = sweep_abort || state_q == MS_SUM || state_q == MS_IDLE || state_q == MS_END;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hot_q   <= '0;
      phase_q <= '0;
      vref_q  <= '0;
    end else begin
      for (int m = 0; m < NM; m++) begin
        for (int x = 0; x < P; x++) begin
          if (state_q == MS_CHECK) begin
            hot_q[m][x] <= (int'(mod_q) == m) && (int'(lane_q) == x);
          end
          if (ofs_clear) begin
            phase_q[m][x] <= '0;
            vref_q[m][x]  <= '0;
          end else if (ofs_load) begin
            phase_q[m][x] <= (hot_q[m][x] && !dir_q[1]) ? ofs_val : '0;
            vref_q[m][x]  <= (hot_q[m][x] && dir_q[1]) ? ofs_val : '0;
          end
        end
      end
    end
  end

  assign afe_rx_phase_ofs = phase_q;
  assign afe_rx_vref_ofs  = vref_q;
  assign under_margin     = busy ? hot_q : '0;
  assign sum_valid        = (state_q == MS_SUM) && !sweep_abort;
  assign sum_margin       = margin_q;

  // Results RAM: step counts at MS_JUDGE, summaries at MS_SUM and MS_SKIP. It is split into
  // banks of RES_BANK_LANES lanes, each its own dnb_ram_1r1w; banks past the module's last lane
  // are not built. A read is registered per bank first (enable and address), so the register
  // side's inputs reach no macro pin, and each bank's read register drives the pins of its own
  // bank only (four macros of 128 words in ASAP7) and that bank's write-register compare.
  logic              ram_we;
  logic [ADDR_W-1:0] ram_waddr;
  logic [ CNT_W-1:0] ram_wdata;
  logic [ CNT_W-1:0] summary;
  logic [BANK_W-1:0] wr_bank;
  logic [BANK_W-1:0] rd_bank;
  logic [ADDR_W-1:0] rd_addr;

  always_comb begin
    summary = '0;
    if (state_q == MS_SKIP) begin
      summary[SUM_SKIPPED_BIT] = 1'b1;
    end else begin
      summary[SUM_MEASURED_BIT] = 1'b1;
      summary[SUM_NO_EDGE_BIT] = pass_q && last_step;
      summary[SUM_MARGIN_LSB+:STEP_W] = margin_q;
    end
  end

  assign ram_we = !sweep_abort && (state_q == MS_JUDGE || state_q == MS_SUM || state_q == MS_SKIP);
  assign ram_waddr = {lane_q, dir_q, (state_q == MS_JUDGE) ? step_q : STEP_W'(0)};
  assign ram_wdata = (state_q == MS_JUDGE) ? cnt_q : summary;
  assign wr_bank = ram_waddr[ADDR_W-1-:BANK_W];
  assign rd_addr = {res_lane, res_dir, res_step};
  assign rd_bank = rd_addr[ADDR_W-1-:BANK_W];

  // Read pipeline: request registered per bank (cycle 1), RAM read (cycle 2), bank select into
  // the output register (cycle 3). The bank index follows each read down the pipeline, so reads
  // on consecutive cycles each select their own bank's word.
  logic [    NB-1:0]              bank_re_q;
  logic [    NB-1:0][BADDR_W-1:0] bank_raddr_q;
  logic [    NB-1:0][  CNT_W-1:0] bank_rdata;
  logic                           req_q;
  logic                           rd_q;
  logic                           val_q;
  logic [BANK_W-1:0]              req_bank_q;
  logic [BANK_W-1:0]              rd_bank_q;
  logic [ CNT_W-1:0]              rd_word;
  logic [ CNT_W-1:0]              res_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_re_q <= '0;
      req_q     <= 1'b0;
      rd_q      <= 1'b0;
      val_q     <= 1'b0;
    end else begin
      for (int b = 0; b < NB; b++) begin
        bank_re_q[b] <= res_rd && (int'(rd_bank) == b);
      end
      req_q <= res_rd;
      rd_q  <= req_q;
      val_q <= rd_q;
    end
  end

  // Datapath: each bank's address register loads only on a read of that bank, so the copies
  // differ and synthesis keeps one per bank.
  always_ff @(posedge clk) begin
    for (int b = 0; b < NB; b++) begin
      if (res_rd && int'(rd_bank) == b) bank_raddr_q[b] <= rd_addr[BADDR_W-1:0];
    end
    if (res_rd) req_bank_q <= rd_bank;
    if (req_q) rd_bank_q <= req_bank_q;
  end

  for (genvar b = 0; b < NB; b++) begin : g_bank
    localparam logic [BANK_W-1:0] BANK = BANK_W'(unsigned'(b));
    logic bank_we;

    assign bank_we = ram_we && (wr_bank == BANK);

    dnb_ram_1r1w #(
        .WIDTH(CNT_W),
        .DEPTH(BANK_DEPTH)
    ) u_results (
        .clk  (clk),
        .we   (bank_we),
        .waddr(ram_waddr[BADDR_W-1:0]),
        .wdata(ram_wdata),
        .re   (bank_re_q[b]),
        .raddr(bank_raddr_q[b]),
        .rdata(bank_rdata[b])
    );
  end

  // Bank select (AND-OR); a lane past the last bank selects none and reads 0.
  always_comb begin
    rd_word = '0;
    for (int b = 0; b < NB; b++) begin
      if (int'(rd_bank_q) == b) rd_word = bank_rdata[b];
    end
  end

  // MARGIN_RES reads 0 after reset, until the first results read (the RAM content is undefined).
  always_ff @(posedge clk) begin
    if (!rst_n) res_data_q <= '0;
    else if (rd_q) res_data_q <= rd_word;
  end

  assign res_valid = val_q;
  assign res_data  = res_data_q;

  // Status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= MS_IDLE;
      done_q    <= 1'b0;
      aborted_q <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= (state_q == MS_END) && !sweep_abort;
      if (state_q == MS_IDLE && start && !cmp_out_q && !sweep_abort) begin
        aborted_q <= 1'b0;
        refused_q <= 1'b0;
      end else begin
        if (sweep_abort && state_q != MS_IDLE) aborted_q <= 1'b1;
        if (state_q == MS_SKIP) refused_q <= 1'b1;
      end
    end
  end

  assign busy           = (state_q != MS_IDLE) || cmp_out_q;
  assign done           = done_q;
  assign aborted        = aborted_q;
  assign refused        = refused_q;
  assign cur_lane       = lane_q;
  assign cmp_start      = cmp_start_q;
  assign cmp_length     = words_q;
  assign cmp_sel_module = mod_q;
  assign cmp_sel_lane   = lane_q;

endmodule
