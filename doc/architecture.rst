Architecture
============

This chapter gives the structure of the block: its layers and units, what passes between them, the
clock domains and the RAMs. The chapters that follow give the bit layouts and the rules.

Layers and boundaries
---------------------

The block follows the three-layer split of a die-to-die link described in D. Das Sharma and
M. M. Liu, "An Open Chiplet Ecosystem for Constructing System-in-Package with Universal Chiplet
Interconnect Express (UCIe)" (section on layering): a protocol layer, a die-to-die adapter and a
logical PHY. The boundary between the protocol layer and the adapter is the flit-aware interface
(FDI); the boundary between the adapter and the logical PHY is the raw interface (RDI). Flit header
layout, CRC polynomials, scrambler, sideband message set and training substates are this block's
own.

::

   aclk |                         lclk                                               | AFE
   AXI sub  -> TX bridge ==CDC==> credit check -> packer --FDI--> adapter TX --RDI--> PHY TX -> lanes
   AXIS in  ->  (tracker, write-data buffer)     (arbiter)       (CRC, retry)        (stripe, scramble,
   AXI mgr B/R ->                                                                     remap, patterns)
   AXI mgr  <- RX bridge <==CDC== ingress buffers <- unpacker <--FDI-- adapter RX <--RDI-- PHY RX <- lanes
   AXI sub B/R <- (reorder, SLVERR)  (credit release)              (CRC check, ack/nak) (deskew, unmap,
   AXIS out <-                                                                          descramble)
                             adapter LSM <-> LTSM <-> sideband controller ==CDC==> sbclk packet engine
                       registers, interrupts, error log (lclk) <==CDC== APB4 (pclk)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit (``rtl/`` folder)
     - Clock
     - Function
   * - Protocol TX bridge (``tx_bridge``)
     - aclk, lclk
     - AXI4 subordinate AW/W/AR intake, tag tracker with ID remap, write-data buffer, manager-side
       B/R intake, AXI4-Stream input, per-class crossings, per-pool credit counters and checks
   * - Protocol RX bridge (``rx_bridge``)
     - lclk, aclk
     - per-queue ingress buffers (the credit pools), credit release, crossings, AXI4 manager issue,
       B/R return in per-ID order, read reorder buffer, SLVERR on link loss, AXI4-Stream output
   * - Flit packer and arbiter (``packer``)
     - lclk
     - weighted round-robin over request, response, stream and credit-return classes; packing of
       the message unit stream into Raw, F68 and F256 flits; partial-flit timeout; pad
   * - Flit unpacker (``unpacker``)
     - lclk
     - protocol and stack ID demux, message extraction across flit boundaries, credit-return
       extraction, delivery into the ingress buffers
   * - CRC unit (``crc``)
     - lclk
     - 2-stage CRC-32 and CRC-16 generator and checker, one 256-byte flit per cycle
   * - FEC unit (``fec``)
     - lclk
     - F256 FEC encoder (2 stages) and decoder (5 stages): four interleaved RS(64,62) codewords,
       one symbol corrected per codeword; in the adapter of configurations with F256 only
   * - Retry engine (``retry``)
     - lclk
     - flit framing, retry buffer (single-port RAM), sequence numbers, coalesced ack and nak,
       go-back-N replay, replay timer, escalation to retrain
   * - Adapter link state manager (``lsm``)
     - lclk
     - RESET, ACTIVE, L1, L2, RETRAIN, LINKERROR; parameter exchange; PM handshakes; 68-byte
       gearbox onto the RDI
   * - Logical PHY transmit (``phy_tx``)
     - lclk
     - width gearbox, byte-to-lane striping, valid framing, scrambling, training patterns, lane
       reversal, spare remap, width degrade
   * - Logical PHY receive (``phy_rx``)
     - lclk
     - lane unmap, deskew FIFOs, module alignment, descrambling, pattern compare with per-lane error
       counters, de-striping
   * - Link training state machine (``ltsm``)
     - lclk
     - sideband init, mainband init, mainband training with speed and width degrade, link init,
       active, retrain, low power, train error; programmable timers including PLL relock
   * - Sideband controller (``sideband``)
     - lclk, sbclk
     - packet engine and framing in sbclk, per-class message queues in lclk, crossings, remote
       register access with timeouts
   * - Registers, interrupts, error log (``regs``)
     - lclk, pclk
     - APB4 slave and crossing, capabilities, control, status, counters, first-error capture,
       interrupts
   * - Common cells (``common``)
     - any
     - synchronizers, reset synchronizer, pulse and handshake crossings, FIFOs, skid buffer, RAM
       wrappers, clock gate, arbiters, credit counter

Interfaces between units are SystemVerilog interfaces with modports (``rtl/pkg``): ``dnb_fdi_if``,
``dnb_rdi_if``, ``dnb_msg_if`` (bridge to packer), ``dnb_msg_rx_if`` (unpacker to ingress buffers),
``dnb_credit_if``, ``dnb_sb_msg_if`` (clients to the sideband controller), ``dnb_reg_if`` and
``dnb_link_if`` (link status to the protocol layer). The top level ``dnb_d2d_top`` has flat ports
grouped by interface; the two shipped configurations are the wrappers ``dnb_d2d_bbdfe`` and
``dnb_d2d_rfctl``.

Why the crossings sit inside the bridges
----------------------------------------

The receive side of the FDI has no backpressure, so a FIFO between the adapter and a slower AXI
clock could overflow. The ingress buffers therefore sit in the link clock domain, where the credits
bound their occupancy, and only their drain side crosses into the AXI clock, where it can stall.

RAMs
----

All RAMs are instances of the common RAM wrappers: the retry buffer (single port), the write-data
buffer (one read, one write port), the read reorder buffer (1R1W, space reserved at AR issue), the
ingress buffers per queue (1R1W, two banks) and the deskew FIFOs (flops). The wrappers have
behavioural models for simulation and map arrays over 4,096 bits to the ASAP7 macros in synthesis.
