Register map
============

This chapter is the software view of the block: the APB4 register port, the register map, every
field with its access type and reset value, the interrupt and first-error logic, the remote register
access mailbox, and what the partner die reads and writes through the sideband. The SystemVerilog
package ``dnb_reg_pkg`` (``rtl/pkg/dnb_reg_pkg.sv``) holds the same map as named constants and the
records that connect the register block to the other units; the C header ``sw/dnb_regs.h`` holds it
for software. The three must agree; a change is made here first.

The column *Release 1* of each table is the plan of this release: ``implemented`` means the register
is part of release 1. The register block is written against this chapter; the marks are confirmed
when it is integrated, and a register that is not then working is marked ``not yet`` and listed in
the known-issues list. At integration every register marked ``implemented`` is present in the
register block and checked over APB by the register block's unit test (reset value, access type,
fields, the effective control values and the counters' events); the functions of other units
behind some of them (power-management request, remote register access, lane repair and degrade)
are not yet tested at the top level, as the README's known issues say.

.. contents::
   :local:
   :depth: 1

Register port
-------------

Bus and clock
~~~~~~~~~~~~~

* APB4 subordinate (``PSEL``, ``PENABLE``, ``PWRITE``, ``PADDR[15:0]``, ``PWDATA[31:0]``,
  ``PSTRB[3:0]``, ``PPROT[2:0]``, ``PRDATA[31:0]``, ``PREADY``, ``PSLVERR``) in the APB clock
  domain (``pclk``, 100 MHz, reset ``pclk`` domain).
* Registers are 32 bits wide, at byte addresses that are multiples of 4. The map occupies 4 KiB:
  ``0x0000`` to ``0x0FFF``.
* The register file lives in the link clock domain (``lclk``). An APB access crosses to ``lclk``
  through a request/acknowledge handshake (common cell ``dnb_cdc_handshake``), is executed there,
  and its response crosses back. ``PREADY`` stays low until the response has returned; an access
  therefore takes a few ``pclk`` cycles (at least 3). Accesses are atomic: a 32-bit read returns one
  consistent value of the register.
* The register file has two hosts on the register access bus (``dnb_reg_if``): the APB crossing and
  the sideband controller, which executes the partner's remote accesses. They are served one at a
  time, round robin; each access is atomic with respect to the other host.
* ``PPROT`` is ignored. ``PSTRB`` is honoured per byte: a byte lane with ``PSTRB`` low is not
  written (in a W1C or W1S register its bits count as 0). A write with ``PSTRB = 0`` is legal and
  changes nothing.

Error response (PSLVERR)
~~~~~~~~~~~~~~~~~~~~~~~~

An access completes with ``PSLVERR = 1`` and has no effect when:

1. ``PADDR[15:12]`` is not zero, or ``PADDR[11:0]`` names no register of this chapter
   (unmapped, including the reserved gaps inside each group);
2. ``PADDR[1:0]`` is not zero (misaligned);
3. it addresses a per-module register (``EQ_PRESET_M<m>``, ``REPAIR_MAP_M<m>``) of a module *m*
   that the configuration does not have (``m >= num_modules``);
4. it is a write to a read-only (RO) register;
5. it is a write to ``MBOX_ADDR``, ``MBOX_WDATA`` or ``MBOX_CMD`` while ``MBOX_STATUS.BUSY`` is 1,
   or a write to ``MBOX_CMD`` with both ``READ`` and ``WRITE`` set;
