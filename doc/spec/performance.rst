Latency and throughput budget
=============================

This chapter gives the customer's performance targets, the budget that each unit must meet so that
the targets hold, and how each target is measured. Cycle counts are ``lclk`` cycles (2.0 ns) in the
Baseband-DFE configuration unless a row says otherwise. No figure in this chapter is a result,
except the measured budget of section "Mixed pair (data-width conversion)", which says what was
run: the results are measured by the top-level tests and reported in the README with what was run.

Targets
-------

The customer's targets at Baseband-DFE, with two dies back to back over a 6-cycle channel, in their
own words:

* "4 KB AXI writes in both directions with 256-byte flits sustain 0.9 AXI data beats per cycle, and
  with the stream port saturated as well, payload fills 85% of raw lane bandwidth."
* "A stream beat goes from the transmitter's flit-aware boundary to the receiver's in 14 link-clock
  cycles, and from AXI to AXI in 32."
* "One corrupted flit in 10,000 costs at most 3% of throughput."
* "A retrain that repairs one lane returns to active within 4,000 cycles with test-length timers."

These targets are fixed; a result that misses one is a known issue, never a reason to change the
target.

Latency budget per unit
-----------------------

Stream beat, F256, no credit stall, every buffer empty (bypass paths in use), ``aclk`` at 500 MHz.

.. list-table::
   :header-rows: 1
   :widths: 44 12 44

   * - Stage
     - Cycles
     - Notes
   * - Protocol TX bridge: ``s_axis`` handshake to crossing queue write
     - 2
     - intake register, message build
   * - Clock crossing aclk to lclk (``dnb_fifo_async``)
     - 4
     - write, two-stage pointer synchronizer, read; counted in lclk
   * - Credit check and flit packer to TX FDI ``lp_valid``
     - 2
     - arbitration and unit placement; partial-flit timeout 0
   * - Adapter TX: FDI accept to RDI word
     - 2
     - header and CRC stage 1; CRC stage 2 and output
   * - Logical PHY TX: RDI word to lane words
     - 1
     - striping, scrambling and lane map in one stage (the scrambler words come from the LFSR
       registers, off the data path)
   * - Channel (testbench model)
     - 6
     - fixed by the target
   * - Receiver clock phase
     - 1
     - the dies' link clocks have the same frequency and any phase: a word that leaves the
       channel between two receiver edges is taken at the next one
   * - Logical PHY RX: lane words to RDI word
     - 2
     - bit alignment reads a lane without bit skew in the strobe that brings its word; deskew
       FIFO at minimum depth (write bypass), unmap; descrambling, de-striping
   * - Adapter RX: RDI word to RX FDI ``pl_valid``
     - 2
     - CRC check stages, sequence check
   * - **FDI to FDI** (sum of the six rows above)
     - **14**
     - target 14
   * - Flit unpacker: FDI beat to ingress buffer output
     - 2
     - header decode and message extraction; ingress bypass when empty
   * - Clock crossing lclk to aclk
     - 4
     -
   * - Protocol RX bridge: crossing queue read to ``m_axis`` valid
     - 2
     - output register
   * - **AXI to AXI** (all rows)
     - **30**
     - target 32: 2 cycles of margin for the phase of the asynchronous crossings

The AXI write and read paths use the same stages (W beats through the write-data buffer bypass, R
beats through the reorder buffer bypass); they have no latency target of their own.

F256 with FEC (chapter "Die-to-die adapter", section "FEC") adds two stages to the adapter's
transmit path and five to its receive path; with FEC off both are bypassed and the budget above
holds unchanged.

.. list-table:: Added with FEC in use
   :header-rows: 1
   :widths: 44 12 44

   * - Stage
     - Cycles
     - Notes
   * - FEC encoder, after the CRC generator
     - 2
     - parity partials over four 64-byte quarters; combination, parity placement
   * - FEC decoder, before the CRC checker
     - 5
     - syndrome partials, syndromes, logarithms, error position, correction
   * - **FDI to FDI with FEC** (14 + 7)
     - **21**
     - printed by the FEC performance test; the 14-cycle target applies to FEC off (the customer
       asks for FEC at 16 GT/s and above, a rate not built yet)
   * - **AXI to AXI with FEC** (30 + 7)
     - **37**
     - printed beside the target 32; not met with FEC on

Throughput budget
-----------------

Per direction, Baseband-DFE, F256: one 256-byte flit per cycle (128 GB/s raw), 31 payload units per
flit (30 with FEC), a W or stream beat of 17 units. The arithmetic is in the chapter "Protocol
layer", section
"Throughput arithmetic": 0.9 W beats, 0.028 AW, 0.028 B, about 0.12 credit returns and 0.8 stream
beats per cycle take 1.88 of the 2 messages the packer accepts per cycle and 29.1 of the 31 payload
units, and the data of W and stream beats is 85.0 % of the raw lane bandwidth. Conditions the units
must meet for it (with FEC the same mix takes 29.1 of 30 units: 0.9 units of margin per flit
instead of 1.9, and the 85 % still fits on paper; the FEC performance tests measure it):

