Link training state machine
===========================

This chapter specifies the link training state machine (LTSM): its states and substates, what each
sends and expects on the sideband, what it asks of the logical PHY, its exit conditions, timeouts,
the training attempt number, the negotiation of rate, modules, width and format, the repair and
degrade rules, and what it exposes to the adapter. Message codes and layouts are in chapter
"Sideband controller", patterns and compares in chapter "Logical PHY", encodings in
``dnb_phy_pkg`` (``ltsm_state_e``), timer registers in chapter "Register map".

The state list follows the structure described in D. Das Sharma et al., "UCIe Tutorial, Protocol
Part", Hot Chips 2023, section "Link Training State Machine" (sideband initialization, mainband
initialization with parameter exchange, clock, valid and lane repair and reversal, mainband training
with data training, repair and speed degrade, LINKINIT, retrain, L1/L2, TRAINERROR). Substate names,
messages, timers and decisions are this block's own; no conformance to the open standard is
claimed. The interoperability findings of "UCIe interoperability: what the specification fixes and
what it leaves to you" (industry article, 2026), section "What has been shown in public", are each
answered by a rule below (section "Interoperability hazards").

.. contents::
   :local:
   :depth: 2

States
------

``ltsm_state_e`` (5 bits). The code is also the *order* of the state used by the message
acceptance rule and the high five bits of every training message code.

.. list-table::
   :header-rows: 1
   :widths: 6 24 10 12 14 34

   * - Code
     - State
     - Mainband
     - ``tx_pattern``
     - RX compare
     - Purpose
   * - 0
     - RESET
     - OFF
     - QUIET
     - none
     - link down, waiting for ``LINK_EN`` and the adapter's request
   * - 1
     - SBINIT
     - OFF
     - QUIET
     - none
     - sideband alignment and handshake on every module
   * - 2
     - MBINIT.PARAM
     - OFF
     - QUIET
     - none
     - capability exchange and negotiation
   * - 3
     - MBINIT.CAL
     - ON
     - QUIET
     - none
     - power-on at 2 GT/s, PLL lock, presets
   * - 4
     - MBINIT.REPAIRCLK
     - ON
     - CLOCK
     - TRACK
     - forwarded clock lock and track lane
   * - 5
     - MBINIT.REPAIRVAL
     - ON
     - ALIGN
     - ALIGN
     - valid lane, bit alignment and deskew of all lanes
   * - 6
     - MBINIT.REVERSAL
     - ON
     - LANEID
     - LANEID
     - lane reversal detection, crossed or dead lanes
   * - 7
     - MBINIT.REPAIRMB
     - ON
     - PRBS
     - PRBS
     - per-lane compare at 2 GT/s; lane repair and width
   * - 8
     - RETRAIN
     - ON
     - DATA (idle)
     - none
     - retrain handshake
   * - 9
     - MBTRAIN.SPEEDCHANGE
     - ON
     - QUIET
     - none
     - rate change, PLL relock
   * - 10
     - MBTRAIN.DATATRAIN
     - ON
     - ALIGN, then PRBS
     - ALIGN_PRBS
     - per-lane compare at speed, alignment, scrambler sync
   * - 11
     - MBTRAIN.REPAIR
     - ON
     - QUIET
     - none
     - new lane map (spares or narrower width)
   * - 12
     - MBTRAIN.SPEEDDEGRADE
     - ON
     - QUIET
     - none
     - next lower rate
   * - 13
     - LINKINIT
     - ON
     - DATA (idle)
     - none
     - framing on, final handshake
   * - 14
     - ACTIVE
     - ON
     - DATA
     - none
     - RDI open to the adapter
   * - 15
     - L1
     - STANDBY
     - QUIET
     - none
     - low power, PLL kept
   * - 16
     - L2
     - OFF
     - QUIET
     - none
     - deeper low power
   * - 17
     - TRAINERROR
     - OFF
     - QUIET
     - none
     - training failed or link error

``afe_mb_power[m]`` is the column's state for active modules and ``MB_OFF`` for modules ``m >= M``
(and for every module before MBINIT.PARAM has fixed ``M``). ``tx_data_en`` is 1 only in ACTIVE
with the stall handshake idle. ``scr_init`` is 1 in every state except DATATRAIN, LINKINIT, ACTIVE
and RETRAIN.

Common rules
------------

Handshake
~~~~~~~~~

Each substate uses one or more *handshakes* ``X``: a request ``X_REQ`` and its response
``X_RSP`` (codes in chapter "Sideband controller"). For each handshake:

H1. A die sends ``X_REQ`` once its own condition for it holds (given per state). It resends it
every ``TMR_RESEND_TIMEOUT`` cycles until answered; after ``TMR_RESEND_LIMIT`` resends without an
answer it enters TRAINERROR (``ERR_RESEND_EXHAUSTED``, context ``[4:0]`` state, ``[15:8]``
attempt).

