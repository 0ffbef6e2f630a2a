// dnb_gearbox_f68_tx: transmit 68-byte gearbox (chapter "Die-to-die adapter", TG1 and TG2).
// Function: packs F68 flits from the retry engine back to back into RDI words. A granule store of
//   STORE_GRANS 4-byte granules (a power of 2, whole RDI words) takes one flit (17 granules) per
//   cycle at its tail, rotated into place, and sends its head word once complete. When no flit has
//   come for PAUSE_CYCLES cycles and no complete word waits, when a replay starts, or while the
//   LSM closes the stream (stop at a flit boundary), and the position is not a multiple of G, a PDS
//   flit, pads the word with zeros (free granules are kept zero) and sends whole zero words up to
//   the next multiple of G; the next flit starts there. restart returns the stream to offset 0.
//   Where G is above the word, the logical PHY sends a zero word for a slot without lp_valid inside
//   a block, which would split a flit: there the PDS is written, without the wait, in the cycle
//   before the store would lack a complete word, so lp_valid stays high up to the next G. Such a
//   zero word is still counted in the stream position, so a later fill ends at a multiple of G.
// Latency: a flit that completes a word in cycle t is offered on the RDI in cycle t+1.
// Handshakes: flit_valid/flit_ready (flit_ready from registers and the flit's replay flag, never
//   from pl_trdy); RDI lp_valid/pl_trdy, lp_valid and lp_data from registers.
// Throughput: one flit per cycle while the RDI takes a word per cycle and RDI words are 256 bytes;
//   on narrower words the RDI rate limits it (68 bytes need 17 / (rdi_bytes / 4) words).
module dnb_gearbox_f68_tx #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int RDI_W = dnb_pkg::rdi_bytes(CFG) * 8
) (
    // Clock and reset
    input  logic                               clk,
    input  logic                               rst_n,
    // Control from the LSM
    input  logic                               restart,
    input  logic                               open,
    input  logic [dnb_lsm_pkg::RDI_CODE_W-1:0] gran_code,
    output logic                               idle,
    // F68 flits from the retry engine
    input  logic                               flit_valid,
    output logic                               flit_ready,
    input  logic [     dnb_lsm_pkg::F68_W-1:0] flit,
    input  logic                               flit_replay_start,
    // RDI transmit words
    output logic                               lp_valid,
    output logic [                  RDI_W-1:0] lp_data,
    input  logic                               pl_trdy,
    // Event: a PDS flit was written (registered, one cycle)
    output logic                               evt_pds
);

  import dnb_pkg::*;
  import dnb_lsm_pkg::*;

  localparam int WORD_GRANS = rdi_bytes(CFG) / GRAN_BYTES;
  localparam int WORD_SHIFT = $clog2(WORD_GRANS);
  // Room for a partial word, a complete word waiting for the RDI and the next flit.
  localparam int NEED_GRANS = (2 * WORD_GRANS > WORD_GRANS + F68_GRANS) ? 2 * WORD_GRANS :
      WORD_GRANS + F68_GRANS;
  localparam int STORE_WORDS = 1 << $clog2((NEED_GRANS + WORD_GRANS - 1) / WORD_GRANS);
  localparam int STORE_GRANS = STORE_WORDS * WORD_GRANS;
  localparam int STORE_W = STORE_GRANS * GRAN_W;
  localparam int IDX_W = $clog2(STORE_GRANS);
  // The flit is rotated in a space of ROT_GRANS granules (the smallest power of 2 that holds it,
  // at most the store) and repeated over the store; the granule mask picks the copy to write.
  localparam int ROT_GRANS = (STORE_GRANS < (1 << $clog2(
      F68_GRANS
  ))) ? STORE_GRANS : (1 << $clog2(
      F68_GRANS
  ));
  localparam int ROT_W = ROT_GRANS * GRAN_W;
  localparam int ROT_IDX_W = $clog2(ROT_GRANS);
  localparam int HEAD_W = $clog2(STORE_WORDS);
  localparam int CNT_W = IDX_W + 1;
  // Whole zero words of one fill: at most G_MAX / word - 1.
  localparam int ZERO_W = $clog2(G_MAX_GRANS / WORD_GRANS + 1);
  localparam logic [CNT_W-1:0] WORD_CNT = CNT_W'(WORD_GRANS);
  localparam logic [CNT_W-1:0] WORD_MASK_CNT = CNT_W'(WORD_GRANS - 1);
  localparam logic [CNT_W-1:0] FLIT_CNT = CNT_W'(F68_GRANS);
  localparam logic [CNT_W-1:0] ROOM_MAX = CNT_W'(STORE_GRANS - F68_GRANS);
  localparam logic [G_POS_W-1:0] FLIT_POS = G_POS_W'(F68_GRANS);
  localparam logic [G_POS_W:0] WORD_MASK_POS = (G_POS_W + 1)'(WORD_GRANS - 1);
  localparam logic [G_POS_W-1:0] WORD_POS = G_POS_W'(WORD_GRANS);
  localparam logic [HEAD_W-1:0] HEAD_ONE = HEAD_W'(1);
  localparam logic [ZERO_W-1:0] ZERO_ONE = ZERO_W'(1);
  localparam logic [F68_W-1:0] PDS_FLIT = pds_flit();
  // A pause is declared after this many cycles without a flit while the RDI has no complete word
  // to send, so that a single-cycle gap in the retry engine's flit stream costs no PDS and fill.
  localparam int PAUSE_CYCLES = 2;
  localparam int PAUSE_W = $clog2(PAUSE_CYCLES + 1);
  localparam logic [PAUSE_W-1:0] PAUSE_LAST = PAUSE_W'(PAUSE_CYCLES - 1);
  localparam logic [PAUSE_W-1:0] PAUSE_ONE = PAUSE_W'(1);

  if (WORD_GRANS < G_MIN_GRANS || WORD_GRANS > G_MAX_GRANS / 2) begin : g_bad_rdi
    $error("dnb_gearbox_f68_tx: rdi_bytes must be 32 to 256");
  end
  if (STORE_WORDS < 2) begin : g_bad_store
    $error("dnb_gearbox_f68_tx: the granule store needs at least two words");
  end

  // Control state
  logic [CNT_W-1:0] count_q;  // granules stored, head word first
  logic [HEAD_W-1:0] head_q;  // word of the store that goes out next
  logic [IDX_W-1:0] tail_q;  // granule where the next flit is written
  logic [G_POS_W-1:0] pos_q;  // stream position modulo the widest G
  logic [ZERO_W-1:0] zero_q;  // zero words still to send after the store drains
  logic evt_pds_q;
  logic [PAUSE_W-1:0] starve_q;  // cycles the stream has waited for a flit
  logic [CNT_W-1:0] count_d;
  logic [HEAD_W-1:0] head_d;
  logic [IDX_W-1:0] tail_d;
  logic [G_POS_W-1:0] pos_d;
  logic [ZERO_W-1:0] zero_d;
  logic [G_POS_W-1:0] wire_q;  // stream position of the next word on the wire, modulo the widest G
  logic [G_POS_W-1:0] wire_d;

  // Datapath: the granule store (granule g in bits [32g+31:32g]); free granules hold zero
  logic [STORE_W-1:0] store_q;

  logic [G_POS_W-1:0] gmask;
  logic aligned;
  logic room;
  logic word_ready;
  logic zero_out;
  logic pop_word;
  logic pop_zero;
  logic write_ok;
  logic starved;
  logic paused;
  logic [CNT_W-1:0] count_left;
  logic short_next;
  logic in_block_next;
  logic urgent;
  logic want_pds;
  logic take;
  logic wr_en;
  logic [F68_W-1:0] wr_flit;
  logic [ROT_W-1:0] wr_rot;
  logic [STORE_GRANS-1:0] wr_mask;
  logic [CNT_W-1:0] count_sum;
  logic [ZERO_W-1:0] fill_words;
  logic [ZERO_W-1:0] fill_words_ins;
  logic inserted;

  // -------------------------------------------------------------------------------------------
  // Stream position, room and the slot decision (TG2)
  // -------------------------------------------------------------------------------------------

  assign gmask = gran_mask(gran_code);
  assign aligned = (pos_q & gmask) == '0;
  assign room = count_q <= ROOM_MAX;
  assign word_ready = count_q >= WORD_CNT;
  assign zero_out = (count_q == '0) && (zero_q != '0);
  assign write_ok = room && (zero_q == '0) && !restart;

  // A PDS goes where a flit would start but none may: the stream pauses (no flit and no complete
  // word waiting, so the wire goes idle, for PAUSE_CYCLES cycles), a replay starts, or the LSM
  // closes the stream.
  assign starved = open && !flit_valid && !word_ready;
  assign paused = starved && (starve_q >= PAUSE_LAST);
  // Inside a block (the next word slot not at a multiple of G) the PHY would send a zero word in a
  // slot without lp_valid and split the flit that the store holds in part. lp_valid is registered,
  // so the PDS must be written in the cycle before the store would run out of complete words: no
  // flit taken now, less than a word left after this cycle's pop, and the next slot inside a
  // block. Then it goes without the PAUSE_CYCLES wait; the PDS rounds the store up to a whole word
  // and the fill keeps lp_valid high up to G. A flit taken now brings 17 granules, at least one
  // word at RF-control widths, so only a missing flit needs it.
  assign count_left = count_q - (pop_word ? WORD_CNT : '0);
  assign short_next = count_left < WORD_CNT;
  assign in_block_next = (wire_d & gmask) != '0;
  assign urgent = open && !take && short_next && in_block_next;
  assign want_pds = write_ok && !aligned &&
      (!open || (flit_valid && flit_replay_start) || paused || urgent);
  assign flit_ready = open && write_ok && (aligned || !flit_replay_start);
  assign take = flit_valid && flit_ready;
  assign wr_en = take || want_pds;
  assign wr_flit = want_pds ? PDS_FLIT : flit;

  // -------------------------------------------------------------------------------------------
  // RDI output: the head word once complete, then the zero words of a fill
  // -------------------------------------------------------------------------------------------

  assign lp_valid = !restart && (word_ready || zero_out);
  assign pop_word = lp_valid && pl_trdy && word_ready;
  assign pop_zero = lp_valid && pl_trdy && !word_ready;

  // A word slot of the PHY without lp_valid inside a block: the PHY sends a zero word there
  // (chapter "Logical PHY", blocks). It only occurs where G is wider than the word.
  assign inserted = pl_trdy && !lp_valid && !restart && ((wire_q & gmask) != '0);

  always_comb begin
    wire_d = wire_q;
    if ((lp_valid && pl_trdy) || inserted) wire_d = wire_q + WORD_POS;
    if (restart) wire_d = '0;
  end

  logic [STORE_WORDS-1:0][RDI_W-1:0] store_words;

  assign store_words = store_q;
  assign lp_data = zero_out ? '0 : store_words[head_q];

  // -------------------------------------------------------------------------------------------
  // Write network: the flit rotated by the tail granule modulo ROT_GRANS (log2 stages; flit
  // granule k lands on (tail + k) mod ROT_GRANS, which is its store granule modulo ROT_GRANS),
  // and its granule mask rotated over the whole store
  // -------------------------------------------------------------------------------------------

  always_comb begin
    wr_rot            = '0;
    wr_rot[F68_W-1:0] = wr_flit;
    for (int s = 0; s < ROT_IDX_W; s++) begin
      if (tail_q[s]) begin
        wr_rot = (wr_rot << ((1 << s) * GRAN_W)) | (wr_rot >> ((ROT_GRANS - (1 << s)) * GRAN_W));
      end
    end
  end

  always_comb begin
    wr_mask                = '0;
    wr_mask[F68_GRANS-1:0] = '1;
    for (int s = 0; s < IDX_W; s++) begin
      if (tail_q[s]) begin
        wr_mask = (wr_mask << (1 << s)) | (wr_mask >> (STORE_GRANS - (1 << s)));
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Next state
  // -------------------------------------------------------------------------------------------

  // Zero words after a PDS: from the word boundary that ends the PDS's word to the next G.
  function automatic logic [ZERO_W-1:0] fill_after(logic [G_POS_W-1:0] pds_pos,
                                                   logic [G_POS_W-1:0] mask);
    logic [G_POS_W-1:0] after;
    logic [  G_POS_W:0] rounded;
    logic [  G_POS_W:0] span;
    after   = (pds_pos + FLIT_POS) & mask;
    rounded = ({1'b0, after} + WORD_MASK_POS) & ~WORD_MASK_POS;
    span    = {1'b0, mask} + 1'b1 - rounded;
    return (after == '0) ? '0 : ZERO_W'(span >> WORD_SHIFT);
  endfunction

  // A zero word inserted in the same cycle goes out before the PDS and moves it one word on.
  assign fill_words     = fill_after(pos_q, gmask);
  assign fill_words_ins = fill_after(pos_q + WORD_POS, gmask);

  always_comb begin
    count_sum = count_q + (wr_en ? FLIT_CNT : '0) - (pop_word ? WORD_CNT : '0);
    count_d   = count_sum;
    if (want_pds) begin
      count_d = (count_sum + WORD_MASK_CNT) & ~WORD_MASK_CNT;
    end
    head_d = head_q + (pop_word ? HEAD_ONE : '0);
    tail_d = {head_d, {WORD_SHIFT{1'b0}}} + IDX_W'(count_d);
    if (restart) begin
      count_d = '0;
      head_d  = '0;
      tail_d  = '0;
    end
  end

  always_comb begin
    pos_d  = pos_q;
    zero_d = zero_q;
    if (want_pds) begin
      pos_d  = '0;
      zero_d = inserted ? fill_words_ins : fill_words;
    end else if (take) begin
      pos_d = pos_q + FLIT_POS + (inserted ? WORD_POS : '0);
    end else if (inserted) begin
      pos_d = pos_q + WORD_POS;
    end
    if (pop_zero) begin
      zero_d = zero_q - ZERO_ONE;
    end
    if (restart) begin
      pos_d  = '0;
      zero_d = '0;
    end
  end

  assign idle = (count_q == '0) && (zero_q == '0) && aligned;

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q   <= '0;
      head_q    <= '0;
      tail_q    <= '0;
      pos_q     <= '0;
      zero_q    <= '0;
      wire_q    <= '0;
      evt_pds_q <= 1'b0;
      starve_q  <= '0;
    end else begin
      count_q   <= count_d;
      head_q    <= head_d;
      tail_q    <= tail_d;
      pos_q     <= pos_d;
      zero_q    <= zero_d;
      wire_q    <= wire_d;
      evt_pds_q <= want_pds;
      if (!starved || want_pds || aligned || restart) begin
        starve_q <= '0;
      end else if (starve_q != PAUSE_LAST) begin
        starve_q <= starve_q + PAUSE_ONE;
      end
    end
  end

  // Store: the flit's granules are written into free granules; a word that leaves is cleared, so
  // padding is zero; restart clears every granule. A write never reaches the word that leaves.
  for (genvar g = 0; g < STORE_GRANS; g++) begin : g_gran
    localparam logic [HEAD_W-1:0] WORD_OF = HEAD_W'(g / WORD_GRANS);
    localparam int ROT_OF = g % ROT_GRANS;
    always_ff @(posedge clk) begin
      if (restart) begin
        store_q[g*GRAN_W+:GRAN_W] <= '0;
      end else if (wr_en && wr_mask[g]) begin
        store_q[g*GRAN_W+:GRAN_W] <= wr_rot[ROT_OF*GRAN_W+:GRAN_W];
      end else if (pop_word && (head_q == WORD_OF)) begin
        store_q[g*GRAN_W+:GRAN_W] <= '0;
      end
    end
  end

  assign evt_pds = evt_pds_q;

endmodule
