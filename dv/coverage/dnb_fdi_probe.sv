// dnb_fdi_probe: passive probe on the FDI of one DUT (bound into dnb_d2d_top by dnb_cov_bind):
// reports every transmit handshake (lp_valid and pl_trdy) and every receive beat (pl_valid) at
// the rising lclk edge to dnb_fdi_probe_db, under the die index taken from the instance path
// (u_die_a or u_die_b of the two-die testbench). Counts restart while l_rst_n is low.
// Latency: none (the edge at which the handshake is sampled). Handshakes: observes only.
module dnb_fdi_probe (
    // Clock and reset (lclk)
    input logic clk,
    input logic rst_n,
    // FDI transmit handshake and receive valid
    input logic lp_valid,
    input logic pl_trdy,
    input logic pl_valid
);

  int die_idx = 0;

  // The die of this instance: die B when the path names u_die_b, else die A.
  initial begin
    string path;
    path = $sformatf("%m");
    for (int i = 0; i + 7 <= path.len(); i++) begin
      if (path.substr(i, i + 6) == "u_die_b") die_idx = 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      dnb_cov_pkg::dnb_fdi_probe_db::reset(die_idx);
    end else begin
      if (lp_valid === 1'b1 && pl_trdy === 1'b1) dnb_cov_pkg::dnb_fdi_probe_db::tx(die_idx);
      if (pl_valid === 1'b1) dnb_cov_pkg::dnb_fdi_probe_db::rx(die_idx);
    end
  end

endmodule
