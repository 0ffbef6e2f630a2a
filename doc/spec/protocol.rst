Protocol layer
==============

This chapter specifies the protocol layer: the mapping of AXI4 and AXI4-Stream onto the message unit
stream, the tag tracker, ordering, credit flow control, the flit packer and unpacker rules that the
bridges depend on, and the behaviour at link loss. Bit layouts of messages and flits are in the
chapter "Flit and message formats"; configuration fields (``cfg.*``) in the chapter "Parameters and
configurations"; registers (``TMR_*``, ``ARB_WEIGHT``, ``LINK_*``) in the chapter "Register map";
the link status bundle in the chapter "Die-to-die adapter". The layering follows D. Das Sharma et
al., "UCIe Tutorial, Protocol Part", Hot Chips 2023, section "UCIe Protocol Layer"; the streaming
mapping itself is this block's own (the same tutorial notes that protocol-layer interoperability of
streaming traffic is vendor specific).

The chapter is written so that a designer of the RTL and a writer of the transaction-level reference
model can each work from it alone. Rules are numbered only for cross-reference inside this chapter.

.. contents::
   :local:
   :depth: 2

Units and where they sit
------------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Clock
     - Role in this chapter
   * - Protocol TX bridge
     - aclk and lclk
     - AXI4 subordinate AW, W, AR intake; tag tracker; write-data buffer; AXI4 manager B and R
       intake (responses to the partner); AXI4-Stream input; clock-crossing queues toward lclk;
       credit counters and credit checks (lclk side).
   * - Protocol RX bridge
     - lclk and aclk
     - Ingress buffers (lclk; their sizes are the credit pools); credit release; clock-crossing
       queues toward aclk; AXI4 manager AW, W, AR issue; AXI4 subordinate B and R return with
       reordering; read reorder buffer; SLVERR generation at link loss; AXI4-Stream output.
   * - Flit packer and arbiter
     - lclk
     - Arbitration among the classes, packing of the unit stream into FDI beats.
   * - Flit unpacker
     - lclk
     - Protocol and stack ID check, message extraction, delivery into ingress buffers, extraction of
       credit returns.

Terms used below:

* *Requester side*: the die whose AXI4 subordinate port (``s_axi_*``) accepted a request. *Completer
  side*: the partner die, whose AXI4 manager port (``m_axi_*``) replays it.
* *Tag*: an index into the requester's tracker, ``0 .. cfg.wr_tags-1`` for writes and ``0 ..
  cfg.rd_tags-1`` for reads. Write and read tags are separate name spaces. The link carries tags,
  never original AXI IDs.
* *Outstanding*: a request is outstanding from the handshake that accepts it on ``s_axi`` until the
  handshake that returns its response (B, or the R beat with RLAST) on ``s_axi``.
* *Link up*: ``link_up`` of the link status bundle. It rises when the adapter enters ACTIVE after
  the parameter exchange, stays high through RETRAIN, L1 and L2, and falls on LINKERROR or RESET.
  Each fall ends an *epoch* (``epoch`` increments, modulo 16).
* *Usable link*: ``link_up = 1`` and ``width_mismatch = 0``.

Write path (requester side)
---------------------------

AW acceptance
~~~~~~~~~~~~~

W1. ``s_axi_awready`` is high when a write tag is free and the AW clock-crossing queue has space.
AWREADY does not depend on the AXI ID, on the link state or on credits: credit stalls are absorbed
downstream. An AW that fails the AXI checks of section "AXI rule checks" is accepted the same way.

W2. On acceptance the tracker takes a free write tag from the write free list (a FIFO of tag
numbers, filled ``0, 1, .., wr_tags-1`` at reset). The reference model must not assume which tag is
chosen. The tag's entry records: original AWID, AWLEN, the epoch seen at acceptance (aclk copy), and
a *local-error* flag set when the request is answered locally (link not usable at acceptance, or an
AXI rule check failed). The tag is appended at the tail of the write list of its original ID
(section "Per-ID order and tag release").

W3. An AW accepted with the link usable and without a rule error is forwarded: an AW message (2
units) with the tag and every AW attribute (AWLEN, AWSIZE, AWBURST, AWLOCK, AWCACHE, AWPROT, AWQOS,
AWREGION, AWUSER, AWADDR) unchanged; AWUSER and AWADDR occupy the low bits of their fields, the rest
zero. Locally answered AWs are never forwarded.

W beats and the write-data buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

W4. W beats belong to accepted AWs in AW acceptance order (AXI4 has no WID). ``s_axi_wready`` is
high when at least one accepted AW still expects W beats and the write-data buffer
(``cfg.wdb_beats`` beats, a 1R1W RAM in aclk) has space. The subordinate waits for the AW before it
takes W beats, as AXI4 permits.

W5. Each W beat is assigned the tag of the oldest accepted write whose beats are incomplete. The
burst is framed by count: beat ``AWLEN`` (counting from 0) is the last beat, whatever WLAST says. A
WLAST that disagrees with the count is reported (``ERR_AXI_RULE``, rule 0); framing still
follows the count.

W6. A forwarded write's beats are sent as W messages: the header carries the tag, WLAST (the counted
last), WUSER; the data units carry WDATA; the strobe units are present only when WSTRB is not all
ones. Beats of a locally answered write are taken from ``s_axi`` and discarded.

W7. Order on the link: every W beat of a write follows that write's AW message in the request class;
beats of different writes keep AW order; AR messages and the AW messages of later writes may come
between them (cut-through: a W beat is sent as soon as it has credit, the AW of its write has been
sent and all earlier beats have been sent). The write-data buffer absorbs WREQ_DATA credit stalls,
so that ``s_axi`` W and the AR channel keep moving while W credits are short. When the buffer is
empty a beat bypasses the RAM (latency budget).

B return
~~~~~~~~

W8. A B message from the partner names a write tag. The RX bridge stores BRESP and BUSER in the B
table entry of that tag and marks it done. The B is returned on ``s_axi`` (BID = the original AWID,
BRESP and BUSER as received) when the tag is at the head of its ID's write list, it is done, and all
its W beats have been taken on ``s_axi``. BRESP is passed unchanged (OKAY, EXOKAY, SLVERR, DECERR).

W9. A B message whose tag is not outstanding in the current epoch (a corrupted tag in Raw format, or
a design error) is dropped and counted as a message error (``ERR_MSG_RSVD`` context names the tag).

Read path (requester side)
--------------------------

AR acceptance and reorder-buffer reservation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

R1. The read reorder buffer holds ``cfg.rob_beats`` beats (1R1W RAM in aclk, managed as a free list
of beat slots with a linked list of slots per tag). A read of ``n = ARLEN + 1`` beats needs a
reservation of ``res(n) = min(n, rob_beats)`` slots.

