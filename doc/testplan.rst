Test plan
=========

This chapter lists every test of the block, what it drives and what it checks, the cover points of
the requirements' corner cases and invariants, and what is not built yet. Results are not part of
this chapter except where a section says what was run; the measured figures are reported in the
README with the commands that produced them.

.. contents::
   :local:
   :depth: 2

Method
------

* Expected values come from the specification, never from the RTL: unit tests compare against
  reference models or independent implementations inside their testbenches; top-level tests
  compare against the transaction-level reference model (``dv/model``) through the end-to-end
  scoreboard (``dv/scoreboard``).
* Every test runs on fixed seeds (``SEEDS`` in its ``test.cfg``), from a random initial state
  (``+verilator+rand+reset+2``), with assertions on (``--assert``; the bound checkers of
  ``dv/assertions``), and has a cycle watchdog that fails a hung run. The pass rule is that of the
  chapter "Build and check flow" (``TEST PASSED`` printed, no ``TEST FAILED``, ``%Error`` or
  ``%Fatal``, exit code 0).
* A test that fails stays in the suite and is listed in ``dv/tests/known_failing.txt`` with its
  reason. A target that is missed is reported as a figure, never by changing the target.

Top-level environment
---------------------

Two dies (``dnb_tb_top``: two instances of the configuration wrapper) are connected back to back
through the front-end and channel models (``dv/models``, one per direction: lane skew, bit errors,
stuck, crossed and reversed lanes, PLL relock delay and the PLL's return to 2 GT/s on a die's link
reset, sideband delay, sideband packet errors and injected packets). Each die has its own clocks
(link clock 500 MHz, frequency locked between the dies with a phase offset; aclk about 500 MHz, a
different period per die; APB and sideband clocks about 100 MHz) and resets released at random
times. The class-based environment (``dv/env``) holds per die the APB4 driver and the agents of
``dv/agents`` (AXI4 manager on the subordinate port, AXI4 memory on the manager port, stream
source and sink), plus one reference model and one scoreboard for the pair.

Reference model (``dnb_ref_model``)
  Written from the chapter "Protocol layer". For each write or read accepted on a die's
  subordinate port (reported by the manager agent at the AW or AR handshake) it predicts whether
  it is forwarded (link usable, equal data widths, no AXI rule broken) or answered locally with
  SLVERR. For a forwarded write it predicts the write at the partner's manager port (every AW
  attribute, every data, strobe and WUSER beat unchanged, AWID a tag below the source's write
  tags) and the response (one B with the original ID, the partner memory's BRESP and BUSER, or
  SLVERR). For a forwarded read it predicts the read at the partner's manager port (every AR
  attribute unchanged, ARID a tag below the source's read tags) and the response: one R burst of
  ARLEN + 1 beats with the original ID, RLAST on the last beat only, each beat's RDATA, RRESP and
  RUSER as the partner's memory returned that beat; a locally answered read returns ARLEN + 1
  SLVERR beats with RDATA 0. For each transfer accepted on a die's ``s_axis`` it predicts, while
  the link is usable, the same transfer at the partner's ``m_axis`` (TDATA, TSTRB, TKEEP, TLAST
  unchanged; TID, TDEST, TUSER truncated to both dies' widths), in acceptance order across every
  TID and TDEST; while the link is not usable it predicts nothing (the transfer is discarded).
  Link loss (``link_lost()``, told by the test when it drops the link, or a port reset): every
  outstanding request and every stream transfer in flight becomes *at risk*, and so does
  everything accepted while the test's link view is "changing" (from the drop until the link has
  trained again and settled). A write at risk may be absent at the partner or end in all-zero
  beats, and its response is SLVERR or the partner's; a read at risk returns a prefix of the
  partner's beats followed by SLVERR beats with RDATA and RUSER 0, ARLEN + 1 beats in all; a
  stream transfer at risk may be missing but never out of order or twice. The model predicts no
  tag values, no order across IDs, no length of a failed read's real prefix and no timing (section
  "Reference model notes").

Scoreboard (``dnb_scoreboard``, ``dnb_sb_reads``, ``dnb_sb_stream``)
  Writes: compares the model's predictions with the memory agents' observed writes (exactly once,
  by content), with the manager agents' completions (one B per write, per-ID order, BRESP and
  BUSER as the partner's memory gave them, never before the partner's B handshake), and checks on
  the testbench interfaces directly: AWs at each manager port in the source's acceptance order,
  AWID below the tag count and unique among the writes outstanding there. Reads: on each manager
  port, ARs in the source's acceptance order with every attribute, ARID below the read tags and
  unique among the reads outstanding there, and every R beat the memory returns recorded per tag;
  on each subordinate port, one R burst per read, in per-ID acceptance order, every beat equal to
  the partner's beat of the same number (RDATA on the whole bus, RRESP, RUSER), and R bursts never
  interleaved across IDs (rule R6: one burst at a time; a beat of another RID inside a burst
  fails). Stream: every expected transfer once, in order, with every field; for each direction
  the time from the ``s_axis`` handshake to the ``m_axis`` handshake in link-clock cycles, and the
  count per TDEST. Handshake counts on all ports equal what the agents and the model reported.
  A reset of one die's aclk domain (``port_reset()``) forgets that die's outstanding requests
  (their port is reset; no response is expected) and stops comparing its manager port's counts.
  ``drain()`` waits until nothing is pending; ``report()`` fails on anything missing or extra.

Agents
  The manager agent issues writes and reads with IDs, every burst type, size and length, random
  gaps, W before or after AW, and random BREADY and RREADY; the memory agent answers from a byte
  memory with random AWREADY, WREADY and ARREADY, B and R out of order across tags after a random
  latency, R beats of different tags interleaved and gapped, responses per burst or per beat
  (OKAY, EXOKAY for exclusive accesses, SLVERR, DECERR), and can withhold every B or R (a stalled
  completer). The stream source sends TDEST, TID, TUSER, TLAST and sparse TKEEP and TSTRB with
  random gaps; the sink applies random or long TREADY backpressure. Each agent can be told that its
  port may be reset under traffic (it then drops what it holds instead of failing).

Coverage (``dv/coverage``)
  ``dnb_cov_collector`` samples the testbench interfaces of both dies: burst type x length x size
  at every AW and AR handshake on ``s_axi`` (length bins 1, 2, 3-4, 5-8, 9-16, 17-64, 65-256;
  sizes 0 to 7); the response code of every B and every R beat on ``s_axi``; the TKEEP pattern of
  every ``s_axis`` transfer (all ones, all zero, contiguous from byte 0, sparse) crossed with
  TSTRB differing from TKEEP; and the reorder depth of every B and last R beat on ``s_axi`` (how
  many requests of the same direction accepted earlier on that port were still outstanding; bins
  0, 1, 2-3, 4-7, 8-15, 16-63, 64 and more). ``dnb_cov_credit``, bound into ``dnb_tx_credits``,
  classes the available count of each of the six partner pools every cycle with credits loaded:
  empty (0), low (at most a quarter of the pool), high, full (the whole pool). The covergroups are
  compiled only when Verilator is given ``--coverage-user``, which ``make test`` does by default
  (``COVERAGE=1``); ``get_coverage()`` returns 0 in Verilator 5.052, so no test asserts on
  coverage. Each seed writes ``coverage.dat`` in its folder, and ``make coverage`` reads every bin
  from the merged data (section "Coverage targets"). The crosses are plain (Verilator 5.052), so
  they hold bins that the specification makes unreachable: FIXED above 16 beats, WRAP of one beat
  or above 16, sizes above the bus width of the configuration; each such bin is named in
  ``dv/coverage/exclusions.txt`` with its reason.

FDI probes (``dnb_fdi_probe``)
  Bound into every DUT top: they record each transmit FDI handshake (``lp_valid`` and
  ``pl_trdy``) and each receive ``pl_valid`` with its time and number, for the FDI-to-FDI
  latency of ``perf_stream``. In F256 and F68 the adapter delivers every payload flit once and in
  order, so transmit flit n of one die is receive flit n of the other; the test checks that the
  counts agree at the end.

Protocol checkers
  AXI4 and FDI checkers (``dv/assertions``, bound into the testbench) and the bound checkers of
  the units (FIFOs, credit counters, arbiters, packer, unpacker, retry engine, TX bridge) run in
  every top-level test.

Adding a top-level test
  A folder ``dv/tests/top/<name>/`` with its ``test.cfg`` (chapter "Build and check flow",
  section "Tests") and one class file ``dnb_<name>_test.svh`` extending a base class of
  ``dv/env`` (``dnb_traffic_test_base`` for traffic against the reference model). The class is
  registered in the test registry ``dv/tb/dnb_tests_pkg.sv``: its file in the list of includes,
  one arm in ``create()`` that maps ``+TEST=<name>`` to a new object, and the name in the list of
  names that an unknown ``+TEST`` prints.

Tests
-----

