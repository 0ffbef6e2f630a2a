Die-to-die adapter and link state manager
=========================================

The adapter unit (``rtl/lsm/``, top ``dnb_adapter``) is the die-to-die adapter between the FDI of
the protocol layer and the RDI of the logical PHY. ``dnb_adapter`` is a wrapper that holds the
retry engine (``dnb_retry_engine``, its own chapter "Retry engine"), the transmit and receive
gearboxes between whole flits and RDI words (with the 68-byte gearbox of the F68 format) and the
adapter link state manager (LSM) with its LINKMGMT sideband client, parameter exchange, timers and
the link status bundle. It implements the chapter "Die-to-die adapter", sections "68-byte
gearbox" (TG1 to TG6), "Raw bypass" (the word framing of RW1), "Adapter link state manager",
"Sideband message acceptance", "Parameter exchange", "Other LINKMGMT messages", "PM entry
ordering" and "Link status bundle"; the framing, CRC and retry rules are the retry engine's.
Message codes are those of the chapter "Sideband controller".

Files: ``rtl/lsm/*.sv`` (the two LSM interfaces before the modules) and the file list
``rtl/lsm/lsm.f`` (after ``rtl/pkg/pkg.f``,
``rtl/common/common.f``, ``rtl/crc/crc.f`` and ``rtl/retry/retry.f``). Bound checker: none of its
own; the retry engine inside it has ``dv/assertions/dnb_retry_engine_sva.sv``.

Structure
---------

::

               +-------------------------- dnb_adapter ---------------------------+
   FDI lp_* -> | dnb_retry_engine --tx_flit--> dnb_gearbox_tx --------------------|-> RDI lp_*
   FDI pl_* <- | (chapter "Retry engine")       F256/Raw: word segments           |
               |      ^                         F68: dnb_gearbox_f68_tx           |
               |      +---- rx_flit, err ---- dnb_gearbox_rx <--------------------|<- RDI pl_*
               |      |                         F256/Raw: word assembly           |
               |      |                         F68: dnb_gearbox_f68_rx           |
               |      | flit_fmt, link_active,       ^ open, run, gran_code, idle |
               |      | tx_hold, link_reset;         |                            |
               |      v retry_empty, escalate_*      v                            |
               |  +-------------------- dnb_adapter_lsm ---------------------+    |
   link <----- |  | dnb_lsm_phase: phase register, transitions, timers,      |    |<- RDI state
               |  |   controls          ^ proposals (dnb_lsm_act_if)         |    |-> lp_state_req
   LINKMGMT <->|  | dnb_lsm_msg (dnb_lsm_sb) | dnb_lsm_px (dnb_lsm_param)    |    |-> lp_stall_ack
   regs <----> |  | dnb_lsm_pm | dnb_lsm_link_err   (shared: dnb_lsm_state_if) |    |
               |  +----------------------------------------------------------+    |
               +------------------------------------------------------------------+

.. list-table:: Modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``dnb_adapter``
     - top: retry engine, gearboxes, LSM; event word (``ev_adapter_t``) and error-report merge
   * - ``dnb_lsm_pkg``
     - granule arithmetic of the 68-byte gearbox, the PDS flit (constant, CRC computed at
       elaboration), ``lm_param_t`` (PX1 layout), format selection (PX2), LSM phases and their
       mapping to ``lsm_state_e``, the sideband acceptance table ``lm_accept``
   * - ``dnb_adapter_lsm``
     - the LSM, a wrapper of the units below (ports unchanged); the RDI stall acknowledge
   * - ``dnb_lsm_state_if``
     - interface: the state the units share (phase register and its one-hot decode, next phase,
       final actions, timer expiries, decoded controls, the head of the receive queue, the
       registers one unit reads from another); one modport per unit, each driving its own signals
   * - ``dnb_lsm_act_if``
     - interface: the actions one unit proposes for the cycle (``lsm_act_t``), zero outside the
       phases it owns
   * - ``dnb_lsm_phase``
     - phase register and transitions: OR of the proposals, the LINKERROR row over them, timers
       and their restarts, the resend count; retry-engine, gearbox and RDI-request controls
       decoded from the phase
   * - ``dnb_lsm_msg``
     - LINKMGMT message handling: the sideband client ``dnb_lsm_sb``, the decode of the head of
       the receive queue, the code and 64-bit data of the message sent
   * - ``dnb_lsm_px``
     - RESET.IDLE, TRAIN, PARAM, ACTIVATE and L2's ACTIVE handshake: parameter exchange with
       resends (``dnb_lsm_param``), active handshake and the implied responses; link status
       bundle, format, granule, width-conversion values, epoch, adapter status
   * - ``dnb_lsm_pm``
     - PM handshake: the PM part of ACTIVE.RUN, PM_DRAIN, PM_WAIT, PM_REMOTE, PM_ENTER (with the
       resend of a lost ``LM_PM_ACK``), aborts, L1 and L2 IDLE and WAKE; PM flags and events
   * - ``dnb_lsm_link_err``
     - link error and retrain requests: the LINKERROR row, the ACTIVE.any row, RETRAIN_STOP,
       RETRAIN, LINKERROR and LE_FLUSH; pulse requests held until a phase acts on them (the
       escalation hold), RDI RETRAIN request, ``LM_LINKERROR`` reason, error report with the
       first-error context, stale-message event
   * - ``dnb_lsm_sb``
     - LINKMGMT client: head of the receive queue with its acceptance in the current phase (acted
       on, waits, stale, flushed), stale and flush pops, one-entry transmit register
   * - ``dnb_lsm_param``
     - parameter-exchange record of the partner (formats, stack ID, FDI width, pools, RDI width
       code), local selection, check of the partner's response, granule G, own request data
   * - ``dnb_lsm_timers``
     - ``TMR_LSM_TIMEOUT`` handshake timer, ``TMR_RESEND_TIMEOUT`` resend timer, transmit idle
       counter of ``PM_IDLE_CYCLES`` (64)
   * - ``dnb_gearbox_tx``
     - transmit gearbox: F256 and Raw word segments of the retry engine's output register; F68
       through ``dnb_gearbox_f68_tx``; output selection by format
   * - ``dnb_gearbox_f68_tx``
     - granule store: F68 flits back to back, PDS flit and zero fill up to the next multiple of G
   * - ``dnb_gearbox_rx``
     - receive gearbox: F256 and Raw word assembly with the framing flag; F68 through
       ``dnb_gearbox_f68_rx``
   * - ``dnb_gearbox_f68_rx``
     - word ring sized for the receive backlog bound, one F68 cut per cycle, CRC-16 check of
       every cut (``dnb_crc_chk``), PDS realignment, RESYNC and its lag limit (TG6)

Ports
-----

``dnb_adapter #(parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE)``; every port is in
lclk.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port group
     - Signals and meaning
   * - clock and reset
     - ``clk`` (lclk), ``rst_n`` (synchronous, active low)
   * - ``dnb_fdi_if.adapter fdi``
     - FDI both directions, served by the retry engine: transmit beats ``lp_valid``/``pl_trdy``,
       receive delivery ``pl_valid`` without backpressure. The LSM also watches ``lp_valid`` (PM
       idle detection, wake on pending traffic)
   * - ``dnb_rdi_if.adapter rdi``
     - transmit words ``lp_valid``/``lp_data``/``pl_trdy`` (transmit gearbox); receive words
       ``pl_valid``/``pl_data``/``pl_frame_err`` (receive gearbox, and the LSM for the implied
       ``LM_ACTIVE_RSP``); state handshake ``lp_state_req``, ``pl_state_sts``, ``pl_stall_req``,
       ``lp_stall_ack`` (LSM). ``pl_rate``, ``pl_width`` and ``pl_modules`` are not used
   * - ``dnb_sb_msg_if.client sb_linkmgmt``
     - LINKMGMT class of the sideband controller, both directions
   * - ``dnb_link_if.lsm link``
     - link status bundle toward the protocol layer (``link_up``, ``credits_load``,
       ``partner_pools``, ``flit_fmt``, ``raw_mode``, ``epoch``, ``width_mismatch``,
       ``partner_stack_id``); input ``proto_down_req``
   * - control
     - ``link_ctrl`` (``ctrl_link_t``: ``link_en``, ``retrain_req`` and ``link_error_req``
       pulses, ``pm_req``, ``format_mask``, ``local_stack_id``); ``adapter_ctrl``
       (``ctrl_adapter_t``: ``ack_interval``, ``nak_timer``, ``replay_timer``,
       ``escalation_limit`` for the retry engine, ``lsm_timeout``); ``resend_timeout`` and
       ``resend_limit`` (the LTSM's ``TMR_RESEND_TIMEOUT`` and ``TMR_RESEND_LIMIT``)
   * - PHY status
     - ``phy_partner`` (``partner_phy_cap_t`` from the training capability exchange: the
       partner's ``axi_data_w`` for ``width_mismatch``); ``phy_attempt`` (training attempt number,
       written into every LINKMGMT header)
   * - status, events, error report
     - ``adapter_status`` (``status_adapter_t``); ``adapter_events`` (``ev_adapter_t``, one cycle
       each; ``flit_tx`` adds the gearbox's PDS flits to the retry engine's count);
       ``err_report`` (``err_report_t``: the retry engine's and the LSM's report, the lower code
       wins when both report in one cycle and the other counts in its ``more``; within the LSM
       every error of one cycle likewise, section "Error report")

The retry engine's sequence-gap, framing and unsupported-type events have no ``ev_adapter_t``
field (framing errors are counted by the logical PHY, the others go through the error report) and
end in signals named ``unused_*``; so do the F68 receive gearbox's RESYNC status and lost-word
event.

Controls between the LSM and the other blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Signal
     - Meaning (decoded from the phase register)
   * - ``flit_fmt``
     - format toward the retry engine and gearboxes: ``FMT_NONE`` while ``link_reset``, else the
       selected format (fixed at entry to RESET.ACTIVATE)
   * - ``link_active``
     - flits flow: the ACTIVE phases RUN, PM_DRAIN, PM_WAIT, PM_REMOTE; RETRAIN while the
       transmitter stops (RETRAIN_STOP); PM_ENTER until the transmitter has stopped. Its inverse
       is the transmit gearbox's ``restart`` (back to stream offset 0)
   * - ``tx_hold``
     - every phase but ACTIVE.RUN: no new FDI beat is taken (``pl_trdy`` low), pending acks go out
       in NOP flits at once
   * - ``link_reset``
     - RESET.IDLE, RESET.TRAIN, RESET.PARAM, LINKERROR and its flush phase: every retry state is
       cleared (TR14)
   * - ``tx_open``
     - the ACTIVE phases RUN, PM_DRAIN, PM_WAIT, PM_REMOTE: the transmit gearbox may start a new
       flit; when it drops, a started flit is finished and an F68 stream is closed with PDS and
       zero fill, then ``tx_idle`` reports the stop at a flit boundary
   * - ``rx_run``
     - the receive gearbox counts stream bytes: RESET.ACTIVATE, the ACTIVE phases, PM_ENTER,
       RETRAIN_STOP and L2's active handshake; in RETRAIN while ``pl_state_sts`` is RETRAIN, or is
       ACTIVE after the PHY has left ACTIVE; in L1.WAKE and L2.WAKE while ``pl_state_sts`` is
       RETRAIN or ACTIVE; otherwise low (partial flit dropped, offset 0)
   * - ``gran_code``
     - ``log2(G / 32)``, G = the larger of the two RDI widths (TG1), fixed at entry to
       RESET.ACTIVATE

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Path
     - lclk cycles
   * - FDI transmit accept to RDI ``lp_valid``, F256 (Baseband-DFE)
     - 2 (the retry engine's two CRC stages; the gearbox presents its output register)
   * - RDI ``pl_valid`` to FDI ``pl_valid``, F256 (Baseband-DFE)
     - 2 (the retry engine's CRC check; the 256-byte word is the flit, no gearbox cycle)
   * - FDI transmit accept to RDI ``lp_valid``, F68
     - 3 when the flit completes a word: the retry engine's 2 plus the granule store
   * - RDI ``pl_valid`` to FDI ``pl_valid``, F68
     - 6 for the first flit of a word: ring write, cut register, the gearbox's two CRC-16 check
       stages (4), then the retry engine's check (2)
   * - Raw on an RDI narrower than the FDI (RF-control, 64-byte beats on 32-byte words)
     - the two words of a beat follow each other; no register is added in either direction
   * - LSM decision
     - a transition decided in cycle t is in the phase register in t+1; every control above is
       decoded from that register; ``lp_stall_ack``, ``credits_load``, events and the error
       report are registered once more
   * - LINKMGMT transmit
     - a message decided in cycle t is offered on ``sb_linkmgmt.tx_valid`` in t+1 and held until
       ``tx_ready``; no other message is decided while it waits

Link state manager
------------------

Units
~~~~~

Each phase has one owner among the units ``dnb_lsm_px`` (RESET phases and L2's ACTIVE
handshake), ``dnb_lsm_pm`` (the PM part of the ACTIVE phases, PM_ENTER, L1, L2 IDLE and WAKE)
and ``dnb_lsm_link_err`` (the ACTIVE.any row in the ACTIVE phases, RETRAIN_STOP, RETRAIN,
LINKERROR, LE_FLUSH). In each cycle every unit proposes the actions of the phase it owns as an
``lsm_act_t`` (next phase, pop of the receive head, message sent by small codes of message and
data, error report by code and context kind, and the one-cycle actions other units read:
resend, PM entry, exit and abort, retrain requests acted on, late ``LM_ACTIVE_RSP`` arrived) and
zero otherwise; in the ACTIVE phases the PM unit proposes nothing while the link-error unit's
``retrain_go`` holds, except the report of a PM handshake timeout of that cycle (its fields are
zero in the link-error unit's proposal). ``dnb_lsm_phase`` ORs the three proposals (the phase is
one-hot, so at most one is non-zero but for that report),
applies the LINKERROR row over them (LINKERROR, pop of a received ``LM_LINKERROR``, no message,
no PM entry or exit event, the row's own link-down report) and publishes the result as the final
actions in ``dnb_lsm_state_if``, and the proposals before the row beside them; the units' flags
read the final actions where the LINKERROR row overrides them, and their own proposal
elsewhere. ``dnb_lsm_msg`` turns the final message code and data code into the 64-bit message;
``dnb_lsm_link_err`` turns the error codes and context kinds into the error report. Each unit's
next-state logic is a few blocks by function, its registers in one block apart.

The split from one module into these units kept the behaviour cycle for cycle: the LSM before
the split and after it (both shipped configurations, through a wrapper that brings the
interfaces out as ports) were proved equivalent with Yosys (``equiv_make``, ``equiv_simple -seq
5``, ``equiv_induct -seq 5``, register names of the units mapped to those of the single module).

Phases
~~~~~~

The phase register (``lsm_phase_e``, 5 bits) holds the phases of the specification's state table
plus three internal ones; ``phase_state`` maps each to ``lsm_state_e`` for the status and the
first-error context. ``link_up`` is 1 in the ACTIVE, L1, L2 and RETRAIN phases.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 60

   * - Phase
     - State
     - ``lp_state_req``
     - Meaning
   * - ``PH_IDLE``
     - RESET
     - NOP
     - link down, ``LINK_EN`` = 0 or ``proto_down_req`` high
   * - ``PH_TRAIN``
     - RESET
     - ACTIVE
     - waits for ``pl_state_sts`` = ACTIVE (the LTSM trains)
   * - ``PH_PARAM``
     - RESET
     - ACTIVE
     - parameter exchange (``LM_PARAM_REQ``/``LM_PARAM_RSP``)
   * - ``PH_ACTIVATE``
     - RESET
     - ACTIVE
     - active handshake (``LM_ACTIVE_REQ``/``LM_ACTIVE_RSP``)
   * - ``PH_RUN``
     - ACTIVE
     - NOP
     - flits flow
   * - ``PH_PM_DRAIN``
     - ACTIVE
     - NOP
     - PM request: no new flits, wait for an empty retry buffer and a fully acknowledged receiver
   * - ``PH_PM_WAIT``
     - ACTIVE
     - NOP
     - waiting for the partner's answer (``LM_PM_ACK`` or ``LM_PM_NAK``): the initiator after its
       ``LM_PM_REQ``, the responder after its ``LM_PM_ACK``; flags ``pm_ack_sent_q`` and
       ``pm_nak_sent_q`` hold this die's own answer
   * - ``PH_PM_REMOTE``
     - ACTIVE
     - NOP
     - partner's ``LM_PM_REQ`` taken, draining before ``LM_PM_ACK``
   * - ``PH_PM_ENTER``
     - ACTIVE
     - L1 or L2
     - internal: after the PM handshake, until the PHY reports L1 or L2
   * - ``PH_RETRAIN_STOP``
     - RETRAIN
     - RETRAIN or NOP
     - internal: the transmitter stops at a flit boundary
   * - ``PH_RETRAIN``
     - RETRAIN
     - RETRAIN or NOP
     - the PHY retrains; RETRAIN is requested until the PHY has left ACTIVE, only when this die
       asked (escalation, ``LINK_CMD.RETRAIN``, received ``LM_RETRAIN_REQ``)
   * - ``PH_L1_IDLE``, ``PH_L2_IDLE``
     - L1, L2
     - NOP
     - mainband in a power state
   * - ``PH_L1_WAKE``, ``PH_L2_WAKE``
     - L1, L2
     - ACTIVE
     - exit in progress
   * - ``PH_L2_ACTIVATE``
     - L2
     - NOP
     - L2 exit: active handshake after full training, no parameter exchange
   * - ``PH_LINKERROR``
     - LINKERROR
     - LINKERROR
     - link down after an error; ``LM_LINKERROR`` sent unless received
   * - ``PH_LE_FLUSH``
     - LINKERROR
     - NOP
     - internal: the LINKMGMT receive queue is emptied, then RESET.IDLE

Transitions
~~~~~~~~~~~

Conditions are evaluated in the order given; the LINKERROR conditions override every phase's own
transition.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - From
     - Condition
     - To, action
   * - every phase but IDLE, LINKERROR, LE_FLUSH
     - ``pl_state_sts`` = LINKERROR; ``pl_state_sts`` = RESET outside TRAIN and L2_WAKE;
       ``LINK_CMD.LINK_ERROR`` (``ERR_SW_LINKERROR``); ``LM_LINKERROR`` at the head outside TRAIN
       (``ERR_PARTNER_LINKERROR``, not sent back); the retry engine's link-error escalation
       (reason ``ERR_ESCALATION`` in the message; the retry engine reports the error);
       ``proto_down_req``; ``LINK_EN`` = 0
     - LINKERROR; ``LM_LINKERROR`` with the reason queued unless received
   * - IDLE
     - ``LINK_EN`` and not ``proto_down_req`` (an ``LM_LINKERROR`` at the head is popped)
     - TRAIN
   * - TRAIN
     - ``pl_state_sts`` = ACTIVE and the transmit register free (an ``LM_LINKERROR`` at the head is
       popped and ignored)
     - PARAM; send ``LM_PARAM_REQ``
   * - PARAM
     - no common format: the partner's response format differs from the local choice, or, while
       the two are not both answered, the partner's ``LM_PARAM_REQ`` at the head shares no format
       (popped); ``TMR_LSM_TIMEOUT``; both answered; partner's ``LM_PARAM_REQ`` (answered with the
       selection); own ``LM_PARAM_RSP``; ``LM_ACTIVE_REQ`` waiting at the head with the partner's
       request recorded (implied response); resend timer (resend, or error when exhausted)
     - LINKERROR (``ERR_NO_COMMON_FORMAT``, ``ERR_PARAM_TIMEOUT``; with no common format, a
       timeout or the end of the resends in the same cycle is reported with it), or ACTIVATE with
       ``LM_ACTIVE_REQ`` sent
   * - ACTIVATE, L2_ACTIVATE
     - timer (``ERR_PARAM_TIMEOUT``, L2: ``ERR_PM_TIMEOUT``); L2: ``LM_PARAM_REQ`` (partner lost
       its state: TRAIN); partner's request answered and own answered or a good mainband word
       received; ``LM_PARAM_REQ`` answered again; ``LM_ACTIVE_REQ`` answered; ``LM_ACTIVE_RSP``;
       resend of ``LM_ACTIVE_REQ`` (exhausted: ``ERR_PARAM_TIMEOUT`` in ACTIVATE only)
     - RUN: ``link_up`` rises, ``credits_load`` pulse, ``width_mismatch`` captured (ACTIVATE), PM
       exit event (L2_ACTIVATE)
   * - RUN, PM_DRAIN, PM_WAIT, PM_REMOTE
     - ``pl_stall_req`` or ``pl_state_sts`` = RETRAIN; retrain escalation; ``LINK_CMD.RETRAIN``;
       ``LM_RETRAIN_REQ`` at the head
     - RETRAIN_STOP; escalation and software send ``LM_RETRAIN_REQ``; all but the PHY-initiated
       case request RDI RETRAIN
   * - RUN
     - ``LINK_CTRL.PM_REQ`` is L1 or L2 and 64 cycles without FDI ``lp_valid``
     - PM_DRAIN
   * - RUN, PM_DRAIN
     - ``LM_PM_REQ`` (PM_DRAIN: agreed state L1 if either asked L1); ``LM_PM_NAK`` (popped)
     - PM_REMOTE
   * - PM_DRAIN
     - timer (``ERR_PM_TIMEOUT``, link stays up); FDI ``lp_valid`` (abort); drained (retry buffer
       empty, receiver NORMAL, no ack pending)
     - RUN; RUN; or PM_WAIT with ``LM_PM_REQ`` sent
   * - PM_WAIT
     - timer (``ERR_PM_TIMEOUT``); ``LM_PM_NAK``; ``LM_PM_ACK`` after the own answer (ACK:
       PM_ENTER, NAK: RUN); ``LM_PM_ACK`` before it (``lp_valid``: ``LM_PM_NAK`` sent, else once
       drained ``LM_PM_ACK`` sent); ``LM_PM_REQ`` before the own answer (``LM_PM_NAK`` with
       ``lp_valid``, else once drained ``LM_PM_ACK``; stay), after it (popped); ``lp_valid``
       before the own answer (``LM_PM_NAK`` sent, stay)
     - RUN; RUN; PM_ENTER or RUN; RUN or PM_ENTER with the state of the ACK; stay
   * - PM_REMOTE
     - timer (``LM_PM_NAK`` sent, ``ERR_PM_TIMEOUT``); ``LM_PM_NAK`` (answered with
       ``LM_PM_NAK``); ``lp_valid`` (``LM_PM_NAK`` sent, abort); drained
     - RUN; RUN; RUN; PM_WAIT with ``LM_PM_ACK`` sent
   * - PM_ENTER
     - ``pl_state_sts`` L1, L2, RETRAIN; timer (``ERR_PM_TIMEOUT``); resend timer expired with
       resends left, drained and the transmit register free (``LM_PM_ACK`` with ``pm_state_q``
       sent again, ``pm_resend`` event). The partner's ``LM_PM_ACK`` at the head is popped
     - L1_IDLE, L2_IDLE (PM entry event), RETRAIN; LINKERROR; stay
   * - RETRAIN_STOP
     - transmit gearbox idle
     - RETRAIN
   * - RETRAIN
     - the PHY has left ACTIVE and is ACTIVE again
     - RUN (the retry engine resumes, TR12)
   * - L1_IDLE, L2_IDLE
     - ``LM_WAKE_REQ`` (answered with ``LM_WAKE_RSP``); FDI ``lp_valid``, ``PM_REQ`` = NONE or
       ``LINK_CMD.RETRAIN`` (``LM_WAKE_REQ`` sent)
     - L1_WAKE, L2_WAKE
   * - L1_WAKE, L2_WAKE
     - timer while the own ``LM_WAKE_REQ`` is unanswered (``ERR_PM_TIMEOUT``); L2:
       ``LM_PARAM_REQ``; ``pl_state_sts`` = ACTIVE and the own wake answered; ``LM_WAKE_REQ``
       answered; ``LM_WAKE_RSP``; resend of ``LM_WAKE_REQ``
     - LINKERROR; TRAIN; L1: RUN (PM exit event), L2: L2_ACTIVATE with ``LM_ACTIVE_REQ`` sent
   * - LINKERROR
     - ``TMR_LSM_TIMEOUT`` and ``pl_state_sts`` RESET or LINKERROR (``LM_LINKERROR`` still to send
       goes out first; a received one is popped)
     - LE_FLUSH
   * - LE_FLUSH
     - receive queue empty
     - IDLE

While ``pl_state_sts`` = RETRAIN in PARAM and ACTIVATE nothing is sent (the timers run). Pulse
requests (``LINK_CMD.RETRAIN``, ``LINK_CMD.LINK_ERROR``, the retry engine's two escalations) are
held in registers until a phase acts on them; a retrain request is dropped outside the ACTIVE
phases, PM_ENTER, L1_IDLE and L2_IDLE, a link-error request in IDLE and LINKERROR.

Error report
~~~~~~~~~~~~

``dnb_lsm_link_err`` makes one ``err_report_t`` of every error of a cycle: the cause of the
LINKERROR row where it has a code (``ERR_SW_LINKERROR``, ``ERR_PARTNER_LINKERROR``; the PHY's
LINKERROR or RESET, the link-error escalation, ``proto_down_req`` and ``LINK_EN`` = 0 report
nothing here); a phase's own entry into LINKERROR (a handshake timeout, no common format), also
when the LINKERROR row replaces it in the same cycle (read from the proposals before the row); a
phase's further error of the cycle (``perr`` of ``lsm_act_t``): one that keeps the link up
(``ERR_PM_TIMEOUT`` of PM_DRAIN, PM_WAIT or PM_REMOTE, also in the cycle the ACTIVE.any row
abandons the entry; ``ERR_WIDTH_MISMATCH``), or RESET.PARAM's ``ERR_PARAM_TIMEOUT`` (the
handshake timer or the last resend expired) in the cycle in which no common format takes the
phase to LINKERROR; and a stale message. ``err_merge_low`` merges them: the report has the
lowest code and its context, and every other error adds one to ``more`` (up to three). The
report is registered (t+1). The reason of ``LM_LINKERROR``, and whether it is sent, follow the
LINKERROR row's cause when the row applies, else the phase's error that acts: in RESET.PARAM no
common format, whose row the specification's transition table lists before the timeout's, so
with both in one cycle the reason is ``ERR_NO_COMMON_FORMAT``, the ``LM_PARAM_REQ`` that shares
no format is popped, and the report captures ``ERR_PARAM_TIMEOUT`` (the lower code, context the
state and ``LM_PARAM_REQ``) with ``more`` = 1.

Sideband client
~~~~~~~~~~~~~~~

``dnb_lsm_sb`` presents the head of the LINKMGMT receive queue with ``lm_accept(phase, code,
late_rsp)``, the table of the chapter "Die-to-die adapter", section "Sideband message acceptance":
*acted on* (popped when the phase acts on it, ``act_pop``), *waits* (left at the head), *stale*
(popped at once, ``stale_msg`` event and ``ERR_SB_STALE`` with ``[7:0]`` the message's attempt,
``[15:8]`` the current attempt and ``[23:16]`` the code) or *flush* (LE_FLUSH: popped without
count). The internal phases have rows of their own: PM_ENTER lets ``LM_WAKE_REQ`` wait and acts
on ``LM_PM_ACK`` (the partner's resend, popped; so do L1_IDLE and L2_IDLE); the ACTIVE
phases RUN and PM_DRAIN act on a late ``LM_ACTIVE_RSP`` while the link came up on an implied one.
The transmit side is one register: class LINKMGMT, ``has_data`` from the code, the current
training attempt; ``can_send`` is low while it holds a message, and LE_FLUSH drops a message not
yet taken.

Parameter exchange
~~~~~~~~~~~~~~~~~~

``dnb_lsm_param`` builds the own ``LM_PARAM_REQ`` data (``lm_param_t``: offered formats
``LINK_CFG.FORMAT_MASK & cfg.formats``, stack ID, FDI width bit, the six configured pool sizes,
RDI width code). When the partner's request is answered it records formats, stack ID, FDI width,
pools and RDI width code; the selection is ``fmt_select`` (F256, F68, Raw; Raw only with equal FDI
widths); the partner's response format is recorded and compared (PX3). An answer to the partner's
request carries the own data with the selection in bits ``[2:0]``. G is the larger RDI width code
of the two (a reserved code above 512 bytes counts as 512 bytes). Entry to PARAM clears the record.
The recorded values are datapath registers without reset; the record's outputs (formats, stack ID
and pools toward the protocol layer and ``adapter_status.partner``, hence ``PARTNER_LINK``,
``PARTNER_POOLS0`` and ``PARTNER_POOLS1``) read 0 while its valid bit is 0: after reset and from the
entry to PARAM until the partner's request is recorded.

FEC (PX5): ``dnb_lsm_px`` asks for FEC (bit 3 of the own data, ``local_fec``) when
``ctrl_t.adapter.fec_req`` is set, the configuration has F256 and F256 is in the local offer;
``dnb_lsm_param`` records the partner's bit and gives ``sel_fec`` = the partner's record valid and
both bits set. ``dnb_lsm_px`` fixes ``fec`` with the format at the entry to RESET.ACTIVATE (only if
the selected format is F256) and drives it to the retry engine and the FEC units (``fec``, low
during a link reset like ``flit_fmt``), to the protocol layer (``dnb_link_if.fec``, while
``link_up``) and to the status (``status_adapter_t.fec``).

Timers
~~~~~~

``dnb_lsm_timers``: the handshake timer restarts at every phase change, the resend timer at every
resend and at entry to PARAM, ACTIVATE, L2_ACTIVATE, PM_ENTER and the WAKE phases; both are saturating
24-bit up counters whose expiry is the registered compare ``count >= value``. The resend count
restarts at every phase change; ``TMR_RESEND_LIMIT`` 0 acts as 1. The idle counter counts RUN
cycles without FDI ``lp_valid`` and saturates at 64.

Gearboxes
---------

F256 and Raw
~~~~~~~~~~~~

A flit (or Raw beat) of ``N = size / rdi_bytes`` words is sent low bytes first straight from the
retry engine's output register; ``tx_flit_ready`` is ``pl_trdy`` on its last word, and a flit
already started is finished when ``tx_open`` drops. At Baseband-DFE ``N = 1`` for F256 and Raw (the
flit is the word); at RF-control Raw has ``N = 2``. Receive assembles ``N`` words from offset 0
(the last word combinationally, the others from a part register) with the OR of the words'
``pl_frame_err``; ``rx_run`` low drops a partial flit.

68-byte transmit gearbox
~~~~~~~~~~~~~~~~~~~~~~~~

``dnb_gearbox_f68_tx`` keeps a store of ``STORE_GRANS`` 4-byte granules (2 words of 256 bytes at
Baseband-DFE, 4 words of 32 bytes at RF-control), a count of stored granules, the head word, the
tail granule and the stream position modulo the widest G. Each cycle it takes one flit (17
granules) at the tail: the flit is rotated within ``ROT_GRANS`` granules (the smallest power of 2
that holds 17, so 32) by a logarithmic rotator, repeated over the store, and written where the
granule mask, rotated over ``STORE_GRANS``, selects; it sends the head word once complete; a word
that leaves is cleared, so free granules and padding are zero.

A PDS flit is written where a flit would start but none may, when the position is not a multiple
of G: the stream has starved (no flit and no complete word) for ``PAUSE_CYCLES`` (2) cycles, the
next flit starts a replay (``tx_flit_replay_start``; the flit is held until the position is
aligned), or ``tx_open`` is low. Where G is wider than the word, the store also tracks the stream
position of the next word on the wire; when that slot is inside a block (not a multiple of G), no
flit is taken and the store would hold no complete word after this cycle's word leaves, the PDS
is written at once, without the ``PAUSE_CYCLES`` wait: ``lp_valid`` is registered, and a slot
without it inside a block would become the PHY's zero word and split the flit held in part (TG2).
A flit taken brings 17 granules, at least one 32- or 64-byte word, so only a missing flit needs
this. The PDS word is padded with zeros and followed by the whole zero
words up to the next multiple of G; the next flit starts there. ``idle`` (store empty, no zero
word pending, position aligned) is the stop at a flit boundary for the LSM. ``restart`` clears the
store and returns to offset 0. ``flit_ready`` comes from registers and the replay flag, never from
``pl_trdy``; ``lp_valid`` and ``lp_data`` come from registers through an indexed head-word
select. The
store takes one flit per cycle while the RDI takes a word per cycle with 256-byte words; with
32-byte words the RDI rate is the limit.

68-byte receive gearbox
~~~~~~~~~~~~~~~~~~~~~~~

``dnb_gearbox_f68_rx`` writes RDI words into a ring of ``RX_WORDS`` words and cuts one F68 flit
per cycle at the cut position (a granule of the stream counted from offset 0) once the flit's last
word is in. Each cut passes the cut register and a two-stage CRC-16 check (``dnb_crc_chk`` of an
F68-only configuration). The next cut is chosen without waiting for the check: 68 bytes on, at the
next multiple of G after a cut whose header says PDS, and at the next multiple of G in RESYNC, but
never more than ``SKIP_WORDS`` words before the next word to arrive (TG6: the first multiple of G
at or after that word, ``skip_pos``, computed from the write pointer register). When the check
disagrees with that choice (a flit error in step, or a good candidate in RESYNC) the younger cuts
are dropped and cutting restarts where TG3, TG4 and TG6 say: after an error, RESYNC from the first
multiple of G after the flit or from ``skip_pos``, whichever is later; after a good candidate, in
step after it. Flit errors in step are delivered with their framing flag and the CRC-16 result
(``rx_flit_crc_bad``), which the retry engine takes instead of checking F68 flits again, so that it
naks them; failed RESYNC candidates are not delivered.

Words are kept from the oldest cut in flight, so a restart always finds its bytes. A word older
than the oldest one needed (zero fill skipped by a jump) is dropped at the write. The ring holds
the backlog bound below at the configuration's word rate, for every partner, so no word finds it
full: the gearbox then does not write the word and raises ``evt_overflow``, which the bound checker
``dnb_adapter_sva_ring`` asserts never happens.

Ring sizing
^^^^^^^^^^^

Terms, for an RDI word of ``W`` bytes (``WG = W / 4`` granules): ``T`` link-clock cycles per word
at the top rate (1 at 8 GT/s, 2 at 4 GT/s, 4 at 2 GT/s); ``in(n) = ceil(n / T)``, the most words
that arrive in ``n`` cycles; ``WIN`` the words one cut touches (2 for 64 bytes and wider, 3 for
32); ``R = 4`` cycles from the issue of a cut to the issue of the cut that restarts after it (cut
register, two check stages, decision); the lag of a cut, the words that have arrived from its
first word on when it is issued. The bound, ``dnb_lsm_pkg::f68_rx_need``:

* A cut in step that waited for its last word has lag at most ``WIN``. In step with a backlog
  the cut issues every cycle and moves 68 bytes, at least one word where ``W <= 64``, while at
  most one word arrives per cycle, so the lag does not grow; where a flit is shorter than the word
  (128 and 256 bytes) the cuts follow the partner's flit positions one per cycle, the partner sends
  at most one per cycle (TG2), and the lag grows by at most the one word in progress.
* A RESYNC candidate has lag at most ``SKIP_WORDS + in(1)`` (TG6; ``skip_pos`` is taken from the
  words in the cycle before the issue).
* The first cut after a good candidate is issued ``R`` cycles after it, ``floor(68 / W)`` words
  further (a candidate lies at a multiple of G, so at a word start): lag at most ``SKIP_WORDS +
  in(1) + in(R) - floor(68 / W)``, plus one where ``W > 68`` (above), and at least ``WIN``.
* The oldest word kept is that of the oldest cut in flight, issued at most ``R`` cycles before
  the register that holds it, which lags one cycle: at a word's arrival the ring holds at most
  the largest lag plus ``in(R + 1)`` words, the arriving one included.

``SKIP_WORDS`` (``f68_rx_skip_words``) is the lag of the first candidate after a flit error of a
cut of lag ``WIN``, ``WIN + in(R - 1) - ceil(68 / W)`` (the candidate lies at least ``ceil(68 /
W)`` words after the cut's first word; the decision comes ``R - 1`` cycles after its issue), and
at least ``WIN``: an isolated error skips no candidate, only errors that follow each other before
the backlog drains do. None of the terms depends on G: a wider G only moves RESYNC candidates and
PDS jumps further, and a narrower link (a mixed pair, a degraded width) brings fewer words per
cycle. ``RX_WORDS`` (``f68_rx_ring_words``) is the smallest power of 2 that holds the bound (the
ring indices are taken modulo it):

.. list-table::
   :header-rows: 1

   * - RDI word, top rate
     - ``T``
     - ``WIN``
     - ``SKIP_WORDS``
     - Largest lag
     - Bound
     - ``RX_WORDS``
   * - 32 bytes, 4 GT/s (RF-control)
     - 2
     - 3
     - 3
     - 4
     - 7
     - 8
   * - 32 bytes, 8 GT/s (one 16-lane module, no shipped or test configuration)
     - 1
     - 3
     - 3
     - 6
     - 11
     - 16
   * - 64 bytes, 8 GT/s (m2x16)
     - 1
     - 2
     - 3
     - 7
     - 12
     - 16
   * - 128 bytes, 8 GT/s (m4x16, m1x64)
     - 1
     - 2
     - 4
     - 10
     - 15
     - 16
   * - 256 bytes, 8 GT/s (Baseband-DFE)
     - 1
     - 2
     - 4
     - 10
     - 15
     - 16

At 4 GT/s 32-byte and 64-byte words need 8 words and 128-byte and 256-byte words 16; at 2 GT/s
every width needs 8.

The unit benches ``retry/f68_rx_ring_*`` (section "Verification") measure the most words the ring
held under flit errors up to one word in five (seed 1, ``make test TESTS=f68_rx_ring``):
Baseband-DFE 5 words against the bound of 15, RF-control 5 against 7, m2x16 12 against 12, m4x16
10 against 15, 32-byte words at 8 GT/s 11 against 11. The bound is tight for 32-byte and 64-byte
words; for 128 and 256 bytes it counts a word per cycle, which F68 does not reach there (one flit
of 68 bytes per cycle, TG2), and a tighter bound from the partner's flit rate is not derived.

Cost of these depths against a ring of 8 words (flip-flops: ``RX_WORDS`` words of ``8 W`` data bits
and a framing flag; the cut reads ``WIN`` window words through an ``RX_WORDS``:1 select of ``8 W +
1`` bits each): RF-control the same (8 words, 2,056 flip-flops, 8:1 selects of 3 x 257 bits);
Baseband-DFE 32,784 flip-flops instead of 16,392 and 2 x 2,049 select bits of 16 inputs instead of
8; m4x16 and m1x64 16,400 instead of 8,200 flip-flops and 2 x 1,025 bits; m2x16 8,208 instead of
4,104 flip-flops and 2 x 513 bits. The select of 16 inputs is one 2:1 level deeper (not timed: no
synthesis was run with these depths). The lag limit adds a subtract and a granule round-up of the
8-bit write pointer and two compares of stream positions with their 2:1 selects, all from registers
and beside the cut's select and shifter.

Crossings and RAMs
------------------

None: the unit is entirely in lclk. The sideband queues are in the sideband controller; the retry
buffer (``dnb_ram_1p``) is in the retry engine. The F68 store and ring are flops (Baseband-DFE:
4,096 and 32,768 data bits; RF-control: 1,024 and 2,048 data bits).

Timing for 500 MHz
------------------

* LSM: the phase, handshake flags, pulse requests and the sideband transmit register are
  registers; the next-phase logic reads registers, the registered timer expiries, ``pl_state_sts``
  (an LTSM register), ``fdi.lp_valid`` (the packer's output register) and the head of the
  LINKMGMT receive queue (the read side of ``dnb_fifo_async``) through the acceptance table and
  code compares. Timers: one 24-bit increment each, the expiry compare registered.
* F256 and Raw transmit: ``lp_data`` is the retry engine's output register through an ``N``:1
  word select; ``tx_flit_ready`` depends on ``pl_trdy`` (the PHY's combinational ready).
* F68 transmit: the write network is a ``log2(ROT_GRANS)``-stage (5) rotator of the flit from the
  registered tail, repeated over the store, with the granule mask rotated over ``STORE_GRANS``;
  the count, head and position updates are small adders; outputs from registers.
* F68 receive: the cut reads the window words through an ``RX_WORDS``:1 select per window word
  (8 or 16 inputs, section "Ring sizing") and a granule shifter into the cut register; the CRC-16
  check is two stages; the decision at the check output is a few compares that set the registered
  cut pointer; the RESYNC lag limit (``skip_pos``) comes from the write pointer register and is
  compared beside the flit path, not after it.

No timing result for this unit is claimed here.

Area of the LSM
~~~~~~~~~~~~~~~

The synthesis review's word-level figure for the LSM, some 23,000 multiplexer bits and 6,600
compare bits, is the netlist right after Yosys ``proc``, before any optimization. Measured here with
Yosys 0.69 (``read_slang``) on ``dnb_adapter_lsm`` alone, RF-control configuration, inside a
wrapper module that brings its interfaces out as ports (so nothing is folded from the rest of the
design), for the LSM as it was before the rework and as it is now:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Before: mux bits, compare bits
     - Now: mux bits, compare bits
   * - after ``proc``
     - 24,895, 7,499
     - 8,090, 1,419
   * - after ``proc; opt -full; wreduce``
     - 941, 525
     - 789, 563
   * - generic cells after ``synth`` (whole LSM with timers, parameter record, sideband client)
     - 1,584 cells
     - 1,577 cells

Why the count after ``proc`` is so large: the transition block is one process that assigns some
forty action signals, and ``proc`` gives every ``if`` of it a multiplexer for every signal any of
its branches assigns, so the wide values assigned inside the branches (64-bit message data, two
32-bit error contexts, the 8-bit message code) were multiplied by the nesting depth, and the phase
case compared the phase code once per branch and signal. The rework: the phase is decoded once into
a one-hot vector for a parallel ``unique case`` (a phase code outside the encoding, possible only
from a random state before reset, takes the LINKERROR branch); the branches select the message
data, the error context and the message code by small codes (4, 3 and 4 bits), widened once after
the block. No feature changed: the reworked LSM, with the later change of the wake timeout undone
(row L1_WAKE, L2_WAKE above), was proved equivalent to the one before with Yosys
(``equiv_make``, ``equiv_simple -seq 5``, ``equiv_induct -seq 5``: 2,329 of 2,329 equivalence points
proven; the same check reports unproven points for a one-line change of a sent message code). The
optimizer removed almost all of those multiplexers anyway, so the mapped size hardly changes: the
LSM is about 1,600 generic cells, well under one percent of the RF-control total, and the cells of
that total are elsewhere.

Parameters and elaboration checks
---------------------------------

``CFG`` must pass ``dnb_pkg::cfg_error`` (every module checks it). The gearboxes also require
``rdi_bytes`` at most 256 and, with Raw, ``fdi_bytes >= rdi_bytes``; the F68 gearboxes require
``rdi_bytes`` of 32 to 256 bytes, a transmit store of at least two words, a receive ring
(``RX_WORDS``, a parameter whose default is ``f68_rx_ring_words(CFG)``) of a power of 2 that holds
the backlog bound ``f68_rx_need(CFG, SKIP_WORDS)`` (the message names the bound, the word and the
word rate) and a ``SKIP_WORDS`` of at least a window; and in every elaboration of the receive
gearbox ``f68_rx_ring_words`` must hold the bound for every legal RDI word (32 to 256 bytes) at
every top rate (2, 4, 8 GT/s), the only fields the bound depends on, so that the check covers every
legal configuration. Formats absent from ``CFG.formats`` are not built. Both shipped
configurations and the test configurations pass (``make lint``).

Not built in this release
-------------------------

Differences from the specification
----------------------------------

* F68 transmit pause: TG2 puts the PDS at the first flit position without a flit; the store waits
  ``PAUSE_CYCLES`` starved cycles first when the next word slot is at a multiple of G (``lp_valid``
  low there is an idle strobe, which the partner never sees), so a one-cycle gap in the flit stream
  costs no PDS and fill. Inside a block it does not wait (see "68-byte transmit gearbox").
* With 128-byte RDI words against a wider G (no shipped configuration) one flit of 17 granules is
  less than a word, so a flit stream of one flit per cycle cannot keep a word ready at every slot
  inside a block; the PHY's zero word would then split a flit. The shipped words (32 and 256
  bytes) and 64-byte words are not affected.
* ``TMR_LSM_TIMEOUT`` runs in every phase; only the phases listed above act on its expiry.

Verification
------------

Two unit benches run the LSM alone (``dv/tests/lsm/``, RF-control, ``dnb_adapter_lsm`` with an
environment that plays the partner's LINKMGMT side, the PHY's RDI state and the register block's
controls; expected values from a model of the parameter exchange, PX1 and PX2, and a model of the
error reports written from the chapter "Register map", section "First-error capture"):
``lsm_err_coincide`` presents the PHY's LINKERROR, a received ``LM_LINKERROR``,
``LINK_CMD.LINK_ERROR``, (PM_WAIT) a received ``LM_RETRAIN_REQ`` and (RESET.PARAM) a partner's
``LM_PARAM_REQ`` that shares no format and a partner's ``LM_PARAM_RSP`` that selects another
format from 2 cycles before to 2 cycles after the expiry of the handshake timer of RESET.PARAM
(also with the partner's request answered, and with the resends run out first), ACTIVE.PM_WAIT
and L1.WAKE (107 runs) and checks every report (code, ``more``, the state in the context),
whether ``LM_LINKERROR`` is sent, and with a format error its reason and that the
``LM_PARAM_REQ`` is popped in RESET.PARAM; ``lsm_phases`` runs 22 scenarios through the transition table (bring-up,
four kinds of retrain, L1 asked by this die with both exits, L2 asked by the partner with a wake
by traffic, a lost ``LM_PM_ACK`` sent again, the PM timeouts of PM_DRAIN, PM_WAIT, PM_REMOTE and
PM entry, PM aborts in PM_DRAIN and PM_WAIT, the parameter exchange's resends and timeout with
the LINKERROR hold and flush, no common format, the implied ``LM_ACTIVE_RSP`` with a late and a
stale one, a width mismatch, and LINKERROR by four causes), checking the messages sent with their
data, the state, the RDI request, ``link_up``, the epoch, the events and the reports. Not run by
them: RESET.ACTIVATE's resends, crossed PM requests, L2 asked by this die, PM_ENTER left for
RETRAIN, the partner's restart in L2 (``LM_PARAM_REQ`` in L2.WAKE), FEC negotiation and the
Baseband-DFE configuration. The LSM also runs inside every top-level test. Its bound checker
``dnb_lsm_pm_sva`` (``dv/assertions``, bound to ``dnb_lsm_pm``) asserts that ``LM_PM_REQ`` and ``LM_PM_ACK`` leave only
with the retry buffer empty and every received flit acknowledged, that the RDI state request is
L1 or L2 only with the retry buffer empty and that PM_DRAIN and PM_REMOTE hold the FDI transmit
side; per PM handshake, that the die answers once, enters PM_ENTER only with an ``LM_PM_ACK`` sent
and one received, never leaves PM_ENTER for ACTIVE.RUN (no abort after completion), sends no
``LM_PM_NAK`` after its ``LM_PM_ACK``, leaves PM_DRAIN for RUN only with ``lp_valid`` or on the
timeout, and that both dies reach the same outcome in the same order; it counts the aborts per
phase and publishes the phase per die for the tests (``dnb_adapter_sva_pkg``); it counts the cycles a PM entry waited for the drain (plusarg ``+PM_EXPECT_DRAIN_WAIT``
fails a run in which no entry waited), and covers the PM phases and their transitions (cover
properties and a covergroup of the phase crossed with the phase before). The power-management
tests between two RF-control dies (``python3 scripts/run_tests.py dv/tests/top/pm_``, seeds 1 to
3, all passed): ``pm_l1`` and ``pm_l2`` enter L1 and L2 asked by either die, leave
them by ``PM_REQ`` = 0 and by traffic from the die that asked and from its partner, with random
writes before and after that the scoreboard checks, the LSM and LTSM states, the PM interrupts and
the front-end power; ``pm_unacked`` asks for L1 while writes are unacknowledged over a 48-cycle
channel and requires the wait for the drain; ``pm_abort`` queues writes at each step of the
handshake (PM_DRAIN and PM_WAIT of the initiator, a busy responder in PM_REMOTE, and the
responder after its ``LM_PM_ACK``), for L1 and L2 asked by either die, and checks the abort, its
counter and the return of both dies to ACTIVE.RUN, or the completed entry and the wake after it.
The register-block tests (``dv/tests/top/regs_*``,
``rra_mailbox``) run L1 entries and exits beside remote register accesses, a commanded retrain
and near-end loopback. ``pm_lost_ack`` and ``pm_lost_ack_bbdfe`` drop the initiator's final
``LM_PM_ACK`` once and then twice in a row (with its first resend) and check the resends
(``CNT_PM_RESEND``), the completed entries and the absence of errors and stale messages; the PM
timeouts and dropped ``LM_PM_REQ``/``LM_WAKE_REQ`` have tests of their own (``pm_timeout``,
``pm_drain_timeout``, ``pm_wake_timeout``, ``sb_corrupt``). Not exercised by any test: dies of
different RDI widths in PM, a lost ``LM_PM_NAK``, and every resend of ``LM_PM_ACK`` lost (the
LINKERROR at ``TMR_LSM_TIMEOUT`` after the entry).

The F68 receive ring has the bound checker ``dnb_adapter_sva_ring`` (``dv/assertions``, bound to
every ``dnb_gearbox_f68_rx``): no RDI word that arrives while the stream runs finds the ring full,
and every cut reads only words in the ring; it records the ring depth, the most words held and the
words lost per die (``dnb_adapter_sva_ring_pkg``) for the tests. The unit benches
``dv/tests/retry/f68_rx_ring_*`` (one bench, ``tb_f68_rx_ring``, in five word widths and rates:
Baseband-DFE, RF-control, m2x16, m4x16 and one 16-lane module at 8 GT/s) put the transmit gearbox, a
model of the logical PHY (a word per word slot, zero words inside a block), an injector of corrupted
bytes and a receiver model with go-back-N replay around the receive gearbox, and run phases for
every G from the word to 256 bytes (128-byte words: G of one word, see "Differences from the
specification"): isolated errors, one word in 100, in 20 and in 5 corrupted, an error on the first
word after each RESYNC, and one in 100 with pauses in the flit stream. Each phase checks that the
ring never overflows, that no flit is lost in step, that every flit arrives once and in order, that
the flit errors are at most the corrupted words and that the most words held stay within the bound.
The top-level test ``err_saturated_m2x16`` runs single corrupted words at six places in a burst and
one corrupted strobe in 100 under saturated traffic on m2x16 (chapter "Test plan").
