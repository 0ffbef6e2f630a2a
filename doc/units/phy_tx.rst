Logical PHY transmit
====================

The logical PHY transmit unit (``rtl/phy_tx/``, top ``dnb_phy_tx``) turns the RDI transmit words
of the adapter into the lane words of the analog front end: width gearbox (slices of an RDI word,
one per word strobe), byte-to-lane striping over the active lanes and modules, scrambling with one
LFSR per logical lane, the valid-lane framing code, the lane map (spare shift, narrower-width
region, reversal mirror), the training patterns and the lane enables. It implements the chapter
"Logical PHY", section "Transmit path" with its subsections, and the transmit side of "Lane map";
it is controlled by the link training state machine through ``dnb_phy_ctrl_if`` (chapter "Link
training state machine"); the AFE signals are those of the chapter "Analog front-end ports".

Files: ``rtl/phy_tx/*.sv`` and the file list ``rtl/phy_tx/phy_tx.f`` (after ``rtl/pkg/pkg.f``).
The lane-select module ``dnb_phy_lane_sel`` and the LFSR bank ``dnb_phy_lfsr_bank`` in this folder
and list serve the receive unit too, which has no copy of its own.
Bound checker: ``dv/assertions/dnb_phy_sva.sv`` (section "Bound checker").

Structure
---------

::

                    stage T1 (strobe t): one register stage
   RDI lp_data -> slice select -> striping mux -> XOR -> spare shift (S+1:1)
     lp_valid  |  (lp_data at    (per lane byte,   ^    region placement (0, N/4, N/2)
     pl_trdy <-+   slice 0, else  one input per    |    reversal mirror
               |   hold register) combination)     |    pattern mux ------> afe_tx_data
   tx_pattern -+-> dnb_phy_tx_ctrl: pattern,       |    valid code -------> afe_tx_valid
   tx_data_en      ALIGN position, block, slice, --|--> track word -------> afe_tx_track
   width,          valid code, scrambler reload,   |    lane enables -----> afe_tx_lane_en
   module_active   PRBS strobe                     |      ^
                      |                            |      |
                      +-> lane LFSR bank (NM x P) -+------+ (PRBS: LFSR word of lane a)
                          scramblers and PRBS
   tx_fail, tx_half_upper --> dnb_phy_lane_sel (4 cycles) --> sel, used, hsel
   afe_tx_strobe: enable of the output, control and holding registers and of the LFSR bank

.. list-table:: Modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``dnb_phy_tx``
     - top: instances, the scrambler bank of the logical lanes
   * - ``dnb_phy_tx_pkg``
     - valid-code enumeration, source bytes of the striping combinations (the combinations, the
       LFSR advance masks and the saturating thermometer addition are in ``dnb_phy_pkg``, shared
       with the receive unit)
   * - ``dnb_phy_tx_ctrl``
     - pattern of each strobe with the change rules, ALIGN position, block position, gearbox slice
       and ``pl_trdy``, valid-lane code, scrambler reload, PRBS strobe; gearbox ratio and striping
       combination from ``width`` and ``module_active``; ``tx_pattern_cur``, ``tx_align_wrap``
   * - ``dnb_phy_tx_stripe``
     - first half of T1: slice source (``lp_data`` or the holding register), striping mux,
       scrambling (the data lanes' words, and in ``PAT_PRBS`` every lane's LFSR word),
       combinational
   * - ``dnb_phy_lfsr_bank``
     - a bank of 23-bit LFSRs (x^23 + x^18 + 1), one per lane, seed ``scr_seed`` of the lane's
       index (``64*m + a`` for data lanes, ``256 + 72*m + a`` for spare lanes); here ``NM x P``
       LFSRs for the scramblers and the PRBS pattern; the receive unit's descramblers are the
       same module (``NM x N``)
   * - ``dnb_phy_lane_sel``
     - lane-map selects from the receiver's failed-lane mask (here the partner's, ``tx_fail``):
       saturating prefix count of failed lanes (Kogge-Stone, two pipeline stages), one-hot shift
       select per placed lane, receive lanes used; the receive unit uses the same module on
       ``rx_fail``
   * - ``dnb_phy_tx_lane_map``
     - second half of T1: spare shift, region placement, reversal mirror, training patterns,
       valid and track lanes, lane enables, output registers

Ports
-----

``dnb_phy_tx #(parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE)``; every port is in lclk.
``NM`` = ``num_modules``, ``P`` = ``lanes + spares``, ``W`` = 16.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port group
     - Signals and meaning
   * - clock and reset
     - ``clk`` (lclk), ``rst_n`` (synchronous, active low)
   * - ``dnb_rdi_if.phy_tx rdi``
     - ``lp_valid``, ``lp_data`` (RDI word, ``rdi_bytes`` bytes) in; ``pl_trdy`` out,
       combinational from ``afe_tx_strobe``, ``tx_data_en``, ``tx_pattern`` and registers, never
       from ``lp_valid``
   * - ``dnb_phy_ctrl_if.phy_tx ctrl``
     - from the LTSM: ``width``, ``module_active``, ``blk_words_log2``, ``scr_en``, ``scr_init``,
       ``tx_pattern``, ``tx_data_en``, ``tx_reversed``, ``tx_half_upper``, ``tx_fail``; to the
       LTSM: ``tx_pattern_cur`` (pattern on the lanes), ``tx_align_wrap`` (pulse in the strobe
       that sends ALIGN position 63). ``rate`` is not read: the strobe carries it
   * - AFE transmit
     - ``afe_tx_data[NM*P*W]`` (data and spare lanes, lane ``a`` of module ``m`` at
       ``[(m*P+a)*W +: W]``), ``afe_tx_valid[NM*W]``, ``afe_tx_track[NM*W]``,
       ``afe_tx_lane_en[NM*P]``: registers, changed only in strobe cycles; ``afe_tx_strobe`` in
       (one bit for all modules)

Pipeline and latency
--------------------

The unit has one register stage, T1, which advances only in cycles with ``afe_tx_strobe``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Strobe
     - Work
   * - t (T1)
     - ``dnb_phy_tx_ctrl`` decides the strobe's pattern, ALIGN position, block position and slice
       from ``tx_pattern`` and its registers; ``pl_trdy`` is high at slice 0 of a data strobe; the
       word accepted (``lp_valid & pl_trdy``) gives slice 0 straight from ``lp_data`` and loads
       the holding register with the rest; the slice is striped and XORed with the scrambler
       words (in ``PAT_PRBS`` every lane's LFSR word alone), the lane words are mapped onto the
       physical lanes, a training pattern replaces them per physical lane, valid and track words
       and the lane enables are formed, and all go into the output registers with the strobe's
       pattern and position
   * - from t+1
     - the lane words of slice 0 are on ``afe_tx_data``
   * - t+1 .. t+G-1
     - slices 1 .. G-1 of the word, one per strobe, from the holding register

Latency: an RDI word accepted in strobe cycle t is on the AFE ports from the first strobe after
t: 1 lclk cycle at 8 GT/s, 1 strobe period (2, 4 cycles) at 4 and 2 GT/s, as the chapter
"Logical PHY" gives (budget: logical PHY transmit 1 of the chapter "Latency and throughput
budget"). ``tx_pattern_cur`` follows a change of ``tx_pattern`` one strobe after the strobe that
takes it. The registered gearbox ratio, combination and masks follow ``width``,
``module_active`` and ``blk_words_log2`` in 1 cycle, the lane-map selects follow ``tx_fail``,
``tx_half_upper``, ``width`` and ``module_active`` in 4 cycles (within ``MAP_SETTLE_CYCLES``, 8).

Throughput: one RDI word every ``G`` strobes (``pl_trdy`` at most every G-th strobe).

Control: patterns, blocks, gearbox
----------------------------------

Per strobe, ``dnb_phy_tx_ctrl`` keeps the pattern and ALIGN position on the lanes (those of the
output registers), the block position ``blk`` (position of the next strobe in its block of
``Sb = G * blk_words`` strobes, 0 = none) and whether the word in the gearbox was accepted.

* Pattern of the strobe: a block in progress stays ``PAT_DATA``; an ALIGN period in progress
  stays ``PAT_ALIGN`` up to position 63; otherwise ``tx_pattern`` (a reserved encoding acts as
  ``PAT_QUIET``). ``PAT_ALIGN`` starts at position 0.
* ``pl_trdy`` = strobe and ``tx_data_en`` and the strobe's pattern ``PAT_DATA`` and the pattern
  on the lanes ``PAT_DATA`` and slice 0 (``blk mod G`` = 0).
* A data strobe is a strobe of a block in progress or one that accepts a word; its valid code is
  ``VALID_FIRST`` at block position 0, else ``VALID_DATA``; a block always runs ``Sb`` strobes.
  A word boundary inside a block without an accepted word sends a zero word (scrambled zeros,
  framed as data). Any other strobe is idle: ``VALID_IDLE``, scrambled zeros.
* Scrambler reload: the strobe that sends ALIGN position 63 reloads every LFSR with its seed, so
  the strobe after it uses the seed. ``scr_init`` holds every LFSR at its seed except in a strobe
  whose pattern is ``PAT_PRBS`` (``prbs_strobe``).
* Gearbox ratio ``log2 G = log2(NM) - log2(M) + width`` (M from the count of ``module_active``),
  clipped at 3; the one-hot striping combination ``k = width * (log2 NM + 1) + log2 M``.

Datapath
--------

Striping. Byte ``j`` of logical lane ``i`` of the active module of rank ``r`` is slice byte
``i + L*r + L*M*j`` (``L = N >> width``), the rule of the chapter "Logical PHY", "Byte-to-lane
striping"; the rank of module ``p`` is the number of active modules below it (``p`` itself
unless a module failover took a lower module out). ``dnb_phy_tx_ctrl`` registers the combination
one-hot and the rank one-hot of every module (``place[p][r]``, from ``module_active``). Each lane
byte of module ``p`` is an AND-OR over the pairs (combination, rank) that can place a byte there:
rank ``r`` of a combination of ``M`` modules fits module ``p`` when ``r <= p`` and
``p - r <= NM - M``; the select is the AND of the two registered one-hot bits. Inputs per lane
byte: 9 at Baseband-DFE module 1 (6 without failover), 3 at RF-control; lanes a combination does not use carry don't-care words that the
lane map never selects. Slice 0 is ``lp_data``; the holding register (``R - R/8`` bytes) takes the
source shifted down by ``Bs = R / G`` bytes at every data strobe, so slice ``g`` is its low bytes.

Scrambling and PRBS. The word of data lane ``i`` is ``(striped & data_valid) ^ (LFSR word &
(scr_en | prbs_strobe))``; in a ``PAT_PRBS`` strobe ``data_valid`` is 0, so it is the LFSR word
alone, and the word of spare lane ``a`` is its LFSR word. The bank (``dnb_phy_lfsr_bank``)
holds one LFSR per physical lane index ``(m, a)``: for data lanes the scrambler of logical lane
``(m, a)``, seed ``scr_seed(64*m + a)``, for spare lanes seed ``scr_seed(256 + 72*m + a)``. Every
LFSR advances one word per strobe in every pattern, held at its seed while ``scr_init`` outside
``PAT_PRBS`` strobes. One bank serves both uses because no strobe needs a PRBS word and a
scrambler word on the same lane, and the scrambler state the receiver relies on (synchronized at
the end of ALIGN) is the one that has advanced through the PRBS strobes, as in any other pattern
(chapter "Logical PHY", "Training patterns"). With 16 < 18 the word and the step are XORs of
state slices: the sequence bits ``u = S[17:2] ^ S[22:7]`` (word bit ``j`` is ``u[15-j]``) and the
next state ``{S[6:0], u}``, one XOR2 per word bit shared by the word and the step. The bank is
written as one procedural loop over per-lane array elements.

Lane map. ``dnb_phy_lane_sel`` works in placed numbering ``q = x - H`` of the receive
physical lanes ``x``: the mask is first moved to the region base (``H`` = N/2 at half width with
``half_upper``, N/4 at quarter width with ``half_upper``, else 0; lanes past the end count as
failed); the inclusive count of failed lanes, saturating at ``spares + 1`` in thermometer code, is
a Kogge-Stone prefix network registered in the middle; placed lane ``q`` then carries logical lane
``q - f(q)`` (``f(q)`` = failed lanes below ``q``) when it has not failed, ``f(q) <= spares`` and
``q - f(q) < L``, as a one-hot select over the shift ``k = 0 .. spares``; it also gives, per
receive lane ``x``, whether the map uses it (the lane enables). ``dnb_phy_tx_lane_map``
applies the shift (``spares + 1`` inputs), the placement (receive lane ``x`` takes placed lane
``x - H``) and the mirror (transmit lane ``a`` takes receive position ``P - 1 - a`` when
``tx_reversed``). A lane that carries no logical lane sends 0 in ``PAT_DATA``.

Patterns (per transmit physical lane ``a``, bypassing the map):

.. list-table::
   :header-rows: 1
   :widths: 16 40 22 22

   * - Pattern
     - Data and spare lanes
     - Valid lane
     - Track lane
   * - ``PAT_QUIET``
     - 0
     - 0
     - 0
   * - ``PAT_CLOCK``
     - 0
     - 0
     - ``TRACK_WORD``
   * - ``PAT_ALIGN``
     - ``ALIGN_MARK``, ``ALIGN_SPACE``, ``ALIGN_FILL`` by position
     - as data lanes
     - ``TRACK_WORD``
   * - ``PAT_LANEID``
     - ``laneid_word(a)`` (constant per lane)
     - 0
     - ``TRACK_WORD``
   * - ``PAT_PRBS``
     - the stripe word of lane index ``a``: the word of LFSR ``(m, a)`` of the bank (seed
       ``scr_seed(64*m + a)``, spare lanes ``scr_seed(256 + 72*m + a)``), not mapped
     - 0
     - ``TRACK_WORD``
   * - ``PAT_DATA``
     - mapped, scrambled lane word
     - framing code
     - ``TRACK_WORD``

Lane enables: for active modules every lane in training patterns, and the lanes that carry a
logical lane in ``PAT_DATA``. Modules outside ``module_active`` send 0 on every lane with every
enable low.

RAMs and crossings
------------------

None. The unit is in lclk; the AFE strobe is a flop output of the AFE (chapter "Analog front-end
ports") used as an enable. Storage is flops:

.. list-table:: Main registers (bits)
   :header-rows: 1

   * - Register
     - Baseband-DFE
     - RF-control
   * - holding register (``(R - R/8) * 8``)
     - 1,792
     - 224
   * - lane LFSRs (``NM * P * 23``: scramblers and PRBS)
     - 3,128
     - 414
   * - outputs (data, valid, track, enables)
     - 2,376
     - 338

Timing for 500 MHz
------------------

* T1 is the whole data path: ``lp_data`` (the adapter's output register) through a 2:1 slice
  select, the striping AND-OR (up to 6 inputs), the data-valid AND, the scrambler XOR, the spare
  shift AND-OR (``spares + 1`` inputs), the one-hot 3:1 placement, the 2:1 mirror, the pattern
  select and the module gating into the output registers. The LFSR word is one XOR2 from the
  LFSR register and reaches the XOR long before the striped data; every select is a register or
  decoded from registers (the lane-map selects, the combination, the mirror) except the
  strobe's pattern and ``data_valid``, a few gates from ``tx_pattern``, ``lp_valid`` and the
  control registers, which fan out to every lane bit.
* ``pl_trdy`` is combinational from ``afe_tx_strobe`` and registers (a few gates) and goes to the
  adapter, whose transmit ready depends on it.
* The lane-map selects are computed over four register stages (mask placement, half of the
  prefix levels, the other half, select decode), so no wide prefix count sits in one cycle.

No synthesis or timing result for this unit is claimed here.

Parameters and elaboration checks
---------------------------------

``CFG`` must pass ``dnb_pkg::cfg_error`` and ``dnb_phy_pkg::phy_cfg_error`` (16-bit lane words,
at most 4 modules and 68 physical lanes, ``sb_word_w`` 8), and ``lanes`` must be a multiple of 4
(quarter width). ``dnb_phy_lane_sel`` checks ``spares`` of at most 4; the LFSR bank checks its
sizes. Striping combinations with a gearbox ratio above 8 are not built (training refuses them;
the ratio is clipped at 8 in the control).

Differences from the specification
----------------------------------

None found. The unit does not itself guard the rule that the lane map changes only while the
pattern on the lanes is not ``PAT_DATA``; that is the LTSM's part.

Verification
------------

Unit tests: ``dv/tests/phy/phy_pair_skew`` (Baseband-DFE) and ``dv/tests/phy/phy_pair_skew_rfctl``
(the same test with ``RF=1``, RF-control), three seeds each. They connect ``dnb_phy_tx`` through a
lane channel model with per-lane skew up to the deskew limit to ``dnb_phy_rx`` and play both
dies' LTSMs: QUIET, REPAIRCLK, REPAIRVAL, REVERSAL with bit errors on one lane, REPAIRMB with bit
errors on two lanes, a DATATRAIN with a dead lane that is not in ``rx_fail`` (it alone may fail;
the deskew arms on its time bound and must align the other lanes within the 4 ALIGN periods that
follow the compare start), DATATRAIN, LINKINIT, ACTIVE with random RDI words, then a retrain through
DATATRAIN, LINKINIT and ACTIVE, with scrambling off on the first pass and on on the second. A
port monitor (``dnb_phy_tx_port_mon``) checks the transmit lane words (patterns, striping,
scrambler, valid framing, the PRBS sequences of REPAIRMB under ``scr_init`` and of DATATRAIN after
ALIGN from the lane LFSRs' seeds) against a reference package written for the test. The channel
has a
random reversed wiring per module; after REPAIRMB one failed lane is repaired by the lane map on
both sides and the reversal is applied to the transmitter. The test runs full width, all modules
and one-word blocks: narrower widths, the upper region, other module counts and blocks of more
than one word are not exercised.

Sampling in the test. The test's edge processes (RDI driver, scoreboard, port monitor) read every
signal through clocking blocks with ``#1step`` input skew, so each sees the values of the time
step before the rising edge whatever the order in which the units' registers, the channel model
and the test's processes run at that edge; they share no variable written at the edge (the
scoreboard watches the transmit handshake itself, the driver has its own random generator), and
the clock is set by its declaration, so no process sees a falling edge at time 0 that another
misses. The LTSM role acts at falling edges only. The result therefore does not depend on whether
these processes are written as ``always`` blocks or as ``forever`` loops.

The unit is part of ``dnb_d2d_top`` and runs inside the top-level tests (``dv/tests/top/*``). The
results of the runs are in the section "What was run".

Bound checker
-------------

``dnb_phy_sva`` checks one transmit and one receive unit against the chapter "Logical PHY". It is
bound into every ``dnb_d2d_top`` (``dv/assertions/dnb_tb_bind.sv``, the unit pair of one die) and
instantiated in the PHY pair test (die A's transmitter, die B's receiver). Permutation: from the
selects alone, every logical lane ``0..L-1`` of an active module sits on exactly one receive lane,
no lane carries two, no failed lane carries one and all are within ``[H, H + L + spares)``, in
each direction while it carries data. Enables: no lane of an inactive module is enabled, in any
pattern. Legal controls from the LTSM: ``width`` never ``WIDTH_RSVD``; ``module_active`` 0 or
modules ``0..M-1`` with ``M`` 1, 2 or 4; in ``PAT_DATA`` a gearbox ratio of at most 8; a legal
``tx_pattern`` encoding; a legal ``cmp_mode`` at ``cmp_start``; the map of a direction
(``tx_fail``, ``tx_reversed``, ``tx_half_upper``, ``width``, ``module_active``; ``rx_fail``,
``rx_half_upper``) changes only while that direction carries no data, and for
``MAP_SETTLE_CYCLES`` after a change neither ``PAT_DATA`` nor receive framing nor a compare start
follows. It also computes the lane
map of each direction from the receiver's failed lanes, region and width as the chapter defines it
(logical lane ``i`` on the ``i``-th non-failed lane from the region base, within the spares) and
requires, while ``tx_pattern_cur`` is ``PAT_DATA``, that the transmit selects put exactly those
logical lanes on those lanes, that every select is one-hot or zero, and that ``afe_tx_lane_en`` is
1 exactly on the lanes the map uses (mirrored with ``tx_reversed``); while ``rx_frame_en`` is 1,
the same for the receive unmap selects and ``afe_rx_lane_en``. Handshake and strobe properties:
``pl_trdy`` only in a strobe cycle with ``tx_data_en`` and ``PAT_DATA`` on the lanes;
``tx_align_wrap`` only in a strobe cycle of ``PAT_ALIGN``; the transmit AFE outputs change only
after a strobe cycle; in ``PAT_DATA`` all active modules carry the same legal valid-lane code;
``pl_valid`` only after a cycle with ``rx_frame_en``; ``cmp_done`` a one-cycle pulse, only for a
started compare, and the compare results change only at ``cmp_done`` or after ``cmp_start``.

What was run
------------

Striping by rank (module failover): ``phy_pair_skew`` and the margin sweeps passed on this tree;
at the top level ``failover_bbdfe`` (masks 0x1 and 0x2), ``failover_train_bbdfe`` (0x2),
``failover_m4x16`` (0x5 and 0x4) and ``perf_failover_bbdfe`` passed with the bound PHY checker,
whose legal masks are now any 1, 2 or 4 modules.

The results of ``phy_pair_skew``, ``phy_pair_skew_rfctl`` and ``phy_align_phase_rfctl`` are in the
chapter "Logical PHY receive", section "What was run": every seed passed, with no transmit port
error. The checker's new properties were each driven into a violation by a scratch testbench of
the checker alone (not committed) and fired; a scratch copy of the transmit unit with every lane
enabled in ``PAT_DATA`` failed the pair test on ``a_tx_lane_en`` and in the port monitor.
