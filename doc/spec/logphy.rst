Logical PHY
===========

This chapter specifies the logical PHY: the transmit path from the raw die-to-die interface (RDI)
to the lane words of the analog front end (AFE), the receive path back, the training patterns, the
scrambler, the lane map (reversal, spare repair, narrower widths) and the pattern compare with its
per-lane error counters. The link training state machine (LTSM) that drives it is in chapter "Link
training state machine"; the control bundle between the two is ``dnb_phy_ctrl_if``; the encodings
are in ``dnb_phy_pkg``; the AFE ports are in chapter "Analog front-end ports".

The functions follow the list in D. Das Sharma et al., "UCIe Tutorial, Protocol Part", Hot Chips
2023, section "LOGPHY Functions" (byte to lane mapping, a separate valid lane, redundancy remapping,
width degradation, scrambling and training patterns, lane reversal), and the module make-up of D.
Das Sharma and M. M. Liu, "An Open Chiplet Ecosystem ...", section III (16 or 64 data lanes, one
valid lane, one track lane and a forwarded clock per module and direction). Every bit pattern,
polynomial, seed and ordering below is this block's own; the block links only to another copy of
itself and makes no claim of conformance to the open standard.

.. contents::
   :local:
   :depth: 2

Terms and conventions
---------------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Symbol
     - Meaning
   * - ``N``
     - ``cfg.lanes``: data lanes per module (16 or 64)
   * - ``S``
     - ``cfg.spares``: spare lanes per module (0..4)
   * - ``P``
     - ``N + S``: physical lanes per module. Physical lane ``a`` = 0..N-1 are the data lanes,
       N..P-1 the spare lanes; each module also has one valid lane and one track lane.
   * - ``NM``
     - ``cfg.num_modules``
   * - ``M``
     - active modules (``module_active``): M in {1, 2, 4}; modules 0..M-1 after training, any
       subset of them after a module failover (chapter "Link training state machine", "Module
       failover"). The *rank* of active module ``p`` is the number of active modules below it.
   * - ``Lb``
     - negotiated base width in lanes per module (chapter "Link training state machine",
       MBINIT.PARAM): ``min`` of the two dies' offered lanes
   * - ``L``
     - active lanes per module: ``N >> width`` (``width``: 0 FULL, 1 HALF, 2 QUARTER), equal to
       ``Lb`` or ``Lb / 2``
   * - ``Sc``
     - usable spares: ``min(S, partner spares)``
   * - ``Bs``
     - bytes per word strobe on the whole link: ``2 * M * L`` (16-bit lane words)
   * - ``R``
     - ``rdi_bytes = NM * N * 2``: bytes per RDI word
   * - ``G``
     - gearbox ratio: word strobes per RDI word, ``R / Bs = (NM / M) * (N / L)``; 1, 2, 4 or 8.
       A combination that would need more than 8 is refused in training.
   * - ``BLK``
     - block: ``max(R, partner R)`` bytes, the adapter's granule (chapter "Die-to-die adapter",
       TG1); ``blk_words = BLK / R`` RDI words (``blk_words_log2`` 0..3); ``Sb = BLK / Bs``
       word strobes per block.

Conventions:

* **Bit order on a lane.** Bit 0 of a lane word is the first bit in time on the lane; bit 15 the
  last. This holds for data, spare, valid and track lanes, in both directions.
* **Byte order of the RDI.** Byte ``b`` of an RDI word is bits ``[8b+7:8b]`` of the word. The RDI is
  a byte stream (chapter "Die-to-die adapter", "68-byte gearbox"): RDI word ``k`` after entry to
  ACTIVE carries stream bytes ``k*R .. k*R+R-1``. The logical PHY carries this byte stream unchanged
  between two dies even when their ``R`` differ.
* **Indices.** All divisions and remainders below are by powers of two and are bit-field
  selections; no divider exists in the logic.

Word strobes and rates
----------------------

``lclk`` runs at 500 MHz at every rate. The AFE takes and presents one 16-bit word per lane per
*word strobe*:

.. list-table::
   :header-rows: 1

   * - Rate (``rate_e``)
     - Strobe
     - Lane bit rate
   * - ``RATE_GT8``
     - every ``lclk`` cycle
     - 16 bits / 2 ns = 8 Gb/s
   * - ``RATE_GT4``
     - every 2nd cycle
     - 4 Gb/s
   * - ``RATE_GT2``
     - every 4th cycle
     - 2 Gb/s

* **Transmit strobe** ``afe_tx_strobe`` (one bit for all modules: one transmit PLL per die). The AFE
  takes the lane words present on its transmit ports during every cycle in which the strobe is
  high. The logical PHY advances its transmit pipeline only in strobe cycles.
* **Receive strobes** ``afe_rx_strobe[m]``, one per module: the receive words of module ``m`` are
  valid in the cycles where its strobe is high. Different modules may strobe in different cycles of
  the strobe period (each has its own forwarded clock); the deskew FIFOs absorb the difference.
  The *read strobe* of the receive path after the deskew FIFOs is ``afe_rx_strobe[r]``, ``r`` the
  lowest active module whose receive clock is locked (a registered select; module 0 on a link
  without failover). A module whose forwarded clock stops therefore never stops the read of the
  other modules: its own FIFOs stop being written, which the alignment of the next DATATRAIN finds.
* During a rate change (PLL relock) the strobes may stop or be irregular; no training pattern or
  data is sent or checked then.

Transmit path
-------------

The transmit path has one pipeline stage, **T1**, enabled by ``afe_tx_strobe``: gearbox slice
select, byte-to-lane striping and scrambling (one word per logical lane, module ``m``, lane ``i``),
then the lane map (placement, spare shift, reversal mirror) onto the physical lanes, the pattern
select (training patterns replace the mapped words), the valid-lane code and the lane enables.
Output: the registers that drive ``afe_tx_data``, ``afe_tx_valid`` and ``afe_tx_track``. The
scrambler words do not depend on the data: they come from the lane LFSR registers through one XOR
level, so the data path from ``lp_data`` to the output registers is the striping select, one XOR,
the lane-map selects and the pattern select, all one-hot AND-OR structures with registered or
register-decoded selects.