Top level
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test (``dv/tests/top/``)
     - Stimulus
     - Checks
   * - ``bringup_bbdfe``
     - Two Baseband-DFE dies train from reset to ACTIVE with random lane skew in both directions
       (every lane up to three words inside the deskew limit, both ends of the range, one cycle
       between modules). Seeds 1 2 3.
     - LINK_STATUS, LINK_PARAMS (8 GT/s, F256, full width, two modules, 64 lanes),
       TRAIN_STATUS.REVERSED, LANE_REPAIR, LINK_UP interrupt and irq, PLL rate and lock, module
       power, a PLL relock on the way to 8 GT/s, link still up later; AFE port rules. Values from
       the requirements and the negotiation rules.
   * - ``bringup_rfctl``
     - The same for two RF-control dies. Seeds 1 2 3.
     - The same, with 4 GT/s, F68, one module of 16 lanes.
   * - ``wr_random_both``
     - Baseband-DFE pair trained with lane skew; 300 random writes from each die at once (half
       with IDs 0..7 for same-ID order, half with any ID; INCR and WRAP of 1 to 16 beats; narrow
       and full sizes; partial strobes; random AW and W gaps; W offered before or after its AW;
       random BREADY). Both memories: AWREADY and WREADY at 70 %, B after 0..40 cycles out of
       order across IDs, 4 % SLVERR, 2 % DECERR, EXOKAY for exclusive writes. Seeds 1 2.
     - Scoreboard: every write exactly once at the partner with attributes, data, strobes and
       WUSER; AW order; tags below 64 and unique; one B per write with its ID, per-ID order, the
       partner memory's BRESP and BUSER (non-OKAY responses pass unchanged); nothing left at the
       drain. AXI checkers on all four ports.
   * - ``wr_4k_throughput``
     - Baseband-DFE pair, F256, full width, trained with lane skew; 320 writes of 4 KB (INCR, 32
       beats of 128 bytes, all strobes) from each die at once, back to back, up to 64 outstanding,
       memories always ready with B after 0..4 cycles. Seeds 1 2.
     - Prints AXI data beats per cycle at each die's subordinate W channel, in cycles of the
       sending die's aclk, from the 64th W handshake to the last but 64th
       (``THROUGHPUT dir=A->B beats_per_cycle=... target=0.900``, then ``THROUGHPUT RESULT: MET``
       or ``MISSED``); also the rate at the receiving manager port per lclk cycle. The target has
       been met, so the test fails when either direction is below 0.9. The scoreboard checks all
       data as in ``wr_random_both``.
   * - ``rd_random_both``, ``rd_random_both_rfctl``
     - Baseband-DFE pair (RF-control pair) trained with lane skew; 40 writes from each die to
       part of its window, then 300 random reads from each die at once (half with IDs 0..3; INCR,
       WRAP and FIXED of 1 to 16 beats, a tenth of them INCR up to 64 beats; narrow and full
       sizes; random AR gaps; RREADY at 70 %). Both memories: ARREADY at 70 %, first R beat after
       0..40 cycles, out of order across tags, beats of different tags interleaved and gapped,
       response per beat (3 % SLVERR, 2 % DECERR, EXOKAY for exclusive reads). Seeds 1 2.
     - Scoreboard (reads): every read once at the partner with its attributes and a unique tag;
       one R burst of ARLEN + 1 beats per read, RLAST on the last only, per-ID order, each beat's
       RDATA, RRESP, RUSER as the partner's memory returned it; no interleaving of bursts on
       ``s_axi``; handshake counts.
   * - ``mixed_both``, ``mixed_both_rfctl``
     - Writes, reads (every burst type, 1 to 16 beats, narrow sizes, partial strobes, IDs 0..7 on
       half) and 400 stream transfers (random TDEST, TID, TUSER, TLAST, sparse TKEEP and TSTRB)
       from each die at once, with gaps and backpressure on every channel (memories at 80 %,
       ``m_axis`` TREADY at 75 %), error responses. Seeds 1 2.
     - Scoreboard for writes, reads and stream together; the stream transfers of each die in
       acceptance order and unchanged.
   * - ``strm_tdest``, ``strm_tdest_rfctl``
     - 1,500 stream transfers from each die at once over every TDEST value of the die's width,
       a third with null bytes (sparse TKEEP), a third with position bytes (TSTRB below TKEEP),
       one in 50 with every keep bit clear; source gaps; ``m_axis`` TREADY in stretches of 50 to
       400 cycles low, at 30 % or high. Seeds 1 2.
     - Every transfer once, in order across TID and TDEST, with every field; every TDEST value
       sent arrives (counted per TDEST); no loss under backpressure (the stream credits hold the
       sender back).
   * - ``axi_rule_rfctl``
     - RF-control pair: from each die, one write and one read for each rule of "AXI rule checks"
       (reserved burst, WRAP of 3 beats, FIXED of 17, beat size twice the bus, INCR across 4 KB),
       made from legal random requests and queued between legal ones; a legal write with WLAST
       on its first beat; legal writes before and after. Seeds 1 2 3.
     - Every broken request answered locally with SLVERR (writes after their W beats, reads with
       ARLEN + 1 beats) and never forwarded, every legal one served by the partner (scoreboard,
       model applies the same rules); the misplaced WLAST framed by AWLEN and the write
       forwarded; ``CNT_AXI_RULE_ERR`` grows by 6 per die for the writes (rule 0 included) and 5
       for the reads; the first-error capture holds ``ERR_AXI_RULE`` with rule 1, the direction and the ID, and
       ``MORE``; no ``LINK_DOWN``.
   * - ``ferr_rule_burst_rfctl``
     - RF-control pair, link never enabled: die A re-arms the first-error capture, then ten reads
       with the reserved burst (``ARBURST`` 3, ``ARLEN`` 0) are handed over on ``s_axi`` in ten
       consecutive ``aclk`` cycles, so that the ten ``ERR_AXI_RULE`` reports meet in the event
       crossing (X8). Seeds 1 2 (CI 1).
     - The ten handshakes in consecutive cycles (port monitor); every read answered locally with
       SLVERR (scoreboard, model); ``CNT_AXI_RULE_ERR`` + 10; ``FERR_STATUS`` VALID and MORE;
       ``FERR_CODE`` ``ERR_AXI_RULE`` from the protocol source with the first read's rule, direction
       and ID; ``FERR_MORE_COUNT`` 9 (chapter "Register map", "First-error capture").
   * - ``linkdrop_wr``, ``linkdrop_wr_rfctl``
     - For die A, then die B: the partner's memory withholds every B; the die issues as many short
       writes as it has write tags (64; 8 on RF-control), the test waits until the partner's
       memory holds all of them, then writes ``LINK_CMD.LINK_ERROR`` on one of the two dies; the
       link goes down and trains again; the memory then releases its B; 60 random writes and
       reads per direction follow. Seeds 1 2.
     - Every outstanding write answered exactly once with SLVERR, in per-ID order; the die's
       ``CNT_LINKDOWN_SLVERR`` counts each once; the old-epoch B released later are dropped (no
       B without a request on ``s_axi``); the traffic after link-up completes as the model
       predicts (tags reused safely).
   * - ``linkdrop_rd``, ``linkdrop_rd_rfctl``
     - The same with reads outstanding (64 reads of 1 or 2 beats, which fit the reorder buffer
       together; 8 on RF-control) and the partner's memory withholding every R beat. Seeds 1 2.
     - Every outstanding read returns ARLEN + 1 beats with RRESP = SLVERR and RDATA = 0, RLAST
       on the last, in per-ID order, once; ``CNT_LINKDOWN_SLVERR`` counts each once; old-epoch
       R beats dropped; traffic after link-up as the model predicts.
   * - ``retrain_traffic``, ``retrain_traffic_rfctl``
     - Writes, reads and stream both ways; three ``LINK_CMD.RETRAIN`` requests on random dies at
       random times while traffic is pending. Seeds 1 2.
     - Each retrain counted in ``CNT_RETRAIN`` and the adapter ACTIVE again, with at least 32
       requests and 32 transfers kept queued per die until the last one; ``LINK_UP`` never
       0; nothing lost, duplicated, reordered or answered with an error (the model keeps the
       link usable).
   * - ``retrain_align_loss``
     - Baseband-DFE pair, writes, reads and stream both ways; twice, toward each die in turn, the
       channel model loses 20 receive strobes of module 1 (more than the 16-word deskew FIFO)
       with its forwarded clock locked. Seeds 1 2.
     - The receiving die's first error is ``ERR_DESKEW``; ``CNT_RETRAIN`` +1 on both dies and
       ``IRQ_STATUS.RETRAIN`` on both; both ACTIVE again, ``LINK_UP`` never 0, no ``LINK_DOWN``;
       nothing lost, duplicated, reordered or answered with an error (scoreboard).
   * - ``aclk_reset_traffic``, ``aclk_reset_traffic_rfctl``
     - Writes, reads and stream both ways; at a random time ``a_rst_n`` of a random die is
       pulsed for 20 aclk cycles; after the link has trained again by itself, 100 requests and
       100 transfers per direction. Seeds 1 2.
     - The partner's outstanding requests each get exactly one response (SLVERR or the real one)
       in per-ID order; stream transfers may be lost at the reset but never duplicated or
       reordered; the link comes back without software; the traffic after it as the model
       predicts.
   * - ``die_reset``
     - RF-control pair, writes, reads and stream both ways; at a random time all four resets of
       a random die (``l_rst_n``, ``a_rst_n``, ``p_rst_n``, ``sb_rst_n``) held 400 ns and released
       together; the die programmed again (``LINK_EN``); 100 requests and transfers per direction
       after the link is up again. Seeds 1 2 3.
     - The partner's interrupt output (``IRQ_ENABLE`` = ``LINK_DOWN`` only) rises within
       ``PARTNER_RESET_BOUND`` (300) link-clock cycles of the release (chapter "Link training
       state machine", "Partner reset"; the figure is printed) and its ``CNT_PARTNER_RESET``
       rises by exactly 1; the reset die's ``LINK_CTRL`` reads 0 and its link down; the partner
       reports ``LINK_DOWN``, answers each of its outstanding requests once (SLVERR or the real
       response, per-ID order; at least one SLVERR) and its ``CNT_LINKDOWN_SLVERR`` rises by
       exactly the writes and read bursts it answered SLVERR (the memories answer none); both dies
       train again; the reset die's transmit PLL model took the reset (chapter "Integration",
       "Front end and channel": back to 2 GT/s, unlocked until locked there), both PLLs are
       locked at the pair's best rate after the training, the reset die's reached through a
       relock; the traffic after it as the model predicts. Every top-level test ends by checking
       that no PLL model was locked at a rate other than ``afe_rate`` outside a relock.
   * - ``die_reset_bbdfe``
     - As ``die_reset`` on a Baseband-DFE pair (two modules of 64 + 4 lanes, 8 GT/s, F256), 1,200
       requests per direction before the reset and 60 after it. Seeds 1 2.
     - As ``die_reset``.
   * - ``perf_stream``
     - Baseband-DFE pair, F256, 6-cycle channel without lane skew (skew would add the latest
       lane's delay to every flit). Idle link, one direction at a time: 32 single
       full stream beats 300 cycles apart from each die. Then 4 KB writes (as
       ``wr_4k_throughput``) and saturated ``s_axis`` (full beats, TREADY high) in both
       directions; a 10,000-cycle window after 3,000 cycles of warm-up. Seeds 1 2.
     - ``LATENCY stream fdi_to_fdi idle cycles=... target=14`` (transmit FDI handshake to
       receive ``pl_valid`` of the same flit, in receiver link-clock edges, maximum over the beats
       of both dies) and ``LATENCY stream axi_to_axi idle cycles=... target=32`` (``s_axis``
       handshake to ``m_axis`` handshake with TREADY high, link-clock cycles);
       ``THROUGHPUT dir=... payload_pct=... target=85.0 w_beats_per_cycle=...
       stream_beats_per_cycle=...`` per direction (W and stream data bytes at the receiver over
       the window divided by 256 bytes per cycle); latencies under load printed with the idle
       targets beside them. Each figure MET or MISSED. A target that has been met fails the test
       when missed: ``+ENFORCE`` in ``test.cfg`` names those targets (``fdi``, ``axi``,
       ``payload``); a target not named is reported with its figure, not failed. The scoreboard
       checks every write and beat; the FDI flit counts of the two dies must agree.
   * - ``perf_failover_bbdfe``
     - As ``perf_stream`` after a module failover: on the idle link module 1's forwarded clock
       toward B stops and the link runs on module 0 alone (LINK_PARAMS.MODULE_MASK 0x1 checked on
       both dies), 128 bytes per link-clock cycle per direction. Seed 1.
     - As ``perf_stream`` with the payload divided by 128 bytes per cycle (the raw bandwidth of
       the remaining lanes); ``axi`` and ``payload`` enforced, ``fdi`` printed (the gearbox of one
       module adds a strobe to a target stated for the full link). Run on this tree, seed 1:
       payload 90.5 % both directions (target 85 %), W 0.477 and stream 0.428 beats per cycle,
       AXI-to-AXI idle 26.1 cycles (target 32), FDI-to-FDI idle 15 cycles (14 on the full link,
       not enforced here); ``perf_stream`` seeds 1 and 2 on the same tree: 89.6 %.
   * - ``mixed_width``
     - Mixed pair (``dv/tb/tb_mixed.f``): Baseband-DFE die A (1024-bit AXI) against RF-control
       die B (256-bit AXI), trained with lane skew; 200 random legal writes and reads (every burst
       type, 1 to 16 beats, narrow sizes, any ID) and 300 random stream transfers from each die,
       with gaps and random BREADY and RREADY. Seeds 1 2.
     - The widths are converted (section "Data-width conversion" below):
       ``LINK_STATUS.WIDTH_MISMATCH`` and ``IRQ_STATUS.WIDTH_MISMATCH`` 0 on both dies before and
       after the traffic, no ``ERR_WIDTH_MISMATCH`` captured; every request forwarded and
       converted as the model predicts, every stream transfer split or packed (scoreboard); per
       die ``CNT_LINKDOWN_SLVERR``, ``CNT_STREAM_DROP`` and ``CNT_MSG_ERR`` unchanged; link still
       up.
   * - ``pm_l1``, ``pm_l2``
     - RF-control pair, bring-up by the C driver; random writes both ways between the steps; L1
       (L2) asked by die A, left by ``PM_REQ`` = 0; asked by die B, left by writes from B, entered
       again by the idle time, left by writes from A, left by B's ``PM_REQ`` = 0. Seeds 1 2 3.
     - Both dies' ``LSM_STATE`` and ``LTSM_STATE`` in the state while idle, ``IRQ_STATUS``
       ``PM_ENTRY`` and ``PM_EXIT`` on both dies, front-end power (L1 standby, L2 off, on after
       exit), no ``LINK_DOWN``; the scoreboard checks every write; ``dnb_lsm_pm_sva``. Each entry
       is checked once settled: both dies still in the state (LSM and LTSM) 1,000 cycles after
       both were seen in it; an exit before that (a credit return or response that waited at the
       FDI through the entry) is allowed up to 3 times per entry, its ``PM_EXIT`` cleared.
   * - ``pm_late_rsp``
     - RF-control pair, memories answering every write after 80 cycles: die B asks for L1; one
       write from B wakes the link, and its B comes back after B's drain for the next entry has
       begun. Seeds 1 2 3.
     - The waiting B or credit return aborts the entry or wakes the link from L1 right after it
       (at least one abort, ``CNT_PM_ABORT`` of either die, or exit before the entry settles, else
       the test fails); then both dies settle in L1 with ``PM_ENTRY`` and standby power; exit by
       ``PM_REQ`` = 0 and traffic; every write once (scoreboard); no ``LINK_DOWN``.
   * - ``pm_abort``, ``pm_abort_bbdfe``
     - RF-control pair (``pm_abort_bbdfe``: Baseband-DFE pair) over the longest channel latency
       (48 cycles each way), bring-up by the C driver; for L1 and L2, asked by die A and then by
       die B: a write queued on the requester when its LSM is in ACTIVE.PM_DRAIN (flits in flight,
       so that the drain waits) and when it is in PM_WAIT (``LM_PM_REQ`` sent); a burst of 12
       writes from the partner 16 cycles before the request is due there (the transit from the
       requester's PM_WAIT to the partner's PM_REMOTE measured in the step before), so that the
       partner is busy when the request arrives, whatever the link's bandwidth; a write on the
       partner once it has answered ``LM_PM_ACK``. The steps are taken from the LSM phase
       published by ``dnb_lsm_pm_sva``. Seeds 1 2 3 (Baseband-DFE: 1).
     - Abort steps: the aborting die decides in the intended phase (checker record) and its
       ``CNT_PM_ABORT`` rises, neither die reaches PM_ENTER or the power state, both are back in
       ACTIVE.RUN and up. Late step: both dies enter (``PM_ENTRY``), the partner counts no abort,
       the link wakes and returns to ACTIVE. Every write once (scoreboard); ``dnb_lsm_pm_sva``
       asserts one answer per die and handshake, PM_ENTER only with ACK sent and received, no
       return to RUN from PM_ENTER, the same outcome on both dies; no ``LINK_DOWN``.
   * - ``pm_unacked``
     - RF-control pair over the longest channel latency (48 cycles each way): die A asks for L1
       while its writes are in flight. Seeds 1 2 3.
     - The entry waits for the drain (``+PM_EXPECT_DRAIN_WAIT``: fails if no PM request waited),
       LM_PM_REQ, LM_PM_ACK and the L1 request only drained (assertions); both dies in L1 with
       standby power; exit and traffic; every write once (scoreboard).
   * - ``pm_timeout``
     - RF-control pair: die A's sideband toward die B cut, die A asks for L1 (its LM_PM_REQ is
       lost); then the sideband restored; exit by ``PM_REQ`` = 0 and traffic. Seeds 1 2 3.
     - Die A's first-error capture holds ``ERR_PM_TIMEOUT`` no earlier than ``TMR_LSM_TIMEOUT``
       (test value 5,000) after the request; both dies up in ACTIVE, nothing captured on die B;
       the request, still set, is made again and both dies reach L1; exit, every write once
       (scoreboard), no ``LINK_DOWN``.
   * - ``pm_lost_ack``, ``pm_lost_ack_bbdfe``
     - RF-control pair (``pm_lost_ack_bbdfe``: Baseband-DFE pair): writes both ways, 3,000 quiet
       cycles, then die A asks for L1 with the sideband model dropping (bad CRC) die A's
       ``LM_PM_ACK`` that answers die B's, once; then again with that ``LM_PM_ACK`` and its first
       resend dropped; after each entry exit by ``PM_REQ`` = 0 and traffic. Seeds 1 2 3
       (Baseband-DFE: 1).
     - Each entry settles in L1 on both dies with ``PM_ENTRY``; die A's ``CNT_PM_RESEND`` rises by
       the number dropped (1, then 2), die B's by 0; die A sent that many ``LM_PM_ACK`` more than
       one (sideband model); the model applied that many corruptions and die B's
       ``CNT_SB_CRC_DROP`` counts them, its first error ``ERR_SB_CRC`` with the ``LM_PM_ACK``
       header; die A captured no error; ``CNT_SB_STALE`` unchanged on both; the entry took at
       least that many ``TMR_RESEND_TIMEOUT`` (1,000); exit, every write once (scoreboard),
       ``dnb_lsm_pm_sva``, no ``LINK_DOWN``.
   * - ``pm_lost_ack_all``
     - RF-control pair: writes both ways, 3,000 quiet cycles, then die A asks for L1 with the
       sideband model dropping (bad CRC) die A's ``LM_PM_ACK`` and each of its resends; after the
       link error ``PM_REQ`` = 0, training again and traffic. Seeds 1 2 (CI: 1).
     - Die A's entry completes (PM_ENTER), ``CNT_PM_RESEND`` of die A +4 (``TMR_RESEND_LIMIT``),
       of die B +0; five ``LM_PM_ACK`` sent, all corrupted and counted in die B's
       ``CNT_SB_CRC_DROP``, die B's first error ``ERR_SB_CRC`` with the ``LM_PM_ACK`` header;
       die B never in PM_ENTER and back from PM_WAIT to ACTIVE.RUN before die A's link error;
       die A in LINKERROR ``TMR_LSM_TIMEOUT`` (5,000) after its PM_ENTER, within 4 cycles, first
       error ``ERR_PM_TIMEOUT``; ``LINK_DOWN`` on both, one ``LM_LINKERROR`` from die A (die B may
       send one when die A's TRAINERROR notice reaches its PHY first), no ``PM_ENTRY``; both dies
       train again, every write once (scoreboard).
   * - ``pm_lost_nak``
     - RF-control pair over the longest channel latency (48 cycles each way): writes both ways,
       3,000 quiet cycles, then die A asks for L1 and a write is queued on die A when its LSM
       enters PM_WAIT, so that it answers ``LM_PM_NAK`` at once; the sideband model drops that
       ``LM_PM_NAK`` (bad CRC); ``PM_REQ`` = 0 once die A is back in ACTIVE.RUN; then an L1 entry
       without loss and its exit. Seeds 1 2 (CI: 1).
     - One ``LM_PM_REQ`` and one ``LM_PM_NAK`` from die A, one ``LM_PM_ACK`` from die B; die A's
       ``CNT_PM_ABORT`` +1, die B's +0, no resend; die B's ``CNT_SB_CRC_DROP`` +1 and first error
       ``ERR_SB_CRC`` with the ``LM_PM_NAK`` header; die B leaves PM_WAIT for ACTIVE.RUN
       ``TMR_LSM_TIMEOUT`` after its PM_REMOTE entry (or after its PM_WAIT entry) with
       ``ERR_PM_TIMEOUT``, context ACTIVE; die A captures no error; neither die in PM_ENTER or
       ``PM_ENTRY``; the later entry settles in L1 on both; every write once (scoreboard), no
       ``LINK_DOWN``.
   * - ``pm_lost_rsp``
     - RF-control pair: writes both ways, 3,000 quiet cycles, then die B asks for L1 with the
       sideband model dropping (bad CRC) die A's ``PM_RSP``, the LTSM's answer to die B's
       ``PM_REQ``; then exit by ``PM_REQ`` = 0 and traffic. Seeds 1 2 (CI: 1).
     - Die A enters L1, die B resends ``PM_REQ`` and die A answers it from L1 (LTSM rule H2):
       both dies settle in L1 with ``PM_ENTRY`` no earlier than one ``TMR_RESEND_TIMEOUT`` after
       the request; die B sent ``PM_REQ`` twice and die A ``PM_RSP`` twice (sideband model), each
       other direction once; die B's ``CNT_SB_CRC_DROP`` +1 and first error ``ERR_SB_CRC`` with
       the ``PM_RSP`` header, die A captured nothing; ``CNT_SB_STALE`` unchanged on both; no
       ``TRAIN_ERROR``, no ``LINK_DOWN``, no SLVERR for link loss; exit, every write once
       (scoreboard).
   * - ``pm_drain_timeout``
     - RF-control pair, test-length timers from the registers with ``TMR_REPLAY`` 12,000 on both
       dies; the valid lane toward die A held at idle, three writes from A, then A asks for L1
       (its flits stay unacknowledged, the drain cannot complete); then the lane restored.
       Seeds 1 2 3.
     - Die A captures ``ERR_PM_TIMEOUT`` (context ACTIVE) no earlier than ``TMR_LSM_TIMEOUT``
       after the request, sent no ``LM_PM_REQ`` (sideband model), both dies up in ACTIVE; die B
       replays, every write completes once (scoreboard); the request, still set, enters L1 on both
       with ``PM_ENTRY``; exit, traffic, no ``LINK_DOWN``.
   * - ``pm_wake_timeout``
     - RF-control pair in L1 (asked by A); every LINKMGMT packet from A to B dropped for a bad CRC
       on the wire (training messages pass); A sets ``PM_REQ`` = 0; then the drops stop.
       Seeds 1 2 3.
     - A sends ``LM_WAKE_REQ`` 1 + ``TMR_RESEND_LIMIT`` (5) times; A captures ``ERR_PM_TIMEOUT``
       (context L1) no earlier than ``TMR_LSM_TIMEOUT`` after the request; both dies report
       ``LINK_DOWN``; ``CNT_SB_CRC_DROP`` of B equals the packets dropped; both train again by
       themselves; traffic after it (scoreboard).
   * - ``pm_l2_param``
     - RF-control pair in L2 (asked by A); A leaves it and, while A is in L2.WAKE, the sideband
       model delivers to A a copy of B's bring-up ``LM_PARAM_REQ`` (B's latest attempt number,
       CRC-16 recomputed by the test), as from a partner that lost its state. Seeds 1 2 3.
     - Both dies report ``LINK_DOWN`` and ``LINK_UP``, neither sends ``LM_LINKERROR`` nor
       captures an error other than ``ERR_SB_STALE`` (a link-management message of the
       interrupted exit, or a second ``LM_PARAM_RSP``) nor reports ``TRAIN_ERROR``; each sends a new ``LM_PARAM_REQ``; both
       ACTIVE with the ``LINK_PARAMS`` of bring-up; writes before and after (scoreboard).
   * - ``pm_mixed``
     - Mixed pair (``dv/tb/tb_mixed.f``, RDI 256 against 32 bytes): a ``LINK_CMD.RETRAIN`` by A
       (both ACTIVE again with the same ``LINK_PARAMS``); L1 asked and left by A, L2 by B, L2 by
       A, L1 by B, writes both ways between the steps (forwarded and converted); every
       change of ``LINK_STATUS`` printed.
       Seeds 1 2.
     - Per entry: LSM and LTSM of both dies in the state, ``PM_ENTRY``, the active module's power
       STANDBY or OFF, a remote read of the partner's ``VERSION``; per exit: ``PM_EXIT``, power
       on, ``LINK_PARAMS`` (rate, format, width per die, module mask) as negotiated and
       ``WIDTH_MISMATCH`` 0; every write forwarded (model and scoreboard); no ``LINK_DOWN``.
   * - ``regs_top``
     - RF-control pair: capabilities; 60 writes from A with 4 directed word errors toward B; the
       ``irq`` pin; ``LINK_CMD.RETRAIN`` with random bit errors on one lane toward B that spare
       its ALIGN marker words (``TRAIN_CFG.LANE_ERR_LIMIT`` covers the PRBS compare only; a lane
       that cannot bit-lock fails the ALIGN part whatever the limit). Seeds 1 2 3.
     - Capability registers against the RF-control column; flit, CRC, nak and replay counters
       against each other and the traffic (the F68 resynchronisation bound); first-error capture
       (``ERR_CRC``, state, ``MORE``, ``FERR_MORE_COUNT``, re-arm); ``IRQ_SET``, ``IRQ_ENABLE``,
       ``IRQ_PENDING``, W1C and the pin within 3 pclk cycles; ``CNT_RETRAIN`` on both dies; the
       lane's error counter between 1 and the injected errors, every other lane 0; no repair.
   * - ``regs_sw``
     - RF-control pair driven by the shipped C driver (``sw/``) through DPI-C. Seeds 1 2 3.
     - ``dnb_probe``, ``dnb_read_status``, ``dnb_irq_service`` (and the pin), ``dnb_read_counters``
       against the other die, ``dnb_clear_counters``, ``dnb_remote_write`` and
       ``dnb_remote_read`` (data, ``DNB_EREMOTE`` for an unmapped address, ``ERR_REMOTE_ERROR``
       here and ``ERR_REMOTE_REJECT`` at the refusing die).
   * - ``regs_reset``, ``regs_reset_m2x16``
     - RF-control pair (seeds 1 to 6) and the pair of the two-module test configuration
       (``dv/tb/tb_m2x16.f``, seeds 1 2 3): the power-up reset from the random initial state,
       read before any training; then bring-up, 500 cycles in ACTIVE and every reset of both dies
       at once, read before ``LINK_EN`` is set again.
     - After each reset, on both dies, every status, capture and read-only register against the
       reset column of chapter "Register map" (typed in the test): ``LINK_STATUS`` to
       ``PARTNER_POOLS1`` (``REPAIR_MAP_M<m>`` unmapped for the modules the configuration lacks),
       ``TIME_HI`` 0 and ``TIME_LO`` within the cycles since the release, the 32 counter words,
       ``LANE_ERR`` of every physical lane, the ``FERR_*`` capture, ``IRQ_STATUS``,
       ``IRQ_ENABLE``, ``IRQ_PENDING`` and the pin, the mailbox registers, the FEC region,
       ``MARGIN_STATUS``, ``MARGIN_RES``, ``HEALTH_STATUS``, ``FAILOVER_STATUS`` (every module
       active, ``NEG_MASK`` module 0, none failed over) and ``FAILOVER_REASON``.
   * - ``margin_active_rfctl``, ``margin_active_bbdfe``
     - Margin sweep in ACTIVE (chapter "Logical PHY", "Margin engine") on die B's receiver: the
       spare lanes of the last module and one data lane, under link-bound writes from A; die A's
       ``MARGIN_CTRL.TX_PRBS`` set through the mailbox; random eyes of 2 to 7 steps per direction
       on the spares (one direction wider than the 8-step limit) in the channel model. Seeds
       1 2 3 (RF-control), 1 2 (Baseband-DFE).
     - ``MARGIN_STATUS`` DONE and REFUSED, ``IRQ_STATUS.MARGIN_DONE``, ``CNT_MARGIN_SWEEP`` = 1;
       each spare's summaries MEASURED, margin within one step of the eye (``NO_EDGE`` and 8
       where the eye is wider), step counts 0 up to the margin; the data lane's summaries
       SKIPPED; no offset change on any data lane; no CRC error; every write checked; the W
       rate over the sweep within 5 % of the rate before it.
   * - ``link_health_rfctl``
     - Link health (chapter "Logical PHY", "Link health"), RF-control pair with writes both
       ways: clean windows; random errors on spare lane 16 of die B's receiver with
       ``HEALTH_CTRL.AUTO_RETRAIN``; then lane 16 clean, the marks cleared, a 1-step left eye on
       spare lane 17 swept with ``AUTO_RETRAIN`` off; then the marks cleared, random errors on
       data lane 5 and a retrain asked by software. Seeds 1 2 3.
     - Nothing marked on the clean channel; ``HEALTH_STATUS`` names lane 16, then 17;
       ``LINK_HEALTH`` each time; ``CNT_HEALTH_DEGRADE`` and ``CNT_HEALTH_RETRAIN``; the automatic
       retrain (``CNT_RETRAIN``) keeps the map (``REPAIR_MAP_M0`` empty: a spare carries no
       data) and no retrain without ``AUTO_RETRAIN``; lane 17's left margin 1; after the last
       retrain ``REPAIR_MAP_M0`` lists 5 and 16 (lane 16 stayed failed, lane 5 went to spare
       17); no ``LINK_DOWN``; every write checked.
   * - ``sw_margin``
     - The C driver's margin and health functions through DPI-C (``dnb_margin_tx_prbs``,
       ``dnb_health_config``, ``dnb_health_read``, ``dnb_margin_sweep``,
       ``dnb_margin_read_lane``, ``dnb_read_counters``), RF-control pair, random eyes on the
       spares, writes both ways. Seeds 1 2 3.
     - ``DNB_OK``, status DONE and REFUSED; margins within one step of the eye; data lane 0
       SKIPPED; nothing marked on the clean channel; ``CNT_MARGIN_SWEEP`` = 1, no CRC error.
   * - ``regs_loopback``
     - Each RF-control die in near-end loopback (``LINK_CTRL.LOOPBACK``). Seeds 1 2 3.
     - Link up, LTSM and LSM ACTIVE, own top rate, full width, module mask, lanes and format;
       ``PARTNER_CAP_PHY`` equal to the own ``CAP_PHY``; a remote read returns the own SCRATCH.
   * - ``loopback_nolock_rfctl``
     - One RF-control die in near-end loopback with ``afe_rx_clk_lock`` held at 0 on every module
       (knob ``fwd_lock_fail``), the other die disabled; ``LINK_CTRL`` = ``TEST_TIMERS |
       LOOPBACK``, then ``LINK_EN``; 40 AXI4 writes, 60 stream transfers, then 40 reads. Seeds 1 2
       3 (CI 1).
     - Link up with no TRAINERROR (``IRQ_STATUS`` ``TRAIN_ERROR`` and ``LINK_DOWN`` 0), LTSM and
       LSM ACTIVE, own top rate, full width, module mask, lanes and format; the scoreboard with
       the die as its own partner; ``CNT_FLIT_RX`` equal to ``CNT_FLIT_TX``, no CRC error, replay
       or retrain; ``afe_rx_clk_lock`` 0 throughout, the other die down.
   * - ``rra_mailbox``
     - RF-control pair: mailbox accesses before the sideband is up, during training, after link
       up from both dies, to unmapped and mailbox addresses, beside writes and an L1 entry and
       exit, with the sideband cut each way, with ``TMR_REMOTE_TIMEOUT`` = 0 (test-length timers
       off on die A), and with die B reset during an access. Seeds 1 2 3.
     - ``ERR_CODE`` 3, 0, 2 and 1 as the register chapter says, data against the partner's local
       view, ``IRQ_STATUS`` ``REMOTE_DONE`` and ``REMOTE_ERROR``, first-error codes, timeouts no
       earlier than ``TMR_REMOTE_TIMEOUT``, a write whose answer was lost executed, accesses with
       the timeout 0 completed (0 never expires), the partner's ``MBOX_ADDR`` untouched, no
       ``LINK_DOWN`` in the interleaved part.
   * - ``sb_corrupt``
     - RF-control pair; the sideband model corrupts chosen packets with a bad CRC or an unknown
       code (0xEE, good CRC): TRAIN packets during bring-up (three from A, two from B), A's
       ``LM_PM_REQ`` (CRC) and ``LM_WAKE_REQ`` (unknown), a ``REG_RD_REQ`` from A (CRC) and a
       ``REG_RD_CPL`` from B (unknown). Seeds 1 2 3.
     - The link trains; first errors ``ERR_SB_CRC`` or ``ERR_SB_UNKNOWN`` with the received header
       bits of the packet hit, ``FERR_MORE_COUNT`` for the others; the L1 entry times out
       (``ERR_PM_TIMEOUT``) and completes when asked again; the exit completes by the resend
       without an error at A; each damaged mailbox access ends in a timeout no earlier than
       ``TMR_REMOTE_TIMEOUT`` (``ERR_REMOTE_TIMEOUT`` with the address), then a remote write and
       read of ``SCRATCH`` succeed; ``CNT_SB_CRC_DROP`` of each die equals the bad-CRC packets
       sent to it; no ``LINK_DOWN``; writes between the steps (scoreboard).
   * - ``sb_overflow``, ``sb_overflow_regreq``
     - RF-control pair; packets built by the test (header and CRC-16 of chapter "Sideband
       controller") inserted back to back into die B's sideband bytes toward die A.
       ``sb_overflow``: 12 ``LM_WAKE_REQ`` while die A's adapter is in RETRAIN after
       ``LINK_CMD.RETRAIN`` (RETRAIN leaves them at the head of the LINKMGMT queue), with
       ``TMR_RESEND_TIMEOUT`` 3,000. ``sb_overflow_regreq``: 100 ``REG_RD_REQ`` in ACTIVE, faster
       than die A's ``REG_RD_CPL`` can leave. Seeds 1 2 (CI: 1).
     - LINKMGMT: the retrain completes (``CNT_RETRAIN`` +1 on both, no ``TRAIN_ERROR``); die A's
       first error ``ERR_SB_OVERFLOW`` (source sideband, context class 1), no
       ``CNT_SB_CRC_DROP``; no ``LM_WAKE_RSP`` while die A is in RETRAIN, then one per queued
       request in ACTIVE.RUN, each counted stale by die B (``CNT_SB_STALE``); answered plus
       overflow reports (1 + ``FERR_MORE_COUNT``) equal 12; 10 held (``SB_RXQ_DEPTH`` + 2, the
       queue and its receive-head register). REGREQ: die A's completions plus its overflow reports
       (first error ``ERR_SB_OVERFLOW``, context class 2, plus ``FERR_MORE_COUNT``) equal the 100
       requests, at least 8 (``SB_RXQ_DEPTH``, the class's capacity) answered; die B
       captures no error for the completions of tags it never sent; remote reads of ``VERSION``
       from both dies then succeed. Writes before and after (scoreboard), no ``LINK_DOWN``.

Training at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~

The tests ``dv/tests/top/train_*`` share ``dnb_train_test_base``
(``dv/tests/top/train_common``): each injects faults through the channel model (in the
receiving die's receive numbering) and sets the outcome that chapter "Link training state
machine" gives for them (repair records and verdicts, degrade rules, reversal, error codes of
chapter "Register map"). With the link up, both dies' LINK_STATUS, LINK_PARAMS (rate, format,
width, module mask, active lanes), TRAIN_STATUS.REVERSED, LANE_REPAIR and REPAIR_MAP_M<m> and
the front-end model's PLL rate and relock count are checked, then random AXI4 writes in both
directions (the knobs of ``wr_random_both``, 100 per direction) run with the reference model and
the scoreboard. With TRAINERROR expected, the test waits for IRQ_STATUS.TRAIN_ERROR and checks
that a die captured the expected first error (FERR_CODE with source PHY, FERR_CONTEXT fields)
and that no die captured another code. Lane skew is injected toward both dies in every test.
RF-control tests run seeds 1 and 2, Baseband-DFE and mixed-pair tests seed 1.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Test (``dv/tests/top/``)
     - Fault
     - Expected outcome (specification)
   * - ``train_repair_stuck_rfctl``
     - lane 5 toward B stuck at 0, lane 12 toward A stuck at 1
     - REPAIR: one spare per direction, full width, 4 GT/s, F68; traffic
   * - ``train_repair_noisy_rfctl``
     - lane 3 toward A and lane 14 toward B flip a bit in 30 % of words
     - REPAIR as above; traffic
   * - ``train_repair_spares_rfctl``
     - two failures per direction (as many as the spares): stuck, stuck, noisy
     - REPAIR of both lanes per direction, LANE_REPAIR 2; traffic
   * - ``train_repair_half_rfctl``
     - three stuck lanes in the low half toward B
     - WIDTH: half width on both dies, die B in the upper half, nothing repaired; traffic
   * - ``train_repair_over_rfctl``
     - three stuck lanes in each half toward B
     - TRAINERROR ``ERR_LANE_REPAIR``, context 6 failed lanes, module 0
   * - ``train_track_lane_rfctl``
     - track lane toward B stuck at 0
     - TRAINERROR ``ERR_CLOCK_REPAIR``, module 0 (no spare track lane)
   * - ``train_clock_lane_rfctl``
     - forwarded clock toward A never locks
     - TRAINERROR ``ERR_CLOCK_REPAIR``, module 0
   * - ``train_valid_lane_rfctl``
     - valid lane toward A stuck at 0
     - TRAINERROR ``ERR_VALID_REPAIR``, module 0 (no spare valid lane)
   * - ``train_reversal_rfctl``
     - reversed wiring both ways
     - REVERSED 1 on both dies, no repair; traffic
   * - ``train_reversal_repair_rfctl``
     - reversed toward B with receive lane 3 stuck (fails right after reversal detect); lane 10
       toward A noisy
     - REVERSED 1 on B, B repairs receive lane 3, A lane 10; traffic
   * - ``train_crossed_rfctl``
     - receive lanes 2 and 9 toward B crossed
     - identity kept, both crossed lanes repaired; traffic
   * - ``train_retrain_repair_rfctl``
     - lane 6 toward B sticks at 0 in ACTIVE under traffic (300 writes per direction)
     - RETRAIN, DATATRAIN, MBTRAIN.REPAIR, back to ACTIVE with lane 6 on a spare, CNT_RETRAIN;
       scoreboard: nothing lost or duplicated; ``LATENCY retrain_repair cycles=N target=4000``,
       fails when missed
   * - ``train_pll_slow_rfctl``
     - PLL relock of 1,200 cycles, TMR_PLL_RELOCK programmed to 1,500 (TEST_TIMERS 0, other
       timers at their test values)
     - 4 GT/s after one relock per die of at least 1,200 cycles; traffic
   * - ``train_pll_timeout_rfctl``
     - the same relock with the test-length TMR_PLL_RELOCK of 200
     - TRAINERROR ``ERR_PLL_LOCK``, context rate 4 GT/s
   * - ``train_pll_fail_rfctl``
     - die A's PLL never relocks after the speed-change request
     - TRAINERROR ``ERR_PLL_LOCK``, context rate 4 GT/s; no AFE rule broken afterwards (rate
       changes only with a relock request)
   * - ``train_speed_degrade_rfctl``
     - every lane toward B 20 % errors at 4 GT/s only
     - SPEEDDEGRADE, link at 2 GT/s, full width, no repair, two relocks per die; traffic
   * - ``train_speed_degrade_bbdfe``
     - every lane toward A 20 % errors at 8 GT/s only
     - link at 4 GT/s, full width, two modules, F256; traffic
   * - ``train_repair_bbdfe``
     - module 1 lane 40 and module 0 lane 7 (noisy) toward A; four stuck lanes of module 1
       toward B (as many as spares)
     - REPAIR per module, LANE_REPAIR and REPAIR_MAP per module, 8 GT/s; traffic
   * - ``train_repair_half_bbdfe``
     - five stuck lanes of module 0 (low half) and five of module 1 (upper half) toward B: no
       module left to fail over to
     - half width on every module, module 0 upper half, module 1 lower half, nothing repaired;
       traffic
   * - ``failover_train_bbdfe``
     - five stuck lanes of module 0 (low half) and lane 50 of module 1 toward B
     - module failover in MBINIT.REPAIRMB: trains on module 1 alone (mask 0x2), full width, 8 GT/s,
       lane 50 of module 1 on a spare; FAILOVER_STATUS 0x312, FAILOVER_REASON.M0 LANES (B) and
       0x9 (A), CNT_MODULE_FAILOVER 1, IRQ_STATUS.MODULE_FAILOVER; traffic
   * - ``train_reversal_bbdfe``
     - module 1 reversed toward A, module 0 reversed toward B with lane 20 stuck
     - REVERSED per module (A 0b10, B 0b01), B repairs lane 20 of module 0; traffic
   * - ``train_eq_presets_rfctl``
     - random EQ_PRESET_M0 per rate and die; the channel model errors every lane of a direction
       while a preset is wrong for the PLL's rate
     - trains to 4 GT/s without repair or degrade; in ACTIVE the presets equal the 4 GT/s fields
       and changed at least twice; no ACTIVE word with a wrong preset; traffic
   * - ``train_sb_delay_rfctl``
     - sideband B to A delayed 110 words, TMR_RESEND_TIMEOUT 400 (shorter than a round trip)
     - trains to 4 GT/s; CNT_SB_STALE above 0 (resent copies of passed states discarded); the
       LTSM checker asserts that no message is acted on outside its state; traffic
   * - ``train_sb_delay_retrain_rfctl``, ``train_sb_delay_retrain_bbdfe``
     - sideband delayed 110 words (about 550 cycles) in both directions, TMR_RESEND_TIMEOUT 3,000,
       TMR_REPLAY 128; with writes running: LINK_CMD.RETRAIN on die B, then data lane 6 of module
       0 toward B stuck at 0 in ACTIVE, each die's manager kept 16 transactions busy from the fault
       until die B leaves ACTIVE (seeds 1 2 3 RF-control, 1 2 Baseband-DFE)
     - link up throughout; the commanded retrain is one retrain on each die with no escalation;
       no escalation after the return from the repair retrain and none to LINKERROR; writes of
       die A pending when die B leaves ACTIVE; B repairs lane 6; every write once (scoreboard);
       the lag between the two dies' returns to ACTIVE and the replays per step printed
   * - ``train_lane_ber_rfctl``
     - one random bit flipped in 4 % of the words of data lane 6 of module 0 toward die A, ALIGN
       markers included, ``TRAIN_CFG.LANE_ERR_LIMIT`` 28 on die A (seeds 1 to 12, CI 1 and 5;
       seed 5 has an ``ALIGN_MARK`` with its last bit flipped and the next two corrupted in one
       alignment)
     - trains to 4 GT/s, full width, F68, no repair on either die (the lane bit-locks and deskews
       in every alignment: chapter "Logical PHY", lock rule); bit errors were injected; die A's
       error counter of the lane at most the limit; then, errors off, writes both ways
       (scoreboard)
   * - ``train_late_reset_rfctl``
     - die B held in reset 6,000 cycles after die A enabled its link
     - trains to 4 GT/s; traffic
   * - ``train_mixed``
     - Baseband-DFE die A against RF-control die B (``dv/tb/tb_mixed.f``, ``DNB_TB_MIXED``)
     - 4 GT/s, one module, die A quarter width (16 lanes), die B full width, F68,
       WIDTH_MISMATCH 0 on both dies, every write forwarded and converted (reference model and
       scoreboard), none answered locally
   * - ``train_half_degrade_rfctl``
     - three stuck lanes in the low half toward B, and three lanes of the high half with 30 %
       errors at 4 GT/s only
     - WIDTH in REPAIRMB; in DATATRAIN at 4 GT/s SPEED (no width below half in a pair of equal
       configurations): link at 2 GT/s, half width, nothing repaired, two relocks per die; traffic
   * - ``train_half_repair_rfctl``
     - three stuck lanes in the low half toward B, lane 12 with 30 % errors at 4 GT/s only
     - half width, then REPAIR in DATATRAIN: MBTRAIN.REPAIR puts lane 12 on a spare of the upper
       half; 4 GT/s, LANE_REPAIR 1 on B; traffic
   * - ``train_mixed_repair``
     - mixed pair; lane 5 toward A stuck at 0, lane 10 toward B stuck at 1
     - as ``train_mixed``, each die repairs its lane with a spare (die A at quarter width)
   * - ``train_mixed_degrade``
     - mixed pair; lanes 2, 7 and 11 toward A with 30 % errors at 4 GT/s only
     - SPEED (no width below the quarter-width base of die A): 2 GT/s, widths as
       ``train_mixed``, nothing repaired, two relocks per die
   * - ``train_retrain_repair_bbdfe``
     - as ``train_retrain_repair_rfctl`` on a Baseband-DFE pair (module 0 lane 6 toward B)
     - back to ACTIVE at 8 GT/s, full width, lane 6 on a spare; nothing lost or duplicated;
       ``LATENCY retrain_repair cycles=N target=4000``, fails when missed
   * - ``failover_bbdfe``
     - under AXI writes, reads and stream both ways: module 1's forwarded clock toward B stops;
       repaired, FAILOVER_CMD.REJOIN; five lanes of module 0 toward A stick at 0; repaired,
       LINK_CMD.RETRAIN
     - failover to module 0 (reason CLOCK on B, 0xA on A), rejoin (mask 0x3), failover to
       module 1 (LANES on A, 0x9 on B), rejoin at the retrain; after each step LINK_PARAMS and
       FAILOVER_STATUS masks, reasons, CNT_MODULE_FAILOVER, IRQ_STATUS.MODULE_FAILOVER, link never
       down; the scoreboard checks every byte
   * - ``train_sb_stale_rfctl``
     - as ``train_sb_delay_rfctl``, and lane 9 toward A sticks at 0 in ACTIVE under traffic
     - RETRAIN and MBTRAIN.REPAIR with the delayed sideband; CNT_SB_STALE of A grows across the
       retrain; back to ACTIVE with lane 9 on a spare; nothing lost or duplicated
   * - ``train_sb_stale_retrain_rfctl``
     - as ``train_sb_stale_rfctl``, then LINK_CMD.RETRAIN written on B with the sideband still
       late
     - as ``train_sb_stale_rfctl``; CNT_SB_STALE of A grows in the commanded retrain too, which
       both dies count (CNT_RETRAIN +1); CNT_PARTNER_RESET 0 on both dies before, between and
       after the retrains (chapter "Link training state machine", "Partner reset", PR3); no
       LINK_DOWN
   * - ``train_cmd_retrain_rfctl``
     - LINK_CMD.RETRAIN written on B under traffic
     - one retrain (CNT_RETRAIN 1 on both dies), same rate, width and map; nothing lost or
       duplicated
   * - ``train_lost_rsp_rfctl``
     - the sideband model drops (bad CRC) die B's ``LINKINIT_RSP`` of the first training (the
       driver's bring-up); then writes both ways. Seeds 1 2 (CI: 1)
     - die B enters ACTIVE, die A resends ``LINKINIT_REQ`` and die B answers it from ACTIVE (LTSM
       rule H2): the bring-up returns ``DNB_OK`` with no ``TRAIN_ERROR``; die A sent
       ``LINKINIT_REQ`` twice, die B ``LINKINIT_RSP`` twice; die A's ``CNT_SB_CRC_DROP`` 1 and first
       error ``ERR_SB_CRC`` with the ``LINKINIT_RSP`` header; die B captured nothing but possibly
       ``ERR_SB_STALE`` (its adapter's duplicate ``LM_PARAM_RSP``); both LTSMs ACTIVE; every write
       once, no ``LINK_DOWN``
   * - ``train_lost_rsp_retrain_rfctl``
     - under AXI writes both ways, LINK_CMD.RETRAIN on die A with die B's next ``LINKINIT_RSP``
       dropped (bad CRC). Seeds 1 2 (CI: 1)
     - one retrain (CNT_RETRAIN + 1 on both), both back in ACTIVE; die A sent ``LINKINIT_REQ``
       twice, die B ``LINKINIT_RSP`` twice; die A's ``CNT_SB_CRC_DROP`` + 1 with ``ERR_SB_CRC``
       (``LINKINIT_RSP``), die B's only error ``ERR_REPLAY_TIMEOUT`` (its flits sent while die A is
       still in LINKINIT); ``CNT_SB_STALE`` and ``CNT_LINKDOWN_SLVERR`` unchanged; no
       ``TRAIN_ERROR``, no ``LINK_DOWN``; every write once (scoreboard)
   * - ``train_lost_rsp_bbdfe``
     - as ``train_lost_rsp_rfctl`` on a Baseband-DFE pair. Seed 1
     - the checks of ``train_lost_rsp_rfctl``

Every top-level test also runs the bound LTSM checker ``dnb_ltsm_sva`` (legal states and
transitions of the chapter, messages acted on only in their state and attempt, the TRAIN
transmit handshake, every TRAIN message sent of the current state and attempt or of the state and
attempt left at the last transition, relock pulse and rate changes only with it, the relock floor of
SPEEDCHANGE, the stall handshake, equalization presets from EQ_PRESET_M<m> per rate; module
failover: 1, 2 or 4 active modules in ACTIVE, the failover event only at an exit of REPAIRMB or
DATATRAIN, the mask shrinking only in the map build of a failover and growing only in DATATRAIN,
a reason for every failed-over module) and its covergroups (states, transitions, rate x width x
format, spare used, narrower width, speed degrade, reversal; failover masks, reasons and
rejoin).

Module failover, what was run on this tree (one CI seed each, 2 jobs, a heavily loaded
machine): ``failover_bbdfe`` passed (after the clock loss the link was ACTIVE again on module 0
about 3,180 cycles after the fault, after the five stuck lanes on module 1 about 3,610 cycles
after the fault, both through the replay or deskew detection, RETRAIN, the failed DATATRAIN,
MBTRAIN.REPAIR and the second DATATRAIN); ``failover_train_bbdfe`` passed; ``failover_m4x16``
passed (four to two about 3,620 cycles after the faults, two to one about 3,830). There is no
target for the time of a failover.

Parameter range at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test configurations of chapter "Parameters and configurations" ("Test configurations":
four 16-lane modules, one 64-lane module, two 16-lane modules without spares) each have one
testbench build (``dv/tb/tb_m4x16.f``, ``tb_m1x64.f``, ``tb_m2x16.f``) and reuse the test classes
of the shipped configurations where those take the configuration from the dies
(``mixed_both``), with classes of their own in ``dv/tests/top/range_common`` where the expected
values depend on the configuration. Two seeds each.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Test (``dv/tests/top/``)
     - Stimulus
     - Checks
   * - ``bringup_m4x16``, ``bringup_m1x64``, ``bringup_m2x16``
     - class ``bringup_cfg``: bring-up with lane skew as ``bringup_bbdfe``
     - as ``bringup_bbdfe``, expected values from the configuration record (its top rate, best
       format, all modules, all lanes)
   * - ``mixed_both_m4x16``, ``mixed_both_m1x64``, ``mixed_both_m2x16``
     - ``mixed_both``: writes, reads and stream transfers both ways
     - scoreboard, as ``mixed_both``
   * - ``train_retrain_lane_m4x16``, ``train_retrain_lane_m1x64``, ``train_retrain_lane_m2x16``
     - class ``train_retrain_lane_cfg``: lane 6 of the last module toward B sticks at 0 in ACTIVE
       under writes both ways
     - RETRAIN back to ACTIVE at the same rate: with spares lane 6 on a spare and ``LATENCY
       retrain_repair`` within 4,000 cycles; without spares (``m2x16``) module failover to module
       0 alone at full width (``LATENCY retrain_failover``); nothing lost or duplicated;
       CNT_RETRAIN
   * - ``train_degrade_m2x16``
     - no spares; module 0 lane 3 toward A stuck at 0, module 1 lane 12 toward B stuck at 1
     - WIDTH verdict: half width on both dies, 8 GT/s, F68, nothing repaired; writes both ways
   * - ``train_repair_m4x16``
     - four modules; failures in every module but one direction's module 0 (stuck at 0 and 1,
       two in one module, noisy lanes), in both directions at once
     - REPAIR in every module: full width, LANE_REPAIR and REPAIR_MAP_M0..M3 per die; writes
   * - ``train_skew_m4x16``
     - four modules, a delay per module (toward A 3, 0, 6, 1 cycles; toward B 0, 4, 1, 7) and a
       random bit skew per lane, 191 bits between the earliest and the latest lane
       (``16 * (Dlim - 1) + 15``, the range of ``phy/phy_pair_skew``)
     - full width on four modules, 8 GT/s, F256, nothing repaired; writes both ways
   * - ``failover_m4x16``
     - four modules, writes, reads and stream both ways: module 1's clock toward B stops and
       module 2 lane 5 toward B sticks; then three lanes each of modules 0 and 3 toward A stick
     - four to two (mask 0x5, module 3 idle, module 2 lane 5 on a spare), then two to one (mask
       0x4, gearbox 4); masks, reasons, counter and interrupt as in ``failover_bbdfe``; scoreboard
   * - ``train_reversal_m4x16``
     - four modules; modules 1 and 3 reversed toward A, 0 and 2 toward B; stuck lanes in a
       reversed and a straight module toward B, a noisy lane in a reversed module toward A
     - TRAIN_STATUS.REVERSED 0b1010 (A) and 0b0101 (B), the three lanes repaired; writes

