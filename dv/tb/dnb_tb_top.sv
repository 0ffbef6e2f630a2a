// dnb_tb_top: the two-die testbench. Die A (configuration CFG) and die B (CFG_B) are connected
// back to back through two front-end and channel models (dnb_afe_channel, one per direction).
// Each die has its own clocks: lclk 500 MHz, frequency-locked between the dies with a fixed phase
// offset; aclk about 500 MHz with a different period per die; pclk and sbclk about 100 MHz. Every
// reset falls at the first time step and is released at a random time per domain and die.
// The test named by +TEST=<name> is created from the registry (dnb_tests_pkg) and run; a cycle
// watchdog (+WATCHDOG_CYCLES, die A link-clock cycles) fails a hung test with
// "TEST FAILED: watchdog". The configurations are chosen at compile time in dnb_tb_pkg
// (defines DNB_TB_RFCTL, DNB_TB_MIXED, and DNB_TB_M4X16, DNB_TB_M1X64, DNB_TB_M2X16 for the
// test configurations of dnb_tb_cfgs_pkg); the parameters must match them, since the test classes
// are compiled for those widths. Knob defaults: dnb_tb_cfg (plusargs).
module dnb_tb_top
  import dnb_tb_pkg::*;
#(
    parameter dnb_pkg::cfg_t CFG   = dnb_tb_pkg::TB_CFG_A,
    parameter dnb_pkg::cfg_t CFG_B = dnb_tb_pkg::TB_CFG_B
);

  if (CFG != TB_CFG_A || CFG_B != TB_CFG_B) begin : g_bad_cfg
    $error("dnb_tb_top: CFG and CFG_B must be the configurations selected in dnb_tb_pkg");
  end

  localparam int NM_A = CFG.num_modules;
  localparam int P_A = CFG.lanes + CFG.spares;
  localparam int NM_B = CFG_B.num_modules;
  localparam int P_B = CFG_B.lanes + CFG_B.spares;

  // ---------------------------------------------------------------------------------------------
  // Clocks, resets and testbench interfaces of each die
  // ---------------------------------------------------------------------------------------------
  dnb_tb_clkrst_if u_clk_a ();
  dnb_tb_clkrst_if u_clk_b ();

  dnb_tb_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W),
      .USER_W(AXI_USER_W)
  ) u_s_axi_a (
      .clk  (u_clk_a.aclk),
      .rst_n(u_clk_a.a_rst_n)
  );
  dnb_tb_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W),
      .USER_W(AXI_USER_W)
  ) u_s_axi_b (
      .clk  (u_clk_b.aclk),
      .rst_n(u_clk_b.a_rst_n)
  );
  dnb_tb_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (MAXI_ID_W),
      .USER_W(AXI_USER_W)
  ) u_m_axi_a (
      .clk  (u_clk_a.aclk),
      .rst_n(u_clk_a.a_rst_n)
  );
  dnb_tb_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (MAXI_ID_W),
      .USER_W(AXI_USER_W)
  ) u_m_axi_b (
      .clk  (u_clk_b.aclk),
      .rst_n(u_clk_b.a_rst_n)
  );
  dnb_tb_axis_if #(
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXIS_ID_W),
      .DEST_W(AXIS_DEST_W),
      .USER_W(AXIS_USER_W)
  ) u_s_axis_a (
      .clk  (u_clk_a.aclk),
      .rst_n(u_clk_a.a_rst_n)
  );
  dnb_tb_axis_if #(
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXIS_ID_W),
      .DEST_W(AXIS_DEST_W),
      .USER_W(AXIS_USER_W)
  ) u_s_axis_b (
      .clk  (u_clk_b.aclk),
      .rst_n(u_clk_b.a_rst_n)
  );
  dnb_tb_axis_if #(
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXIS_ID_W),
      .DEST_W(AXIS_DEST_W),
      .USER_W(AXIS_USER_W)
  ) u_m_axis_a (
      .clk  (u_clk_a.aclk),
      .rst_n(u_clk_a.a_rst_n)
  );
  dnb_tb_axis_if #(
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXIS_ID_W),
      .DEST_W(AXIS_DEST_W),
      .USER_W(AXIS_USER_W)
  ) u_m_axis_b (
      .clk  (u_clk_b.aclk),
      .rst_n(u_clk_b.a_rst_n)
  );
  dnb_tb_apb_if u_apb_a (
      .clk  (u_clk_a.pclk),
      .rst_n(u_clk_a.p_rst_n)
  );
  dnb_tb_apb_if u_apb_b (
      .clk  (u_clk_b.pclk),
      .rst_n(u_clk_b.p_rst_n)
  );
  // The testbench's side of each AXI4 and AXI4-Stream port drives the port signals from what its
  // clocking block writes; the DUT drives the others.
  dnb_tb_axi_mst_drive u_s_axi_a_drive (.bus(u_s_axi_a));
  dnb_tb_axi_mst_drive u_s_axi_b_drive (.bus(u_s_axi_b));
  dnb_tb_axi_slv_drive u_m_axi_a_drive (.bus(u_m_axi_a));
  dnb_tb_axi_slv_drive u_m_axi_b_drive (.bus(u_m_axi_b));
  dnb_tb_axis_mst_drive u_s_axis_a_drive (.bus(u_s_axis_a));
  dnb_tb_axis_mst_drive u_s_axis_b_drive (.bus(u_s_axis_b));
  dnb_tb_axis_slv_drive u_m_axis_a_drive (.bus(u_m_axis_a));
  dnb_tb_axis_slv_drive u_m_axis_b_drive (.bus(u_m_axis_b));
  // Knobs of the channel directions A to B and B to A
  dnb_tb_afe_if u_afe_ab (.clk(u_clk_a.lclk));
  dnb_tb_afe_if u_afe_ba (.clk(u_clk_b.lclk));

  // ---------------------------------------------------------------------------------------------
  // AFE signals of each die
  // ---------------------------------------------------------------------------------------------
  // Die A
  logic [         NM_A*P_A*16-1:0] a_tx_data;
  logic [             NM_A*16-1:0] a_tx_valid;
  logic [             NM_A*16-1:0] a_tx_track;
  logic                            a_tx_strobe;
  logic [            NM_A*P_A-1:0] a_tx_lane_en;
  logic [         NM_A*P_A*16-1:0] a_rx_data;
  logic [             NM_A*16-1:0] a_rx_valid;
  logic [             NM_A*16-1:0] a_rx_track;
  logic [                NM_A-1:0] a_rx_strobe;
  logic [            NM_A*P_A-1:0] a_rx_lane_en;
  logic [                NM_A-1:0] a_rx_clk_lock;
  logic [  NM_A*CFG.sb_word_w-1:0] a_sb_tx_data;
  logic [  NM_A*CFG.sb_word_w-1:0] a_sb_rx_data;
  logic [                     1:0] a_rate;
  logic                            a_pll_relock_req;
  logic                            a_pll_lock;
  logic [              NM_A*4-1:0] a_tx_eq_preset;
  logic [              NM_A*4-1:0] a_rx_eq_preset;
  logic [              NM_A*2-1:0] a_mb_power;
  logic [          NM_A*P_A*5-1:0] a_rx_phase_ofs;
  logic [          NM_A*P_A*5-1:0] a_rx_vref_ofs;
  // Die B
  logic [         NM_B*P_B*16-1:0] b_tx_data;
  logic [             NM_B*16-1:0] b_tx_valid;
  logic [             NM_B*16-1:0] b_tx_track;
  logic                            b_tx_strobe;
  logic [            NM_B*P_B-1:0] b_tx_lane_en;
  logic [         NM_B*P_B*16-1:0] b_rx_data;
  logic [             NM_B*16-1:0] b_rx_valid;
  logic [             NM_B*16-1:0] b_rx_track;
  logic [                NM_B-1:0] b_rx_strobe;
  logic [            NM_B*P_B-1:0] b_rx_lane_en;
  logic [                NM_B-1:0] b_rx_clk_lock;
  logic [NM_B*CFG_B.sb_word_w-1:0] b_sb_tx_data;
  logic [NM_B*CFG_B.sb_word_w-1:0] b_sb_rx_data;
  logic [                     1:0] b_rate;
  logic                            b_pll_relock_req;
  logic                            b_pll_lock;
  logic [              NM_B*4-1:0] b_tx_eq_preset;
  logic [              NM_B*4-1:0] b_rx_eq_preset;
  logic [              NM_B*2-1:0] b_mb_power;
  logic [          NM_B*P_B*5-1:0] b_rx_phase_ofs;
  logic [          NM_B*P_B*5-1:0] b_rx_vref_ofs;

  // ---------------------------------------------------------------------------------------------
  // The dies
  // ---------------------------------------------------------------------------------------------
  dnb_tb_die #(
      .CFG(CFG)
  ) u_die_a (
      .clk               (u_clk_a),
      .s_axi             (u_s_axi_a),
      .m_axi             (u_m_axi_a),
      .s_axis            (u_s_axis_a),
      .m_axis            (u_m_axis_a),
      .apb               (u_apb_a),
      .afe_tx_data       (a_tx_data),
      .afe_tx_valid      (a_tx_valid),
      .afe_tx_track      (a_tx_track),
      .afe_tx_strobe     (a_tx_strobe),
      .afe_tx_lane_en    (a_tx_lane_en),
      .afe_rx_data       (a_rx_data),
      .afe_rx_valid      (a_rx_valid),
      .afe_rx_track      (a_rx_track),
      .afe_rx_strobe     (a_rx_strobe),
      .afe_rx_lane_en    (a_rx_lane_en),
      .afe_rx_clk_lock   (a_rx_clk_lock),
      .afe_sb_tx_data    (a_sb_tx_data),
      .afe_sb_rx_data    (a_sb_rx_data),
      .afe_rate          (a_rate),
      .afe_pll_relock_req(a_pll_relock_req),
      .afe_pll_lock      (a_pll_lock),
      .afe_tx_eq_preset  (a_tx_eq_preset),
      .afe_rx_eq_preset  (a_rx_eq_preset),
      .afe_mb_power      (a_mb_power),
      .afe_rx_phase_ofs  (a_rx_phase_ofs),
      .afe_rx_vref_ofs   (a_rx_vref_ofs)
  );

  dnb_tb_die #(
      .CFG(CFG_B)
  ) u_die_b (
      .clk               (u_clk_b),
      .s_axi             (u_s_axi_b),
      .m_axi             (u_m_axi_b),
      .s_axis            (u_s_axis_b),
      .m_axis            (u_m_axis_b),
      .apb               (u_apb_b),
      .afe_tx_data       (b_tx_data),
      .afe_tx_valid      (b_tx_valid),
      .afe_tx_track      (b_tx_track),
      .afe_tx_strobe     (b_tx_strobe),
      .afe_tx_lane_en    (b_tx_lane_en),
      .afe_rx_data       (b_rx_data),
      .afe_rx_valid      (b_rx_valid),
      .afe_rx_track      (b_rx_track),
      .afe_rx_strobe     (b_rx_strobe),
      .afe_rx_lane_en    (b_rx_lane_en),
      .afe_rx_clk_lock   (b_rx_clk_lock),
      .afe_sb_tx_data    (b_sb_tx_data),
      .afe_sb_rx_data    (b_sb_rx_data),
      .afe_rate          (b_rate),
      .afe_pll_relock_req(b_pll_relock_req),
      .afe_pll_lock      (b_pll_lock),
      .afe_tx_eq_preset  (b_tx_eq_preset),
      .afe_rx_eq_preset  (b_rx_eq_preset),
      .afe_mb_power      (b_mb_power),
      .afe_rx_phase_ofs  (b_rx_phase_ofs),
      .afe_rx_vref_ofs   (b_rx_vref_ofs)
  );

  // ---------------------------------------------------------------------------------------------
  // Front end and channel, one model per direction
  // ---------------------------------------------------------------------------------------------
  dnb_afe_channel #(
      .TX_CFG(CFG),
      .RX_CFG(CFG_B)
  ) u_channel_ab (
      .tx_lclk           (u_clk_a.lclk),
      .tx_l_rst_n        (u_clk_a.l_rst_n),
      .tx_sbclk          (u_clk_a.sbclk),
      .afe_tx_data       (a_tx_data),
      .afe_tx_valid      (a_tx_valid),
      .afe_tx_track      (a_tx_track),
      .afe_tx_lane_en    (a_tx_lane_en),
      .afe_mb_power      (a_mb_power),
      .afe_tx_eq_preset  (a_tx_eq_preset),
      .afe_rate          (a_rate),
      .afe_pll_relock_req(a_pll_relock_req),
      .afe_pll_lock      (a_pll_lock),
      .afe_tx_strobe     (a_tx_strobe),
      .afe_sb_tx_data    (a_sb_tx_data),
      .rx_lclk           (u_clk_b.lclk),
      .rx_sbclk          (u_clk_b.sbclk),
      .afe_rx_lane_en    (b_rx_lane_en),
      .afe_rx_eq_preset  (b_rx_eq_preset),
      .afe_rx_phase_ofs  (b_rx_phase_ofs),
      .afe_rx_vref_ofs   (b_rx_vref_ofs),
      .afe_rx_data       (b_rx_data),
      .afe_rx_valid      (b_rx_valid),
      .afe_rx_track      (b_rx_track),
      .afe_rx_strobe     (b_rx_strobe),
      .afe_rx_clk_lock   (b_rx_clk_lock),
      .afe_sb_rx_data    (b_sb_rx_data),
      .knobs             (u_afe_ab)
  );

  dnb_afe_channel #(
      .TX_CFG(CFG_B),
      .RX_CFG(CFG)
  ) u_channel_ba (
      .tx_lclk           (u_clk_b.lclk),
      .tx_l_rst_n        (u_clk_b.l_rst_n),
      .tx_sbclk          (u_clk_b.sbclk),
      .afe_tx_data       (b_tx_data),
      .afe_tx_valid      (b_tx_valid),
      .afe_tx_track      (b_tx_track),
      .afe_tx_lane_en    (b_tx_lane_en),
      .afe_mb_power      (b_mb_power),
      .afe_tx_eq_preset  (b_tx_eq_preset),
      .afe_rate          (b_rate),
      .afe_pll_relock_req(b_pll_relock_req),
      .afe_pll_lock      (b_pll_lock),
      .afe_tx_strobe     (b_tx_strobe),
      .afe_sb_tx_data    (b_sb_tx_data),
      .rx_lclk           (u_clk_a.lclk),
      .rx_sbclk          (u_clk_a.sbclk),
      .afe_rx_lane_en    (a_rx_lane_en),
      .afe_rx_eq_preset  (a_rx_eq_preset),
      .afe_rx_phase_ofs  (a_rx_phase_ofs),
      .afe_rx_vref_ofs   (a_rx_vref_ofs),
      .afe_rx_data       (a_rx_data),
      .afe_rx_valid      (a_rx_valid),
      .afe_rx_track      (a_rx_track),
      .afe_rx_strobe     (a_rx_strobe),
      .afe_rx_clk_lock   (a_rx_clk_lock),
      .afe_sb_rx_data    (a_sb_rx_data),
      .knobs             (u_afe_ba)
  );

  // ---------------------------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------------------------
  initial begin : watchdog
    longint limit;
    limit = 2_000_000;
    void'($value$plusargs("WATCHDOG_CYCLES=%d", limit));
    wait (u_clk_a.lclk_cycles >= limit);
    dnb_tb_log::fail("watchdog");
  end

  // ---------------------------------------------------------------------------------------------
  // Set-up at time zero and the test
  // ---------------------------------------------------------------------------------------------
  initial begin : main
    dnb_tb_cfg cfg;
    dnb_die die_a;
    dnb_die die_b;
    dnb_env_pkg::dnb_test_base test;
    int release_a[4];
    int release_b[4];
    cfg = new();
    cfg.apply_clocks(u_clk_a, DIE_A);
    cfg.apply_clocks(u_clk_b, DIE_B);
    cfg.reset_release_times(release_a);
    cfg.reset_release_times(release_b);
    fork
      u_clk_a.power_on_reset(release_a);
      u_clk_b.power_on_reset(release_b);
    join_none
    u_clk_a.start_clocks();
    u_clk_b.start_clocks();
    die_a = new(
        DIE_A,
        CFG,
        u_s_axi_a,
        u_m_axi_a,
        u_s_axis_a,
        u_m_axis_a,
        u_apb_a,
        u_clk_a,
        u_afe_ab,
        u_afe_ba
    );
    die_b = new(
        DIE_B,
        CFG_B,
        u_s_axi_b,
        u_m_axi_b,
        u_s_axis_b,
        u_m_axis_b,
        u_apb_b,
        u_clk_b,
        u_afe_ba,
        u_afe_ab
    );
    cfg.apply_afe(u_afe_ab, DIE_B);
    cfg.apply_afe(u_afe_ba, DIE_A);
    if (cfg.test_name == "") dnb_tb_log::fail({"no +TEST=<name>; known: ", dnb_tests_pkg::names()});
    test = dnb_tests_pkg::create(cfg.test_name);
    if (test == null) begin
      dnb_tb_log::fail({"unknown test ", cfg.test_name, "; known: ", dnb_tests_pkg::names()});
    end
    test.setup(cfg, die_a, die_b);
    test.run_test();
    $finish;
  end

endmodule
