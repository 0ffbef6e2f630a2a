Sideband controller
===================

This chapter specifies the sideband: the framing of packets on the per-module sideband
deserializer words, the packet format and CRC, the message classes, every message code and its
fields, the queues and their acceptance, overflow and error rules, which module carries messages,
the crossing between ``sbclk`` and ``lclk``, and remote register access. The LTSM's use of the
training messages is in chapter "Link training state machine", the adapter's use of the link
management messages in chapter "Die-to-die adapter", the mailbox registers in chapter "Register
map". Encodings are in ``dnb_phy_pkg``.

Each module has a sideband in each direction (D. Das Sharma and M. M. Liu, "An Open Chiplet
Ecosystem ...", section III: a data lane and a forwarded clock per direction, used for training,
link management and register access). The framing, CRC use, header and message set are this
block's own; no conformance to the open standard is claimed.

.. contents::
   :local:
   :depth: 2

Structure
---------

* **Packet engine** (``sbclk``), one transmitter and one receiver per module: serializes packets
  into ``afe_sb_tx_data`` and finds them in ``afe_sb_rx_data`` (chapter "Analog front-end ports").
* **Message queues** (``lclk`` side of async FIFOs), per class and direction: TRAIN (LTSM),
  LINKMGMT (adapter LSM), REGREQ and REGCPL (remote register access). Consumers connect through
  ``dnb_sb_msg_if`` (one per class).
* **Remote register access** (``lclk``): the requester side serves the local mailbox, the
  responder side executes the partner's requests on the register access bus.

Framing on the deserializer words
---------------------------------

With ``sb_word_w = 8`` each module's sideband carries one byte per ``sbclk`` cycle in each
direction: byte = bits ``[7:0]`` of the word, bit 0 first in time. (A wider ``sb_word_w``, a later
value, would carry ``sb_word_w / 8`` bytes per cycle, byte 0 in the low bits.) The transmitter
always sends a byte; the receiver takes one every cycle.

.. list-table:: Byte values
   :header-rows: 1

   * - Name
     - Value
     - Use
   * - ``SB_IDLE``
     - ``8'h00``
     - between packets
   * - ``SB_ALIGN0``, ``SB_ALIGN1``
     - ``8'hFF``, ``8'h00``
     - the alignment pattern ``SB_ALIGN``: ``FF 00 FF 00 ...``
   * - ``SB_SOP0``, ``SB_SOP1``
     - ``8'h5A``, ``8'hC3``
     - start of packet, in this order
   * - ``SB_NOTICE0``, ``SB_NOTICE1``
     - ``8'hAA``, ``8'h55``
     - the reset notice: ``AA 55 AA 55 ...``, ``SB_NOTICE_BYTES`` (32) bytes

**Receive lock (bit alignment).** The deserializer's word boundary is arbitrary. While hunting, the
receiver tries the 8 bit offsets ``o``: the byte at offset ``o`` is bits ``[o+7:o]`` of
``{current word, previous word}``. It locks at ``o`` when ``SB_LOCK_BYTES`` (16) consecutive bytes
at ``o`` alternate ``8'hFF`` and ``8'h00``. ``o`` is then kept until the next SBINIT entry.

**Transmit in SBINIT.** Every module sends ``SB_ALIGN``; once its own receiver has locked it sends
``SB_ALIGN_TAIL_BYTES`` (32) more alignment bytes (the partner, already hunting because it is
sending the pattern itself, locks within 16) and then ``SB_IDLE`` and packets.

**Packet boundaries.** After lock, while not inside a packet, the receiver looks for ``SB_SOP0``
followed by ``SB_SOP1``; the byte after them is header byte 0. The header's ``has_data`` bit gives
the length. After the last CRC byte the receiver hunts again. The transmitter leaves at least
``SB_IPG_BYTES`` (2) idle bytes between packets, so a receiver that started a false packet (on a
corrupted idle byte) loses at most the packet that overlaps it.

**Partner restart.** While hunting for a start of packet, ``SB_RESYNC_BYTES`` (16) consecutive
bytes that are each the complement of the previous one mean that the partner is sending
``SB_ALIGN`` or its reset notice (at any bit offset): the partner restarted its sideband or was
reset. On the message module this is reported to the LTSM (TRAINERROR, then a new SBINIT;
chapter "Link training state machine", "Partner reset"); the receiver returns to hunting for lock.

