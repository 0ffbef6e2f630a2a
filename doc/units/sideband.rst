Sideband controller
===================

The sideband controller (``rtl/sideband/``, top ``dnb_sideband``) carries the TRAIN, LINKMGMT,
REGREQ and REGCPL messages between the two dies over the per-module sideband deserializer words
of the AFE. In ``sbclk`` it holds the packet engine of every module (bit alignment, SBINIT
alignment pattern and tail, packet framing, CRC-16, receive checks and the merge into the class
queues); the per-class queues cross between ``sbclk`` and ``lclk``; in ``lclk`` it serves the
TRAIN and LINKMGMT clients (LTSM and adapter LSM) on ``dnb_sb_msg_if``, runs the remote register
access (requester for the local mailbox, responder for the partner's accesses on the register
access bus), chooses the module each message goes on, and reports drops and errors. It implements
the chapter "Sideband controller"; the crossings are X13 to X15 of the chapter "Clocks, resets and
crossings".

Files: ``rtl/sideband/*.sv`` and the file list ``rtl/sideband/sideband.f`` (after
``rtl/pkg/pkg.f`` and ``rtl/common/common.f``). Bound checker:
``dv/assertions/dnb_sideband_sva.sv``.

Structure
---------

::

          lclk                            | crossings            | sbclk
   sb_train    tx --> txq entry {module,..} -> dnb_fifo_async x4 --> dnb_sb_engine: routing
   sb_linkmgmt tx                          | (depth 4, 131 bits)  |  per module m:
   requester (mailbox) -> REGREQ ------------/                   |   tx_engine -> afe_sb_tx_data
   responder -> REGCPL ----------------------/                   |   (SB_ALIGN, tail, SOP,
                                           |                      |    header, data, CRC, gap)
   sb_train    rx <-- queue head <---------- dnb_fifo_async x4 <-- |   rx_engine <- afe_sb_rx_data
   sb_linkmgmt rx                          | (depth 8, 129 bits)  |   (rx_align, SOP, CRC,
   requester <-- REGCPL head               |                      |    restart detection)
   responder <-- REGREQ head               |                      |  rx_merge: round robin,
   err_merge <-- drop events <-------------- dnb_fifo_async (4) <- |  CRC, code, source, room
   sbinit_active, sb_module_up, loopback --> dnb_cdc_sync -------> |
   sb_rx_locked, sb_tx_align_done <--------- dnb_cdc_sync <------- |  status registers
   sb_partner_restart <--------------------- dnb_cdc_pulse <------ |  partner restart

.. list-table:: Modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``dnb_sideband``
     - top: lclk control registers, crossings, status release after an SBINIT entry, message
       module, transmit queue entries, requester, responder, error merge
   * - ``dnb_sb_pkg``
     - transmit entry, receive event record, engine states, class priority, CRC-16 masks computed
       at elaboration from a bit-serial reference
   * - ``dnb_sb_engine``
     - sbclk: per-module transmitter and receiver, routing of the queue heads to the module they
       name, loopback, SBINIT entry, partner restart on the message module
   * - ``dnb_sb_tx_engine``
     - transmitter of one module: alignment pattern and tail in SBINIT, class priority, packet
       bytes, CRC, inter-packet gap
   * - ``dnb_sb_rx_engine``
     - receiver of one module: packet framing, CRC check, partner-restart detection, holding
       register
   * - ``dnb_sb_rx_align``
     - receive bit alignment of one module (8 offsets, lock on 16 alternating bytes)
   * - ``dnb_sb_rx_merge``
     - receive checks in order and delivery into the class queues; event register
   * - ``dnb_sb_crc``
     - CRC-16 of a packet body as constant-mask XOR reductions, header-only and full length side
       by side
   * - ``dnb_sb_requester``
     - remote access, requester side: one mailbox access at a time, tag, timeout, completion match
   * - ``dnb_sb_responder``
     - remote access, responder side: executes the partner's requests on ``reg_host``, completions
   * - ``dnb_sb_err_merge``
     - one error report per cycle from requester, responder and receive events; ``crc_drop``
       event

Ports
-----

``dnb_sideband #(parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE)``. ``NM`` =
``num_modules``.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Port group
     - Domain
     - Signals and meaning
   * - sbclk clock and resets
     - sbclk
     - ``sbclk``; ``sb_rst_n`` (engine); ``sbx_rst_n`` (crossing reset: both domains' resets
       combined and synchronized into sbclk)
   * - front end
     - sbclk
     - ``afe_sb_tx_data[NM*8]``, ``afe_sb_rx_data[NM*8]``: one byte per cycle per module, module
       ``m`` in ``[8m+7:8m]``, bit 0 first in time
   * - lclk clock and resets
     - lclk
     - ``clk``; ``rst_n`` (lclk logic); ``lx_rst_n`` (crossing reset synchronized into lclk)
   * - ``dnb_sb_msg_if.ctrl sb_train, sb_linkmgmt``
     - lclk
     - the TRAIN (LTSM) and LINKMGMT (adapter LSM) classes: ``tx_valid``/``tx_ready`` into the
       transmit queue, ``rx_valid``/``rx_msg`` the head of the receive queue after a register
       slice (``dnb_skid_buffer``), popped by the client with ``rx_ready``
   * - LTSM control (in)
     - lclk
     - ``sbinit_active``, ``sb_module_up[NM]``, ``sb_up`` (levels)
   * - LTSM status (out)
     - lclk
     - ``sb_rx_locked[NM]``, ``sb_tx_align_done[NM]``, ``sb_rx_pkt_seen[NM]`` (a good packet
       since the SBINIT entry), ``sb_msg_module`` (lowest up module), ``sb_partner_restart``
       (pulse)
   * - register block control
     - lclk
     - ``loopback`` (``LINK_CTRL.LOOPBACK``), ``sb_ctrl.remote_timeout``
       (``TMR_REMOTE_TIMEOUT``)
   * - ``dnb_reg_if.host reg_host``
     - lclk
     - the partner's accesses into the local register file (one in flight)
   * - mailbox
     - lclk
     - ``mbox_go`` (pulse), ``mbox_req`` (``mbox_req_t``), ``mbox_done`` (pulse), ``mbox_rsp``
       (``mbox_rsp_t``, held until the next done)
   * - events and error report
     - lclk
     - ``sb_events`` (``ev_sb_t.crc_drop``), ``err_report`` (``ERR_SRC_SIDEBAND``)

Packet engine (sbclk)
---------------------

Transmitter (``tx_state_e``):

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - State
     - Byte sent
     - Next
   * - ``TX_IDLE``
     - in SBINIT until the tail is done: ``SB_ALIGN0``/``SB_ALIGN1`` alternating; outside
       SBINIT while the reset notice runs: ``SB_NOTICE0``/``SB_NOTICE1`` alternating; else
       ``SB_IDLE``; when a packet is loaded: ``SB_SOP0``
     - SOP1 when a head that names this module is loaded (SBINIT: tail done; else module up)
   * - ``TX_SOP1``
     - ``SB_SOP1``; the CRC of the loaded body is registered
     - BODY
   * - ``TX_BODY``
     - header bytes 0..7, then data bytes 0..7 when ``has_data``
     - CRC0
   * - ``TX_CRC0``, ``TX_CRC1``
     - ``crc[15:8]``, ``crc[7:0]``
     - GAP
   * - ``TX_GAP``
     - ``SB_IDLE`` for ``SB_IPG_BYTES`` (2) cycles
     - IDLE

The class chosen at the load is the highest of TRAIN, LINKMGMT, REGCPL, REGREQ among the queue
heads that name this module. The transmitter sets the header fields that are the controller's:
``msg_class``, ``has_data`` (the entry's), ``sb_module`` (this module), the reserved bits 0. The
alignment tail: once this module's receiver has locked, ``SB_ALIGN_TAIL_BYTES`` (32) more
alignment bytes, then ``tx_align_done`` (cleared at the next SBINIT entry). A packet in progress at
an SBINIT entry is finished first. The reset notice: at the rising edge of the synchronized notice
request (an lclk register set by the lclk reset and cleared by the first SBINIT) the engine starts a
down-counter of ``SB_NOTICE_BYTES`` (32) on every transmitter, one notice byte a cycle in
``TX_IDLE``; no packet is loaded while it runs (no module is up then anyway), and SBINIT clears it.

Routing (``dnb_sb_engine``): each transmit queue head names its module. It goes to that module's
transmitter, or is popped and discarded when the module does not exist or may not send (in
SBINIT: its tail is not done; outside SBINIT: it is not up), the condition holding in two
consecutive cycles so that the skew between the separately synchronized SBINIT and module-up bits
at an SBINIT exit never discards. SBINIT_DONE messages name their module (``sb_module`` of the
LTSM's header); every other message goes on the message module, the lowest up module (chosen in
lclk when the entry is written).

Receiver (``rx_state_e``): ``dnb_sb_rx_align`` hunts for lock over the 8 bit offsets of
``{word, previous word}`` and locks on the lowest offset with ``SB_LOCK_BYTES`` (16) consecutive
alternating ``FF``/``00`` bytes; after lock one byte per cycle. ``RX_HUNT`` looks for ``SB_SOP0``
then ``SB_SOP1``; ``RX_BODY`` takes 8 header bytes and, by the header's ``has_data``, 8 data
bytes; ``RX_CRC0`` registers the first CRC byte and the computed CRC; ``RX_CRC1`` compares and
places the packet, good or bad, with its verdict in a one-entry holding register. While hunting,
``SB_RESYNC_BYTES`` (16) consecutive bytes each the complement of the previous one mean that the
partner sends ``SB_ALIGN``: outside SBINIT the receiver drops its lock and hunts again, and on the
message module ``partner_restart`` is raised. The SBINIT entry clears lock, tail and packet-seen
state in the cycle it raises ``sbinit_seen``.

Receive merge (``dnb_sb_rx_merge``): a ``dnb_rr_arb`` picks one holding register per cycle; the
checks run in the order of the chapter: CRC (``EV_CRC``, context header bits ``[15:0]``), known
code and matching ``has_data`` and, for SBINIT_DONE, the named module equal to the receiving one
(``EV_UNKNOWN``), source module (SBINIT: receiver locked; else module up; dropped without a
report), room in the class queue (``EV_OVERFLOW``, context the class). A packet that passes is
written into its class queue; one that needs a report waits while the event register is full.

Remote register access (lclk)
-----------------------------

Requester (``req_state_e``):

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - State
     - Action
     - Next
   * - ``REQ_IDLE``
     - ``mbox_go`` with ``sb_up`` = 0: done with ``MBOX_NO_SIDEBAND``; with ``sb_up``: tag + 1,
       timer loaded with ``TMR_REMOTE_TIMEOUT``
     - SEND
   * - ``REQ_SEND``
     - the request (``REG_RD_REQ`` or ``REG_WR_REQ``: tag, strobes, address, write data) is
       loaded into the output register toward the REGREQ queue
     - WAIT
   * - ``REQ_WAIT``
     - a completion at the REGCPL head with the same tag and the matching code: done with
       ``MBOX_OK``, or ``MBOX_REMOTE_ERROR`` and ``ERR_REMOTE_ERROR`` when bit [32] is set; timer
       expired: done with ``MBOX_TIMEOUT`` and ``ERR_REMOTE_TIMEOUT`` (context address); a
       ``TMR_REMOTE_TIMEOUT`` of 0 at ``mbox_go`` never expires
     - IDLE

Every REGCPL head is popped at once; one that does not match is discarded. The request stays in
the output register until the queue takes it, even after the access ended.

Responder (``rsp_state_e``): ``RSP_IDLE`` takes the REGREQ head into registers while ``sb_up`` (a
request arriving while ``sb_up`` is 0 is popped and discarded unanswered); an address in the
mailbox range goes straight to ``RSP_CPL`` with an error, any other to ``RSP_ACCESS`` (one access
on ``reg_host``, reads with strobes 0), ``RSP_WAIT`` until ``rsp_valid``, then ``RSP_CPL``: the
completion (same tag and address, bit [32] the error, read data 0 on error) waits for the REGCPL
queue, and the request is popped in the cycle the queue takes it, so a full completion queue holds
the requests back. An error completion raises ``ERR_REMOTE_REJECT`` (context ``[15:0]`` address,
``[16]`` write).

Errors and events: ``dnb_sb_err_merge`` keeps one pending report each for the requester and the
responder and reports one per cycle, requester first, then responder, then the head of the event
crossing (popped only when reported: ``ERR_SB_CRC`` with the ``crc_drop`` event in the same
cycle, ``ERR_SB_UNKNOWN``, ``ERR_SB_OVERFLOW``).

Crossings and resets
--------------------

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Crossing
     - Cell
     - Content
   * - transmit queues, lclk to sbclk (X13)
     - ``dnb_fifo_async`` x 4, depth 4
     - 131 bits ``{module, has_data, hdr, data}``
   * - receive queues, sbclk to lclk (X14)
     - ``dnb_fifo_async`` x 4, depth 8
     - 129 bits ``sb_msg_t``; the queue head is what the client sees (TRAIN and LINKMGMT through
       a ``dnb_skid_buffer`` each)
   * - receive events, sbclk to lclk
     - ``dnb_fifo_async``, depth 4
     - event kind and 16-bit context
   * - control, lclk to sbclk (X15)
     - ``dnb_cdc_sync``
     - SBINIT, module-up mask, loopback, reset notice request, from lclk registers
   * - status, sbclk to lclk (X15)
     - ``dnb_cdc_sync``
     - per module: lock, tail done, packet seen; the engine's SBINIT acknowledge
   * - partner restart
     - ``dnb_cdc_pulse``
     - pulse, passed on only outside SBINIT and with a module up

After an SBINIT entry the lclk status still shows the previous SBINIT until the engine has seen
the entry; the status outputs are masked from the entry until one cycle after the synchronized
acknowledge (if the previous acknowledge is still high, its fall is awaited first). ``sb_rst_n``
resets the engine, ``rst_n`` the lclk logic, ``sbx_rst_n`` and ``lx_rst_n`` every crossing cell.

Latency
-------

In sbclk: the first byte of a packet leaves the cycle after the head is offered to an idle
transmitter; a received packet is in its holding register 2 cycles after the word with its last
CRC byte and is written into its queue in the cycle it is picked. Measured from the cycle a
TRAIN or LINKMGMT message is taken (``tx_valid`` and ``tx_ready``) to the rise of ``rx_valid``,
with nothing else of its class in flight, in near-end loopback (no channel; 100 MHz ``sbclk``,
500 MHz ``lclk``): header-only messages (12 bytes on the wire, 60 lclk cycles) 89 to 94 lclk
cycles, messages with data (20 bytes, 100 cycles) 129 to 134 (``make test TESTS=regs_loopback``,
LATENCY lines of ``dnb_sideband_sva``, seeds 1 to 3, both dies). The part beyond the bytes on the
wire, about 30 cycles, is spent in the two crossings, the engines' registers, the CRC check and
the receive register slice of the TRAIN and LINKMGMT classes (one cycle; not measured stage by
stage). Requester:
the request reaches the REGREQ queue 2 cycles after ``mbox_go``; ``mbox_done`` follows the cycle
of the matching completion, or ``remote_timeout + 1`` cycles after ``mbox_go``.

Timing
------

The packet engine runs in ``sbclk`` (100 MHz in the latency figures of the chapter "Sideband
controller"): the CRC is a 128-input XOR tree (7 levels) and a 2:1 select, registered in both
directions; everything else is byte-wide. The lclk side has no wide logic: the requester's 24-bit
down counter, small state machines, the error merge; the TRAIN and LINKMGMT queue heads feed
their clients through a register slice each (``dnb_skid_buffer``: registered valid, data and
queue pop), so that neither the queue's read selection nor the clients' combinational ready (the
LTSM's and LSM's acceptance logic) forms a path across the units; the other queue heads feed
the requester and responder directly. No synthesis or timing result for this unit is
claimed here.

Parameters and elaboration checks
---------------------------------

``CFG`` must pass ``dnb_pkg::cfg_error`` and ``dnb_phy_pkg::phy_cfg_error``; ``sb_word_w`` must be
8 (one byte per sbclk per module) and ``num_modules`` 1 to 4. The engine cells check their module
counts and indices, ``SB_IPG_BYTES`` of at least 1 and ``SB_LOCK_BYTES`` of at least 2.

Bound checker
-------------

``dnb_sideband_sva`` (bound to every ``dnb_sideband`` by the bind at the end of its file): valid
and message held until ready on both directions of the TRAIN and LINKMGMT interfaces and on the
internal REGREQ and REGCPL paths; no receive queue written while full, no transmit queue popped
while empty, no internal receive queue popped while empty; the receive event record held until
taken; no receiver holding-register overrun; on ``reg_host`` the request held until ``req_ready``,
one access in flight, a response only for an outstanding access; ``mbox_go`` only while idle,
``mbox_done`` only for an outstanding access and at most ``remote_timeout + 2`` cycles after its
``mbox_go`` (no limit when ``remote_timeout`` was 0 at ``mbox_go``).

Differences from the specification
----------------------------------

* A remote request that arrives while ``sb_up`` is 0 is discarded without a completion; the
  chapter says requests are served while the sideband is up and says nothing of the others.

Verification
------------

There is no unit test folder for this unit (``dv/tests/`` has none for ``sideband``). The unit is
part of ``dnb_d2d_top`` and runs inside every top-level test (``dv/tests/top/*``), where both dies'
sidebands carry the training and link-management messages; its bound checker ``dnb_sideband_sva`` is
compiled there through ``dv/tb/tb_sva.f``, and the common cells' checkers (``dnb_fifo_async_sva``,
``dnb_cdc_pulse_sva``, ``dnb_rr_arb_sva``) through ``dv/assertions/common_sva.f``. Remote register
access (requester and responder, error answers, timeouts, a timeout of 0) runs in ``rra_mailbox``;
loopback, with one remote read, in ``regs_loopback``, which also measures the latency above; a cut
sideband in ``rra_mailbox`` and ``pm_timeout``; a delayed one in ``train_sb_delay_rfctl`` and
``train_sb_stale_rfctl``. ``sb_corrupt`` has the channel model corrupt chosen packets
(``add_sb_pkt_error``: a bad CRC, or an unknown code with a good CRC) in training, in a PM entry
and exit and in mailbox accesses, and checks ``CNT_SB_CRC_DROP``, ``ERR_SB_CRC`` and
``ERR_SB_UNKNOWN`` with the received header and the recovery by resends and timeouts;
``pm_wake_timeout`` drops every link-management packet of one direction. The receive overflow is
not exercised by any test.
