Protocol TX bridge
==================

The protocol TX bridge (``rtl/tx_bridge/``, top ``dnb_tx_bridge``) takes the traffic that leaves
the die and turns it into the three message class streams of the flit packer: the requests of the
AXI4 subordinate port (AW, W, AR), the responses of the AXI4 manager port to the partner's requests
(B, R) and the AXI4-Stream input. It owns the tag tracker, the write-data buffer, the aclk-to-lclk
crossings of these messages and the available-credit counters of the partner's six receive pools.
It implements the requester and completer rules of the chapter "Protocol layer" that fall on the
sending side; the message layouts are those of the chapter "Flit and message formats" and the
crossings those of the chapter "Clocks, resets and crossings" (X1, X2, X3, X7 and the TX part of
X8).

Files: ``rtl/tx_bridge/*.sv`` and the file list ``rtl/tx_bridge/tx_bridge.f`` (after
``rtl/pkg/pkg.f``, ``rtl/pkg/dnb_reg_pkg.sv`` and ``rtl/common/common.f``). Bound checker:
``dv/assertions/dnb_tx_bridge_sva.sv``.

Structure
---------

::

   aclk                                                     | lclk
   s_axi AW --> ax_intake(AW) --tag--> tracker ------------- dnb_tracker_if --> RX bridge
            \-> W intake queue {tag, AWLEN}                 |
   s_axi W  --> w_path: framing by count -> WDB (RAM, bypass) -> W msg --> [X1 W ] --+
   s_axi AR --> ax_intake(AR) (rule check, reservation) ----> AR msg -> [X1 AR] --+  |
                                            AW msg ------------------> [X1 AW] --+--+--> REQ
   m_axi B  --> rsp_intake (stale filter) ------------------> B msg --> [X3 B ] --+
   m_axi R  --> rsp_intake ---------------------------------> R msg --> [X3 R ] --+-----> RSP
   s_axis   --> strm_intake (keep/strobe compression) ------> S msg --> [X2 S ] --------> STRM
                     link view (X7) <---------------------------------------- dnb_link_if
                     events (X8)    -----------------------------------------> evt_*, err_report
                                                                            credit counters
                                                                            <-- dnb_credit_if

.. list-table:: Modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``dnb_tx_bridge``
     - top: instances and the crossing queues (six ``dnb_fifo_async``, depth ``cfg.xing_depth``)
   * - ``dnb_tx_pkg``
     - crossing entry widths, link status word, event word, AXI rule check function
   * - ``dnb_tracker_if``
     - interface toward the RX bridge (section "Tracker interface")
   * - ``dnb_tx_link_view``
     - X7: lclk source of the link status word, aclk copy, ``link_lost`` and ``send_ok``
   * - ``dnb_tx_tracker``
     - both tag tables, write data-done flags, read lengths, reorder reservation check
   * - ``dnb_tx_tag_table``
     - free list and per-ID order of one direction
   * - ``dnb_tx_wconv_ax``
     - AW or AR width converter: bypass at ratio 1, else split into pieces of the partner's width
       (section "Data-width conversion")
   * - ``dnb_tx_ax_intake``
     - AW or AR acceptance, AXI rule check, AW/AR message
   * - ``dnb_tx_w_path``
     - W intake queue, framing by count, WLAST check, write-data buffer, W message
   * - ``dnb_tx_wdb``
     - write-data buffer: FIFO in a ``dnb_ram_1r1w`` with a two-entry prefetch register and bypass
   * - ``dnb_tx_rsp_intake``
     - m_axi B and R intake, B and R messages, manager-port completion reports
   * - ``dnb_tx_strm_intake``
     - s_axis intake, stream message, drop while the link is not usable
   * - ``dnb_tx_evt_cdc``
     - X8 (TX part): aclk event counts and the ERR_AXI_RULE report toward lclk
   * - ``dnb_tx_lclk``
     - lclk half: epoch check, credit check, AW-before-W order, class merge
   * - ``dnb_tx_credits``
     - the six ``dnb_credit_counter`` and the credit error report
   * - ``dnb_tx_msg_out``
     - one class output: round-robin merge (``dnb_rr_arb``) and two-entry output stage

Ports
-----

``dnb_tx_bridge #(parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE)``.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port group
     - Domain
     - Signals and meaning
   * - clock and resets
     - aclk
     - ``aclk``; ``a_rst_n``: aclk domain reset (synchronous, synchronized); ``ax_rst_n``: the
       crossing reset of the chapter "Clocks, resets and crossings" (RS2) synchronized into aclk,
       for the aclk side of every crossing cell and the aclk copy of the link status
   * - AXI4 subordinate AW, W, AR
     - aclk
     - full signal sets ``s_axi_aw*``, ``s_axi_w*``, ``s_axi_ar*`` as in the chapter "Top-level
       ports" (ID ``axi_id_w`` bits)
   * - AXI4-Stream input
     - aclk
     - ``s_axis_tvalid``, ``tready``, ``tdata``, ``tstrb``, ``tkeep``, ``tlast``, ``tid``,
       ``tdest``, ``tuser``
   * - AXI4 manager B and R (inputs of the manager port)
     - aclk
     - ``m_axi_bvalid``, ``bready``, ``bid`` (8 bits, the partner's tag), ``bresp``, ``buser``;
       ``m_axi_rvalid``, ``rready``, ``rid``, ``rdata``, ``rresp``, ``rlast``, ``ruser``
   * - ``dnb_tracker_if.tx trk``
     - aclk
     - tracker toward the RX bridge
   * - clock and resets
     - lclk
     - ``lclk``; ``l_rst_n``; ``lx_rst_n``: the crossing reset synchronized into lclk
   * - ``dnb_msg_if.src req_msg, rsp_msg, strm_msg``
     - lclk
     - class streams toward the packer, credit already consumed
   * - ``dnb_credit_if.dst credit_rx``
     - lclk
     - credit returns from the unpacker
   * - ``dnb_link_if.proto_in link``
     - lclk
     - link status (read only; passed on to ``dnb_tx_lclk``)
   * - ``dnb_link_if.proto_down link_down``
     - lclk
     - the bridge's one output of the link bundle, ``proto_down_req`` (see "Resets"); no
       submodule receives this modport, so the net has one driver with the hierarchy kept
   * - events and error report
     - lclk
     - ``evt_credit_error``, ``evt_axi_rule_error``, ``evt_stream_drop`` (one-cycle pulses, the
       ``ev_proto_t`` fields of the same names); ``err_report`` (``dnb_reg_pkg::err_report_t``,
       codes ``ERR_CREDIT_OVERFLOW`` and ``ERR_AXI_RULE``, ``more``: the further errors merged
       into the report)

All ready outputs are low while ``a_rst_n`` is asserted and for the first cycle after it (a
registered run flag gates them).

aclk side
---------

Link view (X7)
~~~~~~~~~~~~~~

The lclk side keeps the last word ``{link_up, width_mismatch, epoch}`` it sent. When the current
word differs and no word is in flight, it captures the current word and sends it through
``dnb_cdc_handshake``; aclk keeps the last word received (``link_up = 0`` while the crossing reset
is asserted). From that copy aclk derives:

* ``usable`` = ``link_up`` and not ``width_mismatch``; ``epoch`` = the copy's epoch;
* ``link_lost``: high in the first cycle in which the copy is not usable or shows another epoch,
  after a cycle in which it was usable (a registered previous value on ``a_rst_n``, so the clearing
  of the copy by the crossing reset also counts as a loss);
* ``send_ok`` = ``usable`` and not ``link_lost``: the only condition under which a request or a
  response is forwarded. Every forwarded message carries ``epoch`` into its crossing queue.

Consistency argument: lclk drops every queue head whose epoch differs from the link's, and every
head while the link is not usable. A request forwarded with epoch E while aclk saw ``(usable, E)``
can be dropped only if lclk has left ``(usable, E)`` since; because every fall of ``link_up``
increments ``epoch`` (chapter "Die-to-die adapter") and X7 delivers the latest word, aclk later
sees a different word, raises ``link_lost`` and marks the request's tag failed. So every request
dropped in lclk belongs to a tag that is answered SLVERR, and no request of an ended epoch reaches
the link of a later one.

AW and AR acceptance
~~~~~~~~~~~~~~~~~~~~

``dnb_tx_ax_intake`` serves both channels. ``AWREADY`` = a write tag is free, the AW queue has
space and the W intake queue has space (it always has while a tag is free); all three are
registers or functions of registers. A read first enters a two-entry register slice
(``dnb_skid_buffer``): ``ARREADY`` is the slice's registered ready (gated by the run flag), so it
depends on no AR input. The read instance of the intake acts on the slice head: it takes it when a
read tag is free, the AR queue has space, and either the read is answered locally or the RX bridge
shows at least ``min(ARLEN + 1, rob_beats)`` unreserved reorder slots (rule R2; long reads, R3).
The reservation compare and the rule check thus start from registers (the slice output and the
RX bridge's free count) and cost one aclk cycle of read latency; the slice passes one read per
cycle. ``WREADY`` (W intake queue not empty, buffer not full) and ``TREADY`` (stream queue space, or
the link not usable) are functions of registers as well.

At the handshake of the intake (for a read: the slice head taken) the tag is allocated. The AXI rule
check of the chapter "Protocol layer" (rules 1 to 5, lowest failing rule reported) runs on the
handshake cycle. A request is *forwarded* when ``send_ok`` is high and no rule fails: its AW/AR
message (2 units, every attribute, user and address zero-extended) is written into its queue on the
handshake edge, and for a read the handshake is also the reservation (``trk.rsv_*``). Otherwise the
tag is marked *local*; if the cause is the link (no rule error) it is also marked *failed*. A rule
error reports ``ERR_AXI_RULE`` with context ``{AXI ID, 000, write, rule}`` and one
``evt_axi_rule_error``.

W path and write-data buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every accepted AW (forwarded or local) pushes ``{tag, AWLEN}`` into the W intake queue
(``dnb_fifo_sync``, ``wr_tags`` deep: it holds at most one entry per busy tag). ``WREADY`` = the
queue is not empty and the write-data buffer has space, both from registers. Each beat gets the
tag at the queue head; the burst is framed by count (beat AWLEN is the last, rule W5). A WLAST that
disagrees anywhere in the burst gives one ``ERR_AXI_RULE`` report with rule 0 at the counted last
beat.

The beat enters ``dnb_tx_wdb`` with its tag, counted last flag, strobe-present flag, WUSER, WSTRB
and WDATA (1,176 bits in Baseband-DFE, 309 in RF-control). The buffer is ``wdb_beats`` deep in a
``dnb_ram_1r1w`` (``RDATA_HOLD`` and ``COLLISION_OLD_DATA`` off: a read never hits the address
written in the same cycle, since the RAM is then neither empty nor full) plus a two-entry prefetch
register. A beat that arrives while the RAM is empty and no RAM read is in flight goes straight
into the prefetch register (bypass); the RAM is read whenever it holds a beat and the prefetch
register will have room when the data arrives, so the output sustains one beat per cycle. The
buffer absorbs WREQ_DATA credit stalls: while the W crossing queue is full, beats keep entering
until the buffer is full.

At the buffer output a beat is discarded when its write is local or failed, or in a cycle without
``send_ok``; any other beat becomes a W message (header with tag, counted WLAST, strobe-present,
WUSER; D data units; S strobe units only when WSTRB is not all ones, zero otherwise) written with
the current epoch into the W queue. When the last beat of a write leaves the buffer (sent or
discarded) the tracker sets the write's *data-done* flag. A tag is never reused before its data
done, so the flags looked up by tag at the buffer output always belong to the write that owns the
beat.

Manager-port responses
~~~~~~~~~~~~~~~~~~~~~~

``BREADY`` and ``RREADY`` are high while their queue has space (rule M3). A B becomes a B message
(1 unit) and an R beat an R message (1 + D units; RLAST passed as received) with BID/RID as the
tag, when ``send_ok`` is high and the RX bridge does not mark the tag value as issued in an older
epoch (``trk.mgr_wr_stale[bid]``, ``trk.mgr_rd_stale[rid]``); otherwise the response is taken and
discarded (rule M4). Every B handshake and every R handshake with RLAST is reported one cycle later
on ``trk.mgr_b_done``/``mgr_r_done`` with the tag value, so that the manager port can clear its
issue table.

Stream input
~~~~~~~~~~~~

``dnb_tx_strm_intake`` builds the stream messages; ``dnb_tx_axis_split`` in front of it converts
the width toward a narrower partner (chapter "Protocol layer", section "Data-width conversion",
rules DW5, DW6 and DW19). Both read ``narrow_log2`` in aclk (n below; the TX bridge's aclk copy,
fixed while the link is usable); ``W`` is the local beat in bytes and ``P = W >> n`` the
partner's.

Ratio 1 (``n = 0``). ``TREADY`` = the stream queue has space, or ``send_ok`` is low (rule S4:
taken and discarded, one ``evt_stream_drop`` each). A transfer becomes a stream message written
on its handshake edge: header (TID, TDEST, TUSER zero-extended, TLAST, keep-present,
strobe-present), D data units, keep units only when TKEEP is not all ones, then strobe units only
when TSTRB is not all ones (in the place of the keep units when those are absent). The split is
bypassed by a multiplexer on ``TREADY``, the queue write and the message fields, with no register
and no cycle added.

Split (``n > 0``). A transfer accepted with ``send_ok`` high is loaded into a hold register with,
per piece ``j`` (byte lanes ``[j x P, (j + 1) x P)``), whether it has a kept byte and whether its
TKEEP and TSTRB bits are all ones: OR and AND trees over the 32-byte lane groups of the input, so
the piece stage has no reduction to do. The pieces to send are those with a kept byte; a TLAST
transfer without any sends its last piece, with TKEEP 0, to carry TLAST; a transfer with no kept
byte and no TLAST carries no data and sends nothing. Each cycle the lowest piece left is moved to
lanes ``[0, P)`` (compact form: a one-hot AND-OR over the ``2^n`` pieces, then a select by ratio)
and written into the queue with the transfer's TID, TDEST and TUSER, and TLAST on the last piece
sent. ``TREADY`` is high while nothing is held, and in the cycle that writes the last piece, so
whole-width transfers leave at one piece per cycle without a gap: ``s_axis`` takes one transfer
every ``2^n`` cycles at full width, and one per cycle when every transfer has a single piece to
send. The first piece is written one cycle after the handshake.

Message. Header as at ratio 1, keep-present when the piece's ``P`` TKEEP bits are not all ones
(strobe-present likewise); then ``d = dnb_pkg::data_units_narrow(cfg, n)`` data units, the keep
units, then the strobe units (``m = dnb_pkg::strb_units_narrow(cfg, n)`` each when present); the
units above the message are zero. The mask units are placed by a select among the positions of
the three ratios; the data units need none, since the piece is compact. The lclk side takes
``dnb_pkg::msg_units_narrow`` units of the entry (rule DW6).

Link loss. A held transfer is discarded when ``send_ok`` goes low or the aclk epoch differs from
the one it was accepted in (a quick link bounce): its remaining pieces are not written, one
``evt_stream_drop`` counts it, and ``TREADY`` is low in that cycle, so at most one drop is counted
per cycle. Pieces already written are stale in lclk and counted there one per piece (S4: the
piece is the transfer the partner would have seen). The specification leaves this case open; a whole
transfer is not recovered across a link loss in any case, and counting the discarded remainder
once keeps ``CNT_STREAM_DROP`` at the number of ``s_axis`` transfers that lost data in aclk.

Rate. One piece per aclk cycle is enough for any partner: it is one transfer of the partner's
width per cycle, the rate at which the partner's own ``m_axis`` delivers. Against RF-control
(``P`` = 32 bytes, a stream message of 5 to 7 units, 40 to 56 bytes) the mixed pair runs on 16
lanes at 4 GT/s at most, 8 GB/s or 16 bytes per 500 MHz lclk cycle: at most 0.4 stream messages
per lclk cycle, against up to one piece per aclk cycle from the split (2.5 times the link's rate
with equal clocks). The link, not the split, bounds a converted stream.

Reset. The hold flag and the pieces left are reset on ``a_rst_n``; the held payload is not.

Checks. ``dnb_tx_axis_split_sva`` (bound to every ``dnb_tx_axis_split``): the ``s_axis`` hold
rule; a piece offered with the queue not ready stays unchanged unless it is discarded or the link
stops being usable; the ratio within the width's range and stable while a transfer is held; pieces
in compact form; and no kept byte lost, duplicated, changed or reordered, with TLAST on the piece
that ends its transfer (a shadow queue of bytes and TLAST marks). The unit test
``wconv/axis_split_pack`` (section "Stream output" of the chapter "Protocol RX bridge" describes
the output half) decodes every stream message by the message format with the narrow lengths and
compares it with a split model written from rule DW19; it also checks ``TREADY`` and the drop
event in every cycle against the rules above, the message in the handshake cycle at ratio 1, and
one piece per cycle at full rate (printed and enforced: 1.000 pieces per cycle at ratio 1, 256
pieces in 257 cycles from the first handshake at ratio 4, 128 in 129 at ratio 2).

Run on this state (stream converters, with the ratio still tied to 0 at the top level, since the
TX link view does not carry ``narrow_log2`` yet): ``wconv/axis_split_pack`` seeds 1 to 4 and
``wconv/axis_split_pack_rfctl`` seeds 1 and 2 passed; 14 one-line faults planted by hand in the
two converters and the message build (TLAST on every piece, no TLAST carrier, empty pieces sent,
no overlap of the next transfer, discard not counted, epoch check removed, first piece only, mask
units misplaced; in the pack: TUSER of the last piece, TDEST ignored, no flush at a loss, filled
groups lost, a piece that fills held back, TLAST on a flush) were each caught by the test or the
checkers. At the top level (ratio 1) ``perf_stream`` (seeds 1, 2: payload 89.6 and 89.7 %, W 0.934
and 0.936, stream 0.856 and 0.857 beats per cycle, stream AXI to AXI 25.06 and 25.54 cycles, FDI
to FDI 14), ``strm_tdest`` and ``strm_tdest_rfctl`` (seeds 1, 2) passed with the figures of the
tree before the converters (``strm_tdest_rfctl`` compared line by line with a run of that tree;
``perf_stream`` with the figures recorded for it). Not run: a converted pair at the top level
(it needs the TX and RX sides of the conversion).

Crossings
---------

One ``dnb_fifo_async`` of depth ``cfg.xing_depth`` per message kind (the per-pool choice of X1 to
X3): AW, W, AR, B, R, stream. An entry is ``{epoch, message units}``; the unit count is derived
from the header in lclk. The queue writes are enables of cycles in which the queue's ``wr_ready``
is high (a function of the queue's registers only), so a write never waits and no combinational
path returns from the queue.

Depth. A queue of depth N moves at most N entries per pointer round trip, 8 cycles between equal
clocks (write 1, pointer synchronization 2 + 1, read 1, and back; ``dnb_pkg::XING_ROUND_TRIP``).
Every request and stream transfer carries at least one data beat (a W, R or stream message) in
one direction of the link, so no message kind is sustained faster than the link's beat rate: the
RDI bytes per cycle at ``max_rate`` over the bytes of one beat, and at most one entry per cycle.
``dnb_pkg::xing_min_depth`` is that rate times the round trip (at least 4, the smallest
``dnb_fifo_async``), and ``cfg_error`` rejects a depth below it, above 64 or not a power of 2:

* Baseband-DFE: 256 RDI bytes per cycle, 128-byte beats: one entry per cycle, depth 8;
* RF-control: 32 RDI bytes every second cycle at 4 GT/s, 16 bytes per cycle, 32-byte beats: half
  an entry per cycle, depth 4 (the crossing queues' flop storage is half of what depth 8 needs).

.. list-table:: Entry widths (bits)
   :header-rows: 1

   * - Queue
     - Content
     - Baseband-DFE
     - RF-control
   * - AW, AR
     - 2 units + epoch
     - 132
     - 132
   * - W
     - 1 + D + S units + epoch
     - 1,220
     - 388
   * - B
     - 1 unit + epoch
     - 68
     - 68
   * - R
     - 1 + D units + epoch
     - 1,092
     - 324
   * - stream
     - 1 + D + 2S units + epoch
     - 1,348
     - 452

Separate W and AR queues mean that an AR never waits behind W beats short of credit (rule P1);
the order between a write's AW and its W beats, which travel in different queues, is restored in
lclk (next section).

lclk side
---------

Epoch check. For each of the six queue heads (index = ``dnb_pkg::pool_e``): with the link not
usable (``link_up`` low, ``width_mismatch`` high, or the crossing reset asserted) or with an epoch
other than ``link.epoch``, the head is read and dropped (stream heads are counted as stream drops).

Credit check. ``dnb_tx_credits`` holds one ``dnb_credit_counter`` per pool (``MAX_CONSUME`` 1),
loaded with ``partner_pools`` at ``credits_load`` and usable from the next cycle until ``link_up``
falls; credit returns are added while loaded; ``saturate`` = ``raw_mode``. A head is eligible when
its pool's count is not 0. A pool error (sticky until the next load) rising gives one
``evt_credit_error`` and an ``ERR_CREDIT_OVERFLOW`` report with the lowest such pool in the
context. A consume needs a count of at least 1, so an error is always an overflow.

W after AW. ``aw_ahead`` counts the AW messages handed over minus the W bursts finished (W with
the last flag); a W head is eligible only while it is not 0. Because W bursts are in AW order and
the AW queue is in AW order, the head beat's AW has then been handed over; ARs and later AWs may
pass W beats that wait (rules W7, P1). ``aw_ahead`` is cleared while the link is not usable.

Merge and output. ``dnb_tx_msg_out`` per class: REQ merges AW, W, AR, RSP merges B, R
(``dnb_rr_arb`` among the eligible heads), STRM has one source. Each class has a two-entry output
stage: the output register toward the packer and a spare entry. While the spare entry is free,
the granted head is read, its credit consumed and the message loaded into the output register
when it is empty or being taken (the packer sees it the next cycle), else into the spare entry,
which refills the output register first. The read does not depend on the packer's ready (which
the packer computes combinationally in its arbiter), so no path runs from the packer's
arbitration through the credit counters and queue reads in one cycle. One message per class per
cycle is sustained. While the link is not usable nothing is loaded. A message already in the
output stage stays there until the packer takes it as long as ``link_up`` is high (the crossing
reset or a width mismatch alone never withdraws a message the running packer may be taking, rule
P4); when ``link_up`` falls both entries are emptied (their credits are void: the counters are
reloaded at the next link up), and every stream message emptied this way is counted as a stream
drop. A request that leaves this way after the crossing reset has
risen reaches the partner in the ending epoch; the partner discards its response (rule M4).

Events and error reports (X8, TX part)
--------------------------------------

aclk accumulates AXI rule errors (AW, AR, WLAST; up to three per cycle) and stream drops in
saturating 7-bit counts and keeps the oldest pending ERR_AXI_RULE report. Whenever the
``dnb_cdc_handshake`` is idle and something is pending, one word crosses and the counts restart.
lclk adds the counts (and its own stream drops) to pending counts and emits one pulse per cycle
per count while it is not zero. Every AXI rule error is an ERR_AXI_RULE report, so a word's rule
count n is also the number of reports it merges: the word's report leaves with ``more`` = n - 1
(``dnb_tx_evt_cdc`` output ``rule_report_more``), and the first-error capture counts every one of
them (chapter "Register map", "First-error capture"); a saturated count (127) short-counts
``CNT_AXI_RULE_ERR`` and the capture alike. ``err_report`` is registered: a credit overflow (lower
code) wins over an AXI rule report of the same cycle, which then adds itself and its ``more`` to
the credit report's ``more``.

Resets
------

``a_rst_n`` resets the aclk logic (tracker, buffers, intakes); ``l_rst_n`` the lclk logic
(credits, merge, output registers); ``ax_rst_n`` and ``lx_rst_n`` every crossing cell and the aclk
copy of the link status. While ``lx_rst_n`` is asserted and ``l_rst_n`` is not, the aclk side is in
reset: the lclk side treats the link as not usable and drives ``link_down.proto_down_req``
(registered) so that the LSM takes the link down (rule E8). If the RX bridge also sees the crossing
reset, only one of the two bridges may drive ``proto_down_req``; this bridge does.

Tracker and the per-ID order
----------------------------

The split between the bridges: the **tracker** (TX bridge) owns the tags, the per-ID acceptance
order and the per-tag status; the **RX bridge** owns the response data (B table, reorder buffer),
decides when a response is returned on ``s_axi``, returns it and releases the tag.

Per direction, ``dnb_tx_tag_table`` keeps for every tag: busy, original ID, *head* (the tag is
the oldest outstanding request of its ID and direction), a successor pointer with a valid flag
(the next younger request of the same ID), *local* and *failed*. The lists of the chapter "Protocol
layer" (T1) are these head flags and successor pointers; the tail of an ID is found by comparing
the new request's ID with every busy tag that has no successor (a parallel compare over flops), so
no per-ID table of ``2^axi_id_w`` entries is needed. Free tags come first from a counter of
never-used tags (0, 1, .., in order after reset) and then from a FIFO of released tags, so no
search is needed (W2). A release hands the head flag to the successor. At ``link_lost`` every busy
forwarded tag becomes failed (rule E3; the tracker keeps this flag instead of the acceptance epoch,
which is equivalent and does not alias when the 4-bit epoch wraps).

Tracker interface
~~~~~~~~~~~~~~~~~

``dnb_tracker_if #(CFG)``, modports ``tx`` (tracker) and ``rx`` (RX bridge), and ``mon``. All
signals are in aclk.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Signal
     - From
     - Meaning
   * - ``link_usable``, ``epoch``
     - TX
     - aclk copy of the link status (X7): link up and widths equal; epoch. The RX bridge uses
       this copy for its aclk epoch checks (rule E1), so that its acceptance of a B or R and the
       tracker's failed marking see the same instant.
   * - ``link_lost``
     - TX
     - the first cycle that sees a loss (the failed flags are set on its edge)
   * - ``wr_busy[t]``
     - TX
     - write tag t is outstanding
   * - ``wr_head[t]``
     - TX
     - t is the oldest outstanding write of its original ID
   * - ``wr_local[t]``
     - TX
     - t was never forwarded (link not usable at acceptance, or an AXI rule error): no B will come
       from the link
   * - ``wr_failed[t]``
     - TX
     - t is answered SLVERR because of the link: accepted while the link was not usable (and no
       rule error), or forwarded and outstanding at a link loss. A forwarded failed tag may still
       have a real B in the B table (one that arrived before the loss)
   * - ``wr_data_done[t]``
     - TX
     - every W beat of t has been taken on ``s_axi`` and has left the write-data buffer
   * - ``wr_id[t]``
     - TX
     - original AWID (``axi_id_w`` bits)
   * - ``wr_alloc_valid``, ``wr_alloc_tag``
     - TX
     - this tag was allocated in the previous cycle (its vector bits and ``wr_id`` are valid now;
       it may be head at once)
   * - ``wr_promote_valid``, ``wr_promote_tag``
     - TX
     - a release made this tag head (its predecessor's release was in the previous cycle)
   * - ``wr_done_valid``, ``wr_done_tag``
     - TX
     - ``wr_data_done`` of this tag rose this cycle
   * - ``wr_release_valid``, ``wr_release_tag``
     - RX
     - the B of this tag was returned (the ``s_axi`` B handshake); only for a busy head tag, at
       most one per cycle
   * - ``rd_busy``, ``rd_head``, ``rd_local``, ``rd_failed``, ``rd_id``
     - TX
     - as for writes
   * - ``rd_len[t]``
     - TX
     - ARLEN of read tag t (of the piece as sent, for a split read)
   * - ``narrow_log2``
     - TX
     - aclk copy of the ratio code (X7), fixed while ``link_usable`` is high
   * - ``wr_piece_last[t]``
     - TX
     - write tag t is the last piece of its original AW (1 for an unsplit write; 0 for a free tag)
   * - ``rd_conv[t]``
     - TX
     - ``conv_rd_t`` of read tag t: ``piece_last``, the piece's ``size``, ``burst`` and
       ``addr_lo`` (address bits [6:0]), the original's ``orig_size``; written at allocation,
       valid while the tag is busy
   * - ``mgr_rd_conv[v]``
     - RX
     - ``conv_mgr_t`` of the ``m_axi`` read issued with ID v: ARLEN, ARSIZE, ARBURST and ARADDR
       bits [6:0], written at the AR issue; the TX bridge's R intake compacts the read's beats by
       it
   * - ``rd_alloc_valid``, ``rd_alloc_tag``, ``rd_promote_valid``, ``rd_promote_tag``
     - TX
     - as for writes
   * - ``rd_release_valid``, ``rd_release_tag``
     - RX
     - the R beat with RLAST of this tag was returned; only for a busy head tag
   * - ``rob_free``
     - RX
     - unreserved reorder-buffer slots (a register)
   * - ``rsv_valid``, ``rsv_tag``, ``rsv_slots``
     - TX
     - the AR handshake of a forwarded read: it reserves ``rsv_slots`` = ``min(ARLEN + 1,
       rob_beats)`` slots for ``rsv_tag``; never more than ``rob_free`` shows in that cycle. The
       RX bridge subtracts it from ``rob_free`` on that edge and frees the tag's remaining
       reservation at its release. Local reads reserve nothing.
   * - ``mgr_wr_stale[v]``, ``mgr_rd_stale[v]``
     - RX
     - 256 bits each: the manager port's issue table holds tag value v from an older epoch; a B
       (R) with ID v from ``m_axi`` is discarded
   * - ``mgr_b_done``, ``mgr_b_done_tag``
     - TX
     - an ``m_axi`` B handshake with this ID happened in the previous cycle (discarded or not)
   * - ``mgr_r_done``, ``mgr_r_done_tag``
     - TX
     - an ``m_axi`` R handshake with RLAST and this ID happened in the previous cycle

Timing contract: every signal driven by the tracker is a register, except ``link_lost`` (a
function of registers) and ``rsv_*`` (the AR handshake). An event of cycle n (allocation, release,
link loss, last beat out of the buffer) shows in every status vector from cycle n + 1; the promote
and done events of cycle n + 1 name exactly the bits that changed on that edge, so a vector read
and an event of the same cycle always agree. A release of cycle n makes its successor head from
n + 1; the released tag's bits are 0 from n + 1; the tag can be allocated again in cycle n + 1 at
the earliest (busy again from n + 2).

What the RX bridge does with it
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

B return. The RX bridge keeps per write tag a *B arrived* flag, set when a B message of the
current epoch (``trk.epoch``, ``trk.link_usable``) names a busy, non-local, non-failed tag (other B
messages are message errors, rule W9), cleared at the release. A write tag t is *ready* when::

    wr_head[t] && wr_data_done[t] && (B_arrived[t] || wr_local[t] || wr_failed[t])

It is returned with BID = ``wr_id[t]`` and BRESP/BUSER from the B table when B arrived, else
SLVERR and BUSER 0; the B handshake is ``wr_release``. A failed tag without a real B counts once as
``slverr_wr``; a local tag with ``wr_failed`` clear is an AXI rule error (already counted by the
TX bridge) and is not counted again.

R return. Per read tag the RX bridge knows whether the first beat is in the reorder buffer. A read
tag t is *ready* (can start its burst, rule R6) when ``rd_head[t]`` and (first beat present or
``rd_local[t]`` or ``rd_failed[t]``). A local read returns ``rd_len[t] + 1`` SLVERR beats; a failed
read returns the beats present, then SLVERR beats up to ``rd_len[t] + 1``; RID = ``rd_id[t]``. The
handshake of the beat with RLAST is ``rd_release``.

Finding ready tags. Readiness changes only on these events, each of which names its tag: a B or
first R beat arriving (RX side), ``*_alloc`` (a new tag, head at once when its ID had none; a local
read is then ready at once), ``*_promote`` (head moved) and ``wr_done`` (data done). The RX bridge
can push a tag into its ready FIFO on each event whose condition then holds (rule T3), checking
for several events on one tag in one cycle. The exception is ``link_lost``: it can make many heads
ready at once. For that case, and as the simplest complete method, the RX bridge may instead pick
from the vector ``ready & ~already_queued`` with a priority encoder split over two stages (64 bits
in the shipped configurations), masking a picked tag until its release shows in the vectors.

Manager port. The RX bridge keeps its issue table per tag value (rule M4), sets ``mgr_*_stale[v]``
for every entry issued in an older epoch, and clears an entry on ``mgr_b_done``/``mgr_r_done``. It
must not issue a new request with a tag value still marked stale.

Data-width conversion
---------------------

This section is the TX bridge's part of the chapter "Protocol layer", section "Data-width
conversion" (rules DW1 to DW22). The ratio code reaches aclk in the link status word (X7):
``link_word_t`` carries ``narrow_log2`` and ``partner_tags`` (the partner's RSP_HDR pool) besides
``link_up``, ``width_mismatch`` and ``epoch``; both are sent as 0 while the link is down, so they
change in the same word as ``link_up``. The aclk copies are ``a_narrow_log2`` (read by the AW and
AR converters, the W path through its descriptors, the R intake, the tracker and the stream
intake) and ``a_partner_tags``. At ratio 1 every converter below is a multiplexer on the existing
path: no register, no cycle, the same beats and messages as before.

AW and AR converters (``dnb_tx_wconv_ax``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One instance sits between ``s_axi`` AW and the AW intake, one between the AR register slice and
the AR intake. With ``a_narrow_log2 = 0`` and nothing held, the request goes straight to the
intake (``in_ready`` = the intake's ready). Otherwise the converter takes the request into a plan
register (``in_ready`` = nothing held, or the last piece leaving this cycle) and offers its
pieces from registers, one per cycle:

* the plan is made on the input cycle: the AXI rule check of the original (the intake repeats it
  on what it receives, so a rule breaker, passed unsplit, is still answered locally with its rule
  number), the split decision ``AxSIZE > log2(P)``, and the one or two piece descriptors (address
  bits [11:0], AxLEN, AxBURST, original beats covered, wrap mask) with the piece count (1; 2 for
  a WRAP of more than 16 narrow beats that does not start at its region's start; AxLEN + 1 for
  FIXED). Arithmetic is on the 12-bit page offset; the upper address bits are the original's;
* a piece handshake decrements the count; the last piece can take the next request on the same
  edge, so INCR originals (one piece each) pass at one per cycle;
* ``out_piece_last``, the W path descriptor ``conv_w_t`` (original beats of the piece minus 1,
  first beat address bits [6:0], original AWSIZE, FIXED flag, wrap mask, ``chunk_log2`` =
  log2 of the partner's beat bytes) and the read record ``conv_rd_t`` go with each piece;
* ``out_stale``: the plan was made in another epoch or at another ratio than the current one
  (the link went down and came back while a request was being split). The intake then answers
  the piece locally as if the link were not usable (failed, SLVERR), so a piece planned for one
  partner never reaches another, and the merge answers the original SLVERR.

The AW intake allocates a write tag per piece and pushes ``{tag, conv_w_t}`` into the W intake
queue; the tracker records ``wr_piece_last`` and, for reads, ``rd_len`` (the piece's ARLEN),
``rd_conv`` and the reservation ``min(piece beats, rob_beats)``. Both converters add one aclk
cycle of request latency when the ratio is not 1.

Tag limit toward a narrower partner. The tag tables take ``limit_on`` (``a_narrow_log2 != 0``)
and a limit, ``min(wr_tags, partner_tags)`` for writes and ``min(rd_tags, partner_tags)`` for
reads (rule DW15): the fresh-tag counter stops at the limit, and a released tag at or above it
that reaches the head of the free FIFO is moved to its tail in a cycle without a release (the
FIFO has ``TAGS + 1`` entries, so it is never full). Tags taken before the link came up narrow
(answered locally) may be above the limit; they are passed over while the limit holds. The
elaboration check of ``dnb_tx_bridge`` keeps ``pool_rsp_hdr`` at most ``wr_tags`` and
``rd_tags``, which makes the partner's pool a lower bound of its tag counts.

W path
~~~~~~

Each ``s_axi`` W beat belongs to the piece at the W intake queue head. The beat's address is the
descriptor's first address for the piece's first beat, else the address kept from the previous
beat (INCR: aligned address plus ``2^AWSIZE``; WRAP: the same within the wrap mask; FIXED: the
same address); it is kept modulo 128 bytes. The beat covers the chunks from
``(address mod W) >> chunk_log2`` to that of its last byte; a chunk counter walks them, one per
cycle, and pushes each chunk into the write-data buffer in compact form: the chunk's offset is a
whole number of quarter beats, so the data and strobes pass one 4-to-1 multiplexer and a mask of
the lanes above the narrow width. ``WREADY`` is high only in the cycle of the beat's last chunk
(a function of registers: the chunk counter, the beat address and the queue head); AXI4 keeps the
beat stable while it waits. A narrow beat per cycle is the W path's rate, so a 4 KB write at
ratio 4 takes 128 cycles, while the narrow link moves at most 32 bytes per lclk cycle (the
RF-control link at 4 GT/s: 16). The strobe-present flag is computed on the compact strobes (the
partner-width bits), and each buffer entry keeps its ratio code, so the W message is built with
its strobe units right after the ``P / 8`` data units. The framing counts the piece's original
beats; the WLAST check runs over the original (its count ends with the last piece), so a split
write reports a wrong WLAST once, as before. Every narrow beat is one entry of the write-data
buffer and of the W crossing queue, and ``data_done`` names a piece's tag when its last narrow
beat leaves the buffer.

Manager-port R intake
~~~~~~~~~~~~~~~~~~~~~

Toward a narrower partner the R intake compacts ``RDATA`` by each beat's address before the R
message (``1 + data_units_narrow`` units, the data already in the low units) is written: per
partner read tag a burst-started flag (reset, set by a beat without RLAST, cleared by RLAST) and
the next beat's address (datapath). The first beat takes ``mgr_rd_conv[RID].addr_lo``; every beat
computes the next address from ARSIZE, ARBURST and, for WRAP, ``(ARLEN + 1) << ARSIZE``. Bursts of
different IDs may interleave on ``m_axi`` R, beats of one ID arrive in order (AXI4), so one
register per tag suffices. The path from ``m_axi_rid`` through the record and the chunk select to
the crossing queue is one aclk cycle of logic; at ratio 1 the multiplexer passes ``RDATA``.

lclk side
~~~~~~~~~

The unit count of a W, R or stream entry follows ``link.narrow_log2``: ``1 + d`` data units plus
``m`` mask units per flag, with ``d`` and ``m`` of ``data_units_narrow`` and ``strb_units_narrow``
(a three-way select of constants, fixed while the link is up). An entry written at one ratio and
read at another belongs to an ended epoch and is dropped by the epoch check.

Design decisions of the conversion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* WRAP stays one WRAP piece when its *narrow beat count* ``(AxLEN + 1) x 2^AxSIZE / P`` is at most
  16 (a length times the ratio of the request's size to the partner's beat, not of the two bus
  widths; a WRAP narrower than the local beat is split less).
* Tag limit toward a narrower partner (DW15): keeping the local tag count would not work: the
  partner's manager port drops any tag at or above its own count (M4), so the wider die would
  hang requests on tags 8 and above when facing RF-control.
* A split exclusive access is sent with AxLOCK = 0 (DW13), the behaviour of a subordinate without
  exclusive support, so that it can never be EXOKAY and the write is not half performed as an
  exclusive.
* Non-last pieces release their tags when merged (DW14), which the RX bridge implements; without
  it a FIXED burst of 16 beats could not run through the 8 tags left toward RF-control.

Link loss and local answers
---------------------------

While the link is not usable (and at the loss), AW and AR are accepted as usual (W1, R2 without a
reservation) and marked local and failed; their W beats are taken and discarded; the RX bridge
answers them SLVERR in per-ID order (rule E4). At a loss, forwarded outstanding tags become failed;
beats of failed writes still in the buffer are discarded; messages already in the crossing queues
are dropped in lclk by the epoch check. Stream transfers are taken and discarded while the link is
not usable, and those in the queues are dropped in lclk; all are counted (S4). Responses from
``m_axi`` are taken and discarded while ``send_ok`` is low.

Latency and throughput
----------------------

Latency with empty buffers: s_axis handshake to the stream queue write, the handshake edge itself
(1 aclk edge); s_axi W handshake to the W queue write, 2 aclk edges (bypass into the prefetch
register, then the queue); AW/AR/B/R: the handshake edge. The crossing shows the entry at the head
2 to 3 lclk cycles later, and the class output register adds 1 lclk cycle. The smoke test (below)
measured at most 3.98 lclk cycles from the s_axis handshake to ``strm_msg.valid`` (budget: bridge 2
plus crossing 4).

Throughput: one message per class per lclk cycle and one W beat per aclk cycle. REQ carries 33
messages per 4 KB write of 32 beats (Baseband-DFE), so the bridge alone allows 0.97 W beats per
cycle; measured 0.971 W beats per lclk cycle for 64 back-to-back 4 KB writes with the packer always
ready and credits returned after 40 cycles.

Bound checker
-------------

``dnb_tx_bridge_sva`` (bound to ``dnb_tx_bridge``): AXI4 and AXI4-Stream handshake rules on every
input channel (valid held until ready, payload stable); an allocated tag was free; outstanding
tags (counted from the handshakes and releases) never exceed ``wr_tags``/``rd_tags`` and equal the
busy flags; a release names a busy head; head, failed and data-done flags only on busy tags; a
reservation never exceeds ``rob_free``; every credit count stays within 0 .. the loaded pool and a
credit is consumed only when available; ``credits_load`` only with ``link_up``; class outputs hold
while waiting with the link usable and carry the unit count of their header; W beats never reach
the packer before the AW of their write, and an AW's tag is not reused before its last W beat.

What was run
------------

In a scratch folder outside the repository, for both shipped configurations:
``verilator --lint-only -Wall`` with ``lint/verilator.vlt`` and ``slang -f lint/slang.f`` on a
wrapper that brings every interface signal out (no warning from the files of this unit; the
remaining Verilator warnings come from ``dnb_pkg`` and ``dnb_reg_pkg``); Yosys ``read_slang -D
SYNTHESIS``, ``proc``, the latch and undriven selections and ``check -assert`` of
``scripts/elab.sh`` (no problem found); ``verible-verilog-format --verify``. A directed smoke test
(Verilator, assertions on, the common cells' bound checkers included, random initial values) with
a packer model, a credit-return model and an RX-bridge model that releases tags in per-ID order:
mixed traffic with backpressure, AXI rule errors, WLAST mismatch, requests while the link is down,
a new epoch, 4 KB write throughput, stream latency, stale manager responses, a Raw-format credit
overflow, and a link loss under traffic; 8 seeds, lclk slower and faster than aclk, and a
one-credit header pool. It is not part of the project's test suite; the unit's tests are written
from the specification separately. Nothing was synthesized or timed.

Top-level runs (two-die testbench, assertions and the bound checkers on, Verilator, seeds 1 to 3
each): Baseband-DFE ``wr_4k_throughput`` (0.958 to 0.960 beats per cycle A to B, 0.994 to 0.997 B
to A), ``perf_stream`` (payload 88.6 to 88.9 % at 0.90 W and 0.875 stream beats per cycle; the
FDI-to-FDI and AXI-to-AXI latency targets are missed, 26 and 37 cycles), ``rd_random_both``,
``mixed_both`` and ``strm_tdest`` passed with the pools of 64 R and stream beats; RF-control
``rd_random_both_rfctl``, ``mixed_both_rfctl``, ``strm_tdest_rfctl``, ``retrain_traffic_rfctl``
and ``linkdrop_rd_rfctl`` passed. The credit round trip printed by this unit's checker
(``LATENCY credit round trip``) is summarized in the chapter "Protocol layer", round-trip check.
``aclk_reset_traffic_rfctl`` found the withdrawal of offered messages at the crossing reset (fixed
as described under "Merge and output").

Crossing depth 4 in RF-control (``cfg.xing_depth``, section "Crossings"): every RF-control top-level
test (50 tests, 120 seeds), every Baseband-DFE top-level test (22 tests, 40 seeds) and the four
tests of the mixed pair (5 seeds) passed on all their seeds. ``pm_l1`` seed 3 had failed at depth 4
before its entry check waited for a settled entry (section "Power management" of the RX bridge's
chapter gives the cause); ``pm_late_rsp``, which makes the same wake on purpose, also passed with
the depth 8 in RF-control (scratch build), and failed there in all three seeds with the message of
the depth-4 failure when its entry wait was the one ``pm_l1`` used before (``LSM_STATE`` = L1
alone). Synthesis of RF-control with depth 4 (``make synth CONFIG=rfctl BUILD=<build> JOBS=1``,
flat): 343,743 cells (397,847 at depth 8), 60,665 um2, 53,586 flip-flops (63,590 at depth 8), 45
macros, ``check`` 0 problems, Yosys 17 min 51 s, 1.4 GB; worst setup slack at WC +425.9 ps, TNS 0
(``s_axi_awlen[3]`` to ``u_tx_bridge.u_evt_cdc.rule_acc_q``, aclk; +458.8 ps at depth 8). The
throughput of RF-control at depth 4 was not measured (no RF-control throughput test).

Data-width conversion runs. ``make lint BUILD=build JOBS=2`` passed (56 checks, both shipped
configurations, the three test configurations, every testbench target and the new ``tests_wconv``
target, Verible's format check). The unit test ``tx_wconv_w`` (``make test BUILD=build JOBS=1
TESTS=tx_wconv_w``, seeds 1 to 3) passed: 400 random writes per ratio code 0, 1 and 2 (867 and 1,419
pieces at ratio codes 1 and 2), and 2,048 narrow beats of 4 KB writes at ratio 4 in 2,048 cycles
(1.000 narrow beats per cycle); two planted faults (the first chunk of a beat taken as 0; a WRAP of
16 narrow beats split) were caught, the RTL then restored. Top-level runs at ratio 1 of this branch
(``make test BUILD=build JOBS=3 TESTS=...``; the runner's Baseband-DFE build timed out at its
30-minute compile limit on the loaded machine, so that build was finished with the runner's make
command and its binary run by hand with each test's arguments; the RF-control seeds after
``axi_rule_rfctl`` were also run by hand on the runner's build): RF-control ``axi_rule_rfctl``
(seeds 1 to 3), ``linkdrop_rd_rfctl``, ``linkdrop_wr_rfctl``, ``mixed_both_rfctl`` and
``rd_random_both_rfctl`` (seeds 1, 2) passed; Baseband-DFE ``wr_random_both``, ``wr_4k_throughput``,
``perf_stream``, ``rd_random_both``, ``mixed_both``, ``linkdrop_wr`` and ``linkdrop_rd`` (seeds 1,
2) passed with the figures of before: ``wr_4k_throughput`` 0.958 (A to B) and 0.994 (B to A) W beats
per cycle on both seeds; ``perf_stream`` payload 89.6 to 89.7 % per direction at 0.934 to 0.936 W
and 0.856 to 0.857 stream beats per cycle, stream FDI to FDI 14 and AXI to AXI 25.06 and 25.54 lclk
cycles. The test configurations (``mixed_both_m1x64``, ``_m2x16``, ``_m4x16``) were not run (their
builds were stopped). On a scratch integration of this branch with the RX-bridge, stream and
verification branches of the conversion (not part of this branch), the mixed-pair tests
``wconv_wr_rd``, ``wconv_linkdrop`` and ``wconv_stream`` (seed 1, Verilator error limit raised)
printed TEST PASSED with the scoreboard's checks of every byte, response and stream transfer
(``wconv_wr_rd``: 239 writes of die A became 555 pieces at die B, 191 reads 382 pieces); the only
assertions that failed were the flit packer checker's ``a_input_len``, ``a_flit_rules`` and
``a_flit_full``, which compute message lengths at the local width (``dnb_pkg::msg_units``) and so
reject every narrow message; ``wconv_perf`` missed its target: 5.78 (A to B) and 6.08 (B to A) bytes
per lclk cycle against 8.46 (95 % of the RF-control pair's 8.90), with credit round trips of 186 to
221 lclk cycles on the mixed pair against about 100 to 112 on the RF-control pair
(``axi_rule_rfctl``, same checker), so the cause lies in the link's round trip of the mixed pair,
not in the converters, whose rate is one narrow beat per aclk cycle; not found within this change.

Known limitations
-----------------

* AW and AR messages, the stream message and the rule checks are formed
  combinationally from the AXI inputs on the handshake cycle (a 12-bit add for the 4 KB rule, a
  128-bit AND for the keep and strobe compression). Not timed.
* The queue writes assert valid only in cycles with the queue's ready high. There is no
  combinational loop (the queues' ready outputs are functions of registers), but valid is not
  independent of ready in the letter of the handshake rule.
* A credit is consumed when the message is loaded into the class output stage, at least one cycle
  before the packer takes it; the stage always hands it over unless the link goes down, when the
  counters are reloaded anyway. At link down the output registers withdraw their valid (the
  packer then takes nothing, rule P4); the crossing reset alone never withdraws it.
* The credit error flag is sticky until the next ``credits_load``: at most one event and one report
  per pool per link up.
* Event counts saturate (7 bits in aclk, 9 in lclk); counts are lost only if aclk runs far faster
  than lclk for long.
* The manager-port stale flags are two vectors of ``wr_tags`` and ``rd_tags`` bits from the RX
  bridge, looked up by BID/RID; an ID not below the tag count is discarded as stale.
* The tail lookup compares the new ID with all busy tags (``wr_tags`` comparators of
  ``axi_id_w`` bits) instead of per-ID head and tail tables; the behaviour is that of rule T1.
* A local or failed write's SLVERR waits for its beats to leave the write-data buffer, also when
  beats of earlier writes wait there for credit (latency only).
* The REQ merge is plain round robin: while ARs stream, W beats get every other REQ slot.
* Unused common-cell outputs (two ``dnb_fifo_sync`` counts and a ``wr_ready`` that cannot be low)
  sink into signals named ``unused_*`` with the attribute ``(* maybe_unused *)``, which Verilator
  and slang both honour.
* Data-width conversion: the AW and AR converters plan a request on its input cycle (the AXI
  rule check, 13-bit shifts and subtractions, the piece muxes) from the ``s_axi`` AW inputs or
  the AR slice; the ``m_axi`` R compaction looks up the read record and the next-beat address by
  RID on the handshake cycle. Neither was timed. At ratio 1 they are multiplexers on the former
  paths.
* Data-width conversion: each write-data buffer entry and W crossing entry holds one narrow beat
  at the local width (the buffer's depth counts narrow beats, DW21); a narrower RAM per ratio was
  not built.
* Data-width conversion: the tag limit toward a narrower partner takes the partner's RSP_HDR pool
  as its tag count (DW15); the parameter exchange carries no tag count.