R2. The read tag comes from the read free list (filled ``0 .. rd_tags-1`` at reset) and its entry
records ARID, ARLEN, the epoch and the local-error flag, as in W2; the tag joins the read list of
its ID. ``s_axi_arready`` is a function of registers only: an AR is first taken into a two-entry
register slice (``s_axi_arready`` high while the slice has space), and the request at the slice
head is accepted (tag allocated) when a read tag is free, the AR clock-crossing queue has space,
and either the read will be answered locally (link not usable or rule error: no reservation needed)
or the unreserved slot count is at least ``res(n)``. The reservation is taken at that acceptance,
one aclk cycle or more after the AR handshake; requests leave the slice in AR order.
Because reservations are taken in AR order and freed as beats are returned, an AR waits only for
earlier reads, which always complete: no deadlock.

R3. A *long read* (``n > rob_beats``; possible for AXI4 INCR bursts up to 256 beats when
``rob_beats`` < 256) reserves the whole buffer, so it runs only when no other read holds slots, and
no later read is accepted until it releases slots. Its beats beyond the first ``rob_beats`` reuse
the slots freed as its own earlier beats are returned on ``s_axi``. It is still carried whole as one
AR message. This keeps every read burst whole on the link at the cost of running long reads alone.
In general a read holds ``min(r, rob_beats)`` reserved slots, where ``r`` is the number of its beats
not yet returned on ``s_axi``: returning a beat releases one reserved slot only when ``r`` falls
below ``rob_beats`` (for reads with ``n <= rob_beats``: every returned beat releases one).

R4. A forwarded read is sent as an AR message (2 units) with the tag and every AR attribute
unchanged, exactly like W3.

R return
~~~~~~~~

R5. R messages (one per beat) name a read tag; beats of one tag arrive in order (the partner's
manager port uses the tag as ARID, so its fabric returns them in order). Each beat is written into a
free slot and linked to its tag. A slot is always free, because of the reservation: the response
ingress buffer drains into the reorder buffer without ever waiting.

R6. The R return engine on ``s_axi`` returns one burst at a time, without interleaving bursts. It
starts a burst when its tag is at the head of its ID's read list and its first beat is present (or
the tag is locally answered or failed, see "Link loss and epochs"). It then returns the beats in
order, each as soon as it is present; RID = original ARID; RDATA, RRESP, RUSER as received; RLAST on
beat ``ARLEN`` (counted; an RLAST from the partner that disagrees is a message error, counted, and
the count wins). Each returned beat frees its slot (and a reserved slot, as R3 says).

R6a. Interleaving: reads of different IDs (and different reads of one ID) interleave on ``s_axi``
R per burst, never per beat: once the first beat of a burst has been returned, every R beat up to
and including its RLAST belongs to that burst. Between two bursts, any other ready burst may go
first (T2). The reference model and the tests check exactly this.

R6b. Bypass: a beat of a read whose tag is the head of its ID goes straight to R without a reorder
buffer write and read when nothing is buffered for that read and the return engine can take it in
the cycle it reaches the response queue head: either its burst is the one being returned, or it is
the burst's first beat, no burst is being returned and no other burst is ready to start (the
engine then starts the burst with this beat). The first beat of a read whose ID's earlier bursts
have completed on R (its tag the head of its ID) that reaches the head while another burst is being
returned, with no other burst ready, is held in a one-beat staging register instead (the tag counts
as started) and starts its burst in the first cycle after the active burst's last beat, before any
burst that became ready meanwhile; one such beat is held at a time. Otherwise the beat is written
into the buffer (R5) and returned from there. The bypass changes latency only, never order or
content: a staged first beat is returned right after the active burst's last beat, where a
buffered one would cost up to 2 aclk cycles (the buffer's count and the pick) when it arrives in
the last two cycles of the active burst, and nothing when it arrived earlier.

R7. An R message whose tag is not outstanding in the current epoch, or that exceeds the burst's beat
count, is dropped and counted (``ERR_MSG_RSVD``, context names the tag).

Per-ID order and tag release
----------------------------

T1. For each original ID value (``2^axi_id_w`` values) the tracker keeps two lists of tags in
acceptance order: one of writes and one of reads (head and tail per ID, next pointer per tag).
Writes and reads with the same ID are not ordered against each other, as in AXI4.

T2. Responses return on ``s_axi`` per ID in acceptance order: B for the head of the write list, R
bursts for the head of the read list. Responses of different IDs may return in any order; the
partner fabric may complete tags out of order, and the tracker restores per-ID order. Selection
among IDs whose head is ready is round-robin; the reference model must accept any order across IDs.

T3. The search for a ready head is event-driven, never a scan: when a response completes a tag that
is the head of its list, or when a head is returned and its successor is already done (B) or has its
first beat (R), that tag is pushed into a ready FIFO (one for B, one for R) that feeds the return
channel.

T4. A tag is released to its free list at the handshake that returns its response: the B handshake
for a write, the handshake of the last R beat for a read. A read's remaining reservation is freed
with it. A tag is never reused while outstanding.

T5. At most ``wr_tags`` writes and ``rd_tags`` reads are outstanding (64 and 64 in Baseband-DFE, 8
and 8 in RF-control), whatever their IDs.

Completer side: the manager port
--------------------------------

M1. The RX bridge drains the request ingress buffers (WREQ_HDR, WREQ_DATA, RREQ_HDR) through their
clock-crossing queues to ``m_axi``. Each AW or AR is issued with AWID/ARID = the tag
(``m_axi`` ID width is 8 bits, the tag field width) and every other attribute exactly as received.
Because every outstanding tag is a distinct ID, the completer fabric may complete them in any order.

M2. AW and AR are issued in the order received on their own queue. W beats are issued in the order
received; the beats of a write are issued only after that write's AW handshake on ``m_axi``
(``m_axi_wvalid`` never runs ahead of its AW). WLAST is the header's last bit. WSTRB is all ones
when the message had no strobe units.

M3. B and R from ``m_axi`` are turned into B and R messages carrying BID/RID as the tag, the
response and the user field. They wait for RSP_HDR (B) and RSP_DATA (R) credits in lclk;
``m_axi_bready`` and ``m_axi_rready`` are high while their clock-crossing queue has space, so a
credit stall backpressures the completer fabric and nothing else.

M4. The manager port keeps, per write tag value and per read tag value, an *issued* bit with the
epoch of issue, set at the AW/AR handshake and cleared at the B handshake or the last R
beat. A response from ``m_axi`` whose tag's issued entry belongs to an older epoch is taken and
discarded (never sent). A request of the current epoch whose tag value is still issued from an older
epoch waits at the head of its queue until that old response has come back; this is the only
cross-epoch wait. The tables hold this die's tag counts (``cfg.wr_tags`` and ``cfg.rd_tags``
entries, not the 256 values of the tag field): the two dies of a pair with equal ``axi_data_w``
have equal tag counts (the shipped configurations tie the tag counts to the data width), and a
wider die sends a narrower partner only tags below the partner's tag counts (rule DW15 of section
"Data-width conversion"). A received AW or AR whose tag is not below the local tag
count of its direction is a message error: it is dropped and counted (``ERR_MSG_RSVD``). A B or R
on ``m_axi`` whose ID is not below the tag count was never issued and is discarded like a stale
response.

