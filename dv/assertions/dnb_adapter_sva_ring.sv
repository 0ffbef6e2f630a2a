// dnb_adapter_sva_ring: bound checker of the F68 receive gearbox's word ring (dnb_gearbox_f68_rx;
// chapter "Die-to-die adapter", TG3, TG4 and TG6). Checks that the ring never overflows: every
// RDI word that arrives while the stream runs, and is not older than the oldest word kept, finds
// a free slot (fewer than RX_WORDS words kept); and that every cut reads only words that are in
// the ring (its first word at most RX_WORDS words before the next word to arrive, its last word
// arrived). Records per die in dnb_adapter_sva_ring_pkg the ring depth, the most words held and
// the words lost at a full ring, for the tests. Attached by the bind at the end of this file.
// Latency: none. Handshakes: observes pl_valid and the cut issue.
module dnb_adapter_sva_ring #(
    parameter int RX_WORDS = 8,
    parameter int WIDX_W   = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              run,
    input logic              pl_valid,
    // Ring pointers: next word to arrive, oldest word kept
    input logic [WIDX_W-1:0] wr_word,
    input logic [WIDX_W-1:0] base,
    // Cut issued this cycle, and its first and last word
    input logic              issue,
    input logic [WIDX_W-1:0] cut_word,
    input logic [WIDX_W-1:0] end_word
);

  localparam logic [WIDX_W-1:0] DEPTH = WIDX_W'(RX_WORDS);

  int die_idx;
  logic [WIDX_W-1:0] kept;
  logic [WIDX_W-1:0] cut_age;
  logic [WIDX_W-1:0] end_age;
  logic write;

  initial begin
    die_idx = dnb_adapter_sva_ring_pkg::die_of($sformatf("%m"));
    dnb_adapter_sva_ring_pkg::ring_words[die_idx] = RX_WORDS;
  end

  assign kept    = wr_word - base;
  assign cut_age = wr_word - cut_word;
  assign end_age = wr_word - end_word;
  // A word older than the oldest one kept (zero fill skipped by a jump) is dropped by design.
  assign write   = run && pl_valid && !kept[WIDX_W-1];

  a_ring_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> (kept < DEPTH))
  else
    $error(
        "dnb_adapter_sva_ring: receive ring full (%0d words kept of %0d), an RDI word is lost",
        kept,
        RX_WORDS
    );

  a_cut_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) (run && issue) |->
                   (!cut_age[WIDX_W-1] && cut_age <= DEPTH && !end_age[WIDX_W-1] && end_age != '0))
  else $error("dnb_adapter_sva_ring: a cut reads a word outside the ring");

  // The records of both dies' checkers are one package array, written from a plain always block
  // (an always_ff may be its variable's only writer, and a mixed pair has two checker modules).
  always @(posedge clk) begin
    if (rst_n === 1'b1 && write === 1'b1) begin
      if (kept >= DEPTH) begin
        dnb_adapter_sva_ring_pkg::ring_lost[die_idx]++;
      end else if (int'(kept) + 1 > dnb_adapter_sva_ring_pkg::ring_peak[die_idx]) begin
        dnb_adapter_sva_ring_pkg::ring_peak[die_idx] = int'(kept) + 1;
      end
    end
  end

endmodule

bind dnb_gearbox_f68_rx dnb_adapter_sva_ring #(
    .RX_WORDS(RX_WORDS),
    .WIDX_W  (WIDX_W)
) u_ring_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .run     (run),
    .pl_valid(pl_valid),
    .wr_word (wr_word_q),
    .base    (base_q),
    .issue   (issue),
    .cut_word(cut_word),
    .end_word(end_word)
);