6. the link clock domain is reset while the access is in flight (chapter "Clocks, resets and
   crossings").

A read with ``PSLVERR`` returns ``PRDATA = 0``. Writes to W1C and W1S registers never raise
``PSLVERR`` on their own; neither do writes of reserved field encodings, which are stored and
interpreted as each field says. Reserved bits (bits not listed in a register's field table) read 0
and ignore writes.

The same rules decide the error bit of a remote access completion (see "Access by the partner").

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Type
     - Behaviour
   * - RO
     - Read-only. A write is refused with ``PSLVERR`` and has no effect.
   * - RW
     - Read and write. A read returns the last value written (reserved bits 0).
   * - W1C
     - Status bits set by hardware; writing 1 to a bit clears it, writing 0 has no effect. When
       hardware sets a bit in the same ``lclk`` cycle as software clears it, the set wins (no event
       is lost). RO fields inside a W1C register ignore writes.
   * - W1S
     - Command bits: writing 1 starts the action (a one-cycle pulse in ``lclk``), writing 0 has no
       effect; the register reads 0. ``IRQ_SET`` is W1S onto ``IRQ_STATUS``.
   * - RC
     - Read to clear. Defined for completeness; no release-1 register uses it (reads have no side
       effects anywhere in the map, so a remote read and a local read never disturb each other).

Reset
~~~~~

All registers reset with the ``lclk`` domain reset (``rst_n`` of ``lclk``). Reset values are given
per field; where a reset value depends on the configuration, the table says so (``cfg.<field>``, see
chapter "Parameters and configurations").

Timer registers and the test-length select
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every timer of the block is a register whose value is in ``lclk`` cycles (2 ns at 500 MHz), or a
count where the table says so. Each has a reset value (the normal, full-length value) and a
*test-length value*, a constant of the specification. While ``LINK_CTRL.TEST_TIMERS`` is 1 every
timer runs with its test-length value; the timer registers keep their contents, still read back what
was written, and take effect again when the bit is cleared. ``dnb_reg_pkg`` gives both values
(``TMR_<NAME>_RESET``, ``TMR_<NAME>_TEST``); the record ``ctrl_t`` carries the effective value, so
no unit sees the select. A unit samples a timer value when it starts that timer; a write takes
effect at the next start. Timer values take effect without retraining.

Address map summary
-------------------

.. list-table::
   :header-rows: 1
   :widths: 14 26 10 50

   * - Address
     - Register
     - Access
     - Purpose
   * - ``0x000``
     - ``VERSION``
     - RO
     - block identifier and version
   * - ``0x004``
     - ``CAP_PHY``
     - RO
     - modules, lanes, spares, lane word, top rate, package style
   * - ``0x008``
     - ``CAP_ADAPTER``
     - RO
     - flit formats, FDI and RDI widths
   * - ``0x00C``
     - ``CAP_PROTOCOL``
     - RO
     - AXI data, address and ID widths
   * - ``0x010``
     - ``CAP_USER``
     - RO
     - AXI user and AXI4-Stream TID, TDEST, TUSER widths
   * - ``0x014``
     - ``CAP_TAGS``
     - RO
     - outstanding writes and reads
   * - ``0x018``
     - ``CAP_BUFFERS``
     - RO
     - retry buffer, deskew depth, sideband word, explicit sequence interval
   * - ``0x01C``, ``0x020``
     - ``CAP_POOLS0``, ``CAP_POOLS1``
     - RO
     - receive credit pools this die advertises
   * - ``0x024``
     - ``CAP_BEATS``
     - RO
     - write-data buffer and read reorder buffer depths
   * - ``0x040``
     - ``LINK_CTRL``
     - RW
     - link enable, test-length timers, loopback, power-management request
   * - ``0x044``
     - ``LINK_CMD``
     - W1S
     - retrain request, link-error request
   * - ``0x048``
     - ``LINK_CFG``
     - RW
     - format mask, rate, module and width limits, local stack ID
   * - ``0x04C``
     - ``TRAIN_CFG``
     - RW
     - lane error limit of a training compare
   * - ``0x050``
     - ``CRC_ERR_THRESHOLD``
     - RW
     - CRC error count that raises the CRC-threshold interrupt
   * - ``0x054``
     - ``CNT_CTRL``
     - W1S
     - clear link counters, clear per-lane error counters
   * - ``0x07C``
     - ``SCRATCH``
     - RW
     - scratch register (no function)
   * - ``0x100`` - ``0x11C``
     - ``TMR_*`` (LTSM)
     - RW
     - training timeouts, handshake resend, PLL relock, compare length
   * - ``0x140`` - ``0x150``
     - ``TMR_*`` (adapter)
     - RW
     - ack interval, nak timer, replay timer, escalation limit, LSM handshake timeout
   * - ``0x160`` - ``0x168``
     - ``TMR_*`` (protocol)
     - RW
     - credit return timer and threshold, partial-flit timeout
   * - ``0x180``
     - ``TMR_REMOTE_TIMEOUT``
     - RW
     - remote register access timeout
   * - ``0x1C0``
     - ``ARB_WEIGHT``
     - RW
     - weights of the four packer classes
   * - ``0x200`` - ``0x20C``
     - ``EQ_PRESET_M0`` - ``M3``
     - RW
     - TX and RX equalization presets per module and rate
   * - ``0x300``
     - ``LINK_STATUS``
     - RO
     - link up, LTSM and LSM states, width mismatch
   * - ``0x304``
     - ``LINK_PARAMS``
     - RO
     - negotiated rate, format, width, modules, lanes
   * - ``0x308``
     - ``TRAIN_STATUS``
     - RO
     - training attempt, reversal, state of the last train error
   * - ``0x30C``
     - ``LANE_REPAIR``
     - RO
     - repaired lanes per module
   * - ``0x310`` - ``0x31C``
     - ``REPAIR_MAP_M0`` - ``M3``
     - RO
     - failed physical lanes per module
   * - ``0x320`` - ``0x32C``
     - ``PARTNER_*``
     - RO
     - partner capabilities, format mask, stack ID, credit pools
   * - ``0x330``, ``0x334``
     - ``TIME_LO``, ``TIME_HI``
     - RO
     - free-running ``lclk`` cycle counter
   * - ``0x400`` - ``0x47C``
     - ``CNT_*``
     - RO
     - 32 saturating 32-bit link counters (19 and 25-27 reserved)
   * - ``0x480``
     - ``LANE_SEL``
     - RW
     - module and physical lane of the per-lane error counter read
   * - ``0x484``
     - ``LANE_ERR``
     - RO
     - error counter of the selected lane
   * - ``0x500`` - ``0x514``
     - ``FERR_*``
     - W1C / RO
     - first-error capture
   * - ``0x600`` - ``0x60C``
     - ``IRQ_*``
     - W1C / RW / W1S / RO
     - interrupt status, enable, set, pending
   * - ``0x700`` - ``0x710``
     - ``MBOX_*``
     - RW / W1S / W1C / RO
     - remote register access mailbox
   * - ``0x800`` - ``0x808``
     - ``FEC_*``
     - RW / RO
     - FEC region (``0x800`` - ``0x83F``): FEC request, status and threshold
   * - ``0x900`` - ``0x940``
     - ``MARGIN_*``, ``HEALTH_*``
     - RW / W1S / W1C / RO
     - margin region: margin sweeps and link health
   * - ``0xA00`` - ``0xA08``
     - ``FAILOVER_*``
     - RO / W1S
     - module failover region: active and failed-over modules, reasons, rejoin command

Every address in ``0x000`` - ``0xFFF`` not in this table is unmapped (``PSLVERR``).

Capabilities (RO)
-----------------

The capability registers are constants of the configuration; the values in the tables are those of
Baseband-DFE / RF-control.

.. list-table:: Capability registers
   :header-rows: 1
   :widths: 8 18 10 30 20 14

   * - Addr
     - Register
     - Bits
     - Field
     - Value (BB / RF)
     - Release 1
   * - ``0x000``
     - ``VERSION``
     - 31:16
     - ``BLOCK_ID``: ``0xD2DB``
     - ``0xD2DB0100`` both
     - implemented
   * -
     -
     - 15:8
     - ``MAJOR``: 1
     -
     -
   * -
     -
     - 7:0
     - ``MINOR``: 0
     -
     -
   * - ``0x004``
     - ``CAP_PHY``
     - 2:0
     - ``MODULES``: ``cfg.num_modules``
     - 2 / 1
     - implemented
   * -
     -
     - 10:4
     - ``LANES``: data lanes per module
     - 64 / 16
     -
   * -
     -
     - 14:12
     - ``SPARES``: spare lanes per module
     - 4 / 2
     -
   * -
     -
     - 21:16
     - ``WORD_W``: bits per lane word
     - 16 / 16
     -
   * -
     -
     - 25:24
     - ``MAX_RATE``: 0 GT2, 1 GT4, 2 GT8
     - 2 / 1
     -
   * -
     -
     - 28
     - ``PKG_STYLE``: 0 standard, 1 advanced
     - 1 / 0
     -
   * - ``0x008``
     - ``CAP_ADAPTER``
     - 2:0
     - ``FORMATS``: bit 0 Raw, bit 1 F68, bit 2 F256
     - ``0x7`` / ``0x3``
     - implemented
   * -
     -
     - 13:4
     - ``FDI_BYTES``
     - 256 / 64
     -
   * -
     -
     - 25:16
     - ``RDI_BYTES``
     - 256 / 32
     -
   * - ``0x00C``
     - ``CAP_PROTOCOL``
     - 10:0
     - ``AXI_DATA_W``: AXI4 and AXI4-Stream data bits
     - 1024 / 256
     - implemented
   * -
     -
     - 22:16
     - ``AXI_ADDR_W``
     - 64 / 64
     -
   * -
     -
     - 27:24
     - ``AXI_ID_W``
     - 8 / 8
     -
   * - ``0x010``
     - ``CAP_USER``
     - 4:0
     - ``AXI_USER_W``
     - 16 / 16
     - implemented
   * -
     -
     - 11:8
     - ``AXIS_ID_W``
     - 8 / 8
     -
   * -
     -
     - 19:16
     - ``AXIS_DEST_W``
     - 8 / 8
     -
   * -
     -
     - 29:24
     - ``AXIS_USER_W``
     - 32 / 32
     -
   * - ``0x014``
     - ``CAP_TAGS``
     - 8:0
     - ``WR_TAGS``: outstanding writes
     - 64 / 8
     - implemented
   * -
     -
     - 24:16
     - ``RD_TAGS``: outstanding reads
     - 64 / 8
     -
   * - ``0x018``
     - ``CAP_BUFFERS``
     - 7:0
     - ``RETRY_FLITS``: retry buffer depth
     - 64 / 16
     - implemented
   * -
     -
     - 14:8
     - ``DESKEW_DEPTH``: deskew FIFO words
     - 16 / 8
     -
   * -
     -
     - 23:16
     - ``SB_WORD_W``: sideband bits per ``sbclk``
     - 8 / 8
     -
   * -
     -
     - 28:24
     - ``SEQ_EXPLICIT_MAX``: F68 explicit sequence interval
     - 8 / 8
     -
   * - ``0x01C``
     - ``CAP_POOLS0``
     - 7:0, 15:8, 23:16, 31:24
     - ``WREQ_HDR``, ``WREQ_DATA``, ``RREQ_HDR``, ``RSP_HDR``: receive pools advertised
     - 32, 128, 32, 64 / 8, 32, 8, 8
     - implemented
   * - ``0x020``
     - ``CAP_POOLS1``
     - 7:0, 15:8
     - ``RSP_DATA``, ``STRM_DATA``
     - 96, 96 / 32, 32
     - implemented
   * - ``0x024``
     - ``CAP_BEATS``
     - 15:0, 31:16
     - ``WDB_BEATS``, ``ROB_BEATS``: write-data and read reorder buffer depths
     - 128, 128 / 64, 64
     - implemented

``CAP_POOLS0`` and ``CAP_POOLS1`` have the layout of ``PARTNER_POOLS0`` and ``PARTNER_POOLS1``,
which report the values the partner advertised.

Control
-------

.. list-table:: Control registers
   :header-rows: 1
   :widths: 8 16 8 8 14 34 12

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Field
     - Release 1
   * - ``0x040``
     - ``LINK_CTRL``
     - 0
     - RW
     - 0
     - ``LINK_EN``: 1 lets the adapter and the LTSM leave RESET and train. 0 is the link
       disable: an up link goes down through LINKERROR (the partner is told with
       ``LM_LINKERROR``; the protocol layer answers outstanding requests with SLVERR) and then
       stays in RESET.
     - implemented
   * -
     -
     - 1
     - RW
     - 0
     - ``TEST_TIMERS``: 1 runs every timer with its test-length value.
     -
   * -
     -
     - 2
     - RW
     - 0
     - ``LOOPBACK``: 0 off. 1 selects the logical PHY's near-end loopback (transmit lane words
       returned to the local receive path instead of the front end); changed only while
       ``LINK_EN`` is 0.
     -
   * -
     -
     - 5:4
     - RW
     - 0
     - ``PM_REQ``: requested power state. 0 none (stay in, or return to, ACTIVE), 1 L1, 2 L2,
       3 reserved (acts as 0). Setting 1 or 2 starts PM entry when the adapter allows it (retry
       buffer empty, every received flit acked); setting 0 from L1 or L2 starts the exit.
     -
   * - ``0x044``
     - ``LINK_CMD``
     - 0
     - W1S
     - 0
     - ``RETRAIN``: request a retrain (in ACTIVE), or the exit from L1 or L2; ignored while the
       link is down.
     - implemented
   * -
     -
     - 1
     - W1S
     - 0
     - ``LINK_ERROR``: request LINKERROR: the adapter sends ``LM_LINKERROR`` to the partner and
       takes the link down. After the hold time (``TMR_LSM_TIMEOUT``) it returns to RESET and,
       while ``LINK_EN`` is 1, trains again (chapter "Die-to-die adapter").
     -
   * - ``0x048``
     - ``LINK_CFG``
     - 2:0
     - RW
     - ``cfg.formats``
     - ``FORMAT_MASK``: formats this die offers in the parameter exchange (bit 0 Raw, bit 1 F68,
       bit 2 F256); ANDed with ``CAP_ADAPTER.FORMATS``.
     - implemented
   * -
     -
     - 5:4
     - RW
     - ``cfg.max_rate``
     - ``MAX_RATE``: highest rate offered in MBINIT.PARAM; values above ``CAP_PHY.MAX_RATE``
       (and 3) act as ``CAP_PHY.MAX_RATE``.
     -
   * -
     -
     - 10:8
     - RW
     - ``cfg.num_modules``
     - ``MAX_MODULES``: modules offered; acts as the largest of 1, 2, 4 that is not above the
       value nor ``CAP_PHY.MODULES`` (0 acts as 1).
     -
   * -
     -
     - 13:12
     - RW
     - 0
     - ``MAX_WIDTH``: widest module width offered: 0 full, 1 half, 2 quarter, 3 acts as 2.
     -
   * -
     -
     - 16
     - RW
     - 0
     - ``LOCAL_STACK_ID``: stack ID sent in every flit header and the only one accepted.
     -
   * - ``0x04C``
     - ``TRAIN_CFG``
     - 15:0
     - RW
     - 0
     - ``LANE_ERR_LIMIT``: a lane passes a training compare (MBINIT.REPAIRMB, MBTRAIN.DATATRAIN)
       when it shows at most this many error words in the compare window. The limit covers the
       PRBS error words only: in MBTRAIN.DATATRAIN a lane that does not bit-lock or deskew in the
       ALIGN part fails whatever the limit (chapter "Logical PHY", "Deskew FIFOs and module
       alignment").
     - implemented
   * - ``0x050``
     - ``CRC_ERR_THRESHOLD``
     - 31:0
     - RW
     - 256
     - ``THRESHOLD``: ``IRQ_STATUS.CRC_THRESHOLD`` is set when ``CNT_CRC_ERR`` steps from below
       the threshold to at or above it. 0 disables.
     - implemented
   * - ``0x054``
     - ``CNT_CTRL``
     - 0
     - W1S
     - 0
     - ``CLEAR``: clear every link counter (``CNT_*``). An event in the same cycle is not counted.
     - implemented
   * -
     -
     - 1
     - W1S
     - 0
     - ``CLEAR_LANE``: clear every per-physical-lane error counter of the logical PHY.
     -
   * - ``0x07C``
     - ``SCRATCH``
     - 31:0
     - RW
     - 0
     - ``VALUE``: no function; for bus and remote-access checks.
     - implemented

``LINK_CFG`` is sampled at the start of each training (MBINIT.PARAM) and parameter exchange, and
``TRAIN_CFG.LANE_ERR_LIMIT`` at the start of each training compare (chapter "Link training state
machine", "Pattern substates"); a change takes effect at the next training or retrain. The register
block applies the clipping rules above before the values reach the units (``ctrl_t.link``).

Timers
------

All timer registers are RW with one field ``VALUE`` at bits ``[23:0]`` (cycles; maximum 16,777,215,
33.5 ms) or ``[7:0]`` (counts); other bits are reserved. *Test* is the value used while
``LINK_CTRL.TEST_TIMERS`` is 1. For a timeout, 0 means "never expires" (for debugging only; a hang
is then possible).

.. list-table:: Timer registers
   :header-rows: 1
   :widths: 8 24 8 11 9 30 10

   * - Addr
     - Register
     - Bits
     - Reset
     - Test
     - Meaning (user)
     - Release 1
   * - ``0x100``
     - ``TMR_SBINIT_TIMEOUT``
     - 23:0
     - 4,000,000 (8 ms)
     - 20,000
     - longest stay in SBINIT without a partner (LTSM); then TRAINERROR
     - implemented
   * - ``0x104``
     - ``TMR_MBINIT_TIMEOUT``
     - 23:0
     - 4,000,000
     - 10,000
     - longest stay in any MBINIT substate (LTSM)
     - implemented
   * - ``0x108``
     - ``TMR_MBTRAIN_TIMEOUT``
     - 23:0
     - 4,000,000
     - 10,000
     - longest stay in RETRAIN, in any MBTRAIN substate and in a stall handshake in ACTIVE
       (LTSM)
     - implemented
   * - ``0x10C``
     - ``TMR_LINKINIT_TIMEOUT``
     - 23:0
     - 4,000,000
     - 10,000
     - longest stay in LINKINIT (LTSM)
     - implemented
   * - ``0x110``
     - ``TMR_RESEND_TIMEOUT``
     - 23:0
     - 50,000 (100 us)
     - 1,000
     - a handshake message unanswered this long is sent again (LTSM training handshakes and the
       LSM's parameter exchange)
     - implemented
   * - ``0x114``
     - ``TMR_RESEND_LIMIT``
     - 7:0
     - 8
     - 4
     - resends of one handshake message before giving up: TRAINERROR (LTSM) or LINKERROR (LSM)
       (count)
     - implemented
   * - ``0x118``
     - ``TMR_PLL_RELOCK``
     - 23:0
     - 10,000 (20 us)
     - 200
     - after a rate change, wait for PLL lock *and* this time before training at the new rate
       (LTSM, MBTRAIN.SPEEDCHANGE)
     - implemented
   * - ``0x11C``
     - ``TMR_COMPARE_LENGTH``
     - 23:0
     - 8,192
     - 128
     - duration of one pattern compare (REPAIRCLK, REVERSAL, REPAIRMB, DATATRAIN; LTSM and
       logical PHY)
     - implemented
   * - ``0x140``
     - ``TMR_ACK_INTERVAL``
     - 23:0
     - 8
     - 8
     - a pending ack or nak with no payload flit to carry it goes out in a NOP flit after this
       many cycles (retry engine)
     - implemented
   * - ``0x144``
     - ``TMR_NAK``
     - 23:0
     - 256
     - 128
     - a nak is sent again if the replay it asked for has not arrived (retry engine)
     - implemented
   * - ``0x148``
     - ``TMR_REPLAY``
     - 23:0
     - 1,024
     - 256
     - with flits unacknowledged and no ack progress for this long, replay all of them (retry
       engine)
     - implemented
   * - ``0x14C``
     - ``TMR_ESCALATION_LIMIT``
     - 7:0
     - 4
     - 4
     - consecutive replays without ack progress before the retry engine asks the LSM to retrain
       (count)
     - implemented
   * - ``0x150``
     - ``TMR_LSM_TIMEOUT``
     - 23:0
     - 100,000 (200 us)
     - 5,000
     - longest wait for a link-management response (parameter exchange, PM handshake, wake);
       then LINKERROR or PM abort as chapter "Die-to-die adapter" says (LSM)
     - implemented
   * - ``0x160``
     - ``TMR_CREDIT_RETURN``
     - 23:0
     - 32
     - 32
     - released credits not yet returned are returned after this many cycles (protocol RX bridge)
     - implemented
   * - ``0x164``
     - ``TMR_CREDIT_THRESHOLD``
     - 7:0
     - 8
     - 8
     - credits of one pool released before a return is sent at once (count, limited to half the
       pool; protocol RX bridge)
     - implemented
   * - ``0x168``
     - ``TMR_PARTIAL_FLIT``
     - 23:0
     - 0
     - 0
     - partial-flit timeout: a partly filled flit waits this long for more messages; 0 sends at
       once (flit packer)
     - implemented
   * - ``0x180``
     - ``TMR_REMOTE_TIMEOUT``
     - 23:0
     - 100,000 (200 us)
     - 5,000
     - a mailbox access without completion for this long ends with ``ERR_CODE`` timeout
       (sideband controller)
     - implemented

For the counts (``TMR_RESEND_LIMIT``, ``TMR_ESCALATION_LIMIT``, ``TMR_CREDIT_THRESHOLD``) 0 acts
as 1.
``TMR_ACK_INTERVAL``, ``TMR_CREDIT_RETURN`` and ``TMR_PARTIAL_FLIT`` are intervals, not timeouts:
0 means "at once".

Arbitration weights
-------------------

.. list-table::
   :header-rows: 1
   :widths: 8 14 10 8 10 38 12

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Field
     - Release 1
   * - ``0x1C0``
     - ``ARB_WEIGHT``
     - 7:0
     - RW
     - 1
     - ``REQ``: grants in a row for the request class (AW, W, AR) of the flit packer
     - implemented
   * -
     -
     - 15:8
     - RW
     - 1
     - ``RSP``: response class (B, R)
     -
   * -
     -
     - 23:16
     - RW
     - 1
     - ``STRM``: stream class
     -
   * -
     -
     - 31:24
     - RW
     - 1
     - ``CRED``: credit-return class (its wait is bounded, chapter "Protocol layer", rule P2a)
     -

The packer gives its places to REQ, RSP, STRM and CRED by weighted round robin (``dnb_wrr_arb``):
a class keeps the grant for up to its weight consecutive grants while another class waits, then the
grant rotates; the arbiter is work-conserving. A credit return is taken at the latest in the 16th
cycle that takes a message after it was offered, whatever the weights. A weight of 0 acts as 1.
The reset weights are all 1: equal shares and the shortest turns, so that a credit return waits at
most for one place of each other class (longer turns lengthen the credit round trip by about half
the other classes' weights; chapter "Protocol layer", section "Round-trip check"). See chapter
"Protocol layer", rules P2 to P2b.

Equalization presets
--------------------

``EQ_PRESET_M<m>`` at ``0x200 + 4*m``, *m* = 0 .. 3; slots of modules the configuration lacks are
unmapped. RW, reset 0. The LTSM drives the preset of the current rate to the front end's
equalization controls of module *m* when it enters MBTRAIN.DATATRAIN at that rate, and keeps it
until the next rate change. Preset encodings are the front end's (4 bits, 16 presets).

.. list-table::
   :header-rows: 1
   :widths: 12 30 46 12

   * - Bits
     - Field
     - Meaning
     - Release 1
   * - 3:0, 7:4, 11:8
     - ``TX_GT2``, ``TX_GT4``, ``TX_GT8``
     - transmit preset at 2, 4, 8 GT/s
     - implemented
   * - 19:16, 23:20, 27:24
     - ``RX_GT2``, ``RX_GT4``, ``RX_GT8``
     - receive preset at 2, 4, 8 GT/s
     - implemented

Status (RO)
-----------

.. list-table:: Status registers
   :header-rows: 1
   :widths: 8 18 8 8 46 12

   * - Addr
     - Register
     - Bits
     - Reset
     - Field
     - Release 1
   * - ``0x300``
     - ``LINK_STATUS``
     - 0
     - 0
     - ``LINK_UP``: the adapter has completed the parameter exchange and the link is usable
       (ACTIVE, or RETRAIN, L1, L2 entered from it); the ``link_up`` of the link status bundle.
     - implemented
   * -
     -
     - 1
     - 0
     - ``WIDTH_MISMATCH``: the partner's protocol data width differs; the link is up for sideband
       and remote access but every AXI request is answered SLVERR.
     -
   * -
     -
     - 2
     - 0
     - ``PARTNER_VALID``: the ``PARTNER_*`` registers hold the values of the current training.
     -
   * -
     -
     - 3
     - 0
     - ``SB_UP``: the sideband is initialized (the LTSM has passed SBINIT); remote access possible.
     -
   * -
     -
     - 12:8
     - 0
     - ``LTSM_STATE``: the LTSM state code (``dnb_phy_pkg::ltsm_state_e``, chapter "Link
       training state machine"): 0 RESET, 1 SBINIT, 2 - 7 MBINIT.PARAM, .CAL, .REPAIRCLK,
       .REPAIRVAL, .REVERSAL, .REPAIRMB, 8 RETRAIN, 9 - 12 MBTRAIN.SPEEDCHANGE, .DATATRAIN,
       .REPAIR, .SPEEDDEGRADE, 13 LINKINIT, 14 ACTIVE, 15 L1, 16 L2, 17 TRAINERROR.
     -
   * -
     -
     - 18:16
     - 0
     - ``LSM_STATE``: adapter LSM state: 0 RESET, 1 ACTIVE, 2 L1, 3 L2, 4 RETRAIN, 5 LINKERROR.
     -
   * - ``0x304``
     - ``LINK_PARAMS``
     - 1:0
     - 0
     - ``RATE``: negotiated rate: 0 GT2, 1 GT4, 2 GT8. Fields of this register are valid while
       ``LINK_UP`` is 1.
     - implemented
   * -
     -
     - 5:4
     - 3
     - ``FORMAT``: flit format in use: 0 Raw, 1 F68, 2 F256, 3 none (link down).
     -
   * -
     -
     - 9:8
     - 0
     - ``WIDTH``: module width: 0 full, 1 half, 2 quarter.
     -
   * -
     -
     - 15:12
     - 0
     - ``MODULE_MASK``: active modules, bit *m* for module *m*.
     -
   * -
     -
     - 22:16
     - 0
     - ``ACTIVE_LANES``: data lanes in use per active module.
     -
   * - ``0x308``
     - ``TRAIN_STATUS``
     - 7:0
     - 0
     - ``ATTEMPT``: training attempt number (carried in every training message; increments at
       every entry to SBINIT and at every retrain; wraps).
     - implemented
   * -
     -
     - 11:8
     - 0
     - ``REVERSED``: lane reversal detected, bit *m* for module *m* (MBINIT.REVERSAL).
     -
   * -
     -
     - 20:16
     - 0
     - ``TRAINERROR_STATE``: LTSM state from which TRAINERROR was last entered.
     -
   * - ``0x30C``
     - ``LANE_REPAIR``
     - 2:0, 10:8, 18:16, 26:24
     - 0
     - ``M0`` .. ``M3``: lanes of module 0 .. 3 replaced by spares in the current lane map.
     - implemented
   * - ``0x310`` + 4\ *m*
     - ``REPAIR_MAP_M<m>``
     - 8k+6:8k, 8k+7
     - 0
     - entry *k* = 0 .. 3: ``LANE<k>`` physical lane index of the *k*-th failed lane of module *m*
       (ascending), ``VALID<k>``. Unmapped for modules the configuration lacks.
     - implemented
   * - ``0x320``
     - ``PARTNER_CAP_PHY``
     - as ``CAP_PHY``
     - 0
     - the partner's offer as received in MBINIT.PARAM, in the layout of ``CAP_PHY``: modules,
       lanes per module and top rate offered (after the partner's ``LINK_CFG`` limits), spares,
       word width, package style.
     - implemented
   * - ``0x324``
     - ``PARTNER_LINK``
     - 2:0
     - 0
     - ``FORMATS``: partner's offered format mask (parameter exchange).
     - implemented
   * -
     -
     - 4
     - 0
     - ``STACK_ID``: partner's local stack ID.
     -
   * -
     -
     - 26:16
     - 0
     - ``AXI_DATA_W``: partner's protocol data width (MBINIT.PARAM).
     -
   * - ``0x328``
     - ``PARTNER_POOLS0``
     - as ``CAP_POOLS0``
     - 0
     - partner's advertised pools ``WREQ_HDR``, ``WREQ_DATA``, ``RREQ_HDR``, ``RSP_HDR``.
     - implemented
   * - ``0x32C``
     - ``PARTNER_POOLS1``
     - as ``CAP_POOLS1``
     - 0
     - partner's ``RSP_DATA``, ``STRM_DATA``.
     - implemented
   * - ``0x330``
     - ``TIME_LO``
     - 31:0
     - 0
     - bits 31:0 of the 64-bit free-running ``lclk`` cycle counter (reset by ``lclk`` reset).
     - implemented
   * - ``0x334``
     - ``TIME_HI``
     - 31:0
     - 0
     - bits 63:32 of it. Read ``TIME_HI``, ``TIME_LO``, ``TIME_HI``; if the two ``TIME_HI`` reads
       differ, read ``TIME_LO`` again.
     - implemented

The negotiated fields are the lower of the two dies' offers: the lower rate, module count and width,
and the best common format (F256, then F68, then Raw). How they are reached is in chapters "Link
training state machine" and "Adapter".

Link counters (RO)
------------------

Thirty-two 32-bit counters at ``0x400 + 4*i`` (indices without a row below are reserved and read
0). Each counts the events
of one kind in ``lclk``, saturates at ``0xFFFFFFFF`` (stays there until cleared), resets to 0 and
is cleared by ``CNT_CTRL.CLEAR``. All counters are RO.

.. list-table::
   :header-rows: 1
   :widths: 7 7 22 50 14

   * - Addr
     - *i*
     - Register
     - Counts (event of ``events_t``)
     - Release 1
   * - ``0x400``
     - 0
     - ``CNT_FLIT_TX``
     - flits sent on the RDI: payload, NOP and PDS flits, replays included; in Raw format FDI beats
       sent (``adapter.flit_tx``)
     - implemented
   * - ``0x404``
     - 1
     - ``CNT_FLIT_RX``
     - flits received with a good CRC, every type, duplicates included; in Raw format FDI beats
       received (``adapter.flit_rx``)
     - implemented
   * - ``0x408``
     - 2
     - ``CNT_CRC_ERR``
     - flit errors: bad CRC, framing error in an RDI word holding the flit, reserved flit type
       or F68 command (``adapter.crc_error``); an F68 resynchronisation candidate that fails is
       not a flit error and is not counted (chapter "Die-to-die adapter", TG4)
     - implemented
   * - ``0x40C``
     - 3
     - ``CNT_NAK_TX``
     - naks sent, repeats by the nak timer included (``adapter.nak_tx``)
     - implemented
   * - ``0x410``
     - 4
     - ``CNT_NAK_RX``
     - naks received (``adapter.nak_rx``)
     - implemented
   * - ``0x414``
     - 5
     - ``CNT_REPLAY``
     - replays started, by nak or replay timer, restarts included (``adapter.replay``)
     - implemented
   * - ``0x418``
     - 6
     - ``CNT_ESCALATION``
     - escalations to retrain after ``TMR_ESCALATION_LIMIT`` replays (``adapter.escalation``)
     - implemented
   * - ``0x41C``
     - 7
     - ``CNT_FRAMING_ERR``
     - RDI words received with a valid-lane framing error (``phy.framing_error``)
     - implemented
   * - ``0x420``
     - 8
     - ``CNT_SB_CRC_DROP``
     - sideband packets dropped for a bad CRC (``sb.crc_drop``)
     - implemented
   * - ``0x424``
     - 9
     - ``CNT_SB_STALE``
     - stale sideband messages discarded: training messages of an earlier attempt (LTSM) and
       link-management messages the LSM can never expect (``phy.stale_msg`` +
       ``adapter.stale_msg``)
     - implemented
   * - ``0x428``
     - 10
     - ``CNT_ID_DROP``
     - flits dropped for an unsupported protocol ID or a foreign stack ID (``proto.id_drop``)
     - implemented
   * - ``0x42C``
     - 11
     - ``CNT_MSG_ERR``
     - message errors: reserved message types (rest of the flit discarded), B or R of a tag not
       outstanding, an R beyond its burst or with a wrong RLAST, messages received while the
       protocol widths mismatch (``proto.msg_error``)
     - implemented
   * - ``0x430``
     - 12
     - ``CNT_CREDIT_ERR``
     - credit counter saturations in Raw format (``proto.credit_error``)
     - implemented
   * - ``0x434``
     - 13
     - ``CNT_RETRAIN``
     - entries of the LTSM into RETRAIN, any cause (``phy.retrain``)
     - implemented
   * - ``0x438``
     - 14
     - ``CNT_LINKDOWN_SLVERR``
     - requests answered SLVERR because the link dropped or was down: one per write, one per
       read burst (``proto.slverr_wr`` + ``proto.slverr_rd``)
     - implemented
   * - ``0x43C``
     - 15
     - ``CNT_AXI_RULE_ERR``
     - AXI requests that broke an AXI rule and were answered SLVERR locally, and W bursts whose
       WLAST disagreed with AWLEN (``proto.axi_rule_error``)
     - implemented
   * - ``0x440``
     - 16
     - ``CNT_STREAM_DROP``
     - AXI4-Stream transfers discarded because the link was not usable (``proto.stream_drop``)
     - implemented
   * - ``0x444``
     - 17
     - ``CNT_PM_ABORT``
     - PM entries this die ended because traffic waited at its FDI before its part of the PM
       handshake was complete: a PM_DRAIN left, or an ``LM_PM_NAK`` sent with ABORT set (chapter
       "Die-to-die adapter", "PM entry abort"; ``adapter.pm_abort``)
     - implemented
   * - ``0x448``
     - 18
     - ``CNT_PM_RESEND``
     - ``LM_PM_ACK`` messages this die sent again because its PHY had not entered L1 or L2 one
       ``TMR_RESEND_TIMEOUT`` after its part of the PM handshake was complete (its first
       ``LM_PM_ACK`` presumed lost; chapter "Die-to-die adapter", "Lost PM acknowledge";
       ``adapter.pm_resend``)
     - implemented
   * - ``0x44C``
     - 19
     - reserved
     - read 0
     - reserved
   * - ``0x450``
     - 20
     - ``CNT_PARTNER_RESET``
     - partner resets seen in ACTIVE, L1 or L2: the partner's reset notice or SBINIT reported by
       the sideband controller as a partner restart (chapter "Link training state machine",
       "Partner reset"; ``phy.partner_reset``)
     - implemented
   * - ``0x454``
     - 21
     - ``CNT_FEC_CORR_SYM``
     - symbols (bytes) the FEC decoder corrected in received flits, up to 4 per flit (chapter
       "Die-to-die adapter", FE5; ``adapter.fec_corr_sym``)
     - implemented
   * - ``0x458``
     - 22
     - ``CNT_FEC_CORR_FLIT``
     - received flits in which the FEC decoder corrected at least one symbol
       (``adapter.fec_corr_flit``)
     - implemented
   * - ``0x45C``
     - 23
     - ``CNT_FEC_UNCORR``
     - received flits the FEC decoder flagged uncorrectable; each is also a CRC error
       (``adapter.fec_uncorr``)
     - implemented
   * - ``0x460``
     - 24
     - ``CNT_MODULE_FAILOVER``
     - module failovers: exits of MBINIT.REPAIRMB or MBTRAIN.DATATRAIN with the FAILOVER verdict,
       one per exit whatever the number of modules taken out (chapter "Link training state
       machine", "Module failover"; ``phy.module_failover``)
     - implemented
   * - ``0x470``
     - 28
     - ``CNT_MARGIN_SWEEP``
     - margin sweeps that ended normally (``MARGIN_STATUS.DONE``)
     - implemented
   * - ``0x474``
     - 29
     - ``CNT_MARGIN_ABORT``
     - margin sweeps ended by an abort (``MARGIN_CMD.ABORT``, a retrain, the end of mission mode)
     - implemented
   * - ``0x478``
     - 30
     - ``CNT_HEALTH_DEGRADE``
     - cycles in which one or more lanes were newly marked degrading (``HEALTH_STATUS``)
     - implemented
   * - ``0x47C``
     - 31
     - ``CNT_HEALTH_RETRAIN``
     - retrains asked by ``HEALTH_CTRL.AUTO_RETRAIN``
     - implemented

Per-lane error counters
-----------------------

The logical PHY receive path keeps one saturating 16-bit error counter per physical lane (data and
spare lanes of every module), counting pattern-compare errors in training. The register block does
not hold them: it drives the select to the PHY and reads back the selected value.

.. list-table::
   :header-rows: 1
   :widths: 8 12 8 8 8 44 12

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Field
     - Release 1
   * - ``0x480``
     - ``LANE_SEL``
     - 6:0
     - RW
     - 0
     - ``LANE``: physical lane within the module, 0 .. ``lanes + spares - 1``
     - implemented
   * -
     -
     - 9:8
     - RW
     - 0
     - ``MODULE``: module 0 .. 3
     -
   * - ``0x484``
     - ``LANE_ERR``
     - 15:0
     - RO
     - 0
     - ``COUNT``: error counter of the selected lane (saturates at ``0xFFFF``); 0 for a selection
       outside the configuration
     - implemented

The PHY presents the selected counter within 4 ``lclk`` cycles of a change of the select; every
access takes longer than that, so a read of ``LANE_ERR`` after a write of ``LANE_SEL`` always sees
the new lane. ``CNT_CTRL.CLEAR_LANE`` clears all of them; so does the start of each pattern compare
as chapter "Logical PHY" says.

Margin region
-------------

The region ``0x900`` - ``0x9FF`` (named *margin region*) holds the controls and results of the
margin engine and the link-health monitor of chapter "Logical PHY" ("Margin engine", "Link
health"). The addresses and access types are in ``dnb_reg_pkg``; the fields, reset values and the
records toward the logical PHY (``margin_ctrl_t``, ``margin_status_t``, ``margin_events_t``) in
``dnb_margin_pkg`` (``rtl/phy_rx/dnb_margin_pkg.sv``). Timer fields are in ``lclk`` cycles; a
register marked *timer* reads back its contents, and its test-length value is in effect while
``LINK_CTRL.TEST_TIMERS`` is 1. Addresses of the region not in the table are unmapped
(``PSLVERR``). The partner may reach the region through the mailbox (remote access).

.. list-table:: Margin region
   :header-rows: 1
   :widths: 8 18 8 8 12 46

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Field
   * - ``0x900``
     - ``MARGIN_CTRL``
     - 0, 1, 3:2, 11:8, 15:12, 31:16
     - RW
     - 0, 0, 0, 8, 8, 0
     - ``MODE`` (0 ``MARGIN_TRAIN``, 1 ``MARGIN_ACTIVE``), ``TX_PRBS`` (this die's transmitter sends
       ``PAT_PRBS`` on its lanes that carry no data in ``PAT_DATA``, so that the partner can sweep
       them), ``MODULE``, ``PHASE_STEPS`` and ``VREF_STEPS`` (1 to 15, 0 acts as 1),
       ``ERR_LIMIT`` (error words allowed per step)
   * - ``0x904`` - ``0x90C``
     - ``MARGIN_LANES0`` - ``2``
     - 31:0
     - RW
     - 0
     - lane mask of the sweep, physical lanes 0-31, 32-63, 64-95 of ``MODULE`` (bits at and above
       ``P`` are ignored)
   * - ``0x910``
     - ``MARGIN_WORDS``
     - 23:0
     - RW (timer)
     - 1024 (test 64)
     - PRBS compare window per step; 0 acts as 1
   * - ``0x914``
     - ``MARGIN_SETTLE``
     - 15:0
     - RW (timer)
     - 64 (test 8)
     - front-end settle time after an offset change
   * - ``0x918``
     - ``MARGIN_CMD``
     - 0, 1
     - W1S
     - 0
     - ``START`` (ignored while ``BUSY``), ``ABORT``
   * - ``0x91C``
     - ``MARGIN_STATUS``
     - 0, 1, 2, 3, 14:8
     - RO
     - 0
     - ``BUSY``, ``DONE`` (last sweep ended normally), ``ABORTED``, ``REFUSED`` (a lane of the mask
       carried data, or the mode cannot run, and was skipped), ``LANE`` (lane in progress)
   * - ``0x920``
     - ``MARGIN_RES_SEL``
     - 6:0, 9:8, 13:10
     - RW
     - 0
     - ``LANE``, ``DIR`` (0 left, 1 right, 2 down, 3 up), ``STEP`` (0: summary) of the result read;
       a write reads the results RAM
   * - ``0x924``
     - ``MARGIN_RES``
     - 15:0
     - RO
     - 0
     - results RAM word selected by ``MARGIN_RES_SEL`` (summary or step error count, chapter
       "Logical PHY"), valid 4 cycles after a write of the select; 0 for a lane the module lacks
   * - ``0x930``
     - ``HEALTH_CTRL``
     - 0, 1, 11:8
     - RW
     - 0, 0, 2
     - ``EN`` (error-rate windows run in mission mode), ``AUTO_RETRAIN`` (ask a retrain when a lane
       is marked degrading), ``MIN_MARGIN`` (steps)
   * - ``0x934``
     - ``HEALTH_WINDOW``
     - 23:0
     - RW (timer)
     - 1,000,000 (test 1024)
     - error-rate window; 0 acts as 1
   * - ``0x938``
     - ``HEALTH_THRESHOLD``
     - 15:0
     - RW
     - 16
     - error words per window above which a lane is marked degrading
   * - ``0x940``
     - ``HEALTH_STATUS``
     - 0, 9:8, 22:16
     - RO / W1C bit 0
     - 0
     - ``DEGRADED`` (a lane was marked since the last clear; writing 1 clears every mark),
       ``MODULE`` and ``LANE`` of the first lane marked since the last clear

The interrupts ``LINK_HEALTH`` (bit 13) and ``MARGIN_DONE`` (bit 14) and the counters 28 to 31
belong to the region. A retrain asked by ``HEALTH_CTRL.AUTO_RETRAIN`` acts as ``LINK_CMD.RETRAIN``.

First-error capture
-------------------

The register block takes one error report per unit group each ``lclk`` cycle (adapter, logical
PHY and LTSM, sideband controller, protocol layer: ``err_report_t``, index ``err_src_e``), and per
group a coincidence flag (``err_coincident``) for a second report of the group in the same cycle:
the logical PHY group has two reporting units (LTSM and logical PHY receive), so has the protocol
group (TX and RX bridge). When ``FERR_STATUS.VALID`` is 0 and a report is valid, it captures one
report with the value of the ``TIME`` counter and the link state, and sets ``VALID`` and
``IRQ_STATUS.FIRST_ERROR``. The priority among reports of one cycle is fixed: adapter, LTSM,
logical PHY receive, sideband controller, TX bridge, RX bridge (lowest source index first, and
within a group the unit named first). Every other error of the capture cycle, and every error
while ``VALID`` is 1, sets ``MORE`` (sticky) and adds one to ``FERR_MORE_COUNT``, so no error goes
unnoticed. A report stands for one error plus the further errors it carries (``err_report_t.more``):
the errors merged into it because they occurred in the same cycle in one unit, or while it waited
in a clock crossing (``ERR_AXI_RULE``, ``ERR_MSG_RSVD`` and ``ERR_LINKDOWN_SLVERR`` of ``aclk``,
crossing X8 of chapter "Clocks, resets and crossings"); each of them counts as an error after the
captured one. ``FERR_MORE_COUNT`` (16 bits) and ``more`` (8 bits) saturate at their maximum and
never wrap; past it further errors are not counted, and ``MORE`` stays set. Writing 1 to ``VALID``
clears ``VALID``, ``MORE`` and ``FERR_MORE_COUNT`` and re-arms the capture; an error in the cycle of
that write is captured and counted (the set wins). Writing 1 to ``MORE`` alone clears ``MORE`` and
the count unless an error adds to them in that cycle. The other ``FERR_*`` registers keep the last
capture until the next one. Within one unit, two sources that report in the same cycle give the
report of lowest code (section "Register block interface records"); the other counts in its
further errors.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 8 48 12

   * - Addr
     - Register
     - Bits
     - Access
     - Field
     - Release 1
   * - ``0x500``
     - ``FERR_STATUS``
     - 0
     - W1C
     - ``VALID``: an error was captured (reset 0)
     - implemented
   * -
     -
     - 1
     - W1C
     - ``MORE``: at least one more error occurred after the capture (reset 0)
     -
   * - ``0x504``
     - ``FERR_CODE``
     - 7:0
     - RO
     - ``CODE``: error code (table below)
     - implemented
   * -
     -
     - 9:8
     - RO
     - ``SOURCE``: 0 adapter, 1 logical PHY / LTSM, 2 sideband, 3 protocol
     -
   * - ``0x508``
     - ``FERR_TIME_LO``
     - 31:0
     - RO
     - ``TIME`` counter bits 31:0 at the capture
     - implemented
   * - ``0x50C``
     - ``FERR_TIME_HI``
     - 31:0
     - RO
     - ``TIME`` counter bits 63:32 at the capture
     - implemented
   * - ``0x510``
     - ``FERR_CONTEXT``
     - 31:0
     - RO
     - ``CONTEXT``: error-specific context from the reporting unit (table below)
     - implemented
   * - ``0x514``
     - ``FERR_STATE``
     - 4:0, 10:8, 13:12, 17:16, 20
     - RO
     - ``LTSM_STATE``, ``LSM_STATE``, ``RATE``, ``FORMAT``, ``LINK_UP`` at the capture
     - implemented
   * - ``0x518``
     - ``FERR_MORE_COUNT``
     - 15:0
     - RO
     - ``COUNT``: errors after the captured one (and beside it in its cycle) since the capture was
       last re-armed or ``MORE`` cleared; saturates at ``0xFFFF``
     - implemented

All ``FERR_*`` fields reset to 0.

Error codes
~~~~~~~~~~~

Every error the block detects has one code (``dnb_reg_pkg::err_code_e``). The high nibble names the
unit group. Context bits not listed are 0. Where each error is detected, what the block does and
which counter and interrupt it feeds is in chapter "Error table".

.. list-table::
   :header-rows: 1
   :widths: 8 26 40 26

   * - Code
     - Name
     - Error
     - Context
   * - ``0x10``
     - ``ERR_CRC``
     - flit error: bad CRC, or a framing error in an RDI word holding the flit
     - [7:0] sequence expected next
   * - ``0x11``
     - ``ERR_HDR_RSVD``
     - reserved flit type or reserved ack/field command
     - [15:0] header bits 15:0
   * - ``0x12``
     - ``ERR_SEQ_GAP``
     - sequence number other than the expected one (not a duplicate)
     - [7:0] received, [15:8] expected
   * - ``0x13``
     - ``ERR_ACK_INVALID``
     - ack or nak naming a sequence number that is not outstanding
     - [7:0] named, [15:8] oldest outstanding
   * - ``0x14``
     - ``ERR_REPLAY_TIMEOUT``
     - replay timer expired
     - [7:0] oldest unacknowledged sequence
   * - ``0x15``
     - ``ERR_ESCALATION``
     - replay escalation to retrain
     - [7:0] consecutive replays
   * - ``0x16``
     - ``ERR_NAK_TIMEOUT``
     - nak timer expired without the replay it asked for
     - [7:0] naked (last good) sequence
   * - ``0x20``
     - ``ERR_PARAM_TIMEOUT``
     - no parameter-exchange response within ``TMR_LSM_TIMEOUT``
     - [2:0] LSM state
   * - ``0x21``
     - ``ERR_NO_COMMON_FORMAT``
     - the two format masks share no format
     - [2:0] local mask, [6:4] partner mask
   * - ``0x22``
     - ``ERR_PM_TIMEOUT``
     - no PM or wake response within ``TMR_LSM_TIMEOUT``
     - [2:0] LSM state
   * - ``0x23``
     - ``ERR_PARTNER_LINKERROR``
     - ``LM_LINKERROR`` received
     - [2:0] LSM state
   * - ``0x24``
     - ``ERR_SW_LINKERROR``
     - ``LINK_CMD.LINK_ERROR`` written
     - [2:0] LSM state
   * - ``0x30``
     - ``ERR_TRAIN_TIMEOUT``
     - training substate timeout
     - [4:0] LTSM state, [15:8] attempt
   * - ``0x31``
     - ``ERR_RESEND_EXHAUSTED``
     - handshake resent ``TMR_RESEND_LIMIT`` times without answer
     - [4:0] LTSM state, [15:8] attempt
   * - ``0x32``
     - ``ERR_CLOCK_REPAIR``
     - forwarded clock or track lane failed (MBINIT.REPAIRCLK)
     - [25:24] module
   * - ``0x33``
     - ``ERR_VALID_REPAIR``
     - valid lane failed (MBINIT.REPAIRVAL)
     - [25:24] module
   * - ``0x34``
     - ``ERR_REVERSAL``
     - reversal detection inconclusive (MBINIT.REVERSAL)
     - [25:24] module
   * - ``0x35``
     - ``ERR_LANE_REPAIR``
     - more failed lanes than spares and no narrower width left
     - [23:16] failed lanes, [25:24] module
   * - ``0x36``
     - ``ERR_SPEED_DEGRADE``
     - no rate of the ladder passed (MBTRAIN.SPEEDDEGRADE)
     - [4:0] LTSM state
   * - ``0x37``
     - ``ERR_PLL_LOCK``
     - PLL not locked at the end of ``TMR_PLL_RELOCK``
     - [17:16] rate requested
   * - ``0x38``
     - ``ERR_DESKEW``
     - lane or module skew beyond the deskew FIFO depth
     - [23:16] lane, [25:24] module
   * - ``0x39``
     - ``ERR_FRAMING``
     - valid-lane framing error in ACTIVE
     - [25:24] module
   * - ``0x3A``
     - ``ERR_CAP_MISMATCH``
     - no common rate, module count or width in MBINIT.PARAM
     - [4:0] LTSM state
   * - ``0x3B``
     - ``ERR_MODULE_FAIL``
     - a module failed to train
     - [25:24] module
   * - ``0x50``
     - ``ERR_SB_CRC``
     - sideband packet with a bad CRC dropped
     - [15:0] received header bits 15:0
   * - ``0x51``
     - ``ERR_SB_STALE``
     - training message of an earlier attempt discarded
     - [7:0] message attempt, [15:8] current attempt
   * - ``0x52``
     - ``ERR_SB_OVERFLOW``
     - sideband receive queue full, packet dropped
     - [1:0] class
   * - ``0x53``
     - ``ERR_SB_UNKNOWN``
     - sideband message with an unknown code discarded
     - [15:0] header bits 15:0
   * - ``0x54``
     - ``ERR_REMOTE_TIMEOUT``
     - mailbox access timed out
     - [15:0] remote address
   * - ``0x55``
     - ``ERR_REMOTE_ERROR``
     - mailbox access answered with an error by the partner
     - [15:0] remote address
   * - ``0x56``
     - ``ERR_REMOTE_REJECT``
     - the partner's remote access to this die refused (PSLVERR rules, mailbox range)
     - [15:0] address, [16] write
   * - ``0x60``
     - ``ERR_PROTO_ID``
     - flit with an unsupported protocol ID dropped
     - [1:0] protocol ID
   * - ``0x61``
     - ``ERR_STACK_ID``
     - flit with a foreign stack ID dropped
     - [0] stack ID
   * - ``0x62``
     - ``ERR_MSG_RSVD``
     - message error: reserved message type, or B or R naming a tag that is not outstanding
     - [3:0] message type, [15:8] tag
   * - ``0x63``
     - ``ERR_CREDIT_OVERFLOW``
     - credit counter clipped at its pool (Raw format)
     - [2:0] pool
   * - ``0x64``
     - ``ERR_CREDIT_UNDERFLOW``
     - credit counter clipped at 0 (Raw format)
     - [2:0] pool
   * - ``0x65``
     - ``ERR_WIDTH_MISMATCH``
     - partner protocol data width differs
     - [10:0] partner data width
   * - ``0x66``
     - ``ERR_LINKDOWN_SLVERR``
     - outstanding requests answered SLVERR at link loss
     - [15:0] requests failed at this link down
   * - ``0x67``
     - ``ERR_AXI_RULE``
     - AXI request breaking an AXI rule (answered SLVERR locally), or WLAST disagreeing with AWLEN
     - [3:0] rule number (chapter "Protocol layer", 0 for WLAST), [4] write, [15:8] AXI ID

Interrupts
----------

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 8 46 12

   * - Addr
     - Register
     - Bits
     - Access
     - Meaning
     - Release 1
   * - ``0x600``
     - ``IRQ_STATUS``
     - 15:0
     - W1C
     - one bit per cause (table below), set by the event, reset 0
     - implemented
   * - ``0x604``
     - ``IRQ_ENABLE``
     - 15:0
     - RW
     - 1 enables the cause onto the interrupt output, reset 0
     - implemented
   * - ``0x608``
     - ``IRQ_SET``
     - 15:0
     - W1S
     - writing 1 sets the ``IRQ_STATUS`` bit (software test of the interrupt path)
     - implemented
   * - ``0x60C``
     - ``IRQ_PENDING``
     - 15:0
     - RO
     - ``IRQ_STATUS & IRQ_ENABLE``
     - implemented

The interrupt output ``irq`` is the OR of ``IRQ_PENDING``, registered in ``lclk`` and driven to the
top level through a two-flop synchronizer into the ``pclk`` domain, as a level. It falls within 3
``pclk`` cycles after the write that clears the last pending bit completes.

.. list-table:: Interrupt causes
   :header-rows: 1
   :widths: 6 24 70

   * - Bit
     - Name
     - Set when
   * - 0
     - ``LINK_UP``
     - ``LINK_STATUS.LINK_UP`` rises
   * - 1
     - ``LINK_DOWN``
     - ``LINK_STATUS.LINK_UP`` falls (LSM to RESET or LINKERROR)
   * - 2
     - ``TRAIN_ERROR``
     - the LTSM enters TRAINERROR (``phy.train_error``)
   * - 3
     - ``RETRAIN``
     - the LTSM enters RETRAIN (``phy.retrain``)
   * - 4
     - ``CRC_THRESHOLD``
     - ``CNT_CRC_ERR`` reaches ``CRC_ERR_THRESHOLD`` (nonzero)
   * - 5
     - ``REPLAY_ESCALATION``
     - the retry engine escalates to retrain (``adapter.escalation``)
   * - 6
     - ``REMOTE_DONE``
     - a mailbox access completes, with or without error (``MBOX_STATUS.DONE`` rises)
   * - 7
     - ``REMOTE_ERROR``
     - a mailbox access completes with an error (``MBOX_STATUS.ERROR`` rises)
   * - 8
     - ``PM_ENTRY``
     - the LSM enters L1 or L2 (``adapter.pm_entry``)
   * - 9
     - ``PM_EXIT``
     - the LSM returns from L1 or L2 to ACTIVE (``adapter.pm_exit``)
   * - 10
     - ``FIRST_ERROR``
     - the first-error capture fires (``FERR_STATUS.VALID`` rises)
   * - 11
     - ``WIDTH_MISMATCH``
     - ``LINK_STATUS.WIDTH_MISMATCH`` rises
   * - 12
     - ``FEC_THRESHOLD``
     - ``CNT_FEC_CORR_SYM`` steps from below ``FEC_THRESHOLD`` to at or above it (threshold 0:
       never)
   * - 13
     - ``LINK_HEALTH``
     - one or more lanes are newly marked degrading (``HEALTH_STATUS``, chapter "Logical PHY",
       "Link health")
   * - 14
     - ``MARGIN_DONE``
     - a margin sweep ends, normally or by an abort (``MARGIN_STATUS.BUSY`` falls)
   * - 15
     - ``MODULE_FAILOVER``
     - a module failover (``phy.module_failover``, chapter "Link training state machine", "Module
       failover")

FEC region
----------

The FEC region ``0x800`` - ``0x83F`` controls F256 with FEC (chapter "Flit and message formats",
section "F256 with FEC"; chapter "Die-to-die adapter", section "FEC" and PX5). Addresses of the
region not listed are unmapped. In a configuration without F256 (RF-control) ``FEC_REQ`` and
``FEC_THRESHOLD`` read 0 and cannot be set, and ``FEC_CAPABLE`` is 0: the region is constant
there and costs nothing.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 8 8 40 12

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Field
     - Release 1
   * - ``0x800``
     - ``FEC_CTRL``
     - 0
     - RW
     - 0
     - ``FEC_REQ``: ask for F256 with FEC in the next parameter exchange (PX5); a change takes
       effect at the next link up
     - implemented
   * - ``0x804``
     - ``FEC_STATUS``
     - 0, 1
     - RO
     - 0, cfg
     - ``FEC_ACTIVE``: the link runs F256 with FEC (0 while the link is down);
       ``FEC_CAPABLE``: the configuration has F256 (Baseband-DFE 1, RF-control 0)
     - implemented
   * - ``0x808``
     - ``FEC_THRESHOLD``
     - 31:0
     - RW
     - 0
     - interrupt ``FEC_THRESHOLD`` when ``CNT_FEC_CORR_SYM`` steps from below this value to at
       or above it (as ``CRC_ERR_THRESHOLD``); 0 disables
     - implemented

At 16 GT/s and above FEC is on by rule whatever ``FEC_REQ`` holds (PX5; the rate is not built in
this release).

Module failover region
----------------------

Region ``0xA00`` - ``0xA3F``; addresses of the region not listed are unmapped (``PSLVERR``). The
rules are in chapter "Link training state machine", section "Module failover".

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 8 8 38 12

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Field
     - Release 1
   * - ``0xA00``
     - ``FAILOVER_STATUS``
     - 3:0
     - RO
     - all modules
     - ``ACTIVE_MASK``: modules in use (``module_active``; every module of the configuration in
       RESET, SBINIT and MBINIT.PARAM; equals ``LINK_PARAMS.MODULE_MASK`` in ACTIVE)
     - implemented
   * -
     -
     - 7:4
     - RO
     - 0
     - ``FAILED_MASK``: modules failed over and not rejoined (cleared at every RETRAIN entry, set
       again by a failover)
     -
   * -
     -
     - 11:8
     - RO
     - module 0
     - ``NEG_MASK``: the negotiated modules (``Mneg``), loaded in each MBINIT.PARAM; module 0
       alone from reset until the first MBINIT.PARAM, and the last negotiation after it
     -
   * - ``0xA04``
     - ``FAILOVER_REASON``
     - 15:0
     - RO
     - 0
     - ``REASON_M<m>`` at bits ``[4m+3:4m]``: reason of the last failover of module ``m``
       (``[2:0]``: 0 none, 1 LANES: more failed lanes than spares, 2 VALID: valid lane or
       alignment failed, 3 CLOCK: receive clock not locked; ``[3]``: found only by the partner,
       in the other direction). Kept until the module fails over again or a full training starts
       (entry to RESET or MBINIT.PARAM, which also clears the failed-over modules)
     - implemented
   * - ``0xA08``
     - ``FAILOVER_CMD``
     - 0
     - W1S
     - 0
     - ``REJOIN``: request a retrain now (as ``LINK_CMD.RETRAIN``), at which every failed-over
       module is tried again; reads 0
     - implemented

Remote register access mailbox
------------------------------

Software reads or writes one 32-bit register of the partner die through the mailbox. The register
block hands the access to the sideband controller (``mbox_req_t``), which sends a register-request
message (class REGREQ), waits for the completion (class REGCPL) for at most
``TMR_REMOTE_TIMEOUT``, and returns the outcome (``mbox_rsp_t``). One access is in flight at a time.

.. list-table::
   :header-rows: 1
   :widths: 8 14 10 8 10 38 12

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Field
     - Release 1
   * - ``0x700``
     - ``MBOX_ADDR``
     - 15:2
     - RW
     - 0
     - ``ADDR``: byte address in the partner's map (bits 1:0 read 0)
     - implemented
   * -
     -
     - 19:16
     - RW
     - ``0xF``
     - ``STRB``: byte strobes of a remote write
     -
   * - ``0x704``
     - ``MBOX_WDATA``
     - 31:0
     - RW
     - 0
     - ``DATA``: data of a remote write
     - implemented
   * - ``0x708``
     - ``MBOX_CMD``
     - 0
     - W1S
     - 0
     - ``READ``: start a remote read
     - implemented
   * -
     -
     - 1
     - W1S
     - 0
     - ``WRITE``: start a remote write
     -
   * - ``0x70C``
     - ``MBOX_STATUS``
     - 0
     - RO
     - 0
     - ``BUSY``: an access is in flight
     - implemented
   * -
     -
     - 1
     - W1C
     - 0
     - ``DONE``: the last access completed (with or without error)
     -
   * -
     -
     - 2
     - W1C
     - 0
     - ``ERROR``: the last access completed with an error
     -
   * -
     -
     - 5:4
     - RO
     - 0
     - ``ERR_CODE``: outcome of the last access: 0 OK, 1 timeout, 2 remote error (the partner
       answered with its error bit), 3 no sideband (refused at once: ``LINK_STATUS.SB_UP`` is 0)
     -
   * - ``0x710``
     - ``MBOX_RDATA``
     - 31:0
     - RO
     - 0
     - ``DATA``: data of the last successful remote read (unchanged by writes and errors)
     - implemented

Sequence: wait for ``BUSY`` = 0; write ``MBOX_ADDR`` (and ``MBOX_WDATA`` for a write); write
``MBOX_CMD`` with ``READ`` or ``WRITE``. ``BUSY`` rises at once and ``DONE`` and ``ERROR`` clear.
When the access ends, ``BUSY`` falls, ``ERR_CODE`` and (reads) ``MBOX_RDATA`` are written, ``DONE``
(and ``ERROR`` when ``ERR_CODE`` is not 0) rise, and so do ``IRQ_STATUS.REMOTE_DONE`` (and
``REMOTE_ERROR``). A completion that arrives after its timeout is discarded by the sideband
controller. Link down does not abort an access: the sideband is independent of the mainband, and an
access whose sideband is lost ends by timeout.

How the sideband controller carries an access out (requester and responder of the chapter
"Sideband controller"):

* The request carries an 8-bit tag, stepped once per request. A completion ends the access only
  when its tag and its code (read or write completion) match the outstanding request; any other
  completion, such as one arriving after its access timed out, is popped and discarded.
* The timer takes ``TMR_REMOTE_TIMEOUT`` (the effective value) when the access starts; a value of 0
  never expires, and the access then ends only with its completion.
* ``ERR_CODE`` 1 and 2 are also error reports of the sideband controller to the first-error capture:
  ``ERR_REMOTE_TIMEOUT`` and ``ERR_REMOTE_ERROR``, context the register address. ``ERR_CODE`` 3 is
  not an error report.
* At the partner, a request received while its ``SB_UP`` is 0 is discarded unanswered (the
  requester's timeout ends it). A refused request (mailbox range, or any ``PSLVERR`` rule) is
  answered with the error bit and no effect, and reported there as ``ERR_REMOTE_REJECT`` (context:
  bits 15:0 the address, bit 16 set for a write). A full completion queue holds requests back; none
  is dropped.
* Timing in ``lclk`` cycles: the request reaches the sideband transmit queue 2 cycles after the
  ``MBOX_CMD`` write takes effect; ``BUSY`` falls 1 cycle after the matching completion reaches the
  head of its receive queue, or ``TMR_REMOTE_TIMEOUT`` + 1 cycles after the start at the latest
  (timeout), or 1 cycle after the start when refused with ``ERR_CODE`` 3.

Access by the partner
---------------------

The partner's mailbox reaches this die's whole register map, with the following rules:

* The sideband controller receives each register request (REGREQ: address, read or write, byte
  strobes, data; the message layout is in chapter "Sideband controller") and executes it as a host
  of the register access bus, with the same decode, access types and ``PSLVERR`` rules as an APB
  access (``dnb_reg_pkg::reg_access``, ``remote_allowed``). It answers with one completion
  (REGCPL) carrying the read data and an error bit, which is the ``PSLVERR`` the same APB access
  would have received. The sideband controller reports the error as ``ERR_REMOTE_REJECT``.
* The mailbox range ``0x700`` - ``0x7FF`` is refused to remote accesses (error, no effect), so a
  remote access can never start another one.
* Everything else behaves exactly as for local software: a remote write to ``LINK_CTRL``,
  ``LINK_CMD`` or ``LINK_CFG`` controls this die's link, a remote W1C write clears this die's status
  bits, a remote write to ``CNT_CTRL`` clears this die's counters. The two dies are designed as a
  pair and trust each other; software on both sides must agree which side manages the link.
* Remote and local accesses are interleaved access by access (round robin); since no register has a
  read side effect, a remote read never disturbs local software.
* Remote requests are served while ``LINK_STATUS.SB_UP`` is 1, independently of the mainband state,
  so a die whose mainband failed to train can still be inspected.

Register block interface records
--------------------------------

``dnb_reg_pkg`` defines the records between the register block and the units. All are in ``lclk``;
a unit with logic in another clock domain crosses its signals itself.

``ctrl_t`` (register block to units), effective values:

* ``link`` (``ctrl_link_t``): ``link_en``, ``retrain_req`` (pulse), ``link_error_req`` (pulse),
  ``pm_req`` (``pm_req_e``), ``loopback``, ``format_mask``, ``max_rate``, ``max_modules``,
  ``max_width``, ``local_stack_id`` (clipped as the control table says).
* ``ltsm`` (``ctrl_ltsm_t``): ``sbinit_timeout``, ``mbinit_timeout``, ``mbtrain_timeout``,
  ``linkinit_timeout``, ``resend_timeout``, ``resend_limit``, ``pll_relock``,
  ``compare_length``, ``lane_err_limit``.
* ``eq`` (``ctrl_eq_t``): ``tx_preset[module][rate]``, ``rx_preset[module][rate]``.
* ``lane`` (``ctrl_lane_t``): ``sel_module``, ``sel_lane``, ``err_clear`` (pulse).
* ``adapter`` (``ctrl_adapter_t``): ``ack_interval``, ``nak_timer``, ``replay_timer``,
  ``escalation_limit``, ``lsm_timeout``.
* ``proto`` (``ctrl_proto_t``): ``weight[class]``, ``partial_flit_timeout``,
  ``credit_return_timer``, ``credit_return_threshold``.
* ``sb`` (``ctrl_sb_t``): ``remote_timeout``.

``status_t`` (units to register block), levels:

* ``phy`` (``status_phy_t``, from the LTSM and logical PHY): ``ltsm_state``, ``sb_up``, ``rate``,
  ``width``, ``module_mask``, ``active_lanes``, ``attempt``, ``reversed``, ``trainerror_state``,
  ``repaired[module]``, ``repair_map[module][k]`` (``valid``, ``lane``), ``lane_err_count`` (the
  counter ``ctrl_t.lane`` selects), ``partner`` (``partner_phy_cap_t``: ``valid``, ``pkg_style``,
  ``modules``, ``lanes``, ``spares``, ``word_w``, ``max_rate``, ``axi_data_w``).
* ``adapter`` (``status_adapter_t``, from the LSM): ``lsm_state``, ``link_up``, ``width_mismatch``,
  ``format``, ``partner`` (``partner_link_t``: ``valid``, ``formats``, ``stack_id``, ``pools``).

``LINK_STATUS.PARTNER_VALID`` is ``phy.partner.valid & adapter.partner.valid``.

``events_t`` (units to register block), one field per counter, each high (or a count) for one
cycle per event:

* ``adapter``: ``flit_tx``, ``flit_rx``, ``crc_error`` (counts 0..4 per cycle: several F68 flits
  can end in one RDI word), ``nak_tx``, ``nak_rx``, ``replay``, ``escalation``, ``pm_entry``,
  ``pm_exit``, ``stale_msg``.
* ``phy``: ``framing_error``, ``retrain``, ``train_error``, ``stale_msg``.
* ``sb``: ``crc_drop``.
* ``proto``: ``id_drop``, ``msg_error``, ``credit_error``, ``slverr_wr``, ``slverr_rd``,
  ``axi_rule_error``, ``stream_drop``.

``err_reports_t``: one ``err_report_t`` (``valid``, ``code``, ``err_context``, ``more``) per unit
group, indexed by ``err_src_e`` (adapter, PHY, sideband, protocol). ``more`` (``ERR_MORE_W`` = 8
bits, saturating at 255, 0 when ``valid`` is 0) is the number of further errors the report stands
for. A unit with several error sources reports the one of lowest code when two coincide and adds
the other, with its own ``more``, to the reported one's ``more``; a clock crossing that merges
several reports into one word does the same. ``err_coincident`` flags a second report of a group in
the same cycle (section "First-error capture"); its ``more`` is added to the group's.

``mbox_req_t`` (``write``, ``addr``, ``wdata``, ``strb``) from the register block to the sideband
controller with ``mbox_go``, a one-cycle start pulse: ``mbox_req`` is valid in the cycle of
``mbox_go`` and held unchanged until the completion. ``mbox_rsp_t`` (``status``: ``mbox_status_e``,
``rdata``) comes back with ``mbox_done``, a one-cycle pulse; ``mbox_rsp`` is valid in that cycle.
There is no ready signal: one access is in flight at a time (``MBOX_STATUS.BUSY``), the register
block raises ``mbox_go`` only while no access is in flight, and the sideband controller takes
every ``mbox_go`` it receives while idle.

Programming notes
-----------------

Link bring-up (the driver ``sw/dnb_drv.c`` does this):

1. Read ``VERSION`` and check ``BLOCK_ID``; read the capabilities.
2. Write the timer registers (or set ``LINK_CTRL.TEST_TIMERS`` in simulation), ``ARB_WEIGHT``,
   ``EQ_PRESET_M<m>``, ``LINK_CFG`` and ``TRAIN_CFG``.
3. Write 1 to ``IRQ_STATUS`` bits to clear old causes, write ``FERR_STATUS.VALID`` to re-arm the
   capture, set ``IRQ_ENABLE``.
4. Set ``LINK_CTRL.LINK_EN``. Wait for ``LINK_STATUS.LINK_UP`` (or the ``LINK_UP`` interrupt),
   bounded by the sum of the training timeouts; on ``IRQ_STATUS.TRAIN_ERROR`` read ``FERR_*`` and
   ``TRAIN_STATUS``, clear ``LINK_EN`` and start again.
5. Read ``LINK_PARAMS`` and check ``LINK_STATUS.WIDTH_MISMATCH``.
