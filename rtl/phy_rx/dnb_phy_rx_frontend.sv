// dnb_phy_rx_frontend: receive front end of one module: bit alignment, checks, deskew FIFOs.
//
// Function: for every data and spare lane and the valid lane (index P) of the module: bit
//   alignment and lock hunt (dnb_phy_rx_bit_align), the deskew FIFO (dnb_phy_rx_lane_fifo) written
//   with the aligned word at every strobe of the module, and for data and spare lanes the lane ID
//   and PRBS checks (dnb_phy_rx_lane_check). The valid lane's FIFO holds the classification of its
//   aligned word (ones count, VALID_FIRST, VALID_IDLE, VALID_DATA). During the deskew window each
//   bit-locked lane records the FIFO slot of its first position-1 word; the module reports the age
//   of its latest record (words written after it) so that the deskew can read every lane at the
//   same word with the least wait, and sets each recorded lane's read pointer to its slot plus a
//   common offset. The module strobe counter (modulo ALIGN_PERIOD) stamps the lock hunt.
// Latency: aligned word into the FIFO at the strobe; pos1 and the check results one and two
//   cycles after it (the slot and stamp are delayed with them); read data combinational, the
//   word of the strobe itself through the FIFO bypass.
// Handshakes: none.
module dnb_phy_rx_frontend #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int W = dnb_phy_pkg::PHY_WORD_W,
    localparam int PTR_W = dnb_phy_rx_pkg::ptr_w(CFG.deskew_depth)
) (
    // Clock and reset
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Receive words of the module (data and spare lanes, valid lane) and its strobe
    input  logic                                      strobe,
    input  logic                   [    P-1:0][W-1:0] lane_data,
    input  logic                   [    W-1:0]        valid_data,
    // Alignment control from dnb_phy_rx_deskew
    input  logic                                      hunt_start,
    input  logic                                      hunt_en,
    input  logic                                      record_open,
    input  logic                                      set_ptr,
    input  logic                   [PTR_W-1:0]        set_offset,
    input  logic                                      check_en,
    // Read strobe of the receive path
    input  logic                                      rd_stb,
    // Alignment status per lane (index P: the valid lane) and of the module
    output logic                   [      P:0]        locked,
    output logic                   [      P:0]        recorded,
    output logic                   [      P:0]        pos1,
    output logic                   [PTR_W-1:0]        age,
    output logic                                      has_record,
    output logic                   [      P:0]        fifo_err,
    // Deskewed read data
    output logic                   [    P-1:0][W-1:0] rd_data,
    output dnb_phy_rx_pkg::vinfo_t                    rd_vinfo,
    // Pattern checks of the data and spare lanes, valid while chk_valid
    output logic                                      chk_valid,
    output logic                   [    P-1:0]        id_ok,
    output logic                   [    P-1:0]        mirror_ok,
    output logic                   [    P-1:0]        prbs_err
);

  import dnb_phy_pkg::*;
  import dnb_phy_rx_pkg::*;

  localparam int D = CFG.deskew_depth;

  // Module-level strobe pipeline: write pointer, strobe count and their delayed copies
  logic [    PTR_W-1:0] wp_q;
  logic [STB_CNT_W-1:0] cnt_q;
  logic                 stb_d1_q;
  logic [STB_CNT_W-1:0] cnt_d1_q;
  logic [STB_CNT_W-1:0] cnt_d1_prev;
  logic [    PTR_W-1:0] slot_d1_q;
  logic [    PTR_W-1:0] slot_d2_q;
  logic [    PTR_W-1:0] last_slot_q;
  logic                 has_rec_q;
  logic [          P:0] rec_q;
  logic [          P:0] rec_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wp_q      <= '0;
      cnt_q     <= '0;
      cnt_d1_q  <= '0;
      slot_d1_q <= '0;
      stb_d1_q  <= 1'b0;
      slot_d2_q <= '0;
    end else begin
      if (strobe) begin
        wp_q      <= wp_q + 1'b1;
        cnt_q     <= cnt_q + 1'b1;
        cnt_d1_q  <= cnt_q;
        slot_d1_q <= wp_q;
      end
      stb_d1_q  <= strobe;
      slot_d2_q <= slot_d1_q;
    end
  end

  // Count of the strobe before the delayed one (the lanes' SPACE-strobe test), shared
  assign cnt_d1_prev = cnt_d1_q - 1'b1;

  // Records of the deskew window: every record of one cycle comes from the same strobe.
  always_comb begin
    for (int l = 0; l <= P; l++) begin
      rec_d[l] = record_open && pos1[l] && !rec_q[l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_q       <= '0;
      has_rec_q   <= 1'b0;
      last_slot_q <= '0;
    end else if (hunt_start) begin
      rec_q     <= '0;
      has_rec_q <= 1'b0;
    end else begin
      rec_q <= rec_q | rec_d;
      if (|rec_d) begin
        has_rec_q   <= 1'b1;
        last_slot_q <= slot_d2_q;
      end
    end
  end

  // Words written after the latest record (the wait the latest recorded lane has had), counting
  // the word written in this cycle: the read strobe is module 0's strobe, so a module that
  // strobes with it writes the word the read takes through the FIFO bypass.
  assign age        = wp_q - last_slot_q - PTR_W'(!strobe);
  assign has_record = has_rec_q;
  assign recorded   = rec_q;
  assign chk_valid  = stb_d1_q;

  for (genvar l = 0; l <= P; l++) begin : g_lane
    logic [    W-1:0] aligned;
    logic [PTR_W-1:0] slot_q;
    logic             overflow;
    logic             underflow;

    // Slot of the lane's recorded position-1 word
    always_ff @(posedge clk) begin
      if (rec_d[l]) begin
        slot_q <= slot_d2_q;
      end
    end

    if (l < P) begin : g_data
      logic [W-1:0] w_prev;

      dnb_phy_rx_bit_align u_align (
          .clk        (clk),
          .rst_n      (rst_n),
          .strobe     (strobe),
          .raw        (lane_data[l]),
          .stb_d1     (stb_d1_q),
          .cnt_d1     (cnt_d1_q),
          .cnt_d1_prev(cnt_d1_prev),
          .hunt_start (hunt_start),
          .hunt_en    (hunt_en),
          .aligned    (aligned),
          .w_prev     (w_prev),
          .locked     (locked[l]),
          .pos1       (pos1[l])
      );

      dnb_phy_rx_lane_fifo #(
          .WIDTH(W),
          .DEPTH(D)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .we       (strobe),
          .wp       (wp_q),
          .wdata    (aligned),
          .re       (rd_stb),
          .set      (set_ptr && rec_q[l]),
          .set_value(slot_q + set_offset),
          .rdata    (rd_data[l]),
          .check_en (check_en && rec_q[l]),
          .overflow (overflow),
          .underflow(underflow)
      );

      dnb_phy_rx_lane_check #(
          .P   (P),
          .LANE(l)
      ) u_check (
          .clk      (clk),
          .strobe   (strobe),
          .raw      (lane_data[l]),
          .aligned  (aligned),
          .w_prev   (w_prev),
          .id_ok    (id_ok[l]),
          .mirror_ok(mirror_ok[l]),
          .prbs_err (prbs_err[l])
      );
    end else begin : g_valid
      // The valid lane is aligned like a data lane; its PRBS history is not needed.
      logic   [W-1:0] w_prev_unused;
      vinfo_t         vinfo;
      vinfo_t         vinfo_rd;

      dnb_phy_rx_bit_align u_align (
          .clk        (clk),
          .rst_n      (rst_n),
          .strobe     (strobe),
          .raw        (valid_data),
          .stb_d1     (stb_d1_q),
          .cnt_d1     (cnt_d1_q),
          .cnt_d1_prev(cnt_d1_prev),
          .hunt_start (hunt_start),
          .hunt_en    (hunt_en),
          .aligned    (aligned),
          .w_prev     (w_prev_unused),
          .locked     (locked[l]),
          .pos1       (pos1[l])
      );

      always_comb begin
        vinfo.ones = '0;
        for (int k = 0; k < W; k++) begin
          vinfo.ones = vinfo.ones + {{(POPCNT16_W - 1) {1'b0}}, aligned[k]};
        end
        vinfo.is_data  = (aligned == VALID_DATA);
        vinfo.is_idle  = (aligned == VALID_IDLE);
        vinfo.is_first = (aligned == VALID_FIRST);
      end

      dnb_phy_rx_lane_fifo #(
          .WIDTH(VINFO_W),
          .DEPTH(D)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .we       (strobe),
          .wp       (wp_q),
          .wdata    (vinfo),
          .re       (rd_stb),
          .set      (set_ptr && rec_q[l]),
          .set_value(slot_q + set_offset),
          .rdata    (vinfo_rd),
          .check_en (check_en && rec_q[l]),
          .overflow (overflow),
          .underflow(underflow)
      );
      assign rd_vinfo = vinfo_rd;
    end

    assign fifo_err[l] = overflow || underflow;
  end

endmodule