**Reset notice.** From the release of its lclk reset until its first SBINIT, the controller sends
the reset notice once on every module, outside packets: ``SB_NOTICE_BYTES`` bytes alternating
``SB_NOTICE0`` and ``SB_NOTICE1``, starting when the notice request (an lclk level, set by the
reset and cleared by the first SBINIT) reaches ``sbclk``. An SBINIT ends it early. Each notice byte
is the complement of the previous one at every bit offset (so the partner sees a partner restart),
and no bit offset shows ``SB_ALIGN0`` or ``SB_ALIGN1`` (so a receiver hunting for lock never
locks on it). ``sb_rst_n`` alone restarts no notice unless the lclk logic has not been through
SBINIT since its own reset.

Packet format
-------------

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0, 1
     - ``SB_SOP0``, ``SB_SOP1``
   * - 2 .. 9
     - header ``hdr[63:0]``, ``hdr[7:0]`` first
   * - 10 .. 17
     - data ``data[63:0]``, ``data[7:0]`` first, only when ``has_data = 1``
   * - last two
     - CRC: ``crc[15:8]``, then ``crc[7:0]``

A packet is 12 bytes (header only) or 20 bytes (with data): 120 or 200 ns at 100 MHz.

**CRC.** CRC-16, polynomial ``0x1021`` (x^16 + x^12 + x^5 + 1), initial value ``0xFFFF``, no final
XOR, non-reflected: each byte is fed most significant bit first, bytes in packet order, over the
header bytes and the data bytes (8 or 16 bytes; the start bytes are not covered). The same
conventions as the F68 flit CRC (chapter "Flit and message formats"). At 144 covered bits it
detects every error of 1, 2 or 3 bits, every odd number of bit errors (the polynomial has the
factor x + 1), and every error burst of up to 16 bits in the CRC's bit order (a burst on the wire
spanning at most two bytes). A packet with a bad CRC is dropped and counted.

Header
~~~~~~

``sb_hdr_t`` (64 bits):

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``msg_class``
     - ``sb_class_e``: 0 TRAIN, 1 LINKMGMT, 2 REGREQ, 3 REGCPL
   * - 2
     - ``has_data``
     - 64 data bits follow; must match the code (``sb_code_has_data``)
   * - 3
     - reserved
     - sent 0, ignored
   * - 11:4
     - ``code``
     - message code within the class
   * - 19:12
     - ``attempt``
     - training attempt number (TRAIN and LINKMGMT); 0 in REGREQ and REGCPL
   * - 21:20
     - ``sb_module``
     - module whose sideband carries the packet
   * - 23:22
     - reserved
     - sent 0, ignored
   * - 63:24
     - message fields
     - per code (tables below); unused bits sent 0, ignored

Message set
-----------

TRAIN class
~~~~~~~~~~~

TRAIN codes are ``{state[4:0], kind[2:0]}`` with the LTSM state that owns the message and kind 0
``REQ``, 1 ``RSP``, 2 ``RESULT_REQ``, 3 ``RESULT_RSP``, 7 ``NOTIFY``. "Fields" are header bits.