H2. On the partner's ``X_REQ`` at the head of the TRAIN queue in the state that owns ``X``, a die
records it and sends ``X_RSP`` at once (for START handshakes, after starting its compare).
A duplicate ``X_REQ`` (resend) is answered again without repeating the action; a duplicate
``X_RSP`` is popped and ignored. A die keeps answering after it has left the state: when it
leaves a state ``S`` with the main handshake of ``S`` complete (its own ``X_REQ`` answered and the
partner's received) for any state but RETRAIN and TRAINERROR, then, until its next transition,
every ``X_REQ`` or ``RESULT_REQ`` of ``S`` with the attempt of ``S`` is popped and answered again
with its response (``X_RSP`` or ``RESULT_RSP`` of ``S``, with that attempt and the record's
module), without repeating the action and without a stale count. A partner whose final response
was lost stays in ``S`` and resends its request (H1); it is answered even where the die sends no
TRAIN message of its own that could act as the implied response (H3): in ACTIVE after LINKINIT,
in L1 and L2 after the PM handshake of ACTIVE.

H3. **Implied response.** While a die waits for ``X_RSP``, a message at the head of the TRAIN queue
that is of a newer attempt, or of the same attempt and a later state, answers every outstanding
``X_REQ`` of the current state: the partner can only have moved on after receiving them. The
message itself stays at the head for the next state.

H4. A handshake is *complete* when the die's own ``X_REQ`` was answered (``X_RSP`` or H3) and the
partner's ``X_REQ`` was received. A state exits when all its handshakes are complete and its local
condition holds; with the two dies' results exchanged, both compute the same next state.

H5. Result handshakes that carry per-module records (REPAIRMB, DATATRAIN) send one ``RESULT_REQ``
per active module, back to back; each ``RESULT_RSP`` names its module (header bits [25:24]); resends
repeat only the unanswered ones.

Training attempt number
~~~~~~~~~~~~~~~~~~~~~~~

An 8-bit number, modulo 256, carried in every TRAIN and LINKMGMT message (header bits [19:12]) and
shown in ``TRAIN_STATUS.ATTEMPT``. ``newer(a, b)`` is ``b`` when ``(b - a) mod 256`` is 1..127,
the larger of ``a`` and ``b`` (unsigned) when it is 128, else ``a``. The tie-break at 128 makes
``newer`` symmetric: without it each die would keep its own number when the two are 128 apart
and A1 would give the dies different attempts.

A1. At the exit of SBINIT: ``attempt = newer(local, partner) + 1``, with ``partner`` the attempt
field of the partner's ``SBINIT_DONE_REQ``. Both dies compute the same value.

A2. At every *backward* transition (to a state of lower code): ACTIVE or L1 to RETRAIN, L2 to
MBINIT.PARAM, MBTRAIN.REPAIR to MBTRAIN.DATATRAIN, MBTRAIN.SPEEDDEGRADE to MBTRAIN.SPEEDCHANGE:
``attempt = attempt + 1``. Both dies make the same transitions, so both keep the same number; a
message of an earlier pass through a substate therefore always carries an older number.

A3. Not changed otherwise. RESET and TRAINERROR keep it (for the first-error context).

Message acceptance
~~~~~~~~~~~~~~~~~~

The LTSM consumes the TRAIN class of the sideband message interface. For the message at the head of
the receive queue, with ``d = (message attempt - local attempt) mod 256`` and ``st`` the state
encoded in its code (``code[7:3]``), the first matching row applies:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Action
   * - LTSM in RESET
     - leave the message (the queue is flushed at SBINIT entry)
   * - LTSM in SBINIT, ``st = SBINIT``
     - pop and act, whatever ``d``
   * - LTSM in SBINIT, other ``st``
     - wait at the head
   * - ``SB_TRAINERROR_NOTIFY``, ``d`` in 0..127, LTSM not in TRAINERROR
     - pop; enter TRAINERROR (the cause is the partner's; no first-error report)
   * - ``X_REQ`` or ``RESULT_REQ`` of the state left by the last transition, with its attempt,
       that transition taken with the main handshake complete and not into RETRAIN or
       TRAINERROR (H2)
     - pop and answer it again with its response, no other action (wait at the head while the
       previous answer waits to be sent)
   * - ``d`` in 128..255 (older attempt)
     - pop, discard, ``phy.stale_msg`` event (``CNT_SB_STALE``)
   * - ``d = 0``, ``st`` below the current state
     - pop, discard, ``phy.stale_msg`` event
   * - ``d = 0``, ``st`` = current state
     - pop and act (H2, or the state's own rule)
   * - ``d = 0``, ``st`` above the current state
     - wait at the head (H3 applies)
   * - ``d = 1``, ``SB_RETRAIN_REQ``, LTSM in ACTIVE or L1
     - leave it; start the state's exit to RETRAIN (ACTIVE: after the stall handshake), where it
       is popped with ``d = 0``
   * - ``d = 1``, ``SB_PARAM_REQ``, LTSM in L2
     - leave it; exit to MBINIT.PARAM, where it is popped
   * - ``d`` in 1..127, anything else
     - wait at the head (H3 applies)

So no message is acted on before the LTSM is in the state that expects it (requirement). The TRAIN
receive queue is flushed (every message popped and counted as stale) at entry to SBINIT and to
TRAINERROR, so a waiting message can never block a new training.

Timers
~~~~~~

Programmable (registers, chapter "Register map"; *test* values apply while
``LINK_CTRL.TEST_TIMERS`` is 1; the LTSM samples a value when it starts the timer):

.. list-table::
   :header-rows: 1
   :widths: 26 14 10 50

   * - Register (``ctrl_t.ltsm``)
     - Reset
     - Test
     - Use
   * - ``TMR_SBINIT_TIMEOUT``
     - 4,000,000
     - 20,000
     - SBINIT: started at entry; expiry is TRAINERROR (``ERR_TRAIN_TIMEOUT``)
   * - ``TMR_MBINIT_TIMEOUT``
     - 4,000,000
     - 10,000
     - restarted at entry to each MBINIT substate; expiry is TRAINERROR
   * - ``TMR_MBTRAIN_TIMEOUT``
     - 4,000,000
     - 10,000
     - restarted at entry to RETRAIN and each MBTRAIN substate, and at the start of a stall
       handshake in ACTIVE; expiry is TRAINERROR
   * - ``TMR_LINKINIT_TIMEOUT``
     - 4,000,000
     - 10,000
     - LINKINIT; expiry is TRAINERROR
   * - ``TMR_RESEND_TIMEOUT``
     - 50,000
     - 1,000
     - H1 resend interval
   * - ``TMR_RESEND_LIMIT``
     - 8
     - 4
     - H1 resends (count; 0 acts as 1)
   * - ``TMR_PLL_RELOCK``
     - 10,000
     - 200
     - time from a relock request until the PLL must be locked and training may continue
   * - ``TMR_COMPARE_LENGTH``
     - 8,192
     - 128
     - ``cmp_length`` of every compare (REPAIRCLK, REVERSAL, REPAIRMB, DATATRAIN)

A timeout that expires is ``ERR_TRAIN_TIMEOUT`` (context ``[4:0]`` state, ``[15:8]`` attempt) unless
the state names another code. Fixed times (``dnb_phy_pkg``, not registers, the same in both timer
settings): ``MAP_SETTLE_CYCLES`` 8, ``CAL_WAIT_CYCLES`` 128, ``PLL_LOCK_BLANK_CYCLES`` 32,
``TRAINERROR_HOLD_CYCLES`` 256, ``SB_SETTLE_CYCLES`` 256, and the pattern count
``ALIGN_TX_PERIODS`` 4.

Partner reset
~~~~~~~~~~~~~

A die whose lclk logic is reset (``l_rst_n``, alone or with its other resets) loses the link state
without telling its partner in any training message: after the reset ``LINK_EN`` is 0 and the LTSM
stays in RESET until software enables it again. Without a rule of its own the partner would only
notice through its replay escalation and a retrain that times out (about 6,000 cycles with the
test-length timers). Instead:

PR1. **Reset notice.** From the release of its lclk reset until its first SBINIT, the sideband
controller of a die sends the reset notice once on every module: ``SB_NOTICE_BYTES`` (32) bytes
``SB_NOTICE0``, ``SB_NOTICE1`` repeated (chapter "Sideband controller", "Framing on the
deserializer words"). An SBINIT that starts first ends it (its ``SB_ALIGN`` serves the same
purpose). ``sb_rst_n`` alone sends no notice: the link keeps running (chapter "Clocks, resets and
crossings", "Reset of one domain alone").

PR2. **Detection.** A die whose receiver on the message module sees ``SB_RESYNC_BYTES``
complementary bytes outside SBINIT (the reset notice, or the ``SB_ALIGN`` of a partner that entered
SBINIT) reports a partner restart to the LTSM. In ACTIVE, L1 or L2 this is a *partner reset*: it is
counted (``phy.partner_reset``, ``CNT_PARTNER_RESET``) and the LTSM goes to TRAINERROR at once,
without a report: from L1 and L2 in the next cycle, from ACTIVE at the end of its stall handshake
(the stall cause is link error, which no later cause replaces). In the other states after SBINIT a
partner restart is the same abort to TRAINERROR (not counted). TRAINERROR drives
``pl_state_sts = RDI_STS_LINKERROR``: the adapter takes the link down, the protocol layer answers
SLVERR for every outstanding request (chapter "Protocol layer", "Link loss and epochs"), and the
link trains again through RESET and SBINIT when the adapter requests it.

PR3. **What is not a partner reset.** A retrain sends only TRAIN messages (packets); messages of an
earlier training attempt are packets and follow the acceptance rules above; the partner's
``SB_ALIGN`` while this die is itself in SBINIT is expected and ignored. None of them is a run of
complementary bytes outside SBINIT, and no training message is taken as a notice. The notice bytes
never form ``SB_ALIGN0`` or ``SB_ALIGN1`` at any bit offset, so a receiver hunting for lock in SBINIT
never locks on them.

PR4. **Bound.** From the release of the partner's resets to ``pl_state_sts = RDI_STS_LINKERROR``
and the ``IRQ_STATUS.LINK_DOWN`` interrupt output of this die: ``PARTNER_RESET_BOUND`` = 300
``lclk`` cycles (500 MHz ``lclk``, 100 MHz ``sbclk``: 5 ``lclk`` cycles a sideband byte). The
parts, each rounded up:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Part
     - ``lclk`` cycles
   * - from the release to the first notice byte on the wire: the crossing reset of the released
       die (3 ``sbclk`` cycles), the crossing of the notice request into ``sbclk``
       (``dnb_cdc_sync``, 2), the notice counter and the transmit word register (2): 7 ``sbclk``
       cycles
     - 35
   * - sideband channel, two words (back to back)
     - 10
   * - notice bytes until the restart is seen: ``SB_RESYNC_BYTES`` + 1 (the first notice byte is
       not the complement of the idle byte before it) + 1 (a receive word boundary inside a byte)
     - 90
   * - receive registers and the crossing of the restart pulse into ``lclk``: the header-only
       sideband message latency was measured as 89 to 94 ``lclk`` cycles in ``regs_loopback``, of
       which 60 are the 12 bytes on the wire, so about 34 for the registers and crossings
     - 35
   * - LTSM: cause, stall request, the adapter's stall acknowledge at a flit boundary, transition
       and the registered ``pl_state_sts``
     - 25
   * - adapter link down, ``IRQ_STATUS`` and the interrupt crossing into ``pclk`` (100 MHz,
       ``dnb_cdc_sync``: 3 ``pclk`` cycles)
     - 35
   * - sum
     - 230

The bound leaves 70 cycles of margin, most of it for the adapter's stall acknowledge, which waits
for a flit boundary and is the least certain part. ``die_reset`` (RF-control) and ``die_reset_bbdfe``
(Baseband-DFE) measure the figure at the interrupt output and fail above the bound.

Pattern substates
~~~~~~~~~~~~~~~~~

REPAIRCLK, REPAIRVAL, REVERSAL, REPAIRMB and DATATRAIN share one sequence, with the pattern
``P``, compare mode ``C`` and result of the state:

1. At entry: ``tx_pattern = P``. When ``tx_pattern_cur = P`` (and, after a map change,
   ``MAP_SETTLE_CYCLES`` later) send ``START_REQ``.
2. On the partner's ``START_REQ``: ``cmp_start`` with ``cmp_mode = C``, ``cmp_length =
   TMR_COMPARE_LENGTH``, ``cmp_err_limit = TRAIN_CFG.LANE_ERR_LIMIT`` (both read at this
   ``cmp_start``); send ``START_RSP``. The partner's transmitter is already sending ``P``
   (step 1), so the compare sees only ``P``.
3. On ``cmp_done``: form the result; send ``RESULT_REQ`` (per module where H5 applies).
4. On the partner's ``RESULT_REQ``: record it; send ``RESULT_RSP``.
5. The transmitter keeps ``P`` until the state exits, since the partner may still be comparing.
   Exit when both handshakes are complete (H4); the next state follows from both dies' results.

State details
-------------

Each entry gives: entry, sideband, logical PHY, exit, timeout. Where a condition names
``afe_rx_clk_lock``, the LTSM reads the lock as the logical PHY receive synchronizes it (once, with
every module's lock taken as 1 in near-end loopback: chapter "Logical PHY", "Loopback").

RESET
~~~~~

* **Entry:** ``rst_n``; from TRAINERROR after the hold. Mainband off; from TRAINERROR
  ``afe_rate`` keeps its value, and MBINIT.CAL relocks to 2 GT/s when the PLL runs at another
  rate; ``rst_n`` returns it to ``RATE_GT2`` without a relock request (the front end returns its
  PLL to 2 GT/s on that reset, chapter "Analog front-end ports"); otherwise it changes only
  together with ``afe_pll_relock_req``; lane maps cleared (straight, no failed lanes, full width, all modules), ``pl_state_sts =
  RDI_STS_RESET``. Sideband transmit sends ``SB_IDLE``.
* **Exit** to SBINIT when ``ctrl_t.link.link_en = 1`` and ``lp_state_req = RDI_REQ_ACTIVE``.
  No timeout.

SBINIT
~~~~~~

* **Entry:** flush the TRAIN queue; start ``TMR_SBINIT_TIMEOUT``. The sideband controller sends
  ``SB_ALIGN`` on every module and hunts for receive lock (chapter "Sideband controller").
* **Per module m:** when its receiver has locked and ``SB_ALIGN_TAIL_BYTES`` more alignment bytes
  went out, its transmitter goes idle and the LTSM sends ``SBINIT_DONE_REQ`` on module ``m``
  (header ``sb_module = m``, bits [27:24] the local receive-lock mask). The partner's
  ``SBINIT_DONE_REQ`` received on module ``m`` is answered with ``SBINIT_DONE_RSP`` on module
  ``m``. Module ``m`` is *up* when its handshake is complete. Resends as H1 but without a limit
  (bounded by the SBINIT timeout).
* **Exit** to MBINIT.PARAM ``SB_SETTLE_CYCLES`` after the first module came up: the message
  module is the lowest module that is up (all later TRAIN, LINKMGMT and register messages are sent
  on it; all up modules receive), the attempt number follows A1, ``status.phy.sb_up = 1``.
* **Timeout:** ``TMR_SBINIT_TIMEOUT`` with no module up: TRAINERROR (``ERR_TRAIN_TIMEOUT``).

MBINIT.PARAM
~~~~~~~~~~~~

* **Entry:** restart ``TMR_MBINIT_TIMEOUT``. Sample ``LINK_CFG`` and ``TRAIN_CFG``. Send
  ``PARAM_REQ`` with the local offer (``phy_param_t``, chapter "Sideband controller"):
  ``max_rate = ctrl_t.link.max_rate``, ``modules = ctrl_t.link.max_modules``, ``lanes = N >>
  ctrl_t.link.max_width``, and the configuration fields.
* **Sideband:** handshake PARAM (``PARAM_REQ`` with data, ``PARAM_RSP`` without).
* **Negotiation** (both dies compute it from both offers):

  .. list-table::
     :header-rows: 1

     * - Result
       - Rule
     * - rate target
       - ``min(max_rate, partner max_rate)``
     * - ``M``
       - ``min(modules, partner modules)`` (both in {1, 2, 4})
     * - ``Lb``
       - ``min(lanes, partner lanes)``; local base width ``log2(N / Lb)`` must be 0..2
     * - ``Sc``
       - ``min(S, partner spares)``
     * - reversal allowed
       - ``N`` and ``S`` equal to the partner's ``phys_lanes_cfg`` and ``spares``
     * - ``blk_words_log2``
       - ``log2(max(R, partner R) / R)``, from the RDI width codes; must be 0..3
     * - gearbox at base width
       - ``(NM / M) * (N / Lb)`` must be at most 8
     * - protocol width mismatch
       - ``axi_data_w`` differs: reported (``LINK_STATUS.WIDTH_MISMATCH``, ``ERR_WIDTH_MISMATCH``
         by the adapter), the link still trains
     * - formats
       - informational here; the adapter selects F256, then F68, then Raw (chapter "Die-to-die
         adapter", PX2)

  A rule that fails, a different ``word_w`` or a different ``version`` is TRAINERROR
  (``ERR_CAP_MISMATCH``). The partner's fields go to ``status.phy.partner`` (valid from here).
* **Exit** to MBINIT.CAL when the handshake is complete.

MBINIT.CAL
~~~~~~~~~~

* **Entry:** restart the timer. Power the active modules on (``MB_ON``, forwarded clock
  running); transmit and receive presets of ``RATE_GT2`` from ``EQ_PRESET_M<m>``. If the PLL is not
  locked at 2 GT/s: ``afe_rate = RATE_GT2``, one-cycle ``afe_pll_relock_req``.
* **Local condition:** ``CAL_WAIT_CYCLES`` after entry, and, when a relock was requested,
  ``afe_pll_lock = 1`` at ``TMR_PLL_RELOCK`` after the request (else TRAINERROR, ``ERR_PLL_LOCK``);
  then send ``CAL_DONE_REQ``.
* **Exit** to MBINIT.REPAIRCLK when the CAL handshake is complete.

MBINIT.REPAIRCLK
~~~~~~~~~~~~~~~~

* Pattern substate with ``P = PAT_CLOCK``, ``C = CMP_TRACK``.
* **Result:** ``RESULT_REQ`` header bits [27:24] = ``cmp_track_fail`` (module mask).
* **Exit:** both results all zero: MBINIT.REPAIRVAL. Otherwise TRAINERROR, ``ERR_CLOCK_REPAIR``
  (context module = lowest failing module of either direction). There is no spare clock or track
  lane; a module that fails to train is a train error in this release.

MBINIT.REPAIRVAL
~~~~~~~~~~~~~~~~

* Pattern substate with ``P = PAT_ALIGN``, ``C = CMP_ALIGN``: the valid lane is checked and every
  lane is bit-aligned and deskewed at 2 GT/s (needed to read lane IDs next).
* **Result:** ``RESULT_REQ`` bits [27:24] = ``cmp_valid_fail``; bits [31:28] = modules with no
  aligned data lane. Data lanes that did not align are added to the local failed mask ``F[m]``.
* **Exit:** both results zero: MBINIT.REVERSAL. A valid-lane failure is TRAINERROR
  ``ERR_VALID_REPAIR``, whether the valid lane did not lock or locked beyond the skew limit: the
  logical PHY reports one valid-lane result per module (``cmp_valid_fail``; ``cmp_lane_skew``
  covers data and spare lanes only), there is no spare valid lane, and the outcome is the same
  in both cases. ``ERR_DESKEW`` is the logical PHY's report of a deskew FIFO error after
  alignment. A module without an aligned data lane is ``ERR_MODULE_FAIL``.

MBINIT.REVERSAL
~~~~~~~~~~~~~~~

* Pattern substate with ``P = PAT_LANEID``, ``C = CMP_LANEID``. The alignment of REPAIRVAL is kept.
* **Decision per module** (receive side): ``n_id`` = lanes passing identity, ``n_mir`` = lanes
  passing mirror (only counted when reversal is allowed). Reversed when ``n_mir > n_id``. Lanes
  that fail in the chosen orientation (crossed, dead, stuck) are added to ``F[m]``. ``n_id = n_mir``
  (including both 0) is inconclusive.
* **Result:** ``RESULT_REQ`` bits [27:24] = reversed mask, [31:28] = inconclusive mask. The partner's
  reversed mask becomes ``tx_reversed`` (applied with the lane map at the exit of REPAIRMB);
  ``TRAIN_STATUS.REVERSED`` shows the local mask.
* **Exit:** no inconclusive module on either side: MBINIT.REPAIRMB. Otherwise TRAINERROR
  ``ERR_REVERSAL``.

MBINIT.REPAIRMB
~~~~~~~~~~~~~~~

* Pattern substate with ``P = PAT_PRBS``, ``C = CMP_PRBS`` at 2 GT/s. Failing lanes are added to
  ``F[m]``.
* **Result:** one ``REPAIRMB_RESULT_REQ`` per active module with a repair record (section
  "Repair records and verdicts"), verdicts at the base width.
* **Exit** with the link verdict ``V`` (largest of all records of both dies):

  - PASS, REPAIR or FAILOVER (section "Module failover", FO2: the active mask shrinks): width =
    base; WIDTH: width = the next narrower width. Apply the maps (receive
    from the local records, transmit from the partner's records and reversed mask), set
    ``F_hard = F`` and ``width_hard`` = this width, go to MBTRAIN.SPEEDCHANGE.
  - SPEED: TRAINERROR ``ERR_LANE_REPAIR`` (context ``[23:16]`` failed lanes, ``[25:24]`` module of
    the worst record): 2 GT/s is the bottom of the ladder.

  A lane failing right after reversal detection (a new failure seen here) is repaired here, in
  receive numbering, after the reversal is known: the order clock, valid, reversal, lanes is fixed.

RETRAIN
~~~~~~~

* **Entry** (A2 applies: attempt + 1): from ACTIVE after the stall handshake, on
  ``lp_state_req = RDI_REQ_RETRAIN``, the partner's ``RETRAIN_REQ``, ``LINK_CMD.RETRAIN`` or
  ``align_done`` falling (section ACTIVE); from L1 on wake
  (``lp_state_req = RDI_REQ_ACTIVE``) or the partner's ``RETRAIN_REQ``. Restart
  ``TMR_MBTRAIN_TIMEOUT``; ``pl_state_sts = RDI_STS_RETRAIN`` (kept until ACTIVE);
  ``phy.retrain`` event (``CNT_RETRAIN``, ``IRQ_STATUS.RETRAIN``); ``MB_ON``; ``tx_data_en = 0``;
  receive framing off.
* **Sideband:** handshake RETRAIN (``RETRAIN_REQ`` bits [31:24] reason: 0 adapter request, 1 L1
  exit, 2 partner request), sent at entry.
* **Entry, module failover:** failed-over modules are powered on again; they rejoin the active
  mask in the DATATRAIN that follows (section "Module failover", FO5).
* **Exit** to MBTRAIN.DATATRAIN at the current rate, width and map when the handshake is complete
  and ``afe_rx_clk_lock`` is 1 on every active module, or, ``TMR_PLL_RELOCK`` cycles after entry,
  on at least one of them (FO6).

MBTRAIN.SPEEDCHANGE
~~~~~~~~~~~~~~~~~~~

* **Entry:** restart the timer. Target: from REPAIRMB the negotiated rate target; from
  SPEEDDEGRADE the degraded rate. ``tx_pattern = PAT_QUIET``. If the target differs from the
  current rate: ``afe_rate`` = target and a one-cycle ``afe_pll_relock_req``.
* **Local condition:** with a relock: ``afe_pll_lock`` is ignored for ``PLL_LOCK_BLANK_CYCLES``;
  ``TMR_PLL_RELOCK`` cycles after the request the PLL must be locked (else TRAINERROR,
  ``ERR_PLL_LOCK``, context [17:16] rate). Lock alone is never enough: the timer is a floor. Then,
  with or without a relock: ``afe_rx_clk_lock`` is 1 on every active module (the partner's
  forwarded clock has relocked too). Then send ``SPEEDCHANGE_DONE_REQ`` (bits [25:24] rate).
* **Exit** to MBTRAIN.DATATRAIN when the handshake is complete; the partner's rate must equal the
  local one (else ``ERR_CAP_MISMATCH``). The partner's ``DATATRAIN_START_REQ`` that arrives earlier
  waits at the head of the queue. The substate is run even when the rate does not change.

MBTRAIN.DATATRAIN
~~~~~~~~~~~~~~~~~

* **Entry:** restart the timer; presets of the current rate from ``EQ_PRESET_M<m>``;
  ``scr_init = 0``. Pattern substate with ``P = PAT_ALIGN`` then ``PAT_PRBS``, ``C =
  CMP_ALIGN_PRBS``: after its own ``START_REQ`` is answered, the transmitter sends
  ``ALIGN_TX_PERIODS`` more ALIGN periods (counted on ``tx_align_wrap``) and then switches to
  ``PAT_PRBS``, which it keeps until exit. The receiver aligns, sees the end of ALIGN (scrambler
  synchronization, ``rx_scr_sync``), then compares PRBS. Failing lanes are added to ``F[m]``.
* **Result:** one ``DATATRAIN_RESULT_REQ`` per active module (records at the current width).
* **Exit** with the link verdict ``V``: PASS: LINKINIT; REPAIR, FAILOVER (section "Module
  failover", FO2) or WIDTH: MBTRAIN.REPAIR; SPEED: MBTRAIN.SPEEDDEGRADE when the rate is above
  2 GT/s, else TRAINERROR ``ERR_SPEED_DEGRADE``.

MBTRAIN.REPAIR
~~~~~~~~~~~~~~

* **Entry:** restart the timer; ``tx_pattern = PAT_QUIET``; apply the maps from the records (width
  narrower if ``V = WIDTH`` or already narrower); wait ``MAP_SETTLE_CYCLES``; send
  ``REPAIR_DONE_REQ`` (bits [27:26] width).
* **Exit** to MBTRAIN.DATATRAIN (A2: attempt + 1) when the handshake is complete; the partner's
  active lanes per module (its ``phys_lanes_cfg`` shifted right by its width code) must equal the
  local ones, ``N >> width`` (else ``ERR_CAP_MISMATCH``). The width codes themselves differ in a
  mixed pair (a 64-lane module at quarter width against a 16-lane module at full width, both on
  16 lanes), so they are not compared.

MBTRAIN.SPEEDDEGRADE
~~~~~~~~~~~~~~~~~~~~

* **Entry:** restart the timer; ``tx_pattern = PAT_QUIET``; rate target = current rate - 1;
  ``F = F_hard``, width = ``width_hard`` (lanes that failed only at the higher rate are tried
  again); maps reapplied; send ``SPEEDDEGRADE_DONE_REQ`` (bits [25:24] new rate).
* **Exit** to MBTRAIN.SPEEDCHANGE (A2) when the handshake is complete and the rates agree.

MBTRAIN.MARGIN (not built in this release)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A margining substate between DATATRAIN's PASS verdict and LINKINIT is planned for training-time
margin sweeps (``MARGIN_TRAIN``, chapter "Logical PHY", "Margin engine"): both transmitters keep
``PAT_PRBS`` on every data and spare lane while each receiver's margin engine sweeps the lanes of
its ``MARGIN_LANES`` mask, ended by a handshake when both sweeps are done; the same message set
would carry a sweep of the partner's receiver asked over the sideband (remote sweep). Neither the
substate nor its sideband messages exist in this release: DATATRAIN's PASS goes to LINKINIT, and
the margin engine runs only ``MARGIN_ACTIVE`` sweeps, in mission mode, on lanes that carry no data.
The link-health rules use the existing compare results instead: a lane marked degrading fails the
PRBS compares of the next training (``cmp_lane_fail``) and is repaired as any failed lane.

LINKINIT
~~~~~~~~

* **Entry:** restart ``TMR_LINKINIT_TIMEOUT``; ``tx_pattern = PAT_DATA`` with ``tx_data_en = 0``
  (idle strobes: scrambled zeros, ``VALID_IDLE``); ``rx_frame_en = 1``. Send ``LINKINIT_REQ``
  (bits [25:24] rate, [27:26] width, [31:28] module mask).
* **Exit** to ACTIVE when the handshake is complete, the partner's rate and mask equal the local
  ones and its active lanes per module equal the local ones (as in MBTRAIN.REPAIR) (else
  ``ERR_CAP_MISMATCH``), and ``rx_scr_sync = 1``.

ACTIVE
~~~~~~

* **Entry:** ``pl_state_sts = RDI_STS_ACTIVE``; ``pl_rate``, ``pl_width``, ``pl_modules`` valid;
  ``tx_data_en = 1``. ``status.phy``: ``rate``, ``width``, ``module_mask``, ``active_lanes = L``,
  ``repaired[m]`` (failed lanes inside the active region) and ``repair_map[m][k]`` (those lanes,
  ascending, receive numbering).
* **Leaving ACTIVE** always starts with the stall handshake: ``pl_stall_req = 1``, wait for
  ``lp_stall_ack`` (the adapter stopped at a flit boundary), ``tx_data_en = 0``, then the
  transmitter finishes its block and sends idle. Causes, first applicable:

  - ``lp_state_req = RDI_REQ_LINKERROR`` or a partner restart (section "Partner reset"):
    TRAINERROR (no error report; the adapter reports).
  - the partner's ``RETRAIN_REQ`` (``d = 1``) at the queue head, ``lp_state_req =
    RDI_REQ_RETRAIN``, ``LINK_CMD.RETRAIN`` written by software, or ``align_done`` falling (a
    deskew FIFO over- or underflow, ``ERR_DESKEW``: the lanes no longer line up and only a
    DATATRAIN aligns them again): RETRAIN, ``RETRAIN_REQ`` reason 0. ``LINK_CMD.RETRAIN`` reaches
    the LTSM directly as well as through the adapter, so a retrain requested by software does not
    depend on the adapter's state; the two requests lead to the same single retrain.
  - ``lp_state_req = RDI_REQ_L1`` or ``RDI_REQ_L2``: send ``PM_REQ`` (bit [24]: 0 L1, 1 L2); the
    partner's ``PM_REQ`` is answered with ``PM_RSP`` whenever it arrives in ACTIVE and recorded.
    When the own ``PM_REQ`` is answered and the partner's was received: L2 if both asked L2, else
    L1.

L1
~~

* **Entry:** ``MB_STANDBY``, ``tx_pattern = PAT_QUIET``, framing off, ``pl_state_sts =
  RDI_STS_L1``; lane map, rate and alignment state kept (alignment is redone on exit).
* **Exit** to RETRAIN on ``lp_state_req = RDI_REQ_ACTIVE`` or the partner's ``RETRAIN_REQ``
  (``d = 1``); to TRAINERROR on a partner restart (section "Partner reset"). No timeout.

L2
~~

* **Entry:** ``MB_OFF`` (PLL off), ``pl_state_sts = RDI_STS_L2``.
* **Exit** to MBINIT.PARAM (A2) on ``lp_state_req = RDI_REQ_ACTIVE`` or the partner's
  ``PARAM_REQ`` (``d = 1``): full mainband training from 2 GT/s; ``pl_state_sts = RDI_STS_RETRAIN``
  until ACTIVE; to TRAINERROR on a partner restart (section "Partner reset"). No timeout.

TRAINERROR
~~~~~~~~~~

* **Entry** from any state on a failure or timeout (error reported as ``ERR_SRC_PHY`` with its
  code), on the partner's ``SB_TRAINERROR_NOTIFY``, on ``RDI_REQ_LINKERROR``, or when the sideband
  controller reports that the partner restarted its sideband (its reset notice or ``SB_ALIGN`` seen
  on the message module outside SBINIT; section "Partner reset"). Flush the TRAIN queue; send ``SB_TRAINERROR_NOTIFY`` (bits [31:24] the
  error code, 0 when none) unless the cause was the partner's notify; mainband off;
  ``pl_state_sts = RDI_STS_LINKERROR``; ``phy.train_error`` event; ``TRAIN_STATUS.TRAINERROR_STATE``
  = the state left.
* **Exit** to RESET after ``TRAINERROR_HOLD_CYCLES``. Training starts again when the adapter
  requests it (chapter "Die-to-die adapter", LINKERROR row), through SBINIT, where both dies meet
  again whatever their attempt numbers.

Repair records and verdicts
---------------------------

After a compare in REPAIRMB or DATATRAIN the receiver forms one record per active module ``m`` for
its direction (layout ``repair_rec_t``, chapter "Sideband controller"). ``F[m]`` covers lanes
``[0, Lb + Sc)`` (lanes above are not connected in a narrower pair and are ignored).

* Regions: the current region ``[H, H + L + Sc)`` (``H = 0`` at base width); the narrower regions
  ``low = [0, Lb/2 + Sc)`` and ``high = [Lb/2, Lb + Sc)``.
* ``half_upper = 0`` if ``low`` has at most ``Sc`` failed lanes, else 1 if ``high`` has, else 0.
* ``lane[]``: the failed lanes of ``F[m]``, ascending, if there are at most 8; otherwise those in
  the region ``half_upper`` selects (at most ``Sc``). ``count`` = entries used.
* ``valid_fail = cmp_valid_fail[m]``.
* ``verdict``, first rule that holds:

  1. ``valid_fail``: SPEED.
  2. no lane of ``F[m]`` carries a logical lane in the current map: PASS. ``F[m]`` holds the
     failures of this compare and, in MBINIT.REPAIRMB, those of REPAIRVAL and REVERSAL: a lane
     stuck at 0 passes the self-synchronizing PRBS compare (chapter "Logical PHY"), so only the
     earlier lane checks find it, and it must still be repaired. Lanes of ``F[m]`` already
     mapped out (an earlier repair) carry no logical lane.
  3. the current region has at most ``Sc`` failed lanes: REPAIR.
  4. narrower width eligible: the current width is the base width, ``Lb / 2 >= max(N, partner
     N) / 4``, the gearbox stays at most 8, the region ``half_upper`` selects has at most ``Sc``
     failed lanes, and ``F[m]`` has at most ``Lb / 4`` failed lanes (more looks like a rate
     problem): WIDTH.
  5. otherwise: SPEED.

Degrade rules, in short, in the order they are tried: lanes are repaired by the spares at the
current width (REPAIR); a module that cannot be repaired is taken out of the link (module failover,
section "Module failover") while the largest power-of-two count of the other modules can carry the
link; only when no module is left to fail over to do all active modules go to half width (WIDTH;
the other modules keep their own spare repair in their chosen half); below that the rate steps
down (SPEEDDEGRADE), at which point the failures seen only at speed are forgotten; at 2 GT/s with no
repair left the link fails. A mixed pair of a 64-lane and a 16-lane module runs quarter width on the
64-lane side from the start (base width), and has no narrower width below it. A pair of equal
configurations degrades to half width and no further (rule 4 needs the base width): the
requirements name half-width degrade only, and a failure beyond the spares of the chosen half steps
the rate down instead.

Why module failover comes before half width: a module with more failed lanes than spares, or a
failed clock, track or valid lane, points to a fault of that module (its bump field, forwarded
clock or supply), not of the link. Half width would keep the faulty module in the link, halve the
bandwidth of every healthy module as well and spend their spares' headroom on a narrower region;
failover keeps every healthy module at full width and rate, so with two or four modules the link
keeps at least the bandwidth that half width would give (one of two modules, or two of four), and
the faulty module no longer corrupts flits. Half width still serves a link whose every module has
lost lanes (nothing to fail over to), and a one-module link. The speed step stays last: it costs
every module and is the remedy of a rate problem, which shows on all modules at once.

The maps follow from the records: a direction's mask is the set of lanes in its records' ``lane[]``;
``half_upper`` is the record's; the width is common. The receiver applies its own records
(``rx_fail``, ``rx_half_upper``), the transmitter the partner's (``tx_fail``, ``tx_half_upper``,
with ``tx_reversed`` from REVERSAL).

Module failover
---------------

A module that cannot be repaired is taken out of the link at a training substate boundary, and the
link runs on the remaining modules at reduced width: no flit is lost, duplicated or reordered (the
adapter's replay covers the flits of the failing module, as for any retrain) and no AXI request is
left without its response (the link stays up: ``pl_state_sts`` is RETRAIN, never LINKERROR).

Terms: ``Mneg`` is the negotiated module mask (modules ``0..M-1``, MBINIT.PARAM); ``A`` the active
module mask (``module_active``, ``pl_modules`` in ACTIVE); ``Fo = Mneg & ~A`` the failed-over
modules.

FO1. **Unrepairable module.** In MBINIT.REPAIRMB and MBTRAIN.DATATRAIN, after the records of both
dies are exchanged, module ``m`` of ``A`` is *unrepairable* when its local or its partner's record
has verdict WIDTH or SPEED: more failed lanes in the current region than ``Sc`` (a failed lane
needs no other cause), or ``valid_fail`` (its valid lane or its alignment failed, which is also
what a module whose forwarded clock or track lane is dead shows: no strobe, no lane aligns). Both
dies hold the same records, so both find the same set ``U``.

FO2. **Failover verdict.** With ``Wm = A & ~U`` (the working modules) not empty and ``U`` not
empty, the new active mask is the largest power-of-two count of working modules, the lowest ones
first: ``|Wm|`` 4: all four; 2 or 3: the two lowest of ``Wm``; 1: that one. This is the link
verdict FAILOVER, between REPAIR and WIDTH: DATATRAIN exits to MBTRAIN.REPAIR, REPAIRMB to
MBTRAIN.SPEEDCHANGE as for REPAIR, with the maps of the remaining modules applied from their
records (their own spare repair) and the width and rate kept. With ``Wm`` empty, FO2 does not
apply and the old verdicts (WIDTH, SPEED) follow. A working module outside the new mask (the third
of three) is idle, not failed.

FO3. **What changes with the mask.** ``module_active`` changes only together with a map: at the
map build of MBTRAIN.REPAIR or of the exit of REPAIRMB (a failover), and in MBTRAIN.DATATRAIN once
``tx_pattern_cur`` has left ``PAT_DATA`` (a rejoin, rule FO5), in both cases while the receive
framing is off, followed by ``MAP_SETTLE_CYCLES`` before the next pattern or compare; the
partner's ``START_REQ`` waits at the head of the queue meanwhile. A failed-over module is powered
off (``MB_OFF``), sends nothing, its receive lanes are not expected to lock, and its
``LANE_REPAIR`` and ``REPAIR_MAP_M<m>`` fields read 0 (a module out of the link repairs nothing). The logical PHY
stripes over the modules of ``A`` in ascending order (chapter "Logical PHY", "Byte-to-lane
striping") and reads its deskew FIFOs on the strobe of the lowest module of ``A`` with a locked
receive clock.

FO4. **Agreement.** Both dies compute ``U`` and the new mask from the same exchanged records
(FO1, FO2). ``LINKINIT_REQ`` carries the mask (bits [31:28]) and LINKINIT checks it against the
local one (else ``ERR_CAP_MISMATCH``), so a die never reaches ACTIVE on a mask its partner does not
use.

FO5. **Rejoin.** At every entry to RETRAIN the failed-over modules are powered on again
(``MB_ON``; RETRAIN waits for their receive clocks as for the active ones, FO6), and in the
MBTRAIN.DATATRAIN that follows ``A`` returns to ``Mneg`` (FO3): the rejoining modules keep the
lane map they had (a module that never trained keeps a straight map) with their failed-lane masks
``F[m]`` cleared, so the compare tries them afresh; a module that trains rejoins (link verdict PASS
or REPAIR with the full mask), one that does not is failed over again. ``FAILOVER_CMD.REJOIN``
(register) requests such a retrain at once, through the same path as ``LINK_CMD.RETRAIN``. Both
dies enter every RETRAIN together, so both restore ``Mneg``. A full training (RESET, or
MBINIT.PARAM after L2) starts with every negotiated module and no failover history.

FO6. **Receive clock lock in RETRAIN.** RETRAIN waits for ``afe_rx_clk_lock`` on every module of
``A`` for at most ``TMR_PLL_RELOCK`` cycles from its entry (the time a relock of the partner's
forwarded clock may take); after that it exits with the locked modules, provided at least one is
locked, and a module without lock goes into DATATRAIN, fails its alignment (``valid_fail``) and is
failed over by FO1 with reason CLOCK. Without that bound a dead forwarded clock would hold RETRAIN
until ``TMR_MBTRAIN_TIMEOUT`` and end in TRAINERROR.

FO7. **Reasons, counter and interrupt.** For each module that FO2 fails over the LTSM records its
reason (``FAILOVER_REASON``, chapter "Register map"): CLOCK when the local receive clock of the
module was not locked at the RETRAIN exit, VALID when its record has ``valid_fail``, LANES
otherwise; bit 3 is set when only the partner's record (the other direction) failed. Each failover
(each exit with the FAILOVER verdict) is one ``phy.module_failover`` event: ``CNT_MODULE_FAILOVER``
(link counter 24) and ``IRQ_STATUS.MODULE_FAILOVER`` (cause 15).

FO8. **Not built in this release.** A clock, track or valid lane failure found in MBINIT.REPAIRCLK
or MBINIT.REPAIRVAL of a first training is still TRAINERROR (``ERR_CLOCK_REPAIR``,
``ERR_VALID_REPAIR``): those substates have no records and fail the link before REPAIRMB; a module
with such a fault is failed over only from the first retrain on, or when its failure shows in
REPAIRMB as failed lanes.

Timers and bounds: the failover adds no timer of its own; the lock bound of FO6 is
``TMR_PLL_RELOCK``, and the retrain that fails a module over takes one extra MBTRAIN.REPAIR and
DATATRAIN pass (about 1,000 cycles with test-length timers, chapter section "Cycle budget with
test-length timers").

Adapter interface and what ACTIVE exposes
-----------------------------------------

The LTSM drives the state part of the RDI (``dnb_rdi_if``, phy modport):

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``pl_state_sts``
     - RESET: RESET, SBINIT, MBINIT.*, MBTRAIN.*, LINKINIT of a first training; RETRAIN: from
       RETRAIN, or an L1 or L2 exit, until ACTIVE; ACTIVE; L1; L2; LINKERROR: TRAINERROR
   * - ``pl_rate``, ``pl_width``, ``pl_modules``
     - negotiated rate, width, active module mask; valid in ACTIVE, held in RETRAIN, L1, L2
   * - ``pl_stall_req``
     - the stall handshake of leaving ACTIVE (held until ``lp_stall_ack``, dropped when ACTIVE is
       left)

``lp_state_req`` is taken only where the state rows above name it; other values are ignored
(``RDI_REQ_NOP`` always). The protocol-width mismatch and the partner's capabilities are given to
the adapter and registers through ``status.phy.partner`` (``axi_data_w``), from which the adapter
derives ``width_mismatch``.

Interoperability hazards
------------------------

The interoperability article (section "What has been shown in public") reports defects found when
two implementations first met. Each is closed here by a rule that does not depend on timing:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Hazard
     - Rule
   * - Sideband messages running ahead of the PHY and a loss of sync
     - A message waits at the head of its queue until the LTSM reaches its state; earlier-state
       and older-attempt messages are discarded, but for the requests of the state just left,
       which are answered again (H2); the attempt number changes at every backward
       transition; a lost final response is covered by the answer to the resent request from
       the state the die has moved to (H2), or by the implied response (H3); a partner
       restart is seen as ``SB_ALIGN`` or its reset notice and answered by TRAINERROR and a
       common SBINIT (section "Partner reset").
   * - Lane check order
     - Fixed order: clock and track lane, valid lane and alignment, reversal, lanes. Repair masks
       are in receiver numbering and the mirror is applied only by the transmitter, so a lane
       found bad after reversal is mapped correctly.
   * - Skipped substates
     - Every substate has a handshake and a die leaves it only when the partner's request of the
       same substate was received; a substate without work (speed change to the same rate) still
       runs its handshake.
   * - PLL relock not awaited
     - SPEEDCHANGE waits for PLL lock at the end of ``TMR_PLL_RELOCK`` (a floor, not only lock),
       then for the receive clock lock of every module, then for the partner's DONE; DATATRAIN
       messages arriving earlier wait in the queue.
   * - Different repetition counts of a check (eye sweeps)
     - Each die compares for its own ``TMR_COMPARE_LENGTH``; the transmitter holds its pattern
       until both results are exchanged, so unequal settings only cost time.

Cycle budget with test-length timers
------------------------------------

Estimates for Baseband-DFE back to back (sideband one-way about 65 cycles for a header-only packet
and 105 with data, chapter "Sideband controller"); the tests measure the real figures.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles (about)
   * - SBINIT (lock, tail, handshake, settle)
     - 630
   * - PARAM, CAL
     - 660
   * - REPAIRCLK, REPAIRVAL, REVERSAL, REPAIRMB at 2 GT/s
     - 2,300
   * - SPEEDCHANGE to 8 GT/s, DATATRAIN, LINKINIT
     - 1,180
   * - Full bring-up to ACTIVE
     - 4,800
   * - Retrain repairing one lane: stall, RETRAIN, DATATRAIN (fail), REPAIR, DATATRAIN, LINKINIT
     - 1,850 (requirement: within 4,000)