Latency: an RDI word accepted in strobe cycle *t* (``lp_valid & pl_trdy``) has its first slice on
the AFE ports from the first strobe after *t*: 1 ``lclk`` cycle at 8 GT/s (chapter "Latency and
throughput budget": logical PHY transmit 1). At 4 and 2 GT/s the latency is 1 strobe period.

Width gearbox and RDI ready
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An RDI word is sent as ``G`` slices of ``Bs`` bytes, slice ``g`` (0..G-1) = RDI bytes
``g*Bs .. g*Bs+Bs-1``, one slice per strobe, slice 0 first.

* ``pl_trdy`` is high in a cycle when ``tx_data_en`` is 1, ``afe_tx_strobe`` is 1 and the gearbox
  is at slice 0 (no word in progress, or the last slice of the previous word is taken in this
  cycle). Slice 0 is taken from ``lp_data`` directly in that cycle; slices 1..G-1 come from a
  holding register loaded at the same time. With ``G = 1`` ``pl_trdy`` equals the strobe.
* ``pl_trdy`` is combinational from ``afe_tx_strobe`` (a flop output of the AFE, chapter "Analog
  front-end ports") and the gearbox state; it does not depend on ``lp_valid``.
* **Blocks.** A block is ``blk_words`` consecutive RDI words (``Sb`` strobes). The adapter starts a
  pause only at a block boundary (chapter "Die-to-die adapter", TG2, TG5, RW1). Should ``lp_valid``
  be low at a word boundary inside a block, the logical PHY sends a word of zero bytes in its place
  (it is framed as data) so that blocks are always whole; with equal ``R`` on both dies a block is
  one word and this cannot occur.
* A strobe with no block in progress and no word accepted is an **idle strobe**: data lanes carry
  scrambled zero bytes, the valid lane ``VALID_IDLE``.

Byte-to-lane striping
~~~~~~~~~~~~~~~~~~~~~

Within a slice, byte ``s`` (0..Bs-1) goes to logical lane ``i`` of the active module of rank
``m`` (module ``m`` itself unless a module below it failed over), byte position ``j`` of the lane
word:

.. code-block:: text

   i = s mod L                      (low log2(L) bits of s)
   m = (s div L) mod M              (next log2(M) bits)
   j = s div (L * M)                (0 or 1: the top bit of s)
   lane word [8j+7 : 8j] of (m, i)  =  slice byte s

For RDI byte ``b``: slice ``g = b div Bs``, ``s = b mod Bs``. Byte ``j = 0`` of a lane word is sent
first (bits 0..7), so in time order a lane carries byte ``s`` and then byte ``s + L*M``. Receive
de-striping is the exact inverse. Examples:

.. list-table:: Striping of one slice
   :header-rows: 1

   * - Configuration
     - ``M``, ``L``, ``Bs``, ``G``
     - RDI bytes 0..L-1
     - next ``L``
     - next ``L``
     - next ``L``
   * - Baseband-DFE, full
     - 2, 64, 256, 1
     - m0 lanes 0..63, byte 0
     - m1 lanes 0..63, byte 0
     - m0 lanes 0..63, byte 1
     - m1 lanes 0..63, byte 1
   * - Baseband-DFE, half
     - 2, 32, 128, 2
     - m0 lanes 0..31, byte 0
     - m1 lanes 0..31, byte 0
     - m0 lanes 0..31, byte 1
     - m1 lanes 0..31, byte 1
   * - RF-control, full
     - 1, 16, 32, 1
     - m0 lanes 0..15, byte 0
     - m0 lanes 0..15, byte 1
     - (slice ends)
     -
   * - Baseband-DFE with an RF-control partner
     - 1, 16, 32, 8
     - m0 lanes 0..15, byte 0
     - m0 lanes 0..15, byte 1
     - (slice ends; 8 slices per RDI word)
     -

Example, Baseband-DFE full width: RDI byte 70 goes to module 1, lane 6, bits [7:0]; byte 200 to
module 1, lane 8, bits [15:8].

**Striping over a module subset.** After a module failover the active mask may be any
power-of-two subset of the negotiated modules (Baseband-DFE: ``{1}`` alone; four modules: ``{0, 2}``
and so on). Striping and de-striping use the rank: the formula above with ``m`` the rank, and the
bytes of rank ``m`` go to the ``m``-th active module in ascending order. The scrambler LFSR of a
lane stays that of its physical module and lane, on both dies, so the seeds do not depend on the
mask. The select of each lane byte is one AND-OR mux over the pairs (combination, rank) that can
place a byte there, with registered selects decoded from width and mask: a module ``p`` can hold the
ranks ``0..p``, so the mux grows by at most the ranks below ``p`` (Baseband-DFE, module 1: one more
input) and the path stays one level.

Valid-lane framing
~~~~~~~~~~~~~~~~~~

Each active module's valid lane carries one 16-bit code per strobe; all active modules carry the
same code in the same strobe. Valid and track lanes are never scrambled.

.. list-table::
   :header-rows: 1

   * - Code
     - Value
     - Meaning
   * - ``VALID_IDLE``
     - ``16'h0000``
     - no data in this strobe (idle strobe)
   * - ``VALID_FIRST``
     - ``16'h00FF``
     - first strobe of a block (8 UI high, then 8 UI low)
   * - ``VALID_DATA``
     - ``16'hFFFF``
     - strobes 2..Sb of a block

With ``Sb = 1`` (one-strobe blocks) every data strobe is ``VALID_FIRST``. Framing is sent only in
``PAT_DATA``; in training patterns the valid lane carries the pattern's valid word.

**Receive framing** runs on the deskewed, module-aligned valid words while ``rx_frame_en`` is 1 and
``rx_scr_sync`` is 1. A counter ``c`` (0..Sb-1) gives the strobe's position in the current block;
``c = 0`` means no block in progress. For each read strobe, with ``v[m]`` the valid word of active
module ``m`` and ``ones = sum over m of popcount(v[m])``:

.. list-table::
   :header-rows: 1
   :widths: 14 30 28 28

   * - State
     - Decision
     - Strobe used as
     - Framing error when
   * - ``c = 0``
     - ``ones >= 4 * M`` (``VALID_START_MIN_ONES`` per module)
     - first strobe of a block; ``c = 1`` (or stays 0 if ``Sb = 1``)
     - any ``v[m] != VALID_FIRST``
   * - ``c = 0``
     - ``ones < 4 * M``
     - idle, discarded
     - any ``v[m] != VALID_IDLE`` (counted, no word flagged)
   * - ``c != 0``
     - always
     - next strobe of the block; ``c = c + 1`` modulo ``Sb``
     - any ``v[m] != VALID_DATA``

A block, once started, always runs ``Sb`` strobes: a corrupted valid word can never shorten or
lengthen a block, so the byte stream keeps its block alignment. Up to 3 bit errors per valid word
of a single module never change a decision. The RDI word that holds a strobe with a framing error
is delivered with ``pl_frame_err = 1`` (the adapter treats every flit with a byte in it as a flit
error, chapter "Die-to-die adapter", RF1). Each flagged word produces one ``phy.framing_error``
event (counter ``CNT_FRAMING_ERR``); a discarded non-idle strobe produces one event as well. The
first framing error after entry to ACTIVE is reported as ``ERR_FRAMING`` (context module of the
first mismatching valid word).

Scrambler
~~~~~~~~~

Each logical lane (module ``m``, lane ``i``, 0 <= i < N) has a 23-bit LFSR. Its sequence ``u`` obeys

.. code-block:: text

   u[n] = u[n-18] XOR u[n-23]          polynomial x^23 + x^18 + 1 (primitive, period 2^23 - 1)

State ``S[22:0]`` holds the last 23 sequence bits, ``S[k] = u[n-1-k]``. One lane word uses 16
sequence bits; since 16 < 18 they follow from the state alone, and the state then advances by 16:

.. code-block:: text

   u_j      = S[17-j] XOR S[22-j]                  j = 0..15 (bit j of the word)
   S'[k]    = u_{15-k}                             k = 0..15
   S'[k]    = S[k-16]                              k = 16..22
   tx bit j = data bit j XOR u_j

(``dnb_phy_pkg::scr_word`` and ``scr_next``.) The descrambler is the same LFSR on the receive side,
applied after unmapping: ``data bit j = rx bit j XOR u_j``.

**Seeds.** Lane ``(m, i)`` uses index ``k = 64*m + i`` and seed
``seed(k) = (k * 0x2CB5A7 + 0x1FE341) mod 2^23``, replaced by ``0x7FFFFF`` if 0
(``dnb_phy_pkg::scr_seed``). The transmitter also has one LFSR per spare lane ``a`` (``N <= a <
P``) of each module, used only by ``PAT_PRBS`` (section "Training patterns"), with index
``k = 256 + 72*m + a``. The multiplier is odd, so seeds are distinct; none of the indices 0..1023
gives 0 (the only index that does is 1,798,953). Examples: ``seed(0) = 0x1FE341``,
``seed(1) = 0x4C98E8``, ``seed(64) = 0x4D4D01``.
The first word of lane (0, 0) after a reload is ``0x68E3`` and the state after it is ``0x41C716``.
The index is independent of ``N`` and of the width, so both dies of a mixed pair use the same seed
for the same logical lane.

**Advance.** Every LFSR advances by one word in every strobe, data or idle, in every pattern,
except while ``scr_init`` is 1 (all LFSRs held at their seeds). Inactive lanes advance too. In a
transmit strobe of ``PAT_PRBS`` the transmitter's LFSRs advance even while ``scr_init`` is 1 (they
generate the pattern); ``scr_init`` holds them at their seeds again from the next strobe of
another pattern.

**Reload and synchronization.** The alignment pattern (below) synchronizes both ends:

* Transmit: while ``tx_pattern_cur = PAT_ALIGN``, every LFSR is reloaded with its seed for the
  strobe that follows position 63 of each ALIGN period; so the first strobe after the last ALIGN
  period (position 0 of the next period, whatever pattern it carries) uses the seed, and the LFSRs
  run free from there.
* Receive: after alignment (``align_done``), every LFSR is reloaded with its seed for the read
  strobe at each position 0 while the receiver still considers ALIGN running. At position 0 the
  receiver counts the aligned data lanes whose word is ``ALIGN_MARK``; when at most half of them
  show it, ALIGN has ended: the receiver stops reloading, sets ``rx_scr_sync``, and runs free in
  step with the transmitter. The count may take up to 8 strobes; the decision is needed before the
  next position 0.
* ``rx_scr_sync`` clears on ``scr_init`` and at every compare start in mode ``CMP_ALIGN_PRBS``.

**What is scrambled.** Only ``PAT_DATA`` data-lane words (RDI data and idle strobes) when
``scr_en`` is 1. Training patterns, the valid lane and the track lane are never scrambled.
``scr_en`` (debug, both dies must agree) is 1 in normal operation.

Training patterns
~~~~~~~~~~~~~~~~~

Patterns are applied per physical lane after the lane map (they bypass it). ``a`` is the
transmit physical lane, ``p`` the position in the ALIGN period.

.. list-table::
   :header-rows: 1
   :widths: 14 34 18 18 16

   * - ``tx_pattern``
     - Data and spare lanes
     - Valid lane
     - Track lane
     - Used in
   * - ``PAT_QUIET``
     - ``16'h0000``
     - ``16'h0000``
     - ``16'h0000``
     - RESET, SBINIT, PARAM, CAL, L1, speed change
   * - ``PAT_CLOCK``
     - ``16'h0000``
     - ``16'h0000``
     - ``TRACK_WORD``
     - MBINIT.REPAIRCLK
   * - ``PAT_ALIGN``
     - p = 0: ``ALIGN_MARK`` ``16'hFFFF``; p = 1: ``ALIGN_SPACE`` ``16'h0000``; p = 2..63:
       ``ALIGN_FILL`` ``16'h5555``
     - same as data lanes
     - ``TRACK_WORD``
     - MBINIT.REPAIRVAL, MBTRAIN.DATATRAIN
   * - ``PAT_LANEID``
     - ``laneid_word(a) = {~a[7:0], a[7:0]}`` (``a`` zero-extended to 8 bits)
     - ``16'h0000``
     - ``TRACK_WORD``
     - MBINIT.REVERSAL
   * - ``PAT_PRBS``
     - LFSR output ``u`` of the transmitter's LFSR of lane index ``a`` (data lane: the scrambler
       of logical lane ``(m, a)``, seed ``scr_seed(64*m + a)``; spare lane: seed
       ``scr_seed(256 + 72*m + a)``), unscrambled and not mapped, advancing every strobe
     - ``16'h0000``
     - ``TRACK_WORD``
     - MBINIT.REPAIRMB, MBTRAIN.DATATRAIN
   * - ``PAT_DATA``
     - mapped, scrambled RDI data or idle
     - framing code
     - ``TRACK_WORD``
     - LINKINIT, ACTIVE, RETRAIN (until the first pattern)