Bursts
------

B1. INCR (1 to 256 beats), WRAP (2, 4, 8 or 16 beats) and FIXED (1 to 16 beats) bursts are carried
whole: one AW message plus its ``AWLEN + 1`` W messages, or one AR message answered by ``ARLEN + 1``
R messages; the completer's manager port issues the same burst. The only exception is a pair of
different widths, where the wider die splits a request wider than the partner's beat into pieces
of the partner's width (section "Data-width conversion", DW10); between dies of equal widths the
bridge computes no beat addresses and never splits a burst into several link requests.

B2. The requirement's "burst splitting at flit boundaries" is met by the message unit stream: a
message (W, R or stream beat, 17 units in Baseband-DFE) starts and ends anywhere in a flit and
straddles flit boundaries freely (chapter "Flit and message formats"), so a burst of any length
flows through consecutive flits without being cut into link-level sub-bursts and without padding at
flit edges.

B3. Exclusive accesses (AxLOCK = 1) travel with the lock bit; the completer fabric decides EXOKAY or
OKAY and the response is returned unchanged. On a pair of different widths this holds for an
exclusive access that fits the partner's beat; a wider one is split and never EXOKAY (DW13).

AXI rule checks
---------------

The TX bridge checks each AW and AR at acceptance. A request that breaks one of these rules is
answered locally with SLVERR (after all its W beats are taken, for a write; ``ARLEN + 1`` beats with
RLAST on the last, for a read), is never forwarded, and reports ``ERR_AXI_RULE`` with the rule
number below (see chapter "Error table"):

1. AxBURST = 3 (reserved).
2. WRAP with AxLEN not 1, 3, 7 or 15, or AxADDR not aligned to ``2^AxSIZE``.
3. FIXED or WRAP with AxLEN > 15.
4. ``2^AxSIZE`` larger than ``axi_data_w / 8``.
5. INCR whose bytes cross a 4 KB boundary: ``(AxADDR[11:0] & ~(2^AxSIZE - 1)) + ((AxLEN + 1) <<
   AxSIZE) > 4096``.

A WLAST that disagrees with the beat count (rule W5) is reported (``ERR_AXI_RULE``, rule 0) but not
answered with an error. Both kinds are counted in ``CNT_AXI_RULE_ERR`` (chapter "Register map")
and reach the first-error capture and ``IRQ_FIRST_ERROR``.

AXI4-Stream mapping
-------------------

S1. Each ``s_axis`` transfer becomes one stream message: header with TID, TDEST, TUSER (low bits of
their 8-, 8- and 32-bit fields, the rest zero) and TLAST; ``D`` data units with TDATA; keep units
only when TKEEP is not all ones; strobe units only when TSTRB is not all ones (keep units before
strobe units). ``s_axis_tready`` is high while the stream clock-crossing queue has space.

S2. On the receiver, each stream message becomes one ``m_axis`` transfer with the same TDATA, TLAST,
TID, TDEST, TUSER (truncated to the local widths), TKEEP and TSTRB (all ones when their units were
absent). Null and position bytes (TKEEP = 0) are carried as they are; the block never merges,
removes or inserts transfers.

S3. Order: every stream transfer of one die arrives at the partner in the order accepted, across
all TID and TDEST values (one class, one queue, one pool). ``m_axis_tready`` low stalls the STRM
ingress buffer; the partner then stalls on STRM_DATA credits; ``s_axis_tready`` follows.