.. list-table::
   :header-rows: 1
   :widths: 8 30 8 54

   * - Code
     - Message
     - Data
     - Fields
   * - ``0x08``
     - ``SBINIT_DONE_REQ``
     - no
     - [27:24] sender's receive-lock mask; sent on the module it names in ``sb_module``
   * - ``0x09``
     - ``SBINIT_DONE_RSP``
     - no
     - sent on the same module
   * - ``0x10``
     - ``PARAM_REQ``
     - yes
     - data ``phy_param_t``
   * - ``0x11``
     - ``PARAM_RSP``
     - no
     -
   * - ``0x18``, ``0x19``
     - ``CAL_DONE_REQ``, ``_RSP``
     - no
     -
   * - ``0x20``, ``0x21``
     - ``REPAIRCLK_START_REQ``, ``_RSP``
     - no
     -
   * - ``0x22``
     - ``REPAIRCLK_RESULT_REQ``
     - no
     - [27:24] modules whose track lane or forwarded-clock lock failed
   * - ``0x23``
     - ``REPAIRCLK_RESULT_RSP``
     - no
     -
   * - ``0x28``, ``0x29``
     - ``REPAIRVAL_START_REQ``, ``_RSP``
     - no
     -
   * - ``0x2A``
     - ``REPAIRVAL_RESULT_REQ``
     - no
     - [27:24] valid lane failed; [31:28] no aligned data lane
   * - ``0x2B``
     - ``REPAIRVAL_RESULT_RSP``
     - no
     -
   * - ``0x30``, ``0x31``
     - ``REVERSAL_START_REQ``, ``_RSP``
     - no
     -
   * - ``0x32``
     - ``REVERSAL_RESULT_REQ``
     - no
     - [27:24] reversed; [31:28] inconclusive
   * - ``0x33``
     - ``REVERSAL_RESULT_RSP``
     - no
     -
   * - ``0x38``, ``0x39``
     - ``REPAIRMB_START_REQ``, ``_RSP``
     - no
     -
   * - ``0x3A``
     - ``REPAIRMB_RESULT_REQ``
     - yes
     - [25:24] module of the record; data ``repair_rec_t``
   * - ``0x3B``
     - ``REPAIRMB_RESULT_RSP``
     - no
     - [25:24] module answered
   * - ``0x40``
     - ``RETRAIN_REQ``
     - no
     - [31:24] reason: 0 adapter request, 1 L1 exit, 2 partner request
   * - ``0x41``
     - ``RETRAIN_RSP``
     - no
     -
   * - ``0x48``
     - ``SPEEDCHANGE_DONE_REQ``
     - no
     - [25:24] rate now running (``rate_e``)
   * - ``0x49``
     - ``SPEEDCHANGE_DONE_RSP``
     - no
     -
   * - ``0x50``, ``0x51``
     - ``DATATRAIN_START_REQ``, ``_RSP``
     - no
     -
   * - ``0x52``
     - ``DATATRAIN_RESULT_REQ``
     - yes
     - [25:24] module of the record; data ``repair_rec_t``
   * - ``0x53``
     - ``DATATRAIN_RESULT_RSP``
     - no
     - [25:24] module answered
   * - ``0x58``
     - ``REPAIR_DONE_REQ``
     - no
     - [27:26] width (``width_e``) of the new map
   * - ``0x59``
     - ``REPAIR_DONE_RSP``
     - no
     -
   * - ``0x60``
     - ``SPEEDDEGRADE_DONE_REQ``
     - no
     - [25:24] new rate
   * - ``0x61``
     - ``SPEEDDEGRADE_DONE_RSP``
     - no
     -
   * - ``0x68``
     - ``LINKINIT_REQ``
     - no
     - [25:24] rate, [27:26] width, [31:28] active module mask
   * - ``0x69``
     - ``LINKINIT_RSP``
     - no
     -
   * - ``0x70``
     - ``PM_REQ``
     - no
     - [24] 0 L1, 1 L2
   * - ``0x71``
     - ``PM_RSP``
     - no
     -
   * - ``0x8F``
     - ``TRAINERROR_NOTIFY``
     - no
     - [31:24] error code of the sender's cause (0 none); never answered

LINKMGMT class
~~~~~~~~~~~~~~