``TRACK_WORD = 16'hAAAA``: the track lane toggles every UI (0 first), a clock at half the bit rate
for the receiver's phase tracking. In time order the ALIGN period is one run of 16 ones, one run of
16 zeros, then alternating 1, 0 (each ``ALIGN_FILL`` word starts with 1 and ends with 0), so the
16-one run followed by the 16-zero run occurs exactly once per period at any bit offset. ID words:
lane 5 sends ``16'hFA05``, lane 67 ``16'hBC43``.

**PRBS and scrambling share the LFSRs.** A lane never carries a PRBS word and a scrambled word in
the same strobe, so the PRBS pattern needs no generator of its own: a data lane sends the sequence
of the scrambler with its lane index, and only the spare lanes have LFSRs that serve nothing else.
The LTSM sends ``PAT_PRBS`` where the LFSRs are at their seeds: in MBINIT.REPAIRMB after
``scr_init`` has held them, in MBTRAIN.DATATRAIN right after the reload that follows the last ALIGN
period. In DATATRAIN the LFSRs go on advancing through the PRBS strobes into LINKINIT exactly as
through any other pattern, so the receiver's descramblers, synchronized at the end of ALIGN, stay
in step. The receiver's PRBS check is self-synchronizing (section "Pattern compare and lane error
counters") and needs neither the seed nor the phase of a lane's sequence.