S4. While the link is not usable, ``s_axis`` transfers are accepted and discarded; a stream has no
response to carry an error, and a source that never stalls on a dead link is the safer behaviour for
sample streams. Transfers already in the block's queues when the link goes down are discarded the
same way. Every transfer that the transmitting die discards before it reaches the flit packer
(at ``s_axis`` or in the TX bridge's queues) counts once in ``CNT_STREAM_DROP`` (event
``stream_drop``, chapter "Register map"); transfers lost after that point (in the packer, in flits
in flight, in the partner's ingress buffer or crossing queue) are not counted. ``IRQ_LINK_DOWN``
and ``IRQ_WIDTH_MISMATCH`` tell software why. During RETRAIN, L1 and L2 (link still up) transfers
wait, and pending transfers wake the link from L1 or L2.

Data-width conversion
---------------------

A pair whose dies have different ``axi_data_w`` (256, 512 or 1024 bits, so a ratio of 1, 2 or 4
either way) carries AXI4 and AXI4-Stream traffic through data-width converters. This section
specifies the feature as a whole: the link format, the requests and responses of both dies, the
stream, credits and buffers, outstanding limits and the throughput target. The units' chapters
("Protocol TX bridge", "Protocol RX bridge", "Flit unpacker") give the microarchitecture.

Principles
~~~~~~~~~~

DW1. All conversion happens on the *wider* die. The link carries beats of the *narrower* die's
width in both directions, so the narrower die sees only bursts, beats and stream transfers of its
own width and runs exactly as in a pair of equal widths. The ratio is a run-time property of the
link: the same die may face a partner of equal, narrower or wider width.

DW2. ``narrow_log2`` (0, 1 or 2) is ``log2(local axi_data_w / partner axi_data_w)`` when the
partner is narrower, else 0 (``dnb_pkg::narrow_code``). The LSM publishes it on the link status
(``dnb_link_if.narrow_log2``, lclk) when the link comes up, from the partner's ``axi_data_w`` of the
training capability exchange; it is fixed while ``link_up`` is high. The TX bridge carries it to
aclk with the link status word (crossing X7 of the chapter "Clocks, resets and crossings"), so it
changes in aclk together with ``link_up`` and ``epoch``; the aclk copy drives
``dnb_tracker_if.narrow_log2`` and the TX bridge output ``a_narrow_log2`` that the stream
converters read. Below, ``n`` is ``narrow_log2``, ``W``
the local beat in bytes (``axi_data_w / 8``), ``P = W >> n`` the partner's beat in bytes, and
``p = log2(P)``.

DW3. ``width_mismatch`` (link status) is 1 only for a pair whose widths cannot be converted
(``!dnb_pkg::width_convertible``; every pair of the shipped widths can). Rules E4 and E7 apply to
such a pair only; a convertible pair is usable as soon as the link is up.

DW4. Ratio 1. With ``n = 0`` every converter is bypassed by a multiplexer on the existing
registered path, with no added register or cycle: a pair of equal widths behaves, cycle for cycle,
as without the feature, and every Baseband-DFE figure of the chapter "Latency and throughput
budget" stands.

Compact form and message lengths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

DW5. On a link with ``n > 0``, every W, R and stream beat message carries
``dnb_pkg::data_units_narrow(cfg, n)`` data units and, where present, that many
``dnb_pkg::strb_units_narrow(cfg, n)`` strobe or keep units (``dnb_pkg::msg_units_narrow`` gives
the length). The header layouts do not change. The units follow each other as in rule W6 and S1:
header, the ``P / 8`` data units, then the strobe units of a W beat, or the keep units and then the
strobe units of a stream beat. A W message carries strobe units when the ``P`` strobe bits of the
beat are not all ones; a stream message carries keep (strobe) units when the ``P`` keep (strobe)
bits are not all ones. Both dies parse by the length of the narrower width: the wider die's
unpacker takes ``narrow_log2`` from the link status, the narrower die's is 0 and its own width is
the link's.

DW6. Inside the wider die's bridges (aclk, the crossing queues and lclk) every such beat is held in
*compact form*: its data bytes in byte lanes ``[0, P)``, its strobe (keep) bits in bits
``[0, P)``, every higher lane and bit 0. The crossing queue entries keep their full width; the
message units of an entry are contiguous as on the link (rule DW5) and the lclk side takes
``msg_units_narrow(cfg, header, link.narrow_log2)`` units of it.

DW7. Placement by address. The compact form of the byte lanes of a beat at byte address ``a`` on
the wide bus is the ``P``-byte *chunk* that holds ``a``: wide byte lanes ``[c x P, (c + 1) x P)``
with ``c = (a mod W) >> p``, moved to lanes ``[0, P)``; strobe bits likewise. These are exactly the
lanes that address ``a`` occupies on the narrower die's bus. *Compaction* takes the chunk of the
beat address; *expansion* puts the compact bytes back into the chunk of the beat address and makes
every other lane and strobe 0. Beat addresses follow AXI4: the first beat at ``AxADDR``; INCR: beat
``i > 0`` at ``Aligned(AxADDR) + i x 2^AxSIZE`` (aligned to ``2^AxSIZE``); WRAP: the same within
the wrap region of ``(AxLEN + 1) x 2^AxSIZE`` bytes; FIXED: every beat at ``AxADDR``.

Requests sent by the wider die (requester side)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

DW8. The AXI rule checks (section "AXI rule checks", rule 4 against the local width) apply to the
original ``s_axi`` request. A request that breaks a rule is never split: it takes one tag and is
answered locally by the rules of that section. A request accepted while the link is down is not
split either (``narrow_log2`` is 0 then) and is answered locally by E4. A request split while the
link was usable keeps its pieces if the link is lost meanwhile; every piece allocated after the
loss, or in another epoch or at another ratio than the one it was planned for, is answered
locally, so a piece planned for one partner never reaches another.

DW9. A *narrow transfer* (``2^AxSIZE <= P``) passes unsplit: one AW or AR message with every
attribute unchanged, one tag. Its W beats are compacted by their beat address (DW7).

DW10. A request with ``2^AxSIZE > P`` is *split* into *pieces* of the partner's full width:
AxSIZE = ``p`` in every piece; AxID, AxCACHE, AxPROT, AxQOS, AxREGION and AxUSER copied; AxLOCK as
in DW13. With ``k = 2^AxSIZE / P`` (2 or 4) narrow beats per original beat, ``N = AxLEN + 1``
original beats and ``s = (AxADDR mod 2^AxSIZE) >> p`` the chunks of the first beat below its
address:

* INCR: one INCR piece at AxADDR of ``N x k - s`` beats. It covers the same bytes, so it stays
  inside the 4 KB page (a 4 KB burst is 128 beats of 32 bytes, within the 256 of AXI4 INCR); an
  unaligned start skips the ``s`` chunks below the address.
* WRAP (AxADDR aligned to ``2^AxSIZE``, rule 2): when ``N x k <= 16``, one WRAP piece at AxADDR of
  ``N x k`` beats (the same wrap region). Otherwise (``N x k`` of 32 or 64) the bytes in the same
  order as two INCR pieces: first from AxADDR up to the end of the wrap region, then from the
  region's start up to AxADDR (the second is omitted when AxADDR is the region's start).
* FIXED: ``N`` INCR pieces, one per original beat, each at AxADDR of ``k - s`` beats (the bytes of
  that beat).

Piece boundaries fall on original beat boundaries: every original beat belongs to exactly one
piece. The partner's manager port issues each piece as an ordinary burst of its own width.

DW11. Each piece takes its own tag and is tracked like a request (W2, R2): its tag entry records
the original AxID, the piece's AxLEN (``trk.rd_len`` of a read piece is the piece's ARLEN), the
epoch and the local-error flag. The pieces of one original are allocated in order, one per aclk
cycle at most, and take consecutive places in the list of the original ID (T1), so no other
request of that ID comes between them. A piece allocated after the link stopped being usable (the
original straddles a link loss) is answered locally (SLVERR) like any request accepted then.
At allocation the TX bridge writes the piece records of the tracker interface:

* ``trk.wr_piece_last[tag]``: the piece is the last of its original write (1 for an unsplit write).
* ``trk.rd_conv[tag]`` (``dnb_tx_pkg::conv_rd_t``): ``piece_last``; ``size``, ``burst`` and
  ``addr_lo`` (address bits ``[6:0]``) of the piece as sent; ``orig_size``, the original ARSIZE
  (equal to ``size`` for an unsplit read). With ``trk.rd_len[tag]`` it gives the address of every
  beat of the piece and the original beat it belongs to.

