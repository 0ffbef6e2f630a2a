// dnb_phy_rx: logical PHY receive unit (AFE lane words to RDI words).
//
// Function: chapter "Logical PHY", receive path. Per module (dnb_phy_rx_frontend): per-lane bit
//   alignment and lock hunt, deskew FIFOs written at the module's strobe, lane ID and PRBS checks.
//   dnb_phy_rx_deskew aligns all lanes of all modules to one word; the read stage
//   (dnb_phy_rx_read, read strobe of the lowest active module with clock lock) unmaps the lanes,
//   the output stage (dnb_phy_rx_frame) descrambles, frames, de-stripes and rebuilds the RDI word
//   over G strobes. dnb_phy_rx_scr_sync finds the end of ALIGN; dnb_phy_rx_cmp runs the compares
//   with the per-physical-lane error counters of dnb_phy_rx_err_cnt. Near-end loopback takes the
//   transmit unit's lane words and strobe in place of the AFE (lock taken as 1). In mission mode
//   the margin engine (dnb_phy_rx_margin) sweeps lanes that carry no data through the receiver
//   offsets and the PRBS compare; dnb_phy_rx_health runs the error-rate windows on those lanes.
// Latency: 2 cycles from the latest lane's receive strobe to pl_valid with G = 1: the latest
//   lane is read in the cycle of its strobe through the FIFO write bypass (read and unmap into
//   the read register), then descramble, de-stripe and the output register. Earlier lanes wait
//   in their FIFOs. G > 1 adds G - 1 strobes.
// Handshakes: RDI receive pl_valid one cycle per word, no backpressure; compare start/done
//   pulses on ctrl. afe_rx_clk_lock is asynchronous: its one synchronizer (dnb_cdc_sync), the
//   loopback override and a register give the lock that this unit uses and that the LTSM gets
//   as ctrl.rx_clk_lock, 3 cycles after an edge.
module dnb_phy_rx #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int W = CFG.word_w
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // RDI receive words (pl_valid, pl_data, pl_frame_err out)
    dnb_rdi_if.phy_rx rdi,
    // Control from and status to the LTSM
    dnb_phy_ctrl_if.phy_rx ctrl,
    // AFE receive: lane words, valid and track lanes, strobes, forwarded-clock lock, enables
    input logic [NM*P*W-1:0] afe_rx_data,
    input logic [NM*W-1:0] afe_rx_valid,
    input logic [NM*W-1:0] afe_rx_track,
    input logic [NM-1:0] afe_rx_strobe,
    input logic [NM-1:0] afe_rx_clk_lock,
    output logic [NM*P-1:0] afe_rx_lane_en,
    // Near-end loopback (LINK_CTRL.LOOPBACK, static while LINK_EN = 0): the transmit unit's lanes
    input logic loopback,
    input logic [NM*P*W-1:0] lb_tx_data,
    input logic [NM*W-1:0] lb_tx_valid,
    input logic [NM*W-1:0] lb_tx_track,
    input logic lb_tx_strobe,
    // Per-lane error counters: select and clear (LANE_SEL, CNT_CTRL.CLEAR_LANE), selected count
    input dnb_reg_pkg::ctrl_lane_t lane_ctrl,
    output logic [dnb_reg_pkg::LANE_ERR_W-1:0] lane_err_count,
    // Events and error reports
    output logic evt_framing_error,
    output dnb_reg_pkg::err_report_t err_report,
    // Margin sweeps and link health: register controls, status and events, receiver offsets
    input dnb_margin_pkg::margin_ctrl_t margin_ctrl,
    output dnb_margin_pkg::margin_status_t margin_status,
    output dnb_margin_pkg::margin_events_t margin_events,
    output logic [NM*P*dnb_margin_pkg::MARGIN_OFS_W-1:0] afe_rx_phase_ofs,
    output logic [NM*P*dnb_margin_pkg::MARGIN_OFS_W-1:0] afe_rx_vref_ofs
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_phy_rx_pkg::*;

  localparam int N = CFG.lanes;
  localparam int S = CFG.spares;
  localparam int PTR_W = ptr_w(CFG.deskew_depth);
  localparam int LANES_W = NM * P;

  // Elaboration checks of the configuration fields this unit relies on
  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_phy_rx: illegal configuration (dnb_pkg::cfg_error = %0d)", cfg_error(CFG));
  end
  if (phy_cfg_error(CFG) != 0) begin : g_bad_phy_cfg
    $error(
        "dnb_phy_rx: configuration not supported by the logical PHY (phy_cfg_error = %0d)",
        phy_cfg_error(
            CFG
        )
    );
  end
  if ((N % 4) != 0) begin : g_bad_lanes
    $error("dnb_phy_rx: data lanes must be a multiple of 4");
  end

  typedef logic [NM-1:0][P-1:0][W-1:0] lanes_t;
  typedef logic [NM-1:0][W-1:0] mod_words_t;

  // Compare start of an alignment (from dnb_phy_rx_cmp)
  logic                        align_start;

  // Receive inputs: AFE or near-end loopback
  logic [NM-1:0][P-1:0][W-1:0] rx_data;
  logic [NM-1:0][W-1:0]        rx_valid;
  logic [NM-1:0][W-1:0]        rx_track;
  logic [NM-1:0]               rx_strobe;
  logic [NM-1:0]               lock_sync;
  logic [NM-1:0]               clk_lock_q;

  assign rx_data   = lanes_t'(loopback ? lb_tx_data : afe_rx_data);
  assign rx_valid  = mod_words_t'(loopback ? lb_tx_valid : afe_rx_valid);
  assign rx_track  = mod_words_t'(loopback ? lb_tx_track : afe_rx_track);
  assign rx_strobe = loopback ? {NM{lb_tx_strobe}} : afe_rx_strobe;

  dnb_cdc_sync #(
      .WIDTH (NM),
      .STAGES(2)
  ) u_lock_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (afe_rx_clk_lock),
      .q    (lock_sync)
  );

  // Forwarded-clock lock: u_lock_sync is the block's only synchronizer of afe_rx_clk_lock. The
  // loopback override follows it (no logic before its first stage) and is registered, because
  // loopback comes from the register block and clk_lock_q goes on to the LTSM
  // (ctrl.rx_clk_lock): this unit and the LTSM see every lock edge in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clk_lock_q <= '0;
    end else begin
      clk_lock_q <= loopback ? '1 : lock_sync;
    end
  end

  assign ctrl.rx_clk_lock = clk_lock_q;

  // Read strobe: the strobe of the lowest active module with a locked receive clock (module 0
  // unless a module failover took it out or its clock stopped), selected by a register (a lane of
  // a module that strobes in the same cycle is read through the FIFO write bypass). It enables
  // the read registers, the read pointers and the descramblers; it comes from a flop of the AFE
  // (chapter "Analog front-end ports"). With no such module the select falls back to the lowest
  // active module, then to module 0.
  localparam logic [NM-1:0] MODULE0 = NM'(1'b1);

  logic          rd_stb;
  logic [NM-1:0] rd_sel_q;
  logic [NM-1:0] rd_sel_d;

  always_comb begin
    logic [NM-1:0] cand;
    cand = ctrl.module_active & clk_lock_q;
    if (cand == '0) cand = ctrl.module_active;
    if (cand == '0) cand = MODULE0;
    rd_sel_d = cand & ~(cand - MODULE0);  // lowest set bit
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_sel_q <= MODULE0;
    end else begin
      rd_sel_q <= rd_sel_d;
    end
  end

  assign rd_stb = (rx_strobe & rd_sel_q) != '0;

  // Alignment control
  logic                                       hunt_start;
  logic                                       hunt_en;
  logic                                       record_open;
  logic                                       set_ptr;
  logic   [      PTR_W-1:0]                   set_offset;
  logic                                       check_en;
  logic                                       align_done;
  logic                                       align_finished;
  logic                                       align_failed;
  logic   [ALIGN_POS_W-1:0]                   rd_pos;

  // Front ends
  logic   [         NM-1:0][      P:0]        locked;
  logic   [         NM-1:0][      P:0]        recorded;
  logic   [         NM-1:0][      P:0]        pos1;
  logic   [         NM-1:0][PTR_W-1:0]        age;
  logic   [         NM-1:0]                   has_record;
  logic   [         NM-1:0][      P:0]        fifo_err;
  logic   [         NM-1:0][    P-1:0][W-1:0] rd_data;
  vinfo_t [         NM-1:0]                   rd_vinfo;
  logic   [         NM-1:0]                   chk_valid;
  logic   [         NM-1:0][    P-1:0]        id_ok;
  logic   [         NM-1:0][    P-1:0]        mirror_ok;
  logic   [         NM-1:0][    P-1:0]        prbs_err;

  for (genvar m = 0; m < NM; m++) begin : g_mod
    dnb_phy_rx_frontend #(
        .CFG(CFG)
    ) u_frontend (
        .clk        (clk),
        .rst_n      (rst_n),
        .strobe     (rx_strobe[m]),
        .lane_data  (rx_data[m]),
        .valid_data (rx_valid[m]),
        .hunt_start (hunt_start),
        .hunt_en    (hunt_en),
        .record_open(record_open),
        .set_ptr    (set_ptr),
        .set_offset (set_offset),
        .check_en   (check_en),
        .rd_stb     (rd_stb),
        .locked     (locked[m]),
        .recorded   (recorded[m]),
        .pos1       (pos1[m]),
        .age        (age[m]),
        .has_record (has_record[m]),
        .fifo_err   (fifo_err[m]),
        .rd_data    (rd_data[m]),
        .rd_vinfo   (rd_vinfo[m]),
        .chk_valid  (chk_valid[m]),
        .id_ok      (id_ok[m]),
        .mirror_ok  (mirror_ok[m]),
        .prbs_err   (prbs_err[m])
    );
  end

  // Every expected lane locked: data and spare lanes of active modules not known as failed, and
  // their valid lanes. Registered (a wide AND); cleared at an alignment start, since the lanes'
  // locks of the previous alignment clear only in the cycle after it.
  logic all_locked_q;

  logic all_locked_d;

  always_comb begin
    all_locked_d = 1'b1;
    for (int m = 0; m < NM; m++) begin
      for (int x = 0; x < P; x++) begin
        if (ctrl.module_active[m] && !ctrl.rx_fail[m][x] && !locked[m][x]) begin
          all_locked_d = 1'b0;
        end
      end
      if (ctrl.module_active[m] && !locked[m][P]) begin
        all_locked_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      all_locked_q <= 1'b0;
    end else begin
      all_locked_q <= all_locked_d && !align_start;
    end
  end

  dnb_phy_rx_deskew #(
      .CFG(CFG)
  ) u_deskew (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (align_start),
      .rd_stb      (rd_stb),
      .all_locked  (all_locked_q),
      .pos1_any    (|pos1),
      .fifo_err_any(|fifo_err),
      .age         (age),
      .has_record  (has_record),
      .hunt_start  (hunt_start),
      .hunt_en     (hunt_en),
      .record_open (record_open),
      .set_ptr     (set_ptr),
      .set_offset  (set_offset),
      .check_en    (check_en),
      .align_done  (align_done),
      .finished    (align_finished),
      .failed      (align_failed),
      .rd_pos      (rd_pos)
  );

  assign ctrl.align_done = align_done;

  // Unmap selects: the lane-map selects of the transmitter's module (placed numbering q, shift
  // k), re-indexed per logical lane: logical lane i takes placed lane i + k when sel[i + k][k].
  logic [NM-1:0][P-1:0][S:0] placed_sel;
  logic [NM-1:0][N-1:0][S:0] map_sel;
  logic [NM-1:0][P-1:0]      map_used;
  logic [NM-1:0][  2:0]      map_hsel;

  dnb_phy_lane_sel #(
      .CFG(CFG)
  ) u_lane_sel (
      .clk          (clk),
      .rst_n        (rst_n),
      .fail         (ctrl.rx_fail),
      .half_upper   (ctrl.rx_half_upper),
      .width        (ctrl.width),
      .module_active(ctrl.module_active),
      .sel          (placed_sel),
      .used         (map_used),
      .hsel         (map_hsel)
  );

  always_comb begin
    for (int m = 0; m < NM; m++) begin
      for (int i = 0; i < N; i++) begin
        for (int k = 0; k <= S; k++) begin
          map_sel[m][i][k] = placed_sel[m][i+k][k];
        end
      end
    end
  end

  // Read stage
  logic                        b_stb;
  logic [NM-1:0][N-1:0][W-1:0] lane_word;
  logic [NM-1:0]               v_first;
  logic [NM-1:0]               v_idle;
  logic [NM-1:0]               v_data;
  logic                        v_start;
  logic [NM-1:0][P-1:0]        mark;

  dnb_phy_rx_read #(
      .CFG(CFG)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_stb       (rd_stb),
      .rd_data      (rd_data),
      .rd_vinfo     (rd_vinfo),
      .sel          (map_sel),
      .hsel         (map_hsel),
      .module_active(ctrl.module_active),
      .b_stb        (b_stb),
      .lane_word    (lane_word),
      .v_first      (v_first),
      .v_idle       (v_idle),
      .v_data       (v_data),
      .v_start      (v_start),
      .mark         (mark)
  );

  // Descramblers: the state of the word in the read stage register, advanced at the read strobe
  logic                        scr_reload;
  logic                        rx_scr_sync;
  logic [NM-1:0][N-1:0][W-1:0] scr_seq;
  logic [NM-1:0][P-1:0]        aligned_lanes;
  logic                        sync_clear;

  always_comb begin
    for (int m = 0; m < NM; m++) begin
      for (int x = 0; x < P; x++) begin
        aligned_lanes[m][x] = ctrl.module_active[m] && recorded[m][x];
      end
    end
  end

  dnb_phy_rx_scr_sync #(
      .LANES(NM * P)
  ) u_scr_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .scr_init     (ctrl.scr_init),
      .clear        (sync_clear),
      .align_done   (align_done),
      .rd_stb       (rd_stb),
      .rd_pos       (rd_pos),
      .mark         (LANES_W'(mark)),
      .aligned_lanes(LANES_W'(aligned_lanes)),
      .reload       (scr_reload),
      .rx_scr_sync  (rx_scr_sync)
  );

  assign ctrl.rx_scr_sync = rx_scr_sync;

  dnb_phy_lfsr_bank #(
      .NUM_MOD   (NM),
      .LANES     (N),
      .DATA_LANES(N)
  ) u_descrambler (
      .clk      (clk),
      .rst_n    (rst_n),
      .hold_seed(ctrl.scr_init),
      .advance  (rd_stb),
      .reload   (scr_reload),
      .word     (scr_seq)
  );

  // Output stage
  logic       frame_on;
  logic       mismatch;
  logic [1:0] mismatch_module;

  assign frame_on = ctrl.rx_frame_en && rx_scr_sync && align_done;

  dnb_phy_rx_frame #(
      .CFG(CFG)
  ) u_frame (
      .clk              (clk),
      .rst_n            (rst_n),
      .b_stb            (b_stb),
      .lane_word        (lane_word),
      .v_first          (v_first),
      .v_idle           (v_idle),
      .v_data           (v_data),
      .v_start          (v_start),
      .scr_seq          (scr_seq),
      .scr_en           (ctrl.scr_en),
      .frame_on         (frame_on),
      .width            (ctrl.width),
      .module_active    (ctrl.module_active),
      .blk_words_log2   (ctrl.blk_words_log2),
      .pl_valid         (rdi.pl_valid),
      .pl_data          (rdi.pl_data),
      .pl_frame_err     (rdi.pl_frame_err),
      .evt_framing_error(evt_framing_error),
      .mismatch         (mismatch),
      .mismatch_module  (mismatch_module)
  );

  // Margin engine and link-health monitor signals (the units are instantiated below)
  localparam int MLANE_W = (P > 1) ? $clog2(P) : 1;

  logic                                            mission;
  logic [                           NM-1:0][P-1:0] idle_lanes;
  logic [                           NM-1:0][P-1:0] sweep_lanes;
  logic [                           NM-1:0][P-1:0] under_margin;
  logic [                           NM-1:0][P-1:0] degraded_lanes;
  logic                                            monitor_idle;
  logic                                            mgn_busy;
  logic                                            mgn_done_evt;
  logic                                            mgn_aborted;
  logic                                            mgn_aborted_q;
  logic                                            mgn_ended_q;  // MARGIN_STATUS.DONE
  logic                                            mgn_refused;
  logic                                            mgn_abort;
  logic [                      MLANE_W-1:0]        mgn_cur_lane;
  logic                                            mgn_cmp_start;
  logic [ dnb_margin_pkg::MARGIN_LEN_W-1:0]        mgn_cmp_length;
  logic                                            mgn_cmp_accept;
  logic                                            mgn_cmp_done;
  logic [             PHY_MODULE_IDX_W-1:0]        mgn_sel_module;
  logic [                      MLANE_W-1:0]        mgn_sel_lane;
  logic [      dnb_reg_pkg::LANE_ERR_W-1:0]        mgn_err_count;
  logic                                            sum_valid;
  logic [dnb_margin_pkg::MARGIN_STEP_W-1:0]        sum_margin;
  logic [ dnb_margin_pkg::MARGIN_CNT_W-1:0]        res_data;
  logic                                            res_valid;
  logic                                            res_out_q;  // selected lane outside the module
  logic                                            res_out_d2_q;
  logic                                            res_out_d3_q;
  logic                                            health_degraded;
  logic [ dnb_margin_pkg::MARGIN_MOD_W-1:0]        health_mod;
  logic [dnb_margin_pkg::MARGIN_LANE_W-1:0]        health_lane;
  logic                                            health_event;


  // Compare and per-lane error counters
  logic                                            count_laneid;
  logic [                           NM-1:0]        count_prbs;
  logic [                           NM-1:0][P-1:0] err_over;
  logic [                           NM-1:0][P-1:0] id_over;
  logic [                           NM-1:0][P-1:0] mirror_over;

  dnb_phy_rx_cmp #(
      .CFG(CFG)
  ) u_cmp (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmp_start      (ctrl.cmp_start),
      .cmp_mode       (ctrl.cmp_mode),
      .cmp_length     (ctrl.cmp_length),
      .cmp_err_limit  (ctrl.cmp_err_limit),
      .module_active  (ctrl.module_active),
      .mgn_start      (mgn_cmp_start),
      .mgn_length     (mgn_cmp_length),
      .mgn_accept     (mgn_cmp_accept),
      .mgn_done       (mgn_cmp_done),
      .force_fail     (degraded_lanes),
      .rd_stb         (rd_stb),
      .align_finished (align_finished),
      .align_failed   (align_failed),
      .align_done     (align_done),
      .rx_scr_sync    (rx_scr_sync),
      .strobe         (rx_strobe),
      .track_data     (rx_track),
      .clk_lock       (clk_lock_q),
      .chk_valid      (chk_valid),
      .locked         (locked),
      .recorded       (recorded),
      .err_over       (err_over),
      .id_over        (id_over),
      .mirror_over    (mirror_over),
      .align_start    (align_start),
      .sync_clear     (sync_clear),
      .count_laneid   (count_laneid),
      .count_prbs     (count_prbs),
      .cmp_done       (ctrl.cmp_done),
      .cmp_lane_fail  (ctrl.cmp_lane_fail),
      .cmp_lane_mirror(ctrl.cmp_lane_mirror),
      .cmp_lane_skew  (ctrl.cmp_lane_skew),
      .cmp_valid_fail (ctrl.cmp_valid_fail),
      .cmp_track_fail (ctrl.cmp_track_fail)
  );

  dnb_phy_rx_err_cnt #(
      .CFG(CFG)
  ) u_err_cnt (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctrl.cmp_start || mgn_cmp_accept),
      .count_laneid  (count_laneid),
      .count_prbs    (count_prbs),
      .err_limit     (ctrl.cmp_err_limit),
      .chk_valid     (chk_valid),
      .id_ok         (id_ok),
      .mirror_ok     (mirror_ok),
      .prbs_err      (prbs_err),
      .err_over      (err_over),
      .id_over       (id_over),
      .mirror_over   (mirror_over),
      .lane_ctrl     (lane_ctrl),
      .lane_err_count(lane_err_count),
      .mgn_sel_module(dnb_reg_pkg::MODULE_IDX_W'(mgn_sel_module)),
      .mgn_sel_lane  (dnb_reg_pkg::LANE_IDX_W'(mgn_sel_lane)),
      .mgn_err_count (mgn_err_count)
  );

  dnb_phy_rx_err_report #(
      .CFG(CFG)
  ) u_err_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .rx_frame_en    (ctrl.rx_frame_en),
      .fifo_err       (fifo_err),
      .mismatch       (mismatch),
      .mismatch_module(mismatch_module),
      .err_report     (err_report)
  );

  // Margin sweeps and link health (mission mode). The engine sweeps only lanes that carry no
  // data (idle_lanes); a start outside mission mode, a retrain or MARGIN_CMD.ABORT ends the sweep.
  // MARGIN_TRAIN sweeps need the training substate MBTRAIN.MARGIN, which the LTSM does not have
  // yet: such a start sweeps nothing (every lane of the mask SKIPPED, REFUSED).
  //
  // The margin controls are registered at the unit's input (mctl_q): the register block's
  // fields and pulses reach the engine, the monitor and this glue one cycle later, all alike, so
  // their order is kept. The results read request (res_rd, res_lane, res_dir, res_step) bypasses
  // this register: the engine registers it per results bank, so that MARGIN_RES keeps to the 4
  // cycles of chapter "Register map" (dnb_phy_rx_margin, 3 cycles from res_rd).
  dnb_margin_pkg::margin_ctrl_t mctl_q;

  always_ff @(posedge clk) begin
    if (!rst_n) mctl_q <= '0;
    else mctl_q <= margin_ctrl;
  end

  assign mission = ctrl.rx_frame_en;
  assign mgn_abort = mctl_q.sweep_abort || (mgn_busy && !mission);
  assign monitor_idle = mgn_busy || mctl_q.health_en;

  always_comb begin
    for (int m = 0; m < NM; m++) begin
      for (int x = 0; x < P; x++) begin
        idle_lanes[m][x] = ctrl.module_active[m] && !map_used[m][x];
        sweep_lanes[m][x] = idle_lanes[m][x] && mission &&
            (mctl_q.mode == dnb_margin_pkg::MARGIN_ACTIVE);
      end
    end
  end

  dnb_phy_rx_margin #(
      .CFG(CFG)
  ) u_margin (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (mctl_q.start),
      .sweep_abort     (mgn_abort),
      .mode            (dnb_margin_pkg::MARGIN_ACTIVE),
      .module_sel      (PHY_MODULE_IDX_W'(mctl_q.module_sel)),
      .lane_mask       (mctl_q.lane_mask[P-1:0]),
      .phase_steps     (mctl_q.phase_steps),
      .vref_steps      (mctl_q.vref_steps),
      .err_limit       (mctl_q.err_limit),
      .words           (mctl_q.words),
      .settle          (mctl_q.settle),
      .idle_lanes      (sweep_lanes),
      .busy            (mgn_busy),
      .done            (mgn_done_evt),
      .aborted         (mgn_aborted),
      .refused         (mgn_refused),
      .cur_lane        (mgn_cur_lane),
      .under_margin    (under_margin),
      .sum_valid       (sum_valid),
      .sum_margin      (sum_margin),
      .afe_rx_phase_ofs(afe_rx_phase_ofs),
      .afe_rx_vref_ofs (afe_rx_vref_ofs),
      .cmp_start       (mgn_cmp_start),
      .cmp_length      (mgn_cmp_length),
      .cmp_sel_module  (mgn_sel_module),
      .cmp_sel_lane    (mgn_sel_lane),
      .cmp_done        (mgn_cmp_done),
      .cmp_err_count   (mgn_err_count),
      .res_rd          (margin_ctrl.res_rd),
      .res_lane        (MLANE_W'(margin_ctrl.res_lane)),
      .res_dir         (margin_ctrl.res_dir),
      .res_step        (margin_ctrl.res_step),
      .res_valid       (res_valid),
      .res_data        (res_data)
  );

  dnb_phy_rx_health #(
      .CFG(CFG)
  ) u_health (
      .clk           (clk),
      .rst_n         (rst_n),
      .en            (mctl_q.health_en && mission),
      .window        (mctl_q.health_window),
      .threshold     (mctl_q.health_threshold),
      .min_margin    (mctl_q.min_margin),
      .clear         (mctl_q.health_clear),
      .chk_valid     (chk_valid),
      .prbs_err      (prbs_err),
      .idle          (idle_lanes),
      .under_margin  (under_margin),
      .sum_valid     (sum_valid),
      .sum_margin    (sum_margin),
      .sum_module    (dnb_margin_pkg::MARGIN_MOD_W'(mgn_sel_module)),
      .sum_lane      (dnb_margin_pkg::MARGIN_LANE_W'(mgn_cur_lane)),
      .degraded_lanes(degraded_lanes),
      .degraded      (health_degraded),
      .deg_module    (health_mod),
      .deg_lane      (health_lane),
      .lane_degraded (health_event)
  );

  // Results of a lane the module does not have read 0 (the RAM address has only MLANE_W bits).
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_out_q     <= 1'b0;
      res_out_d2_q  <= 1'b0;
      res_out_d3_q  <= 1'b0;
      mgn_aborted_q <= 1'b0;
      mgn_ended_q   <= 1'b0;
    end else begin
      if (mgn_done_evt) begin
        mgn_ended_q <= 1'b1;
      end else if ((mctl_q.start && !mgn_busy) || mgn_aborted) begin
        mgn_ended_q <= 1'b0;
      end
      if (margin_ctrl.res_rd) res_out_q <= (int'(margin_ctrl.res_lane) >= P);
      res_out_d2_q  <= res_out_q;
      res_out_d3_q  <= res_out_d2_q;
      mgn_aborted_q <= mgn_aborted;
    end
  end

  // The results RAM word is taken from the engine's held output register; the transmit-side
  // control, the mask bits above the module's lanes and the registered copy of the read request
  // are not used here.
  (* maybe_unused *) logic unused_margin;
  assign unused_margin = res_valid || mctl_q.tx_prbs || (|mctl_q.lane_mask) || mctl_q.res_rd ||
      (|mctl_q.res_lane) || (|mctl_q.res_dir) || (|mctl_q.res_step);

  always_comb begin
    margin_status               = '0;
    // BUSY covers the cycle of the engine's done pulse, so that BUSY falls with DONE rising.
    margin_status.busy          = mgn_busy || mgn_done_evt;
    margin_status.done          = mgn_ended_q;
    margin_status.aborted       = mgn_aborted;
    margin_status.refused       = mgn_refused;
    margin_status.lane          = dnb_margin_pkg::MARGIN_LANE_W'(mgn_cur_lane);
    margin_status.res_data      = res_out_d3_q ? '0 : res_data;
    margin_status.degraded      = health_degraded;
    margin_status.deg_module    = health_mod;
    margin_status.deg_lane      = health_lane;
    margin_events               = '0;
    margin_events.sweep_done    = mgn_done_evt;
    margin_events.sweep_aborted = mgn_aborted && !mgn_aborted_q;
    margin_events.lane_degraded = health_event;
  end

  // Receiver enables: every lane of the active modules in training, the mapped lanes in
  // mission mode (receive framing on), and also the lanes that carry no data while a margin
  // sweep or the link-health monitor uses them (monitor_idle).
  logic [NM-1:0][P-1:0] lane_en_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_en_q <= '0;
    end else begin
      for (int m = 0; m < NM; m++) begin
        for (int x = 0; x < P; x++) begin
          lane_en_q[m][x] <= ctrl.module_active[m] &&
              (!ctrl.rx_frame_en || map_used[m][x] || monitor_idle);
        end
      end
    end
  end

  assign afe_rx_lane_en = LANES_W'(lane_en_q);

endmodule