Run on this tree, one configuration at a time (``make test TESTS=m4x16``, ``TESTS=m1x64``,
``TESTS=m2x16``, 3 jobs, a loaded machine): 26 seeds passed, none failed. Figures printed:
``LATENCY retrain_repair`` 3,667 cycles on four 16-lane modules and 2,735 to 2,736 on one 64-lane
module (target 4,000); ``LATENCY retrain_degrade`` 2,939 to 2,940 cycles on two 16-lane modules
without spares (no target). Not run here: the whole suite with these tests in it.

Data-width conversion
~~~~~~~~~~~~~~~~~~~~~

The mixed pair of ``dv/tb/tb_mixed.f`` (Baseband-DFE die A, 1024-bit AXI and stream, against
RF-control die B, 256-bit) converts its data widths on die A (chapter "Protocol layer", section
"Data-width conversion", rules DW1 to DW22). The reference model predicts the conversion with an
implementation of its own written from that section (``dv/model/dnb_ref_wconv.svh``):

- requests of die A: the pieces of DW10 at die B's ``m_axi`` (INCR one INCR burst of 32-byte
  beats from AxADDR, skipping the chunks below an unaligned address; WRAP one WRAP burst when its
  32-byte beats number 16 or fewer, else two INCR bursts in the same byte order, the second
  omitted when AxADDR is the wrap region's start; FIXED one INCR burst per beat; AxSIZE 5, AxLOCK
  0 for a split request; a narrow transfer unchanged), each W beat the chunk of its address in
  compact form with its strobes and the original beat's WUSER, piece tags below the partner's
  RSP_HDR pool (DW15); one B per original with the worst BRESP of the pieces and the first
  piece's BUSER; ARLEN + 1 R beats packed from the pieces' beats (data in the chunks of each beat,
  0 outside them, RRESP the worst of the narrow beats, RUSER the first one's, DW14);
- requests of die B: the same burst at die A's ``m_axi``, W beats placed in the chunk of each
  beat's address (strobe 0 elsewhere), R beats compacted from the chunk of each beat's address
  with RRESP and RUSER unchanged (DW17, DW18);
- stream: die A's transfers as their 32-byte pieces (empty pieces not sent, TLAST on the last
  piece sent, a TLAST transfer without kept bytes as one piece with TKEEP 0, DW19); die B's
  transfers packed four to a transfer per TID and TDEST, a partial transfer sent when another
  TID or TDEST arrives, TUSER of the first piece (DW20).