DW12. W beats. The W beats of the original are taken on ``s_axi`` in AW order (W4) and framed by
the original AWLEN (W5, the WLAST check against the original count). Each original beat becomes
the narrow beats of its piece, in address order, each in compact form: the chunks from the chunk of
the beat's address up to the last chunk of the beat (``2^AxSIZE`` bytes from
``Aligned(address)``), so an unaligned first beat skips the chunks below its address; WUSER
copied to each; WLAST (the header's last bit) on the last beat of each piece. Strobes are compacted
with the data. The W path produces at least one narrow beat per aclk cycle, so an original beat of
``k`` chunks is taken on ``s_axi`` every ``k`` cycles; the narrow link (at most ``P`` bytes per
lclk cycle) is never starved by it. Every narrow beat is one beat of the write-data buffer.

DW13. Exclusive accesses. An exclusive access (AxLOCK = 1) that is a narrow transfer is passed
unsplit with AxLOCK = 1, and its response is returned unchanged (B3). An exclusive access that must
be split is sent as pieces with AxLOCK = 0: the path does not support exclusive access wider than
the partner's beat and behaves as an AXI4 subordinate without exclusive support. Its merged
response can never be EXOKAY: an exclusive read returns OKAY (exclusive access not supported), an
exclusive write is performed as a normal write and returns OKAY, which tells the manager that the
exclusive sequence failed.

DW14. Responses are merged per original request by the RX bridge, so ``s_axi`` sees one response
per original and per-ID order (T2) holds for originals:

* B: one B per original AW, returned when the last piece's B is at the head (the pieces are
  consecutive in the ID's list). BRESP is the worst of the pieces' BRESP in the order DECERR >
  SLVERR > OKAY, EXOKAY only if every piece gave EXOKAY (only an unsplit exclusive write can);
  BUSER is the first piece's.
* R: the narrow beats of the pieces are packed back into the ``N`` original beats: each narrow
  beat's bytes go to the chunk of its address (DW7) in the original beat it belongs to, every lane
  outside the bytes of the original beat is 0; an original beat is returned when its last narrow
  beat is packed. RRESP is the worst (order as for B) of the narrow beats packed into it, RUSER the
  first one's; RLAST on the original's last beat (beat ARLEN). Beats of an unsplit narrow transfer
  are expanded by their beat address.
* A non-last piece's tag is released when its response has been merged: for a write when it is the
  head of its ID, its B has arrived and its W beats are done (its BRESP enters the merge and the tag
  returns to the free list without an ``s_axi`` handshake); for a read at the ``s_axi`` handshake of
  the original beat that holds its last narrow beat. The last piece's tag is released at the
  ``s_axi`` handshake of the original's response, as T4. So a piece never waits for a later piece
  of its own original to be allocated.
* Link loss: every outstanding piece fails (E3) and every piece allocated while the link is not
  usable is answered locally (E4); a failed or locally answered piece gives SLVERR for each of its
  narrow beats, with data 0. The merge then returns one B with SLVERR, or ``ARLEN + 1`` original
  beats, RLAST on the last: a prefix of real beats, then beats that hold at least one SLVERR narrow
  beat and are therefore SLVERR (their bytes from real narrow beats may be non-zero).
  ``CNT_LINKDOWN_SLVERR`` and the events ``slverr_wr`` and ``slverr_rd`` count originals.

DW15. Outstanding limits. The tracker limits (T5) count pieces: every piece holds a tag, so an INCR
original takes one tag, a WRAP one or two, and a FIXED burst of 16 beats takes 16 tags (up to 16 of
the 64 outstanding writes of Baseband-DFE). Toward a narrower partner the wider die also uses only
tag values that the partner's manager port accepts (M4: tags below the partner's tag count): it
allocates only tags below ``min(wr_tags, partner RSP_HDR pool)`` for writes and ``min(rd_tags,
partner RSP_HDR pool)`` for reads, the partner's RSP_HDR pool size of the parameter exchange (C1).
The RSP_HDR pool receives the B messages of the die's own writes and is sized to its write tag count
(section "Pools and sizes"); every configuration keeps ``pool_rsp_hdr`` at most ``wr_tags`` and at
most ``rd_tags`` (checked at elaboration of the TX bridge), so the limit never exceeds the partner's
tag counts. The limit is carried to aclk with ``narrow_log2`` (X7) and applies to every allocation
while the aclk copy of ``narrow_log2`` is not 0. A Baseband-DFE die facing RF-control thus keeps at
most 8 pieces outstanding per direction; a FIXED burst of 16 beats then runs through those 8 tags as
its earlier pieces are merged (DW14). The split cannot deadlock when tags run out in the middle of
an original: pieces are allocated in order, one original at a time; the pieces already allocated
need nothing from the later ones to complete and release their tags (DW14), and earlier originals
complete as T2 and T4 say. With ``n = 0`` the limit is the local tag count, as before.

DW16. Read reorder buffer. A read piece reserves ``min(piece beats, rob_beats)`` slots at its
acceptance (R2, R3 with the piece's beat count); a slot holds one narrow beat in compact form. Its
slots are released as its beats are packed into original beats and those are returned on
``s_axi``. Reservations are taken in piece order and freed in the same order, so no read waits for
a later one (the argument of R2).

Requests received by the wider die (completer side)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

DW17. The partner's requests are narrow transfers of the partner's width. The RX bridge issues them
on ``m_axi`` as they arrive (AxSIZE at most ``p`` on the wide bus, every attribute unchanged, M1).
Its W beats are expanded from compact form into the chunk of each beat's address (DW7); WSTRB
outside that chunk is 0.

DW18. At each AR issue on ``m_axi`` the RX bridge writes ``trk.mgr_rd_conv[tag]``
(``dnb_tx_pkg::conv_mgr_t``: ARSIZE, ARBURST, ARLEN and ARADDR bits ``[6:0]``). The TX bridge's
``m_axi`` R intake computes each R beat's address from that record and the beat's place in its
burst (beats of one ID arrive in order; different IDs may interleave) and compacts RDATA by it
before the R message (``1 + data_units_narrow`` units) is built. B messages are unchanged.

Stream
~~~~~~

DW19. The wider die splits each outgoing ``s_axis`` transfer into pieces of the partner's width,
piece ``j`` being byte lanes ``[j x P, (j + 1) x P)`` in compact form with its TKEEP and TSTRB bits;
TID, TDEST and TUSER are copied to every piece, TLAST is set on the last piece sent. A piece with no
byte kept (TKEEP 0) is not sent, unless it is the last piece of a TLAST transfer whose earlier
pieces were all empty: that one is sent with TKEEP 0 to carry TLAST.

DW20. The wider die packs incoming narrow transfers of one TID and TDEST into full-width transfers:
piece ``k`` into byte lanes ``[k x P, (k + 1) x P)``, until TLAST or the width is full. A piece of
another TID or TDEST first flushes the partial transfer with TKEEP covering only the filled pieces
(null bytes, legal AXI4-Stream); TUSER of a packed transfer is that of its first piece. S2 and S3
hold for the transfers as converted.

Credits, buffers and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

DW21. Credits, pools and ingress buffers count beats and messages as in a pair of equal widths: a
narrow beat is one beat of WREQ_DATA, RSP_DATA or STRM_DATA, and a piece is one AW or AR message of
WREQ_HDR or RREQ_HDR. The pool sizes of each die are its own configuration's (C1). The write-data
buffer and the crossing queues hold one narrow beat per entry.

DW22. Throughput target. The conversion costs no link bandwidth: every unit on the link carries the
narrower die's beats as in a pair of the narrower width. 4 KB writes in both directions on a mixed
pair (Baseband-DFE against RF-control) move data bytes per lclk cycle within 5 % of what a pair of
two RF-control dies moves in the same test. The wider die's converters therefore run at one narrow
beat per aclk cycle at least, in every direction. The pair's measured budget, and the link round
trip that limits it, are in the chapter "Latency and throughput budget", section "Mixed pair
(data-width conversion)".

Reference model notes (conversion)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model predicts, on the narrower die's ``m_axi``, the pieces of DW10 (addresses, lengths,
sizes, bursts, AxLOCK of DW13) and the bytes written with their strobes; on the wider die's
``s_axi``, one response per original with the merge of DW14; and the stream transfers of DW19 and
DW20. It must not predict which tags pieces take, or the timing of a piece's allocation. At link
loss it checks a converted read's prefix-then-SLVERR shape and the data of the real (OKAY or
EXOKAY) beats only; the data of a SLVERR beat is not checked.

