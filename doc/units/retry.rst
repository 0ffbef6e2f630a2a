Retry engine
============

The retry engine (``rtl/retry/``, top ``dnb_retry_engine``) is the flit framing and go-back-N
retry part of the die-to-die adapter. On transmit it numbers the FDI payload beats, keeps them in
the retry buffer until the partner acknowledges them, frames them as F256 or F68 flits with the
current ack field and the CRC, sends NOP flits for acks and naks that no payload flit carries and,
with its next sequence number, in answer to a nak with nothing to replay, and replays on nak, on
replay timeout and after a retrain. On receive it checks the CRC, decodes the
header, delivers good in-order payload flits on the FDI, drops duplicates, naks flit errors and
sequence gaps, leaves NAK_SENT at a NOP that shows nothing missing, and hands the received acks to
the transmitter. Raw beats pass both ways unchanged.
The rules are those of the chapter "Die-to-die adapter" (TF1..TF7, RF1..RF3, TR1..TR14, RW1,
RW2); header layouts and CRCs are those of the chapter "Flit and message formats". The gearbox, PDS
insertion and the link state manager are the adapter's other units.

Files: ``rtl/retry/*.sv`` and the file list ``rtl/retry/retry.f`` (after ``rtl/pkg/pkg.f``,
``rtl/common/common.f`` and ``rtl/crc/crc.f``). Bound checker:
``dv/assertions/dnb_retry_engine_sva.sv``.

Structure
---------

::

   FDI lp_* --> tx_ctrl (next_seq, una, pl_trdy, replay pointer, replay timer)
            |      | wr            | rd                     ^ acks/naks (registered)
            |      v               v                        |
            |   retry buffer (dnb_ram_1p, retry_flits entries)
            |                      | rd_entry               |
            +--> tx_frame: skid register, slot choice, header, ack field, NOP
                     | flit                                 |
                     v                                      |
                 dnb_crc_gen (2 stages) --> CRC insert --> tx_flit --> gearbox
                                                            |
   gearbox --> rx_flit --> dnb_crc_chk (2 stages) --> rx: decode, sequence check, NAK_SENT,
                                                      nak timer --> FDI pl_* (2 cycles)
                                                      ack state --> tx_frame
                             escalation (replay and nak-timeout counts) --> LSM

.. list-table:: Modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``dnb_retry_engine``
     - top: effective format, instances, ``rx_all_acked``, error-report merge
   * - ``dnb_retry_tx_ctrl``
     - sequence space (``next_seq``, ``una``, ``out``), ack and nak processing, replay pointer and
       starts, replay timer, retry buffer ports, registered ``pl_trdy``
   * - ``dnb_retry_buffer``
     - the retry buffer: ``dnb_ram_1p`` of ``retry_flits`` entries and its single address port
   * - ``dnb_retry_tx_frame``
     - transmit slot choice, skid register, header and ack field, NOP flits, CRC generator, CRC
       insertion, buffer entry packing
   * - ``dnb_retry_rx``
     - CRC checker, header decode, sequence check, NORMAL/NAK_SENT, nak timer, delivery, ack
       events, Raw delivery
   * - ``dnb_retry_escalation``
     - consecutive-replay and nak-timeout counts, retrain and link-error requests
   * - ``dnb_retry_pkg``
     - payload positions and the entry and candidate widths of a configuration

Ports
-----

``dnb_retry_engine #(CFG)``; every port is in ``lclk``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``fdi``
     - \-
     - ``dnb_fdi_if.adapter``: transmit beats (``lp_valid``/``pl_trdy``) and receive delivery
       (``pl_valid``, no backpressure)
   * - ``tx_flit_valid``, ``tx_flit_ready``, ``tx_flit[2047:0]``
     - out/in/out
     - whole flits toward the gearbox (header, payload, CRC); Raw: the beat in the low bytes
   * - ``tx_flit_replay_start``
     - out
     - with ``tx_flit_valid``: this flit starts a replay (or follows a read-pointer jump), or is the
       F68 NOP that answers a nak; the F68 gearbox puts it at a multiple of the granule (TG2)
   * - ``rx_flit_valid``, ``rx_flit[2047:0]``, ``rx_flit_err``
     - in
     - whole flits from the gearbox, with the framing-error flag of their words
   * - ``rx_flit_crc_bad``
     - in
     - with ``rx_flit_valid``: the F68 flit failed the gearbox's CRC-16 check, or the F256 flit
       with FEC is uncorrectable (from the adapter's FEC decoder); 0 otherwise
   * - ``flit_fmt``
     - in
     - selected format; a format the configuration lacks, and ``FMT_NONE``, carry nothing
   * - ``fec``
     - in
     - F256 with FEC (static while the link is up): payload unit 30 sent zero and delivered zero,
       CRC over bytes 0..243 in bytes 244..247 (generator and checker ``in_fec``). The FEC parity
       is added and checked outside, in the adapter; an uncorrectable flit arrives with
       ``rx_flit_crc_bad`` set and is a flit error
   * - ``link_active``
     - in
     - flits may flow (ACTIVE); low during RETRAIN, L1, L2 and link down
   * - ``tx_hold``
     - in
     - take no new FDI beats (power-management drain); pending acks go out in NOPs at once
   * - ``link_reset``
     - in
     - link down: clears every retry state (TR14); may be held
   * - ``local_stack_id``
     - in
     - ``LINK_CFG.LOCAL_STACK_ID``: ``pl_stack_id`` of Raw beats (RW1)
   * - ``retry_empty``
     - out
     - ``out = 0``: every sent flit acknowledged
   * - ``rx_all_acked``
     - out
     - receiver NORMAL, no nak pending, no ack pending, no nak answer due (TR13)
   * - ``escalate_retrain``, ``escalate_linkerror``
     - out
     - one-cycle requests to the LSM: the first escalation without progress (RETRAIN), the
       ``ESCALATION_LIMIT``-th (LINKERROR); never together
   * - ``ack_interval``, ``nak_timeout``, ``replay_timeout``
     - in
     - ``TMR_ACK_INTERVAL``, ``TMR_NAK``, ``TMR_REPLAY`` (``dnb_reg_pkg::TIMER_W`` = 24 bits)
   * - ``replay_limit``
     - in
     - ``TMR_ESCALATION_LIMIT`` (8 bits; 0 acts as 1)
   * - ``escalation_hold``
     - in
     - the longest escalation hold after a return to ACTIVE without a good flit from the partner
       (24 bits; the adapter connects ``TMR_LSM_TIMEOUT``; 0: no limit)
   * - ``evt_*``
     - out
     - one-cycle events (below)
   * - ``err_report``
     - out
     - ``dnb_reg_pkg::err_report_t``: the lowest-code error of the cycle (below)

Ports beyond the fixed list of the unit interface: ``tx_flit_replay_start``, ``rx_flit_crc_bad``,
``escalate_linkerror``, ``escalation_hold``, ``local_stack_id`` and ``err_report``; the timer
inputs are 24 bits
wide, the width of the timer registers, instead of 16.

Transmit
--------

Slot choice and pipeline
~~~~~~~~~~~~~~~~~~~~~~~~

Each cycle ``dnb_retry_tx_frame`` picks at most one flit for the pipeline, in this order (TF7):

1. the skid register, which holds the oldest flit when it is full;
2. the replay read result of the previous cycle's buffer read;
3. the FDI beat taken this cycle (``lp_valid && pl_trdy``);
4. a NOP flit when an ack, a nak or a nak answer is due (TF5).

The flit enters CRC stage 1 when the pipeline advances (``advance = !tx_flit_valid ||
tx_flit_ready``); the header and ack field are built in that cycle, so they are final before the
CRC (TF2). A stalled pipeline holds all stages; a read result or FDI beat that arrives while it
stalls goes into the skid register. ``pl_trdy`` is a register, low while the skid register or the
read result is occupied in the next cycle, during a replay, while ``out = retry_flits``, outside
ACTIVE and under ``tx_hold`` (the last two also gate it combinationally). With these rules no new
beat ever overtakes a replayed one and the buffer read is decided from registers only; the only
combinational path from ``tx_flit_ready`` is the stall enable of the pipeline and the skid.

.. list-table:: Transmit timing (no stall)
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - t
     - FDI beat taken: buffer write of entry ``next_seq mod retry_flits`` (sequence number, stack
       ID, protocol ID, payload), ``next_seq`` increments; header and ack field built; CRC stage 1
   * - t+1
     - CRC stage 2, output register
   * - t+2
     - ``tx_flit_valid`` with the CRC inserted into the check bytes

A new beat is sent two cycles after the FDI transfer. One flit per cycle is sustained: the buffer
write runs in the same cycle as the stage-1 entry and never waits.

Header and ack field
~~~~~~~~~~~~~~~~~~~~

* F256 (TF3): every flit carries ACK of ``rx_last_good``, or NAK of it while a nak is pending.
  Command NONE is never sent.
* F68 (TF4): a payload flit carries SEQ (its explicit number) when it is the first payload flit
  after link up, after a return to ACTIVE, after a read-pointer jump or after a nak answer
  (``force_explicit``), while a nak answer is due (``answer_q``), the first flit of a replay, or
  when the previous ``seq_explicit_max - 1`` payload flits were implicit; else NAK when a nak is
  pending; else ACK when the ack is pending; else SEQ.
* NOP (TF5): type NOP, protocol and stack ID 0, payload zero. F256: sequence field ``next_seq``
  (the register ``take_seq``; no FDI beat is taken in a NOP's slot), ACK or NAK. F68: NAK when a
  nak is pending, else SEQ with ``next_seq`` when a nak answer is due, else ACK. A NOP is built only
  in a slot that no payload flit takes, when a nak is pending or a nak answer is due (at once), or
  an ack is pending and either ``ack_interval`` cycles have passed or ``tx_hold`` is high.
* Nak answer (TR5): ``dnb_retry_tx_ctrl`` raises ``nak_answer`` in the cycle it applies a valid nak
  that leaves ``out = 0``; ``dnb_retry_tx_frame`` holds it in ``answer_q`` until a flit with the
  number enters CRC stage 1 (F256: any flit; F68: command SEQ), and drops it when ``link_active``
  falls. In F68 the answer NOP carries the first-flag (``tx_flit_replay_start``), so that the
  gearbox starts it at a multiple of the granule, where the partner's receiver in RESYNC tests for
  it. ``answer_q`` is a register: the ack path (8-bit subtract and compare in ``tx_ctrl``)
  ends there and does not reach the header multiplexers. Nak decided in cycle t: ``nak_answer`` in
  t+1, ``answer_q`` in t+2, the NOP enters CRC stage 1 in t+2 and leaves at ``tx_flit_valid`` in
  t+4.
* An ack is pending while ``rx_last_good`` differs from the last value sent, and after the
  receiver saw a duplicate or the link returned to ACTIVE (the partner may have missed the ack).
  A nak leaves in exactly one flit; the receiver asks again through its nak timer.

Replay
~~~~~~

``dnb_retry_tx_ctrl`` applies each received ack or nak in the cycle it arrives from the receiver
(one cycle after the flit's decision). A value ``a`` is valid when ``(a - (una - 1)) mod 256 <=
out`` (TR3); an invalid one is ignored and reported. ACK moves ``una`` to ``a + 1``; NAK does the
same and then, with ``out > 0``, starts a replay from ``una`` (TR5). The replay pointer then reads
one entry per cycle while the framer has room; reads stop at ``next_seq``. Replay state:

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Event
     - Action
     - Counted
   * - valid nak, ``out > 0``
     - pointer to ``una``, first-flag set; a running replay is abandoned
     - ``evt_replay``, escalation
   * - replay timer (``replay_timeout`` without progress, ``out > 0``)
     - pointer to ``una``, first-flag set, ``ERR_REPLAY_TIMEOUT``
     - ``evt_replay``, escalation
   * - return to ACTIVE with ``out > 0`` (TR12)
     - pointer to ``una``, first-flag set
     - not counted
   * - ack moves ``una`` past the pointer (TR4)
     - pointer to ``una`` (first-flag set, so F68 numbering restarts); ends if ``una = next_seq``
     - not counted
   * - last read issued
     - replay ends; new beats once the read results have entered the pipeline
     - \-

A repositioned pointer takes effect at once; the framer drops its skid register and read result of
the old order one cycle later (the flush is registered so that the ack path does not reach the
flit datapath). A flit that enters the pipeline in that cycle is older than the new order and the
receiver drops it as a duplicate or gap, or takes it in order; in F68 it is numbered consistently,
because the next flit of the new order carries an explicit number. No buffer read is issued in the
repositioning cycle and the first read follows one cycle later.

.. list-table:: Nak to replay (Baseband-DFE, no stall)
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - t
     - receiver decides the flit carrying the nak
   * - t+1
     - the transmitter applies it: ``una`` moves, replay start
   * - t+2
     - first buffer read
   * - t+3
     - read result enters CRC stage 1 (header with the current ack field)
   * - t+5
     - ``tx_flit_valid`` of the first replayed flit; then one flit per cycle

Replay start latency. The latency section of the chapter "Die-to-die adapter" budgets 2 cycles from
the nak decision to the first replayed flit; the engine takes 5 (table above), measured by the bound
checker's LATENCY line "nak decision to first replayed flit": 5 cycles in every replay without a
stall, more when the gearbox stalls (unit test ``retry/f256_lossy`` seed 1: minimum 5, maximum 7,
mean 5.1 over 54 replays; RF-control pair in F68, seed 1: ``err_directed_f68``,
``err_escalate_f68``, ``err_linkerror_f68`` 5 in every replay, ``err_random_f68`` 5 to 9, mean 6.1
and 7.1 for the two dies). A replay restarted by a nak during a replay can show less
(``err_ack_f68``: minimum 2), because the checker then takes the first flit of the abandoned replay,
still in the pipeline, for the new one. Two cycles cannot hold the work: the transmit pipeline alone
takes 2 cycles from a flit entering CRC stage 1 to ``tx_flit_valid`` (the same 2 cycles as a new FDI
beat), so the read would have to be issued, and its result framed, in the cycle of the decision,
which puts the receiver's decision, the ack window arithmetic, the RAM address and the 128-input CRC
trees in one 2 ns cycle. The engine keeps the 5 cycles because the cost of the 3 cycles above the
budget is bounded far below the target: each cycle of replay-start latency wastes at most one flit
slot of the link per corrupted flit (the flit sent in that cycle is dropped by the receiver in
NAK_SENT and sent again), so 3 cycles at one corrupted flit in 10,000 are at most 3 slots in 10,000,
0.03 % of the link even when it is saturated, one hundredth of the 3 % target. ``err_cost_f256``
measures the whole cost of one corrupted flit in 10,000 (detection, nak round trip, these 5 cycles
and the replay) on 4 KB writes both ways against the clean rate of the same run and fails above 3 %;
it has not been run with this version of the engine (no Baseband-DFE two-die build was available),
so the bound above is the argument and no throughput figure is claimed here.

The replay timer counts while ``out > 0`` and ``link_active``; it restarts at every progress and
every replay start and stops at ``out = 0`` (TR7). When ``link_active`` falls (retrain, PM, link
down), the F256 and F68 flits in the pipeline, the skid register and the read result are dropped
(they stay in the buffer) and the replay stops; the return to ACTIVE replays from ``una``. Raw
beats stay in the pipeline across a retrain.

Receive
-------

``rx_flit`` enters ``dnb_crc_chk``; ``rx_flit_err`` and ``rx_flit_crc_bad`` travel as its tag. The
checker computes the CRC-32C of F256 flits only (``CHECK_FORMATS`` without F68): the receive F68
gearbox has already checked every F68 flit it delivers, since it needs the result to find the flit
boundaries, and its result is ``rx_flit_crc_bad``. One CRC-16 check per flit is thereby saved; the
two pipeline stages stay, so the latency is the same in every format. In the cycle the check
result leaves stage 2 the receiver decodes the header and decides combinationally from the stage-2
registers and its state:

* flit error (RF1): CRC mismatch, framing error, reserved flit type, F68 reserved command;
* good flit: its ACK or NAK goes to the transmitter (registered), whatever its type, the receiver
  state (NAK_SENT included) and whether its payload is taken; PDS and NOP are consumed; an F256 ack
  command 3 counts as none and is reported;
* good numbered NOP (F256 every NOP, F68 command SEQ) while NAK_SENT: its number ``n`` equal to
  ``rx_expected`` ends NAK_SENT (``in_sync``); any other number changes nothing; while NORMAL the
  number is not checked, and it never touches the F68 implicit numbering;
* good payload flit: number ``s`` (F256 header, F68 SEQ field, else the last good payload number
  plus 1; unknown in F68 after link up, return to ACTIVE and any flit error, until the next SEQ
  flit). With ``d = (s - rx_expected) mod 256``: ``d = 0`` accept and deliver (``pl_valid`` in
  this cycle), ``1 <= d <= 127`` gap, ``d >= 128`` duplicate (dropped, ack made pending again).

.. list-table:: Receiver state (NORMAL / NAK_SENT)
   :header-rows: 1
   :widths: 26 40 34

   * - State and event
     - Action
     - Next
   * - NORMAL, flit error or gap
     - nak of ``rx_last_good`` pending; nak timer from 0; gap reported (``ERR_SEQ_GAP``)
     - NAK_SENT
   * - NAK_SENT, flit error or gap
     - dropped, no nak
     - NAK_SENT
   * - any, accept
     - deliver, ``rx_expected`` + 1, a nak not yet sent is dropped
     - NORMAL
   * - NAK_SENT, good NOP numbered ``rx_expected``
     - timer stops, a nak not yet sent is dropped, ``rx_progress``
     - NORMAL
   * - NAK_SENT, nak timer reaches ``nak_timeout``
     - nak pending again, timer from 0, ``ERR_NAK_TIMEOUT``, escalation count
     - NAK_SENT
   * - NAK_SENT, return to ACTIVE
     - nak pending dropped, timer stops
     - NORMAL

Delivery (RF3): ``pl_data`` is the payload moved to unit 0 (F256 units 0..30, unit 31 zero; F68
units 0..7), ``pl_proto_id`` and ``pl_stack_id`` from the header. Raw (RW1): every beat is
delivered, ``pl_proto_id = 0``, ``pl_stack_id = local_stack_id``; a framing error is only counted.
Nothing is processed while ``link_active`` is low.

Latency: ``rx_flit_valid`` in cycle t, ``pl_valid`` in t+2 (two CRC stages; the decision is about
15 gate levels after the stage-2 registers, so ``pl_valid`` reaches the unpacker early in the
cycle, not from a register).

Escalation
----------

``dnb_retry_escalation`` keeps two counts of consecutive recovery attempts: replay starts by nak or
timer, cleared by ack progress; and nak-timer expiries, cleared by an accept or a return to ACTIVE.
A count that reaches ``replay_limit`` (0 acts as 1) returns to 0 and raises an escalation of its
cause (``ERR_ESCALATION``, ``evt_escalation``): ``escalate_retrain``, or ``escalate_linkerror`` when
it is the ``dnb_pkg::ESCALATION_LIMIT``-th escalation of that cause since its last progress (TR7).
The two causes are counted apart so that a working direction cannot hide a failing one: a die
whose transmitted flits are never acknowledged escalates even while it receives well.

Escalation hold (TR7): a register ``hold_q`` is set while ``link_active`` is low (and by reset and
``link_reset``) and cleared by the first good flit of the receiver (``evt_flit_rx``, a flit with a
good CRC and legal type, registered by ``dnb_retry_rx``) or when a saturating 24-bit counter of the
cycles with ``link_active`` high under hold reaches ``escalation_hold`` (registered compare; 0
never). While it is set, neither cause's attempts count, except in the cycle of the good flit's
``evt_flit_rx`` itself (so that a nak carried by that flit counts); the counts and the escalation
counts reached before are kept. One 24-bit counter, a compare and a flag:
the die that returns to ACTIVE before its partner (a slow sideband delays the partner's LINKINIT
by a message transit) replays into a partner that cannot receive yet, and these replays would
otherwise reach the limit and escalate a commanded retrain to a second retrain and LINKERROR.

Events and error reports
------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Event
     - One cycle per
   * - ``evt_flit_tx``
     - flit handed to the gearbox (payload, replayed, NOP; Raw beat); PDS flits are the gearbox's
   * - ``evt_flit_rx``
     - flit received with a good CRC and legal header, every type, duplicates included; Raw beat
   * - ``evt_crc_error``
     - flit error of RF1 (CRC, framing, reserved type or F68 command)
   * - ``evt_frame_error``, ``evt_unsupported_flit_type``
     - the framing part and the reserved-header part of those
   * - ``evt_seq_error``
     - sequence gap while NORMAL
   * - ``evt_nak_tx``, ``evt_nak_rx``
     - nak built into a flit (repeats included); valid nak received
   * - ``evt_replay``
     - replay started or restarted by nak or replay timer
   * - ``evt_escalation``
     - escalation (retrain or link error)

Error reports, lowest code first when several coincide: ``ERR_CRC`` (context: expected sequence
number), ``ERR_HDR_RSVD`` (header bits 15:0), ``ERR_SEQ_GAP`` (received, expected),
``ERR_ACK_INVALID`` (named, oldest outstanding), ``ERR_REPLAY_TIMEOUT`` (oldest unacknowledged),
``ERR_ESCALATION`` (the limit reached), ``ERR_NAK_TIMEOUT`` (naked number). The errors of the cycle
not reported (a flit error, a reserved ack command of a good flit, a gap, a nak timeout in
``dnb_retry_rx``; an invalid ack and a replay timeout in ``dnb_retry_tx_ctrl``; the reports of the
three parts in ``dnb_retry_engine``) count in the reported one's ``more`` (further errors of the
first-error capture). All events and reports are registered: one cycle after the cause.

Timing argument
---------------

At the ASAP7 slow corner (2.0 ns; an 8-bit add or compare is about 0.4 ns):

* Transmit stage 1: candidate multiplexer (skid, read result, FDI; selects from registers),
  NOP masking, format multiplexer (quasi-static select), 128-input XOR tree. The NOP decision uses
  an 8-bit compare and a registered ack-interval flag; the F68 command uses a 4-bit compare. About
  20 gate levels including the fan-out of the NOP select over the payload.
* Ack processing (``tx_ctrl``): from the registered ack event an 8-bit subtract, compare, mux,
  subtract and compare into ``pl_trdy`` and the state registers, about 22 levels; it does not reach
  the flit datapath (the framer flush is registered).
* Receive decision: 8-bit increment, subtract and zero test after the stage-2 registers, about 15
  levels, into the state registers and ``pl_valid``.
* CRC stages: see the chapter on the CRC unit; at most 9 levels of logic per stage.
* The retry buffer read data comes from the RAM wrapper's capture register (``RDATA_HOLD``).
* The longest fan-out: ``advance`` from ``tx_flit_ready`` to about 6,800 pipeline and skid flops
  in Baseband-DFE, through a buffer tree; ``tx_flit_ready`` should be a register output of the
  gearbox.

No loop searches the RAM, no wide multiplexer or XOR tree spans two stages, and there is no divide
or modulo on signals (indices are the low bits of sequence numbers).

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 36 32 32

   * - Storage
     - Baseband-DFE
     - RF-control
   * - retry buffer entry (sequence, IDs, payload)
     - 11 + 1,984 bits x 64
     - 11 + 512 bits x 16
   * - skid register
     - 2,060 bits
     - 524 bits
   * - CRC pipelines (generator and checker, each; the checker without CRC-16 partials)
     - about 4,700 flops
     - about 1,200 flops
   * - control (counters, timers, reports)
     - about 320 flops
     - about 320 flops

The retry buffer in RF-control (8,368 bits) and Baseband-DFE (127,680 bits) is above the flop
limit of the RAM wrapper and maps to SRAM macros in synthesis.

Deviations from the specification and open points
-------------------------------------------------

* NAK_SENT ends at a return to ACTIVE (TR11 keeps the receiver state). At that point the partner
  replays every flit it has outstanding (TR12), which covers every flit the receiver can still
  miss, and a nak answer due at the partner was dropped when its link stopped. A flit error on an
  idle link is ended by the nak answer of TR5 and the numbered NOP of TR9 within one nak round
  trip; this rule only shortens the wait after a retrain.
* A duplicate and a return to ACTIVE make the ack pending again. TF5 defines the pending ack only
  by a changed value; without this, an ack lost while the receiver has nothing more to send is
  never repeated and the partner's replay timer escalates to link error.
* Escalation is counted per cause (replays cleared by ack progress; nak timeouts cleared by an
  accept or a return to ACTIVE), so receiver escalations request retrains only.
* The replay at a return to ACTIVE is not counted in ``evt_replay`` (``CNT_REPLAY`` counts replays
  by nak or replay timer).
* The first replayed flit leaves 5 cycles after the nak is decided (the chapter's latency section
  states 2); see "Replay start latency" above for the measurement and why it is kept.
* The F68 first-flag (``tx_flit_replay_start``) is also set on the flit after a read-pointer jump;
  the extra PDS alignment it causes is harmless.

Known weaknesses
----------------

* ``pl_valid`` and ``pl_data`` are combinational from the receiver's stage-2 registers (needed for
  the 2-cycle receive latency); the unpacker must not add deep logic on them.
* ``advance`` fans out from ``tx_flit_ready`` to every transmit pipeline flop.
* The skid register and the RAM capture register add about 4,000 flops in Baseband-DFE.
* ``tx_flit_valid`` falls without a transfer when ``link_active`` falls (F256, F68); the gearbox is
  expected to flush at the same time.
* A replay timer or nak timer shorter than the round trip restarts replays needlessly; the
  registers' reset values are far above it.
* A retrain in Raw loses the beats on the wire (RW2); beats still in the engine are kept.

Verification
------------

The unit is linted and elaborated as part of both shipped configurations (``make lint``, ``make
elab``) with its bound checker ``dnb_retry_engine_sva``. Its unit test, written from the
specification, is in ``dv/tests/retry/`` (test plan, "Retry engine"); the top-level tests run it
inside the adapter.

``make formal`` proves the retry buffer's pointer logic in ``dnb_retry_tx_ctrl`` with SymbiYosys
(``dv/formal/dnb_retry_tx_ctrl.sby``, RF-control and Baseband-DFE), with every input free but the
flit format, which is fixed between link resets: at most ``retry_flits`` flits outstanding, a
write only with a free entry and to entry ``next_seq`` mod ``retry_flits``, never a write and a
read in one cycle, reads only of outstanding entries, ``retry_empty`` exact, and no write to an
entry that holds an unacknowledged flit (chapter "Build and check flow", section "Formal
proofs"). The bound checker asserts the same properties in every simulation, the last one per
entry (``a_no_overwrite_entry``).
