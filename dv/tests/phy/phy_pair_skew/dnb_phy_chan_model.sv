// dnb_phy_chan_model: lane channel of the logical PHY pair test (transmit AFE ports of one die to
// receive AFE ports of the other).
//
// Function: every data, spare and valid lane is a serial bit stream (bit 0 of a word first in
// time) delayed by its own number of bits (delay = 16 * words + bits); the receive word of a lane
// at each strobe is the 16 bits that arrive in that word time. Data and spare lanes of a module
// with reversed wiring arrive on receive lane P-1-a; valid and track lanes are never reversed.
// err_xor is added to the receive lane words of the current cycle (bit-error injection); a
// receive data or spare lane with its stuck0 bit set reads 0 (a dead lane). The
// track lane is passed with its word boundary (the receiver does not align it). Each module's
// receive strobe follows the transmit strobe by one cycle plus lag[m] cycles.
// Latency: 1 + lag[m] cycles plus the lane delay.
// Handshakes: none.
module dnb_phy_chan_model #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int W = CFG.word_w,
    localparam int NL = NM * P + NM,
    localparam int DLY_W = 9
) (
    // Clock
    input  logic                         clk,
    // Transmit side (from the transmitting die's AFE ports)
    input  logic [NM*P*W-1:0]            tx_data,
    input  logic [  NM*W-1:0]            tx_valid,
    input  logic [  NM*W-1:0]            tx_track,
    input  logic                         tx_strobe,
    // Channel configuration: per-lane delay in bits (data and spare lanes m*P+a, valid NM*P+m),
    // reversed wiring and strobe lag per module, error injection
    input  logic [    NL-1:0][DLY_W-1:0] delay,
    input  logic [    NM-1:0]            reversed,
    input  logic [    NM-1:0]            lag,
    input  logic [NM*P*W-1:0]            err_xor,
    input  logic [  NM*P-1:0]            stuck0,
    // Receive side (to the receiving die's AFE ports)
    output logic [NM*P*W-1:0]            rx_data,
    output logic [  NM*W-1:0]            rx_valid,
    output logic [  NM*W-1:0]            rx_track,
    output logic [    NM-1:0]            rx_strobe
);
  localparam int SR_W = 320;

  logic [NL-1:0][SR_W-1:0] sr;
  logic [NM*P*W-1:0] d0;
  logic [NM*P*W-1:0] d1;
  logic [NM*W-1:0] v0;
  logic [NM*W-1:0] v1;
  logic [NM*W-1:0] t0;
  logic [NM*W-1:0] t1;
  logic s0;
  logic s1;

  initial begin
    for (int k = 0; k < NL; k++) sr[k] = '0;
  end

  always @(posedge clk) begin
    logic [NL-1:0][SR_W-1:0] n;
    n = sr;
    if (tx_strobe) begin
      for (int m = 0; m < NM; m++) begin
        for (int a = 0; a < P; a++) begin
          n[m*P+a] = {tx_data[(m*P+a)*W+:W], sr[m*P+a][SR_W-1:W]};
        end
        n[NM*P+m] = {tx_valid[m*W+:W], sr[NM*P+m][SR_W-1:W]};
      end
      for (int m = 0; m < NM; m++) begin
        for (int a = 0; a < P; a++) begin
          int x;
          x = reversed[m] ? P - 1 - a : a;
          d0[(m*P+x)*W+:W] <= n[m*P+a][SR_W-W-int'(delay[m*P+a])+:W];
        end
        v0[m*W+:W] <= n[NM*P+m][SR_W-W-int'(delay[NM*P+m])+:W];
      end
      t0 <= tx_track;
    end
    sr <= n;
    s0 <= tx_strobe;
    s1 <= s0;
    d1 <= d0;
    v1 <= v0;
    t1 <= t0;
  end

  logic [NM*P*W-1:0] alive;

  always_comb begin
    for (int k = 0; k < NM * P; k++) alive[k*W+:W] = {W{!stuck0[k]}};
  end

  for (genvar m = 0; m < NM; m++) begin : g_mod
    assign rx_data[m*P*W+:P*W] = ((lag[m] ? d1[m*P*W+:P*W] : d0[m*P*W+:P*W]) ^
                                  err_xor[m*P*W+:P*W]) & alive[m*P*W+:P*W];
    assign rx_valid[m*W+:W] = lag[m] ? v1[m*W+:W] : v0[m*W+:W];
    assign rx_track[m*W+:W] = lag[m] ? t1[m*W+:W] : t0[m*W+:W];
    assign rx_strobe[m] = lag[m] ? s1 : s0;
  end

endmodule
