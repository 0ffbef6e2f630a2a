// dnb_regs_tb_lclk_if: lclk side of the register block unit testbench: the lclk reset pin (before
// its synchronizer), the synchronized resets, a count of lclk cycles since the domain reset was
// released (the reference for the TIME counter), and the unit-facing records (ctrl, status,
// events, error reports, mailbox, margin region). The unit agent drives the inputs after a
// falling edge of clk and samples the outputs at falling edges.
interface dnb_regs_tb_lclk_if (
    input logic clk
);
  logic l_rst_pin;  // lclk domain reset input, asynchronous, active low
  logic rst_n;  // synchronized lclk domain reset
  logic lx_rst_n;  // crossing reset synchronized into lclk
  longint unsigned lcyc;  // rising edges of clk with rst_n high since its release
  dnb_reg_pkg::ctrl_t ctrl;
  dnb_reg_pkg::status_t status;
  dnb_reg_pkg::events_t events;
  dnb_reg_pkg::err_reports_t err_reports;
  logic [3:0] err_coincident;
  logic mbox_go;
  dnb_reg_pkg::mbox_req_t mbox_req;
  logic mbox_done;
  dnb_reg_pkg::mbox_rsp_t mbox_rsp;
  // Margin region toward and from the logical PHY
  dnb_margin_pkg::margin_ctrl_t margin_ctrl;
  dnb_margin_pkg::margin_status_t margin_status;
  dnb_margin_pkg::margin_events_t margin_events;

  initial lcyc = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      lcyc <= 0;
    end else begin
      lcyc <= lcyc + 1;
    end
  end
endinterface