Codes for the adapter LSM; data layouts and use in chapter "Die-to-die adapter" (PX1 and "Other
LINKMGMT messages"). They carry the sender's training attempt number.

.. list-table::
   :header-rows: 1

   * - Code
     - Message
     - Data
   * - ``0x01``
     - ``LM_PARAM_REQ``
     - yes: offered formats, stack ID, FDI width, six pool sizes of 8 bits, RDI width code (PX1)
   * - ``0x02``
     - ``LM_PARAM_RSP``
     - yes: as PX1, with the selected format
   * - ``0x03``, ``0x04``
     - ``LM_ACTIVE_REQ``, ``LM_ACTIVE_RSP``
     - no
   * - ``0x05``
     - ``LM_PM_REQ``
     - yes: [1:0] requested state (1 L1, 2 L2)
   * - ``0x06``
     - ``LM_PM_ACK``
     - yes: [1:0] agreed state; sent by the responder and then by the initiator (PM entry abort)
   * - ``0x07``
     - ``LM_PM_NAK``
     - yes: [0] ABORT (1: the sender ends the entry because traffic waits at its FDI; 0: drain
       timeout, or the answer to a withdrawn request)
   * - ``0x08``, ``0x09``
     - ``LM_WAKE_REQ``, ``LM_WAKE_RSP``
     - no
   * - ``0x0A``
     - ``LM_RETRAIN_REQ``
     - yes: [7:0] reason
   * - ``0x0B``
     - ``LM_LINKERROR``
     - yes: [7:0] reason

REGREQ and REGCPL classes
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 62

   * - Class
     - Code
     - Data
     - Fields
   * - REGREQ
     - ``0x01`` ``REG_RD_REQ``
     - no
     - [31:24] tag, [55:40] byte address (bits [41:40] = 0)
   * - REGREQ
     - ``0x02`` ``REG_WR_REQ``
     - yes: [31:0] write data, [63:32] 0
     - [31:24] tag, [35:32] byte strobes, [55:40] byte address
   * - REGCPL
     - ``0x01`` ``REG_RD_CPL``
     - yes: [31:0] read data (0 on error)
     - [31:24] tag, [32] error, [55:40] address of the request
   * - REGCPL
     - ``0x02`` ``REG_WR_CPL``
     - no
     - [31:24] tag, [32] error, [55:40] address of the request

The attempt field is 0 in both classes.

Data layouts
~~~~~~~~~~~~

``phy_param_t`` (``PARAM_REQ`` data):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - ``max_rate``: highest rate offered (``ctrl_t.link.max_rate``)
   * - 4:2
     - ``modules``: modules offered, 1, 2 or 4 (``ctrl_t.link.max_modules``)
   * - 11:5
     - ``lanes``: lanes offered per module, ``cfg.lanes >> ctrl_t.link.max_width``
   * - 14:12
     - ``spares``: ``cfg.spares``
   * - 15
     - ``pkg_style``
   * - 26:16
     - ``axi_data_w``: ``cfg.axi_data_w`` (256, 512, 1024)
   * - 29:27
     - ``rdi_code``: ``log2(rdi_bytes / 32)``
   * - 34:30
     - ``word_w``: ``cfg.word_w``
   * - 41:35
     - ``phys_lanes_cfg``: ``cfg.lanes``
   * - 44:42
     - ``formats``: ``ctrl_t.link.format_mask`` (informational)
   * - 47:45
     - reserved, 0
   * - 55:48
     - ``version``: ``PHY_PARAM_VERSION`` = 1
   * - 63:56
     - reserved, 0

``repair_rec_t`` (``REPAIRMB_RESULT_REQ`` and ``DATATRAIN_RESULT_REQ`` data; rules in chapter
"Link training state machine", "Repair records and verdicts"):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - ``verdict``: 0 PASS, 1 REPAIR, 2 WIDTH, 3 SPEED (``verdict_e``)
   * - 2
     - ``half_upper``: preferred region for the narrower width
   * - 3
     - ``valid_fail``
   * - 7:4
     - ``count``: entries of ``lane`` used, 0..8
   * - 8+7k+6 : 8+7k
     - ``lane[k]``, k = 0..7: failed receive physical lane, ascending

Receive checks, queues and acceptance
-------------------------------------

Every received packet is checked in this order; the first failing check drops it:

1. CRC: ``sb.crc_drop`` event (``CNT_SB_CRC_DROP``), ``ERR_SB_CRC`` (context header bits [15:0]).
2. Known code for its class and ``has_data`` matching the code (``sb_code_known``,
   ``sb_code_has_data``): else ``ERR_SB_UNKNOWN``. A TRAIN ``SBINIT_DONE_*`` whose ``sb_module``
   differs from the receiving module is also unknown.
3. Source module: packets are accepted from every module that is up (SBINIT), and in SBINIT from
   every locked module.
4. Queue space: the class's receive queue full: drop the new packet, ``ERR_SB_OVERFLOW``
   (context class). TRAIN and LINKMGMT hold ``SB_RXQ_DEPTH`` + 2 = 10 messages (the queue and its
   two-entry receive-head register), REGREQ and REGCPL hold ``SB_RXQ_DEPTH`` = 8. Every dropped
   TRAIN or LINKMGMT request is resent by its sender; a dropped response is recovered by the resend
   of its request (answered again) or by the implied response; a dropped register request or
   completion ends in the requester's timeout.

A queued message waits at the head of its queue until its consumer pops it. The consumer pops only
when its state machine is in a state that expects that message, or to discard a stale one (LTSM:
chapter "Link training state machine", "Message acceptance"; LSM: chapter "Die-to-die adapter",
"Sideband message acceptance"). Consumers count their stale discards (``phy.stale_msg``,
``adapter.stale_msg``; ``CNT_SB_STALE``, ``ERR_SB_STALE`` with [7:0] message attempt and [15:8]
current attempt). REGREQ and REGCPL are popped as soon as they can be served.

Order: messages of one class are delivered in the order they were received; the sender sends
them in queue order on one module, so order is kept end to end.

Transmit
--------

* Transmit queue per class: ``SB_TXQ_DEPTH`` = 4 messages (async FIFO, entry width below); a
  consumer waits on ``tx_ready``.
* Arbitration between classes, per packet, fixed priority: TRAIN, LINKMGMT, REGCPL, REGREQ
  (completions before requests, so a stream of requests never blocks the completions that end
  them). One packet at a time per module.
* **Module.** During SBINIT each ``SBINIT_DONE_*`` goes on the module it names. From the exit of
  SBINIT every message goes on the *message module*: the lowest-numbered module that came up in
  SBINIT. Each die chooses for its own transmit direction; receivers accept from every up module,
  so the two choices need not agree. Modules that are not up send ``SB_IDLE``.
* Header fields the controller fills: ``sb_module``; the consumer fills the rest.
* **Resend and timeout** are the consumers' (LTSM rule H1 with ``TMR_RESEND_TIMEOUT`` and
  ``TMR_RESEND_LIMIT``; LSM with ``TMR_RESEND_TIMEOUT`` and ``TMR_LSM_TIMEOUT``; mailbox with
  ``TMR_REMOTE_TIMEOUT``). The controller itself never resends.

