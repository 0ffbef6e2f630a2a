// dnb_tx_wconv_ax: s_axi AW or AR split into pieces of a narrower partner's width.
//
// Function: ratio 1 (narrow_log2 = 0, nothing held): the request passes to the intake unchanged
//   through a multiplexer, with no register (bypass). Otherwise the request is taken into a
//   register and planned (chapter "Protocol layer", section "Data-width conversion", DW8 to
//   DW13): a request with AxSIZE above the partner's beat that passes the AXI rule checks is
//   split into pieces of the partner's full width (INCR: one INCR; WRAP: one WRAP when it has at
//   most 16 narrow beats, else two INCR; FIXED of N beats: N INCR), AxLOCK cleared; any other
//   request is one piece, unchanged. Pieces are offered one per cycle, in order; each carries its
//   records (piece_last, the W path descriptor, the read record). A piece of a request planned
//   under another epoch or ratio than the current one is marked stale: the intake answers it
//   locally, so no piece planned for one partner reaches another.
// Latency: bypass: none. Split: the request is taken on edge t, its first piece offered from
//   t + 1; each piece handshake on edge u offers the next piece from u + 1, and the last one takes
//   the next request on the same edge (one piece per cycle).
// Handshakes: in valid/ready, ready a function of registers (and of out_ready, itself a function
//   of registers, in bypass); out valid/ready; the outputs hold until the handshake.
// Reset: synchronous; nothing held. Plan registers are not reset.
module dnb_tx_wconv_ax #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Domain state: run flag, aclk copy of the ratio
    input  logic                                              run,
    input  logic                 [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    input  logic                 [   dnb_tx_pkg::EPOCH_W-1:0] epoch,
    // Original request (s_axi AW, or the AR register slice)
    input  logic                                              in_valid,
    output logic                                              in_ready,
    input  logic                 [          CFG.axi_id_w-1:0] in_id,
    input  logic                 [        CFG.axi_addr_w-1:0] in_addr,
    input  logic                 [                       7:0] in_len,
    input  logic                 [                       2:0] in_size,
    input  logic                 [                       1:0] in_burst,
    input  logic                                              in_lock,
    input  logic                 [                       3:0] in_cache,
    input  logic                 [                       2:0] in_prot,
    input  logic                 [                       3:0] in_qos,
    input  logic                 [                       3:0] in_region,
    input  logic                 [        CFG.axi_user_w-1:0] in_user,
    // Piece toward the AW or AR intake
    output logic                                              out_valid,
    input  logic                                              out_ready,
    output logic                 [          CFG.axi_id_w-1:0] out_id,
    output logic                 [        CFG.axi_addr_w-1:0] out_addr,
    output logic                 [                       7:0] out_len,
    output logic                 [                       2:0] out_size,
    output logic                 [                       1:0] out_burst,
    output logic                                              out_lock,
    output logic                 [                       3:0] out_cache,
    output logic                 [                       2:0] out_prot,
    output logic                 [                       3:0] out_qos,
    output logic                 [                       3:0] out_region,
    output logic                 [        CFG.axi_user_w-1:0] out_user,
    // Piece records
    output logic                                              out_piece_last,
    output logic                                              out_stale,
    output dnb_tx_pkg::conv_w_t                               out_wdesc,
    output dnb_tx_pkg::conv_rd_t                              out_rd_conv
);

  localparam int ADDR_W = CFG.axi_addr_w;
  localparam int CA_W = dnb_tx_pkg::CONV_ADDR_W;
  localparam int OFF_W = dnb_tx_pkg::PAGE_OFFSET_W;
  localparam int CNT_W = 5;  // pieces of one request: at most 16 (FIXED)
  localparam logic [2:0] LOG2_BEAT = dnb_tx_pkg::max_axi_size(CFG.axi_data_w);
  localparam logic [CA_W-1:0] NO_WRAP = '1;

  if (ADDR_W < OFF_W) begin : g_bad_addr_w
    $error("dnb_tx_wconv_ax: the address must cover the 4 KB page offset");
  end
  if (CFG.axi_data_w > (8 << CA_W)) begin : g_bad_data_w
    $error("dnb_tx_wconv_ax: beat wider than the conversion address field");
  end

  // One piece as offered
  typedef struct packed {
    logic [OFF_W-1:0] addr_lo;    // page offset; the bits above are the original's
    logic [7:0]       len;
    logic [1:0]       burst;
    logic [7:0]       wide_len;
    logic [CA_W-1:0]  wrap_mask;
  } piece_t;

  // Plan of the request being split
  typedef struct packed {
    logic [CFG.axi_id_w-1:0]           id;
    logic [ADDR_W-1:0]                 addr;
    logic [2:0]                        size;        // AxSIZE of every piece
    logic                              lock;
    logic [3:0]                        cache;
    logic [2:0]                        prot;
    logic [3:0]                        qos;
    logic [3:0]                        region;
    logic [CFG.axi_user_w-1:0]         user;
    logic [2:0]                        orig_size;
    logic [2:0]                        w_size;      // size of the original beats for the W path
    logic                              fixed;
    logic [2:0]                        chunk_log2;
    logic [dnb_pkg::NARROW_LOG2_W-1:0] narrow;      // ratio the plan was made for
    logic [dnb_tx_pkg::EPOCH_W-1:0]    epoch;       // epoch the plan was made in
    piece_t                            first;
    piece_t                            second;      // second piece of a WRAP split into two INCR
  } plan_t;

  // Planning (combinational, from the request at the input)
  logic                     [      2:0] chunk_log2;
  dnb_tx_pkg::rule_result_t             rule;
  logic                                 split;
  logic                     [      1:0] size_ratio_log2;
  logic                     [     12:0] beats;  // AxLEN + 1
  logic                     [     12:0] narrow_beats;  // beats << size_ratio_log2
  logic                     [      2:0] skip;  // chunks of the first beat below its address
  logic                     [      6:0] beat_mask;  // 2^AxSIZE - 1, low address bits
  logic                     [     12:0] region_bytes;  // WRAP: (AxLEN + 1) << AxSIZE
  logic                     [     12:0] region_off;  // WRAP: AxADDR offset in the region
  logic                     [     12:0] upper_bytes;  // WRAP: bytes from AxADDR to the region's end
  plan_t                                plan_d;
  logic                     [CNT_W-1:0] pieces_d;
  logic                                 two_d;

  // State
  logic                                 hold_q;
  logic                     [CNT_W-1:0] left_q;
  logic                                 second_q;
  logic                                 two_q;
  plan_t                                plan_q;
  logic                                 bypass;
  logic                                 out_fire;
  logic                                 last_piece;
  logic                                 load;
  piece_t                               cur;
  // Only the verdict of the rule check matters here; the intake reports the rule.
  logic                                 unused_rule;

  // ---------------------------------------------------------------------------------------------
  // Plan of the request at the input
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    chunk_log2 = LOG2_BEAT - 3'(narrow_log2);
    rule = dnb_tx_pkg::axi_rule_check(LOG2_BEAT, in_addr[OFF_W-1:0], in_len, in_size, in_burst);
    split = (narrow_log2 != '0) && !rule.error && (in_size > chunk_log2);
    unused_rule = ^rule.rule;
    size_ratio_log2 = 2'(in_size - chunk_log2);
    beats = 13'(in_len) + 13'd1;
    narrow_beats = beats << size_ratio_log2;
    beat_mask = 7'((8'd1 << in_size) - 8'd1);
    skip = 3'((in_addr[6:0] & beat_mask) >> chunk_log2);
    region_bytes = beats << in_size;
    region_off = 13'(in_addr[OFF_W-1:0]) & (region_bytes - 13'd1);
    upper_bytes = region_bytes - region_off;
  end

  // Pieces: one for an unsplit request, INCR and WRAP; two for a WRAP with more than 16 narrow
  // beats that does not start at its region's start; AxLEN + 1 for FIXED.
  always_comb begin
    plan_d.id = in_id;
    plan_d.addr = in_addr;
    plan_d.size = split ? chunk_log2 : in_size;
    plan_d.lock = split ? 1'b0 : in_lock;
    plan_d.cache = in_cache;
    plan_d.prot = in_prot;
    plan_d.qos = in_qos;
    plan_d.region = in_region;
    plan_d.user = in_user;
    plan_d.orig_size = in_size;
    // An unsplit beat is one chunk: its size never exceeds the chunk (rule breakers included).
    plan_d.w_size = (split || (in_size <= chunk_log2)) ? in_size : chunk_log2;
    plan_d.fixed = (in_burst == dnb_pkg::AXI_BURST_FIXED);
    plan_d.chunk_log2 = chunk_log2;
    plan_d.narrow = narrow_log2;
    plan_d.epoch = epoch;
    plan_d.first.addr_lo = in_addr[OFF_W-1:0];
    plan_d.first.len = in_len;
    plan_d.first.burst = in_burst;
    plan_d.first.wide_len = in_len;
    plan_d.first.wrap_mask = (in_burst == dnb_pkg::AXI_BURST_WRAP) ? CA_W'(region_bytes - 13'd1) :
        NO_WRAP;
    plan_d.second = plan_d.first;
    pieces_d = CNT_W'(1'b1);
    two_d = 1'b0;
    if (split) begin
      plan_d.first.burst = dnb_pkg::AXI_BURST_INCR;
      plan_d.first.wrap_mask = NO_WRAP;
      case (in_burst)
        dnb_pkg::AXI_BURST_WRAP: begin
          if (narrow_beats <= 13'd16) begin
            plan_d.first.burst     = dnb_pkg::AXI_BURST_WRAP;
            plan_d.first.len       = 8'(narrow_beats - 13'd1);
            plan_d.first.wrap_mask = CA_W'(region_bytes - 13'd1);
          end else if (region_off == '0) begin
            plan_d.first.len = 8'(narrow_beats - 13'd1);
          end else begin
            plan_d.first.len        = 8'((upper_bytes >> chunk_log2) - 13'd1);
            plan_d.first.wide_len   = 8'((upper_bytes >> in_size) - 13'd1);
            plan_d.second.addr_lo   = in_addr[OFF_W-1:0] & ~OFF_W'(region_bytes - 13'd1);
            plan_d.second.burst     = dnb_pkg::AXI_BURST_INCR;
            plan_d.second.len       = 8'((region_off >> chunk_log2) - 13'd1);
            plan_d.second.wide_len  = 8'((region_off >> in_size) - 13'd1);
            plan_d.second.wrap_mask = NO_WRAP;
            pieces_d                = CNT_W'(2'd2);
            two_d                   = 1'b1;
          end
        end
        dnb_pkg::AXI_BURST_FIXED: begin
          plan_d.first.len      = 8'((13'd1 << size_ratio_log2) - 13'(skip) - 13'd1);
          plan_d.first.wide_len = '0;
          pieces_d              = CNT_W'(beats);
        end
        default: begin
          plan_d.first.len = 8'(narrow_beats - 13'(skip) - 13'd1);
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Hold and sequence
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    bypass     = (narrow_log2 == '0) && !hold_q;
    last_piece = (left_q == CNT_W'(1'b1));
    out_fire   = hold_q && out_ready;
    in_ready   = bypass ? out_ready : (run && (!hold_q || (out_fire && last_piece)));
    load       = !bypass && in_valid && in_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q   <= 1'b0;
      left_q   <= '0;
      second_q <= 1'b0;
      two_q    <= 1'b0;
    end else if (load) begin
      hold_q   <= 1'b1;
      left_q   <= pieces_d;
      second_q <= 1'b0;
      two_q    <= two_d;
    end else if (out_fire) begin
      hold_q   <= !last_piece;
      left_q   <= left_q - CNT_W'(1'b1);
      second_q <= two_q;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      plan_q <= plan_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs: the request itself in bypass, else the current piece
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    cur = second_q ? plan_q.second : plan_q.first;
    if (bypass) begin
      out_valid              = in_valid;
      out_id                 = in_id;
      out_addr               = in_addr;
      out_len                = in_len;
      out_size               = in_size;
      out_burst              = in_burst;
      out_lock               = in_lock;
      out_cache              = in_cache;
      out_prot               = in_prot;
      out_qos                = in_qos;
      out_region             = in_region;
      out_user               = in_user;
      out_piece_last         = 1'b1;
      out_stale              = 1'b0;
      // Ratio 1: each beat is one chunk of the full width and passes unchanged.
      out_wdesc              = '0;
      out_wdesc.wide_len     = in_len;
      out_wdesc.chunk_log2   = LOG2_BEAT;
      out_wdesc.fixed        = 1'b1;
      out_wdesc.piece_last   = 1'b1;
      out_rd_conv            = '0;
      out_rd_conv.piece_last = 1'b1;
      out_rd_conv.size       = in_size;
      out_rd_conv.orig_size  = in_size;
      out_rd_conv.burst      = in_burst;
      out_rd_conv.addr_lo    = in_addr[CA_W-1:0];
    end else begin
      out_valid              = hold_q;
      out_id                 = plan_q.id;
      out_addr               = plan_q.addr;
      out_addr[OFF_W-1:0]    = cur.addr_lo;
      out_len                = cur.len;
      out_size               = plan_q.size;
      out_burst              = cur.burst;
      out_lock               = plan_q.lock;
      out_cache              = plan_q.cache;
      out_prot               = plan_q.prot;
      out_qos                = plan_q.qos;
      out_region             = plan_q.region;
      out_user               = plan_q.user;
      out_piece_last         = last_piece;
      out_stale              = (plan_q.narrow != narrow_log2) || (plan_q.epoch != epoch);
      out_wdesc.wide_len     = cur.wide_len;
      out_wdesc.addr_lo      = cur.addr_lo[CA_W-1:0];
      out_wdesc.size         = plan_q.w_size;
      out_wdesc.fixed        = plan_q.fixed;
      out_wdesc.wrap_mask    = cur.wrap_mask;
      out_wdesc.chunk_log2   = plan_q.chunk_log2;
      out_wdesc.piece_last   = last_piece;
      out_rd_conv.piece_last = last_piece;
      out_rd_conv.size       = plan_q.size;
      out_rd_conv.orig_size  = plan_q.orig_size;
      out_rd_conv.burst      = cur.burst;
      out_rd_conv.addr_lo    = cur.addr_lo[CA_W-1:0];
    end
  end

endmodule