Packing and unpacking
---------------------

Message classes, pools and the packing rules are those of the chapter "Flit and message formats",
section "Packing rules". The behaviour below completes them.

Arbitration
~~~~~~~~~~~

P1. Inputs (lclk, one message per transfer, its credit already consumed): REQ, RSP, STRM, CRED.
Within REQ the TX bridge merges three queues (AW, W, AR) round-robin among those eligible: AW with a
WREQ_HDR credit, W with a WREQ_DATA credit and its AW sent (rule W7), AR with an RREQ_HDR credit. A
W beat without credit never blocks an AR or an AW.

P2. The packer takes up to two messages per cycle, at most one per class, by weighted round robin
over the four classes REQ, RSP, STRM and CRED with the weights of ``ARB_WEIGHT`` (0 acts as 1): a
class keeps the grant for up to its weight consecutive grants while another class is waiting, then
the grant rotates in the order REQ, RSP, STRM, CRED. The grant takes the first place of the cycle;
the second place goes to the next class after it in that order that can take it without a PAD,
never to CRED. A credit return is therefore taken on its own weighted turn, or at its wait bound.
The arbiter is work-conserving: a class with a message is never refused a place that no other class
wants.

P2a. Wait bound. A waiting credit return (CRED valid) is passed over in at most ``CRED_WAIT_MAX`` -
1 = 15 cycles in which the packer takes a message; in the 16th it takes the first place whatever the
weights and the round-robin state (after a PAD if the flit under construction already holds a
credit return), and the weighted grant takes the second place. Cycles in which the packer takes
nothing (FDI backpressure, link not up) are not counted: no message of any class moves in them. The
bound caps what the arbitration adds to the credit round trip at 15 cycles at full rate (see
"Round-trip check" below). With the reset weights (all 1) a credit return's turn comes after at
most 3 grants of the other classes; the bound is reached only when places are passed on or the
other weights sum to more than 15.

P2b. Shares. While the packer takes one message per cycle (FDI backpressure or a nearly full unit
buffer) the weights decide the shares: over any window of N consecutive cycles that take a message
while all four classes wait, class c takes N x w_c / W first places within +-(w_c + 14), with W
the sum of the four weights; w_c covers a partial turn at each end of the window and 14 the range
of the packer's share balance, which repays a place passed on to avoid a PAD (chapter "Flit packer
and arbiter", section "Arbitration"). The bound assumes that no credit return is at its wait bound
and that no class asks for more places than the per-flit limits let it take (a CRED weight above 1
beside short messages can ask for more than one credit return per flit); the excess then goes to
the next class in round-robin order. With two places per cycle every class that can be placed is
served in each cycle and the weights decide only the first place.

P3. The packer appends accepted messages to the unit stream in acceptance order (of two in one
cycle, the first place first) and cuts the stream into payloads of ``payload_units`` units:
31 (F256), 8 (F68) or ``fdi_bytes / 8`` (Raw). It presents one FDI beat per cycle when a full
payload is available. It sends a partly filled payload (rest PAD) only under packing rule 5 of the
chapter "Flit and message formats": nothing waits and ``TMR_PARTIAL_FLIT`` cycles have passed since
the last unit was appended (0: at once), or a per-flit limit (4 headers, 2 ends per class, 1 credit
return) would otherwise be broken. A message is never split except at a flit boundary; there is no
pad inside a message.

P4. Before the link is up, the packer takes nothing. After ``link_up`` falls, the packer discards
the unit stream in progress (partial flit included) and every message waiting in lclk; it restarts
empty at the next link up. During RETRAIN, L1 and L2, the packer holds its FDI beat (``pl_trdy``
low) and keeps its state.

Unpacking
~~~~~~~~~

U1. The adapter delivers only good, in-order payload flits (chapter "Die-to-die adapter"). For each
flit the unpacker checks the protocol ID (must be 0) and the stack ID (must equal
``LINK_CFG.LOCAL_STACK_ID``). A flit that fails either check is dropped whole and counted
(``CNT_ID_DROP``; ``ERR_PROTO_ID`` or ``ERR_STACK_ID``); the message in progress, if any, is
discarded, and parsing restarts at unit 0 of the next accepted flit as a message start.

U2. Parsing: a unit at a message start is a header unit. Its type and flags give the message length
(``dnb_pkg::msg_units``); the following units, continuing into later flits as needed, belong to it.
A PAD unit (type 0) at a message start ends the flit: the parser skips to unit 0 of the next flit.
A reserved type (8..15) is a message error: counted (``CNT_MSG_ERR``, ``ERR_MSG_RSVD``), the rest of
the flit discarded, parsing restarts at unit 0 of the next flit. In F256 and F68 that can only
follow a transmitter design error (the CRC has passed); in Raw it follows an undetected bit error,
and the stream may stay misparsed until it passes a PAD.

U3. Completed messages go to the ingress buffer of their class (at most two per class per flit,
packing rule 2): AW to WREQ_HDR, W to WREQ_DATA, AR to RREQ_HDR, B to RSP_HDR, R to RSP_DATA,
stream to STRM_DATA. Credit returns go to the credit counters of the TX bridge (``dnb_credit_if``,
at most one per flit). Ingress buffers have two write banks so that two messages of one class can be
written in one cycle, and a bypass path when empty.

U4. A message that arrives for an ingress buffer that is full means the partner sent without credit.
In F256 and F68 this is a design error (assertion). In Raw it can follow an undetected bit error:
the message is dropped and counted as a credit error (``CNT_CREDIT_ERR``, ``ERR_CREDIT_OVERFLOW``,
context names the pool).

Credit flow control
-------------------

Pools and sizes
~~~~~~~~~~~~~~~

Each receiver advertises six pools; each equals the depth of one ingress buffer, in messages (header
pools) or beats (data pools). Sizes are configuration fields:

.. list-table::
   :header-rows: 1

   * - Pool (field)
     - Messages counted
     - Baseband-DFE
     - RF-control
     - Why this size
   * - WREQ_HDR (``pool_wreq_hdr``)
     - AW
     - 32
     - 8
     - a 4 KB write has one AW per 32 beats; 32 headers cover small-write bursts
   * - WREQ_DATA (``pool_wreq_data``)
     - W beats
     - 128
     - 32
     - covers the credit round trip at full rate (see below)
   * - RREQ_HDR (``pool_rreq_hdr``)
     - AR
     - 32
     - 8
     - as WREQ_HDR
   * - RSP_HDR (``pool_rsp_hdr``)
     - B
     - 64
     - 8
     - equal to the partner's write tags: every outstanding write has a B slot
   * - RSP_DATA (``pool_rsp_data``)
     - R beats
     - 96
     - 32
     - covers the round trip at one R beat per cycle (see below); the response ingress never
       waits (reorder space is reserved)
   * - STRM_DATA (``pool_strm_data``)
     - stream beats
     - 96
     - 32
     - covers the round trip at one stream beat per cycle (see below)