* Packer: work-conserving, two messages per cycle, never a partly filled flit while messages wait;
  credit returns at most one per flit.
* Credits: a WREQ_DATA pool of 128 beats and RSP_DATA and STRM_DATA pools of 96 against a credit
  round trip budgeted at about 47 cycles (42 beats at 0.9 per cycle). With the bring-up channel's
  lane skew (up to 159 UI, one module a cycle late), which adds about 12 cycles to every FDI-to-FDI
  crossing, the round trip measured by the TX bridge checker is 66 to 72 cycles per pool (chapter
  "Protocol layer", round-trip check); ``TMR_CREDIT_THRESHOLD`` 8 (its reset value).
* Retry: a 64-flit retry buffer against an ack round trip of about 40 cycles (FDI to FDI 14, ack
  placed in the next flit, 14 back, decode 2, plus up to ``TMR_ACK_INTERVAL`` when the reverse
  direction is idle): the buffer never fills in error-free operation, so ``pl_trdy`` stays high.
* Bridges: one message per cycle per class through each crossing queue (depth 8), write-data buffer
  and reorder buffer sustaining one beat per cycle.

Error cost. A corrupted flit costs the flits sent between it and the start of the replay: detection
(2), nak to the transmitter (about 14 to 18), replay read (2), about 35 flit times at most, plus
the replay of the flits in flight, which are the same slots. At one corrupted flit in 10,000 that is
about 0.35 % of throughput, under the 3 % target; a corrupted flit that carried an ack costs nothing
more, because acks are cumulative.

Retrain. The budget for a retrain that repairs one lane (RETRAIN, MBTRAIN.DATATRAIN at the current
rate, MBTRAIN.REPAIR, return to ACTIVE) is the sum of the LTSM's substate times with test-length
timers (chapter "Link training state machine"), plus the adapter's stall handshake (a few cycles)
and the replay of outstanding flits (at most ``retry_flits`` = 64 cycles). It must stay within 4,000
cycles.

Mixed pair (data-width conversion)
----------------------------------

Target: chapter "Protocol layer", section "Data-width conversion", DW22 (4 KB writes both ways on
a Baseband-DFE die A against an RF-control die B move data bytes per lclk cycle within 5 % of an
RF-control pair in the same test). Both pairs run F68 on 16 lanes at 4 GT/s: 32 bytes per word
strobe, a strobe every second lclk cycle, 16 bytes per cycle on the wire in each direction. The
difference is the RDI word: 32 bytes on an RF-control die (one strobe), 256 bytes on the
Baseband-DFE die (8 strobes, 16 cycles), and the 68-byte gearbox's granule ``G`` of 256 bytes on
both dies of the mixed pair (chapter "Die-to-die adapter", TG1), against 32 on an RF-control pair.

Budget of one WREQ_DATA credit (the pool of die B, 32 beats, limits A to B), measured with the
credit-loop trace (``dv/assertions/dnb_perf_trace.sv``, plusarg ``+PERF_TRACE``, which prints
``PERF_TRACE`` lines): test ``wconv_perf`` and its twin ``wconv_perf_rfctl``, seed 1, means over
the middle three quarters of each run, lclk cycles.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Stage (A to B)
     - RF-control pair
     - mixed pair
     - mixed, gearbox change tried and withdrawn
   * - W beat takes the credit to the partner's ingress write (packer, adapter, link, unpacker)
     - 52.5
     - 61.3
     - 55.3
   * - Ingress write to credit freed
     - 0.3
     - 0.3
     - 0.3
   * - Credit freed to the return taken by the partner's packer (threshold, packer stall)
     - 11.0
     - 21.7
     - 20.2
   * - Return taken to the credit counter (return flit over the link B to A)
     - 45.1
     - 88.8
     - 87.1
   * - **Credit round trip**
     - **108.9**
     - **172.1**
     - **162.9**
   * - Payload flit, FDI to FDI, A to B / B to A
     - 32.9 / 30.7
     - 54.4 / 60.5
     - 48.6 / 61.2
   * - Bytes per lclk cycle, A to B / B to A
     - 8.872 / 8.871
     - 5.776 / 6.077
     - 6.100 / 6.323

Where the cycles go:

* Both pairs are bound by the RF-control die's buffers, not by the wire: on the RF-control pair the
  16-flit retry buffer is full in 75 % of the cycles of each die (ack round trip about 92 cycles,
  16 flits at 0.175 flits per cycle) and the WREQ_DATA counter is empty in 52 %.
