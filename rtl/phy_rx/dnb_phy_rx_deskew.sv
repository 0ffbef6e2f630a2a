// dnb_phy_rx_deskew: deskew and module alignment controller of the receive path.
//
// Function: chapter "Logical PHY", "Deskew FIFOs and module alignment". On start (a compare in
//   CMP_ALIGN or CMP_ALIGN_PRBS) the lanes hunt for bit lock. Once every expected lane is locked,
//   or ALIGN_HUNT_STROBES (2 periods and a margin) after the start, the deskew is armed: the
//   first position-1 word of a bit-locked lane after a quiet run of Dlim + 2 read strobes without
//   one (so never while one marker instance is still arriving across the lanes) opens a window
//   of Dlim + 1 read strobes (Dlim = min(D, 32) - 4), in which every bit-locked lane records the
//   slot of its first position-1 word: a lane Dlim words behind the earliest records in the last
//   of them. After the window, at one read strobe (measure) the least age over the
//   modules' latest records (words written since) is taken, and at the next (set) every recorded
//   lane's read pointer is set to its slot plus that age plus 2, the slot the lane reads at the
//   following read strobe: all lanes then read the same word, the latest lane the word it writes
//   in that cycle (FIFO write bypass; the ages count the word a module writes at the read
//   strobe). The read-side ALIGN position counter restarts with the position of that word.
//   align_done stays high until a FIFO over- or underflow on a recorded lane or a new start.
//   Without a window 2 periods after arming the alignment fails (every lane unaligned).
// Latency: align_done rises in the cycle after the set read strobe; finished pulses with it or
//   with the failure.
// Handshakes: none; all strobe counts are read strobes.
module dnb_phy_rx_deskew #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int PTR_W = dnb_phy_rx_pkg::ptr_w(CFG.deskew_depth)
) (
    // Clock and reset
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Start of an alignment (pulse) and the read strobe
    input  logic                                           start,
    input  logic                                           rd_stb,
    // Lane status: every expected lane locked, any position-1 word of a locked lane, any FIFO
    // over- or underflow on a recorded lane, the modules' record ages
    input  logic                                           all_locked,
    input  logic                                           pos1_any,
    input  logic                                           fifo_err_any,
    input  logic [                      NM-1:0][PTR_W-1:0] age,
    input  logic [                      NM-1:0]            has_record,
    // Lane control
    output logic                                           hunt_start,
    output logic                                           hunt_en,
    output logic                                           record_open,
    output logic                                           set_ptr,
    output logic [                   PTR_W-1:0]            set_offset,
    output logic                                           check_en,
    // Status
    output logic                                           align_done,
    output logic                                           finished,
    output logic                                           failed,
    output logic [dnb_phy_pkg::ALIGN_POS_W-1:0]            rd_pos
);

  import dnb_phy_pkg::*;
  import dnb_phy_rx_pkg::*;

  localparam int DLIM = deskew_limit(CFG.deskew_depth);
  // Read strobes of the window after the one that opens it: the position-1 words of one marker
  // instance arrive over Dlim + 1 read strobes (skew limit Dlim words).
  localparam int WIN_W = $clog2(DLIM + 1);
  localparam logic [WIN_W-1:0] WIN_LAST = WIN_W'(unsigned'(DLIM));
  localparam logic [PERIOD_CNT_W-1:0] HUNT_END = PERIOD_CNT_W'(unsigned'(ALIGN_HUNT_STROBES));
  localparam logic [PERIOD_CNT_W-1:0] GIVEUP = PERIOD_CNT_W'(unsigned'(ALIGN_GIVEUP_STROBES));
  localparam logic [ALIGN_POS_W-1:0] POS_AFTER_SET = ALIGN_POS_W'(3'd3);
  // Read strobes without a position-1 word before a window may open: more than the spread of one
  // marker instance over the lanes (Dlim), less than the gap between instances (64 - Dlim - 1).
  localparam int QUIET = DLIM + 2;
  localparam int QUIET_W = $clog2(QUIET + 1);
  localparam logic [QUIET_W-1:0] QUIET_V = QUIET_W'(unsigned'(QUIET));

  if (DLIM < 1) begin : g_bad_depth
    $error("dnb_phy_rx_deskew: deskew_depth too small for a skew limit");
  end
  if (QUIET >= ALIGN_PERIOD - DLIM - 1) begin : g_bad_quiet
    $error("dnb_phy_rx_deskew: the quiet run does not fit between two ALIGN marker instances");
  end

  deskew_state_e                    state_q;
  deskew_state_e                    state_d;
  logic          [PERIOD_CNT_W-1:0] period_q;
  logic          [       WIN_W-1:0] win_q;
  logic          [       PTR_W-1:0] amin_q;
  logic          [       PTR_W-1:0] amin_d;
  logic          [ ALIGN_POS_W-1:0] pos_q;
  logic                             finished_q;
  logic          [     QUIET_W-1:0] quiet_q;
  logic                             quiet_ok;

  // A position-1 word after a quiet run: the earliest lane of the next marker instance
  assign quiet_ok = pos1_any && (quiet_q == QUIET_V);

  // Least age over the modules that recorded a lane
  always_comb begin
    logic found;
    found  = 1'b0;
    amin_d = '0;
    for (int m = 0; m < NM; m++) begin
      if (has_record[m] && (!found || age[m] < amin_d)) begin
        amin_d = age[m];
        found  = 1'b1;
      end
    end
  end

  always_comb begin
    state_d = state_q;
    case (state_q)
      DS_HUNT: begin
        if (all_locked || period_q >= HUNT_END) state_d = DS_ARMED;
      end
      DS_ARMED: begin
        if (quiet_ok) begin
          state_d = DS_WINDOW;
        end else if (period_q >= GIVEUP) begin
          state_d = DS_FAIL;
        end
      end
      DS_WINDOW: begin
        if (rd_stb && win_q == WIN_LAST) state_d = DS_MEASURE;
      end
      DS_MEASURE: begin
        if (rd_stb) state_d = DS_SET;
      end
      DS_SET: begin
        if (rd_stb) state_d = DS_DONE;
      end
      DS_DONE: begin
        if (fifo_err_any) state_d = DS_IDLE;
      end
      DS_IDLE, DS_FAIL: state_d = state_q;
      default: state_d = DS_IDLE;
    endcase
    if (start) begin
      state_d = DS_HUNT;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= DS_IDLE;
      period_q   <= '0;
      win_q      <= '0;
      amin_q     <= '0;
      pos_q      <= '0;
      finished_q <= 1'b0;
      quiet_q    <= '0;
    end else begin
      if (start || pos1_any) begin
        quiet_q <= '0;
      end else if (rd_stb && quiet_q != QUIET_V) begin
        quiet_q <= quiet_q + 1'b1;
      end
      state_q <= state_d;
      finished_q <= (state_q == DS_SET && state_d == DS_DONE) ||
          (state_q == DS_ARMED && state_d == DS_FAIL);
      if (start) begin
        period_q <= '0;
      end else if (rd_stb && period_q != '1) begin
        period_q <= period_q + 1'b1;
      end
      if (state_q != DS_WINDOW) begin
        win_q <= '0;
      end else if (rd_stb) begin
        win_q <= win_q + 1'b1;
      end
      if (state_q == DS_MEASURE && rd_stb) begin
        amin_q <= amin_d;
      end
      // Position of the word read at the next read strobe
      if (state_q == DS_SET && rd_stb) begin
        pos_q <= ALIGN_POS_W'(amin_q) + POS_AFTER_SET;
      end else if (state_q == DS_DONE && rd_stb) begin
        pos_q <= pos_q + 1'b1;
      end
    end
  end

  assign hunt_start  = start;
  assign hunt_en     = (state_q == DS_HUNT) || (state_q == DS_ARMED) || (state_q == DS_WINDOW);
  assign record_open = (state_q == DS_WINDOW) || (state_q == DS_ARMED && quiet_ok);
  assign set_ptr     = (state_q == DS_SET) && rd_stb;
  assign set_offset  = amin_q + PTR_W'(2'd2);
  assign check_en    = (state_q == DS_DONE);
  assign align_done  = (state_q == DS_DONE);
  assign finished    = finished_q;
  assign failed      = (state_q == DS_FAIL);
  assign rd_pos      = pos_q;

endmodule
