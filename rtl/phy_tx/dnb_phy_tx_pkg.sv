// dnb_phy_tx_pkg: elaboration-time tables of the logical PHY transmit unit.
// Holds the valid-lane code of a strobe and the source byte of every logical lane byte in each
// striping combination (active width and module count). The combinations themselves, the LFSR
// masks and the lane-map arithmetic shared with the receive unit are in dnb_phy_pkg. Everything
// follows chapter "Logical PHY"; all divisions are by powers of two.
package dnb_phy_tx_pkg;

  import dnb_phy_pkg::*;

  // Valid-lane code of one strobe (the lane word is VALID_IDLE, VALID_FIRST or VALID_DATA).
  typedef enum logic [1:0] {
    VCODE_IDLE  = 2'd0,
    VCODE_FIRST = 2'd1,
    VCODE_DATA  = 2'd2
  } vcode_e;

  localparam int LOG2G_W = 2;  // log2 of the gearbox ratio, 0..3

  // Slice byte s that feeds byte j of logical lane i of module m in combination k, or -1 when
  // the lane is not active there: s = i + L*m + L*M*j, for i < L and m < M (N data lanes).
  function automatic int stripe_src_byte(int num_modules, int n, int k, int m, int i, int j);
    int lanes;
    int mods;
    lanes = n / (1 << combo_width(num_modules, k));
    mods  = 1 << combo_log2m(num_modules, k);
    if (!combo_valid(num_modules, k) || i >= lanes || m >= mods) return -1;
    return i + lanes * m + lanes * mods * j;
  endfunction

endpackage
