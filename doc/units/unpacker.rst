Flit unpacker
=============

The flit unpacker (``rtl/unpacker/``, top ``dnb_flit_unpacker``) takes the payload flits that the
adapter delivers on the receive side of the FDI, checks their protocol and stack IDs, walks the
message unit stream and delivers every completed message whole to the ingress buffers of its class,
and every credit return to the TX bridge's credit counters. It implements the rules U1 to U3 of the
chapter "Protocol layer" (section "Packing and unpacking") and relies on the packing rules of the
chapter "Flit and message formats".

Files: ``rtl/unpacker/*.sv`` and the file list ``rtl/unpacker/unpacker.f`` (after
``rtl/pkg/pkg.f`` and ``rtl/common/common.f``). Bound checker:
``dv/assertions/dnb_flit_unpacker_sva.sv``.

Structure
---------

::

               stage 1 (cycle t)                     stage 2 (cycle t+1)                  t+2
   FDI --> ID check -----------------> drop ----> message in progress: units to come,
   pl_*    per-unit header decode                 units received, length, class,
           (PAD, reserved, class,                 assembly buffer (M units)
           length, next header                        | start = units to come (or 0)
           position)                                  v
           hop tables: headers 1..3 ---> regs --> one lookup by start ---> header positions
           and end of message 4 from                  |                    and decodes
           every start position                       v
           header decode at each hop             4 cut shifters (flit >> header position)
                                                 1 continuation shifter (flit << received)
                                                      |  up to 5 completed messages, oldest first
                                                      v
                                                 class routing (first two per class, first
                                                 credit return) ------------------> output regs
                                                                                  req_rx, rsp_rx,
                                                                                  strm_rx, credit_rx

.. list-table:: Modules
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``dnb_flit_unpacker``
     - top: run control (link up and a supported format), instances, class outputs
   * - ``dnb_flit_unpack_decode``
     - stage 1: ID check, per-unit header decode, hop tables, registers
   * - ``dnb_flit_unpack_extract``
     - stage 2: message in progress, header positions, message cut-out and assembly, errors
   * - ``dnb_flit_unpack_shift``
     - logarithmic unit shifter (right: cut a message at its header; left: place a continuation)
   * - ``dnb_flit_unpack_route``
     - class routing of the completed messages and output registers, message-error event

Ports
-----

``dnb_flit_unpacker #(parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE)``; the port list is
the one fixed for the unit plus ``narrow_log2`` for the data-width conversion of a mixed pair.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Port
     - Direction
     - Function
   * - ``clk``, ``rst_n``
     - in
     - link clock, synchronous active-low reset
   * - ``fdi``
     - ``dnb_fdi_if.proto_rx``
     - one good, in-order payload flit per ``pl_valid`` cycle, no backpressure
   * - ``flit_fmt``
     - in
     - negotiated format (payload 31, 8 or ``fdi_bytes/8`` units), stable while ``link_up``
   * - ``fec``
     - in
     - F256 with FEC (``dnb_link_if.fec``): payload 30 units (unit 30 is not read), stable while
       ``link_up``
   * - ``link_up``
     - in
     - low: flits ignored, the message in progress discarded, outputs idle
   * - ``stack_id``
     - in
     - local stack ID (``LINK_CFG.LOCAL_STACK_ID``)
   * - ``narrow_log2``
     - in
     - data-width ratio of the link (``dnb_link_if.narrow_log2``: 0 equal or wider partner, 1 half,
       2 quarter), fixed while ``link_up``; registered with ``flit_fmt`` (section "Message lengths
       of a mixed pair")
   * - ``req_rx``, ``rsp_rx``, ``strm_rx``
     - ``dnb_msg_rx_if.src``
     - completed messages of REQ (AW, W, AR), RSP (B, R), STRM; up to two per cycle, slot 0 the
       older; ``data`` above ``num_units`` is zero
   * - ``credit_rx``
     - ``dnb_credit_if.src``
     - the counts of a credit return, at most one per cycle
   * - ``evt_unsupported_id``
     - out
     - one-cycle pulse per flit dropped for its protocol or stack ID (one cycle after it)
   * - ``evt_msg_type_error``
     - out
     - one-cycle pulse per flit with a message error (two cycles after it), see "Errors"

Pipeline and latency
--------------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - t (stage 1)
     - ID check; decode of every unit as a header; hop tables; registered with the flit.
   * - t+1 (stage 2)
     - one table lookup with the start position of the first header, which the message in progress
       of the previous flit gives; cut-out and assembly of the messages; class routing into the
       output registers; message in progress updated for the next flit.
   * - t+2
     - delivery (``valid`` of the class interfaces, ``credit_rx.valid``).

Latency from ``pl_valid`` of the flit that completes a message to its delivery: 2 cycles (the
budget of the chapter "Latency and throughput budget"). Throughput: one flit per cycle, every cycle.

The header chain
----------------

A flit holds a continuation of the message in progress (the first ``r`` units, ``r`` the units
that message still needs; 0 if none), then up to four headers. Header ``j+1`` starts where message
``j`` ends, so the four positions are four dependent length decodes. They are split as follows.

Stage 1 decodes every unit ``u`` of the flit as if a header started there: PAD, reserved type,
class, length (``dnb_pkg::msg_units_narrow`` at the registered ratio), and the *hop* ``hop1[u]``:
the position where the next header would start, or, if that is past the flit end, the units the
message takes from the next flit (exit), or a stop (PAD or reserved type). ``u + length`` is a
constant for each of the five length classes (1, 2, 1+D, 1+D+S, 1+D+2S units), and whether it leaves
the flit depends only on the format, so ``hop1`` is a select among constants. The hops are then
composed by table lookups (a stop or an exit stays as it is): ``hop2 = hop1 o hop1``, ``hop3 = hop1
o hop2``, ``hop4 = hop2 o hop2``, together with the header decode found at each hop. Three lookup
levels of a 32:1 select each. The tables are registered only for the start positions a flit can have
(0 to M-1, M the longest message: 21 in Baseband-DFE, 7 in RF-control).

Stage 2 knows the start position from the message in progress and needs one lookup per table: the
positions of headers 0 to 3 (the start, ``hop1`` to ``hop3``), the end of each message
(``hop1`` to ``hop4``) and the decoded headers. So the loop that carries the message in progress
from flit to flit (units to come, register, lookup, the exit of the last message, register) is one
lookup and a few gates long, and the chain of four length decodes never sits in it.

Message lengths of a mixed pair
-------------------------------

On a link whose partner is narrower (``narrow_log2 = n > 0``, chapter "Protocol layer", section
"Data-width conversion", DW5) every W, R and stream message carries the partner's beat:
``dnb_pkg::data_units_narrow(cfg, n)`` data units and ``strb_units_narrow(cfg, n)`` units per mask;
AW, AR, B and credit messages keep their lengths. The length of each of the five length classes is
an elaboration constant per ratio (``len_of_class(v, n)`` in ``dnb_flit_unpack_decode``); the
registered ratio is decoded once into a one-hot select, and the hop of a unit is an AND-OR over
(length class, ratio) of constant sums, so a header's length and hop are still a select among
constants and the ratio adds no logic to the hop chain or to the stage-2 loop. A die converts only
ratios that leave its beat at least 256 bits wide (Baseband-DFE: 1, 2 and 4; RF-control: 1 only, a
ratio it cannot have selects the ratio-1 table). At ratio 1 the tables are the former ones, so
every delivery is as before, cycle for cycle. The unpacker delivers the message units as received
(header, the partner's data units, its mask units, zero above ``num_units``); the RX bridge's lclk
half builds the compact-form entries from them (unit chapter "Protocol RX bridge", section "Demux
and entries").

Message extraction and assembly
-------------------------------

* Header ``j`` exists when its position is inside the flit and the hops before it did not stop;
  it is a message when its type is neither PAD nor reserved. Its message is complete when its end
  is inside the flit or exactly at its end; otherwise it runs into the next flit (at most one per
  flit: the last).
* Four right shifters cut each header's message out of the flit (``out[k] = flit[pos + k]``,
  M units).
* The message in progress is completed by a left shifter that places the first units of the flit
  behind the units already received (``out[k] = flit[k - received]``), merged with the assembly
  buffer below ``received``.
* A message that runs into the next flit leaves its units so far in the assembly buffer, with its
  length, class, units received and units to come. In F68 on the 256-byte FDI (8-unit flits, up to
  21-unit messages) a message may cover whole flits: such a flit only adds its 8 units to the
  assembly buffer.
* Every delivered message has its units above ``num_units`` forced to zero.

Delivery
--------

The completed messages of a flit, oldest first, are the message in progress (if it completes) and
headers 0 to 3. For each of REQ, RSP and STRM the first completed message of that class goes to
slot 0 and the second to slot 1 (one-hot priority picks and AND-OR selects); the first credit
return goes to ``credit_rx`` (its counts, bits 55:8). Outputs are registers. Packing rule 2 (at most
two ends per class and flit) and rule 3 (one credit return) make two slots and one credit output
enough; a flit that breaks them is handled as an error.

Errors and resynchronisation
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Event
     - Behaviour
   * - protocol ID not 0, or stack ID not ``stack_id``
     - flit dropped whole, ``evt_unsupported_id``; the message in progress is discarded (rule U1),
       the next accepted flit is parsed from unit 0 as a header.
   * - PAD at a header position
     - the rest of the flit is skipped (it is not checked for zero); nothing is carried into the
       next flit.
   * - reserved type (8..15) at a header position
     - messages before it are delivered, the rest of the flit is discarded, ``evt_msg_type_error``;
       nothing is carried: the next flit is parsed from unit 0 as a header. In F256 and F68 this
       can only follow a transmitter design error (the CRC has passed). In Raw it follows an
       undetected bit error; if the true stream had a message running into the next flit, that
       flit's first units are then parsed as headers and may be misparsed until a PAD ends a flit
       (rule U2). There is no other resynchronisation point in the stream.
   * - a fifth header (a non-PAD unit where the fifth header would start)
     - not parsed, ``evt_msg_type_error`` (packing rule 1 allows four).
   * - a third completed message of one class, or a second credit return, in one flit
     - dropped, ``evt_msg_type_error`` (packing rules 2 and 3).
   * - ``link_up`` low
     - flits ignored, the message in progress and any flit in the pipeline discarded, no output.

``evt_msg_type_error`` pulses once per flit whatever the number of errors in it.

Timing for 500 MHz
------------------

* Stage 1: per-unit decode (type and two flag bits into a one-hot length class, a select among
  constants for the hop), then three levels of 32:1 lookups of 9-bit entries (``hop2``; ``hop3``,
  ``hop4`` and the header decodes at the hops from it), into registers. The ID check gates only the
  register enables. The flit registers (flit units and tables), the assembly register of the
  extraction and each of the six output slots of the routing are clocked through a
  ``dnb_clk_gate`` enabled by their load (chapter "Common cells", section "Gated flop storage"),
  with no enable multiplexer per bit; the enable is timed like a D input.
* Stage 2, carry loop: units to come (register) to a one-hot start compare, one 21:1 select per
  table (7:1 in RF-control), exit of the last message, register.
* Stage 2, data: the lookup gives the header positions, which drive five stages of 2:1 selects in
  each shifter (fanout of each position bit over M x 64 selects), then the length mask, the 5:1
  (slot 0) and 4:1 (slot 1) class selects and the output registers. The routing picks depend on
  the looked-up header decodes, not on the shifted data.

A quick estimate was run on the flat RF-control top (Yosys with ABC mapping to the ASAP7 RVT
slow-corner libraries, OpenROAD ``repair_design`` for fanout buffering only, no placement, wires
without resistance and capacitance, OpenSTA at 2.0 ns): worst register-to-register path 0.96 ns.
This is not the sign-off flow.

Resources
---------

Flops, Baseband-DFE (RF-control): stage-1 flit register 2,048 (512); hop and header tables
21 x 8 x 9 = 1,512 (7 x 8 x 7 = 392) plus the PAD bit of every unit; assembly buffer 1,344 (448);
message in progress about 20; output registers 3 classes x 2 slots x (21 x 64 + 5) = 8,094
(2,718) plus the credit output 49. About 13,100 (4,040) flops. Logic: four 21-unit cut shifters,
one continuation shifter, the stage-1 lookup tables and the class selects; the quick synthesis gave
760 um2 of standard cells for RF-control before placement.

Configuration limits
--------------------

Checked at elaboration: a legal configuration record; an FDI beat of a power-of-two number of
units, at least 8; the longest message no longer than the FDI beat (the start positions of the
tables lie inside the beat).

Known limitations
-----------------

* Raw format: no way to resynchronise after an undetected bit error other than a PAD (see above).
* A message error drops messages without telling which; the class and position are not reported.
* PAD is not checked for the rest of the flit being zero.

Verification
------------

The bound checker ``dnb_flit_unpacker_sva`` asserts for each class output: slot 1 never valid
without slot 0, at most two messages per cycle, ``num_units`` equal to
``dnb_pkg::msg_units_narrow`` of the delivered header unit at the registered ratio and not zero,
a header type of the output's class, units above ``num_units`` zero, no delivery while the link is
down; no credit return while the link is down; and ``evt_unsupported_id`` only after a received
flit. The packer unit benches (``dv/tests/packer``) run at ratio 1 only (``narrow_log2`` tied to
0): their message generator builds full-width messages. Narrow lengths are exercised at the top
level on the mixed pair (tests of ``dv/tb/tb_mixed.f``), where the bound checker compares every
delivered length with ``msg_units_narrow``.