**Pattern changes.** A change of ``tx_pattern`` takes effect at the next strobe, except: leaving
``PAT_DATA`` waits for the end of the block in progress; leaving ``PAT_ALIGN`` waits for the end of
the ALIGN period (position 63 sent); entering ``PAT_ALIGN`` starts at position 0. The pattern in
effect is reported on ``tx_pattern_cur``; ``tx_align_wrap`` pulses in the strobe that sends
position 63. ``tx_data_en`` (``pl_trdy``) is 1 only with ``tx_pattern_cur = PAT_DATA``.

Lane map
~~~~~~~~

The lane map of one direction and module is defined by the **receiver**: its failed-lane mask
``F[0..P-1]`` in receive physical numbering, its choice of the narrower-width region
(``half_upper``), and the reversal of the wiring it saw. The receiver applies ``rx_fail`` and
``rx_half_upper``; the partner's transmitter applies the same values as ``tx_fail``,
``tx_half_upper`` and ``tx_reversed`` (exchanged in training). The transmitter does the mirror;
the receiver never mirrors.

**Wiring.** Transmit physical lane ``a`` reaches receive physical lane ``x = a`` (straight) or
``x = P - 1 - a`` (reversed, over all data and spare lanes). Valid and track lanes are never
reversed. Reversed wiring is supported only between modules of equal ``N`` and ``S``.

**Receive position of logical lane i** (module ``m``, 0 <= i < L):

.. code-block:: text

   H    = half_upper ? L : 0            region base; 0 when L = Lb (no narrower width in use)
   x(i) = the i-th lane x >= H, counting 0, 1, 2 ... over the lanes with F[x] = 0

That is, logical lanes take the non-failed lanes in ascending order from ``H``; the shift
``k(i) = x(i) - (i + H)`` is the number of failed lanes in ``[H, x(i)]``, and logical lane ``i``
maps to physical lane ``i + H + k(i)``. Training guarantees ``0 <= k(i) <= Sc`` for every ``i`` and
``x(L-1) < Lb + Sc``, so each lane mux has ``S + 1`` inputs after a placement mux (``i``, ``i + N/4``
or ``i + N/2``).

* **Receiver**: logical lane ``i`` = deskewed physical lane ``x(i)``.
* **Transmitter**: physical lane ``a`` carries logical lane ``i`` where ``x(i) = r`` and
  ``r = tx_reversed ? P - 1 - a : a`` (mirror before the shift is undone); a physical lane that
  carries no logical lane (failed, unused spare, outside the active region) sends ``16'h0000``
  in ``PAT_DATA`` and its ``afe_tx_lane_en`` bit is 0, except while ``MARGIN_CTRL.TX_PRBS`` is 1:
  then it sends the ``PAT_PRBS`` word of its lane (LFSR ``(m, a)``) with its enable set, so that
  the partner can sweep it in ACTIVE (section "Margin engine"); the lanes that carry data do not
  change. Training patterns are sent on every lane with its enable set (training measures all
  lanes).

**Narrower widths.** ``L = Lb / 2`` uses the region ``[H, H + L + Sc)``; the receiver chooses the
lower region (``half_upper = 0``) when it has at most ``Sc`` failed lanes, else the upper one. A
base width below ``N`` (mixed pair, or ``LINK_CFG.MAX_WIDTH``) always uses the lower lanes
``[0, Lb + Sc)``: a 64-lane module paired with a 16-lane module runs QUARTER on its lanes 0..15
with lanes 16..16+Sc-1 as spares, which is where the partner's spares are wired.

Example (``N = 16``, ``S = 2``, full width, ``F`` = lane 5 failed, straight wiring):

.. list-table::
   :header-rows: 1

   * - Logical lane
     - 0..4
     - 5
     - 6
     - ...
     - 14
     - 15
   * - Physical lane
     - 0..4
     - 6
     - 7
     - ...
     - 15
     - 16 (spare 0)

The same with reversed wiring: the transmitter sends logical lane 0 on its physical lane 17,
logical lane 5 on lane 11 (``r = 6``), logical 15 on lane 1; its lanes 12 (``r = 5``) and 0
(``r = 17``, unused spare) send 0.

**When the map changes.** The LTSM changes ``tx_fail``, ``tx_reversed``, ``tx_half_upper``,
``rx_fail``, ``rx_half_upper``, ``width`` and ``module_active`` only while ``tx_pattern_cur`` is not
``PAT_DATA`` and the receive framing is off, and waits ``MAP_SETTLE_CYCLES`` (8) cycles before the
next pattern or compare uses them; the lane selects may be computed from the mask over those
cycles. Both dies change maps only at a training substate boundary, so no data is in flight.

Receive path
------------

Stages, in order: per-lane bit alignment (on ``afe_rx_strobe[m]``), deskew FIFO write; deskew FIFO
read (on the read strobe) with module alignment, unmap, descramble, framing, de-striping and the
receive gearbox. Latency from a receive strobe to ``pl_valid``: 2 ``lclk`` cycles at 8 GT/s with
``G = 1`` for the latest lane (chapter "Latency and throughput budget": logical PHY receive 2);
earlier lanes wait in their deskew FIFO for the skew between them and the latest lane.

Bit alignment
~~~~~~~~~~~~~

Each data, spare and valid lane has a bit offset ``o`` (1..16). With ``w_prev`` and ``w_cur`` the
previous and current receive words of the lane, the aligned word is bits ``[o+15:o]`` of
``{w_cur, w_prev}`` (``w_prev`` in the low half): a lane whose words arrive without bit skew
(``o = 16``) is read in the strobe that brings its word, and a lane with a skew of ``d`` bits is
read ``ceil(d / 16)`` strobes after one without skew. ``o`` and the lane's ALIGN phase are found
while a compare of mode ``CMP_ALIGN`` or ``CMP_ALIGN_PRBS`` runs, by the lock rule below, and are
then kept until the next such compare. The track lane is not aligned.