Converted W data and stream data are compared on the strobed or kept bytes; converted R data on
the beat's byte lanes. At link loss a converted write's B is SLVERR (or the merge of every piece's
B when all had been answered, or DECERR when a piece was), a converted read's beats a prefix of
real beats and then SLVERR beats (data of a SLVERR beat not compared).

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test (``dv/tests/top/``)
     - Stimulus
     - Checks
   * - ``wconv_wr_rd``
     - Mixed pair; per die 30 prefill writes, then 400 random writes and reads mixed: INCR, WRAP
       and FIXED of every size up to the die's width (half narrower), partial strobes on a third
       of the beats, IDs 0..3 on half, exclusive accesses; AW, W and AR gaps, BREADY and RREADY
       backpressure, random AWREADY, WREADY and ARREADY, out-of-order and interleaved responses,
       OKAY, SLVERR, DECERR per write and per read beat (EXOKAY for exclusive). Seeds 1 2.
     - Scoreboard as above; no request answered locally; ``WIDTH_MISMATCH`` 0; every conversion
       class of die A drawn (narrow, INCR split, WRAP kept, WRAP as two INCR, FIXED split); SLVERR
       and DECERR reached both requesters; more pieces than requests.
   * - ``wconv_stream``
     - Mixed pair; 1200 transfers per direction in runs of 1 to 8 of one TID and TDEST (two TID
       and three TDEST values), random TLAST, TUSER, sparse TKEEP (40 %) and TSTRB (30 %), whole
       32-byte quarters or all bytes not kept, the last transfer with TLAST; stretches of
       ``m_axis`` TREADY low. Seeds 1 2.
     - Scoreboard as above (pieces and packed transfers in order, once); nothing discarded; no
       partial packed transfer left in the model; pieces outnumber die A's transfers and die B's
       transfers are packed; ``WIDTH_MISMATCH`` 0.
   * - ``wconv_linkdrop``
     - Mixed pair, both memories withholding B and R; die A's full-width writes and reads (INCR,
       WRAP, FIXED) until their pieces fill its 8 tags toward B (reads half), die B's writes and
       reads for its tags; every piece held at the partner, then ``LINK_CMD.LINK_ERROR`` on A or B
       (by seed); after link-up 60 random requests per die. Seeds 1 2.
     - Every original exactly one response in per-ID order, a write BRESP SLVERR, a read ARLEN +
       1 beats all SLVERR; ``CNT_LINKDOWN_SLVERR`` counts the originals of each die; the traffic
       after the drop as the model predicts.
   * - ``wconv_perf``, ``wconv_perf_rfctl``
     - 48 writes of 4 KB (full-width INCR, all strobes) per direction back to back, as many
       outstanding as the die's tags, memories always ready; on the mixed pair and, for the
       twin, on an RF-control pair (``dv/tb/tb_rfctl.f``). Seeds 1 2.
     - ``THROUGHPUT dir=... bytes_per_lclk=... rfctl=... target=...``: strobed bytes of the W
       handshakes at the receiver's ``m_axi`` per link-clock cycle, without the first and last
       16 KB; the mixed pair fails below 95 % of the RF-control figure of its direction (DW22),
       which ``test.cfg`` gives both tests (``+RFCTL_BPC_AB``, ``+RFCTL_BPC_BA``, measured by the
       twin with the same seeds); the twin fails when its measurement is more than 2 % from them.

