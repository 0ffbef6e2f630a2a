Logical PHY receive
===================

The logical PHY receive unit (``rtl/phy_rx/``, top ``dnb_phy_rx``) turns the lane words of the
analog front end back into RDI receive words: per-lane bit alignment, deskew FIFOs and module
alignment, lane unmap (spare shift and narrower-width region), descrambling, valid-lane framing,
de-striping and the receive gearbox; and, for training, the pattern compares (track lane, ALIGN,
lane ID, PRBS) with their per-lane results and the per-physical-lane error counters. It implements
the chapter "Logical PHY", sections "Receive path", "Valid-lane framing" (receive framing),
"Scrambler" (receive side of "Reload and synchronization"), "Lane map" (receiver), "Pattern
compare and lane error counters" and "Loopback"; it is controlled by the link training state
machine through ``dnb_phy_ctrl_if``.

Files: ``rtl/phy_rx/*.sv`` and the file list ``rtl/phy_rx/phy_rx.f`` (after ``rtl/pkg/pkg.f``,
``rtl/common/common.f`` and ``rtl/phy_tx/phy_tx.f``, which holds the lane-select module
``dnb_phy_lane_sel`` and the LFSR bank ``dnb_phy_lfsr_bank`` that both units use). Bound checker:
``dv/assertions/dnb_phy_sva.sv``, shared with the transmit unit (chapter "Logical PHY transmit",
"Bound checker").

Structure
---------

::

    at afe_rx_strobe[m], per module           |  at the read strobe (afe_rx_strobe[0])         
   afe_rx_data -+-> bit_align (offset, lock)  |
   afe_rx_valid |    aligned word -> lane_fifo --> read: placement (H), spare shift, valid
   (or loopback)|                  (D words)  |        classes, block start, ALIGN_MARK flags
                +-> lane_check: ID, PRBS --+  |          |                      |
                |                          |  |          v                      v
                +-> pos1, locked, records -+----> deskew: pointers,      scr_sync: reload,
                                           |  |   align_done, rd_pos     rx_scr_sync
   afe_rx_track ----> cmp: track check     |  |          |                      |
   afe_rx_clk_lock -> sync (or 1) -> cmp   |  |          v                      v
   rx_fail, rx_half_upper -> lane_sel -------->  frame: descramble (LFSR bank), framing,
                                           |  |         de-stripe, gearbox --> pl_valid, pl_data,
   cmp_start, cmp_mode --> cmp <-- err_cnt <--+                               pl_frame_err
                                    err_report: ERR_DESKEW, ERR_FRAMING

.. list-table:: Modules
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``dnb_phy_rx``
     - top: loopback select, lock synchronizer and its loopback override register (also the
       LTSM's lock), read strobe, all-locked register, instances, receive lane enables
   * - ``dnb_phy_rx_pkg``
     - FIFO pointer widths and skew limit, deskew and compare states, valid-lane FIFO entry
       (``vinfo_t``), de-striping tables (the striping combinations, LFSR masks and thermometer
       addition are in ``dnb_phy_pkg``, shared with the transmit unit)
   * - ``dnb_phy_rx_frontend``
     - one module: bit alignment and checks per lane, deskew FIFOs written at the module's strobe,
       deskew records (slot of the first position-1 word per lane, age of the latest record)
   * - ``dnb_phy_rx_bit_align``
     - one lane: offset select (offsets 1 to 16), MARK and SPACE detection at all 16 offsets,
       lock hunt (3 marker words at one offset and phase), position-1 event from the locked
       phase
   * - ``dnb_phy_rx_lane_fifo``
     - deskew FIFO of one lane (flops), shared write pointer of the module, own read pointer,
       over- and underflow flags
   * - ``dnb_phy_rx_lane_check``
     - lane ID (identity and mirror) and self-synchronizing PRBS check of one lane
   * - ``dnb_phy_rx_deskew``
     - deskew and module-alignment controller; ``align_done``; read-side ALIGN position
   * - ``dnb_phy_lane_sel``
     - (``rtl/phy_tx/``, shared with the transmit unit) lane-map selects from ``rx_fail`` and
       ``rx_half_upper`` in placed numbering, re-indexed per logical lane in ``dnb_phy_rx``
       (wiring only), and the lanes used (receiver enables)
   * - ``dnb_phy_rx_read``
     - read stage: placement and spare shift, valid-word classes, block-start threshold,
       ``ALIGN_MARK`` flags
   * - ``dnb_phy_rx_scr_sync``
     - end-of-ALIGN detection (pipelined population counts, ``dnb_phy_rx_popcount``), descrambler
       reload, ``rx_scr_sync``
   * - ``dnb_phy_lfsr_bank``
     - (``rtl/phy_tx/``, shared with the transmit unit) the descramblers, one 23-bit LFSR per
       logical lane, seeds as the transmitter's scramblers
   * - ``dnb_phy_rx_frame``
     - output stage: descramble, framing decision, de-striping, receive gearbox, RDI output
       register, framing events
   * - ``dnb_phy_rx_cmp``
     - compare sequence, track-lane check, result registers, counter enables
   * - ``dnb_phy_rx_err_cnt``
     - per-lane error counters, above-limit flags, the counter selected for the registers
   * - ``dnb_phy_rx_err_report``
     - ``ERR_DESKEW`` and ``ERR_FRAMING`` reports

Ports
-----

``dnb_phy_rx #(parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE)``; every port is in lclk
except ``afe_rx_clk_lock``. ``NM`` = ``num_modules``, ``P`` = ``lanes + spares``, ``W`` = 16.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port group
     - Signals and meaning
   * - clock and reset
     - ``clk`` (lclk), ``rst_n`` (synchronous, active low)
   * - ``dnb_rdi_if.phy_rx rdi``
     - ``pl_valid`` (one cycle per RDI word, no backpressure), ``pl_data``, ``pl_frame_err``
       (the word holds a strobe with a valid-lane framing error)
   * - ``dnb_phy_ctrl_if.phy_rx ctrl``
     - from the LTSM: ``width``, ``module_active``, ``blk_words_log2``, ``scr_en``, ``scr_init``,
       ``rx_half_upper``, ``rx_fail``, ``rx_frame_en``, ``cmp_mode``, ``cmp_start`` (pulse),
       ``cmp_length``, ``cmp_err_limit``; to the LTSM: ``cmp_done`` (pulse, results valid with it
       and held until the next start), ``cmp_lane_fail``, ``cmp_lane_mirror``, ``cmp_lane_skew``,
       ``cmp_valid_fail``, ``cmp_track_fail``, ``align_done``, ``rx_scr_sync``, ``rx_clk_lock``
       (the lock this unit uses: synchronized, 1 in loopback, registered). ``rate`` is not read
   * - AFE receive
     - ``afe_rx_data[NM*P*W]``, ``afe_rx_valid[NM*W]``, ``afe_rx_track[NM*W]`` valid in the
       cycles of ``afe_rx_strobe[m]``; ``afe_rx_clk_lock[NM]`` asynchronous; ``afe_rx_lane_en``
       out (registered)
   * - near-end loopback
     - ``loopback`` (``LINK_CTRL.LOOPBACK``, static while ``LINK_EN`` = 0); ``lb_tx_data``,
       ``lb_tx_valid``, ``lb_tx_track``, ``lb_tx_strobe``: the transmit unit's output registers and
       strobe, used in place of the AFE inputs, with clock lock taken as 1
   * - lane error counters
     - ``lane_ctrl`` (``ctrl_lane_t``: ``sel_module``, ``sel_lane``, ``err_clear`` pulse);
       ``lane_err_count`` (the selected counter, 0 outside the configuration)
   * - events and error report
     - ``evt_framing_error`` (one cycle per flagged word and per discarded non-idle strobe);
       ``err_report`` (``ERR_DESKEW``, ``ERR_FRAMING``)

Pipeline and latency
--------------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Work
   * - t
     - receive strobe of module m: the aligned word (offset select from ``{w_cur, w_prev}``) is
       written into the lane's FIFO; the MARK/SPACE detection vector and the lane checks are
       registered. Module 0's strobe is also the read strobe: every FIFO is read at its pointer
       (a lane whose pointer equals the slot being written, the latest lane, takes the word being
       written through the FIFO write bypass), the words are unmapped and registered with the
       valid-word classes and the block-start decision
   * - t+1
     - lock hunt evaluated, check results counted; descramble, framing decision, de-striping of
       the strobe's bytes into slice ``c mod G`` of the output register; ``pl_valid`` after slice
       ``G - 1``
   * - t+2
     - ``pl_valid`` with the word

With ``G = 1``, the latest lane's word reaches ``pl_valid`` 2 cycles after its receive strobe
(chapter "Latency and throughput budget": logical PHY receive 2), at every rate when that lane's
module strobes with module 0; a lane of a module whose strobe lags module 0's waits in its FIFO
for the next read strobe. ``G > 1`` adds ``G - 1`` strobes. Earlier lanes wait in their FIFOs for the skew between
them and the latest one. Other latencies: ``pos1`` 2 cycles after the strobe, check results 1;
``align_done`` in the cycle after the read strobe that sets the pointers; ``rx_scr_sync`` 5 cycles
after the read strobe of the deciding position 0; ``cmp_done`` 5 cycles after the end of the
window (or of the alignment); ``ERR_DESKEW`` 2 cycles after the FIFO error, ``ERR_FRAMING`` 2
cycles after the strobe's framing decision; ``lane_err_count`` 3 cycles after a select change;
the unmap selects 4 cycles after a map change.

Alignment and deskew
--------------------

Bit alignment. Per data, spare and valid lane the aligned word is bits ``[o+15:o]`` of
``{w_cur, w_prev}``, ``o`` = 1..16 (a 16:1 mux per bit on the registered offset, encoded
``o - 1``), so a lane without bit skew is read in the strobe that brings its word. For all 16
offsets at once, sliding-window trees shared across offsets (2-, 4-, 8- and 16-bit windows of ones
and of zeros) detect ``ALIGN_MARK`` and ``ALIGN_SPACE`` (an AND per window) and the words at most
one bit away from each (per window "at most one bit 0": one half all ones and the other at most
one 0, an AND-OR of the two halves' results); a marker shown at offsets 1 and 16 at once (31
equal bits, every offset) is cleared. The four vectors are registered at the strobe and the hunt
runs in the next cycle (``stb_d1``). The lock rule is the chapter's: the candidate (offset, phase
= the 6-bit module strobe count of its MARK word, and a 3-bit run mask of the offsets ``o`` to
``o + 2`` it stands at) takes the lowest offset showing MARK, else SPACE (phase one less), with
the next one or two offsets where they show the same marker (found in the same priority chain as
the lowest offset), when there is none; it counts its MARK word at its phase and its SPACE word
one strobe later in every period at any offset of its run (a 2-bit saturating count), keeps the
offsets of the run that received the word (moving ``o`` up by 0 to 2), and sets a flag per level
when the word, or a word one bit away from it, shows at an offset of the run; 3 words at one
offset with both flags lock the lane (``ALIGN_LOCK_WORDS``, ``dnb_phy_rx_pkg``); a period without
either word (decided at the SPACE strobe) drops a one-word candidate, or one that missed the period
before too (one more flag). ``pos1`` marks every strobe at the locked phase plus one, the
position-1 word, whether or not it is received as ``ALIGN_SPACE``. The offset and phase are kept
until the next alignment start. The module passes the strobe count of the delayed strobe and the
count before it (one decrement per module) to every lane. The track lane is not aligned.

Timing of the aligner (500 MHz): the strobe stage holds the detector trees, 4 levels of 2-input
ANDs for the markers and 4 levels of AND-OR for the near words, plus the clear of a 31-bit run
(one AND of two detector outputs and a gate on the vector) before the registers; the aligned word
for the deskew FIFO is the same 16:1 mux as before, so the receive latency (``perf_stream``, FDI
to FDI 14 cycles) does not change. The hunt stage reads the registered vectors through three 16:1
muxes on the same registered offset, in parallel (the vectors shifted by 0, 1 and 2), where it read
one; the run mask adds an AND and an OR of three between the muxes and the 2-bit count, and a 3-bit
priority select (the new run mask and the offset step) beside the count; the lowest-offset
priority chain is unchanged, with the run bits taken at each of its steps. No adder, comparator or
search is wider than before (the offset step is a 4-bit increment of a registered value). Not
measured by synthesis on this change.

Deskew FIFOs. One FIFO of ``D = deskew_depth`` words per data and spare lane, and one for the
valid lane that holds the 8-bit class of the aligned valid word (``vinfo_t``: ones count,
``VALID_DATA``, ``VALID_IDLE``, ``VALID_FIRST``) instead of the word. All lanes of a module share
the write pointer, written at every module strobe; each lane has its own read pointer, read at
every read strobe. Pointers carry a wrap bit; a read at occupancy 0 returns the word being written
in that cycle (write bypass). A read of an empty FIFO without a write, or a write to a full one
without a read, is flagged while the deskew checks.

Deskew controller (``deskew_state_e``):

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - State
     - Action
     - Next
   * - ``DS_IDLE``
     - not aligned (reset, or a FIFO error after alignment)
     - HUNT on a start
   * - ``DS_HUNT``
     - every lane's lock cleared at the start; lanes hunt for bit lock
     - ARMED when every expected lane (data and spare lanes of active modules not in
       ``rx_fail``, and their valid lanes) is locked, or 136 read strobes after the start (the
       registered all-locked flag is cleared at the start, so the locks of the previous
       alignment never arm it)
   * - ``DS_ARMED``
     - hunting continues
     - WINDOW at the first position-1 word of a locked lane that follows a quiet run of
       ``Dlim + 2`` read strobes without one (it records too), so the window opens at the
       earliest lane of a marker instance; FAIL 264 read strobes after the start
   * - ``DS_WINDOW``
     - every locked lane records the FIFO slot of its first position-1 word; each module keeps
       the age (words written since) of its latest record
     - MEASURE after ``Dlim + 1`` read strobes (the one that opened it and ``Dlim`` more)
   * - ``DS_MEASURE``
     - the least age over the modules that recorded is taken (a module that writes at this
       read strobe counts the word it writes)
     - SET at the next read strobe
   * - ``DS_SET``
     - every recorded lane's read pointer is set to its slot + least age + 2, the slot it reads
       at the following read strobe; the read-side ALIGN position is set to that word's position
     - DONE at the next read strobe
   * - ``DS_DONE``
     - ``align_done``; FIFO checks on recorded lanes
     - IDLE on an over- or underflow
   * - ``DS_FAIL``
     - no position-1 word in time: alignment failed (every lane unaligned)
     - HUNT on a start

``Dlim = min(D, 32) - 4``: 12 words at Baseband-DFE, 4 at RF-control. Setting the pointers to the
recorded slot plus the least age makes all lanes of all modules read the same word while the
latest lane reads the word it writes in that cycle (through the bypass): the least deskew wait.

End of ALIGN and descrambling. While aligned and ``rx_scr_sync`` is 0, every read strobe at ALIGN
position 0 reloads the descramblers with their seeds and samples which recorded data and spare
lanes read ``ALIGN_MARK``; two pipelined population counts compare that number with the number of
recorded lanes; when at most half show the mark, ``rx_scr_sync`` rises and the reloads stop.
``rx_scr_sync`` clears while ``scr_init`` and at a compare start in ``CMP_ALIGN_PRBS``. The
descrambler bank (one LFSR per logical lane, seed ``scr_seed(64*m + i)``) advances at every read
strobe.

Unmap, framing and de-striping
------------------------------

The read stage takes the deskewed physical lane words: placed lane ``q`` is physical lane
``q + H`` (one-hot 3:1 for ``H`` = 0, N/4, N/2), logical lane ``i`` is placed lane ``i + k`` with
the one-hot shift select of ``dnb_phy_lane_sel`` (``spares + 1`` inputs). The valid lanes give,
per active module, the three class flags and, summed over the active modules, whether the ones
reach ``VALID_START_MIN_ONES`` (4) per module.

The output stage runs while ``rx_frame_en``, ``rx_scr_sync`` and ``align_done`` are all 1 (else
the block position returns to 0 and nothing is delivered). Per read strobe with block position
``c``:

* ``c = 0`` and the ones threshold reached: first strobe of a block (framing error if a valid
  word is not ``VALID_FIRST``);
* ``c = 0`` and below the threshold: idle strobe, discarded (an event if a valid word is not
  ``VALID_IDLE``);
* ``c != 0``: next strobe of the block (framing error if not ``VALID_DATA``); ``c`` counts modulo
  ``Sb = G * blk_words``, so a block always runs ``Sb`` strobes.

The logical lane words are XORed with the descrambler words (when ``scr_en``) and their bytes
placed as slice ``c mod G`` of the output register: per RDI byte one AND-OR over the pairs (width
combination, physical module that can hold the byte's rank), selected by the registered
combination and rank one-hots (the rank of a module is the count of active modules below it, so
the same mux serves the subsets a module failover leaves; Baseband-DFE: 9 inputs per byte, 6
without failover), with a byte enable per slice.

Read strobe. The read strobe is the strobe of the lowest active module whose (synchronized)
receive clock is locked, through a registered one-hot select: module 0 on a link without
failover; the next module when module 0 is failed over or its forwarded clock stops, so that the
deskew FIFOs of the other modules keep being read and the alignment of the next DATATRAIN can
find the dead module. After slice ``G - 1`` the word leaves with
``pl_valid`` and ``pl_frame_err`` = OR of its strobes' errors.

Receive lane enables: every lane of the active modules while ``rx_frame_en`` is 0 (training), the
lanes that carry a logical lane while it is 1.

Pattern compare
---------------

Compare controller (``cmp_state_e``); ``cmp_start`` starts a compare of ``cmp_mode`` from any
state and clears the results.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - State
     - Action
     - Next
   * - ``CS_IDLE``
     - results held
     - on ``cmp_start``: RUN (TRACK, LANEID, PRBS), ALIGN (ALIGN, ALIGN_PRBS), DRAIN (NONE)
   * - ``CS_ALIGN``
     - the deskew controller aligns
     - when it finishes: SYNC (ALIGN_PRBS, alignment not failed), else DRAIN
   * - ``CS_SYNC``
     - wait for the end of ALIGN
     - GAP on ``rx_scr_sync``; DRAIN if ``align_done`` falls
   * - ``CS_GAP``
     - two read strobes
     - RUN
   * - ``CS_RUN``
     - window of ``cmp_length`` lclk cycles (at least one): counters count; PRBS skips the first
       ``PRBS_SETTLE_WORDS`` (2) words per module
     - DRAIN at the end of the window
   * - ``CS_DRAIN``
     - ``CMP_DRAIN_CYCLES`` (4): check registers, counters and limit flags settle
     - IDLE; results latched, ``cmp_done``

Checks: lane ID (``aligned == laneid_word(x)`` for identity, ``laneid_word(P - 1 - x)`` for
mirror); PRBS on the raw bit stream, ``w ^ scr_word(h)`` with ``h`` the 23 bits received before
the word, as ``^(h & MASK)`` with constant masks (any seed and bit offset pass); track lane
(``TRACK_WORD`` or ``TRACK_WORD_ALT`` and equal to the previous word, and every cycle without the
synchronized clock lock counts as an error word).

Results per mode: ``CMP_ALIGN``: a lane fails when it did not record in the window,
``cmp_lane_skew`` = locked but not recorded, ``cmp_valid_fail`` = valid lane not recorded;
``CMP_ALIGN_PRBS``: the same, or the PRBS counter above the limit; ``CMP_LANEID``:
``cmp_lane_fail`` = more than ``cmp_err_limit`` words that are not identity,
``cmp_lane_mirror`` = at most ``cmp_err_limit`` words that are not mirror; ``CMP_PRBS``: counter
above the limit; ``CMP_TRACK``: ``cmp_track_fail[m]`` above the limit. Results of inactive
modules are 0.

Error counters. Per data and spare lane of every module a 16-bit saturating counter counts error
words (``CMP_LANEID``: neither identity nor mirror; PRBS windows: PRBS error words); two more
counters per lane count the non-identity and non-mirror words for the lane ID decisions. All clear
at every ``cmp_start`` and on ``err_clear`` and reset to 0. The counter selected by ``lane_ctrl``
goes through a select register, a lane mux and a module mux.

Error reports
-------------

``ERR_DESKEW`` (context ``[23:16]`` lane, ``P`` for the valid lane; ``[25:24]`` module): a FIFO
over- or underflow of a recorded lane while ``rx_frame_en`` is 1. ``ERR_FRAMING`` (context
``[25:24]`` module of the first mismatching valid word): the first strobe with a framing mismatch
after ``rx_frame_en`` rose. In one cycle ``ERR_DESKEW`` wins, the framing error counts in its
``more`` (further errors of the first-error capture) and the framing report is spent.

Margin engine
-------------

``dnb_phy_rx_margin`` (chapter "Logical PHY", "Margin engine") is instantiated in ``dnb_phy_rx``
(``u_margin``). Its compare requests go to ``dnb_phy_rx_cmp`` (``mgn_start``, ``mgn_length``,
answered on ``mgn_done``; ``mgn_accept`` clears the error counters), its counter read to the
second select of ``dnb_phy_rx_err_cnt`` (``mgn_sel_module``, ``mgn_sel_lane``,
``mgn_err_count``), its offsets to the ports ``afe_rx_phase_ofs`` and ``afe_rx_vref_ofs``, and its
controls, status and results to the register block through ``dnb_margin_pkg::margin_ctrl_t`` and
``margin_status_t``. The glue in ``dnb_phy_rx`` gives it the mode ``MARGIN_ACTIVE`` always and, as
``idle_lanes``, the lanes of the active modules that the receive lane map does not use, only in
mission mode and only when ``MARGIN_CTRL.MODE`` is ``MARGIN_ACTIVE`` (a ``MARGIN_TRAIN`` start
therefore skips every lane); it aborts a sweep when receive framing goes off, reads results of a
lane outside the module as 0, and keeps ``MARGIN_STATUS.DONE`` until the next start.

**Input register.** ``dnb_phy_rx`` registers the unit's input ``margin_ctrl`` once (``mctl_q``)
before the engine, the link-health monitor and this glue use it, so no logic of the unit works on
the register block's fields in the cycle they arrive, the part of the period that the unit
boundary's budget leaves the port. Every field and pulse (``start``, ``sweep_abort``, ``mode``,
``module_sel``, ``lane_mask``, the step counts, limit and timers, ``health_en``, ``min_margin``,
``health_window``, ``health_threshold``, ``health_clear``) arrives one cycle later, all alike, so
their order is kept: a start accepts the fields written before it. ``MARGIN_STATUS.BUSY`` rises 3
cycles after the write of ``MARGIN_CMD.START`` executes, before the earliest read that can follow
it samples the status (4 cycles). The results read request (``res_rd``, ``res_lane``,
``res_dir``, ``res_step``) does not pass this register: the engine registers it per RAM bank
(below).

**Stages.** One state machine steps lane, direction and step (``MS_SCAN``, ``MS_CHECK``,
``MS_SET``, ``MS_SETTLE``, ``MS_CMP``, ``MS_READ``, ``MS_JUDGE``, ``MS_NEXT``, ``MS_SUM``,
``MS_RETURN``, ``MS_SKIP``, ``MS_END``). Every decision reads registers only:

* lane search: the mask is loaded into a shift register at start and shifted one lane per cycle,
  so the next lane is bit 0 (no priority encoder over ``P`` lanes);
* the idle-lane bit of the current lane is a registered ``NM x P`` to 1 mux, read a cycle later in
  ``MS_CHECK``; the lane's one-hot select of the offset registers is registered there too;
* ``MS_SET`` loads every lane's offset register from the one-hot select and the step value
  (``-step`` or ``+step``, a 5-bit negate); ``MS_SUM``, abort, the end and reset clear them;
* the counter is read ``READ_WAIT`` (2) cycles after ``cmp_done`` into a register, compared with the
  limit in ``MS_JUDGE`` (16-bit compare, registered), and the decision taken in ``MS_NEXT``.

**RAM.** 16-bit words, address ``{lane, direction, step}``, in banks of 8 lanes
(``RES_BANK_LANES``), each bank its own ``dnb_ram_1r1w`` of ``8 x 64`` = 512 words (8,192 bits),
above the wrapper's flop limit, so each maps to register-file macros in synthesis (four
``fakeregfile_128x64`` in ASAP7). Only the banks that hold lanes of the module are built:
RF-control 3 banks for its 18 lanes (1,536 words, 24,576 bits), Baseband-DFE 9 banks for its 68
lanes (4,608 words, 73,728 bits; one module's results, the module of the last sweep). The engine
writes one word per step (``MS_JUDGE``) and one summary per direction (``MS_SUM``, ``MS_SKIP``)
into the bank of ``lane_q``. The register side's read is taken into a per-bank register first:
each bank's read enable (``res_rd`` and the bank's index) and address (loaded only on a read of
that bank, so synthesis keeps one copy per bank); in the next cycle the bank reads its RAM, and
a cycle later the bank's word (the bank index registered along the read) goes into the output
register: data and ``res_valid`` 3 cycles after ``res_rd``, one read per cycle possible. Each
read register drives the pins of its own bank's macros and that bank's write-register compare
only, and the unit's input port drives no macro pin. With the register block's cycle from the
write of ``MARGIN_RES_SEL`` to ``res_rd``, ``MARGIN_RES`` is valid 4 cycles after the write,
the bound of chapter "Register map"; the register block's earliest following read (accepted 4
cycles after the write's, chapter "Register block") samples its read words 4 cycles after the
write executes, so it reads the new word. The glue's 0 for a lane outside the module is delayed
to match. A lane past the last bank reads 0 from the engine. The output register is reset, so
``MARGIN_RES`` reads 0 until the first read; the RAM content is undefined until written.

**Latency.** Per measured step ``settle + cmp_length + (cmp_done latency) + 6`` cycles, per
direction one settle at the trained point more, per lane 2 cycles of lane search and check.
``start`` is ignored while ``busy``; ``busy`` includes a compare that an abort left running, so a
late ``cmp_done`` is never taken for a new sweep.

**Verification.** ``dv/tests/phy/margin_sweep`` (RF-control) and ``margin_sweep_bbdfe``
(Baseband-DFE, sweeps on module 1), seeds 1 to 3 each: the engine against
the eye model ``dv/models/dnb_afe_eye.sv`` (per-lane edges set by the test, bits flipped beyond
the edge and for 6 cycles after an offset change), a PRBS source per lane and a compare model
written from the chapter; margins within one step of the eye, step counts, summaries, the
ACTIVE-mode skip of data lanes, abort and reset mid-sweep, reads on consecutive cycles of a
skipped data lane and a swept spare in different banks (each must return its own lane's exact
summary kind), the bound checker ``dnb_phy_rx_margin_sva`` (``res_valid`` 3 cycles after
``res_rd``) and covergroups over modes, directions and outcomes (100% in every seed).
``make test TESTS=margin_sweep``: 6 of 6 seeds pass (48 and 56 direction results checked per
seed). A scratch copy whose bank index was not carried along the read (the output selected by
the latest read's bank) failed the consecutive reads in every seed. A scratch copy with the
engine's settle time
(2 cycles) below the eye model's (6) failed every seed (margins 0 where the eye gives 2 to 10). At the
top level the engine runs against the PHY's own compare and counters: ``margin_active_rfctl``,
``margin_active_bbdfe``, ``link_health_rfctl`` and ``sw_margin`` (test plan).

Link-health monitor
-------------------

``dnb_phy_rx_health`` (chapter "Logical PHY", "Link health"): per lane one 16-bit saturating
window counter of PRBS error words (``prbs_err`` of the lane checks, counted in the cycle after
``chk_valid``) for lanes in ``idle`` and not ``under_margin``; a window timer (``HS_RUN``), one
cycle for the last counts (``HS_HOLD``), the registered above-threshold compares (``HS_FLAGS``),
then a shift-register scan that takes one lane per cycle (``HS_SCAN``, no priority encoder). A
sweep summary below ``min_margin`` takes its cycle first and holds the scan. Marks are decoded
per lane into ``degraded_lanes`` (to ``force_fail`` of the compare), the first lane since the
clear is kept for ``HEALTH_STATUS``, and ``lane_degraded`` pulses one cycle after a new mark.
Flops: Baseband-DFE ``136 x 17`` for the counters and flags plus the ``136``-bit scan register
and mask; RF-control ``18 x 17`` plus ``2 x 18``. Timing: the counter increment, a 16-bit
compare into a register, and the lane decode (module and lane compare) into the mask register,
each one stage.

RAMs and crossings
------------------

No RAM: the deskew FIFOs are flops (``dnb_phy_rx_lane_fifo``); Baseband-DFE ``2 x (68 x 16 + 8) x
16`` = 35,072 bits, RF-control ``(18 x 16 + 8) x 8`` = 2,368 bits. Crossings: ``afe_rx_clk_lock``
through ``dnb_cdc_sync`` (2 stages), the block's only synchronizer of it; the loopback override
follows in a register whose output this unit and the LTSM (``ctrl.rx_clk_lock``) both use, 3
cycles after a lock edge. The receive strobes are flop outputs of the AFE in lclk
(chapter "Analog front-end ports"); the FIFOs absorb the phase difference between modules.

Timing for 500 MHz
------------------

* Write side: the offset mux (16:1 per bit) from the registered offset into the FIFO; the
  detection ANDs (four levels) into the strobe registers; the valid-word class (a 16-bit ones
  count and three compares) into the valid FIFO.
* Read stage: the FIFO read mux (``D``:1) at the registered pointer, the 3:1 placement and the
  ``spares + 1`` shift, all one-hot AND-OR, into the read registers; the block-start threshold adds
  at most four 5-bit counts.
* Output stage: descrambler XOR and the de-striping AND-OR (up to 6 inputs) into the output
  register; the framing decision reads registered flags.
* Wide reductions are pipelined: the all-locked AND is registered, the end-of-ALIGN counts take
  four stages, the unmap selects four.
* Margin controls: the input ``margin_ctrl`` goes into the register ``mctl_q`` with no logic
  before it, but for the results read request, which reaches the engine's per-bank read
  registers through the bank decode (a compare of the lane's upper bits); each bank's read
  register drives the pins of its own four macros, never those of the whole RAM.

No synthesis or timing result for this unit is claimed here.

Parameters and elaboration checks
---------------------------------

``CFG`` must pass ``dnb_pkg::cfg_error`` and ``dnb_phy_pkg::phy_cfg_error``, and ``lanes`` must be
a multiple of 4. The FIFO depth must be a power of 2 of at least 4 and give a skew limit of at
least 1; ``spares`` at most 4; the lane check's lane index in range.

Differences from the specification
----------------------------------

* Latency at 4 and 2 GT/s: the chapter gives 2 strobe periods from the latest lane's receive
  strobe to ``pl_valid``; the RTL takes 2 cycles at every rate (less than the chapter), plus up to
  one strobe period when the latest lane's module strobes after module 0.
* Deskew: the specification sets each read pointer to the recorded position-1 slot, so the
  position-1 words of all lanes leave together; the RTL sets it to that slot plus the least age
  plus 2, so all lanes read the same later word with the least wait. The lanes are aligned the
  same way; only the wait differs.
* ``ERR_DESKEW`` is reported only while ``rx_frame_en`` is 1; in training a FIFO error after
  alignment only clears ``align_done``. The specification reports every over- or underflow after
  alignment.
* ``ERR_FRAMING`` is the first framing error after ``rx_frame_en`` rose (LINKINIT); the
  specification says after entry to ACTIVE.
* The end-of-ALIGN count includes the recorded spare lanes; the specification counts the aligned
  data lanes.
* Receive framing also requires ``align_done``; the specification names ``rx_frame_en`` and
  ``rx_scr_sync``.

Verification
------------

Unit tests: ``dv/tests/phy/phy_pair_skew`` (Baseband-DFE) and ``dv/tests/phy/phy_pair_skew_rfctl``
(RF-control), three seeds each; the test is described in the chapter "Logical PHY transmit". For
this unit it checks the compare results and the per-lane error counters with exact expected
counts (bit errors injected on chosen lanes in REVERSAL and REPAIRMB, a forwarded-clock lock drop
in REPAIRCLK), the counter clear, and that the received RDI stream equals the accepted one (order,
no loss, no extra word, no framing error) across per-lane skew up to the deskew limit; it prints
the measured RDI-accept-to-``pl_valid`` latency and fails when it exceeds the budget computed from
the chapter (transmit 1 strobe, the channel model's delay of the latest lane rounded up to whole
words, receive 2 cycles): the bound is exact, so a receive path of 3 cycles, or an aligner that
reads a lane without bit skew a strobe late, fails it. ``dv/tests/phy/phy_align_phase_rfctl``
runs the RF-control test with every compare started 68 strobes after the pattern change, while
the second ALIGN marker instance is crossing the lanes. One DATATRAIN runs with a dead lane (reads
0) that is not in ``rx_fail``: the deskew arms on its time bound, and the test requires that lane
alone to fail, ``align_done`` and ``rx_scr_sync`` after the compare, within the 4 ALIGN periods
that follow the compare start. On the clean channel of the data phases it
also requires no ``pl_frame_err``, no framing event and no error report. Not exercised there:
narrower widths and the upper region, blocks of more than one word, loopback, FIFO errors after
alignment and the error reports themselves.

``dv/tests/phy/phy_rx_popcount`` checks the pipelined population count of the end-of-ALIGN
detection (``dnb_phy_rx_popcount``) alone, at widths 18 and 136 (the receivers' lane counts of
the two configurations), 8 and 33: random, all-ones, all-zeros and single-bit vectors with gaps
in ``in_valid`` and a reset in traffic, every count and the 4-cycle latency against
``$countones`` of the vector sent, the full count reached at each width. The pair test above
cannot see a wrong partial sum there: with every lane aligned and marked alike, the end-of-ALIGN
decision compares two counts that scale together.

The unit is part of ``dnb_d2d_top`` and runs inside the top-level tests (``dv/tests/top/*``).

What was run
------------

De-striping by rank and the read strobe of the lowest locked active module (module failover):
``phy_pair_skew`` passed on this tree; at the top level the failover tests listed in chapter "Test
plan" passed, including a read strobe from module 1 (mask 0x2) and from module 2 (mask 0x4).

On commit bdad3b6 (one transmit stage, bit alignment at offsets 1 to 16, the lock rule of 3 marker
words, the window of ``Dlim + 1`` strobes), Verilator 5.052 with assertions on and random initial
values, through ``make test JOBS=4 TESTS="phy perf_stream wr_4k_throughput bringup train_ repair
train_reversal train_retrain"`` (the pair tests' seeds also straight from their executables):

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Test
     - Seeds
     - Result (rate, measured RDI accept to ``pl_valid`` against the computed budget)
   * - ``phy_pair_skew``
     - 1, 2, 3
     - pass: 8 GT/s 16 of 16 cycles, 4 GT/s 31 of 31, 2 GT/s 59 of 59 (17, 33 and 63 before:
       transmit one strobe less, and the latest lane read in the strobe that completes its word)
   * - ``phy_pair_skew_rfctl``
     - 1, 2, 3
     - pass: 4 GT/s 13 of 13, 4 GT/s 13 of 13, 2 GT/s 23 of 23 (15, 15, 27 before)
   * - ``phy_align_phase_rfctl``
     - 1, 2, 3
     - pass: 13, 13, 23 cycles
   * - ``train_lane_ber_rfctl`` (4 % word errors on one lane toward die A)
     - 1 to 12
     - 11 pass; seed 5 fails (the lane does not lock in the 4 GT/s MBTRAIN.DATATRAIN alignment
       and is repaired; known-failing, README known issues). The RTL before this lock rule
       failed seeds 5, 6 and 9 the same way
   * - ``bringup_bbdfe``, ``bringup_rfctl``, ``perf_stream``, ``wr_4k_throughput``, every
       ``train_*`` and ``retrain_traffic*`` test, ``ltsm_bringup``
     - as in their ``test.cfg``
     - pass (91 seeds in all with the PHY tests); ``perf_stream`` FDI to FDI 14 cycles idle and
       under load (target 14, now enforced), AXI to AXI 25.06 and 25.54 idle

The latency equals the budget in every seed. Before the deskew window had ``Dlim + 1`` strobes,
the offsets 1 to 16 alone failed ``phy_pair_skew_rfctl`` seed 3 (2 GT/s): the lanes at the skew
limit were locked but not recorded (``cmp_lane_skew``), since at 4 and 2 GT/s the window of
``Dlim`` read strobes held the position-1 words of ``Dlim`` strobes only; at 8 GT/s the two-cycle
delay of ``pos1`` let it hold one more. A first form of the lock rule that counted ``ALIGN_SPACE``
words alone locked the dead lane of the DATATRAIN pass (a lane at 0 shows ``ALIGN_SPACE`` at every
offset), which the rule's "both kinds" condition excludes. A bit-level model of the lock rule (a
scratch script, not committed: ALIGN stream, random bit skew and hunt start, one flipped bit in 4 %
of the words) left 2 of 6,000 lanes unlocked by the third whole instance after the start and none
by the fourth, with no false lock; with a run of zero words before the ALIGN pattern (as after
``PAT_CLOCK``) and the hunt started inside it, 17 of 3,000 by the third instance (the zero run
forms an ``ALIGN_SPACE`` candidate that takes two periods to drop).

Lock rule with runs and near-marker words (the rule of the chapter now), Verilator 5.052, assertions
on, random initial values, ``make test JOBS=2 SEEDS=all`` on a loaded machine:
``train_lane_ber_rfctl`` seeds 1 to 12 pass (seed 5 included, which failed with the rule before: its
lane's three ``ALIGN_MARK`` words of one alignment were corrupted, the first one in its last bit);
``pm_abort`` 1 to 3, ``train_sb_delay_retrain_rfctl`` 1 to 3 and ``bringup_rfctl`` 1 to 3 pass; on
the Baseband-DFE pair ``bringup_bbdfe`` 1 to 3, ``pm_abort_bbdfe`` 1,
``train_sb_delay_retrain_bbdfe`` 1 and 2 and ``perf_stream`` 1 and 2 pass, ``perf_stream`` FDI to
FDI 14 cycles idle and under load (target 14), AXI to AXI 25.06 idle. The Baseband-DFE seeds ran on
the RTL before the run mask's single-offset constant was retyped for slang (same function). After
that retyping, on the final RTL: every unit bench of ``dv/tests/phy`` (``margin_sweep``,
``margin_sweep_bbdfe``, ``phy_align_phase_rfctl``, ``phy_pair_skew`` with RDI accept to ``pl_valid``
16 of 16 cycles at 8 GT/s, ``phy_pair_skew_rfctl``, ``phy_rx_popcount``; seeds 1 to 3 each),
``train_lane_ber_rfctl`` 1 to 12 again, ``bringup_rfctl`` 1 to 3, ``train_repair_stuck_rfctl``,
``train_repair_noisy_rfctl`` and ``train_clock_lane_rfctl`` 1 and 2 pass (39 seeds), and ``make
lint`` passes (59 checks). ``train_skew_m4x16`` was not run: its four-module build did not compile
within the runner's 1,800 s on the loaded machine. The bit-level model of
``scripts/bit_lock_enum.py`` and the RTL agreed on 16,000 random hunts (a co-simulation of the
aligner alone, not in the suite).
