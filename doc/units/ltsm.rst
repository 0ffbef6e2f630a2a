Link training state machine
===========================

The link training state machine (``rtl/ltsm/``, top ``dnb_ltsm``) trains the link and runs the
logical PHY: sideband initialization, mainband initialization (capability exchange and
negotiation, calibration, clock, valid-lane and reversal checks, lane repair at 2 GT/s), mainband
training (speed change with PLL relock, data training at speed, repair with spares, width and
speed degrade), LINKINIT, ACTIVE with the RDI stall handshake, RETRAIN, L1, L2 and TRAINERROR. It
exchanges the TRAIN class of the sideband with the partner, drives the logical PHY through
``dnb_phy_ctrl_if``, the state part of the RDI toward the adapter and the rate, PLL, power and
equalization controls of the AFE. It implements the chapter "Link training state machine"; the
patterns and compares it asks for are those of the chapter "Logical PHY", the messages those of
the chapter "Sideband controller".

Files: ``rtl/ltsm/*.sv`` and the file list ``rtl/ltsm/ltsm.f`` (after ``rtl/pkg/pkg.f`` and
``rtl/common/common.f``). Bound checker: ``dnb_ltsm_sva`` (``dv/assertions/``, bound into every
``dnb_d2d_top`` of the two-die testbench); the unit tests have a checker of their own
(``dv/tests/ltsm/common/dnb_ltsm_checker.svh``).

Structure
---------

::

   sb_train rx --> msg_rx (act, wait, stale, notify, implied) --+--> handshake (H1..H5 flags,
                                                                |    resend timer, transmit
   lp_state_req, lp_stall_ack,                                  |    register) --> sb_train tx
   sideband status, PLL lock (dnb_cdc_sync), rx_clk_lock,       v
   tx_pattern_cur, align_done, rx_scr_sync ---------------->  fsm: core (state, attempt,
                                                              timers), init, train, link, error
                                     |          |           |          |
                                     v          v           v          v
                              negotiate     results      map        drive (registered) --> phy.*,
                              (PARAM)       (compare,    (rx/tx     pl_state_sts, pl_stall_req,
                                            lane_scan    maps,      pl_rate/width/modules,
                                            per module)  width)     afe_mb_power, eq presets,
                                               ^            |       status, events, err_report
                              phy cmp_* -------+            +--> repair_status (LANE_REPAIR,
                                                                 REPAIR_MAP)

.. list-table:: Modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``dnb_ltsm``
     - top: lock synchronizers, instances, the remaining PHY controls (``rate``, ``width``,
       ``module_active``, ``blk_words_log2``, ``scr_en``, receive map)
   * - ``dnb_ltsm_pkg``
     - ACTIVE and SPEEDCHANGE phases, causes of leaving ACTIVE, RETRAIN_REQ reasons, message
       field positions, the local exit of a state (``exit_t``) and the state groups of the
       state machine's units, per-state pattern, compare mode, ``scr_init`` and power functions,
       ``attempt_newer``
   * - ``dnb_ltsm_msg_rx``
     - message acceptance of the TRAIN queue head (combinational)
   * - ``dnb_ltsm_handshake``
     - handshake flags of the current state, the handshake that led into it (state left and its
       attempt) and its answer slot, resend timer and count, transmit register
   * - ``dnb_ltsm_fsm``
     - the state machine: instances of the five units below and their interface
       ``dnb_ltsm_fsm_if`` (no logic of its own)
   * - ``dnb_ltsm_fsm_core``
     - state register and next state (exit of the current state's unit, TRAINERROR causes,
       ``hold``), attempt number, retrain path, the partner's REQ fields, state and wait timers,
       the effects of a transition on map, results and negotiation, the messages acted on, the
       requests to the handshake engine, the fields of the main REQ
   * - ``dnb_ltsm_fsm_init``
     - RESET, SBINIT and MBINIT.PARAM .. REPAIRMB: their exits, failures and requests, SB_SETTLE,
       the relock of MBINIT.CAL, the sideband module state, the TRAIN queue flush
   * - ``dnb_ltsm_fsm_train``
     - MBTRAIN.SPEEDCHANGE .. SPEEDDEGRADE: phases of SPEEDCHANGE, the ALIGN count of DATATRAIN,
       rate target, AFE rate, relock request and relock timer (also for MBINIT.CAL)
   * - ``dnb_ltsm_fsm_link``
     - RETRAIN, LINKINIT, ACTIVE (causes of leaving, stall and PM handshakes), L1, L2; the
       RETRAIN_REQ reason
   * - ``dnb_ltsm_fsm_error``
     - the ranked causes of TRAINERROR, its exit after the hold, the state left, the code of the
       TRAINERROR_NOTIFY and the first-error report
   * - ``dnb_ltsm_timer``
     - one down-counting timer (value 0 never expires)
   * - ``dnb_ltsm_negotiate``
     - local offer (``phy_param_t``) and the negotiation of MBINIT.PARAM in three stages
   * - ``dnb_ltsm_results``
     - compare start, local results and records, failed-lane masks F and F_hard, the partner's
       results, link verdict
   * - ``dnb_ltsm_lane_scan``
     - per module, one lane per cycle: counts, lane lists and decisions of a result
   * - ``dnb_ltsm_map``
     - receive and transmit lane maps, width, active modules (loaded from the mask of the
       failover unit at the end of every map build and on a rejoin), map settle time
   * - ``dnb_ltsm_failover``
     - module failover (chapter "Link training state machine", section "Module failover"): the
       unrepairable modules from the records of both dies, the failover verdict and the mask of
       the next map build (the largest power-of-two count of working modules, lowest first), the
       excluded and failed-over modules and their reasons, the rejoin (power-on at RETRAIN entry,
       the active mask and the cleared failed-lane masks in DATATRAIN once the pattern has left
       ``PAT_DATA``), the receive clock wait of RETRAIN (``TMR_PLL_RELOCK``) and the
       ``module_failover`` event
   * - ``dnb_ltsm_repair_status``
     - repaired lanes inside the active region for ``status.phy``
   * - ``dnb_ltsm_drive``
     - registered outputs to the PHY, RDI, AFE, sideband and register block; events, error report

The state machine is split by state group. Each group unit forms the local exit of its own states
(``exit_t``: go and the next state, or a failure with its code, module and lane, or a quiet end)
and its requests to the handshake engine, all 0 outside its states; the core takes the exit of
the unit that owns the current state, ranks it below the TRAINERROR causes of the error unit and
drives the transition (``change``, ``state_d``) back to every unit, whose per-state registers it
clears. No unit's exit depends on the transition of its cycle, so the interface has no
combinational loop. The split keeps the behaviour of the single module it replaced cycle for
cycle: an ``eqy`` run (gold: the single module, gate: the five units, registers matched by name)
proved every partition equivalent in both shipped configurations.

Ports
-----

``dnb_ltsm #(parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE)``; every port is in lclk
except ``afe_pll_lock``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port group
     - Signals and meaning
   * - clock and reset
     - ``clk`` (lclk), ``rst_n`` (synchronous, active low)
   * - ``dnb_phy_ctrl_if.ltsm phy``
     - control of both logical PHY units: rate, width, active modules, block size, scrambler
       controls, transmit pattern and data enable, both lane maps, compare requests; status:
       pattern on the lanes, ALIGN wrap, compare results, ``align_done``, ``rx_scr_sync``,
       ``rx_clk_lock`` (forwarded-clock lock per module, synchronized by the receive unit, 1 in
       loopback)
   * - ``dnb_rdi_if.phy_state rdi``
     - ``lp_state_req`` and ``lp_stall_ack`` in; ``pl_state_sts``, ``pl_stall_req``, ``pl_rate``,
       ``pl_width``, ``pl_modules`` out
   * - ``dnb_sb_msg_if.client sb_train``
     - TRAIN class of the sideband controller, both directions
   * - sideband status (in)
     - ``sb_rx_locked[NM]``, ``sb_tx_align_done[NM]`` (per module), ``sb_msg_module`` (lowest up
       module), ``sb_partner_restart`` (pulse)
   * - sideband control (out)
     - ``sbinit_active`` (in SBINIT), ``sb_module_up[NM]``, ``sb_up`` (past SBINIT, not RESET)
   * - AFE
     - ``afe_rate``, ``afe_pll_relock_req`` (pulse), ``afe_mb_power[NM*2]``,
       ``afe_tx_eq_preset[NM*4]``, ``afe_rx_eq_preset[NM*4]`` out; ``afe_pll_lock`` in,
       asynchronous (``dnb_cdc_sync``, 2 stages)
   * - register block
     - ``link_ctrl`` (``ctrl_link_t``), ``ltsm_ctrl`` (``ctrl_ltsm_t``: timeouts, resend timer and
       limit, PLL relock, compare length, lane error limit), ``eq_ctrl`` in; ``phy_status``
       (``status_phy_t``; ``lane_err_count`` is 0 here, the top level takes it from the receive
       unit), ``phy_events`` (``ev_phy_t``; ``framing_error`` 0 here, added at the top level;
       ``partner_reset``: ``sb_partner_restart`` in ACTIVE, L1 or L2, for ``CNT_PARTNER_RESET``),
       ``err_report`` (``ERR_SRC_PHY``)

Latency: a transition decided in cycle t is in the state register in t+1; the PHY and RDI
controls are registered from the next state, so they change in the same cycle as the state
register; the AFE controls follow one cycle later. A pending message is offered on
``sb_train.tx_valid`` one cycle after it became pending.

States
------

``ltsm_state_e`` (5 bits). Outputs per state (``dnb_ltsm_drive``); ``pl_state_sts`` is RETRAIN
instead of RESET on the retrain path (from RETRAIN, or from an L2 exit, until ACTIVE).

.. list-table::
   :header-rows: 1
   :widths: 20 12 16 12 12 28

   * - State
     - Mainband
     - ``tx_pattern``
     - Compare
     - ``scr_init``
     - ``pl_state_sts``
   * - RESET, SBINIT, MBINIT.PARAM
     - OFF
     - QUIET
     - none
     - 1
     - RESET (or RETRAIN on the path)
   * - MBINIT.CAL
     - ON
     - QUIET
     - none
     - 1
     - as above
   * - MBINIT.REPAIRCLK
     - ON
     - CLOCK
     - TRACK
     - 1
     - as above
   * - MBINIT.REPAIRVAL
     - ON
     - ALIGN
     - ALIGN
     - 1
     - as above
   * - MBINIT.REVERSAL
     - ON
     - LANEID
     - LANEID
     - 1
     - as above
   * - MBINIT.REPAIRMB
     - ON
     - PRBS
     - PRBS
     - 1
     - as above
   * - RETRAIN
     - ON
     - DATA
     - none
     - 0
     - RETRAIN
   * - MBTRAIN.SPEEDCHANGE, REPAIR, SPEEDDEGRADE
     - ON
     - QUIET
     - none
     - 1
     - as above
   * - MBTRAIN.DATATRAIN
     - ON
     - ALIGN, then PRBS
     - ALIGN_PRBS
     - 0
     - as above
   * - LINKINIT
     - ON
     - DATA (idle)
     - none
     - 0
     - as above; ``rx_frame_en`` = 1
   * - ACTIVE
     - ON
     - DATA
     - none
     - 0
     - ACTIVE; ``rx_frame_en`` = 1, ``tx_data_en`` = 1 until the stall acknowledge
   * - L1
     - STANDBY
     - QUIET
     - none
     - 1
     - L1
   * - L2
     - OFF
     - QUIET
     - none
     - 1
     - L2
   * - TRAINERROR
     - OFF
     - QUIET
     - none
     - 1
     - LINKERROR

Modules outside ``module_active`` are ``MB_OFF`` in every state, except failed-over modules
between RETRAIN entry and their rejoin in DATATRAIN, which are powered on so that their forwarded
clocks can lock (``power_mask`` of ``dnb_ltsm_failover``); before MBINIT.PARAM sets the active
modules the mainband is off anyway.

Module failover. ``dnb_ltsm_failover`` looks at the records of the current REPAIRMB or DATATRAIN
(both dies' records of the active modules, the ones the link verdict also uses): a module whose
local or partner record has verdict WIDTH or SPEED is unrepairable. With at least one working
module left the failover verdict holds, and the top replaces the link verdict given to the state
machine by REPAIR, so REPAIRMB exits as for a repair (base width, maps applied, ``F_hard``
saved) and DATATRAIN goes to MBTRAIN.REPAIR with the width unchanged. At that transition the unit
adds the modules outside the kept mask to its excluded set; the map build that the transition
starts (it runs ``REC_LANES + 1`` cycles) sets failed lanes only for the modules of the new mask
and loads it as ``module_active`` at its end, so the new mask is in place when the map settles.
Both dies hold the same records, so both take the same decision; LINKINIT compares the masks. The
register fields (``fo_active``, ``fo_failed``, ``fo_neg``, ``fo_reason``) and the event are
added to the status and events of ``dnb_ltsm_drive`` in ``dnb_ltsm``. RETRAIN exits with the
locked modules once ``TMR_PLL_RELOCK`` has passed since its entry (``fsm.clk_lock_ok``), and the
modules still unlocked then are remembered for the reason CLOCK. ``scr_en`` is tied to 1. Equalization presets are
loaded at entry to MBINIT.CAL (``RATE_GT2``) and MBTRAIN.DATATRAIN (the current rate).
``pl_rate``, ``pl_width`` and ``pl_modules`` and the link part of ``status.phy`` are captured at
entry to ACTIVE and held.

Transitions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - State
     - Work and exit condition
     - Next; failures
   * - RESET
     - ``link_en`` and ``lp_state_req`` = ACTIVE; ``afe_rate`` is kept (it changes only with a
       relock request; MBINIT.CAL relocks to 2 GT/s when the PLL runs at another rate)
     - SBINIT
   * - SBINIT
     - TRAIN queue flushed at entry; per module, once its receiver is locked and its alignment
       tail is sent, ``SBINIT_DONE_REQ`` on that module (lock mask in [27:24]); answers per
       module; a module is up when both directions are done; exit ``SB_SETTLE_CYCLES`` after the
       first module came up, with no module response pending; attempt = ``newer(local,
       partner) + 1`` (``attempt_newer``: numbers 128 apart give the larger, so both dies agree)
     - MBINIT.PARAM; timeout only while no module is up
   * - MBINIT.PARAM
     - offer sampled at entry and sent; negotiation on the partner's ``PARAM_REQ``; exit when the
       handshake is complete and the negotiation done
     - MBINIT.CAL; ``ERR_CAP_MISMATCH``
   * - MBINIT.CAL
     - relock to 2 GT/s at entry unless locked at 2 GT/s; ``CAL_WAIT_CYCLES``; with a relock, the
       relock timer (the larger of ``TMR_PLL_RELOCK`` and ``PLL_LOCK_BLANK_CYCLES``) must end with
       the PLL locked; then ``CAL_DONE_REQ``
     - MBINIT.REPAIRCLK; ``ERR_PLL_LOCK``
   * - REPAIRCLK, REPAIRVAL, REVERSAL, REPAIRMB, DATATRAIN
     - pattern substate: ``START_REQ`` once the state's pattern is on the lanes and the map has
       settled; compare started on the partner's first ``START_REQ``; ``RESULT_REQ`` (one per
       active module in REPAIRMB and DATATRAIN) once the result is formed; exit when both
       handshakes are complete. DATATRAIN switches to PRBS after ``ALIGN_TX_PERIODS`` ALIGN
       periods counted from its own ``START_REQ`` being answered
     - by result (below)
   * - RETRAIN
     - ``RETRAIN_REQ`` at entry (reason 0 adapter, 1 L1 exit, 2 partner); exit when complete and
       every active module's receive clock is locked
     - MBTRAIN.DATATRAIN
   * - MBTRAIN.SPEEDCHANGE
     - phases: QUIET on the lanes; relock when the target differs (relock timer is a floor, then
       PLL lock required); receive clock lock on every active module; ``SPEEDCHANGE_DONE_REQ``
       with the rate; exit when complete and the partner's rate equals the local one
     - DATATRAIN; ``ERR_PLL_LOCK``, ``ERR_CAP_MISMATCH``
   * - MBTRAIN.REPAIR
     - maps built from the records at entry; ``REPAIR_DONE_REQ`` (width) once settled; exit when
       complete and the partner's active lanes equal the local ones
     - DATATRAIN (attempt + 1); ``ERR_CAP_MISMATCH``
   * - MBTRAIN.SPEEDDEGRADE
     - F = F_hard and the width of REPAIRMB restored at entry, target = rate - 1;
       ``SPEEDDEGRADE_DONE_REQ`` once settled; exit when the rates agree
     - SPEEDCHANGE (attempt + 1); ``ERR_CAP_MISMATCH``
   * - LINKINIT
     - ``LINKINIT_REQ`` (rate, width, module mask) at entry; exit when complete,
       ``rx_scr_sync`` = 1 and rate, active lanes and mask equal the partner's
     - ACTIVE; ``ERR_CAP_MISMATCH``
   * - ACTIVE
     - phases RUN, STALL, PM (below)
     - RETRAIN (attempt + 1), L1, L2, TRAINERROR
   * - L1
     - ``lp_state_req`` = ACTIVE or the partner's ``RETRAIN_REQ`` (d = 1)
     - RETRAIN (attempt + 1)
   * - L2
     - ``lp_state_req`` = ACTIVE or the partner's ``PARAM_REQ`` (d = 1)
     - MBINIT.PARAM (attempt + 1), retrain path
   * - TRAINERROR
     - queue flushed, ``TRAINERROR_NOTIFY`` sent (code of the cause, 0 without report) unless
       the cause was the partner's; ``TRAINERROR_HOLD_CYCLES``
     - RESET

Results of the pattern substates: REPAIRCLK: a failing module on either side is
``ERR_CLOCK_REPAIR``; REPAIRVAL: valid-lane failure ``ERR_VALID_REPAIR``, a module without an
aligned data lane ``ERR_MODULE_FAIL``; REVERSAL: an inconclusive module ``ERR_REVERSAL``; REPAIRMB:
the failover verdict (an unrepairable module with a working module left) goes as REPAIR, with
the unrepairable modules out of the new mask; otherwise verdict SPEED is ``ERR_LANE_REPAIR``,
else SPEEDCHANGE with the maps applied at the base width (WIDTH: one step narrower) and F_hard
saved; DATATRAIN: PASS to LINKINIT, REPAIR, failover or WIDTH to MBTRAIN.REPAIR, SPEED to
SPEEDDEGRADE, or ``ERR_SPEED_DEGRADE`` at 2 GT/s. Every report's context
holds the state in ``[4:0]`` and the attempt in ``[15:8]``; ``[25:24]`` is the lowest failing
module, or for ``ERR_LANE_REPAIR`` and ``ERR_SPEED_DEGRADE`` the module of the worst record with
its failed-lane count in ``[23:16]``; ``ERR_PLL_LOCK`` has the rate in ``[17:16]``.

Priority in one cycle: an abort (``lp_state_req`` = LINKERROR outside RESET, TRAINERROR and
ACTIVE; a partner restart outside RESET, SBINIT, TRAINERROR and ACTIVE) or the quiet end of ACTIVE
(no report); then ``ERR_RESEND_EXHAUSTED``; then the state timeout (``ERR_TRAIN_TIMEOUT``); then
the state's failure; then its exit. The partner's ``TRAINERROR_NOTIFY`` is popped only in a cycle
without another transition and leads to TRAINERROR without a report and without a notify back. A
transition that is not caused by a pop blocks the pops of its cycle (``hold``), so every message is
judged in the state that takes it. A2 (attempt + 1) applies to every transition to a state of
lower code other than RESET and TRAINERROR.

ACTIVE
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Phase
     - Action
     - Next
   * - ``ACT_RUN``
     - ``tx_data_en`` = 1
     - STALL on a cause: ``pl_stall_req`` = 1, state timer (``TMR_MBTRAIN_TIMEOUT``) started
   * - ``ACT_STALL``
     - waits for ``lp_stall_ack``; a higher cause replaces the first
     - on the acknowledge: LINKERROR cause: TRAINERROR (no report); RETRAIN cause: RETRAIN;
       PM cause: PM with ``PM_REQ`` sent (bit [24] 1 for L2)
   * - ``ACT_PM``
     - ``tx_data_en`` = 0; the partner's ``PM_REQ`` is answered
     - when complete: L2 if both asked L2, else L1; a RETRAIN or LINKERROR cause still wins

Causes, in increasing priority: PM (``lp_state_req`` = L1 or L2); RETRAIN (``lp_state_req`` =
RETRAIN, counted only after the adapter withdrew its request of the previous retrain once in
ACTIVE; the partner's ``RETRAIN_REQ`` with d = 1; ``LINK_CMD.RETRAIN``; ``align_done`` falling);
LINKERROR (``lp_state_req`` = LINKERROR, partner restart).

Message acceptance and handshakes
---------------------------------

``dnb_ltsm_msg_rx`` applies the acceptance table of the chapter "Link training state machine",
"Message acceptance", with ``d`` = message attempt - local attempt and ``st`` = ``code[7:3]``, first
matching row: RESET leaves the message; flush (the cycle after SBINIT entry until the queue is
empty, and all of TRAINERROR) pops as stale; in SBINIT only SBINIT messages are acted on; a notify
with ``d`` 0..127 is acted on; a REQ or RESULT_REQ of the handshake that led into the current state
(``prev_state`` and ``prev_attempt`` of the handshake engine, ``prev_valid``) is popped as ``again``
while the answer slot is free and waits at the head while it is busy; an older attempt or an earlier
state is stale; the current state is acted on (a ``START_REQ`` waits until a new lane map has
settled); a later state or newer attempt waits and signals the implied response (H3);
``RETRAIN_REQ`` with d = 1 in ACTIVE or L1 and ``PARAM_REQ`` with d = 1 in L2 are left at the head
and start the exit. A stale pop gives the ``stale_msg`` event and ``ERR_SB_STALE`` (``[7:0]``
message attempt, ``[15:8]`` current attempt).

``dnb_ltsm_handshake`` keeps, per state, the main handshake (own REQ issued and answered, the
partner's REQ received, response pending) and the per-module ones (SBINIT_DONE per module in SBINIT,
RESULT per module in REPAIRMB and DATATRAIN, one RESULT elsewhere); every flag clears at a state
change. An answer is the RSP or the implied response. At every transition it registers the state
left and its attempt, and ``prev_valid`` = the main handshake of the state left was complete (own
REQ answered, the partner's REQ received) and the next state is not RETRAIN or TRAINERROR: so
LINKINIT to ACTIVE, ACTIVE to L1 or L2, RETRAIN to DATATRAIN and every handshake exit of MBINIT and
MBTRAIN keep it; SBINIT (whose handshakes are per module), RESET, TRAINERROR, and the exits of
ACTIVE to RETRAIN and of L1 and L2, which a request causes, do not. An ``again`` pop fills a
one-entry answer slot with the response kind (the REQ kind with bit 0 set) and the record's module;
the slot sends the response of ``prev_state`` with ``prev_attempt`` and clears at a state change. A
second resent REQ waits at the queue head until the slot has gone out, so none is lost. Outstanding
REQs are sent again each ``TMR_RESEND_TIMEOUT``; the timer restarts at every issue and resend (an
answer to one module's record does not restart it, so the unanswered records are resent one interval
after they were last sent); the count restarts at every issue and answer; after ``TMR_RESEND_LIMIT``
resends (0 acts as 1) ``resend_exhausted`` (never in SBINIT). One transmit register takes, in this
order: NOTIFY, the answer again, module responses, response, module requests, request; each message
is built from the current state when it is loaded (the answer again from the state left).

Timers
~~~~~~

Three ``dnb_ltsm_timer`` down counters in the state machine: the state timer (``TMR_SBINIT_TIMEOUT``
in SBINIT, ``TMR_MBINIT_TIMEOUT`` in the MBINIT substates, ``TMR_LINKINIT_TIMEOUT`` in LINKINIT,
``TMR_MBTRAIN_TIMEOUT`` in RETRAIN, the MBTRAIN substates and the stall handshake), started at
entry and stopped at every change; the wait timer (``SB_SETTLE_CYCLES``, ``CAL_WAIT_CYCLES``,
``TRAINERROR_HOLD_CYCLES``); the relock timer. The resend timer is in the handshake engine. A
timer value of 0 never expires. The value is sampled when the timer starts.

Negotiation, results and maps
-----------------------------

Negotiation (``dnb_ltsm_negotiate``), three register stages after the partner's offer: minima of
lanes, modules, spares and rate; reversal allowed when ``N`` and ``S`` equal the partner's; block
size from the RDI width codes; then ``ok`` (version, ``word_w``, legal fields, ``Lb`` a power of
two not above ``N``, base width code 0..2, block size 0..3, local gearbox at most 8), base width,
and whether a narrower width is eligible (``Lb / 2 >= max(N, partner N) / 4``, both gearboxes at
most 8). The partner's fields are presented as ``status.phy.partner`` (0 until the partner's
offer is recorded). The stage registers are datapath registers without reset, except the
negotiated module count: the negotiated module mask (``FAILOVER_STATUS.NEG_MASK``) is module 0
from reset until the first negotiation.

Results (``dnb_ltsm_results``): ``cmp_start`` is registered from the partner's first
``START_REQ``, with ``cmp_length`` = ``TMR_COMPARE_LENGTH`` and ``cmp_err_limit`` =
``LANE_ERR_LIMIT``, both sampled at the compare start (so a value written in ACTIVE applies
from the next retrain). On ``cmp_done``: REPAIRCLK's result is the
``cmp_track_fail`` mask at once; otherwise one ``dnb_ltsm_lane_scan`` per module walks the
physical lanes, one per cycle, counting the failed lanes of F (in ``[0, Lb + Sc)``) overall, in
the current region and in the lower and upper regions, listing the first 8 failed lanes overall
and in the upper region, counting identity and mirror passes, and noting whether a lane of F
carries a logical lane in the current receive map (rule 2: F holds this compare's failures and
the earlier lane checks', so a lane stuck at 0, which passes the PRBS compare of REPAIRMB, is
still repaired); a post cycle forms the record
(``half_upper``, lane list, count, verdict by the five rules of "Repair records and verdicts")
and the reversal decision (reversed when mirror passes exceed identity passes, inconclusive when
equal). F gains the failing lanes of REPAIRVAL, REPAIRMB and DATATRAIN, and in REVERSAL the lanes
failing in the chosen orientation. The link verdict is the largest verdict over both dies'
records of the active modules.

Maps (``dnb_ltsm_map``): the receive map from the local records, the transmit map from the
partner's records and reversed mask; a build sets one listed lane per record and cycle (8
cycles), then ``MAP_SETTLE_CYCLES`` (8) pass before ``ready``; the half selects are 0 at the base
width. MBINIT.PARAM sets the base width and the active modules; the exit of REPAIRMB and the entry
of MBTRAIN.REPAIR build from the current records; SPEEDDEGRADE restores the copies kept at
REPAIRMB.

Pipeline and latency
--------------------

Training runs thousands of cycles; the unit's internal latencies: negotiation done 3 cycles after
the partner's offer is acted on; a result ``NP + 4`` cycles after ``cmp_done`` (1 for REPAIRCLK);
a map ``REC_LANES + 1`` cycles plus ``MAP_SETTLE_CYCLES``; repair status 3 cycles.

RAMs and crossings
------------------

No RAM. Crossings: ``afe_pll_lock`` through ``dnb_cdc_sync``; ``afe_rx_clk_lock`` is synchronized
once, in the logical PHY receive, and arrives as ``phy.rx_clk_lock``, so the LTSM and the receive
path see each lock edge in the same cycle; the sideband queues and the status crossing of the
sideband are in the sideband controller.

Timing for 500 MHz
------------------

* Every output to the PHY, RDI, AFE and register block is a register.
* The result scan walks one lane per cycle instead of a wide search over up to 68 lanes; the map
  build sets one listed lane per cycle; the negotiation is three stages; the failed-lane masks are
  ORed with the compare vectors in one step.
* Timers are 24-bit down counters with a compare to 1.
* The longest combinational path is the pop decision: the head of the TRAIN queue (read side of
  ``dnb_fifo_async``) through the acceptance compares (attempt difference, state order, and
  beside them the equality with the registered state and attempt left) and the transition logic
  (``hold``) back to ``rx_ready``.

No synthesis or timing result for this unit is claimed here.

Parameters and elaboration checks
---------------------------------

``CFG`` must pass ``dnb_pkg::cfg_error`` and ``dnb_phy_pkg::phy_cfg_error``; the submodules check
1 to 4 modules, ``lanes`` of 16 or 64, ``spares`` at most 4, the physical lane count of the scan
(2 to 68) and that the fixed waits fit the 9-bit wait timer.

Not built in this release
-------------------------

* The scrambler enable is not a control: ``scr_en`` is tied to 1 (the chapter "Logical PHY" calls
  it a debug setting).

Differences from the specification
----------------------------------

* ``tx_data_en`` stays 1 during the stall handshake until ``lp_stall_ack``; the state table says
  "1 only in ACTIVE with the stall handshake idle", the ACTIVE section drops it after the
  acknowledge.

Partner reset
-------------

The reset notice itself is sent by the sideband controller (chapter "Sideband controller", "Reset
notice"); the LTSM takes the partner restart it reports as before: in ACTIVE the link-error cause
of the stall handshake, elsewhere after SBINIT the abort to TRAINERROR (``dnb_ltsm_fsm_link``,
``dnb_ltsm_fsm_error``). ``dnb_ltsm_drive`` turns a partner restart in ACTIVE, L1 or L2 into the
``partner_reset`` event. The bound checker ``dnb_ltsm_sva`` asserts TRAINERROR in the next cycle
after a partner restart in L1 or L2, and within 25 cycles (the LTSM part of the bound of chapter
"Link training state machine", "Partner reset") in ACTIVE.

Verification
------------

Unit tests in ``dv/tests/ltsm/``, Baseband-DFE, three seeds each, against a partner model, an AFE
model, a PHY model and a sideband model (``dv/tests/ltsm/common``) with a checker of every-cycle
rules: ``ltsm_bringup`` (four negotiation scenarios from reset to ACTIVE: symmetric, narrow
partner with a module whose sideband never locks, slow with relock in MBINIT.CAL and a 512-byte
partner RDI word, limited by ``LINK_CFG``; checks the state sequence, the negotiated values, the
relock floor, one send per request, no error report); ``ltsm_early_msg`` (messages ahead of the
state wait and are acted on in their state, stale ones are discarded and counted, implied
responses; the partner's resent requests of the handshake that led into the state, module 1's
REPAIRMB record in SPEEDCHANGE and LINKINIT_REQ in ACTIVE, answered again with the response of
their state, module and attempt and not counted stale, while an older attempt's LINKINIT_REQ and a
DATATRAIN_START_REQ in ACTIVE stay stale); ``ltsm_timeout`` (resend spacing and limit, state
timeout, PLL relock failure, a partner's MBINIT.REPAIRMB record of module 1 with verdict SPEED
ending in ``ERR_LANE_REPAIR`` with module 1 and the lane count in its context, TRAINERROR report,
notify, hold and restart). The headers of these tests name no scenario with RETRAIN, L1, L2,
MBTRAIN.REPAIR, SPEEDDEGRADE, a width degrade or reversed wiring. The unit runs inside the
top-level tests (``dv/tests/top/*``), two dies training over a channel model. A lost final
response and its answer from the next state (H2) are shown at the top level by
``train_lost_rsp_rfctl`` (LINKINIT of the first training), ``train_lost_rsp_retrain_rfctl``
(LINKINIT of a retrain under traffic) and ``pm_lost_rsp`` (the PM handshake of an L1 entry). The
partner reset rule is measured and enforced by ``die_reset`` (RF-control) and ``die_reset_bbdfe``
(Baseband-DFE): the partner's interrupt within ``PARTNER_RESET_BOUND`` cycles of the reset
release, ``CNT_PARTNER_RESET`` + 1, SLVERR for its outstanding requests, training again.

What was run
------------

Answering the requests of the state left (rule H2), on the tree of this chapter (Verilator 5.052,
assertions on, random initial values, 2 jobs, a loaded machine), with ``make test
BUILD=<folder> JOBS=2 SEEDS=all TESTS=...``: on the RTL before the rule, ``train_lost_rsp_rfctl``,
``train_lost_rsp_retrain_rfctl`` and ``pm_lost_rsp`` failed with seeds 1 and 2 each (6 of 6: the
first training ended in TRAINERROR and the driver's bring-up returned ``DNB_ETRAIN``; the retrain
under traffic took the link down and forwarded writes were answered SLVERR; the L1 entry ended in
TRAINERROR), and ``ltsm_early_msg`` failed with seeds 1, 2 and 3 (scenario "again": the resent
requests discarded as stale). With the rule all of them passed (6 of 6 and 3 of 3), and
``train_lost_rsp_bbdfe`` passed with seed 1 (its build only, not run on the RTL before the
rule). In ``train_lost_rsp_rfctl`` seed 1 (``+LTSM_TRACE``) die A resent ``LINKINIT_REQ`` 1,000
cycles (``TMR_RESEND_TIMEOUT``) after its first send and entered ACTIVE 208 cycles after the
resend, 1,014 cycles after die B. Also passed with the rule: ``ltsm_bringup`` and
``ltsm_timeout`` (seeds 1 2 3), ``train_sb_stale_rfctl``, ``train_sb_delay_rfctl``,
``train_cmd_retrain_rfctl`` and ``retrain_traffic_rfctl`` (seeds 1 2),
``train_sb_delay_retrain_rfctl``, ``pm_l1``, ``pm_l2``, ``pm_lost_ack``, ``pm_abort``,
``die_reset`` and ``bringup_rfctl`` (seeds 1 2 3), all with ``dnb_ltsm_sva`` bound in both dies;
``make lint`` passed. Not run for this change: the other Baseband-DFE tests, the mixed pair, the
test configurations of the parameter range, ``make elab``, ``make coverage``, the mutants and
synthesis.

Module failover: ``ltsm_bringup``, ``ltsm_early_msg`` and ``ltsm_timeout`` (seeds 1 2 3; in
``repairmb_speed_module1`` module 0's partner record is now WIDTH too, so that no module is left
to fail over to and the expected ``ERR_LANE_REPAIR`` still follows) passed; the top-level failover
tests of chapter "Test plan" passed with the failover checks of ``dnb_ltsm_sva``. The LTSM unit
bench has no failover scenario of its own.

On the tree of this chapter (Verilator 5.052, assertions on, random initial values),
``python3 scripts/run_tests.py --build <folder> -j 3 <tests>``: the unit tests ``ltsm_bringup``,
``ltsm_early_msg`` and ``ltsm_timeout`` passed with seeds 1, 2 and 3 each (9 of 9; the attempt
numbers 128 apart occur in about one scenario in four). The RF-control top-level training tests
``dv/tests/top/train_*_rfctl`` (23 tests) passed with seeds 1 and 2, with the LTSM checker
``dnb_ltsm_sva`` bound in both dies. The retrain that repairs one lane (``train_retrain_repair_rfctl``)
returned to ACTIVE in 3,143 cycles against the 4,000 of the requirement. In the full ``make test``
run the Baseband-DFE training tests (``train_*_bbdfe``, seed 1) and the mixed-pair tests
(``train_mixed``, ``train_mixed_repair``, ``train_mixed_degrade``, seed 1) passed as well; the
Baseband-DFE retrain that repairs one lane returned to ACTIVE in 3,026 cycles.

For the split of the state machine into its five units and the partner reset rule (the tree of this
chapter; ``eqy``, Verilator 5.052, assertions on, random initial values; a loaded machine):
``eqy`` with the single-module state machine of the previous tree as gold and the five units as
gate, registers matched by name, proved all 170 partitions equivalent in both shipped
configurations. ``make lint`` passed (55 checks). With the RF-control two-die build of this tree:
``die_reset`` seeds 1, 2 and 3 passed with the partner's interrupt 159, 158 and 163 cycles after
the reset release (bound 300; the previous tree, same seeds 1 and 2: ``LINK_DOWN`` polled about
6,080 cycles after the reset was asserted, 200 cycles before its release);
``train_sb_stale_rfctl``, ``train_sb_delay_rfctl``, ``train_late_reset_rfctl``, ``pm_l1`` and
``pm_l2`` passed with seeds 1 and 2; ``bringup_rfctl``, ``train_pll_slow_rfctl``,
``train_pll_timeout_rfctl``, ``train_half_degrade_rfctl``, ``train_clock_lane_rfctl``,
``train_valid_lane_rfctl``, ``train_track_lane_rfctl``, ``regs_top`` and ``regs_sw`` with seed 1;
the unit tests ``ltsm_bringup``, ``ltsm_early_msg``, ``ltsm_timeout``, ``regs_apb`` (seeds 1 to
3) and ``regs_apb_rfctl`` passed. With the Baseband-DFE two-die build: ``die_reset_bbdfe`` seeds 1
and 2 passed with the partner's interrupt 163 and 163 cycles after the release, and
``bringup_bbdfe`` seed 1 passed. Not run on this tree, because their builds or their turn did not
come on the loaded machine before this chapter was written: the other Baseband-DFE tests
(``train_repair_bbdfe``, ``train_reversal_bbdfe``, ``train_speed_degrade_bbdfe``,
``train_retrain_repair_bbdfe``), ``bringup_m4x16`` (its C++ compile passed the runner's 1,800 s
limit) and the mixed pair (``train_mixed``, ``train_mixed_degrade``).
The mutants of ``rtl/ltsm`` m23 and m25 were killed by their tests; m20 (``dnb_ltsm_results.sv``,
unchanged) was located at its recorded line but not run.
