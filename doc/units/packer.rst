Flit packer and arbiter
=======================

The flit packer (``rtl/packer/``, top ``dnb_flit_packer``) takes the messages of the four classes
REQ, RSP, STRM and CRED from the protocol TX bridge, arbitrates among them, appends them to the
message unit stream and cuts the stream into FDI payloads for the adapter. It implements the
packing rules of the chapter "Flit and message formats" (section "Packing rules") and the rules P1
to P4 of the chapter "Protocol layer" (section "Packing and unpacking"). Message layouts and
lengths are those of ``dnb_pkg::msg_units``.

Files: ``rtl/packer/*.sv`` and the file list ``rtl/packer/packer.f`` (after ``rtl/pkg/pkg.f`` and
``rtl/common/common.f``). Bound checker: ``dv/assertions/dnb_flit_packer_sva.sv``.

Structure
---------

::

              stage 1 (cycle t)                          stage 2 (cycle t+1)          t+2
   REQ  --+                                      +-> message reg 0 -> rotate -+
   RSP  --+--> dnb_flit_pack_arb ---- sel0 ------+                            +-> unit buffer
   STRM --+    WRR of 4, CRED bound  sel1 -------+-> message reg 1 -> rotate -+   4 slots x S units
   CRED --+    (dnb_wrr_arb)          |                                           + unit valid bits
           |                          v                                                |
           +--> dnb_flit_pack_place: tail flit address, offset, counts               head flit
                candidate positions per class and per pair,                          (next value)
                PAD and close decisions, space test  ----- slot, start, end --->        |
                partial-flit timer ----------------------- close_now ----------> cut --+--> FDI
                                                            tail address ----->       output reg
                                                      <---- head address ------       lp_valid/lp_data

.. list-table:: Modules
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``dnb_flit_packer``
     - top: run control (link up and a supported format), class inputs, message select, instances
   * - ``dnb_flit_pack_arb``
     - weighted round robin over REQ, RSP, STRM, CRED (``dnb_wrr_arb``), credit-return wait bound,
       places only to classes that need no PAD while one waits (share balance), second place,
       ``ready``
   * - ``dnb_flit_pack_place``
     - stage 1: tail state, placement of the messages taken, packing rules, buffer space, partial
       flit timeout
   * - ``dnb_flit_pack_buffer``
     - stage 2: message registers, rotation, unit buffer with valid bits, flit cut, FDI output
       register, events
   * - ``dnb_flit_pack_rotate``
     - logarithmic rotator of one message into its slot position (ring S, or S-1 in F256)

Ports
-----

``dnb_flit_packer #(parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE)``; the port list is
the one fixed for the unit, no port was added.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Port
     - Direction
     - Function
   * - ``clk``, ``rst_n``
     - in
     - link clock, synchronous active-low reset
   * - ``req_msg``, ``rsp_msg``, ``strm_msg``, ``cred_msg``
     - ``dnb_msg_if.dst``
     - one message per transfer, credit already consumed; ``ready`` is combinational from
       ``valid`` and the packer state
   * - ``fdi``
     - ``dnb_fdi_if.proto_tx``
     - flit payloads; ``lp_proto_id`` = 0, ``lp_stack_id`` = ``stack_id`` (registered with the
       flit)
   * - ``flit_fmt``
     - in
     - negotiated format, stable while ``link_up``
   * - ``fec``
     - in
     - F256 with FEC (``dnb_link_if.fec``): payload 30 units, units 30 and 31 zero, stable while
       ``link_up``
   * - ``link_up``
     - in
     - low: nothing taken, unit stream and output flit discarded
   * - ``stack_id``
     - in
     - stack ID sent with every flit (the partner's, from the parameter exchange)
   * - ``class_weight[4][8]``
     - in
     - weights of REQ, RSP, STRM, CRED (``ARB_WEIGHT``, rule P2)
   * - ``partial_timeout[24]``
     - in
     - cycles a partly filled flit waits after the last message was taken; 0 = at once
   * - ``evt_flit_sent``
     - out
     - one-cycle pulse per FDI transfer (one cycle after it)
   * - ``evt_partial_flit``
     - out
     - one-cycle pulse per FDI transfer of a flit that ends in PAD (one cycle after it)

Pipeline and latency
--------------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - t (stage 1)
     - arbitration, ``ready``; the messages taken are selected into the stage-2 message registers
       together with their placement (slot, start unit, end unit); the tail state (flit address,
       offset, per-flit counts) is updated. The tail already accounts for the messages of cycle t.
   * - t+1 (stage 2)
     - each registered message is rotated into position and written into the unit buffer (one
       write enable per unit). The head flit is cut when the tail has moved past it, or when stage
       1 closes the tail flit this cycle, and the output register is free or being emptied
       (``!lp_valid || pl_trdy``). The cut reads the buffer's next value, so a flit completed by
       the write of t+1 leaves in the same cycle.
   * - t+2
     - ``lp_valid`` with the flit.

Latency from the message handshake to ``lp_valid`` is 2 cycles when the FDI is ready and the flit
is full, or when the flit is closed at once (``partial_timeout`` = 0: the close comes in cycle t+1,
the first cycle in which nothing waits). With ``partial_timeout`` = T the close comes in cycle
t+1+T and ``lp_valid`` in t+2+T. The budget of the chapter "Latency and throughput budget" for the
packer is 2. Throughput: one flit per cycle.

Arbitration
-----------

Rules P2 to P2b of the chapter "Protocol layer": at most two messages per cycle, at most one per
class, by weighted round robin over REQ, RSP, STRM and CRED through one ``dnb_wrr_arb`` (four
requesters: the waiting classes; weights ``class_weight[0..3]``; a weight of 0 acts as 1 inside the
cell), with a wait bound for credit returns.

Eligibility. Stage 1 reports per class whether its waiting message needs a PAD before it as the
first message of the cycle (``first_ok`` low: a credit return into a partly filled flit that has
one, or a third end of the class in a partly filled flit) and whether it cannot need one as the
second message (``second_ok``); see "Packing rules". Both come from the registered tail counters
(offset, per-class end flags, credit flag) and the offered ``num_units`` only, not from the grant.
A class is eligible for a place when it waits and passes the test of that place. CRED is never
eligible for the second place.

* First place: the weighted grant if it is eligible for the first place, or if no waiting class is
  (then the PAD is forced by the per-flit limits); else the place is passed on (below).
* Second place: the next class after the first-place class in round-robin order (REQ, RSP, STRM
  cyclic) that is eligible for the second place.

CRED is kept out of the second place because the round-robin order puts it right after STRM: taken
there, it would fill the tail flit's one credit return and make its own weighted turn, which comes
next, ineligible again and again (measured in the arbitration test before the rule: the credit
return lost its turns to REQ, whose share was 0.18 to 0.20 instead of 0.143 with weights
1/2/3/1).

Wait bound (rule P2a). A counter (4 bits) counts the cycles that take a message while CRED waits
and is passed over; it clears when the credit return is taken or withdrawn. At ``CRED_WAIT_MAX`` - 1
= 15 (``dnb_pkg``) the credit return is *urgent*: it takes the first place (after a PAD if the tail
flit holds a credit return) and leaves the weighted round robin, which then requests for REQ, RSP
and STRM only and gives the second place (its grant if eligible, else the next eligible class, with
the same passing and balance rules). So a credit return is taken at the latest in the 16th cycle
that takes a message after it was offered. The counter and the compare come from registers, so the
urgent path adds only the choice between two precomputed place sets.

Places passed on and the weights. When the weighted grant is not eligible, its place goes to
another eligible class, preferably one with a positive balance, else the next eligible class in
round-robin order. The arbiter keeps a signed balance per class (4 bits, saturating at +-7): a place
passed on from the grant w to class f raises the balance of w and lowers that of f, and the grant
counts as used (one of w's turn). A class with a negative balance that wins the grant while an
eligible class with a positive balance waits gives the place to that class, and the grant counts as
used (repayment). Every used grant is therefore one place, taken by its own class or recorded, and
the first places of a class differ from its weighted grants by its balance, at most 7 at any time:
over any window the difference changes by at most 14, which with a partial turn at each end gives
the window bound of rule P2b. A place passed on while the holder's or the receiver's balance is at
its limit is not recorded and does not use the grant (the holder keeps its turn); only then do the
shares leave that bound. Balances are reset only by ``rst_n`` (a link down does not change the
weighted state either).

The first and second place are computed for each of the four possible grants in parallel with the
arbiter (from the eligibility bits and the balance signs), for the normal and the urgent case, and
then selected by the one-hot grant and the registered urgent bit. The weighted arbiter advances when
its grant is used (first place, or the second place beside an urgent credit return). The stream
order of the two messages is the order of the places (rule P3). The weights decide the shares
whenever the packer takes only one message per cycle, which is the case under FDI backpressure or a
nearly full unit buffer (see "Buffer space"); when two places are free every eligible class is
served.

A second message is taken only when ``dual_allowed`` (format with messages shorter than a flit,
buffer space for two, at most two headers in the tail flit) and both places hold an eligible class.
Those tests enter only the final AND of ``dual``; ``ready`` is ``take ? sel0 : 0`` or'ed with
``sel1``.

Unit buffer and flit addresses
------------------------------

The buffer is a ring of ``NSLOT`` = 4 slots of ``S = fdi_bytes / 8`` units (32 in Baseband-DFE,
8 in RF-control), in flops, with a valid bit per unit. A flit address counts flits in the ring:
in F256 and Raw one flit is one slot, in F68 on the 256-byte FDI a slot holds four 8-unit flits,
which therefore lie contiguously. The flit address has one more bit than the ring needs (wrap bit)
so that a full ring is told from an empty one. The F256 payload is 31 units: the last unit of each
slot is never written and reads as zero. With FEC (input ``fec``, registered with the format,
``is_fec``; chapter "Die-to-die adapter", section "FEC") the payload is 30 units and the last two
units of each slot are never written.

The tail (flit under construction) is a flit address and a unit offset ``off`` in 0..P-1 (P the
payload units of the format: 31, 30 with FEC, 8 or S). The head is the next flit to cut. Flits from
the head up
to the one before the tail are complete (closed); the tail flit is partly filled when ``off`` is
not 0.

Placement algorithm (stage 1)
-----------------------------

For a message of ``a`` units taken at the tail the stream position after it is ``x = off + a``;
the number of flit boundaries it crosses and the new offset follow from ``x`` without a divider:

* Raw (P = S) and F68 (P = 8): P is a power of two, so the crossings are ``x >> log2(P)`` and the
  offset the low bits.
* F256 (P = S - 1 = 31): ``x >= 31`` exactly when ``x + 1 >= 32`` and ``x >= 62`` when
  ``x + 2 >= 64``; ``x + 1`` and ``x + 2`` are computed in parallel with ``x``, and the offset is
  the low five bits of ``x``, ``x + 1`` or ``x + 2``.
* F256 with FEC (P = S - 2 = 30): the same with ``d = 2``: ``x >= 30`` exactly when ``x + 2 >= 32``
  and ``x >= 60`` when ``x + 4 >= 64``. The candidate adders add ``d`` and ``2d`` (a constant
  selected by the static ``is_fec``) instead of 1 and 2, so the adder depth is unchanged; the
  space thresholds come from a third constant table (P = 30).

Because the grant arrives late in the cycle, every candidate is computed in parallel from the
registered tail and the ``num_units`` of the four inputs: ``off + a`` for each class, ``a`` alone
for each class (the message after a PAD starts at offset 0 of the next flit), and
``off + a + b`` (with ``+1`` and ``+2``) for each of the six class pairs. For each candidate the
next tail state is derived (new offset, flits to advance, header count, credit flag, per-class end
counts, closes), and the one-hot first and second selects then pick one result with an AND-OR.
The adder chain of two messages thus never follows the grant.

Start slot, start unit and end unit (exclusive, relative to the start slot) of each message are
registered for stage 2. The second message starts where the first ends (offset ``off + a``,
possibly in the next flit).

Stage 2 rotates each message by its start unit inside a ring of S units (S-1 in F256, S-2 with
FEC, where the wrapping outputs of each rotator stage take their source one or two units lower: a
4:1 select there) and writes units
``start .. min(end, R) - 1`` of the start slot and units ``0 .. end - R - 1`` of the following slot
(R the ring). A message of at most S-1 units therefore touches at most two slots.

Two messages per cycle are taken only in formats where a message is shorter than a flit (F256 and
Raw in Baseband-DFE, F68 and Raw in RF-control), so each message crosses at most one flit boundary.
In F68 on the 256-byte FDI (8-unit flits, messages up to 21 units) one message per cycle is taken;
a message then spans up to four flits. That mode is limited by the 8 units per flit and cycle of the
FDI anyway.

Packing rules and how each is enforced
---------------------------------------

The tail state holds, for the flit under construction: the number of headers started (0..3), a
flag for a credit return, and per class whether one or two messages end in it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Enforcement
   * - 1: at most 4 headers start in a flit
     - the message that starts the fourth header and ends inside the flit closes it at once: the
       tail moves to the next flit and the rest is PAD (no message could be placed there). Two
       messages are taken only when the tail flit has at most two headers, so the close only
       follows the last message of a cycle.
   * - 2: at most 2 messages of one class end in a flit
     - a message of a class with two ends in the tail flit that would end in it (``off + a <= P``)
       is preceded by PAD to the flit end and starts the next flit; a message that runs past the
       flit end needs no PAD. Such a message is not eligible: it gets a place only when no other
       waiting class is eligible (see "Arbitration"), and then it is taken alone. As the second
       message of a cycle a class with two ends is taken only if its own length reaches the flit
       end (then it cannot end in the tail flit whatever comes before it); the second message
       never gets a PAD.
   * - 3: at most 1 credit return per flit
     - a credit return into a partly filled flit that has one is not eligible: its place passes to
       another class; only at its wait bound (rule P2a) is it preceded by PAD and taken first
       even if another class could still fill the flit.
   * - 4: at most two messages per cycle, one per class
     - arbitration (two places, one-hot selects of different classes).
   * - 5: partly filled flit only when nothing waits and the timeout has passed, or a rule forces it
     - the tail flit is closed (``close_now``) only when it is partly filled, no input is valid and
       ``partial_timeout`` cycles have passed since the last message was taken (idle counter,
       24 bits, the width of ``TMR_PARTIAL_FLIT``, saturating at its largest value). Otherwise PAD
       appears only through rules 1 to 3 above, and through
       rules 2 and 3 only when no waiting message of another class could be placed without it
       (arbitration by eligibility), except for a credit return at its wait bound kept out by
       rule 3. Messages are
       appended back to back; there is no PAD inside a message.
   * - 6: Raw packs by the same rules
     - Raw is a format with P = S; the same logic applies.
   * - PAD all zero, only where a header would start, rest of the flit zero
     - a PAD is never written: closing a flit moves the tail to the next flit, and units never
       written since the last cut read as zero through the unit valid bits. The cut clears the
       valid bits of the flit it takes. F256 unit 31 and, in F68 on the 256-byte FDI, units 8 to 31
       of the FDI beat are zero the same way.

The PAD tests are exact for the first message of a cycle. For the second message they are a safe
superset (a message may be refused a place that would not have needed a PAD); it is then taken
in a later cycle. Because the first-message test is exact, the arbitration by eligibility closes a
flit with PAD only when it is forced.

Buffer space and FDI backpressure
---------------------------------

Taking messages writes at most up to flit ``tail + hi`` with, for the tail offset ``off``:

* two messages: ``hi = (off + 2M - 1) / P``;
* one message: ``hi = max((off + M - 1) / P, 1 + (M - 1) / P)`` (the second term for a PAD first),

where M is the longest message (21 units in Baseband-DFE, 7 in RF-control). Stage 1 takes one
(two) messages only while ``used + hi <= ring - 1``, with ``used = tail - head`` in flits and
``ring`` = 4 flits (16 in F68 on the 256-byte FDI). The thresholds are constant tables selected by
``off``, so no division is done in hardware. A write therefore never reaches the head flit, and the
tail never runs more than one ring ahead of the head. When ``pl_trdy`` stays low the head is not
cut, ``used`` grows and the packer stops taking messages; ``lp_valid`` and ``lp_data`` hold until
``pl_trdy``.

With one flit sent per cycle and W and stream beats of 17 units offered on two classes every cycle,
the space rule lets two messages in on most cycles and one on the others; ``used`` stays at one or
two complete flits, which is the slack that covers cycles with only one message (a credit return
pairs with a single beat) or none.

Link down and format
--------------------

``run`` is ``link_up`` and a registered copy of (``link_up`` and a format this configuration
supports). While ``run`` is low nothing is taken (``ready`` low), the tail and head return to flit 0
offset 0, all unit valid bits and the stage-2 message registers are cleared and ``lp_valid`` drops:
the unit stream in progress, the partial flit and a flit waiting for ``pl_trdy`` are discarded
(rule P4; the protocol layer starts a new epoch). The first message is taken one cycle after
``link_up`` rises. During RETRAIN, L1 and L2 ``link_up`` stays high and the packer only sees
``pl_trdy`` low.

Timing for 500 MHz
------------------

* Stage 1 loop (tail state to tail state): registered offset and ``num_units`` of the inputs feed
  6- to 7-bit adders (two or three operands) and the constant-compare fold; the per-candidate next
  state is a few gates after that. The weighted grant (``dnb_wrr_arb`` with three requesters)
  depends only on ``valid`` and registered state and is ready early. The eligibility bits are the
  PAD tests (one adder and compare after the registers, the same that select the per-candidate
  next state); the places for each possible grant are a few gates on them and on the registered
  balance signs, and the grant then picks one with an AND-OR. The class selects therefore arrive
  a few gates after the PAD tests and drive the final AND-OR select of the candidates. In the loop
  no adder follows another, and no adder follows the grant or the selects.
* Placement outputs (start and end units) take the candidate sums, subtract one flit (a decrement
  of the upper bits) for a second message that starts in the next flit and add the F68 sub-slot
  base, per candidate; the grant selects among the results into the stage-2 registers.
* ``ready`` depends on the grant, the eligibility (PAD tests of stage 1: candidate sum, fold,
  compare) and the place selection: it is a combinational output of moderate depth. The TX
  bridge registers its message outputs, so it only uses ``ready`` as a load enable.
* Stage 2: the rotation amount comes from a register; five 2:1 (3:1 at the wrap) stages of the
  rotator, a 2:1 select between the two messages per unit, the write enable from two registered
  edges compared with constants; the cut adds a 4:1 slot select (plus a 4:1 sub-slot select in F68)
  and the valid mask before the output register. ``pl_trdy`` drives the cut enable, which fans out
  to the output register and the valid bits.

A quick estimate was run on the flat Baseband-DFE and RF-control tops: Yosys synthesis with ABC
mapping to the ASAP7 RVT slow-corner libraries, OpenROAD ``repair_design`` for fanout buffering
only (no placement, wires without resistance and capacitance) and OpenSTA at 2.0 ns, inputs and
outputs at zero delay. Worst register-to-register paths: 1.16 ns (Baseband-DFE), 0.84 ns
(RF-control); ``ready`` 0.76 ns (RF-control). This is not the sign-off flow: placement, wires and
clock skew were not modelled. That estimate predates the arbitration by eligibility and was not
repeated after it; the change adds the place selection (a few gates) between the PAD tests and the
class selects.

Resources
---------

Flops, Baseband-DFE (RF-control): unit buffer 8,192 (2,048), valid bits 128 (32), stage-2
message registers 2 x (21 x 64 + placement) = 2,716 (914), FDI output register 2,050 (514),
control below 100. About 13,100 (3,560) flops in all. The quick synthesis above gave about 89,000
cells and 1,711 um2 of standard cells (Baseband-DFE) and 435 um2 (RF-control) before placement.
No RAM: the buffer needs a write enable per unit, which the RAM wrappers do not have. Each unit of
the buffer, each stage-2 message register and the FDI output register is clocked through its own
``dnb_clk_gate`` enabled by its write enable (the unit's write, the load, the cut), instead of a
2:1 enable multiplexer per bit (chapter "Common cells", section "Gated flop storage"); the enables
are timed like D inputs, so the paths above are unchanged.

Configuration limits
--------------------

Checked at elaboration: a legal configuration record; an FDI beat of a power-of-two number of
units, at least 8; the longest message no longer than the slot ring (S units, S-1 with F256), so
that a message touches at most two slots; a ring that can always take one message. Legal records
that fail the message-length check (a 64-byte FDI with 512- or 1024-bit AXI data) are not supported
by this release.

Known limitations
-----------------

* The second-message PAD test is conservative (see "Packing rules"); the saturation test shows no
  measurable loss, but mixes with many short messages of one class take one message per cycle more
  often.
* A place passed on to another class (its grant class would need a PAD) is repaid through the share
  balance, so the first places follow the weighted grants within the window bound of rule P2b,
  not in every turn. The balances saturate at +-7 places; a place passed on beyond that is not
  repaid. A class whose weight asks for more places than the per-flit limits let it take (a CRED
  weight above 1 beside short messages: more than one credit return per flit) saturates its
  balance and the excess goes to the next class in round-robin order.
* F68 on the 256-byte FDI takes one message per cycle.
* Weights apply to the first place only (the second place beside an urgent credit return); with
  two free places per cycle and two requesting classes both are served each cycle regardless of
  weight.

Verification
------------

The bound checker ``dnb_flit_packer_sva`` asserts: the input handshake (valid held with stable data
until ready), ``num_units`` equal to ``dnb_pkg::msg_units`` of the header and a header type of the
input's class; one-hot and distinct selects, at most two messages per cycle, ``ready`` only with
``valid``, a credit return never in the second place and passed over in at most 15 cycles that
take a message (its own count from the handshakes), taken first at that bound; the FDI handshake
(``lp_valid`` held with stable data and stack ID until ``pl_trdy``, protocol ID 0, no ``lp_valid``
while the link is down); the buffer never more than one ring ahead; no timeout close while a message waits; work conservation at the handshake,
by its own model of the tail flit built from the messages taken and the packing rules: a message
placed after a PAD only when no other waiting message could have been placed without one (a
credit return at its wait bound excepted), the second message
of a cycle never after a PAD, and the packer's tail offset equal to the model's in every cycle;
and, by a behavioural walk of every transferred flit that carries the message in progress across
flits, packing rules 1 to 3, no reserved type, PAD all zero to the flit end, units outside the
payload zero, no empty flit, and a flit ending in PAD only when the timeout closed it or the next
message in the stream could not have been placed in it.

The unit tests ``dv/tests/packer/`` (packer and unpacker back to back, Baseband-DFE F256 seeds 1
to 3, Baseband-DFE Raw seed 1, RF-control F68 seed 1) pass with this checker bound. Before the
credit-return class was weighted they were also run on further seeds (F256 4 to 20, Raw 2 to 18,
F68 2 to 25), all passing, with the weighted shares within 0.03 of the weights (the test allows
0.05); those further seeds were not repeated since.

``pack_arb_weights`` (Baseband-DFE F256, seeds 1 to 3) saturates all four classes and compares the
first places with the shares it computes from the programmed weights (w / W, 0 counting as 1):
over each phase within 0.02 and over every window of 480 first places within w + 14 places (rule
P2b), for the reset weights 1/1/1/1, 4/4/4/1, 1/2/3/1, 6/1/1/4 and three random sets; it drives weights
whose sum exceeds the wait bound (7/7/7/1, 255/200/255/1) and requires credit returns taken at the
bound and none later; and it checks that no credit return takes a second place. Measured with
``make test TESTS=pack_arb_weights``: every phase's shares equal the weights' to the third decimal
(0.001 at most apart); the longest credit-return wait with the other weights summing to 12 was 13
cycles that take a message; with 7/7/7/1 about half the credit returns, with 255/200/255/1 nearly
all, were taken at the bound of 16. The work-conservation assertion was
checked to fail on the earlier arbitration, which placed the winning class after a PAD while
another class could have filled the flit.