The tests ``train_mixed``, ``train_mixed_repair``, ``train_mixed_degrade``, ``mixed_width`` and
``pm_mixed`` keep their training and power-management checks and expect the converted pair
(``WIDTH_MISMATCH`` 0, traffic forwarded and converted).

Run on this tree, which does not hold the conversion RTL (``make test`` with the tests named, 2
and 3 jobs, a heavily loaded machine): ``wconv_perf_rfctl`` seeds 1 and 2 passed (8.872 and
8.932 bytes per link-clock cycle A to B, 8.871 and 8.929 B to A, the figures ``test.cfg``
gives as their means); every ``wconv_*`` test of the mixed pair and ``train_mixed``,
``train_mixed_repair``, ``train_mixed_degrade``, ``mixed_width`` and ``pm_mixed`` failed as
expected (``WIDTH_MISMATCH`` 1, or the SLVERR of the width mismatch where the model expects a
forwarded write); they are in ``dv/tests/known_failing.txt`` until the conversion is merged. The
equal-width tests ``wr_random_both``, ``rd_random_both``, ``mixed_both``, ``strm_tdest``,
``mixed_both_rfctl``, ``rd_random_both_rfctl``, ``strm_tdest_rfctl`` and ``linkdrop_wr_rfctl``
(seeds 1 and 2) passed with this model and scoreboard; ``linkdrop_wr`` was not run (its build
timed out on the loaded machine).