Clock crossing
--------------

Queues are ``dnb_fifo_async`` between ``sbclk`` and ``lclk`` (chapter "Clocks, resets and
crossings", X13 and X14):

.. list-table::
   :header-rows: 1

   * - Crossing
     - Entry
     - Depth
   * - Transmit, per class (``lclk`` to ``sbclk``)
     - 131 bits: ``{module[1:0], has_data, hdr[63:0], data[63:0]}``; ``module`` is the one to
       send on (message module, or the SBINIT module)
     - 4
   * - Receive, per class (``sbclk`` to ``lclk``)
     - 129 bits: ``sb_msg_t`` ``{hdr, data, has_data}``; the receive queue itself
     - 8 (``SB_RXQ_DEPTH``): REGREQ and REGCPL hold 8; TRAIN and LINKMGMT hold 10, the queue and
       its two-entry receive-head register

Status crossing (X15, ``dnb_cdc_sync`` per bit, quasi-static): per-module receive lock and
transmit state (SB_ALIGN, tail done) from ``sbclk``; SBINIT start, message module and the
per-module transmit enable from ``lclk``. The partner-restart indication crosses as a pulse
(``dnb_cdc_pulse``). ``sb_rst_n`` alone resets the engine and the crossings: packets in flight are
lost and the consumers recover by their resend and timeout rules.

**Loopback.** With ``LINK_CTRL.LOOPBACK = 1`` each module's transmit bytes are fed to its own
receiver in place of ``afe_sb_rx_data`` (``afe_sb_tx_data`` is still driven), so every message
reaches the sending die's own queues and the die is its own partner.

Latency (one way, back to back, 100 MHz ``sbclk``, 500 MHz ``lclk``): a header-only packet is 12
bytes, 60 ``lclk`` cycles on the wire, a packet with data 20 bytes, 100 cycles; the two crossings
(each a few ``sbclk`` cycles), the engines' registers and the CRC check add about 30: about 90
cycles header-only and about 130 with data from the client's transmit handshake to the message at
the head of the partner's receive queue.

Remote register access
----------------------

**Requester** (this die's mailbox, chapter "Register map"): the register block hands over one
access (``mbox_req_t``: write, address, data, strobes) at a time. With ``status.phy.sb_up = 0`` it
is refused at once (``mbox_status`` "no sideband"). Otherwise the controller sends ``REG_RD_REQ`` or
``REG_WR_REQ`` with the next tag (8-bit counter, incremented per request) and starts
``TMR_REMOTE_TIMEOUT``:

* a completion whose tag and code match the outstanding request ends it: OK, or remote error when
  bit [32] is 1 (``ERR_REMOTE_ERROR`` context address); read data from ``REG_RD_CPL`` data
  [31:0];
* expiry ends it with timeout (``ERR_REMOTE_TIMEOUT``, context address); the tag is retired;
* a completion with another tag, or one arriving after the timeout, is popped and discarded
  without an error report.

**Responder** (the partner's accesses to this die): each ``REG_RD_REQ`` and ``REG_WR_REQ`` at the
head of the REGREQ queue is executed as one access of the register access bus host "sideband",
with the APB decode and error rules, the mailbox range ``0x700`` - ``0x7FF`` refused; then a
completion with the same tag and address goes into the REGCPL transmit queue (the request is popped
only when there is room, so the queues apply backpressure, never drop). An error completion also
raises ``ERR_REMOTE_REJECT`` (context address, [16] write). Requests are served while the sideband
is up, whatever the LTSM state (``SB_UP``), so a die whose mainband failed can still be inspected.
