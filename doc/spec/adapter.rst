Die-to-die adapter
==================

This chapter specifies the die-to-die adapter: flit framing on transmit and receive, the retry
protocol, the 68-byte gearbox, the Raw bypass, the adapter link state manager (LSM) with its
sideband handshakes, the link status bundle toward the protocol layer, and the adapter's counters.
Bit layouts of flit headers, the CRC definitions and the FDI and RDI signal lists are in the chapter
"Flit and message formats"; sideband message codes and packet layout in the chapter "Sideband
controller"; timer and control registers (``TMR_*``, ``LINK_*``) in the chapter "Register map"; the
logical PHY states behind the RDI in the chapter "Link training state machine".

The partitioning follows D. Das Sharma et al., "UCIe Tutorial, Protocol Part", Hot Chips 2023,
sections "Functionality Partitioning" (CRC, retry, link state management and parameter negotiation
in the adapter), "68B Flit Format (Format 2)" (pause of data stream), "State Machine Hierarchy" and
"Link Initialization flow" (parameter exchange on the sideband after mainband training), and
"Example PM Entry flow" (retry buffer empty before the adapter's PM handshake). Header layout,
sequence space, timers and state details are this block's own.

.. contents::
   :local:
   :depth: 2

Units and interfaces
--------------------

The adapter consists of the CRC unit, the retry engine, the FEC encoder and decoder (section
"FEC"; configurations with F256 only), and the adapter LSM (with the NOP and PDS insertion and the
gearbox), all in lclk.

* **FDI** (``dnb_fdi_if``, adapter modport). Transmit: the packer offers one flit payload per beat
  (``lp_valid``, ``lp_data``, ``lp_proto_id``, ``lp_stack_id``); the adapter takes it when
  ``pl_trdy`` is high. ``pl_trdy`` is low while the retry buffer is full, during a replay, while a
  NOP or PDS flit takes the transmit slot, outside ACTIVE, and while the LSM drains for power
  management. Receive: ``pl_valid`` for one cycle per good, in-order payload flit, with its
  payload and its header's protocol and stack IDs; no backpressure.
* **RDI** (``dnb_rdi_if``, adapter modport). Transmit words with ``lp_valid``/``pl_trdy``; receive
  words with ``pl_valid`` and ``pl_frame_err``; the state handshake ``lp_state_req``,
  ``pl_state_sts``, ``pl_stall_req``, ``lp_stall_ack``; the negotiated rate, width and module mask.
* **Sideband**: the LINKMGMT class of the sideband message interface (``dnb_sb_msg_if``), both
  directions.
* **Link status bundle** (``dnb_link_if``, LSM modport) toward the protocol layer.
* **Registers**: control (``ctrl_t.link``, ``ctrl_t.adapter``), status (``status_t.adapter``),
  events (``events_t.adapter``) and error reports (``err_report_t``, source ``ERR_SRC_ADAPTER``).

Transmit framing
----------------

TF1. **Payload flits.** For each FDI beat taken, the adapter builds a payload flit: flit type
PAYLOAD, protocol ID ``lp_proto_id``, stack ID ``lp_stack_id`` (the packer drives the partner's
stack ID learned in the parameter exchange), reserved bits 0, sequence number ``next_seq`` (then
``next_seq`` increments modulo 256), the ack field (TF3), the payload (F256: units 0..30 in bytes
4..251; F256 with FEC: units 0..29 in bytes 4..243, unit 30 of the beat is zero and not sent; F68:
units 0..7 in bytes 2..65) and the CRC over header and payload. Header fields and
payload, without the ack field and CRC, are written into the retry buffer entry
``next_seq mod retry_flits`` (TR2).

TF2. **CRC.** CRC-32C (F256) or CRC-16 (F68) exactly as in the chapter "Flit and message formats",
computed by a two-stage pipeline at one flit per cycle, after the ack field is final. Every
(re)transmission computes the CRC anew. With FEC the CRC covers bytes 0..243 and sits in bytes
244..247; the FEC parity follows (section "FEC").

TF3. **Ack field, F256.** Every flit sent in ACTIVE carries ack command ACK with ack sequence
``rx_last_good`` (TR9), except that the flit carrying a pending nak carries command NAK with the
naked number. Command NONE is never sent; it is accepted on receive.

TF4. **Shared field, F68.** For each payload flit the transmitter chooses the command in this order:

1. SEQ (explicit sequence number) if the flit is the first payload flit after link up or after a
   retrain, the first flit of a replay, the first payload flit after a nak answer was due (TR5),
   or if the previous ``seq_explicit_max - 1`` payload flits all carried implicit numbers (so at
   least one of every ``seq_explicit_max`` consecutive payload flits is explicit; 8 in the
   shipped configurations);
2. NAK with the naked number, if a nak is pending;
3. ACK with ``rx_last_good``, if the ack value changed since it was last sent;
4. otherwise SEQ.

TF5. **NOP flits.** A NOP flit (type NOP, protocol and stack ID 0, payload zero) is not sequenced
and not stored. It carries the transmitter's next sequence number ``next_seq``, the number its next
new payload flit will take (TR1), and an ack or nak. F256: the sequence field is ``next_seq`` and
the ack field ACK or NAK (TF3). F68: the shared field holds one of them, chosen in this order: NAK
with the naked number if a nak is pending; SEQ with ``next_seq`` if a nak answer is due (TR5); else
ACK with ``rx_last_good``. A NOP is built only in a slot that no new payload flit takes, so every
payload flit numbered below ``next_seq`` left before it. The adapter sends a NOP in a transmit slot
where no payload flit goes out (no FDI beat offered, retry buffer full, PM drain), when:

* a nak is pending (sent at the first such slot), or
* a nak answer is due (TR5; sent at the first such slot), or
* an ack is pending (TR10) and has been for ``TMR_ACK_INTERVAL`` cycles, or
* the LSM drains for power management and an ack is pending (sent at once).

A nak answer is done when a flit that carries the number enters transmission: in F256 any flit (a
payload flit carries its own number, a NOP ``next_seq``), in F68 a NOP or payload flit with command
SEQ; it is dropped when the link leaves ACTIVE (the return to ACTIVE ends NAK_SENT anyway, see the
retry engine's unit chapter). A replayed flit carries acks like a new one, so no NOP is needed
during a replay.

TF6. **PDS flits** (F68 only): see "68-byte gearbox". Type PDS, all other header bits 0, payload
zero, valid CRC; not sequenced, not stored, no ack.

TF7. **Transmit slot order.** Per transmit slot (one RDI word worth of flits, or one F68 flit
position): a pending nak NOP when no payload flit is available; otherwise a replayed flit during a
replay; otherwise a new payload flit if ``pl_trdy``; otherwise a NOP if TF5 applies; otherwise a PDS
if TG2 applies; otherwise nothing (RDI ``lp_valid`` low for an entirely idle word).

Receive framing
---------------

RF1. Each received flit (F256: one RDI word; F68: 68 bytes cut by the receive gearbox) goes through
the CRC check (two-stage pipeline), with FEC after the FEC decoder (section "FEC"). A flit is a
**flit error** when its CRC fails, when the FEC decoder flags it uncorrectable, when any RDI word
holding one of its bytes has ``pl_frame_err`` set, when its flit type is reserved (3), or, in F68,
when its command is reserved (3). Errors are reported: ``ERR_CRC`` (CRC or framing; framing also
counted by the logical PHY as ``CNT_FRAMING_ERR``), ``ERR_HDR_RSVD`` (reserved type or F68 command).
An F256 flit with reserved ack command 3 is not a flit error: its ack field is treated as NONE and
``ERR_HDR_RSVD`` is reported.

RF2. For a good flit (CRC good, no framing error, legal type), the adapter:

1. processes its ack field (ACK or NAK) in the retry transmitter (TR4, TR5), whatever the flit type
   and whether or not its payload is accepted;
2. by type: NOP is consumed after its number is checked in NAK_SENT (TR9, "Numbered NOP"); PDS
   realigns the receive gearbox (TG3); PAYLOAD goes to the sequence check (TR8).

RF3. Only payload flits accepted by the sequence check are delivered on the receive FDI, once each,
in sequence order, with their payload and header protocol and stack IDs. The protocol ID and stack
ID checks are the unpacker's (chapter "Protocol layer"): the adapter delivers and acks a good
in-order flit whatever its IDs.

FEC
---

F256 with FEC (chapter "Flit and message formats", section "F256 with FEC") is built in the
configurations with F256 (Baseband-DFE) and costs the others nothing (not built: a generate
condition on the configuration). It is in use while the link runs F256 and both dies agreed on it
in the parameter exchange (PX5); it is fixed from RESET.ACTIVATE until the link goes down.

FE1. **Transmit.** The FEC encoder follows the CRC generator: the framed flit (header with the
final ack field, 30 payload units, CRC in bytes 244..247) enters the encoder, which adds the eight
parity bytes 248..255 in two pipeline stages and feeds the transmit gearbox. The encoder stalls
with the gearbox (the flit in its output register waits for ``pl_trdy``) and, like the CRC
pipeline, drops its flits when the link stops (they are replayed, TR12).

FE2. **Receive.** The FEC decoder takes each received flit from the receive gearbox, before the
CRC check, and corrects one symbol per codeword in five pipeline stages; the gearbox's flags
travel beside the flit. A flit with an uncorrectable codeword is passed unchanged and is a flit
error (RF1): the CRC checker's result is replaced by "bad", the receiver naks it and the
partner replays it (TR9). A miscorrected flit (a double symbol error taken for a single one)
reaches the CRC check with wrong bytes and fails it. The payload delivered on the FDI has unit 30
zero.

FE3. **Retry buffer.** The retry buffer holds flits before framing and encoding (TR2). A replayed
flit is framed again with the current ack field (TF3), so its CRC and FEC parity are computed
anew; storing encoded flits would cost 256 bytes per entry instead of the payload and freeze the
ack field.

FE4. **Bypass.** While FEC is not in use both units are bypassed: no cycle is added and the F256
layout, latency and throughput are those without FEC.

FE5. **Counters.** Per received flit while ACTIVE: ``fec_corr_sym`` symbols corrected (0..4),
``fec_corr_flit`` (at least one symbol corrected), ``fec_uncorr`` (an uncorrectable codeword);
they feed ``CNT_FEC_CORR_SYM``, ``CNT_FEC_CORR_FLIT`` and ``CNT_FEC_UNCORR`` (chapter "Register
map"); the first also drives the FEC threshold interrupt. An uncorrectable flit is also counted as
a CRC error (``CNT_CRC_ERR``, RF1).

Retry protocol
--------------

Sequence space and retry buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

TR1. Sequence numbers are 8 bits, modulo 256. Only payload flits are sequenced. The transmitter
keeps ``next_seq`` (number of the next new flit) and ``una`` (oldest unacknowledged); ``out =
(next_seq - una) mod 256`` flits are outstanding, ``0 <= out <= retry_flits <= 128``. At link up
``next_seq = una = 0``.

TR2. The retry buffer is a single-port RAM (``dnb_ram_1p``) of ``retry_flits`` entries, one per
flit, each holding protocol ID, stack ID, sequence number and payload (not the ack field, not the
CRC, not the FEC parity: the buffer holds flits before framing and encoding, section "FEC"). Entry
``s mod retry_flits`` holds flit ``s`` while it is outstanding. It is written only when
a new flit is taken from the FDI and read only during a replay; the two never coincide, because new
flits are stalled during a replay. A new flit is taken only when ``out < retry_flits``, so an entry
is never overwritten while its flit is unacknowledged.

Acknowledgement and nak
~~~~~~~~~~~~~~~~~~~~~~~

TR3. Acks are cumulative: ACK ``a`` acknowledges every flit up to and including ``a``. A value ``a``
is *valid* when ``(a - (una - 1)) mod 256 <= out``: the last acknowledged number or an outstanding
one. A valid ack with ``a = una - 1`` changes nothing (repeated ack). An invalid ack or nak is
ignored and reported (``ERR_ACK_INVALID``).

TR4. On a valid ACK ``a``: ``una = a + 1``. If ``una`` advanced this is *progress*: the replay
timer restarts (or stops when ``out = 0``), the consecutive-replay count and the escalation count
return to 0. If a replay is running and its read pointer is behind the new ``una``, the pointer
jumps to ``una``; if ``una = next_seq`` the replay ends.

TR5. On a valid NAK ``n``: first as ACK ``n`` (TR4), then, if ``out > 0``, a replay starts from
``una = n + 1``; a replay already running is abandoned and restarted from that point (a nak during a
replay restarts it from the newly named number). If ``out = 0`` nothing is replayed; instead a *nak
answer* is due: the transmitter sends its next sequence number at once, in a NOP when no payload
flit goes out (TF5; F68: command SEQ, and the next payload flit carries SEQ as well, TF4), so that
the partner's receiver learns that it misses nothing (TR9). Each nak counts (``CNT_NAK_RX``).

Replay
~~~~~~

TR6. A replay retransmits flits ``una, una + 1, .., next_seq - 1`` in order from the retry buffer,
one per transmit slot, each with its stored header fields, the current ack field (F256) or shared
field (F68: the first replayed flit carries SEQ), and a new CRC. New FDI beats are not taken during
a replay (``pl_trdy`` low). In F68 the replay starts at a multiple of the gearbox granule (TG2).
Flits already read from the RAM when a replay restarts may still be sent; they are harmless (the
receiver drops them as duplicates or accepts them in order). Each replay start counts
(``CNT_REPLAY``, event ``replay``).

TR7. **Replay timer** (``TMR_REPLAY``): runs while ``out > 0``; restarts at each progress and at
each replay start; on expiry a replay of everything outstanding starts from ``una`` and
``ERR_REPLAY_TIMEOUT`` is reported. **Escalation**: each replay start (by nak or timer) increments
the consecutive-replay count; when it reaches ``TMR_ESCALATION_LIMIT`` (0 acts as 1) the count
returns to 0, the escalation count increments, ``ERR_ESCALATION`` is reported (``CNT_ESCALATION``,
interrupt ``IRQ_REPLAY_ESCALATION``) and the LSM enters RETRAIN (LSM table). When the escalation
count reaches 2, i.e. a retrain was followed by another escalation without any progress, the LSM
enters LINKERROR instead. A retrain loses no flit: after it, the replay resumes from ``una`` (TR12).

**Escalation hold.** From every return to ACTIVE (link up, the end of a retrain, an L1 or L2 exit)
until the first good flit (RF2, any type) received from the partner, no replay start and no nak
timer expiry (TR9) counts toward escalation; the replays themselves still happen. The two dies
return to ACTIVE at different times: each leaves the training when its own LTSM reaches ACTIVE,
which can be a sideband message transit (hundreds of cycles with a slow sideband) before the
partner's, and the partner receives nothing until then. Without the hold, the die that is ACTIVE
first counts its replay-timer expiries toward escalation while the partner is still in LINKINIT,
and a commanded retrain can end in a second retrain and then LINKERROR on a working link. The hold
also ends, without a good flit, ``TMR_LSM_TIMEOUT`` cycles after the return (0: never), so that a
link whose flits are lost in both directions still escalates. The counts reached before the
retrain are kept through the hold. The hold does not cover the other end of a retrain: a die
whose partner has left ACTIVE keeps replaying until it learns of the retrain (the partner's
``LM_RETRAIN_REQ`` or the LTSM's ``RETRAIN_REQ``, a sideband transit later) and may escalate in
that time; that escalation only asks for the retrain already under way (the partner pops its
``LM_RETRAIN_REQ`` in RETRAIN), and the hold keeps the return from adding a second one.

Receiver
~~~~~~~~

TR8. **Sequence check.** The receiver keeps ``rx_expected`` (next number to accept, 0 at link up),
``rx_last_good = rx_expected - 1``, and the state NORMAL or NAK_SENT. The number ``s`` of a good
payload flit is the header's sequence number (F256) or, in F68, the shared field for command SEQ,
and ``rx_last_seq + 1`` for commands ACK and NAK, where ``rx_last_seq`` is the number of the last
good payload flit received (accepted or duplicate). In F68 ``rx_last_seq`` is *unknown* after link
up, after a retrain and after any flit error (the lost flit may have been a payload flit), and known
again at the next good SEQ flit; a good payload flit with an implicit number while it is unknown is
discarded (no further error, the receiver is already in NAK_SENT or waits for the first SEQ). With
``d = (s - rx_expected) mod 256``:

* ``d = 0``: accept. Deliver on the FDI, ``rx_expected`` increments, the state becomes NORMAL (nak
  timer stops), an ack is pending.
* ``1 <= d <= 127``: sequence gap. Discard; it is a flit error for TR9 (``ERR_SEQ_GAP``).
* ``128 <= d <= 255``: duplicate (already accepted). Discard silently; count as a duplicate; an
  ack is pending again (TR10).

TR9. **Nak.** On a flit error (RF1) or a sequence gap while NORMAL: the state becomes NAK_SENT, a
nak of ``rx_last_good`` is pending (sent once, TF3/TF4/TF5; ``CNT_NAK_TX``), and the nak timer
(``TMR_NAK``) starts. While NAK_SENT, further errors send no nak; every payload flit except the one
numbered ``rx_last_good + 1`` is discarded; the acks and naks of good flits are still taken (RF2).
NAK_SENT ends at the accept of that flit (TR8) or at a numbered NOP that shows nothing missing
(below). On nak timer expiry while NAK_SENT the nak is pending again and the timer restarts;
consecutive expiries count toward escalation like replays (TR7), so a receiver whose naks are lost
also asks for a retrain.

**Numbered NOP.** A good NOP carries the partner's ``next_seq`` ``n`` (TF5: F256 every NOP, in its
sequence field; F68 a NOP with command SEQ). Every payload flit numbered below ``n`` left the
partner before the NOP, and flits arrive in order, so when the NOP arrives:

* NAK_SENT and ``n = rx_expected``: nothing is missing; the flit error hit a flit without a number
  of its own (a NOP or a PDS) or one already accepted. The receiver returns to NORMAL: the nak timer
  stops, a nak not yet sent is dropped, and the nak-timeout escalation count returns to 0, as at
  an accept.
* NAK_SENT and any other ``n`` (a gap): the partner has sent flits this receiver lacks; they are
  outstanding there and come with its replay. NAK_SENT and the nak timer are kept.
* NORMAL: the number is not checked. A NOP can leave in a slot of the partner's replay where no
  replayed flit is ready, with a number above flits still to come, and a nak there would only
  restart the replay.

The number is not a payload flit's number: in F68 it neither sets ``rx_last_seq`` nor makes it
known (TR8), since the partner's next payload flit may be a replayed one. A payload flit that
follows the answer is explicit (TF4), so a receiver that left NAK_SENT on the answer with
``rx_last_seq`` unknown discards no new flit.

**Flit error on an idle link.** The receiver naks at once (TF5). A partner with nothing
outstanding answers the nak at once with its number (TR5), and the answer ends NAK_SENT. If the
lost flit was a payload flit, the partner has it outstanding and replays it (TR5); its accept ends
NAK_SENT. Either way NAK_SENT ends one nak round trip after it began: at most 96 link-clock cycles
in both shipped configurations back to back over the 6-cycle channel. The tests
``err_nop_idle_f68`` and ``err_nop_idle_f256`` fail above it; on the RF-control pair in F68 it took
62 cycles (payload flit, replay) and 62 to 64 cycles (NOP, answer), on the Baseband-DFE pair in F256
53 and 52 cycles. A lost answer or replay is
asked for again by the nak timer, which must therefore exceed the round trip (the reset value of
``TMR_NAK`` does); ``TMR_ESCALATION_LIMIT`` consecutive losses escalate as any other. Without the
answer, a receiver whose flit error cost no payload flit would stay in NAK_SENT until the partner's
next payload flit: on an idle link its nak timer would escalate to a retrain, and a PM entry,
which needs NORMAL (TR13), would wait for it.

TR10. **Ack pending.** An ack is pending while ``rx_last_good`` differs from the last ack value
sent, and also after the receiver drops a duplicate (TR8) and after each return to ACTIVE (TR12),
until the next ack is sent. A pending ack is sent as ``rx_last_good`` in the next flit's ack field
(F256) or as soon as TF4 allows (F68), or in a NOP after ``TMR_ACK_INTERVAL`` cycles (TF5). Acks
coalesce: only the latest value is sent.

**Lost final ack.** Acks are not acknowledged, so the ack that covers the partner's last flits can
be lost (a corrupted NOP, or a flit lost in a retrain) while the receiver has nothing more to send;
by the first rule alone it would never be sent again. The partner then has flits outstanding and
replays them on its replay timer (TR7); the receiver drops the replayed flits as duplicates, which
makes the ack pending again, and the repeated ack ends the partner's replay. Without this rule the
partner's replays would escalate to a retrain and then to LINKERROR on a working link. The same
holds after a retrain: the return to ACTIVE makes the ack pending, so a partner that lost the ack
on the wire learns it without a replay.

Retrain, power management and link down
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

TR11. At entry to RETRAIN the transmitter stops at a flit boundary; flits being transmitted may be
lost on the wire. The retry buffer, ``next_seq``, ``una``, ``rx_expected``, the receiver state and
the escalation count are kept; the replay timer and nak timer are held; a partly received flit is
discarded.

TR12. At return to ACTIVE after a retrain (or an L1 exit) the transmitter replays from ``una`` when
``out > 0`` (first flit explicit in F68; this resumption does not count toward escalation), and then
continues with new flits. The receiver restarts its gearbox at offset 0 and, in F68, waits for a SEQ
flit. A die may return to ACTIVE (after a retrain, an L1 or an L2 exit) up to one sideband message
transit before its partner, or up to one ``TMR_RESEND_TIMEOUT`` when its final training response to
the partner's request was lost (the partner resends the request: chapter "Link training state
machine", H2); the escalation hold (TR7) covers either wait while ``TMR_LSM_TIMEOUT`` exceeds
``TMR_RESEND_TIMEOUT``, as at the reset and test-length values. The partner takes no flit until its
own return: the flits sent in that time are replayed. A sequence gap (``ERR_SEQ_GAP``; in F68 it
may be ``ERR_CRC``), a nak and a replay counted just after a return to ACTIVE are therefore
expected on a clean channel, and after a lost final training response also ``ERR_REPLAY_TIMEOUT``
at the die back first; no flit is lost.

TR13. Power-management entry requires ``out = 0`` (retry buffer empty), receiver state NORMAL, no
ack pending (every received flit acknowledged to the partner) and no nak answer due (every nak of
the partner answered), on both dies (LSM). A receiver in NAK_SENT on an idle link returns to NORMAL
within the bound of TR9, so the entry waits at most that long for it.

TR14. At link down (LINKERROR or RESET) all retry state is cleared: retry buffer contents discarded,
``next_seq = una = rx_expected = 0``, NORMAL, timers and counts cleared. Flits unacknowledged at
that moment are lost; the protocol layer answers the affected requests (chapter "Protocol layer",
"Link loss and epochs").

68-byte gearbox
---------------

The RDI is a byte stream: word *k* carries stream bytes ``k x rdi_bytes .. (k + 1) x rdi_bytes -
1``, counted from the first word after entry to ACTIVE (offset 0). The logical PHY preserves this
byte stream between the two dies even when their RDI widths differ (chapter "Logical PHY").

TG1. **Granule.** ``G = max(local rdi_bytes, partner rdi_bytes)`` bytes, from the parameter
exchange (32 and 256 bytes in the shipped configurations: RF-control 32, Baseband-DFE 256, a mixed
pair 256). Every RDI width is 32 x 2^k bytes, so ``G`` is a multiple of both.

TG2. **Transmit.** F68 flits are placed back to back on the byte stream. The first flit after entry
to ACTIVE (link up, retrain, L1 exit) starts at offset 0. When the transmitter has no flit (payload,
replay or NOP) for the next flit position and that position is not a multiple of ``G``, it sends one
PDS flit there and then zero bytes up to the next multiple of ``G``; the next flit starts there.
Before the first flit of a replay and before the NOP that answers a nak (TR5), if the next position
is not a multiple of ``G``, it sends a PDS flit and zero fill the same way: both go to a receiver
that had a flit error and is in RESYNC (TG4), which tests candidates only at multiples of ``G``. A stream paused at a multiple of ``G`` sends nothing (RDI
``lp_valid`` low for whole idle words). Where ``G`` is wider than the local RDI word, a block of
the logical PHY is ``G`` bytes and a word boundary without ``lp_valid`` inside it becomes a zero
word (chapter "Logical PHY", "Width gearbox and RDI ready"); the transmitter keeps ``lp_valid``
high at every word boundary inside a block, closing a pause there with the PDS and its zero fill
at once, so that a flit is never split by a zero word. On a 256-byte FDI the F68 payload occupies
units 0..7 of the beat, one flit per beat; the link then carries at most one F68 flit per cycle.

TG3. **Receive.** The receive gearbox cuts flits at consecutive 68-byte positions from offset 0.
After a good PDS flit it discards bytes up to the next multiple of ``G`` and cuts the next flit
there.

TG4. **Resynchronisation.** After any F68 flit error the receiver cannot know whether the lost flit
was a PDS, so it enters RESYNC: it discards bytes up to the next multiple of ``G`` and tests a
candidate flit there; if the candidate's CRC is good and its type legal, alignment is regained and
cutting continues from it; otherwise it skips to the next multiple of ``G`` and tests again. Because
the transmitter starts every replay and every nak answer at a multiple of ``G`` (TG2) and the
receiver, being in NAK_SENT, needs nothing before them, no payload flit is lost; only acks and naks
in skipped flits are missed: later cumulative acks cover the acks, and a nak the partner misses
while it is itself in RESYNC (both directions had a flit error at once) is covered by the
partner's replay timer, or by this receiver's nak timer. A candidate of zero fill always fails (the CRC of an
all-zero F68 flit is 0xD5B6, not 0). The probability that a misaligned candidate passes is about
2^-16 per test, and it must also carry the expected sequence number to be delivered. A candidate
that fails is not a flit error: it is not passed to the retry receiver, not naked and not counted
in ``CNT_CRC_ERR``, so one corrupted flit counts once.

TG5. F256 flits are placed on the byte stream in 256-byte slots. With ``rdi_bytes = 256`` a word is
one flit. Where ``rdi_bytes`` is smaller, one flit takes ``256 / rdi_bytes`` words. An RDI word is
never wider than the FDI beat (``rdi_bytes <= fdi_bytes``, refused at elaboration otherwise:
chapter "Parameters and configurations"). F256 needs no PDS.

TG6. **Receive backlog (F68).** The receive gearbox cuts at most one flit per cycle and checks each
cut in a pipeline, so after a restart (TG3, TG4) it works through bytes that have already arrived
while the RDI keeps delivering. In RESYNC it never tests a candidate whose first RDI word lies more
than ``K`` words before the next word to arrive: where the next multiple of ``G`` lies further
back, it goes on at the first multiple of ``G`` at most ``K`` words back. With ``W`` the local
``rdi_bytes``, ``T`` the link-clock cycles per RDI word at the top rate (1 at 8 GT/s, 2 at 4, 4
at 2), ``in(n) = ceil(n / T)`` the most words that arrive in ``n`` cycles, ``WIN`` the words one
flit can touch (2, or 3 for 32-byte words) and ``R = 4`` the cycles from a cut to the cut that
restarts after it, ``K = max(WIN, WIN + in(R - 1) - ceil(68 / W))``: the lag of the first
candidate after an isolated flit error, so that an isolated error skips no candidate. The bytes
skipped after an error arrived before the error was found, so they never hold the replay or the NOP
that answers its nak; only acks and naks in skipped flits are missed, as in TG4 (a replay that an
earlier nak asked for and that falls in skipped bytes is asked for again by the nak timer, TR9).
With this limit, at most one RDI word per cycle and the one flit per cycle of TG2, the receiver
keeps at most ``max(WIN, K + in(1) + in(R) - floor(68 / W) + (1 if W > 68)) + in(R + 1)`` words,
whatever the partner and its ``G`` (a wider ``G`` moves candidates further, a narrower link brings
fewer words): 7 for RF-control, 12 for 64-byte words at 8 GT/s, 15 for 128-byte and 256-byte
words at 8 GT/s (the derivation, and the depths built, in the chapter "Die-to-die adapter and link
state manager", section "Ring sizing"). The receiver holds that many words, so no received word is
lost and each corrupted flit is one flit error (RF1), one nak (TR9) and one replay.

Raw bypass
----------

RW1. In Raw format the adapter adds and checks nothing: no header, CRC, sequence number, ack, NOP,
PDS or retry. Transmit: each FDI beat is sent unchanged on the RDI: one word when ``fdi_bytes =
rdi_bytes``, ``fdi_bytes / rdi_bytes`` words (low bytes first) when the FDI is wider (RF-control:
two 32-byte words per 64-byte beat); the RDI is never wider. ``pl_trdy`` follows the RDI ``pl_trdy`` at beat granularity. Receive: RDI words
are regrouped into FDI beats from offset 0 after each entry to ACTIVE and delivered with
``pl_valid``, ``pl_proto_id = 0`` and ``pl_stack_id = LINK_CFG.LOCAL_STACK_ID``. Framing errors are
counted and nothing else happens. Raw is selected only between dies of equal ``fdi_bytes``
(parameter exchange).

RW2. Retrain in Raw keeps the protocol state; data on the wire during the retrain is lost without
notice. Power-management entry conditions TR13 hold trivially.

Adapter link state manager
--------------------------

States
~~~~~~

.. list-table::
   :header-rows: 1

   * - State (``lsm_state_e``)
     - Phases
     - Meaning
   * - RESET
     - IDLE, TRAIN, PARAM, ACTIVATE
     - Link down. IDLE: ``LINK_CTRL.LINK_EN = 0``. TRAIN: waits for the PHY to reach ACTIVE. PARAM:
       parameter exchange. ACTIVATE: active handshake.
   * - ACTIVE
     - RUN, PM_DRAIN, PM_WAIT, PM_REMOTE
     - Link up, flits flow (RUN). The PM phases drain the link for a PM entry.
   * - L1, L2
     - IDLE, WAKE
     - Link up, mainband in a power state. WAKE: exit in progress.
   * - RETRAIN
     - (none)
     - Link up, the logical PHY retrains; adapter and protocol state preserved.
   * - LINKERROR
     - HOLD
     - Link down after an error.

``link_up`` is 1 in ACTIVE, L1, L2 and RETRAIN, and 0 in RESET and LINKERROR. Every change from 1 to
0 increments ``epoch``.

Transition table
~~~~~~~~~~~~~~~~

Conditions are checked in the order listed; the first that holds applies. When the LINKERROR row
or the ACTIVE.any row applies in a cycle in which the phase's own error row also holds (a
``TMR_LSM_TIMEOUT`` expiry, resends exhausted, no common format), that error is still reported
with the row's (chapter "Register map", "First-error capture"); only its transition and actions
are not taken. "Send X" puts a LINKMGMT message into the sideband transmit queue; "receive X"
means X is at the head of the receive queue and expected in the current phase (it is then popped
and acted on).

.. list-table::
   :header-rows: 1
   :widths: 14 40 34 12

   * - From
     - Condition
     - Action
     - To
   * - any
     - reset (``rst_n`` low)
     - all adapter state cleared
     - RESET.IDLE
   * - any but RESET.IDLE, LINKERROR
     - ``pl_state_sts = LINKERROR``; or ``pl_state_sts = RESET`` in a phase other than RESET.TRAIN
       and L2.WAKE; or
       ``LINK_CMD.LINK_ERROR`` (``ERR_SW_LINKERROR``); or receive ``LM_LINKERROR``
       (``ERR_PARTNER_LINKERROR``); or second escalation (TR7, ``ERR_ESCALATION``); or
       protocol-layer down request (aclk reset); or ``LINK_CTRL.LINK_EN = 0``
     - send ``LM_LINKERROR`` (not when it was received); ``lp_state_req = LINKERROR``; retry state
       cleared (TR14); ``link_up = 0``
     - LINKERROR
   * - RESET.IDLE
     - ``LINK_EN = 1``
     - ``lp_state_req = ACTIVE`` (the LTSM trains)
     - RESET.TRAIN
   * - RESET.TRAIN
     - ``pl_state_sts = ACTIVE``
     - send ``LM_PARAM_REQ``; start ``TMR_LSM_TIMEOUT`` and the resend timer
     - RESET.PARAM
   * - RESET.PARAM
     - receive ``LM_PARAM_REQ``
     - record the partner's parameters; send ``LM_PARAM_RSP`` with the selected format
     - (stay)
   * - RESET.PARAM
     - receive ``LM_PARAM_RSP``
     - record; check the selected format (PX3)
     - (stay)
   * - RESET.PARAM
     - partner's REQ answered and own RSP received, format selected
     - send ``LM_ACTIVE_REQ``; restart the timers
     - RESET.ACTIVATE
   * - RESET.PARAM
     - partner's REQ answered and the partner's ``LM_ACTIVE_REQ`` waits at the head (implied
       ``LM_PARAM_RSP``)
     - as the row before: the partner sends ``LM_ACTIVE_REQ`` only after it answered this die's
       REQ, so the answer was sent; when it was dropped (sideband CRC), the resent REQ could never
       be answered because the waiting ``LM_ACTIVE_REQ`` blocks the queue ahead of the new RSP.
       The selection is this die's own (PX2), which the partner checked.
     - RESET.ACTIVATE
   * - RESET.PARAM
     - no common format, or RSP's format differs from the local choice
     - ``ERR_NO_COMMON_FORMAT``
     - LINKERROR
   * - RESET.PARAM, RESET.ACTIVATE
     - resend timer (``TMR_RESEND_TIMEOUT``) expires
     - send the phase's REQ again, at most ``TMR_RESEND_LIMIT`` times
     - (stay)
   * - RESET.PARAM, RESET.ACTIVATE
     - ``TMR_LSM_TIMEOUT`` expires, or resends exhausted
     - ``ERR_PARAM_TIMEOUT``
     - LINKERROR
   * - RESET.ACTIVATE
     - receive ``LM_PARAM_REQ`` (partner resent: its RSP was lost)
     - send ``LM_PARAM_RSP`` again
     - (stay)
   * - RESET.ACTIVATE
     - receive ``LM_ACTIVE_REQ``
     - send ``LM_ACTIVE_RSP``
     - (stay)
   * - RESET.ACTIVATE
     - partner's ACTIVE_REQ answered and own ``LM_ACTIVE_RSP`` received, or a mainband RDI word
       without framing error received (implied ``LM_ACTIVE_RSP``: the partner sends mainband words
       only in ACTIVE, which it enters only after it answered this die's REQ; a dropped RSP would
       otherwise never be resent, because ``LM_ACTIVE_REQ`` is stale in ACTIVE). A real
       ``LM_ACTIVE_RSP`` arriving later in ACTIVE.RUN is then popped without counting it stale.
     - ``link_up = 1``; ``credits_load`` pulse with the partner's pools; ``flit_fmt``, ``raw_mode``,
       ``width_mismatch`` set; ``ERR_WIDTH_MISMATCH`` reported when ``width_mismatch`` is 1 (context
       the partner's ``axi_data_w``); ``lp_state_req = NOP``; ``IRQ_LINK_UP``
     - ACTIVE.RUN
   * - ACTIVE.any
     - ``pl_stall_req`` or ``pl_state_sts = RETRAIN`` (PHY-initiated retrain), escalation (first,
       TR7), ``LINK_CMD.RETRAIN``, or receive ``LM_RETRAIN_REQ``
     - stop at a flit boundary, flush the gearbox (TG2), ``lp_stall_ack``; for escalation and
       ``LINK_CMD.RETRAIN`` send ``LM_RETRAIN_REQ`` and ``lp_state_req = RETRAIN``; for a received
       ``LM_RETRAIN_REQ`` ``lp_state_req = RETRAIN``; PM phases abandoned
     - RETRAIN
   * - ACTIVE.RUN
     - ``LINK_CTRL.PM_REQ`` is L1 or L2 and the FDI transmit side has been idle (no ``lp_valid``)
       for ``PM_IDLE_CYCLES`` (64) cycles
     - ``pl_trdy`` low for new flits; NOPs carry pending acks at once
     - ACTIVE.PM_DRAIN
   * - ACTIVE.PM_DRAIN, PM_WAIT
     - ``TMR_LSM_TIMEOUT`` expires
     - ``ERR_PM_TIMEOUT``; ``pl_trdy`` released
     - ACTIVE.RUN
   * - ACTIVE.RUN, PM_DRAIN
     - receive ``LM_PM_REQ``
     - stop new flits and drain as PM_DRAIN does; the requested state (L1 if both asked and either
       asked L1)
     - ACTIVE.PM_REMOTE
   * - ACTIVE.PM_DRAIN
     - FDI ``lp_valid`` (abort, "PM entry abort")
     - ``pm_abort`` event; ``pl_trdy`` released; nothing was sent
     - ACTIVE.RUN
   * - ACTIVE.PM_DRAIN
     - ``out = 0``, receiver NORMAL, no ack pending (TR13)
     - send ``LM_PM_REQ`` (requested state); start ``TMR_LSM_TIMEOUT``
     - ACTIVE.PM_WAIT
   * - ACTIVE.PM_WAIT
     - receive ``LM_PM_NAK``
     - ``pl_trdy`` released
     - ACTIVE.RUN
   * - ACTIVE.PM_WAIT
     - receive ``LM_PM_ACK`` after this die has answered (LM_PM_ACK or LM_PM_NAK)
     - own answer ACK: ``lp_state_req = L1`` or ``L2`` (the state in the ACK); own answer NAK:
       ``pl_trdy`` released
     - L1.IDLE / L2.IDLE when ``pl_state_sts`` matches; ACTIVE.RUN
   * - ACTIVE.PM_WAIT
     - receive ``LM_PM_ACK`` before this die has answered (the responder agreed), FDI
       ``lp_valid``
     - send ``LM_PM_NAK`` (abort); ``pm_abort`` event
     - ACTIVE.RUN
   * - ACTIVE.PM_WAIT
     - receive ``LM_PM_ACK`` before this die has answered, no ``lp_valid``, TR13 holds
     - send ``LM_PM_ACK`` (the state of the received ACK); ``lp_state_req = L1`` or ``L2``
     - L1.IDLE / L2.IDLE when ``pl_state_sts`` matches
   * - ACTIVE.PM_WAIT
     - receive ``LM_PM_REQ`` (both dies asked at once) before this die has answered
     - with ``lp_valid``: send ``LM_PM_NAK`` (abort, ``pm_abort``); else once TR13 holds again
       (flits received since the own drain acknowledged): send ``LM_PM_ACK`` with the agreed
       state (L1 if either asked L1, else L2). After this die's own ``LM_PM_NAK`` the request is
       popped unanswered: that NAK answers it
     - (stay; the partner's answer follows)
   * - ACTIVE.PM_WAIT
     - FDI ``lp_valid`` before this die has answered
     - send ``LM_PM_NAK`` (abort); ``pm_abort`` event
     - (stay; the partner's answer follows)
   * - ACTIVE.PM_REMOTE
     - ``TMR_LSM_TIMEOUT`` expires before drained
     - send ``LM_PM_NAK``; ``ERR_PM_TIMEOUT``
     - ACTIVE.RUN
   * - ACTIVE.PM_REMOTE
     - receive ``LM_PM_NAK`` (the initiator withdrew its request)
     - send ``LM_PM_NAK`` (the answer the initiator waits for)
     - ACTIVE.RUN
   * - ACTIVE.PM_REMOTE
     - FDI ``lp_valid`` (abort)
     - send ``LM_PM_NAK``; ``pm_abort`` event
     - ACTIVE.RUN
   * - ACTIVE.PM_REMOTE
     - drained (TR13)
     - send ``LM_PM_ACK`` (agreed state)
     - ACTIVE.PM_WAIT (answered ACK)
   * - ACTIVE.RUN, PM_DRAIN
     - receive ``LM_PM_NAK`` (both dies refused one entry: the second answer)
     - popped, nothing else
     - (stay)
   * - PM entry (``LM_PM_ACK`` sent and received, ``pl_state_sts`` not yet L1 or L2)
     - the resend timer (``TMR_RESEND_TIMEOUT``, started at the entry) expires and fewer than
       ``TMR_RESEND_LIMIT`` resends were made in this entry ("Lost PM acknowledge")
     - send ``LM_PM_ACK`` again (the agreed state); ``pm_resend`` event (``CNT_PM_RESEND``);
       restart the resend timer
     - (stay)
   * - PM entry
     - ``TMR_LSM_TIMEOUT`` expires (counted from the entry, the resends do not restart it)
     - ``ERR_PM_TIMEOUT``
     - LINKERROR
   * - PM entry, L1.IDLE, L2.IDLE
     - receive ``LM_PM_ACK`` (the partner sent it again: this die's own ACK had reached it)
     - popped, nothing else
     - (stay)
   * - L1.IDLE, L2.IDLE
     - FDI ``lp_valid`` (pending traffic), or ``PM_REQ = NONE`` where this die's ``PM_REQ`` asked
       for L1 or L2 (at entry or since), or ``LINK_CMD.RETRAIN``. A responder whose ``PM_REQ`` stayed
       0 does not wake on it: it waits for traffic or the partner's ``LM_WAKE_REQ``.
     - send ``LM_WAKE_REQ``; ``lp_state_req = ACTIVE``
     - WAKE of the same state
   * - L1.IDLE, L2.IDLE
     - receive ``LM_WAKE_REQ``
     - send ``LM_WAKE_RSP``; ``lp_state_req = ACTIVE``
     - WAKE of the same state
   * - L1.WAKE
     - ``pl_state_sts = ACTIVE`` (short retrain done) and, when this die sent the WAKE_REQ,
       ``LM_WAKE_RSP`` received
     - resume (TR12); ``IRQ_PM_EXIT``
     - ACTIVE.RUN
   * - L2.WAKE
     - ``pl_state_sts = ACTIVE`` (full training done) and the wake handshake complete
     - send ``LM_ACTIVE_REQ``; answer the partner's; no parameter exchange (pools, format and epoch
       are kept)
     - ACTIVE.RUN when both ACTIVE handshakes are done
   * - L2.WAKE, L2's ACTIVE handshake
     - receive ``LM_PARAM_REQ`` (the partner lost its state)
     - link down without ``LM_LINKERROR``: retry state cleared (TR14), ``link_up = 0``; the REQ
       stays at the head (early in RESET.TRAIN) and is answered in RESET.PARAM. No
       ``LM_LINKERROR`` is sent because the partner is already in RESET.PARAM, and the message
       would end the exchange it started; no error is reported (the partner's restart is not an
       error of this die).
     - RESET.TRAIN
   * - L1.WAKE, L2.WAKE
     - resend timer expires while this die's ``LM_WAKE_REQ`` is unanswered
     - send ``LM_WAKE_REQ`` again, at most ``TMR_RESEND_LIMIT`` times (a request dropped for a bad
       sideband CRC would otherwise cost a LINKERROR at ``TMR_LSM_TIMEOUT``; a duplicate is
       answered again in WAKE and ACTIVE.RUN, and a duplicate ``LM_WAKE_RSP`` is stale)
     - (stay)
   * - L1.WAKE, L2.WAKE
     - ``TMR_LSM_TIMEOUT`` expires while this die's ``LM_WAKE_REQ`` is unanswered. The timer bounds
       the wake handshake, not the training after it: the retrain of an L1 exit and the full
       mainband training of an L2 exit are bounded by the LTSM's own timers (TRAINERROR is
       ``pl_state_sts = LINKERROR``), and an L2 exit trains longer than the test-length
       ``TMR_LSM_TIMEOUT``.
     - ``ERR_PM_TIMEOUT``
     - LINKERROR
   * - RETRAIN
     - ``pl_state_sts = ACTIVE``
     - resume (TR12); ``lp_state_req = NOP``
     - ACTIVE.RUN
   * - LINKERROR.HOLD
     - ``TMR_LSM_TIMEOUT`` cycles passed and ``pl_state_sts`` is RESET or LINKERROR
     - ``lp_state_req = NOP``; LINKMGMT receive queue flushed; ``IRQ_LINK_DOWN`` was raised at
       entry
     - RESET.IDLE

While ``pl_state_sts = RETRAIN`` in RESET.PARAM or RESET.ACTIVATE the exchange pauses (no
message is sent; the timers keep running). A PHY retrain in ACTIVE.PM_* abandons the PM entry.
``TMR_*`` values are the effective ones (test-length values while ``LINK_CTRL.TEST_TIMERS`` is set).
A ``TMR_LSM_TIMEOUT`` or ``TMR_RESEND_TIMEOUT`` of 0 never expires (register map, "Timers"); the
LINKERROR hold, a minimum time and not a timeout, is then 0 cycles.

Sideband message acceptance
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A received LINKMGMT message waits at the head of its queue until the LSM is in a phase that expects
it; only then is it acted on. A message that the current phase can never expect is *stale*: it is
popped, discarded and counted (``CNT_SB_STALE``). ``LM_LINKERROR`` is expected in every state.

.. list-table::
   :header-rows: 1

   * - Phase
     - Expected (acted on)
     - Waits at the head (early)
     - Stale (discarded)
   * - RESET.IDLE, RESET.TRAIN
     - ``LM_LINKERROR`` (ignored in RESET)
     - ``LM_PARAM_REQ`` (the partner's PHY reached ACTIVE first)
     - all others
   * - RESET.PARAM
     - ``LM_PARAM_REQ``, ``LM_PARAM_RSP``
     - ``LM_ACTIVE_REQ``
     - all others
   * - RESET.ACTIVATE
     - ``LM_PARAM_REQ`` (answer again), ``LM_ACTIVE_REQ``, ``LM_ACTIVE_RSP``
     - none
     - all others, duplicate ``LM_PARAM_RSP``
   * - ACTIVE.RUN, PM_DRAIN
     - ``LM_PM_REQ``, ``LM_RETRAIN_REQ``, ``LM_WAKE_REQ`` (answered with ``LM_WAKE_RSP``: both dies
       woke at once); ``LM_ACTIVE_RSP`` while the link is up on an implied RSP and the real one
       has not arrived (popped, not counted); ``LM_PM_NAK`` (the second answer of an entry both
       dies refused: popped, not counted)
     - none
     - ``LM_PM_ACK``, ``LM_WAKE_RSP``, PARAM and other ACTIVE messages
   * - ACTIVE.PM_WAIT
     - ``LM_PM_ACK``, ``LM_PM_NAK``, ``LM_PM_REQ``, ``LM_RETRAIN_REQ``
     - none
     - all others
   * - ACTIVE.PM_REMOTE
     - ``LM_RETRAIN_REQ``, ``LM_PM_NAK`` (the initiator withdrew)
     - none
     - all others
   * - PM entry (``LM_PM_ACK`` sent and received, ``pl_state_sts`` not yet L1 or L2)
     - ``LM_PM_ACK`` (the partner's, sent again: popped, not counted)
     - ``LM_WAKE_REQ`` (the partner may leave the power state before this die has entered it)
     - all others
   * - L1.IDLE, L2.IDLE
     - ``LM_WAKE_REQ``; ``LM_PM_ACK`` (the partner's, sent again before its PHY reached the state:
       popped, not counted)
     - none
     - all others
   * - L1.WAKE
     - ``LM_WAKE_REQ`` (answered), ``LM_WAKE_RSP``
     - none
     - all others (an L1 exit sends no ``LM_ACTIVE_REQ``)
   * - L2.WAKE
     - ``LM_WAKE_REQ`` (answered), ``LM_WAKE_RSP``, ``LM_PARAM_REQ`` (the partner lost its state)
     - ``LM_ACTIVE_REQ``, ``LM_ACTIVE_RSP`` (the partner may finish its training first: they are
       held until this die's own ACTIVE handshake)
     - all others
   * - L2's ACTIVE handshake
     - ``LM_WAKE_REQ`` (answered), ``LM_WAKE_RSP``, ``LM_PARAM_REQ``, ``LM_ACTIVE_REQ`` (answered
       with ``LM_ACTIVE_RSP``), ``LM_ACTIVE_RSP``
     - none
     - all others
   * - RETRAIN
     - ``LM_RETRAIN_REQ`` (already retraining: popped)
     - ``LM_PM_REQ``, ``LM_WAKE_REQ``
     - all others
   * - LINKERROR
     - ``LM_LINKERROR`` (popped)
     - ``LM_PARAM_REQ``
     - all others

Parameter exchange
~~~~~~~~~~~~~~~~~~

PX1. ``LM_PARAM_REQ`` and ``LM_PARAM_RSP`` carry 64 data bits:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 2:0
     - REQ: formats offered (``LINK_CFG.FORMAT_MASK`` & ``cfg.formats``, mask encoding); RSP: the
       selected format, one bit set
   * - 3
     - FEC: the sender asks for F256 with FEC (``FEC_CTRL.FEC_REQ``, the configuration has F256
       and F256 is offered); REQ and RSP alike
   * - 4
     - sender's local stack ID (``LINK_CFG.LOCAL_STACK_ID``)
   * - 5
     - sender's FDI is 256 bytes (1) or 64 bytes (0)
   * - 7:6
     - reserved, 0
   * - 55:8
     - sender's six pool sizes, layout of ``credits_t`` (WREQ_HDR in 15:8 .. STRM_DATA in 55:48)
   * - 58:56
     - sender's RDI width code ``log2(rdi_bytes / 32)`` (0: 32 bytes .. 4: 512 bytes)
   * - 63:59
     - reserved, 0

PX2. **Selection.** ``common = offered_local & offered_partner``; Raw is removed from ``common``
when the two FDI widths differ. The selected format is F256 if in ``common``, else F68, else Raw. An
empty ``common`` is ``ERR_NO_COMMON_FORMAT`` (context: both masks).

PX3. Both dies compute the selection from the same two masks. A die checks that the format in the
partner's ``LM_PARAM_RSP`` equals its own choice; a difference is ``ERR_NO_COMMON_FORMAT`` and
LINKERROR.

PX4. The partner's pools, stack ID and RDI width are recorded (``status_adapter_t.partner``) and
used from link up: pools for ``credits_load``, the stack ID for the transmit header, the RDI width
for ``G`` (TG1). ``width_mismatch`` is 1 when the partner's ``axi_data_w`` from the training
capability exchange (chapter "Link training state machine") differs from ``cfg.axi_data_w``.

PX5. **FEC.** A die sets bit 3 when ``FEC_CTRL.FEC_REQ`` is 1, its configuration has F256 and
F256 is in its offer. FEC is in use when the local bit and the bit of the partner's
``LM_PARAM_REQ`` are both set and the selected format (PX2) is F256; both dies compute this from
the same two bits, so they agree, and a die that does not ask (or cannot) turns FEC off on both.
The decision is fixed with the format at RESET.ACTIVATE and shown in ``FEC_STATUS.FEC_ACTIVE``
and ``status_adapter_t.fec``. At 16 GT/s and above FEC is on by rule: the exchange follows
training, so the rate is known, and a die that trained at 16 GT/s or above sets bit 3 whatever
``FEC_REQ`` holds (both dies then ask). A retrain keeps the decision (it lowers the rate at most;
a higher rate takes a new link up and a new exchange). 16 GT/s (32-bit lane words) is not built in
this release, so FEC is selectable by register at every F256 rate built.

Other LINKMGMT messages
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Message
     - Data
     - Use
   * - ``LM_ACTIVE_REQ``, ``LM_ACTIVE_RSP``
     - none
     - both adapters ready to take flits
   * - ``LM_PM_REQ``
     - [1:0] requested state (``pm_req_e``: 1 L1, 2 L2)
     - PM entry request, sent only once drained
   * - ``LM_PM_ACK``
     - [1:0] agreed state
     - an answer: the sender has drained and agrees to enter the state (the responder's answer
       to ``LM_PM_REQ``, the initiator's answer to the responder's ACK, or either die's answer
       to the other's request when both asked at once)
   * - ``LM_PM_NAK``
     - [0] ABORT: 1 when the sender ends the entry because traffic waits at its FDI, 0 otherwise
       (drain timeout, answer to a withdrawn request)
     - an answer that ends the entry: the sender refuses, withdraws its request or could not
       drain in time
   * - ``LM_WAKE_REQ``, ``LM_WAKE_RSP``
     - none
     - PM exit
   * - ``LM_RETRAIN_REQ``
     - [7:0] reason (error code of the cause)
     - the adapter asks for a retrain; the partner's LSM also requests RDI RETRAIN
   * - ``LM_LINKERROR``
     - [7:0] reason (error code of the cause)
     - link down; the partner follows

PM entry ordering
~~~~~~~~~~~~~~~~~

Both dies reach an empty retry buffer and a fully acknowledged receive side (TR13; a receiver in
NAK_SENT after a flit error on the idle link returns to NORMAL within the bound of TR9) before the
mainband leaves ACTIVE: the initiator before it sends ``LM_PM_REQ``, the responder before it sends
``LM_PM_ACK``; only then is the RDI state request L1 or L2 made. Flits of the responder still in
flight when the initiator drained are acknowledged by the initiator's NOPs, which PM_WAIT keeps
sending. A PM request while flits are unacknowledged therefore waits in PM_DRAIN until the acks
arrive (or the replay completes).

PM entry abort
~~~~~~~~~~~~~~

Traffic offered at the FDI (``lp_valid``: a flit of the protocol layer, or a credit return that
became due) ends a PM entry that has not completed, so that the link does not enter the power
state only to wake at once. Each die gives exactly one answer per entry, ``LM_PM_ACK`` or
``LM_PM_NAK``, and waits for exactly one answer of the partner; the entry is **complete** for a
die once it has sent ``LM_PM_ACK`` and received ``LM_PM_ACK``, and only then is the RDI state
request L1 or L2 made. Any ``LM_PM_NAK`` ends the entry on both dies: both return to ACTIVE.RUN,
``pl_trdy`` is released and the waiting traffic flows; nothing was lost, since no flit was taken
from the FDI and the retry state is untouched. ``LINK_CTRL.PM_REQ`` stays set, so the initiator
asks again after the next ``PM_IDLE_CYCLES`` of idle FDI.

* Initiator, ACTIVE.PM_DRAIN (nothing sent yet): ``lp_valid`` returns it to ACTIVE.RUN.
* Initiator, ACTIVE.PM_WAIT (``LM_PM_REQ`` sent): the responder answers ``LM_PM_ACK`` or
  ``LM_PM_NAK``; the initiator answers the responder's ``LM_PM_ACK`` with ``LM_PM_ACK`` (entry
  complete) or, with ``lp_valid``, ``LM_PM_NAK``. ``lp_valid`` before the responder's answer makes
  the initiator send ``LM_PM_NAK`` at once; it then waits in PM_WAIT for the responder's answer
  (whichever it is, the entry ends), so that no answer arrives in a later entry.
* Responder, ACTIVE.PM_REMOTE (draining): ``lp_valid`` makes it answer ``LM_PM_NAK``; an
  ``LM_PM_NAK`` of the initiator (withdrawn) is answered with ``LM_PM_NAK``. After its
  ``LM_PM_ACK`` the responder waits in PM_WAIT for the initiator's answer; its own traffic no
  longer ends the entry (its part is complete).
* Both dies asked at once: each answers the other's ``LM_PM_REQ`` (ACK, or NAK with
  ``lp_valid``), and an ``lp_valid`` before that answer is a NAK at once, which also answers the
  partner's request.

After a die's part of the handshake is complete (``LM_PM_ACK`` sent; for the initiator also
received), the normal wake applies: the entry continues to L1.IDLE or L2.IDLE and ``lp_valid``
wakes the link from there. Each abort, a ``LM_PM_NAK`` sent or a PM_DRAIN left because of
``lp_valid``, is the event ``pm_abort`` (``CNT_PM_ABORT``) of the die that aborted; the answers
that only follow a partner's ``LM_PM_NAK`` are not. A lost ``LM_PM_ACK`` or ``LM_PM_NAK`` (a
dropped sideband packet) ends the waiting die's PM_WAIT at ``TMR_LSM_TIMEOUT``
(``ERR_PM_TIMEOUT``), except where the next section recovers it.

Lost PM acknowledge
~~~~~~~~~~~~~~~~~~~

A die whose part of the entry is complete (it sent ``LM_PM_ACK`` and received the partner's)
requests L1 or L2 at once. When its own ``LM_PM_ACK`` was lost (the initiator's final one, or
either die's answer after crossed requests), the partner still waits in PM_WAIT and never
requests the state, so the PHY's entry cannot complete. The die therefore asks again: each time
its resend timer (``TMR_RESEND_TIMEOUT``, started when its entry completed) expires before
``pl_state_sts`` reports L1 or L2, it sends ``LM_PM_ACK`` again with the agreed state, at most
``TMR_RESEND_LIMIT`` times per entry, and counts each resend (``pm_resend``, ``CNT_PM_RESEND``).
The partner answers the message as it answers the first one:

* still in PM_WAIT with its ``LM_PM_ACK`` sent: the entry is complete, it requests the state
  (its RDI request is the answer the die's PHY waits for);
* already in the entry or in L1.IDLE or L2.IDLE (the first ``LM_PM_ACK`` was not lost, the PHY
  was only slow): the message is popped without effect and is not stale.

One loss therefore costs one ``TMR_RESEND_TIMEOUT`` and one resend; ``n`` losses in a row cost
``n`` resends, as long as ``n`` is at most ``TMR_RESEND_LIMIT`` and the resend reaches the partner
before the partner's ``TMR_LSM_TIMEOUT`` in PM_WAIT ends its wait. Only repeated loss ends in
LINKERROR: when every resend is lost too, or the partner gave up first, the die's entry ends at
``TMR_LSM_TIMEOUT`` after it completed (``ERR_PM_TIMEOUT``, context ``LM_PM_ACK``), as before.
With the test-length timers (resend 1,000 cycles, limit 4, handshake 5,000 cycles) one or two
losses in a row complete the entry with ``CNT_PM_RESEND`` 1 or 2 on the die whose
``LM_PM_ACK`` was lost and no error on either die beyond the partner's record of the dropped
packet (``ERR_SB_CRC``, ``CNT_SB_CRC_DROP``).

The responder requests the power state one sideband transit later than before the abort existed
(after the initiator's answer instead of after its own ``LM_PM_ACK``); the LTSM answers the
partner's ``PM_REQ`` in ACTIVE whenever it arrives (chapter "Link training state machine"), so
the order of the two RDI requests does not matter.

Link status bundle
------------------

``dnb_link_if``, driven by the LSM in lclk:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``link_up``
     - 1 in ACTIVE, L1, L2, RETRAIN; 0 in RESET, LINKERROR
   * - ``credits_load``
     - one-cycle pulse as ``link_up`` rises; ``partner_pools`` valid in that cycle
   * - ``partner_pools``
     - the partner's six pool sizes (``credits_t``)
   * - ``flit_fmt``
     - selected format; ``FMT_NONE`` while down
   * - ``raw_mode``
     - ``flit_fmt = FMT_RAW``: credit counters saturate instead of asserting
   * - ``epoch``
     - 4 bits, increments (modulo 16) at every fall of ``link_up``
   * - ``width_mismatch``
     - partner's protocol data width differs (PX4); valid while ``link_up``

In addition the protocol layer needs, and this specification requires in the bundle:
``partner_stack_id`` (the partner's stack ID, for ``lp_stack_id``) from the LSM, and
``proto_down_req`` from the protocol layer to the LSM (held while the aclk crossing reset is
asserted; forces LINKERROR, chapter "Clocks, resets and crossings").

Counters and events
-------------------

The adapter reports one-cycle events (``ev_adapter_t``) that feed the register block's counters,
and error reports (first-error capture):

.. list-table::
   :header-rows: 1

   * - Event
     - Counter
     - When
   * - ``flit_tx``
     - ``CNT_FLIT_TX``
     - each flit sent: payload, replayed, NOP, PDS (up to 4 per cycle in F68)
   * - ``flit_rx``
     - ``CNT_FLIT_RX``
     - each flit received with a good CRC (Raw: each FDI beat)
   * - ``crc_error``
     - ``CNT_CRC_ERR``
     - each flit error of RF1 (CRC, framing, reserved type)
   * - ``nak_tx``, ``nak_rx``
     - ``CNT_NAK_TX``, ``CNT_NAK_RX``
     - each nak sent (also repeats by the nak timer), each valid nak received
   * - ``replay``
     - ``CNT_REPLAY``
     - each replay start or restart
   * - ``escalation``
     - ``CNT_ESCALATION``
     - each escalation to retrain
   * - ``pm_entry``, ``pm_exit``
     - (interrupts ``IRQ_PM_ENTRY``, ``IRQ_PM_EXIT``)
     - entry to L1/L2, return to ACTIVE
   * - ``pm_abort``
     - ``CNT_PM_ABORT``
     - each PM entry this die ended because traffic waited at its FDI ("PM entry abort")
   * - ``pm_resend``
     - ``CNT_PM_RESEND``
     - each ``LM_PM_ACK`` sent again in a completed PM entry ("Lost PM acknowledge")
   * - ``fec_corr_sym``
     - ``CNT_FEC_CORR_SYM``
     - symbols corrected by the FEC decoder in a received flit (0..4 per cycle, FE5)
   * - ``fec_corr_flit``
     - ``CNT_FEC_CORR_FLIT``
     - each received flit with at least one symbol corrected
   * - ``fec_uncorr``
     - ``CNT_FEC_UNCORR``
     - each received flit the FEC decoder flags uncorrectable (also a CRC error)

Sequence gaps, duplicates and nak timer expiries are reported through the first-error capture
(``ERR_SEQ_GAP``, and ``ERR_NAK_TIMEOUT`` for the nak timer, see chapter "Error table"); duplicates
are not errors and are not counted in release 1.

Latency
-------

Baseband-DFE, F256: FDI transmit accept to RDI ``lp_valid`` 2 cycles (header and ack fill with the
first CRC stage; second CRC stage and output register); RDI ``pl_valid`` to FDI ``pl_valid`` 2
cycles (two CRC check stages; delivery in the second). With FEC in use the encoder adds 2 cycles
on transmit and the decoder 5 on receive (4 and 7 cycles). Retry buffer writes run in parallel
with the transmit pipeline and add nothing. A replay's first flit leaves 2 cycles after the nak is
decoded
(RAM read, then the transmit pipeline).