**Lock rule.** In every strobe the lane tests all 16 offsets for ``ALIGN_MARK`` (16 ones) and
``ALIGN_SPACE`` (16 zeros); a marker shown at all 16 offsets at once (a run of 31 equal bits: a
lane stuck at 0 or 1, or a quiet lane) is no marker word. A *candidate* is an offset ``o`` and a
phase ``f`` (the module's strobe count modulo 64 of the candidate's ``ALIGN_MARK`` word); the
candidate's *marker words* are the aligned word at ``o`` in the strobes of count ``f`` (expected
``ALIGN_MARK``) and ``f + 1`` (expected ``ALIGN_SPACE``) of every period, one *instance* per
period. A candidate may stand at up to three neighbouring offsets ``o``, ``o + 1``, ``o + 2`` at
once (a *run*, below); its marker words are then those of each of them.

1. Without a candidate, the lowest offset whose aligned word is ``ALIGN_MARK`` becomes the
   candidate with phase the strobe's count; failing that, the lowest offset showing
   ``ALIGN_SPACE``, with phase the count minus one. Where the next one or two higher offsets of
   the same strobe show the same marker, the candidate stands at all of them (its run: a single
   flipped bit next to a marker lengthens a run of ones or zeros by one or two bits, so that the
   marker shows at two or three neighbouring offsets, any one of which may be the true one). The
   word that formed it is its first marker word.
2. Each instance's marker word received as expected at an offset of the candidate counts one; a
   word received at some offsets of the run only ends the run there (the candidate keeps those
   offsets, ``o`` the lowest of them). Every counted word was therefore received at every offset
   the candidate still stands at.
3. The lane is **bit-locked** when the candidate stands at one offset, has counted
   ``ALIGN_LOCK_WORDS`` = 3 marker words, and has shown both levels: an ``ALIGN_MARK`` word, or in
   a strobe of count ``f`` a word at most one bit away from ``ALIGN_MARK``, and likewise an
   ``ALIGN_SPACE`` word or a word at most one bit away from it in a strobe of count ``f + 1``, at
   an offset of the candidate. A lane stuck at 0 or 1, even with a bit error in every word,
   shows one level only and never locks.
4. An instance in which neither marker word is received (a *miss*, decided at its
   ``ALIGN_SPACE`` strobe) drops a candidate that has counted one word only, or that missed its
   previous instance too; rule 1 may form the next candidate in the same strobe. Words at other
   offsets or phases are ignored while a candidate stands.
5. Once locked, the lane's position-1 word is the word at ``o`` in every strobe of count ``f + 1``,
   whether or not it reads ``ALIGN_SPACE``: a marker corrupted in the deskew window does not cost
   the lane its record.

A clean lane locks at the ``ALIGN_MARK`` word of its second instance, 65 to 128 strobes after the
start. The rule is "3 of the marker words of consecutive instances at one offset, both levels
seen". A stricter rule, two whole ``ALIGN_MARK``, ``ALIGN_SPACE`` pairs at one offset and a
position-1 word only where the pair is received, loses a lane whenever one of the four words of
its two instances, or either word of the instance in the deskew window, is corrupted.

*Single bit errors next to the markers.* The ALIGN period sends ``ALIGN_FILL`` (``16'h5555``, bits
alternating from a 1 in bit 0), ``ALIGN_MARK``, ``ALIGN_SPACE``, ``ALIGN_FILL``: the run of ones
is 16 bits long, preceded by a 0 that is preceded by a 1, and the run of zeros 16 bits long,
followed by a 1 that is followed by a 0. One flipped bit at a run's edge lengthens a run: the
last bit of the position-63 word makes 18 ones (``ALIGN_MARK`` at ``o - 2``, ``o - 1`` and
``o``); the last bit of ``ALIGN_MARK`` makes 17 zeros (``ALIGN_SPACE`` at ``o - 1`` and ``o``,
``ALIGN_MARK`` lost); the first bit of ``ALIGN_SPACE`` makes 17 ones (``ALIGN_MARK`` at ``o`` and
``o + 1``, ``ALIGN_SPACE`` lost); the first bit of the position-2 word makes 18 zeros
(``ALIGN_SPACE`` at ``o`` to ``o + 2``). Without runs, rule 1 took the lowest of those offsets,
which is wrong in the first two cases: that candidate was dropped at the next instance, where the
true one formed again from one word, so the lane lost an instance. With the run the candidate
holds the true offset from the start and the next clean word picks it; a word one bit away from
the marker (rule 3) covers the instances whose ``ALIGN_MARK`` (or ``ALIGN_SPACE``) is corrupted,
so that a lane whose three markers of one kind are all corrupted still locks on the three of the
other kind. The run does not continue across a strobe boundary (from offset 16 to offset 1 of
the next strobe): a lane at ``o`` = 1 or 2 whose marker shows one or two bits early, at offsets 15
and 16 of the strobe before, forms a wrong candidate there as before the runs existed; the
figures below show that case apart.

*Lock failure*, with a word error rate ``p`` (each corrupted word has one bit flipped, words
independent): a lane that is not locked when the other lanes are delays the deskew to its time
bound, and the window then opens at the third or fourth instance after the start (below), so the
lane has at least 6 marker words to lock by its record. The probabilities below are exact sums
over every outcome of the words that can change a marker word, or a word one bit away from a
marker, at ``o - 2`` to ``o + 2`` (per instance: the last bit of the position-63 word, the first,
the last or another bit of ``ALIGN_MARK`` and of ``ALIGN_SPACE``, the first bit of the
position-2 word; a flip anywhere else changes none of them), with up to 5 corrupted words in 3
instances and 5 in 4, run through a bit-level model of rules 1 to 5 (``scripts/bit_lock_enum.py``;
the model was checked against the aligner's RTL in a co-simulation of 16,000 random hunts with
error rates up to 25 %, random skew, hunt start and preamble, and stuck lanes, every lock strobe,
offset, phase and position-1 event equal; that co-simulation is not part of the test suite). The
lane fails to lock in time with probability:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - marker words, offset
     - ``p`` = 4 %
     - 1 %
     - 0.1 %
   * - 6, ``o`` = 3..16
     - ``1.6e-4``
     - ``2.9e-6``
     - ``9.8e-9``
   * - 6, ``o`` = 1, 2
     - ``2.3e-4``, ``1.9e-4``
     - ``5.2e-6``, ``3.3e-6``
     - ``2.6e-8``, ``1.0e-8``
   * - 8, ``o`` = 3..16
     - ``5.2e-6``
     - ``3.6e-8``
     - ``2.6e-11``
   * - 8, ``o`` = 1, 2
     - ``2.9e-5``, ``1.1e-5``
     - ``1.6e-6``, ``4.1e-7``
     - ``1.6e-8``, ``3.9e-9``