* The Baseband-DFE die's transmit path. The logical PHY takes a 256-byte word only at its first
  slice and sends it over 16 cycles, so a flit waits for the word in progress and then for its own
  word; the 68-byte transmit gearbox offers a word only when it is complete. It used to close a
  partial word with a PDS and zero fill after two cycles without a flit even while the PHY was
  still sending the word before, so the partial word left half empty: die A's wire was busy in
  99 % of the cycles, 912 of its 2,091 words carried a PDS, and every message toward B (W beats,
  B's acks, the credit returns for B's writes) queued behind zero bytes. A gearbox that closed a
  partial word only after the PHY had asked for a word and found none was tried (last column:
  624 of 1,890 words with a PDS, the wire busy in 94 %, flit FDI to FDI A to B 48.6 cycles
  instead of 54.4, seed 2 6.134 and 6.332 bytes per cycle) and withdrawn: after a link drop and
  retraining on the mixed pair the stream of die A stopped with traffic pending
  (``wconv_linkdrop``, 24 requests never completed), so the rule needs a condition that also
  holds when the PHY does not ask for a word. The shipped gearbox closes a partial word after two
  cycles without a flit, as before.
* The Baseband-DFE die's receive path. The logical PHY delivers a 256-byte word when its eighth
  slice is in, so a flit near the start of a word waits up to 16 cycles more than on an
  RF-control die (transmit gearbox to the partner's receive gearbox, B to A: 50.0 cycles against
  25.4).
* Die B's retry buffer. Its 16 flits wait for A's acks, whose round trip carries both of the
  above: the buffer is full in 67 % of the cycles, which limits B to A to about 16 flits per
  160 cycles (0.099 payload flits per cycle against 0.175 on the RF-control pair). While it is
  full, B's packer takes nothing, so the credit returns for A's writes wait in B as well (the
  return stage, 87 cycles against 45), and A to B is held by the credits (A's WREQ_DATA counter
  empty in 79 % of the cycles). While B's flit stream stops inside a 256-byte block, TG2 closes
  the block with a PDS and zero words: 31 % of B's words are zero, and flits that arrive meanwhile
  wait for the block's end.

The target is missed (chapter "Protocol layer", DW22, test ``wconv_perf``, a known failure: 5.78
and 6.08 bytes per cycle). What remains is
the round trip of the 256-byte RDI word (about 16 cycles at each of the Baseband-DFE die's transmit
and receive PHY, plus the zero fill of 256-byte blocks on die B) against the RF-control die's
16-flit retry buffer and 32-beat WREQ_DATA pool, which its own pair already uses to the limit.
Closing it needs a change outside the bridges and the gearboxes: a logical PHY that takes and
delivers RDI words in the slices of the strobe on a narrow link, or a retry buffer and WREQ_DATA
pool on the RF-control die sized for the mixed pair's round trip.

Measurement
-----------

Each target is measured by the top-level tests (two ``dnb_d2d_top`` instances of Baseband-DFE back
to back through the front-end and channel models with a 6-cycle channel); the tests fail when a
target is missed and print the measured value. There are no results yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - How it is measured
   * - 0.9 AXI data beats per cycle
     - A top-level throughput test drives 4 KB INCR writes (32 beats of 128 bytes) on both dies'
       ``s_axi`` at full rate with always-ready memory models on ``m_axi``; after a warm-up it
       counts W handshakes on each ``m_axi`` over a window of at least 10,000 lclk cycles and
       divides by the window.
   * - 85 % of raw lane bandwidth
     - The same test with ``s_axis`` saturated on both dies (TKEEP and TSTRB all ones,
       ``m_axis_tready`` high): counts the data bytes of W and stream beats delivered per direction
       in the window, divided by ``256`` bytes per cycle.
   * - 14 cycles FDI to FDI
     - A latency test on an idle link sends single stream beats spaced far apart and measures, with
       monitors on both FDIs, the cycles from the transmit FDI handshake of the flit carrying the
       beat's header to the receive FDI ``pl_valid`` of that flit (maximum over the beats).
   * - 32 cycles AXI to AXI
     - The same test measures from the ``s_axis`` handshake to the ``m_axis`` handshake of the same
       beat (``m_axis_tready`` high), in lclk cycles, maximum over the beats and over random
       ``aclk`` phases.
   * - 3 % at one corrupted flit in 10,000
     - The throughput test repeated with the channel model corrupting one flit in 10,000 at random
       (fixed seeds); the delivered W beats per cycle must be at least 97 % of the error-free
       result of the same seed and length; the scoreboard checks that no data is lost or duplicated.
   * - Retrain within 4,000 cycles
     - A retrain test with ``LINK_CTRL.TEST_TIMERS`` set fails one physical lane in the channel
       model while the link is ACTIVE, and measures from the adapter leaving ACTIVE to its return
       to ACTIVE with the lane repaired.