Round-trip check (Baseband-DFE). A data pool sustains a class at ``r`` beats per cycle only if
``pool >= r x RTT``, where RTT is the credit round trip: from the cycle a credit is consumed (the
message is loaded toward the packer) to the cycle the credit return that gives it back reaches the
counter. Its budget is about 47 lclk cycles: TX bridge output register 1, packer 2, FDI to FDI 14,
unpacker 2 (the ingress bypass and drain free the credit in the delivery cycle), threshold wait
(mean about 4, at most about 9 at 0.9 beats per cycle with a threshold of 8), credit-return
register 1, return message 20 (packer 2, FDI to FDI 14, unpacker 2, plus the flit it waits for),
counter update 1. The return message's packer stage also holds its arbitration wait (rule P2a):
with the reset weights (all 1) at most one place of each other class, at most 15 cycles that take
a message whatever the weights; the pools below keep their margin with those 15 cycles added.
Measured with the credit returns weighted at the earlier reset weights REQ, RSP, STRM 4 and CRED 1
(``make test TESTS="wr_4k_throughput perf_stream"``, seeds 1 2): ``perf_stream`` 52.4 to 55.6
cycles mean per pool against 46.8 to 48.2 with strict priority, ``wr_4k_throughput`` 67.7 to 71.2
against 65.5 to 69.4; throughput unchanged within 0.3 % (payload 90.0 to 90.1 %, W 0.955 and
0.992 beats per cycle). Those weights make a credit return wait for up to 12 places of the other
classes, hence the reset weights of 1. At the reset weights of 1, ``wr_4k_throughput`` seed 1 (run
by hand on the build of ``make test``) gave WREQ_DATA 67.1 and 69.3, RSP_HDR 65.5 and 65.8 cycles,
the figures of strict priority, and 0.958 and 0.994 beats per cycle; ``perf_stream`` at these
weights was not run. Of these only the three registers and the threshold wait are in the bridges.
Measured (bound checker of the TX bridge, per pool, mean over every credit of the run; test
``wr_4k_throughput`` and ``perf_stream``, seeds 1 to 3): WREQ_DATA 67 to 69 cycles (minimum 61),
STRM_DATA 67, RSP_HDR 66; test ``rd_random_both``: RSP_DATA 69, RREQ_HDR 70 to 72. The threshold
wait (credit freed to return taken by the packer) is 4.6 cycles on average at full rate. The
difference from the budget is the FDI-to-FDI latency, measured at 26 cycles against 14 in each
direction: these tests' channel model adds lane skew (up to 159 UI and one cycle between modules),
so the latest lane arrives after about 18 channel cycles instead of 6, and the receiver waits for
it. Over a channel of 6 cycles for every lane the round trip would be about 45 cycles (69 less
twice 12; not run), within the budget; the pools are sized for the skewed channel. With RTT = 69,
WREQ_DATA = 128 covers 1 beat per cycle with margin, and RSP_DATA and STRM_DATA are 96 beats so
that R and stream beats at 1 beat per cycle each (the rate of ``s_axi`` R and of ``s_axis``) are
not credit-limited (64 would hold them near 0.93; in ``perf_stream``, seed 1, the stream share
rose from 0.875 to 0.905 beats per cycle with 96, the payload from 88.8 to 90.0 %). The header
pools carry one
message per burst and are never the limit at these rates. RF-control runs at most 16 bytes per
cycle (one 32-byte RDI word every second cycle at 4 GT/s), i.e. at most 0.4 beats per cycle of
256 bits; its round trip is longer (gearbox), about 70 cycles, or 28 beats, under 32.

Initial exchange
~~~~~~~~~~~~~~~~

C1. The pool sizes travel in the adapter's parameter exchange (``LM_PARAM_REQ`` and
``LM_PARAM_RSP``, chapter "Die-to-die adapter"). When ``link_up`` rises, ``credits_load`` pulses for
one cycle with the partner's sizes on ``partner_pools``; the TX bridge loads each available-credit
counter with the partner's pool size (``dnb_credit_counter`` ``load``). The receiver's own ingress
buffers are empty at that moment and its return counters are zero.

Consumption
~~~~~~~~~~~

C2. A message consumes one credit of its pool when it is handed to the packer (AW: WREQ_HDR, W:
WREQ_DATA, AR: RREQ_HDR, B: RSP_HDR, R: RSP_DATA, stream: STRM_DATA). A message is handed over only
when its pool's available count is at least 1. Credit returns are never credited and consume
nothing. At most one credit per pool is consumed per cycle.

Release and return
~~~~~~~~~~~~~~~~~~

C3. The receiver frees one credit of a pool when an entry leaves that pool's ingress buffer (toward
its clock-crossing queue); it adds it to that pool's *pending-return* count.

C4. A credit return is *due* when, for any pool, the pending count reaches ``min(T, max(1,
pool/2))``, where ``T`` is ``TMR_CREDIT_THRESHOLD`` (0 acts as 1) and ``pool`` the local pool size
(a constant), or when any pending count is non-zero and ``TMR_CREDIT_RETURN`` cycles have passed
since the last credit return was taken by the packer (or since the first pending credit of an idle
period).

C5. When due, the TX side builds one credit-return message with all six pending counts (each at most
its pool, so 8 bits suffice), presents it on the CRED input and keeps it unchanged until the packer
takes it; at that handshake the sent counts are subtracted from the pending counts (credits freed
meanwhile stay pending). The CRED input is arbitrated by weight and taken within the wait bound of
P2a; at most one credit return per flit.

C6. The TX bridge adds each count of a received credit return to the pool's available counter
(``release_valid``, ``release_count``).

Why responses never block
~~~~~~~~~~~~~~~~~~~~~~~~~

Request and response traffic use separate pools, so a full request queue (completer fabric stalled)
holds only request credits. The response ingress buffers always drain: a B needs only its tag's B
table entry, which exists from AW acceptance; an R beat needs one reorder slot, which was reserved
at AR acceptance (R2). So the response that would free a request slot is never waiting for a request
slot, and RSP credits always come back. Write and read requests have separate pools, so a write
waiting for W credit never blocks a read. Credit returns are never credited and are taken within the
wait bound of P2a whenever the packer takes anything, so the traffic they release cannot block
them.

Invariants
~~~~~~~~~~