At 4 % the sums on 8 words still grow with the bound on corrupted words (``o`` = 3..16: ``3.7e-6``
with 4, ``5.2e-6`` with 5; ``o`` = 1: ``2.7e-5`` and ``2.9e-5``), so those are lower bounds; the
other figures change by less than 5 % from 4 to 5 corrupted words. The rule without runs, near words
and the clear of 31 equal bits failed with ``8.4e-4``, ``4.2e-5`` and ``3.9e-7`` on 6 words
(``--old``; most of it through the wrong lower offset); the stricter rule failed with ``8.4e-2``,
``2.0e-2`` and ``2.0e-3`` in an earlier enumeration that took a corrupted marker word as lost, above
all through the window's own instance, which it needs whole. About half of what remains on 6 words
is a lane with one marker word of its first instance and both of its second lost, so that the first
candidate counts one word and is dropped by rule 4 (``3.7e-5`` for each of the two words of the
first instance at 4 %). A lane that hunts through a run of equal words before the ALIGN pattern
arrives (the data lanes of ``PAT_CLOCK`` and ``PAT_QUIET``) forms no candidate there (31 equal bits
are no marker word); a bit error in such a run can form an ``ALIGN_SPACE`` candidate that takes up
to two periods to drop, and the figures above do not cover that case.

*False lock*, the lane locking at a wrong offset or phase:

* On the ALIGN pattern the 16-one and the 16-zero runs occur once per period. A single bit flip at a
  run's edge makes a marker word at a neighbouring offset (above), with probability ``p / 16`` per
  word and position; no flip can add a marker word at another phase. A false lock needs the
  candidate to settle at a wrong offset and count 3 words there, which takes at least 3 such flips
  in two or three instances (the enumeration finds none with fewer): it gives ``1.5e-7`` per
  alignment at ``p`` = 4 % (``2.6e-7`` at ``o`` = 1), ``2.4e-9`` at 1 % and ``2.4e-12`` at 0.1 % on
  6 marker words (8 words: ``1.5e-7``, ``3.5e-7`` at ``o`` = 1; ``2.4e-9``; ``2.4e-12``).
* On random data (a lane hunting before the ALIGN pattern arrives, scrambled or PRBS words) a
  16-bit window is all ones or all zeros with probability ``2^-15``: a candidate forms in about
  one strobe in 2,000 (with a run in one of two), and it needs 2 more marker words at its own
  offsets and phase within consecutive instances, at most ``9 * 2^-30`` on random data with a
  run of three offsets, while the ALIGN pattern drops it at the next instance: below ``5e-12``
  per lane and strobe of random data.

A false lock makes the lane's words wrong in the data phase (flit CRC errors, replay, retrain);
it is not detected in training, because the PRBS compare is self-synchronizing and does not use
the offset.

Deskew FIFOs and module alignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each data, spare and valid lane of each module has a FIFO of ``D = cfg.deskew_depth`` aligned words,
written at every strobe of its module (``afe_rx_strobe[m]``) and read at every read strobe. Skew
limit: ``Dlim = min(D, 32) - 4`` word strobes between the earliest and the latest lane of the whole
link (all modules). Baseband-DFE: 12 words (24 ns at 8 GT/s, 96 ns at 2 GT/s); RF-control: 4 words.
A bit skew of up to ``16 * Dlim`` UI between two lanes is at most ``Dlim`` words between their
aligned words (bit alignment reads a lane ``ceil(d / 16)`` strobes after a lane without skew).

Deskew, after every expected lane is bit-locked (the data and spare lanes of the active modules
that are not in ``rx_fail``, and their valid lanes) or ``ALIGN_HUNT_STROBES`` = ``2 * 64 + 8`` read
strobes after the compare start, whichever is first. Every lane that can lock has locked by then:
whatever its skew it sees one marker instance per period, so its first whole instance after the
start arrives within 64 strobes and the confirming one 64 strobes later. The bound keeps a lane
that never locks (stuck, or not connected) from delaying the deskew: the window below then opens
at most ``64 + Dlim`` strobes after that point and closes ``Dlim + 1`` later, so alignment ends at
most ``201 + 2 * Dlim`` (225 at Baseband-DFE) read strobes after the start, within the
``ALIGN_TX_PERIODS`` (4) periods of 64 that MBTRAIN.DATATRAIN sends after the receiver's
``START_RSP`` and its compare start. The end of ALIGN must come after alignment, or the receiver
misses the scrambler reload.

1. The first ``ALIGN_SPACE`` word (position 1) written into any bit-locked lane after that point
   *and after a quiet run* of ``Dlim + 2`` read strobes in which no bit-locked lane wrote a
   position-1 word opens a window of ``Dlim + 1`` strobes (that one and ``Dlim`` more: a lane
   ``Dlim`` words behind the earliest shows its position-1 word in the last of them). The quiet
   run makes the window open at the earliest lane of one marker instance: a compare may start,
   or the lanes may finish locking, while one instance is still arriving across the lanes, and a
   window opened by a late lane of that instance would close before the early lanes show their
   next position-1 word. The spread of one instance over the lanes is at most ``Dlim`` strobes
   and the gap between two instances at least ``64 - Dlim - 1``, more than ``Dlim + 2`` for every
   allowed ``D``, so the run is found between every two instances and never inside one.
2. Each bit-locked lane records the FIFO write slot of its first position-1 word inside the window.
3. At the first read strobe after the window closes, every lane's read pointer is set to its
   recorded slot; from then on all lanes advance together, one slot per read strobe, so the
   position-1 words of all lanes (all modules) leave their FIFOs in the same read strobe. A
   position counter (mod 64) of the read side is started at 1 for that strobe.
4. ``align_done`` rises. Lanes not bit-locked or without a position-1 word in the window are
   reported in ``cmp_lane_fail`` (and, if bit-locked but late, in ``cmp_lane_skew``); a valid lane
   that fails sets ``cmp_valid_fail[m]``.

The period (64) is more than twice ``Dlim``, so every lane picks the same marker instance. FIFO
occupancy afterwards is constant per lane; a FIFO over- or underflow afterwards (strobe loss) is a
receive error that clears ``align_done`` and is reported as ``ERR_DESKEW``. Unused lanes keep
their FIFOs running but are not read into the data path.

