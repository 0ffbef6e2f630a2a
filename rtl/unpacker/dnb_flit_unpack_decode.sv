// dnb_flit_unpack_decode: stage 1 of the flit unpacker: ID check and header tables.
// Function: checks the protocol ID (0) and stack ID (stack_id) of each received flit; a flit that
//   fails is dropped (evt_unsupported_id) and reported to stage 2, which then discards the message
//   in progress. For an accepted flit it decodes every unit as if a header started there: PAD,
//   reserved type, class and message length (dnb_pkg::msg_units_narrow: W, R and stream lengths
//   per data-width ratio are elaboration constants, selected with the registered narrow_log2, so
//   the ratio adds no logic level to the hop chain), and the position where the next
//   header would start (or how many units the message takes from the next flit). Composing these
//   tables gives, for every possible start position of the first header (0, or the units a
//   message in progress still needs), the positions of headers 1 to 3 and of the end of the 4th
//   message, plus the decoded header at each of them. Stage 2 then needs one table lookup with
//   the start position it learns from the previous flit, so the chain of four dependent length
//   decodes never sits in the cycle that carries the message in progress from flit to flit.
// Latency: 1 cycle (outputs registered). Handshakes: none (no backpressure on the FDI).
module dnb_flit_unpack_decode #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int S = dnb_pkg::fdi_units(CFG),
    localparam int M = dnb_pkg::max_msg_units(CFG),
    localparam int UW = dnb_pkg::UNIT_W,
    localparam int LEN_W = $clog2(M + 1),
    localparam int POS_W = $clog2(S + 1),  // positions 0..S, carries below M <= S
    localparam int STARTS = (M < S) ? M : S,
    localparam int HOPS = dnb_pkg::MAX_HDRS_PER_FLIT,
    localparam int HOP_W = POS_W + 3,
    localparam int INFO_W = LEN_W + 4
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Control
    input logic run,
    input logic is_f256,
    input logic is_fec,  // F256 with FEC: 30 payload units (implies is_f256)
    input logic is_f68,
    input logic [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,  // registered, fixed while up
    input logic stack_id,
    // FDI receive
    input logic pl_valid,
    input logic [S-1:0][UW-1:0] pl_data,
    input logic [1:0] pl_proto_id,
    input logic pl_stack_id,
    // Decoded flit toward stage 2 (registered)
    output logic flit_valid,  // accepted flit
    output logic flit_drop,  // flit dropped for its IDs
    output logic [S-1:0][UW-1:0] flit_units,
    output logic [HOPS-1:0][STARTS-1:0][HOP_W-1:0] hop_tab,  // hop j+1 from each start
    output logic [HOPS-1:0][STARTS-1:0][INFO_W-1:0] info_tab,  // header j from each start
    output logic [S-1:0] unit_pad,  // unit is zero-type (PAD)
    // Event
    output logic evt_unsupported_id
);

  import dnb_pkg::*;

  localparam int OFF_W = $clog2(S);
  localparam int NLEN = 5;  // length classes: 1, 2, 1+D, 1+D+S, 1+D+2S units
  // Data-width ratios this die converts: its beat may be 1, 2 or 4 times the partner's, never
  // below the narrowest protocol width (256 bits).
  localparam int AXI_DATA_W_MIN = 256;
  localparam int NARROW_N = $clog2(CFG.axi_data_w / AXI_DATA_W_MIN) + 1;
  localparam int P_F256 = F256_PAYLOAD_UNITS;
  localparam int P_FEC = F256_FEC_PAYLOAD_UNITS;
  localparam int P_F68 = F68_PAYLOAD_UNITS;
  localparam int P_RAW = S;

  // Position after a header: a header position in the flit, or the units the message takes
  // from the next flit (exit), or none (PAD or reserved type: stop; err for reserved).
  typedef struct packed {
    logic             stop;
    logic             err;
    logic             exit;
    logic [POS_W-1:0] pos;
  } hop_t;

  // A unit decoded as a header.
  typedef struct packed {
    logic             pad;
    logic             rsvd;
    msg_class_e       cls;
    logic [LEN_W-1:0] len;
  } info_t;

  if ($bits(hop_t) != HOP_W || $bits(info_t) != INFO_W) begin : g_bad_width
    $error("dnb_flit_unpack_decode: table entry widths disagree");
  end

  // Length of class v at data-width ratio 2**n (D data units and SU strobe units per beat).
  function automatic int len_of_class(input int v, input int n);
    int d;
    int su;
    d  = data_units_narrow(CFG, n);
    su = strb_units_narrow(CFG, n);
    case (v)
      0:       return 1;
      1:       return 2;
      2:       return 1 + d;
      3:       return 1 + d + su;
      default: return 1 + d + 2 * su;
    endcase
  endfunction

  // One-hot ratio select (a ratio this die does not convert selects ratio 1).
  logic [NARROW_N-1:0] ratio_sel;

  always_comb begin
    ratio_sel = '0;
    for (int n = 0; n < NARROW_N; n++) begin
      ratio_sel[n] = (int'(narrow_log2) == n);
    end
    if (ratio_sel == '0) begin
      ratio_sel[0] = 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // ID check
  // -----------------------------------------------------------------------------------------

  logic id_ok;
  logic take;

  assign id_ok = (pl_proto_id == PROTO_ID_DANUBE) && (pl_stack_id == stack_id);
  assign take  = run && pl_valid && id_ok;

  // -----------------------------------------------------------------------------------------
  // Per-unit header decode and the first hop
  // -----------------------------------------------------------------------------------------

  info_t [S-1:0]           info;
  logic  [S-1:0][NLEN-1:0] len_class;
  hop_t  [S-1:0]           hop1;

  always_comb begin
    for (int u = 0; u < S; u++) begin
      // Header fields that set the length: type [3:0], keep present [5], strobe present [6].
      msg_type_e mtype;
      logic      keep_present;
      logic      strb_present;
      mtype        = msg_type_e'(pl_data[u][3:0]);
      keep_present = pl_data[u][5];
      strb_present = pl_data[u][6];
      info[u].pad  = (pl_data[u][3:0] == 4'd0);
      info[u].rsvd = pl_data[u][3];
      info[u].cls  = msg_class(mtype);
      len_class[u] = '0;
      case (mtype)
        MSG_B, MSG_CREDIT: len_class[u][0] = 1'b1;
        MSG_AW, MSG_AR:    len_class[u][1] = 1'b1;
        MSG_R:             len_class[u][2] = 1'b1;
        MSG_W: begin
          len_class[u][2] = !keep_present;
          len_class[u][3] = keep_present;
        end
        MSG_STREAM: begin
          len_class[u][2] = !keep_present && !strb_present;
          len_class[u][3] = keep_present != strb_present;
          len_class[u][4] = keep_present && strb_present;
        end
        MSG_PAD:           ;
        default:           ;
      endcase
      // Length: AND-OR of the constants of the length class and ratio (PAD and reserved: 0).
      info[u].len = '0;
      for (int v = 0; v < NLEN; v++) begin
        for (int n = 0; n < NARROW_N; n++) begin
          if (len_class[u][v] && ratio_sel[n]) begin
            info[u].len = info[u].len | LEN_W'(unsigned'(len_of_class(v, n)));
          end
        end
      end
    end
  end

  // Next header position for a header at u: u + len is a constant for each length class, and
  // whether it leaves the flit depends only on the format; select among constants.
  always_comb begin
    for (int u = 0; u < S; u++) begin
      hop1[u]      = '0;
      hop1[u].stop = info[u].pad || info[u].rsvd;
      hop1[u].err  = info[u].rsvd;
      for (int v = 0; v < NLEN; v++) begin
        for (int n = 0; n < NARROW_N; n++) begin
          int sum;
          int p;
          sum = u + len_of_class(v, n);
          if (is_fec) begin
            p = P_FEC;
          end else if (is_f256) begin
            p = P_F256;
          end else if (is_f68) begin
            p = P_F68;
          end else begin
            p = P_RAW;
          end
          if (len_class[u][v] && ratio_sel[n]) begin
            if (sum >= p) begin
              hop1[u].exit = 1'b1;
              hop1[u].pos  = POS_W'(unsigned'(sum - p));
            end else begin
              hop1[u].pos = POS_W'(unsigned'(sum));
            end
          end
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Composed hops
  // -----------------------------------------------------------------------------------------

  // Follow one table from an entry: a stop or exit stays; a position looks the table up.
  function automatic hop_t follow(input hop_t [S-1:0] tab, input hop_t e);
    if (e.stop || e.exit) begin
      return e;
    end
    return tab[e.pos[OFF_W-1:0]];
  endfunction

  // Header decoded where an entry points (meaningful only when the entry is a position).
  function automatic info_t info_at(input info_t [S-1:0] tab, input logic [OFF_W-1:0] pos);
    return tab[pos];
  endfunction

  hop_t  [S-1:0] hop2;
  info_t [S-1:0] info1;

  always_comb begin
    for (int u = 0; u < S; u++) begin
      hop2[u]  = follow(hop1, hop1[u]);
      info1[u] = info_at(info, hop1[u].pos[OFF_W-1:0]);
    end
  end

  hop_t  [HOPS-1:0][STARTS-1:0] hop_d;
  info_t [HOPS-1:0][STARTS-1:0] info_d;

  always_comb begin
    for (int u = 0; u < STARTS; u++) begin
      hop_d[0][u]  = hop1[u];
      hop_d[1][u]  = hop2[u];
      hop_d[2][u]  = follow(hop1, hop2[u]);
      hop_d[3][u]  = follow(hop2, hop2[u]);
      info_d[0][u] = info[u];
      info_d[1][u] = info1[u];
      info_d[2][u] = info_at(info, hop2[u].pos[OFF_W-1:0]);
      info_d[3][u] = info_at(info1, hop2[u].pos[OFF_W-1:0]);
    end
  end

  logic [S-1:0] pad_d;

  always_comb begin
    for (int u = 0; u < S; u++) begin
      pad_d[u] = info[u].pad;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------

  logic flit_valid_q;
  logic flit_drop_q;
  logic evt_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flit_valid_q <= 1'b0;
      flit_drop_q  <= 1'b0;
      evt_id_q     <= 1'b0;
    end else begin
      flit_valid_q <= take;
      flit_drop_q  <= run && pl_valid && !id_ok;
      evt_id_q     <= pl_valid && !id_ok;
    end
  end

  // The flit registers run on a copy of clk gated by take: no write-enable multiplexer on their
  // bits.
  logic take_clk;

  dnb_clk_gate u_take_clk_gate (
      .clk    (clk),
      .en     (take),
      .test_en(1'b0),
      .gclk   (take_clk)
  );

  always_ff @(posedge take_clk) begin
    flit_units <= pl_data;
    hop_tab    <= hop_d;
    info_tab   <= info_d;
    unit_pad   <= pad_d;
  end

  assign flit_valid         = flit_valid_q;
  assign flit_drop          = flit_drop_q;
  assign evt_unsupported_id = evt_id_q;

endmodule
