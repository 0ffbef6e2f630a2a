// dnb_regs_harness: unit testbench harness of the register block dnb_regs. Generates pclk
// (100 MHz) and lclk (500 MHz) with a random phase and a small frequency offset so that the two
// clocks are asynchronous, builds the resets as the chapter "Clocks, resets and crossings" says
// (each domain reset through its own dnb_rst_sync; the crossing reset, the AND of both reset pins,
// synchronized into each clock), instantiates the block with the configuration CFG, connects the
// testbench interfaces and runs the test class dnb_regs_apb_test. RF selects the RF-control values
// of the independent register model. A cycle watchdog ends a hung run with TEST FAILED.
module dnb_regs_harness #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    parameter bit RF = 1'b0
) ();

  import dnb_regs_tb_pkg::*;

  localparam longint unsigned WATCHDOG_LCYC = 3_000_000;

  logic pclk;
  logic clk;
  logic x_rst_pin;
  longint unsigned wd_cycles;
  realtime p_half;
  realtime l_half;
  dnb_regs_apb_test test;

  dnb_regs_tb_apb_if u_apb_if (.pclk(pclk));
  dnb_regs_tb_lclk_if u_l_if (.clk(clk));
  dnb_reg_if u_remote ();

  // Clocks: 100 MHz and 500 MHz, each with a per-seed offset of up to 0.1 % and a random phase.
  initial begin
    pclk   = 1'b0;
    p_half = 5.0ns + 1ps * realtime'($urandom_range(0, 5));
    #(1ps * realtime'($urandom_range(0, 9999)));
    forever #(p_half) pclk = !pclk;
  end

  initial begin
    clk = 1'b0;
    l_half = 1.0ns + 1ps * realtime'($urandom_range(0, 1));
    #(1ps * realtime'($urandom_range(0, 1999)));
    forever #(l_half) clk = !clk;
  end

  // Resets: domain resets and the crossing reset (AND of the two pins, one synchronizer per clock).
  assign x_rst_pin = u_apb_if.p_rst_pin & u_l_if.l_rst_pin;

  dnb_rst_sync u_p_rst_sync (
      .clk        (pclk),
      .rst_async_n(u_apb_if.p_rst_pin),
      .rst_n      (u_apb_if.p_rst_n)
  );

  dnb_rst_sync u_px_rst_sync (
      .clk        (pclk),
      .rst_async_n(x_rst_pin),
      .rst_n      (u_apb_if.px_rst_n)
  );

  dnb_rst_sync u_l_rst_sync (
      .clk        (clk),
      .rst_async_n(u_l_if.l_rst_pin),
      .rst_n      (u_l_if.rst_n)
  );

  dnb_rst_sync u_lx_rst_sync (
      .clk        (clk),
      .rst_async_n(x_rst_pin),
      .rst_n      (u_l_if.lx_rst_n)
  );

  dnb_regs #(
      .CFG(CFG)
  ) u_dut (
      .pclk          (pclk),
      .p_rst_n       (u_apb_if.p_rst_n),
      .px_rst_n      (u_apb_if.px_rst_n),
      .apb_psel      (u_apb_if.psel),
      .apb_penable   (u_apb_if.penable),
      .apb_pwrite    (u_apb_if.pwrite),
      .apb_paddr     (u_apb_if.paddr),
      .apb_pwdata    (u_apb_if.pwdata),
      .apb_pstrb     (u_apb_if.pstrb),
      .apb_pprot     (u_apb_if.pprot),
      .apb_pready    (u_apb_if.pready),
      .apb_prdata    (u_apb_if.prdata),
      .apb_pslverr   (u_apb_if.pslverr),
      .irq           (u_apb_if.irq),
      .clk           (clk),
      .rst_n         (u_l_if.rst_n),
      .lx_rst_n      (u_l_if.lx_rst_n),
      .remote        (u_remote),
      .ctrl          (u_l_if.ctrl),
      .status        (u_l_if.status),
      .events        (u_l_if.events),
      .err_reports   (u_l_if.err_reports),
      .err_coincident(u_l_if.err_coincident),
      .mbox_go       (u_l_if.mbox_go),
      .mbox_req      (u_l_if.mbox_req),
      .mbox_done     (u_l_if.mbox_done),
      .mbox_rsp      (u_l_if.mbox_rsp),
      .margin_ctrl   (u_l_if.margin_ctrl),
      .margin_status (u_l_if.margin_status),
      .margin_events (u_l_if.margin_events)
  );

  // Every input is driven from time 0; the resets are asserted until the test releases them.
  initial begin
    u_apb_if.p_rst_pin = 1'b0;
    u_l_if.l_rst_pin = 1'b0;
    test = new(u_apb_if, u_l_if, u_remote, RF);
    test.run();
    $finish;
  end

  // Watchdog in lclk cycles.
  initial wd_cycles = 0;

  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == WATCHDOG_LCYC) begin
      $display("TEST FAILED: watchdog, %0d lclk cycles without the end of the test", wd_cycles);
      $finish;
    end
  end

endmodule