Unmap, descrambling, de-striping and receive gearbox
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Logical lane ``i`` of module ``m`` is the deskewed physical lane ``x(i)`` of the lane map (no mirror);
it is descrambled with the LFSR of ``(m, i)`` when ``scr_en`` is 1; the framing decision (above)
classifies the strobe; the strobe's ``Bs`` bytes are rebuilt by inverse striping and placed as slice
``g`` of the RDI word, ``g`` counting data strobes modulo ``G`` from the block start. When slice
``G - 1`` is placed, the word goes out with ``pl_valid = 1`` for one cycle and ``pl_frame_err`` = OR
of the framing errors of its strobes. Blocks start at slice 0, so every RDI word is whole.
``pl_valid`` is 0 while ``rx_frame_en`` is 0.

Pattern compare and lane error counters
---------------------------------------

A compare starts with a ``cmp_start`` pulse and mode ``cmp_mode``, runs ``cmp_length`` ``lclk``
cycles (``TMR_COMPARE_LENGTH``) of checking, and ends with ``cmp_done``. A lane **passes** when it
shows at most ``cmp_err_limit`` (``TRAIN_CFG.LANE_ERR_LIMIT``) error words in the window. Results
are per receive physical lane ``[m][x]`` and hold until the next ``cmp_start``.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Mode
     - Check per word (receive strobe of the module)
     - Result
   * - ``CMP_TRACK``
     - Track lane word is ``16'hAAAA`` or ``16'h5555`` and equal to the previous word; and
       ``afe_rx_clk_lock[m]`` is 1 (a cycle with lock 0 counts as an error word)
     - ``cmp_track_fail[m]``
   * - ``CMP_ALIGN``
     - Bit lock and deskew as above; no window of ``cmp_length``: done when ``align_done`` rises
       or, without a window, 2 periods after the point above (``ALIGN_HUNT_STROBES + 128`` read
       strobes after the start; the quiet run can move the window to the next marker instance)
     - ``cmp_lane_fail``, ``cmp_lane_skew``, ``cmp_valid_fail``
   * - ``CMP_LANEID``
     - Aligned word ``w`` of receive lane ``x``: valid ID when ``w[15:8] = ~w[7:0]``; identity
       when ``w[7:0] = x``; mirror when ``w[7:0] = P - 1 - x`` (only when the partner has equal
       ``N`` and ``S``). An error word for identity is any word that is not identity; likewise
       for mirror.
     - ``cmp_lane_fail`` = does not pass identity; ``cmp_lane_mirror`` = passes mirror
   * - ``CMP_PRBS``
     - Self-synchronizing check on the raw bit stream (no alignment needed): with ``h`` the 23
       previous received bits, ``e = w XOR scr_word(h)`` and ``h' = scr_next(h, w)``; the word is
       an error word when ``e != 0``. The first ``PRBS_SETTLE_WORDS`` (2) words after the start
       are not checked. Any seed and any bit offset pass.
     - ``cmp_lane_fail``
   * - ``CMP_ALIGN_PRBS``
     - ``CMP_ALIGN``; then wait for the end of ALIGN (``rx_scr_sync``); then ``CMP_PRBS`` for
       ``cmp_length`` cycles starting 2 strobes after the end of ALIGN
     - OR of both; ``cmp_valid_fail``, ``cmp_lane_skew``

Valid lanes are checked only for alignment; spare lanes are checked like data lanes. A compare
whose alignment finds no aligned data lane in some active module still ends (all its lanes fail).

**Per-physical-lane error counters.** One 16-bit counter per data and spare lane of every module
(``NM * P`` counters), in receive physical numbering. Each counts error words in every compare
(``CMP_LANEID``: words that are neither identity nor mirror; ``CMP_PRBS``: error words; the other
modes count nothing), saturates at ``16'hFFFF``, resets to 0 with ``rst_n``, and clears on
``ctrl_t.lane.err_clear`` (``CNT_CTRL.CLEAR_LANE``) and at every ``cmp_start``. The counter selected
by ``ctrl_t.lane`` (``sel_module``, ``sel_lane``) is presented on ``status_t.phy.lane_err_count``
within 4 cycles of a select change; a selection outside the configuration reads 0.

Margin engine
-------------

Link-health monitoring measures each lane's receive eye with margin sweeps. The margin engine
(``dnb_phy_rx_margin``) drives the per-lane receiver offsets of chapter "Analog front-end ports"
("Receiver margin offsets"), runs the PRBS compare (``CMP_PRBS``) of this chapter at each offset and
reads the lane's per-physical-lane error counter; it adds no checker of its own.

**Sweep.** A sweep is started with a module, a lane mask of that module (one lane or a lane group)
and a mode. Lanes of the mask are swept one after another in increasing physical lane order. For
each lane, four directions in the order left (phase offset negative), right (phase positive), down
(reference voltage negative), up (reference voltage positive). In each direction the engine steps
outward from the trained point: step ``s = 1, 2, ...`` sets the offset of that axis to ``-s`` or
``+s`` (the other axis at 0), waits the settle time (``MARGIN_SETTLE``), then runs one PRBS compare
window of ``MARGIN_WORDS`` cycles and takes the lane's error count. The step **passes** when the
count is at most ``MARGIN_CTRL.ERR_LIMIT``. The direction ends at the first failing step or after
the last step (``PHASE_STEPS`` for left and right, ``VREF_STEPS`` for down and up, 1 to 15, 0 acts
as 1). The **margin** of the direction is the last passing step of the unbroken run from step 1
(0 when step 1 fails). Between directions and at the end of a lane both offsets return to 0 and the
engine waits the settle time again, so the next lane starts from the trained point.

**Results RAM.** One 16-bit word per (lane, direction, step), behind the RAM wrapper
(``dnb_ram_1r1w``); address ``{lane, direction, step}`` with the direction encoded left 0, right 1,
down 2, up 3. Step 0 holds the direction's summary: bit 15 ``MEASURED``, bit 14 ``NO_EDGE`` (every
step to the maximum passed), bit 13 ``SKIPPED`` (lane not swept, see ACTIVE below), bits 3:0 the
margin. Steps 1 to 15 hold the step's error count (saturating at ``16'hFFFF``); steps after the
first failing one are not written. A sweep writes only the entries of the lanes of its mask; other
entries keep the results of earlier sweeps (the RAM content is undefined after reset until
written). Results are read by lane, direction and step (register side) while no sweep runs; a read
while a sweep runs returns the RAM's content at that moment.

**Modes.**

