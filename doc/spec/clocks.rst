Clocks, resets and crossings
============================

This chapter lists the clock domains of ``dnb_d2d_top``, their reset inputs, every signal that
crosses between domains with the common cell it uses, and what happens when a domain is reset alone.
Cell port lists are those of the chapter "Common cells". No other path crosses a domain boundary; a
crossing not listed here is a design error.

Domains
-------

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Reset input
     - Logic in the domain
   * - ``lclk``
     - 500 MHz (2.0 ns). Constant: it does not change with the data rate. Frequency-locked to the
       partner's (common reference, forwarded clock).
     - ``l_rst_n``
     - lclk halves of both protocol bridges (credit counters, ingress buffers, queues' lclk side),
       flit packer, flit unpacker, CRC unit, retry engine, adapter LSM, logical PHY transmit and
       receive, LTSM, sideband message queues, register file, interrupts and error log
   * - ``aclk``
     - 500 MHz, asynchronous to ``lclk``, any ratio
     - ``a_rst_n``
     - aclk halves of both protocol bridges: ``s_axi``, ``m_axi``, ``s_axis``, ``m_axis``, tag
       tracker, write-data buffer, read reorder buffer, B table
   * - ``pclk``
     - 100 MHz
     - ``p_rst_n``
     - APB4 slave interface and the pclk side of the register-access crossing; interrupt output
   * - ``sbclk``
     - 100 MHz
     - ``sb_rst_n``
     - sideband packet engine, framing and CRC, the sideband deserializer and serializer words of
       the AFE interface

The AFE presents receive lane words in ``lclk`` with a per-module word strobe (chapter "Analog
front-end ports"); the link clock runs at 500 MHz at every rate and the word strobe sets the
effective rate (every cycle at 8 GT/s, every second at 4 GT/s, every fourth at 2 GT/s).

Resets
------

RS1. Each reset input is active low and asynchronous at the pin. Each goes through one
``dnb_rst_sync`` (two stages) clocked by its own domain; its output is the synchronous active-low
``rst_n`` of that domain. Assertion reaches the logic asynchronously through the synchronizer's
asynchronous clear; deassertion is synchronous, two clock edges after the input rises.

RS2. Every crossing cell between two domains X and Y is reset by a *crossing reset*: the AND of the
two reset inputs (``x_rst_n & y_rst_n``, a single gate before the synchronizer), synchronized by a
``dnb_rst_sync`` into each of the two clocks. Both sides of a crossing are therefore in reset
whenever either domain is, and an async FIFO never sees one pointer reset without the other.

RS3. All control state uses synchronous reset on the domain's ``rst_n``; datapath registers have no
reset and nothing relies on initial values.

RS4. Ordering at power-up: the resets may be released in any order and at any time after their
clocks run. Each reset input must stay asserted for at least 4 cycles of its own clock while that
clock runs, and a crossing's logic leaves reset only when both of its domains have. The block does
nothing useful until ``l_rst_n`` and ``a_rst_n`` are both released; training starts only when
``LINK_CTRL.LINK_EN`` is set through APB, which needs ``p_rst_n`` released too; sideband
initialization needs ``sbclk`` running and ``sb_rst_n`` released.

Crossings
---------

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 12 40

   * - #
     - Signal or path
     - From
     - To
     - Cell and rule
   * - X1
     - Requests from ``s_axi``: AW, W, AR messages (with epoch)
     - aclk
     - lclk
     - one ``dnb_fifo_async`` per message kind (AW, W, AR), depth ``xing_depth``; message width of the kind
   * - X2
     - Stream transfers from ``s_axis`` (with epoch)
     - aclk
     - lclk
     - ``dnb_fifo_async``, depth ``xing_depth``
   * - X3
     - Responses from ``m_axi``: B and R messages (with epoch)
     - aclk
     - lclk
     - one ``dnb_fifo_async`` each, depth ``xing_depth``
   * - X4
     - Requests to ``m_axi``: AW, W, AR drained from the ingress buffers (with epoch)
     - lclk
     - aclk
     - one ``dnb_fifo_async`` each, depth ``xing_depth``
   * - X5
     - Responses to ``s_axi``: B and R drained from the ingress buffers (with epoch)
     - lclk
     - aclk
     - one ``dnb_fifo_async`` each, depth ``xing_depth``
   * - X6
     - Stream transfers to ``m_axis`` (with epoch)
     - lclk
     - aclk
     - ``dnb_fifo_async``, depth ``xing_depth``
   * - X7
     - Link status word ``{link_up, epoch, width_mismatch}``
     - lclk
     - aclk
     - ``dnb_cdc_handshake``; the lclk side sends the current word whenever it differs from the last
       word sent and the cell is idle, so aclk always ends at the latest value and sees every epoch
       change as a change. While the crossing reset is asserted, the aclk copy reads ``link_up =
       0``.
   * - X8
     - aclk event counts (link-down SLVERR answers, message errors detected in aclk) and the error
       reports of aclk (``ERR_AXI_RULE``, ``ERR_MSG_RSVD``, ``ERR_LINKDOWN_SLVERR``)
     - aclk
     - lclk
     - ``dnb_cdc_handshake``: one word of event increments accumulated since the last transfer, plus
       the oldest pending error report and the number of reports accumulated with it (7 bits,
       saturating); the lclk side adds the increments to the counters and presents the report to
       the first-error capture with the others counted as its further errors, so none is lost.
       The RX bridge's word also returns the aclk view of the link ``{usable, epoch}``, which gates
       the drain of its ingress buffers (chapter "Protocol layer", E1)
   * - X9
     - Protocol-layer down request (aclk side in reset)
     - aclk
     - lclk
     - none needed: it is the crossing reset of X1..X8 as seen in lclk (RS2), which the lclk bridge
       turns into ``proto_down_req``
   * - X10
     - APB register access request ``{write, addr, wdata, strb}``
     - pclk
     - lclk
     - ``dnb_cdc_handshake``; one access in flight; PREADY low until the completion returns
   * - X11
     - Register access completion ``{rdata, slverr}``
     - lclk
     - pclk
     - ``dnb_cdc_handshake``
   * - X12
     - Interrupt (level, OR of pending enabled causes)
     - lclk
     - pclk
     - ``dnb_cdc_sync`` (one bit); the ``irq`` output is the pclk flop
   * - X13
     - Sideband transmit packets (header, data, CRC) from the message queues
     - lclk
     - sbclk
     - ``dnb_fifo_async`` (chapter "Sideband controller" gives width and depth)
   * - X14
     - Sideband received packets to the message queues
     - sbclk
     - lclk
     - ``dnb_fifo_async``
   * - X15
     - Sideband status and control bits (sideband link detected, engine enable)
     - both
     - both
     - ``dnb_cdc_sync`` per bit, quasi-static
   * - X16
     - AFE status that is asynchronous to lclk (forwarded-clock lock, PLL lock)
     - AFE
     - lclk
     - ``dnb_cdc_sync`` per bit, one synchronizer per input (chapter "Analog front-end ports"):
       ``afe_pll_lock`` in the LTSM; ``afe_rx_clk_lock`` in the logical PHY receive, which applies
       the loopback override after it and gives the registered result to the LTSM

The depth ``xing_depth`` of X1..X6 (chapter "Parameters": 8 in Baseband-DFE, 4 in RF-control)
covers the crossing round trip of 8 cycles (write 1, pointer synchronization 2 + 1, read 1, and
back) at the configuration's top message rate, so each queue sustains full rate between
equal-frequency clocks: a queue of depth N moves at most N entries per round trip, and no message
kind moves more than one entry per link data beat (Baseband-DFE: one 128-byte beat per cycle at
8 GT/s, so 8; RF-control: a 32-byte beat every second cycle at 4 GT/s, so 4). Messages of several hundred bits cross only in async FIFOs; no multi-bit value crosses in
synchronizers. The CDC part of the latency budget is 4 lclk cycles per direction (chapter "Latency
and throughput budget").

Epoch rule for the bridge crossings: each message in X1..X6 carries the epoch (4 bits) of the side
that wrote it; the reading side drops a message whose epoch differs from its own current epoch, or
any message while it sees the link down (chapter "Protocol layer", rule E1). This is what makes a
quick link-down and link-up safe without flushing an async FIFO from one side.

Reset of one domain alone
-------------------------

.. list-table::
   :header-rows: 1

   * - Reset asserted
     - Effect
   * - ``l_rst_n`` alone
     - All lclk logic resets: LSM to RESET, retry state, credits, ingress buffers, LTSM, register
       file (registers return to their reset values; ``LINK_EN`` = 0). The link goes down. The
       crossing resets of X1..X16 assert: all bridge queues empty; the aclk side sees ``link_up =
       0`` (X7) and answers every outstanding request with SLVERR and completes started manager
       bursts (chapter "Protocol layer", "Link loss and epochs"). An APB access in flight completes
       with PSLVERR = 1 and PRDATA = 0. The partner sees its PHY leave ACTIVE and goes to LINKERROR
       (and answers its own outstanding requests).
   * - ``a_rst_n`` alone
     - aclk logic resets: tracker, tags, buffers, AXI and stream ports (the AXI masters and slaves
       on this clock are reset with it). The crossing resets of X1..X9 assert; the lclk bridge
       raises ``proto_down_req`` and the LSM enters LINKERROR, because the partner's responses to
       forgotten tags could otherwise be matched to new requests. The link restarts (RESET,
       training, parameter exchange) when the reset is released and ``LINK_EN`` is still set.
   * - ``p_rst_n`` alone
     - The APB interface and X10..X12 reset; an access in flight is abandoned (the APB master is
       reset too). Registers, which live in lclk, keep their values; the link is not affected.
       ``irq`` is low until the synchronizer refills.
   * - ``sb_rst_n`` alone
     - The sideband engine and X13..X15 reset; packets in flight are lost. The LTSM and LSM see no
       completion of their handshakes and recover by their resend and timeout rules (chapters
       "Sideband controller", "Link training state machine"); in ACTIVE the mainband keeps running,
       and remote register accesses in flight end with a timeout status.
