Protocol RX bridge
==================

The protocol RX bridge (``rtl/rx_bridge/``, top ``dnb_rx_bridge``) takes the messages that the
flit unpacker extracts from the received flits and turns them into traffic on the die's ports: the
partner's requests on the AXI4 manager port (AW, W, AR), the responses to this die's own requests
on the AXI4 subordinate port (B, R, in per-ID order) and the partner's stream on the AXI4-Stream
output. It owns the six ingress buffers (their sizes are the receive credit pools), the credit
release into credit-return messages, the lclk-to-aclk crossings of the messages, the manager port's
issue tables, the B table and the read reorder buffer. It implements the rules of the chapter
"Protocol layer" that fall on the receiving side (M1 to M4, W8, W9, R1 to R7, T2 to T4, C3 to C5,
U3, U4, S2, S3, E1 to E7); the message layouts are those of the chapter "Flit and message formats"
and the crossings those of the chapter "Clocks, resets and crossings" (X4, X5, X6 and the RX part
of X8). The tag tracker that it reads belongs to the TX bridge (unit chapter "Protocol TX bridge",
section "Tracker interface").

Files: ``rtl/rx_bridge/*.sv`` and the file list ``rtl/rx_bridge/rx_bridge.f`` (after
``rtl/pkg/pkg.f``, ``rtl/common/common.f`` and ``rtl/tx_bridge/tx_bridge.f``, whose package
``dnb_tx_pkg`` and interface ``dnb_tracker_if`` it uses). Bound checkers:
``dv/assertions/dnb_rx_bridge_sva.sv`` and ``dv/assertions/dnb_rx_deq_sva.sv``.

Structure
---------

::

   lclk                                                  | aclk
   req_rx  --+--> AW entry -> ingress AW (RAM x2) --> [X4 AW] --> ax_issue(AW) --> m_axi AW
             +--> W  entry -> ingress W             --> [X4 W ] --> w_issue ----> m_axi W
             +--> AR entry -> ingress AR            --> [X4 AR] --> ax_issue(AR) --> m_axi AR
   rsp_rx  --+--> B  entry -> ingress B             --> [X5 B ] --> b_return ---> s_axi B
             +--> R  entry -> ingress R             --> [X5 R ] --> rob -> r_return -> s_axi R
   strm_rx ----> S  entry -> ingress S              --> [X6 S ] --> strm_out ---> m_axis
                 each ingress drain frees a credit                  issue tables (stale tags)
                 credit_return ---------------------> cred_msg       <-> dnb_tracker_if (TX)
                 drain_ok <------------------------- evt_cdc (X8) <--- aclk view, events
                 evt_*, err_report <-----------------'

.. list-table:: Modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``dnb_rx_bridge``
     - top: instances and the six crossing queues (``dnb_fifo_async``, depth ``cfg.xing_depth``)
   * - ``dnb_rx_pkg``
     - entry layouts of the ingress buffers and crossings, aclk view and event word, error contexts
   * - ``dnb_rx_conv_place``
     - data-width conversion: a compact beat placed into the byte lanes of its address
       (m_axi W, s_axi R)
   * - ``dnb_rx_r_pack``
     - data-width conversion: R beats of split reads packed into the original beats; others pass
   * - ``dnb_rx_lclk``
     - lclk half: class demux into entries, the six ingress buffers, drain, credit release, lclk
       message and credit errors
   * - ``dnb_rx_ingress``
     - one ingress buffer: two banks of ``dnb_ram_1r1w``, two writes and one read per cycle,
       two-entry prefetch register, bypass when empty
   * - ``dnb_rx_credit_return``
     - pending credit counts of the six pools, threshold and timer, credit-return message
   * - ``dnb_rx_ax_issue``
     - m_axi AW or AR issue: epoch check, stale-tag wait, output register
   * - ``dnb_rx_w_issue``
     - m_axi W issue: W issue queue of AWLENs, beats behind their AW, zero-strobe completion
   * - ``dnb_rx_issue_table``
     - manager-port issue table of one direction (``wr_tags`` or ``rd_tags`` tag values: issued,
       stale)
   * - ``dnb_rx_tag_pick``
     - two-stage round-robin pick of one ready tag from a tag vector
   * - ``dnb_rx_b_return``
     - B intake and B table, ready vector, s_axi B output, write tag release
   * - ``dnb_rx_rob``
     - read reorder buffer: R intake, slot RAM, free slots, per-tag lists, reservation count
   * - ``dnb_rx_r_return``
     - s_axi R return: burst pick, beat issue (real or SLVERR), output queue, read tag release
   * - ``dnb_rx_strm_out``
     - m_axis output register
   * - ``dnb_rx_evt_cdc``
     - X8 (RX part): aclk events, link-loss count and reports toward lclk, the aclk view back to
       the lclk drain, event pulses and the error report register

Ports
-----

``dnb_rx_bridge #(parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE)``.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port group
     - Domain
     - Signals and meaning
   * - clock and resets
     - aclk
     - ``aclk``; ``a_rst_n``: aclk domain reset (synchronized); ``ax_rst_n``: the crossing reset
       of the chapter "Clocks, resets and crossings" (RS2) synchronized into aclk, for the aclk
       side of every crossing cell
   * - AXI4 manager AW, W, AR (outputs of the manager port)
     - aclk
     - ``m_axi_awvalid``, ``awready``, ``awid`` (``dnb_tx_pkg::MGR_TAG_W`` = 8 bits: the partner's
       tag), ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awlock``, ``awcache``, ``awprot``,
       ``awqos``, ``awregion``, ``awuser``; ``m_axi_wvalid``, ``wready``, ``wdata``, ``wstrb``,
       ``wlast``, ``wuser``; ``m_axi_ar*`` as AW
   * - AXI4 subordinate B and R (outputs of the subordinate port)
     - aclk
     - ``s_axi_bvalid``, ``bready``, ``bid`` (``axi_id_w`` bits), ``bresp``, ``buser``;
       ``s_axi_rvalid``, ``rready``, ``rid``, ``rdata``, ``rresp``, ``rlast``, ``ruser``
   * - AXI4-Stream output
     - aclk
     - ``m_axis_tvalid``, ``tready``, ``tdata``, ``tstrb``, ``tkeep``, ``tlast``, ``tid``,
       ``tdest``, ``tuser``
   * - ``dnb_tracker_if.rx trk``
     - aclk
     - tracker of the TX bridge: tag status vectors, releases, reorder reservation, manager-port
       stale flags and completion reports
   * - clock and resets
     - lclk
     - ``lclk``; ``l_rst_n``; ``lx_rst_n``: the crossing reset synchronized into lclk
   * - ``dnb_msg_rx_if.dst req_rx, rsp_rx, strm_rx``
     - lclk
     - messages completed by the flit unpacker, up to two per class and cycle, no backpressure
   * - ``dnb_msg_if.src cred_msg``
     - lclk
     - credit-return messages toward the packer's CRED input
   * - ``dnb_link_if.proto_in link``
     - lclk
     - link status (``link_up``, ``epoch``, ``width_mismatch``, ``raw_mode``; the TX bridge drives
       ``proto_down_req``)
   * - control
     - lclk
     - ``credit_timer`` (``TMR_CREDIT_RETURN``, ``dnb_reg_pkg::TIMER_W``), ``credit_threshold``
       (``TMR_CREDIT_THRESHOLD``, ``dnb_reg_pkg::LIMIT_W``); ``partner_axi_data_w``: the
       partner's protocol data width from training (``status_phy_t.partner.axi_data_w``)
   * - events and error report
     - lclk
     - ``evt_msg_error``, ``evt_credit_error``, ``evt_slverr_wr``, ``evt_slverr_rd`` (one-cycle
       pulses, the ``ev_proto_t`` fields of the same names); ``err_report``
       (``dnb_reg_pkg::err_report_t``, codes ``ERR_MSG_RSVD``, ``ERR_CREDIT_OVERFLOW`` and
       ``ERR_LINKDOWN_SLVERR``, ``more``: the further errors merged into the report)

Every valid output is a register, reset by its domain reset; the bridge has no ready output.

lclk side
---------

Demux and entries
~~~~~~~~~~~~~~~~~

``dnb_rx_lclk`` sorts the messages of each class by type: AW, W and AR of REQ, B and R of RSP,
stream beats of STRM, each into the ingress buffer of its pool (index = ``dnb_pkg::pool_e``). A
message of another type in a class, and an AW or AR whose tag is not below ``cfg.wr_tags`` or
``cfg.rd_tags`` (rule M4), is a message error. Each message is reduced to its *entry*,
the fields the aclk side needs: AW and AR keep their two units; a W beat keeps WSTRB (all ones when
the message had no strobe units), WDATA and ``{WUSER, last, tag}``; a B keeps ``{BUSER, BRESP,
tag}``; an R beat ``{RDATA, RUSER, RRESP, last, tag}``; a stream beat ``{TSTRB, TKEEP, TDATA,
TUSER, TDEST, TID, TLAST}`` with the masks restored to whole vectors (keep units before strobe
units; all ones when absent). The two messages of one pool in a cycle go to ingress slots 0 and 1
in arrival order. On a link whose partner is narrower (``link.narrow_log2 = n > 0``; chapter
"Protocol layer", section "Data-width conversion", DW5 and DW6) a W, R or stream message carries
the partner's beat (the unpacker's lengths follow ``n``), and its entry is built in *compact form*:
the ``DW >> n`` data bits from unit 1 in the low bits of the data field, the ``DW/8 >> n`` strobe
or keep bits from the unit after the data units (keep, then strobe, for a stream beat) in the low
bits of the mask fields, every higher bit 0; an absent mask is all ones in its low ``DW/8 >> n``
bits only. The field positions per ratio are constants; the ratio (fixed while the link is up)
selects among them with one AND-OR level, so the entries of ratio 1 are the former ones. The
ingress buffers, crossing queues and credits count one narrow beat per entry (DW21).

While the link is not usable (``link_up`` low, ``width_mismatch`` high, or the crossing reset
asserted) the buffers and the pending credit counts are held empty. While the widths mismatch and
the link is up, every received message is dropped and counted as a message error, and
``ERR_WIDTH_MISMATCH`` (context: ``partner_axi_data_w``) is reported once per link up, in the first
cycle without another report of this unit (its code is the highest of them; rule E7). Each
refused message is an error of its own: the lclk report of a cycle names the first and carries
the message errors and credit errors of that cycle beyond it as further errors
(``report_more``).

Ingress buffers
~~~~~~~~~~~~~~~

``dnb_rx_ingress`` holds ``DEPTH`` = the pool size entries in two banks of ``dnb_ram_1r1w`` (entry
n in bank n mod 2, so the two entries of one cycle never meet in one bank; ``RDATA_HOLD`` and
``COLLISION_OLD_DATA`` off: a read never hits the address written in the same cycle, since the
buffer is then not full), plus a two-entry prefetch register. While the whole buffer is empty an
arriving entry is offered at the output in the same cycle (bypass) and, if not taken, kept in the
prefetch register; arrivals also go straight into the prefetch register while the RAM holds nothing
and no RAM read is in flight. The RAM is read whenever it holds an entry and the prefetch register
will have room when the data arrives, so one entry leaves per cycle. An entry that finds the buffer
full is dropped: a credit error (``ERR_CREDIT_OVERFLOW``, context the pool; possible only in Raw
format after a corrupted credit return, rule U4).

.. list-table:: Ingress buffers and crossing entries (bits)
   :header-rows: 1

   * - Pool
     - Entry (without epoch), Baseband-DFE / RF-control
     - Depth, Baseband-DFE / RF-control
     - Crossing entry (with epoch), Baseband-DFE / RF-control
   * - WREQ_HDR (AW)
     - 128 / 128
     - 32 / 8
     - 132 / 132
   * - WREQ_DATA (W)
     - 1,177 / 313
     - 128 / 32
     - 1,181 / 317
   * - RREQ_HDR (AR)
     - 128 / 128
     - 32 / 8
     - 132 / 132
   * - RSP_HDR (B)
     - 26 / 26
     - 64 / 8
     - 30 / 30
   * - RSP_DATA (R)
     - 1,051 / 283
     - 96 / 32
     - 1,055 / 287
   * - STRM_DATA (stream)
     - 1,329 / 369
     - 96 / 32
     - 1,333 / 373

Drain and credit release
~~~~~~~~~~~~~~~~~~~~~~~~

Each buffer drains one entry per cycle into its crossing queue, written with ``{link.epoch,
entry}`` in a cycle in which the queue's ``wr_ready`` is high and ``drain_ok`` is high. Every entry
that leaves frees one credit of its pool (rule C3). ``dnb_rx_credit_return`` adds it to the pool's
pending count; a return is due when a pending count reaches ``min(T, max(1, pool / 2))`` (``T`` =
``credit_threshold``, 0 acting as 1; the limits are registered copies) or when a count is non-zero
and ``credit_timer`` cycles have passed since the last return was taken (the timer restarts at the
first pending credit of an idle period). When due and no message waits, the six counts are loaded
into the message register (one unit, type 7) and leave the pending counts; the message holds until
the packer takes it (rule C5). Link down clears the counts and the message (rule E2).

Power management. Credits keep being freed while the adapter drains for a PM entry: messages still
arrive (for the die that asked, the responses to its last requests may come after its transmit
side has been idle for ``PM_IDLE_CYCLES``), and their credit return is taken by the packer but
waits at the FDI while ``pl_trdy`` is low. Its FDI ``lp_valid`` then wakes the link from L1.IDLE
or L2.IDLE right after the entry, as pending transfers do (chapter "Die-to-die adapter",
transition table; chapter "Protocol layer"), and the link enters again after the idle time.
Nothing is lost or reordered. In test ``pm_l1``, seed 3, with depth 4 in RF-control, die B's
return of two RSP_HDR credits (freed by B messages that arrived about 45 cycles after its last
flit) became due by the timer in ACTIVE.PM_WAIT, 4 cycles after its ``LM_PM_REQ``, waited at the
FDI through the entry, and woke the link in the first cycle of L1.IDLE, 576 cycles later.

``drain_ok``: the lclk side drains only while the aclk view of the link, returned through the
event crossing, shows the link usable in lclk's current epoch. Without it, an entry written just
after a new link up could reach aclk before aclk's own view (crossing X7, through the TX bridge)
has seen the new epoch, and aclk would drop it as an entry of an ended epoch: a request of the
partner or a response to this die would be lost and its tag would hang. With it, every entry that
reaches aclk carries an epoch that aclk has seen, so the rule "drop what differs from my epoch"
(E1) is exact. The ingress buffers absorb the wait at link up (a few cycles; the partner's credits
bound the occupancy).

Crossings
---------

One ``dnb_fifo_async`` of depth ``cfg.xing_depth`` per message kind (X4: AW, W, AR; X5: B, R; X6:
stream), written in lclk on ``lx_rst_n``, read in aclk on ``ax_rst_n``: 8 in Baseband-DFE, 4 in
RF-control, the smallest power of 2 that keeps the configuration's top rate across the pointer
round trip (``dnb_pkg::xing_min_depth``; the reason is in the TX bridge's chapter, section
"Crossings"). The queue writes are enables of cycles with ``wr_ready`` high, so no combinational
path returns from a queue. A shallower queue fills sooner behind a slow ``m_axi`` or ``m_axis``;
the ingress buffer behind it then holds its entries, and their credits are freed (and returned)
later, never lost.

aclk side
---------

Every aclk module uses the tracker's copy of the link status (``trk.link_usable``, ``trk.epoch``,
``trk.link_lost``), so that its acceptance of an entry and the tracker's failed marking see the
same instant. At each queue head, an entry is *current* when the view is usable, shows no loss in
this cycle, and has the entry's epoch; any other entry is read and dropped (rule E1).

Manager port (completer side)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dnb_rx_ax_issue`` (one for AW, one for AR) loads a current head into the channel's output
register when the register is free or handing over, the head's tag value is not marked stale by the
issue table (rule M4: it then waits at the head until the old response has come back, the only
cross-epoch wait), and, for AW, the W issue queue has two free places. ID = the tag, every other
attribute as received (rule M1); AW and AR keep their queue order (M2). A request presented on the
channel stays until its handshake, also across a link loss; it is then marked *old*, its handshake
makes its tag value stale, and no request of the new epoch is loaded before it has gone (so that
the stale flag is set before the next head is compared with it).

``dnb_rx_issue_table`` (one per direction) holds an issued flag and a stale flag per tag value
below the tag count of its direction (parameter ``TAGS``: ``cfg.wr_tags`` or ``cfg.rd_tags``; 64
in Baseband-DFE, 8 in RF-control). The lclk half drops an AW or AR whose tag is not below that
count as a message error (rule M4), so only the tag's low bits index the table. The AW (AR)
handshake sets issued, and stale for an old request; ``trk.link_lost`` makes
every issued entry stale; the TX bridge's completion report (``trk.mgr_b_done``, ``mgr_r_done``:
the B handshake, the R handshake with RLAST, one cycle later) clears both. ``trk.mgr_wr_stale`` and
``mgr_rd_stale`` are the stale flags: the TX bridge discards responses of those IDs. A stale flag
instead of the epoch of issue cannot alias when the 4-bit epoch wraps.

``dnb_rx_w_issue``: every AW handshake pushes its AWLEN into the W issue queue (``dnb_fifo_sync``,
16 deep). W beats from the W queue head are issued only for the write at the head of this queue,
so a beat never runs ahead of its AW's handshake (M2); the burst is framed by count (beat AWLEN
carries WLAST). WSTRB is all ones when the message had no strobe units. One beat per cycle.

At a link loss (rule E5) the W issue queue holds the writes whose AW has had its handshake; the AW
in the output register, if any, will have it. ``old_count`` counts these writes (the oldest queue
entries: at the loss all entries, then the old AW when it hands over). While it is not zero, the
head write's remaining beats are issued with WSTRB = 0, WDATA = 0, WUSER = 0 and WLAST on the last,
so the completer fabric sees every started burst complete and writes nothing more. W, AW and AR
entries of the old epoch still in the queues are dropped at the heads; old B and R responses are
discarded by the TX bridge through the stale flags; reads already issued complete on ``m_axi``.

Requester side: B return
~~~~~~~~~~~~~~~~~~~~~~~~

``dnb_rx_b_return`` reads the B queue every cycle (a B never waits, which is what keeps the RSP
credits flowing). A current B that names a busy write tag, not local, not failed and without a B
yet, is stored in the B table (BRESP, BUSER, flops) and marks the tag *arrived* (rule W8); any other
current B is a message error (``ERR_MSG_RSVD``, context type and tag; rule W9).

A write tag is ready when ``wr_head`` (oldest of its ID), ``wr_data_done`` (all W beats taken on
``s_axi``) and (arrived, or ``wr_local``, or ``wr_failed``). The ready vector, without the tags
already picked, goes into ``dnb_rx_tag_pick``: stage 1 registers the vector, stage 2 picks the
lowest ready tag above the last one taken, else the lowest (two prefix-OR picks, as in
``dnb_rr_arb``), one per cycle. This is the priority pick over the tag vector that the tracker
contract offers instead of ready FIFOs (rule T3's event-driven search): no vector is scanned in
sequence, and a link loss that fails many tags at once is handled the same way. The pick loads the
B output register: BID = ``wr_id``, BRESP and BUSER from the table when the B arrived, else SLVERR
and 0. The B handshake is ``trk.wr_release`` (rule T4); a picked tag stays masked until its
release, after which the tracker clears its flags. A failed tag answered without a real B counts
one ``slverr_wr``; a local tag that is not failed (an AXI rule error, counted by the TX bridge) is
not counted.

Requester side: reorder buffer and R return
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dnb_rx_rob`` holds ``rob_beats`` slots of ``{RDATA, RRESP, RUSER}`` (1,042 bits in Baseband-DFE,
274 in RF-control) in one ``dnb_ram_1r1w``. Free slots come from a counter of never-used slots,
then from a FIFO of returned slots; each tag has a list (head slot, tail slot, beat count) and each
slot a successor pointer (rule R1). A current R beat is accepted when it names a busy read tag
that is forwarded, not failed, has a reservation and has received fewer than ARLEN + 1 beats; it
is written into a free slot and appended to its tag's list. Any other current beat, or an RLAST
that disagrees with the count, is a message error (the count wins; rule R7). The head waits only
when no slot is free, which only a read longer than the buffer can cause (rule R3: its later beats
reuse the slots its returned beats free); otherwise the response queue drains without waiting
(rule R5). ``trk.rob_free`` is the unreserved count (a register): the AR handshake of a forwarded
read subtracts ``trk.rsv_slots`` on its edge; each beat returned releases one reserved slot while
no more than ``rob_beats`` of the read's beats remain.

``dnb_rx_r_return``: a read tag is ready when ``rd_head`` and (its first beat is in the buffer, or
``rd_local``, or ``rd_failed``); ``dnb_rx_tag_pick`` picks one, which becomes the active burst when
the previous one has issued its last beat, so bursts never interleave (rule R6). Each cycle with
room in the two-entry output queue issues one beat of the active burst: the next beat from the
buffer when one is there (RAM read, the slot is free at once), else the R queue head when it is an
acceptable beat of the active tag (bypass, rule R6: the reorder buffer accepts it without a slot, a
RAM write or a list entry, and a datapath register holds it for the output queue), else, for a local
or failed read, a beat with RRESP = SLVERR, RDATA = 0, RUSER = 0; otherwise the burst waits. Beats
of one tag arrive in order, so with nothing buffered for the active tag the head is its next beat.
The first beat of a burst bypasses the buffer too when no burst is active and no tag is picked: a
queue head that is an acceptable beat of a head tag with nothing buffered and not picked (so no beat
of it has arrived yet) starts its burst directly (*direct start*: the tag is marked picked and
becomes the active burst with ARLEN beats left, and the beat is issued in the same cycle). While a
burst is active and no tag is picked, such a head beat is *staged* instead (rule R6b): it goes into
a one-beat register (``stg_data_q``, with its tag, last flag and reservation flag), the reorder
buffer takes it as a bypass (no slot, RAM write or list entry) and the tag is marked picked. In the
first cycle without an active burst, with room in the output queue, the staged beat is issued and
its tag becomes the active burst with ARLEN beats left; the pick waits (``take`` is held off while a
beat is staged, and so is a direct start), so the staged burst follows the active one back to back.
Its later beats arrive behind it and go into the buffer or bypass as for any active burst. Otherwise
the first beat goes into the buffer, the tag becomes ready and the pick starts the burst (rule R6b).
Bursts never interleave either way (rule R6a). RID = ``rd_id``, RLAST on beat ARLEN (counted). A
failed read thus returns the beats it has, then SLVERR beats (rule E3); a local read returns ARLEN +
1 SLVERR beats (E4, and the AXI rule errors of the TX bridge). The R handshake with RLAST is
``trk.rd_release``. A failed read with at least one SLVERR beat counts one ``slverr_rd``.

Dequeue interface. Beside the binary active tag (``act_tag_q``) the return engine keeps its
one-hot copy (``act_oh_q``, loaded with the same enable; the staged tag has one too), and reads
the active tag's ``has_beat``, ``rd_local`` and ``rd_failed`` through it, one AND-OR per vector.
The reorder buffer receives it as ``deq_onehot``: the dequeue decode of the per-tag lists is one
bit per tag and the check for the tag's last buffered beat one AND-OR over the tags whose count
is 1. The head slot of the dequeue tag is a register of the reorder buffer (``deq_slot_q``), a
copy of the table entry ``hslot_q[deq_tag]``: the return engine announces the next active tag
in the cycle it loads it (``deq_load``, with ``deq_load_onehot`` selected by registers only: the
staged tag, else the pick, else the R queue head), the reorder buffer then loads the copy from
the table, or takes the slot written in that cycle when the tag's list is empty and a beat of it
is stored; afterwards it follows every update of that tag's entry (a store into an empty list, a
dequeue). The return engine never names the tag it dequeues in the same cycle. The slot RAM's
read address, the free FIFO's write data and the successor lookup of a dequeue thus start from a
register, and no binary tag register drives the selects of the 64:1 multiplexers of the lists.
The copies add no cycle: beat issue, bypass, direct start and staging are as described above.

Stream output
~~~~~~~~~~~~~

``dnb_rx_strm_out`` reads the stream queue head: a head of the current epoch (aclk view usable,
no loss in this cycle, the same epoch) is a piece for ``dnb_rx_axis_pack``; other heads are read
and dropped (S4). ``dnb_rx_axis_pack`` holds the ``m_axis`` output register (TID, TDEST, TUSER cut
to the local widths; rule S2) and, toward a narrower partner, packs the partner's transfers into
transfers of the local width (chapter "Protocol layer", section "Data-width conversion", rule
DW20). It reads ``trk.narrow_log2`` (n below; fixed while the link is usable); ``P = W >> n`` is
the partner's beat in bytes. ``m_axis_tready`` low holds the queue, the STRM ingress buffer and,
through the credits, the partner (S3).

Ratio 1 (``n = 0``). Each piece is loaded into the output register when the register is empty or
being taken: the load condition, the register and the one cycle from the queue head to ``TVALID``
are those of a pair of equal widths; the packing logic is bypassed by its selects.

Pack (``n > 0``). Beside the output register a partial transfer is kept: the number of pieces
filled, the 32-byte lane groups filled, TID, TDEST and TUSER of its first piece, and data, TKEEP
and TSTRB per lane group, written only in the groups of the slot that a piece takes. Of a piece
only lanes ``[0, P)`` are read (compact form), so whatever the restore of absent masks in lclk
leaves above them does not matter. For a current head:

* same TID and TDEST as the partial (or no partial), no TLAST and not the ``2^n``-th piece: it is
  placed in its slot (lanes ``[k x P, (k + 1) x P)`` for slot k) and taken at once, also while
  ``m_axis`` stalls;
* with TLAST, or the ``2^n``-th: the partial with the piece goes to the output register when that
  is empty or being taken (TLAST the piece's, TUSER the first piece's);
* another TID or TDEST: the partial goes to the output register first (TLAST 0; data, TKEEP and
  TSTRB zero in the lanes not filled: null bytes); in the same cycle the piece starts the next
  partial, unless it has TLAST, which waits one cycle for the output register.

TID and TDEST are compared in their 8-bit message fields, so pieces of two streams of the partner
are never merged even where the local widths would cut them to the same values. Every piece takes
a slot, one with TKEEP 0 too: the lanes of a packed transfer are the partner's transfers in their
order, and a null transfer of the partner stays null bytes.

Link loss. When the aclk view stops being usable or shows a loss, the partial transfer goes to the
output register as it stands (TLAST 0) before any later piece; until it has left, no piece is
placed, and the lane groups it filled are recorded, so a ratio change of the next link up cannot
move its bytes. Its bytes have left the queue as a transfer on ``m_axis`` has, and are delivered
as that one is (a presented transfer stays until its handshake). The specification leaves this
case open; delivering rather than discarding also makes the transfers on ``m_axis`` a function of
the pieces and the losses alone, whatever the backpressure.

A partial transfer waits for the next piece of its stream, a piece of another stream or a loss;
there is no time-out. A partner stream that needs its last bytes delivered without more data ends
its packets with TLAST (or sends multiples of the local width).

Credits. The partner counts STRM_DATA credits in its own narrow beats (DW21), and each narrow
beat is one message, one ingress buffer entry and one crossing queue entry, as in a pair of equal
widths: the entry frees its credit when it leaves the ingress buffer into the crossing queue
(C3), before any packing. The pack runs after the crossing queue in aclk, takes one queue entry per
piece and holds no entry: the partial and the output register are outside every pool. Its only
effect on the queue is the read enable, low while the output register is full and not taken, as
at ratio 1. So one credit returns per narrow beat received, the pool occupancy is the ingress
buffer's as before, and a partial transfer never holds a credit (it cannot block the partner's
next piece that would complete it).

Throughput. Pieces are taken at one per cycle while ``m_axis`` takes one transfer per cycle or
none is completed: ``2^n`` pieces per ``m_axis`` transfer of full width, one piece per cycle in
all. A change of stream costs no cycle (the flush and the next piece's placement share one), except
when the first piece of the new stream has TLAST (one cycle, in which the output register is busy
anyway).

Reset. Output valid, pieces filled, lane groups filled and the pending flush are reset on
``a_rst_n``; the payload registers are not.

Checks. ``dnb_rx_axis_pack_sva`` (bound to every ``dnb_rx_axis_pack``): the ``m_axis`` hold
rule, the ratio within the width's range, and no kept byte of an accepted piece lost, duplicated,
changed or reordered on ``m_axis``, with TID, TDEST and TSTRB kept and TLAST on the transfer that
ends the piece's packet (a shadow queue of bytes and TLAST marks). The unit test
``wconv/axis_split_pack`` drives the stream queue head with the partner's transfers in compact
form (the lanes above ``P`` filled with garbage half the time, as the restore of absent masks may
leave them), entries of ended epochs, link losses and quick bounces, and compares every ``m_axis``
transfer with a pack model written from rule DW20 and the rules above; at ratio 1 it requires a
current head to be loaded whenever the output register is free, and at full rate one piece taken
per cycle and the last transfer one cycle after its last piece (enforced).

Run on this state: the unit test (Baseband-DFE seeds 1 to 4, RF-control seeds 1 and 2) and the
ratio-1 top-level tests ``perf_stream``, ``strm_tdest`` and ``strm_tdest_rfctl`` passed with
unchanged figures, and planted faults of the pack were caught (chapter "Protocol TX bridge",
section "Stream input", lists them). A converted pair was not run at the top level.

Link loss and epochs
--------------------

At the first aclk cycle that sees the loss (``trk.link_lost``): the tracker marks outstanding
forwarded tags failed; the B return answers them (real B if it had arrived, else SLVERR) in per-ID
order once their W beats are taken; the R return completes failed reads with SLVERR beats; the
manager port completes started bursts with zero strobes and marks its issued tags stale; every
queue head of the old epoch is dropped. In lclk the ingress buffers, pending counts and the credit
message are cleared when ``link_up`` falls (rule E2). Requests accepted while the link is not usable
are local and failed in the tracker and answered SLVERR the same way (rule E4).

``dnb_rx_evt_cdc`` counts the requests that fail at each loss (forwarded, outstanding, not failed
yet, and for writes without a real B) from the two tag vectors in two pipeline stages (16-tag
population counts, then their sum) and reports ``ERR_LINKDOWN_SLVERR`` with that number.

Data-width conversion
---------------------

The rules are those of the chapter "Protocol layer", section "Data-width conversion" (DW1 to
DW22); this section gives the RX bridge's part. A die converts only ratios that leave its beat at
least 256 bits wide (``dnb_rx_pkg::conv_ratios``: Baseband-DFE 1, 2, 4; RF-control 1, where the
merge registers below are not built). Beat addresses are tracked modulo the widest beat
(``CONV_ADDR_W = 7`` bits, ``dnb_rx_pkg::conv_next_addr``: INCR from the aligned address, WRAP
within ``(AxLEN[3:0] + 1) << AxSIZE`` bytes, FIXED the same address), which is all that lane
placement and original-beat boundaries need. ``dnb_rx_conv_place`` moves a compact beat into the
``DW >> n``-bit slot of its address (slot ``addr[log2(DW/8)-1 : log2(DW/8) - n]``), strobes
likewise, zero elsewhere: one AND-OR level over at most 1 + 2 + 4 candidates per bit; at ratio 1
it is the identity.

*Completer side* (DW17, DW18). AW and AR are issued as they arrive. Every AW handshake pushes
``{AWADDR[6:0], AWSIZE, AWBURST, AWLEN}`` into the W issue queue; ``dnb_rx_w_issue`` keeps the
address of the next beat of the head write (the first beat at AWADDR, each next one by the burst
rules) and places every real W beat (data and strobes) by it before the W output register, using
``trk.narrow_log2``. Zero-strobe completion beats are zero anyway. At each AR handshake the bridge
writes ``trk.mgr_rd_conv[ARID]`` (ARLEN, ARSIZE, ARBURST, ARADDR[6:0]; a register per partner tag,
written with the handshake, so the record is in place before any R beat of that read can return),
from which the TX bridge compacts the R beats.

*Requester side, B merge* (DW14). ``dnb_rx_b_return`` picks write tags as before (head of their
ID, data done, B arrived or local or failed). A tag with ``trk.wr_piece_last`` low is a piece that
is not the last of its original AW: it goes through the B output register like any other but
without ``s_axi_bvalid``, is released at once (the tracker frees it; its successor in the ID list,
the next piece, becomes head), and stores the merge so far in the per-ID merge registers: a flag
(reset), BRESP (the worst of the pieces so far: DECERR > SLVERR > OKAY > EXOKAY, EXOKAY only if
every piece gave EXOKAY, ``dnb_rx_pkg::resp_merge``), BUSER of the first piece, and whether a
piece was answered SLVERR because of the link. The pieces of one AW are consecutive in their ID's
list (DW11), so each ID has at most one original in merge; the next piece becomes head only after
the previous one's release edge, so its pick sees the stored merge. The last piece's B carries the
merged BRESP and the first piece's BUSER, and its handshake releases its tag; ``slverr_wr`` counts
the original once. Registers per ID: ``2**axi_id_w`` x (1 + 2 + ``axi_user_w`` + 1) flops (5,120
in Baseband-DFE). At ratio 1 ``wr_piece_last`` is all ones and the path is the former one (the
merge flag is never set), with no added cycle.

*Requester side, R packing* (DW14, DW16). The ratio each read tag was accepted with is captured
from ``trk.narrow_log2`` at its allocation (``trk.rd_alloc_valid``), so that a read answered after
a link loss (when the aclk copy may have changed) is packed by the ratio it was split for. When
``dnb_rx_r_return`` starts a burst it loads the tag's record (``trk.rd_conv``, ratio, ARLEN[3:0])
and, for every beat it issues, the beat's address; each output-queue entry carries
``dnb_rx_pkg::r_conv_t`` (ratio, piece_last, ARSIZE of the piece and of the original, address).
``dnb_rx_r_pack`` then takes the queue head: a beat of ratio 0 passes to ``s_axi`` R as it is, the
same cycle (the former path, with a multiplexer in front of the R outputs); a beat of a converted
read is placed by its address and ORed into the beat being packed (RRESP merged as for B, RUSER of
the first narrow beat); the narrow beat whose last byte ends an ``orig_size`` block, or that is the
last of its piece, moves the packed beat into the output register, with RLAST when it is the last
beat of a piece with ``piece_last``. An original beat is returned the cycle after its last narrow
beat; the packer takes one narrow beat per cycle while the output register is free, so an
original beat of ``k`` narrow beats takes ``k`` cycles (the narrow link's rate). A piece's tag is
released at the ``s_axi`` handshake of the original beat that holds its last narrow beat. Failed
and local pieces give SLVERR narrow beats with data 0, packed the same way, so the original gets
``ARLEN + 1`` beats with RLAST on the last (DW14, link loss).

Rule R6a holds for the original: while the active burst is a piece that is not the last of its
original, and after it until the next burst starts, ``dnb_rx_r_return`` lets only a tag of that
ID start (pick, direct start and staging are masked by ID; the next head of that ID is the next
piece, allocated in order and answered locally if allocated after a link loss, so the wait always
ends). Reads of other IDs wait meanwhile; this never happens at ratio 1.

``CNT_LINKDOWN_SLVERR``, ``slverr_wr``, ``slverr_rd`` and the link-loss report count originals: a
split request is counted by its last piece (a read whose last piece is answered locally while an
earlier piece failed is not counted).

Events and error reports (X8, RX part)
--------------------------------------

aclk accumulates message errors (B intake, R intake), ``slverr_wr`` and ``slverr_rd`` in saturating
7-bit counts and keeps the oldest pending report (``ERR_LINKDOWN_SLVERR`` or ``ERR_MSG_RSVD``)
with a saturating 7-bit count of the reports pending since the last word (every message error and
every link loss with failed requests is one; the kept one included). Whenever the
``dnb_cdc_handshake`` is idle and counts or a report are pending, or the aclk view ``{usable,
epoch}`` differs from the last one sent, one word with all of them crosses. lclk keeps the last
view (cleared by the crossing reset) for ``drain_ok``, adds the counts and its own message and
credit errors to 9-bit pending counts and emits one pulse per cycle per count while it is not zero.
``err_report`` is a register: the report of an arriving word with ``more`` = its report count - 1,
and the lclk report of the cycle (``ERR_MSG_RSVD`` before ``ERR_CREDIT_OVERFLOW``, with its own
``more``); when both come in one cycle the lower code is reported and the other adds itself and its
``more`` to the reported one's (``dnb_reg_pkg::err_merge_low``), so the first-error capture counts
every report (chapter "Register map", "First-error capture").

Resets
------

``a_rst_n`` resets the aclk logic (issue stages, tables, B return, reorder buffer, stream output);
``l_rst_n`` the lclk logic (ingress buffers, credit return, event pulses); ``ax_rst_n`` and
``lx_rst_n`` every crossing cell, the aclk record of the last view sent and the lclk view. The TX
bridge drives ``link.proto_down_req`` while the crossing reset is asserted; this bridge reads the
link through ``proto_in`` and does not.

Latency and throughput
----------------------

Latency with empty buffers: the unpacker's delivery is written into the crossing queue in the same
lclk cycle (ingress bypass); the crossing shows it at the head 2 to 3 aclk cycles later; the
output register adds one aclk cycle to ``m_axis`` (and to ``m_axi`` AW, W, AR). The smoke run
(below) measured at most 4.0 lclk cycles from the lclk edge that delivers an isolated stream beat
to the ``m_axis`` handshake with equal clocks (budget: crossing 4 plus bridge output 2). A B
appears on ``s_axi`` 3 aclk cycles after its queue head (tag already head and data done); an R beat
2 cycles after it is in the reorder buffer, and a bypassed beat (active burst, nothing buffered for
it) 2 cycles after it is at the R queue head; a staged first beat is on R 2 cycles after the cycle
that issues the active burst's last beat (back to back on R).

Throughput: one entry per cycle per ingress buffer and crossing, one beat per cycle on ``m_axi`` W,
``s_axi`` R and ``m_axis``, one B per cycle. Measured in the smoke run: 0.997 ``m_axi`` W beats per
aclk cycle for 64 back-to-back 4 KB writes with equal clocks, no backpressure and the real TX
bridge in front (1.000 with lclk 10 % faster).

Bound checker
-------------

``dnb_rx_bridge_sva`` (bound to ``dnb_rx_bridge``): the AXI4 and AXI4-Stream handshake rules on
every channel the bridge drives (valid held until ready, payload stable): ``m_axi`` AW, W, AR,
``s_axi`` B, R and ``m_axis``; on ``m_axi`` a W beat only inside a burst whose AW has had its
handshake, WLAST exactly on beat AWLEN, and no AW or AR with an ID still issued (until the
completion report); on ``s_axi`` a B handshake equals a write release and names a busy head tag that
has not had its B since its allocation (one B per write), R beats only for a busy head tag, RLAST
exactly on beat ARLEN, no interleaving of bursts, the release at RLAST with the beat's tag; both tag
picks one-hot or zero; ``rob_free`` at most ``rob_beats``. ``dnb_rx_deq_sva`` (bound to
``dnb_rx_bridge``): the one-hot copies of the active and staged tags equal the decode of their
binary tags while in use, ``deq_onehot`` equals the decode of ``deq_tag`` at every dequeue and
after every load, a load names exactly one tag and never the tag dequeued in that cycle, and
``deq_slot_q`` equals ``hslot_q[deq_tag]`` at every dequeue and, after the first load, whenever
the dequeue tag has beats buffered. Data-width conversion: every write
release is of a busy head tag not released since its allocation, and a B handshake happens exactly
at the release of a tag with ``wr_piece_last`` (so each original write has exactly one B: the TX
bridge marks exactly one piece of each original as last); the R checks above apply to beats as
received (ratio 0); a packed R beat releases a tag only at its handshake and with the beat's tag,
and has RLAST exactly when it releases a piece that is the last of its original (one RLAST per
original read); bursts on ``s_axi`` R are per tag (piece) and never interleave. It counts the staged
first beats and their starts and prints them at the end (``INFO read first beats staged``); with the
plusarg ``+RD_STAGED_EXPECT`` a run without a staged beat, or with a staged beat never started,
fails. In lclk: no ingress overflow outside Raw format, every ingress occupancy, every pending
credit count and their sum within the pool, and the credit-return message held until taken.

What was run
------------

In a scratch folder outside the repository, for both shipped configurations:
``verilator --lint-only -Wall`` with ``lint/verilator.vlt`` and ``slang -f lint/slang.f`` on a
harness that brings every interface signal out, with and without the bound checker (no warning;
no waiver needed); ``verible-verilog-format --verify`` on every file of the unit and the checker;
Yosys ``read_slang -D SYNTHESIS``, ``proc``, the latch and undriven selections and ``check
-assert`` of ``scripts/elab.sh`` on the same harness (no problem found).

A loopback smoke test (Verilator, assertions on, this checker, the TX bridge's checker and the
common cells' checkers bound, random initial values): the real TX bridge and this bridge on one
die sharing the tracker, the class streams of the TX bridge delivered 0 to 2 per class and cycle
into this bridge's unpacker inputs, the credit returns looped back, a memory model with random
backpressure and random B order on ``m_axi``, an AXI master with random backpressure and strobes
on ``s_axi``, a stream source and checker. It checks every ``m_axi`` AW and AR against the AW/AR
message (ID = its tag, every attribute), WLAST by count and W only after AW, B per ID in order
with BUSER, read data and RUSER against the written data, RLAST by count, stream transfers, a read
longer than the reorder buffer (RF-control only: at the full beat size of Baseband-DFE such a read
crosses 4 KB), and a link loss with writes and reads outstanding and W stalled on ``m_axi``: every
request answered exactly once, SLVERR only for requests outstanding at the loss or accepted while
down, SLVERR reads a prefix of real beats then SLVERR beats, zero-strobe completion of started
bursts (30 to 76 zero-strobe beats per run), new requests waiting for stale tag values after the
next link up (about 800 waiting cycles in RF-control; Baseband-DFE allocates fresh tags there),
a quick link bounce (down and up within two lclk cycles, so that aclk may see only the epoch
change) with traffic outstanding, traffic after each new link up, and ``evt_slverr_wr`` and
``evt_slverr_rd`` equal to the SLVERR answers. Five seeds per configuration at aclk 500 MHz and
lclk 442 MHz, and one seed per configuration at five other clock ratios (equal clocks, lclk 43 %
faster, lclk 46 % slower, aclk at a third of lclk, lclk at about a third of aclk): all passed.
Stream latency from the lclk edge that delivers an isolated beat to the ``m_axis`` handshake: at
most 4.0 lclk cycles with equal clocks, 5.6 with lclk 43 % faster. One design bug was found and
fixed this way (a successor pointer written through the stale tail slot of an empty list in the
reorder buffer, which linked another tag's beats). The smoke test is not part of the project's
test suite; the unit's tests are to be written from the specification separately. Not run:
Raw-format ingress overflow, width mismatch, an aclk or lclk reset alone, completer responses
other than OKAY, AXI rule errors (local answers are exercised only through link-down requests).
Nothing was synthesized or timed.

Top-level runs of the direct start of a read burst (first beat bypassing the buffer): Baseband-DFE
``rd_random_both`` and ``mixed_both`` (seeds 1 to 3, the memories answering out of order and
interleaving R beats across tags, R backpressure), RF-control ``rd_random_both_rfctl``,
``mixed_both_rfctl``, ``retrain_traffic_rfctl`` and ``linkdrop_rd_rfctl``: all passed, with the
scoreboard checking per-ID order, data and the per-burst interleaving of rule R6a. With the pools of
96 R and stream beats (Baseband-DFE), seed 1 of ``rd_random_both``, ``mixed_both``,
``strm_tdest``, ``linkdrop_rd``, ``linkdrop_wr``, ``aclk_reset_traffic`` and ``wr_4k_throughput``
(0.958 and 0.994 beats per cycle) passed, and ``perf_stream`` reached a payload of 90.0 % (W 0.895,
stream 0.905 beats per cycle; 88.8 % with 64) while failing its two latency targets.

Top-level runs of the staging of a first beat behind an active burst (the tests' expected data
from the reference model; the checker's count printed, and required with ``+RD_STAGED_EXPECT`` in
``rd_random_both`` and ``rd_random_both_rfctl``): RF-control ``rd_random_both_rfctl`` (seeds 1 2:
50 to 59 staged first beats per die), ``mixed_both_rfctl`` (18 to 28), ``linkdrop_rd_rfctl``
(0 and 1) and ``strm_tdest_rfctl`` passed through ``make test``; Baseband-DFE
``rd_random_both`` seed 1 (2 and 5 staged) and ``mixed_both`` seed 1 (4 and 1) passed, run by hand
with the runner's command line on the build of ``make test`` because its C++ compile exceeded the
runner's 30-minute limit on the loaded machine; seed 2 of those, ``linkdrop_rd`` and
``strm_tdest`` on Baseband-DFE were not run on this state.

Data-width conversion runs (this change):

* ``dv/tests/wconv/rx_conv_pack`` (new, seeds 1 to 3): ``dnb_rx_r_pack``, ``dnb_rx_conv_place``,
  ``dnb_rx_pkg::conv_next_addr`` and ``resp_merge`` against a byte-level model written from the
  section "Data-width conversion" (pieces of DW10, original beats of DW14); passed. A planted fault
  in the placement slot was caught.
* Ratio 1, RF-control, on the final state of this change (the test runner, ``scripts/run_tests.py``
  as ``make test`` calls it, with ``--build-timeout 3600``): ``mixed_both_rfctl``,
  ``rd_random_both_rfctl``, ``linkdrop_rd_rfctl``, ``linkdrop_wr_rfctl``, seeds 1 and 2: passed.
  Packer unit benches ``pack_unpack_random`` (seeds 1 to 3), ``pack_unpack_raw``,
  ``pack_unpack_rfctl``, ``pack_arb_weights`` (seeds 1 to 3): passed.
* Ratio 1, Baseband-DFE: the runner's 30-minute C++ limit was exceeded on the loaded machine, so
  the build of ``make test`` was finished by hand (its make command) and the seeds run by hand with
  the runner's command line and pass rules. That build predates three parts of the final state:
  the hold of rule R6a for split reads (it masks nothing while no read is converted), the updated
  bound checker properties (at ratio 1 they reduce to the former ones) and the LSM change of
  ``width_mismatch`` (equal widths are unaffected). Passed, seeds 1 and 2 each:
  ``wr_4k_throughput`` (0.958 A to B, 0.994 B to A W beats per cycle, as before),
  ``perf_stream`` (payload 89.6 to 89.7 % per direction, W 0.934 to 0.936, stream 0.856 to 0.857
  beats per cycle, stream latency 14 cycles FDI to FDI and 25.06 to 25.54 AXI to AXI, as before),
  ``wr_random_both``, ``rd_random_both``, ``mixed_both``. ``linkdrop_wr`` and ``linkdrop_rd`` on
  Baseband-DFE were not run on this change.
* ``make lint`` on the final state: all 55 checks passed.
* Mixed pair (Baseband-DFE against RF-control) with the TX bridge's split and compaction, the
  stream converters and the mixed-pair tests merged in a scratch copy (not part of this branch):
  every test stops at the packer's bound checker (``dnb_flit_packer_sva``, ``a_input_len``
  compares each message length with ``dnb_pkg::msg_units``, which a narrow W, R or stream message
  does not meet; the packer has no ratio input). With every assertion off
  (``+verilator+noassert``), ``wconv_wr_rd`` seeds 1 and 2 passed against the reference model
  (die A: 170 narrow, 104 INCR split, 45 WRAP kept, 24 WRAP as two INCR, 57 FIXED split requests,
  937 pieces, SLVERR and DECERR responses among them). So the conversion's own bound checkers
  (this unit's and the unpacker's) have not yet run on a converted pair.

Runs of the dequeue interface (one-hot active tag, head-slot register), ``make test SEEDS=all``
with ``dnb_rx_deq_sva`` bound, seeds 1 and 2 each, all passed: ``rd_random_both``,
``mixed_both``, ``linkdrop_rd``, ``wr_4k_throughput``, ``perf_stream``,
``fec_perf_stream_bbdfe``, ``wconv_wr_rd``, ``rd_random_both_rfctl``, ``mixed_both_rfctl``,
``linkdrop_rd_rfctl`` and ``mixed_both_m4x16``, ``_m1x64``, ``_m2x16``. ``perf_stream`` and
``wr_4k_throughput`` print the same figures as the tree without the change, run the same way
(AXI to AXI 25.48 and 25.26 cycles for seeds 1 and 2, FDI to FDI 14, payload 89.6 to 89.7 %; W
0.958 A to B and 0.994 to 0.995 B to A beats per cycle). A planted fault (the head-slot register
not following a store into the empty list of its tag) stopped ``rd_random_both_rfctl`` seeds 1
and 2 at ``a_slot_copy``. ``make lint``: all 70 checks passed.

Known limitations
-----------------

* Data-width conversion: a split read whose last piece is answered locally (allocated after a link
  loss) while an earlier piece failed is not counted in ``slverr_rd`` and the link-loss report. The
  merge registers of split writes are per ID (``2**axi_id_w`` entries). While a split read's pieces
  are returned, reads of other IDs wait for its next piece (rule R6a for the original). The
  ratio of a read tag is captured one cycle after its allocation; a read accepted in the cycle the
  aclk copy of ``narrow_log2`` changes (a link loss) could be packed by the new ratio (it is then
  answered SLVERR; its beat count stays right only if the TX bridge split it by the same ratio).
* Additions to the specification that this unit relies on: the aclk view of the link travels back
  to lclk in the X8 word and gates the ingress drain (``drain_ok``, section "Drain and credit
  release"); the chapter "Clocks, resets and crossings" lists X8 as events and reports only.
* W bursts on ``m_axi`` are framed by AWLEN: WLAST is the counted last beat, equal to the message's
  last flag in every correct stream (rule M2 names the message's flag); a disagreeing flag is not
  reported.
* The first beat of a burst bypasses the reorder buffer when the return engine is idle (direct
  start) or, one beat at a time, behind an active burst when no other tag is ready (staging); with
  a tag already ready, or a beat already staged, it goes through the RAM and the pick, which costs
  up to 2 aclk cycles of R when it arrives in the last two cycles of the active burst. The
  specification gives reads no latency target.
* Ready tags are found by a two-stage round-robin pick over the tag vectors instead of the ready
  FIFOs of rule T3; the tracker's alloc, promote and done events are not used.
* Same-ID read bursts: the next burst of an ID can start only after the previous one's RLAST
  handshake (its tag becomes head then), a gap of a few cycles between same-ID bursts.
* The B table, the per-tag list state of the reorder buffer and the issue tables (``wr_tags`` and
  ``rd_tags`` entries) are flops; the binary tags of the two picks, of the B and R queue heads and
  of the staged read index 64-entry vectors through multiplexers. The active read tag and the
  head slot of the dequeue are read through registers of their own (section "Requester side:
  reorder buffer and R return", "Dequeue interface").
* ``dnb_rx_bridge.sv`` is about 750 lines, nearly all port, signal and instance lists; its logic
  is two assignments.
* At most 16 writes may wait on ``m_axi`` for their W beats after their AW handshake (the W issue
  queue); further AWs wait in their queue.
* Event counts saturate (7 bits in aclk, 9 in lclk), and so does a word's report count (7 bits);
  a saturated count short-counts the counter and the first-error capture alike. The further errors
  of one report saturate at 255 (``dnb_reg_pkg::ERR_MORE_W``).
* ``evt_credit_error`` and ``err_report`` of this bridge and of the TX bridge are separate outputs;
  ``ev_proto_t.credit_error`` and the protocol error source are one each, so the top level merges
  them.