* ``MARGIN_ACTIVE``: in mission mode (receive framing on: LINKINIT and ACTIVE), only on lanes that
  carry no data (``idle_lanes``: the lanes of an active module that the receive lane map does not
  use, that is unused spares, failed lanes and lanes outside the negotiated width). The partner
  sends ``PAT_PRBS`` on those lanes only, while its ``MARGIN_CTRL.TX_PRBS`` is 1 (software sets it
  on the partner, for example through the mailbox). A lane of the mask that carries data is not
  swept: its four summaries are written with ``SKIPPED`` and the sweep's ``refused`` status bit is
  set. The offsets of data lanes never change, so traffic is not disturbed: the data lanes, the
  lane map, the framing and the flit stream are those of a link without a sweep, and the traffic
  rate during a sweep is the rate without one. The tests ``margin_active_rfctl`` and
  ``margin_active_bbdfe`` require the write rate over the sweep's duration within 5 % of the rate
  before it (the tolerance covers the random traffic of the measurement, not an effect of the
  sweep).
* ``MARGIN_TRAIN``: at training time, in a margining substate ``MBTRAIN.MARGIN`` between
  DATATRAIN's PASS verdict and LINKINIT, while the partner sends ``PAT_PRBS`` on every data and
  spare lane; every lane of the mask is swept. **Not built in this release:** the substate needs
  the LTSM and a sideband message by which the partner holds ``PAT_PRBS`` (chapter "Link training
  state machine", "MBTRAIN.MARGIN"); so does a sweep of the partner's receiver asked over the
  sideband (remote sweep), which is not built either. A start with ``MODE = MARGIN_TRAIN`` sweeps
  nothing: every lane of the mask gets ``SKIPPED`` summaries and ``REFUSED`` is set. The engine
  itself implements the mode (unit benches ``margin_sweep`` and ``margin_sweep_bbdfe``).

While a sweep runs, or while the link-health windows run (``HEALTH_CTRL.EN``), the receivers of the
lanes that carry no data stay enabled in mission mode (``afe_rx_lane_en``) so that they receive the
partner's PRBS. The engine's compares share the compare controller with the LTSM: a margin compare
runs only while the LTSM runs none (in mission mode the LTSM never compares; an LTSM start ends a
margin compare, and a margin start during an LTSM compare is answered at once without a window),
it clears the per-lane error counters like every compare start (so ``LANE_ERR`` shows the margin
compare's counts) and it never changes the LTSM's compare results.

**Abort and reset.** An abort (``MARGIN_CMD.ABORT``, a retrain, or the end of mission mode) ends the
sweep at the next cycle: offsets return to 0 at once, the compare in progress is dropped, the status
shows ``aborted``, and results of the lane in progress may be partly written. A start outside
mission mode is aborted at once. Reset sets every offset to 0. The end of a sweep, normal or by an
abort, raises the interrupt ``MARGIN_DONE``.

**Timing.** The step sequence is one lane at a time by design (the front end settles one lane's
offset at a time); a sweep of one lane with ``K`` steps measured takes about
``K * (MARGIN_SETTLE + MARGIN_WORDS + 12) + 4 * MARGIN_SETTLE`` cycles. Margining has no throughput
target.

Link health
~~~~~~~~~~~

The link-health monitor (``dnb_phy_rx_health``) runs in mission mode while ``HEALTH_CTRL.EN`` is 1.

* **Error-rate windows.** Over each window of ``HEALTH_WINDOW`` cycles it counts, per lane that
  carries no data, the words that fail the PRBS check (the partner's ``TX_PRBS`` lanes); the lane
  under margin is not counted. A lane whose count in one window is above ``HEALTH_THRESHOLD`` is
  marked degrading. At a window's end the marks are taken one lane per cycle (up to ``NM * P``
  cycles) before the next window starts. The first window after the monitor or the partner's
  ``TX_PRBS`` is switched on may count up to 3 error words per lane from the change of pattern.
* **Data lanes.** The data lanes carry scrambled flits, which have no per-lane check in this
  release (the CRC covers a flit over all lanes), so their error rate is not measured here; a data
  lane's health shows in the link's CRC error count and replays, and its eye can be swept only in
  training (``MARGIN_TRAIN``, not built). A lane that receives no signal (the partner's
  ``TX_PRBS`` is 0) receives zeros, which pass the PRBS check, so it is not marked.
* **Sweep margins.** A measured direction of a margin sweep whose margin is below
  ``HEALTH_CTRL.MIN_MARGIN`` marks its lane degrading (also while the windows are off).
* **Status and interrupt.** ``HEALTH_STATUS`` names the first lane marked since the last clear;
  every new mark raises the interrupt ``LINK_HEALTH`` and counts in ``CNT_HEALTH_DEGRADE``.
  Writing 1 to ``HEALTH_STATUS.DEGRADED`` clears every mark.
* **Action.** A marked lane fails every PRBS compare of training (``CMP_PRBS``,
  ``CMP_ALIGN_PRBS``: it is reported in ``cmp_lane_fail``), so the next training or retrain adds it
  to the failed lanes ``F`` (chapter "Link training state machine", MBTRAIN.DATATRAIN) and repairs
  the lane map around it (MBTRAIN.REPAIR); it stays failed as long as ``F`` keeps it (to the next
  training from RESET). In this release only lanes that carry no data can be marked (the windows
  and the ACTIVE sweeps see no other), so that retrain keeps the map (verdict rule 2, PASS: a
  failed lane carries no logical lane) and its effect is that a later repair does not use the
  marked lane as a spare. With ``HEALTH_CTRL.AUTO_RETRAIN = 1`` a new mark also asks for a
  retrain (as ``LINK_CMD.RETRAIN``, counted in ``CNT_HEALTH_RETRAIN``); without it software
  decides when to retrain.

Loopback
--------

With ``LINK_CTRL.LOOPBACK = 1`` (changed only while ``LINK_EN = 0``) the T1 outputs of module ``m``
(data, spare, valid, track lanes) enter the receive path of module ``m`` in place of
``afe_rx_data``, with ``afe_tx_strobe`` as every module's receive strobe and clock lock taken as 1;
the AFE ports are still driven. Clock lock is one signal for the receive path and the LTSM: the
receive unit synchronizes ``afe_rx_clk_lock`` once, sets every module's lock to 1 in loopback
whatever the pin reads, and gives that lock to the LTSM. The sideband controller loops its bytes
the same way (chapter "Sideband controller"), so the die trains with itself as the partner and the
LTSM runs unchanged.

Latency summary
---------------

.. list-table::
   :header-rows: 1

   * - Path
     - 8 GT/s
     - 4 GT/s, 2 GT/s
   * - RDI accept to lane word on ``afe_tx_data`` (T1)
     - 1 cycle
     - 1 strobe period (2, 4 cycles)
   * - Receive strobe of the latest lane to ``pl_valid`` (bit align and FIFO write; read, unmap,
       descramble, de-stripe, output register), ``G = 1``
     - 2 cycles
     - 2 strobe periods
   * - Extra for ``G > 1``
     - ``G - 1`` strobes on both sides (the word waits for its last slice)
     -