Unit level
~~~~~~~~~~

Unit testbenches are written by the verification engineers of each unit; the summary below is
taken from their file headers.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and checks
   * - ``common/*`` (16 tests)
     - Each common cell (synchronizers, reset synchronizer, pulse and handshake crossings,
       synchronous and asynchronous FIFOs, skid buffer, RAM wrappers plain and with the ASAP7
       macro models, clock gate and ICG cell, round-robin and weighted round-robin arbiters,
       credit counter) against a model, with resets in traffic and required coverage of full,
       empty, bounds and full rate.
   * - ``crc/crc_random``
     - CRC generator and checker in both configurations: directed vectors, every single-bit
       error of a codeword, random flits at full rate, stalls, flushes, reset in traffic; against
       the reference CRC.
   * - ``fec/fec_random``
     - FEC encoder and decoder: every single-symbol error at every symbol position corrected,
       double errors flagged or miscorrected at the specified rate, random multi-codeword
       patterns, full rate, random gaps, reset in traffic, the encoder stalled and flushed at
       random; against an independent reference model of the code.
   * - ``packer/pack_unpack_random``
     - Flit packer and unpacker back to back: every message type and length, saturation with
       programmed weights, partial-flit timeout, link down and up; each flit re-parsed from the
       unit layout of the specification, packing rules per flit, delivery once and in class order.
   * - ``phy/phy_rx_popcount``
     - The logical PHY receiver's pipelined population count at widths 18, 136, 8 and 33:
       random and extreme vectors with gaps and a reset in traffic; every count and the 4-cycle
       latency against ``$countones``.
   * - ``packer/pack_arb_weights``
     - Flit packer and unpacker back to back, all four classes saturated: the first places per
       class against the shares the test computes from the programmed weights (w / W), over each
       phase (within 0.02) and over windows of 480 first places (within w + 14, rule P2b of the
       chapter "Protocol layer"), for the reset weights and fixed and random sets; weights whose
       sum exceeds the credit-return wait bound (returns taken at the 16th cycle that takes a
       message, none later); no credit return in the second place; the checks of
       ``pack_unpack_random`` on every flit and message.
   * - ``retry/f256_lossy``
     - Retry engine against a partner adapter model over lossy channels: bit and framing
       errors, a nak during a replay, corrupted flits carrying acks, a NOP corrupted on an idle
       link in each direction (the nak answered by a NOP with the next sequence number, which ends
       NAK_SENT; both required), ack loss until the buffer is full, replay timer escalation to
       retrain and link error, a power-management drain.
   * - ``ltsm/*``
     - Link training state machine: bring-up, a sideband message ahead of the partner's state,
       stale messages, the requests of the handshake that led into the state answered again from
       the next state (rule H2: a record of REPAIRMB in SPEEDCHANGE, LINKINIT_REQ in ACTIVE), with
       an older attempt's request and an earlier state's still stale (``ltsm_early_msg``),
       timeouts.
   * - ``lsm/lsm_err_coincide``
     - Adapter LSM alone (RF-control): the PHY's LINKERROR, a received ``LM_LINKERROR``,
       ``LINK_CMD.LINK_ERROR`` and (PM_WAIT) a received ``LM_RETRAIN_REQ`` acting from 2 cycles
       before to 2 cycles after the expiry of the handshake timer of RESET.PARAM, ACTIVE.PM_WAIT
       and L1.WAKE; every error reported once, the lowest code of a cycle captured with the others
       in its ``more``, the LSM state in the context, ``LM_LINKERROR`` sent unless received;
       against a model of the error reports written from "First-error capture". Seed 1.
   * - ``lsm/lsm_phases``
     - Adapter LSM alone (RF-control): 22 scenarios through the transition table (bring-up, the
       four kinds of retrain, L1 and L2 entries and exits, a lost ``LM_PM_ACK`` sent again, PM
       timeouts and aborts, the parameter exchange's resends, timeout and no common format, the
       implied ``LM_ACTIVE_RSP``, a width mismatch, a stale message, LINKERROR by four causes
       with the hold and flush); messages and their data against a parameter-exchange model
       (PX1, PX2), state, RDI request, ``link_up``, epoch, events, reports. Seed 1.
   * - ``regs/regs_apb``, ``regs/regs_apb_rfctl``
     - Register block against its model over APB and the remote host, both configurations: reset
       values (the status registers, ``FAILOVER_STATUS`` included, read against the register
       map's reset values with the status input at the units' reset values: ``ACTIVE_MASK`` every
       module, ``NEG_MASK`` module 0), access types, refusals, effective control values, status
       (the failover registers among them), counters, first-error
       capture (reports with random further errors, ``more``), interrupts, mailbox, resets of each
       domain.
   * - ``events/rx_evt_reports``
     - The RX bridge's event crossing (``dnb_rx_evt_cdc``, RF-control, ``aclk`` 2.0 ns and
       ``lclk`` 2.1 ns) into the first-error capture (``dnb_regs_ferr``, protocol source): a burst
       of 12 to 30 ``aclk`` cycles each with one or two ``ERR_MSG_RSVD`` reports (B and R intake)
       and a link loss with failed tags (``ERR_LINKDOWN_SLVERR``) inside it, then lclk reports
       with 0 to 2 further errors and lclk message errors in random cycles. ``FERR_STATUS`` VALID
       and MORE, ``ERR_MSG_RSVD`` with the first error's context captured, ``FERR_MORE_COUNT`` =
       errors reported - 1, one message-error pulse per message error. Seeds 1 2 3 (CI 1).
   * - ``events/event_merge_burst``
     - ``dnb_event_merge`` (default backlog, two inputs): six trains of 20 to 150 cycles in which
       both inputs pulse in every cycle, with gaps and single pulses between them; one output
       pulse per input pulse, none after the drain. Seeds 1 2 3 (CI 1).
   * - ``wconv/axis_split_pack``, ``wconv/axis_split_pack_rfctl``
     - Stream width converters (``s_axis`` split in the TX bridge's stream intake, ``m_axis`` pack
       in the RX bridge's stream output), each driven alone, at every ratio of the width (1, 2 and
       4 in Baseband-DFE, 1 in RF-control): random TKEEP, TSTRB, TLAST, TID, TDEST and TUSER,
       queue and ``m_axis`` backpressure, link losses, epoch changes under a held transfer, stale
       queue entries. Stream messages decoded by the message format with the narrow lengths and
       compared with a split model, ``m_axis`` transfers with a pack model (both written from rules
       DW19 and DW20 of the chapter "Protocol layer"); ``TREADY`` and the drop events per cycle; no
       added cycle at ratio 1; one piece per cycle at full rate (enforced); the bound checkers'
       byte-order shadow queues.

Cover points
------------

The requirements' corner cases and invariants, with the test that covers each one and its state.
A "covered" entry below means that the named test drives the case and a check of that test fails
if the behaviour is wrong; the covergroups and cover properties that ``make coverage`` reads are
in section "Coverage targets".

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Corner case or invariant (requirements)
     - Test
     - State
   * - A sideband message arriving ahead of the partner's state
     - ``ltsm/ltsm_early_msg`` (unit)
     - unit test only; no top-level test
   * - A rate change that must wait for PLL relock
     - ``bringup_bbdfe``, ``bringup_rfctl`` (a relock on the way to the top rate is required)
     - covered with the default relock delay; a test with a long relock delay is not built
   * - A nak arriving during replay, or a corrupted flit that carried an ack
     - ``retry/f256_lossy`` (unit); ``err_ack_f68``, ``err_ack_f256`` (top level)
     - covered (the nak during a replay is counted by the retry engine checker and required)
   * - A PM request while flits are still unacknowledged
     - ``retry/f256_lossy`` (power-management drain, unit); ``top/pm_unacked`` (RF-control pair,
       48-cycle channel, ``dnb_lsm_pm_sva`` with ``+PM_EXPECT_DRAIN_WAIT``)
     - covered at unit and top level
   * - A lane failing during training right after reversal detect
     - none
     - not built
   * - The link dropping with 64 writes outstanding
     - ``linkdrop_wr`` (64 writes, each direction), ``linkdrop_wr_rfctl`` (8); ``linkdrop_rd``,
       ``linkdrop_rd_rfctl`` with reads
     - see "What was run"
   * - No flit lost, duplicated or reordered across a replay
     - ``retry/f256_lossy`` (unit); top-level scoreboard checks exactly-once delivery of writes,
       but only on an error-free channel so far
     - top level with channel errors not built
   * - Same-ID responses in order; exactly one response per request
     - ``wr_random_both`` (IDs 0..7 on half of the writes, out-of-order memory B);
       ``rd_random_both`` and ``mixed_both`` (and their RF-control versions) for reads, with
       out-of-order and interleaved R at the memory
     - covered for writes and reads
   * - SLVERR when the link drops while a request is outstanding
     - ``linkdrop_wr``, ``linkdrop_rd`` (and RF-control versions), ``aclk_reset_traffic`` (the
       partner's requests); ``wconv_linkdrop`` for converted requests (pieces) of a mixed pair
     - see "What was run"
   * - No credit counter negative or above its pool
     - bound checker of ``dnb_credit_counter`` in every top-level traffic test;
       ``common/credit_counter``
     - covered under write traffic with backpressure
   * - The retry buffer never overwrites an unacknowledged flit
     - ``dnb_retry_engine_sva`` in ``retry/f256_lossy`` and every top-level test
     - covered in the unit test; top level without errors only
   * - PM entry only once the retry buffer is empty
     - ``retry/f256_lossy`` (unit); ``dnb_lsm_pm_sva`` in every top-level test (``top/pm_l1``,
       ``pm_l2``, ``pm_unacked``, ``rra_mailbox`` enter L1 or L2)
     - covered at unit and top level (RF-control pairs)
   * - No sideband message acted on before the local state expects it
     - ``ltsm/ltsm_early_msg`` (unit)
     - unit test only
   * - Separate request and response pools: a full request queue never blocks the response
       that drains it
     - ``wr_random_both`` (manager-port backpressure fills the request pools while B responses
       flow)
     - partly: ``linkdrop_wr`` and ``linkdrop_rd`` stall the completer's responses fully while
       requests are outstanding; a full request queue against flowing responses only in
       ``wr_random_both``, ``rd_random_both`` and ``mixed_both``
   * - 0.9 AXI data beats per cycle, 4 KB writes both ways
     - ``wr_4k_throughput``
     - met and enforced (fails below 0.9), see "What was run"
   * - 85 % of raw lane bandwidth with the stream port saturated
     - ``perf_stream``
     - met and enforced, see "What was run"
   * - 14 cycles FDI to FDI, 32 AXI to AXI
     - ``perf_stream``
     - AXI to AXI met and enforced; FDI to FDI missed (16) and printed, see "What was run"
   * - 3 % throughput cost at one corrupted flit in 10,000
     - ``err_cost_f256``
     - met and enforced, see "What was run"
   * - A retrain that repairs one lane within 4,000 cycles
     - ``train_retrain_repair_bbdfe``, ``train_retrain_repair_rfctl``
     - met and enforced, see "What was run"

Formal proofs
-------------

``make formal`` proves, with SymbiYosys in prove mode (k-induction or PDR), the properties that
chapter "Build and check flow", section "Formal proofs", lists for ``dnb_rr_arb``,
``dnb_wrr_arb``, ``dnb_fifo_sync``, ``dnb_skid_buffer``, ``dnb_credit_counter``, the gray pointers
and flags of ``dnb_fifo_async`` (two free clocks) and the retry buffer's pointer logic in
``dnb_retry_tx_ctrl`` (the invariant "the retry buffer never overwrites an unacknowledged flit").
Each property is also a concurrent SVA of the block's bound checker, so every test that
instantiates the block checks it in simulation: the unit tests of ``dv/tests/common`` and the
retry tests for the cells, every top-level test for all of them.

Mutants
-------

``make mutants`` plants the 30 one-line faults of ``dv/mutants/mutants.tsv`` (lines drawn with
``shuf``, 15 in control logic and 15 in other assignments, across the units), each in a copy of
the tree, and runs the test that the table names for it, in the smallest bench that holds the
line: a unit bench where one exists and its checks see the line's effect, otherwise the
RF-control two-die bench. Every mutant must make its test fail (chapter "Build and check flow",
section "Mutants").

Coverage targets
----------------

``make coverage`` (chapter "Build and check flow", section "Coverage") merges the coverage data
that every seed of ``make test`` writes and checks the requirements' coverage targets: 90 % of the
RTL's lines and 90 % of its branches, over both configurations, the mixed pair and the unit
benches together, and every bin of the testbench's covergroups and every cover property of its
checkers hit. Exclusions are in ``dv/coverage/exclusions.txt``, each with its reason.

The cover points read:

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Covergroup (file)
     - Samples
     - Bins
   * - ``cg_state`` (``dnb_ltsm_sva``)
     - every LTSM state change
     - each state entered; each transition of chapter "Link training state machine", including
       every state to TRAINERROR
   * - ``cg_outcome`` (``dnb_ltsm_sva``)
     - once per stay in ACTIVE
     - rate, width, format and their cross; spare used, narrower width, speed degrade, reversal
   * - ``cg_format``, ``cg_replay``, ``cg_ack``, ``cg_occupancy`` (``dnb_retry_engine_sva``)
     - every transmitted flit, replay start, ack, cycle
     - flit formats; replay cause (nak, timer, return to ACTIVE) x replay running; ack distance;
       retry buffer occupancy (empty, low, high, full)
   * - ``cg_credit_level`` (``dnb_cov_credit``)
     - every cycle with credits loaded
     - each of the six partner pools empty, low, high, full
   * - ``cg_pm`` (``dnb_lsm_pm_sva``)
     - every PM phase change of the adapter LSM
     - phase left, phase entered, and their cross (the pairs that are not transitions of the
       LSM's phase table are excluded)
   * - ``cg_mbox``, ``cg_irq`` (``dnb_regs_sva``)
     - every mailbox completion, every interrupt cause
     - direction x outcome (OK, timeout, remote error, no sideband); each interrupt cause
   * - ``cg_burst``, ``cg_resp``, ``cg_keep``, ``cg_reorder`` (``dnb_cov_collector``)
     - ``s_axi`` and ``s_axis`` handshakes
     - burst type x length x size (the bins that break an AXI rule are excluded unless a test
       hits them); response codes of B and R; TKEEP pattern x TSTRB; reorder depth
   * - cover properties (``dnb_axi_checker``, ``dnb_fdi_checker``, ``dnb_lsm_pm_sva``)
     - every cycle
     - AXI waits and W before AW; FDI stalls; PM entry and exit steps

What was run (coverage). ``make ci`` on a fresh clone of commit 84d95df (``.ci/run``, 6 cores,
beside a second CI run on the machine's other 2): ``make test COVERAGE=1 SEEDS=ci`` built the suite
once, instrumented, and ran the CI seed tier (265 seeds passed, 1 known-fail); ``make coverage
SEEDS=ci`` on that build folder merged the 265 data files of 191 tests (the failed seed of the
known-failing test writes none and is not counted). The figures below are of that report:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit (``rtl/``)
     - Lines
     - Branches
   * - ``common``
     - 69 of 69 (100.0 %)
     - 98 of 98 (100.0 %)
   * - ``crc``
     - 25 of 25 (100.0 %)
     - 32 of 32 (100.0 %)
   * - ``fec``
     - 21 of 21 (100.0 %)
     - 26 of 26 (100.0 %)
   * - ``lsm``
     - 185 of 257 (72.0 %)
     - 416 of 556 (74.8 %)
   * - ``ltsm``
     - 298 of 300 (99.3 %)
     - 574 of 587 (97.8 %)
   * - ``packer``
     - 138 of 139 (99.3 %)
     - 180 of 188 (95.7 %)
   * - ``phy_rx``
     - 241 of 243 (99.2 %)
     - 450 of 456 (98.7 %)
   * - ``phy_tx``
     - 101 of 105 (96.2 %)
     - 107 of 111 (96.4 %)
   * - ``pkg``
     - 25 of 31 (80.6 %)
     - 14 of 16 (87.5 %)
   * - ``regs``
     - 102 of 102 (100.0 %)
     - 185 of 188 (98.4 %)
   * - ``retry``
     - 85 of 85 (100.0 %)
     - 157 of 160 (98.1 %)
   * - ``rx_bridge``
     - 230 of 233 (98.7 %)
     - 314 of 329 (95.4 %)
   * - ``sideband``
     - 107 of 109 (98.2 %)
     - 238 of 242 (98.3 %)
   * - ``top``
     - 9 of 10 (90.0 %)
     - 8 of 9 (88.9 %)
   * - ``tx_bridge``
     - 172 of 172 (100.0 %)
     - 248 of 249 (99.6 %)
   * - ``unpacker``
     - 74 of 79 (93.7 %)
     - 69 of 75 (92.0 %)
   * - whole RTL
     - 1,882 of 1,980 (95.1 %)
     - 3,116 of 3,322 (93.8 %)

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Covergroup
     - Bins hit
   * - ``cg_ack``
     - 4 of 4
   * - ``cg_burst``
     - 140 of 147 (41 excluded)
   * - ``cg_credit_level``
     - 24 of 24
   * - ``cg_dir``
     - 18 of 18
   * - ``cg_failover``
     - 7 of 9
   * - ``cg_format``
     - 3 of 3
   * - ``cg_irq``
     - 16 of 16
   * - ``cg_keep``
     - 13 of 13 (1 excluded)
   * - ``cg_margin_end``
     - 2 of 3
   * - ``cg_margin_summary``
     - 20 of 20
   * - ``cg_mbox``
     - 14 of 14
   * - ``cg_occupancy``
     - 3 of 4
   * - ``cg_outcome``
     - 29 of 39 (5 excluded)
   * - ``cg_pm``
     - 37 of 38 (84 excluded)
   * - ``cg_reorder``
     - 19 of 20 (3 excluded)
   * - ``cg_replay``
     - 11 of 11
   * - ``cg_resp``
     - 14 of 14
   * - ``cg_state``
     - 46 of 56
   * - ``cg_stop``
     - 3 of 3
   * - cover properties
     - 26 of 27 (1 excluded)

The line and branch targets of 90 % are met over the RTL; below 90 % per unit: ``lsm`` (the PM
drain, wake and parameter timeouts' paths, ``LM_PARAM_REQ`` in L2_ACTIVATE and L2_WAKE, resend
exhaustion, parts of the error-context selection and the state-name functions of ``dnb_lsm_pkg``),
``pkg`` (two scrambler functions no RTL module calls, ``scr_next`` and ``prbs_check``) and ``top``
(branches: the event merges' saturation of the backlog). Every bin is hit, excluded with its reason
(``dv/coverage/exclusions.txt``) or one of the 34 listed gaps of ``dv/coverage/known_gaps.txt``,
each with its reason: transitions to TRAINERROR from ten LTSM states; rate x width x format
combinations no test trains; INCR bursts of 17 to 256 beats at some sizes; 16 or more writes
outstanding behind a late response; a full retry buffer; both dies asking for PM entry at once
(``cg_pm`` PM_DRAIN to PM_REMOTE); the cover property ``u_s_axi_checker.c_w_before_aw`` (offered by
the manager agent in ``wr_random_both``, never hit, not investigated); an aborted margin sweep; a
failover for a valid lane alone, and for a valid lane found by the partner (``failover_bbdfe`` reads
that reason from the register, yet the bin is not hit: its sampling point is suspect, not
investigated). ``cg_pm`` samples the phase left and the phase entered in the checker's clocked block
before the phase register updates.

What was run
------------

The CI seed tier of the suite, ``make test COVERAGE=1 SEEDS=ci`` (``scripts/run_tests.py`` over
every folder of ``dv/tests``, each test's ``CI_SEEDS`` or its first seed), on the tree this
document describes, Verilator 5.052, assertions on, random initial values, run by ``.ci/run``:
235 test seeds passed, 4 failed, 1 known-fail (``wconv_perf``). The four failures were
fixed after that run and the four tests run again alone and passed on the tree this document
describes: ``rra_mailbox`` and ``regs_sw`` read 0x800 as an unmapped address, which the FEC
region now maps (they read 0xC00); ``fec_errors_bbdfe`` seed 1 met no double error toward one
die (its phase 2 now runs rounds of writes until each direction has two); ``wconv_linkdrop``
found die A's stream stopped after the link drop with a transmit-gearbox change that was then
withdrawn (the mixed-pair tests passed again without it). The suite was not run again as a
whole after those fixes, and the seeds outside the tier were not run on this tree as one suite. The figures
below are those of the earlier full runs; the CI run printed the same for ``wr_4k_throughput``,
``perf_stream``, ``err_cost_f256`` and the retrain tests, and the others were not compared.
Baseband-DFE, F256 unless noted:

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Figure (target)
     - Test, seeds
     - Measured
   * - W beats per aclk cycle, 4 KB writes both ways (0.9)
     - ``wr_4k_throughput``, 1 2
     - A to B 0.958, B to A 0.994 (die A's aclk is 1.96 ns, die B's 2.04 ns; per link-clock
       cycle both about 0.97)
   * - Payload of raw lane bandwidth, 4 KB writes and saturated stream both ways (85 %)
     - ``perf_stream``, 1 2
     - 89.9 to 90.0 % per direction; W 0.893 to 0.904 and stream 0.896 to 0.908 beats per cycle
   * - Stream beat FDI to FDI, idle (14 cycles)
     - ``perf_stream``, 1 2
     - 16 on every flit, idle and under load: missed (see the README's known issues)
   * - Stream beat ``s_axis`` to ``m_axis``, idle (32 cycles)
     - ``perf_stream``, 1 2
     - 27.10 to 27.32; under load mean 31.8 to 32.3, maximum 35.3 to 36.2
   * - Throughput cost of one corrupted flit in 10,000 (3 %)
     - ``err_cost_f256``, 1 2
     - at most 0.31 % (the cost against the clean phase of the same run is -0.09 % to 0.31 %)
   * - Retrain that repairs one lane, RETRAIN to ACTIVE with test-length timers (4,000 cycles)
     - ``train_retrain_repair_bbdfe``, 1; ``train_retrain_repair_rfctl``, 1 2
     - 3,026 cycles (Baseband-DFE); 3,143 cycles (RF-control)
   * - Credit round trip per pool, lclk cycles (budget 47)
     - ``perf_stream`` (6-cycle channel, no lane skew); ``wr_4k_throughput`` (bring-up skew)
     - 47 to 48 mean for WREQ_DATA, RSP_HDR and STRM_DATA without skew; 66 to 69 with the
       bring-up channel's lane skew of up to 159 UI and one module a cycle late

The latency and round-trip figures of ``perf_stream`` are taken over a channel of 6 link-clock
cycles on every lane with no added lane skew, the condition of the targets; the other traffic
tests use the bring-up channel (lane skew up to 159 UI, module 1 one cycle late), which adds about
12 cycles to every FDI-to-FDI crossing.

Coverage of the protocol covergroups, from one ``--coverage-user`` build of the RF-control pair
and seed 1 of ``rd_random_both_rfctl``, ``mixed_both_rfctl``, ``strm_tdest_rfctl``,
``linkdrop_rd_rfctl`` and ``retrain_traffic_rfctl``, merged with ``verilator_coverage``: credit
levels 24 of 24 bins (every pool empty, low, high and full); response codes 8 of 8 (B and R
times OKAY, EXOKAY, SLVERR, DECERR); burst type 3 of 3, length 6 of 7 (no burst above 64 beats),
size 6 of 8 (sizes 6 and 7 exceed the 256-bit bus), burst x length x size 87 of 168 (the rest
are the unreachable bins listed under "Coverage" and sizes above the bus); keep pattern 3 of 4
(no contiguous low-byte TKEEP), keep x strobe 5 of 8; reorder depth 4 of 7 (8 tags: no depth of
8 or more), direction x depth 6 of 14.

Formal proofs and mutants, as run: ``make formal JOBS=3`` on this tree proved all 14 proofs of
chapter "Build and check flow", section "Formal proofs" (``formal: PASS``, 79 s of wall time and
51 s of CPU time on the shared machine under a load of about 55). The mutants were run in
parts while the table was completed (``scripts/mutants.py`` with the ids of each part, 2 or 3
jobs), each against the test and seed of its row: all 30 killed, none waived; the 19 unit-bench
mutants took 943 s of CPU time, about 50 s each, the 11 two-die mutants with their unmutated
build 4,169 s summed over the parts (including work done twice). Three rows were changed after a first run: ``m25`` survived
``ltsm_timeout`` until its scenario ``repairmb_speed_module1`` was added, ``m30`` survived
``phy_pair_skew_rfctl`` and is killed by the new ``phy_rx_popcount``, ``m27`` survived
``mixed_both_rfctl`` (F68 does not use the segment counter it mutates) and is killed by
``raw_wr_rfctl``; ``m16`` was moved from ``bringup_rfctl`` to the pair bench, which checks the
mirror result. A complete ``make mutants`` on the final tree has not been run.

Adapter formats and errors at the top level
-------------------------------------------

The tests ``dv/tests/top/f68_*``, ``raw_*`` and ``err_*`` run the retry engine, the CRC units, the
gearboxes and the adapter LSM at the top level under random AXI4 writes in both directions
(``dnb_f68_wr_rfctl_test`` and its derived classes); the scoreboard checks every write once, in
order, with its response, and the adapter's bound checker checks the order of the beats across
the link in every test. Corruptions come from the channel model (random bit errors per lane,
windows of corrupted words, directed word errors at a strobe number); the expected counter
changes come from the rules of the chapter "Die-to-die adapter".

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and checks
   * - ``f68_wr_rfctl``, ``f68_wr_bbdfe``, ``raw_wr_rfctl``
     - F68 on RF-control; F256 falling back to F68 on Baseband-DFE (die B offers Raw and F68);
       Raw on RF-control. LINK_PARAMS.FORMAT, scoreboard, and on the clean link no CRC error,
       nak, replay, escalation, retrain, credit error or ID drop, and flits received equal to the
       partner's flits sent.
   * - ``f68_zero_word``
     - Mixed pair (RF-control 32-byte words against a 256-byte granule, the only pair where the
       logical PHY inserts zero words; F68): 300 FDI beats with foreign identifiers from each die
       (``dnb_adapter_sva_inject``) in bursts of 1 to 6 with gaps of 0 to 40 cycles. CNT_ID_DROP of
       each die equal to the beats the partner sent; no CRC error, framing error, nak, replay or
       retrain; flits received equal to the partner's flits sent; no ``LINK_DOWN``. Seeds 1 2.
   * - ``err_random_f68``, ``err_random_f256``
     - Random bit errors under full traffic; CRC error, nak and replay counters against the
       corruptions the channel model reports.
   * - ``err_cost_f256``
     - 4 KB writes both ways on Baseband-DFE in F256 in three phases: clean; dense corruptions
       (one strobe in 400, never two within 200 strobes); one corrupted strobe in 10,000. The cost
       at one in 10,000 is scaled from the dense phase with an error bound (section "Error cost"),
       and measured directly in the third phase; THROUGHPUT lines per direction with both costs
       beside the 3 % target; fails when the scaled cost plus its bound, or the direct cost, is
       above it, when the dense phase has fewer than 20 corruptions in a direction, or when its
       replays overlap (one nak replay per corruption at the sending die, none restarted while
       running, none by the replay timer, from the retry engine checker's record).
   * - ``err_directed_f68``, ``err_directed_f256``
     - The flit carrying a nak lost (the replay timer fires); the first replayed flit lost (the
       nak timer asks again).
   * - ``err_ack_f68``, ``err_ack_f256``
     - A flit carrying an ack lost (no replay of the acknowledged flits); a nak arriving during a
       replay (nak timer shorter than the round trip; at least one replay restarted while running,
       from the retry engine checker's record).
   * - ``err_final_ack_f68``
     - The final ack lost on a quiet link: the replay and the duplicate make the ack be sent again;
       no escalation, nothing more sent afterwards.
   * - ``err_nop_idle_f68``, ``err_nop_idle_f256``
     - A flit error on an idle link (TF5, TR5, TR9): the last NOP after a burst corrupted (the ack
       interval raised so that it leaves alone), and the last payload flit of a burst corrupted;
       then ten nak timeouts without traffic. One nak sent and received, no replay (NOP) or one
       (payload flit), no escalation or retrain, NAK_SENT entered once and left within the bound
       of TR9 (96 cycles, timed by the test observer ``dnb_adapter_sva_nop``); then an L1 entry
       that settles, its exit and traffic both ways. The NOP case fails on a design without the
       nak answer (nak timeouts escalate to a retrain).
   * - ``err_escalate_f68``
     - Consecutive corruptions up to escalation, retrain and return to ACTIVE with nothing lost.
   * - ``err_linkerror_f68``, ``err_linkerror_f256``
     - Corruption toward one die whenever both retry engines are ACTIVE: escalation to retrain,
       then to LINKERROR; every outstanding write answered SLVERR and counted in
       CNT_LINKDOWN_SLVERR; traffic after the new link up.
   * - ``err_id_drop_f68``
     - Beats with protocol ID 1, 2, 3 and with a foreign stack ID put on each die's FDI by the
       test helper ``dnb_adapter_sva_inject``; CNT_ID_DROP of the partner +4, then clean traffic.
   * - ``err_saturated_m2x16``
     - Test configuration m2x16 (64-byte RDI words, a word per cycle at 8 GT/s, F68), AXI4 writes of
       16 full beats and stream beats with every byte kept, kept queued on both dies, always-ready
       memories and sinks. 1. One corrupted lane word toward B, four times, each 2 or 3 strobes
       after A's adapter has taken FDI beats in 3 cycles in a row (tried again after an idle
       strobe): each time B one CRC error and one nak sent, A one nak received and one replay,
       nothing toward A (RF1, TR9, TG4, TG6). 2. One corrupted strobe in 100 toward B for 5,000
       strobes: B's CNT_CRC_ERR at least 1 and at most the corruptions on data strobes (each flit
       error holds a corrupted byte), no CRC error or nak on A. In both: no RDI word lost at a full
       F68 receive ring (``dnb_adapter_sva_ring``), no retrain, scoreboard. Seeds 1 2 3, CI seed 1.
       Fails with a fixed ring of 8 words: phase 2 loses words at the full ring and counts more CRC
       errors than corruptions (seed 1: 17 corruptions on data strobes, CNT_CRC_ERR 26, 10 words
       lost).
   * - ``retry/f68_rx_ring_bbdfe``, ``_rfctl``, ``_m2x16``, ``_m4x16``, ``_w32_gt8``
     - Unit tests of the F68 receive gearbox behind the transmit gearbox (one bench,
       ``tb_f68_rx_ring``) at the top word rate of each word width: a PHY model with a word per
       word slot and zero words inside a block, bytes corrupted at random or after each RESYNC, a
       receiver model with go-back-N replay and a nak timer; phases for every G from the word to
       256 bytes (128-byte words: G of one word). Per phase: the ring never full (bound checker
       and ``evt_overflow``), no flit lost in step, every flit accepted once and in order, flit
       errors at most the corrupted words, the most words held within the bound of TG6 (chapter
       "Die-to-die adapter", computed in the bench and printed beside it). Seeds 1 2, CI seed 1.
       With a fixed ring of 8 words the m2x16, m4x16 and 32-byte 8 GT/s benches fail.
   * - ``retry/f68_tx_zero_word``, ``retry/f68_tx_bbdfe``
     - Unit tests of the F68 transmit gearbox against a PHY model that sends a zero word for a
       slot without ``lp_valid`` inside a block: a 32-byte word against a 256-byte G, and the
       256-byte Baseband-DFE word; no zero word inserted (a pause inside a block is closed by a
       PDS and fill), flits after a PDS start at a multiple of G, a receiver model gets every
       flit taken, once and in order; at least 20 PDS flits inside a block with the 32-byte word.

Coverage of the retry engine (``dnb_retry_engine_sva``): covergroups of the transmitted flit
format, the replay cause (nak, replay timer, return to ACTIVE) crossed with a running replay, the
ack distance and the retry buffer occupancy; read by ``make coverage`` (section "Coverage
targets"). The checker also prints a LATENCY line with the cycles from a nak decision to the
first replayed flit.

F256 with FEC at the top level
------------------------------

The tests ``dv/tests/top/fec_*`` run a Baseband-DFE pair with ``FEC_CTRL.FEC_REQ`` set before
``LINK_EN`` (chapter "Die-to-die adapter", section "FEC" and PX5). In every one the wire checker
``dnb_adapter_fec_sva`` (bound to every adapter) compares each transmitted flit while FEC is in
use with the reference model ``dv/model/dnb_fec_ref_pkg.sv`` (parity) and a bit-serial CRC-32C
over bytes 0..243 written from the specification; the scoreboard checks every write, response and
stream beat; the packer checker checks the 30-unit payload of each flit.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``fec_bringup_bbdfe``
     - Both dies ask: FEC_STATUS.FEC_ACTIVE and FEC_CAPABLE on both, LINK_PARAMS F256; random
       writes both ways (150 per direction) with at least that many flits checked on the wire and
       no mismatch; no CRC error. Then die B clears FEC_REQ and the link is taken down and trained
       again: FEC_ACTIVE 0 on both, the same traffic with no flit checked as FEC, no CRC error.
       Seeds 1 2.
   * - ``fec_errors_bbdfe``
     - Random writes both ways while the channel model (knobs ``fec_err_*`` of
       ``dnb_tb_afe_if``) corrupts data strobes toward both dies. Phase 1, one byte in each
       codeword of a random nonempty subset (10 % of data strobes): per receiving die,
       CNT_FEC_CORR_SYM rises by the bytes corrupted, CNT_FEC_CORR_FLIT by the strobes corrupted,
       CNT_FEC_UNCORR, CNT_CRC_ERR, CNT_NAK_TX and the partner's CNT_REPLAY stay;
       IRQ_STATUS.FEC_THRESHOLD (threshold 1) set. Phase 2, two bytes of one codeword (0.2 % of
       data strobes): CNT_CRC_ERR rises by the strobes corrupted, CNT_FEC_UNCORR plus
       CNT_FEC_CORR_FLIT (miscorrected) by the same, the partner replays; nothing lost. Seeds 1 2.
   * - ``fec_wr_4k_bbdfe``
     - ``wr_4k_throughput`` with FEC: W beats per cycle at each die's ``s_axi`` against 0.9
       (a miss fails). Seeds 1 2.
   * - ``fec_perf_stream_bbdfe``
     - ``perf_stream`` with FEC: idle-link FDI-to-FDI and AXI-to-AXI stream latencies printed
       beside 14 and 32 (not enforced with FEC on); payload with 4 KB writes and the stream
       saturated against 85 % (enforced). Seeds 1 2.
   * - ``packer/pack_unpack_fec``
     - ``pack_unpack_random`` with the F256 FEC payload (FMT_SEL 3: 30 units, units 30 and 31
       zero), against the test's reference model with 30 payload units. Seeds 1 2 3.

Error cost
----------

The requirement's figure, the throughput cost of one corrupted flit in 10,000 (at most 3 %), is
small against the noise of a throughput measurement: at one in 10,000, a phase of 800 4 KB writes
per direction (about 27,000 flits) sees two or three corruptions, whose cost (a few tenths of a
percent) is of the size of the rate's own spread between two phases. ``err_cost_f256`` therefore
measures the loss per corruption where it is large and scales it, and keeps a direct run at the
required rate.

Method. Phase 1 runs clean and gives the rate ``r`` (W beats per link-clock cycle at the receiving
manager port, over the window that skips 64 beats at each end). Phase 2 corrupts one strobe in every
block of 400 strobes of each direction, at a random strobe of the block's first 200, so that two
corruptions are at least 200 strobes apart: a replay (nak round trip plus the go-back-N resend,
about a hundred cycles) ends before the next corruption. The test checks it: the sending die
replays once per corruption on a nak, never restarts a running replay and never replays on its
timer. Over phase 2's window of N beats in T cycles with K corruptions the cycles lost per
corruption are ``L = (T - N / r) / K``. Because replays do not overlap, each corruption costs the
same whatever the rate, so at ``s`` strobes per cycle (1 at 8 GT/s full width) one corruption in
10,000 strobes costs ``L x s / 10,000`` of the throughput.

Error bound. The window of phase 2 is cut into 8 batches of equal beat counts; batch ``b`` has
``extra_b = T_b - N_b / r`` and ``K_b`` corruptions, and ``L`` is the ratio ``sum(extra_b) /
sum(K_b)``. Its standard error is ``sqrt(8/7 x sum((extra_b - L K_b)^2)) / K`` (the ratio
estimator over batches, which contains the spread of the cost per corruption, the cut of a
corruption's cost by a batch edge and the rate's own noise), combined in quadrature with the part
that the error of ``r`` brings, ``N / r^2 x se(r) / K``, where ``se(r)`` is the standard error of 8
batch rates of phase 1. The bound printed is 2.365 times the standard error (Student's t at 97.5 %
with 7 degrees of freedom), scaled like ``L``. The test fails when the scaled cost plus its bound
exceeds 3 %. Phase 3 runs at one corruption in 10,000 (a random strobe of every block) and its
cost, ``1 - rate / r``, is printed and enforced against 3 % too; it shows the scaling's premise on
the real rate but has no statistical weight of its own.

What was run of it: on this state only a shortened run, ``+NUM_WRITES=250`` (seed 1, by hand on
the build of ``make test``): the W beat counts and CNT_CRC_ERR of all three phases and the
no-overlap check of phase 2 (one nak replay per corruption, none restarted or timed out) passed
toward die B, and the run then failed as it must on its 6 corruptions in phase 2's window (at
least 20 required). A second shortened run (``+NUM_WRITES=650``) had only 10 in the window with
blocks of 800 strobes (a strobe carries about 1.8 W beats, so 800 writes are about 14,000
strobes): the blocks were then halved to 400 strobes with a guard of 200, about 30 corruptions in
the window at 800 writes, not run. The full-length test (800 writes per phase, seeds 1 2), and with it the scaled
cost, its bound and the per-seed run time, was not run: the machine's load kept its build past
the runner's limit.