I1. Every available-credit counter stays in ``0 .. pool`` (partner's size). Checked by assertions in
F256 and F68. In Raw, where a corrupted credit return goes unseen, the counter saturates at the pool
size (and at 0), and the event is counted (``CNT_CREDIT_ERR``, ``ERR_CREDIT_OVERFLOW`` or
``ERR_CREDIT_UNDERFLOW``); ``dnb_credit_counter`` runs with ``saturate = raw_mode``.

I2. Ingress occupancy + pending return + messages in flight toward the receiver + partner's
available count = pool, for every pool, at every instant after link up (up to the messages in flight
on the link). Hence the ingress buffer never overflows in F256 and F68.

I3. Every message handed to the packer is delivered to the partner exactly once and in class order,
in F256 and F68 (the adapter's retry). In Raw, delivery is best effort.

Link loss and epochs
--------------------

E1. Link down ends the epoch (``link_up`` falls; ``epoch`` increments). The aclk halves of the
bridges learn the new status through a handshake crossing (chapter "Clocks, resets and
crossings"). Every message crossing between aclk and lclk carries the epoch in which it was created;
a receiving side drops a message whose epoch differs from its current epoch, or any message while it
sees the link down. Because the aclk side learns a new epoch some cycles after lclk, the lclk side
of the RX bridge drains its ingress buffers toward aclk only while the aclk view of the link,
returned to lclk with the aclk event word (crossing X8), equals its own epoch and link state;
otherwise aclk would drop an entry of the new epoch that it reads before it has seen that epoch.

E2. In lclk at link down: ingress buffers, pending-return counts, available-credit counters, the
packer's stream and the lclk side of every queue are emptied; they restart at the next link up with
the newly exchanged pools (C1).

E3. Requester side (aclk), at the first aclk cycle that sees the new epoch or the link down, every
outstanding tag that was accepted in an older epoch and is not done becomes *failed*:

* A write whose B had already arrived (done) returns that B. A failed write returns BRESP = SLVERR,
  BUSER = 0, once all its W beats have been taken on ``s_axi`` (beats still to come are taken and
  discarded).
* A read returns, on ``s_axi``, the beats already in the reorder buffer with their data and
  response; every beat not received is returned with RRESP = SLVERR, RDATA = 0, RUSER = 0, up to
  ``ARLEN + 1`` beats in all, RLAST on the last. So a failed read is a prefix of real beats followed
  by SLVERR beats (possibly all SLVERR). Messages of the old epoch still in the crossing queues are
  discarded (E1).
* Responses keep per-ID acceptance order (T2): a failed tag is returned when it reaches the head of
  its list, like any other.
* Each failed request counts once (``CNT_LINKDOWN_SLVERR``; events ``slverr_wr``, ``slverr_rd`` once
  per burst) and the first one captures ``ERR_LINKDOWN_SLVERR`` with the number of failed requests.

E4. While the link is not usable (down, or up with ``width_mismatch = 1``), new requests are
accepted as usual (W1, R2 without reservation) and answered locally: a write with BRESP = SLVERR
after its last W beat is taken; a read with ``ARLEN + 1`` beats of RRESP = SLVERR, RDATA = 0, RLAST
on the last. They take tags and keep per-ID order behind older requests of the same ID, and each
counts in ``CNT_LINKDOWN_SLVERR`` like E3. The requester never hangs on a dead link.

E5. Completer side (aclk), at the epoch change: every burst already started on ``m_axi`` (AWVALID
asserted) is completed: the AW handshake is finished, and the W beats not yet issued are issued with
WSTRB = 0, WDATA = 0, WUSER = 0, WLAST on the last, so the completer fabric sees complete bursts and
writes nothing more. AW, W and AR entries of the old epoch not yet issued are discarded. B and R of
old-epoch tags are taken and discarded (M4). Reads already issued complete on ``m_axi`` and are
discarded.

E6. Stream transfers in flight at link down are discarded (S4).

E7. ``width_mismatch = 1`` (the partner's ``axi_data_w``, from the capability exchange of training,
cannot be converted: DW3): the link stays up for the sideband and remote register access; the
protocol layer sends
no message (AXI answered by E4, stream discarded by S4) and reports ``ERR_WIDTH_MISMATCH`` once per
link up. Received messages, which a correct partner does not send, are dropped and counted as
message errors.

E8. An aclk reset alone takes the link down (chapter "Clocks, resets and crossings"), because the
partner's responses to forgotten tags could otherwise match new requests.

Reference model notes
~~~~~~~~~~~~~~~~~~~~~

The transaction-level model predicts, per die: the set of requests that reach the partner's
``m_axi`` (with tags replaced by the observed IDs), the data written and read, the responses on
``s_axi`` per ID in acceptance order, and the stream transfers in order. It must not predict: which
tag is assigned, the order of responses across different IDs, cycle timing, or, at link loss, how
long the prefix of real R beats of a failed read is (it checks the prefix-then-SLVERR shape and that
real beats carry correct data). A write failed by link loss may or may not have been performed by
the completer (fully or with its tail beats strobed off); the model treats the target bytes as
unknown afterwards.

Throughput arithmetic
---------------------

Baseband-DFE, F256, 1024-bit AXI. A W or stream beat with all-ones strobes is 1 header + 16 data
units = 17 units; an F256 payload is 31 units (248 bytes), so it holds 31 / 17 = 1.82 beats. One
256-byte flit per 500 MHz cycle is the raw lane bandwidth (128 GB/s).

Per cycle and direction, with 4 KB writes (32 beats) both ways at 0.9 beats per cycle and the stream
port saturated:

.. list-table::
   :header-rows: 1

   * - Traffic
     - Messages per cycle
     - Units per cycle
   * - W beats
     - 0.9
     - 15.3
   * - AW (one per 32 beats)
     - 0.028
     - 0.056
   * - B for the partner's writes
     - 0.028
     - 0.028
   * - Credit returns (threshold 8: about one per 8.9 cycles of W traffic, carrying the stream
       credits too)
     - about 0.12
     - 0.12
   * - Stream beats
     - 0.8 (the target's share)
     - 13.6
   * - Total
     - 1.88 of at most 2
     - 29.1 of 31

The payload (data bytes of W and stream beats) is ``(0.9 + 0.8) x 128 = 217.6`` bytes per 256-byte
flit: 85.0 % of the raw lane bandwidth. The upper bound with every unit carrying a full beat is
``248/256 x 16/17 = 91.2 %``. The margin is small, so the packer must be work-conserving and never
send a partly filled flit while messages wait (P3), and the two-messages-per-cycle limit binds:
with a credit threshold of 4 the credit returns rise to about 0.23 per cycle and the stream share
left under the two-message limit drops to 0.81 beats, which still meets 85 % but with no margin. The
performance tests therefore run with ``TMR_CREDIT_THRESHOLD`` = 8 (chapter "Latency and throughput
budget").
