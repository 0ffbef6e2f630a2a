Register block
==============

The register block (``rtl/regs/``, top ``dnb_regs``) is the software view of the link controller
described in the chapter "Register map": the APB4 completer in ``pclk``, the register access
crossing to ``lclk`` and back (X10, X11 of the chapter "Clocks, resets and crossings"), the
register file in ``lclk`` with its two hosts (the APB crossing and the partner's remote accesses
executed by the sideband controller), the capability, control, timer, status and counter
registers, the first-error capture, the interrupt registers with the ``irq`` output (X12) and the
remote register access mailbox. It drives the effective control record ``ctrl_t`` to every unit
and takes the status levels, counter events and error reports of every unit.

Files: ``rtl/regs/*.sv`` and the file list ``rtl/regs/regs.f`` (after ``rtl/pkg/pkg.f`` and
``rtl/common/common.f``). Bound checker: ``dv/assertions/dnb_regs_sva.sv``.

Structure
---------

::

   pclk                                   | lclk
   APB4 --> dnb_regs_apb: SETUP launch ---[X10 dnb_cdc_handshake]--> host APB ---+
            PREADY/PRDATA/PSLVERR <-------[X11 dnb_cdc_handshake]<-- response    |
                                          |                                      v
   remote (dnb_reg_if.dev, sideband controller) -------------------> dnb_regs_access
                                          |           dnb_rr_arb, decode, write bus wr,
                                          |           read words rd_words (2-level mux)
                                          |                 | wr                ^ rd_words
                                          |   +-------------+---------+---------+------+
                                          |   v             v         v         v      v
                                          | ctrl        counters    ferr      mbox    irq
                                          | (ctrl_t)    (events)  (reports) (mbox_*) (level)
                                          |                                            |
   irq <------------------------------------[X12 dnb_cdc_sync]<------------------------+

.. list-table:: Modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``dnb_regs``
     - top: elaboration checks, instances, event register, interrupt causes, read-word array, X12
   * - ``dnb_regs_pkg``
     - read-word array layout, write bus (``reg_wr_t``), host numbering, timer register table,
       field helpers, a check of the array against ``dnb_reg_pkg::reg_access``
   * - ``dnb_regs_apb``
     - APB4 completer state, X10 and X11 crossings, ``lclk`` host side of the APB crossing
   * - ``dnb_regs_access``
     - round-robin arbitration of the two hosts, decode and refusal rules, write bus, read
       multiplexer, response
   * - ``dnb_regs_ctrl``
     - control, timer, arbitration-weight, equalization-preset, lane-select and scratch registers,
       ``LINK_CMD`` and ``CNT_CTRL``, the registered ``ctrl_t``
   * - ``dnb_regs_status``
     - registered status record, status register fields, ``LANE_ERR``, status-edge causes
   * - ``dnb_regs_counters``
     - 24 saturating link counters (19 counts no event), ``TIME``, the CRC-threshold event
   * - ``dnb_regs_ferr``
     - first-error capture
   * - ``dnb_regs_mbox``
     - mailbox registers and the hand-over to the sideband controller
   * - ``dnb_regs_irq``
     - ``IRQ_STATUS``, ``IRQ_ENABLE``, ``IRQ_SET``, ``IRQ_PENDING``, the ``lclk`` interrupt level
   * - ``dnb_regs_fec``
     - FEC region: ``FEC_CTRL`` (``FEC_REQ`` into ``ctrl_t.adapter.fec_req`` through
       ``dnb_regs_ctrl``), ``FEC_STATUS``, ``FEC_THRESHOLD`` and the FEC-threshold event

Ports
-----

``dnb_regs #(parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE)``.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port group
     - Domain
     - Signals and meaning
   * - clock and resets
     - pclk
     - ``pclk``; ``p_rst_n``: pclk domain reset; ``px_rst_n``: the crossing reset (``p_rst_n &
       l_rst_n`` of the chapter "Clocks, resets and crossings", RS2) synchronized into pclk
   * - APB4 completer
     - pclk
     - ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr[15:0]`` (byte address),
       ``apb_pwdata[31:0]``, ``apb_pstrb[3:0]``, ``apb_pprot[2:0]`` (ignored), ``apb_pready``,
       ``apb_prdata[31:0]``, ``apb_pslverr``
   * - interrupt
     - pclk
     - ``irq``: level, the pclk flop of X12
   * - clock and resets
     - lclk
     - ``clk``; ``rst_n``: lclk domain reset; ``lx_rst_n``: the same crossing reset synchronized
       into lclk
   * - ``dnb_reg_if.dev remote``
     - lclk
     - the partner's accesses from the sideband controller (second host)
   * - ``ctrl``
     - lclk
     - ``dnb_reg_pkg::ctrl_t``, effective values, registered
   * - ``status``, ``events``, ``err_reports``
     - lclk
     - ``status_t`` levels, ``events_t`` one-cycle counts, ``err_reports_t`` (index ``err_src_e``)
   * - mailbox
     - lclk
     - ``mbox_go`` (one-cycle pulse, ``mbox_req`` valid in it and held until the access ends),
       ``mbox_req``; ``mbox_done`` (one-cycle pulse) with ``mbox_rsp`` valid in it

The per-lane error counters are not in this block: ``ctrl.lane`` selects one, and its count
returns in ``status.phy.lane_err_count``.

APB completer and register access crossing
------------------------------------------

A transfer is launched in its first cycle with ``PSEL`` (the SETUP cycle): ``{write, addr, wdata,
strb}`` (53 bits) enters the request crossing, a ``dnb_cdc_handshake``. ``PENABLE`` is not needed
for this; ``PREADY`` comes at the earliest two cycles later, so always in the ACCESS phase and
never in its first cycle (at least one wait state). If the crossing is still busy (it is not in
normal operation) the request stays offered (state ``P_REQ``). In lclk the crossed word is offered
as a host request to the access pipeline and taken when the arbiter grants it. The response
``{rdata, slverr}`` is registered and held until the completion crossing (a second
``dnb_cdc_handshake``) takes it; in pclk it ends the transfer: ``PREADY``, ``PRDATA`` and
``PSLVERR`` are all flops, high (or valid) for exactly the last cycle of the transfer.

One access is in flight: the APB protocol allows no second transfer before ``PREADY``, and the
lclk host side keeps an *outstanding* flag from the grant to the response. A response that arrives
while the flag is clear is dropped: this can only be a response of an access whose crossing was
reset meanwhile (``p_rst_n`` alone), and it must not be taken for the completion of a later
access.

Reset while an access is in flight. When ``l_rst_n`` is asserted, the crossing reset reaches pclk
(``px_rst_n`` low); a transfer in ``P_REQ`` or ``P_WAIT`` then ends at once with ``PSLVERR = 1``
and ``PRDATA = 0`` (refusal rule 6 of the chapter "Register map"), and a transfer that starts while
``px_rst_n`` is low ends the same way one cycle later. While ``p_rst_n`` is asserted the APB state
is reset and the transfer is abandoned (the APB requester is reset too); the register file keeps
its values.

Measured in the smoke run (100 MHz pclk, 500 MHz lclk): 7 pclk cycles from SETUP to the cycle with
``PREADY``.

Access pipeline
---------------

``dnb_regs_access`` serves the two hosts (``host_e``: APB crossing, remote) one access at a time:
a ``dnb_rr_arb`` of two requesters grants while the pipeline is idle, and the pipeline runs the
granted access to its response before it grants again. So every access, read or write, is atomic
with respect to the other host, and the two hosts are interleaved access by access, as the chapter
"Register map" requires. ``req_ready`` is low during reset and in the first cycle after it.

.. list-table:: Pipeline
   :header-rows: 1
   :widths: 10 50 40

   * - Cycle
     - Logic
     - Registers at its end
   * - 0
     - arbitration, ``req_ready`` to the granted host
     - captured request (host, write, address, data, strobes)
   * - 1
     - decode: ``dnb_reg_pkg::reg_access``, refusal rules (below)
     - refusal, word index (address bits 11:2), data, byte-lane bit mask
   * - 2
     - write bus ``wr`` valid (write, not refused): the register groups execute the write on this
       clock edge; first read level: one 64-to-1 word multiplexer per 256-byte group (16 groups)
     - 16 group words
   * - 3
     - group select by address bits 11:8; read data 0 for a write or a refused access
     - response (``rsp_valid`` for cycle 4, read data, error)

The response is valid in cycle 4; the next access can be granted in the same cycle. A read takes
its value in cycle 2 from one register, so it is always one consistent 32-bit value.

Refusal rules (an access completes with the error bit and has no effect):

* unmapped address: ``reg_access`` returns ``ACC_NONE``. It covers ``PADDR[15:12]`` not zero, the
  gaps of every group, and per-module slots (``EQ_PRESET_M<m>``, ``REPAIR_MAP_M<m>``) of modules
  the configuration lacks;
* ``PADDR[1:0]`` not zero;
* a write to an RO register;
* a write to ``MBOX_ADDR``, ``MBOX_WDATA`` or ``MBOX_CMD`` while ``MBOX_STATUS.BUSY`` is 1, whatever
  its strobes; a write to ``MBOX_CMD`` with ``READ`` and ``WRITE`` both written as 1 (byte lane 0
  strobed);
* from the remote host, any address of the mailbox range ``0x700`` - ``0x7FF``
  (``remote_allowed``), reads included.

``BUSY`` is read in cycle 1. It can fall between cycle 1 and the write of cycle 2 (a completion),
never rise (only an ``MBOX_CMD`` write, which is itself an access, raises it), so a write refused
because of ``BUSY`` is one that was ordered before the completion.

Writes. ``wr`` carries the word index, the write data and a bit mask of the strobed byte lanes.
Each register group compares the word index with its own addresses (``wr_hit``). RW registers take
the strobed bytes and keep reserved bits 0 (each register's field mask of ``dnb_reg_pkg``); W1S and
W1C registers act on the bits written as 1 in strobed lanes (``data & mask``). A write with
``PSTRB = 0`` therefore changes nothing and raises no error.

Reads. ``rd_words`` holds one 32-bit word per word address of ``0x000`` - ``0xFFF`` (1024 words,
16 groups of 64, so that the regions above ``0x7FF`` fit); the top assigns every register's read
value to its word, and every other word is 0 (unmapped words are refused anyway; the W1S registers
``LINK_CMD``, ``CNT_CTRL``, ``IRQ_SET``, ``MBOX_CMD`` and ``FAILOVER_CMD`` read 0). An elaboration
check (``map_error``) verifies that no address outside the array is mapped by ``reg_access`` and
that every timer address is RW. Synthesis removes the constant words, so the
first level is a sparse multiplexer per group.

Register groups
---------------

Control (``dnb_regs_ctrl``). ``LINK_CTRL``, ``LINK_CFG``, ``TRAIN_CFG``, ``CRC_ERR_THRESHOLD``,
``SCRATCH``, the 17 timer registers (24-bit or, for the three counts, 8-bit ``VALUE``),
``ARB_WEIGHT``, ``EQ_PRESET_M<m>`` for the present modules and ``LANE_SEL``, with the reset values
of ``dnb_reg_pkg`` (``LINK_CFG`` from ``link_cfg_reset(CFG)``). Reserved field encodings are stored
and read back as written. ``LINK_CTRL.LOOPBACK`` is stored whatever ``LINK_EN`` is; changing it
only while ``LINK_EN`` is 0 is a rule for software. ``LINK_CMD`` and ``CNT_CTRL`` are W1S.
``FAILOVER_CMD.REJOIN`` (W1S) gives the same ``retrain_req`` pulse as ``LINK_CMD.RETRAIN``.

Module failover region. ``FAILOVER_STATUS`` and ``FAILOVER_REASON`` are field placements of
``status.phy`` (``fo_active``, ``fo_failed``, ``fo_neg``, ``fo_reason``) in ``dnb_regs_status``;
``CNT_MODULE_FAILOVER`` (index 24) counts ``phy.module_failover`` and the same event sets
``IRQ_STATUS.MODULE_FAILOVER`` (bit 15). Counter indices 19 and 21..23 and interrupt bits 12..14
are reserved: the counters read 0, and the interrupt bits are masked by ``IRQ_MASK`` on set and
enable, so they read 0 whatever is written.

``ctrl`` is registered and carries the effective values the comments of ``dnb_reg_pkg`` describe:

* ``link``: ``pm_req`` with the reserved value 3 as ``PM_REQ_NONE``; ``format_mask`` =
  ``FORMAT_MASK & cfg.formats``; ``max_rate`` = the smaller of ``MAX_RATE`` and ``cfg.max_rate``
  (3 acts as ``cfg.max_rate``); ``max_modules`` = the largest of 1, 2, 4 not above ``MAX_MODULES``
  nor ``cfg.num_modules`` (0 acts as 1); ``max_width`` with 3 as quarter; ``retrain_req`` and
  ``link_error_req`` one-cycle pulses of the ``LINK_CMD`` bits;
* timers: while ``TEST_TIMERS`` is 1 every timer field of ``ctrl`` is the test-length constant
  ``TMR_<NAME>_TEST``; the registers keep their contents;
* ``eq``: ``tx_preset[m][r]`` = ``EQ_PRESET_M<m>`` bits ``4r+3:4r``, ``rx_preset[m][r]`` bits
  ``16+4r+3:16+4r``; 0 for absent module slots;
* ``lane``: ``sel_module``, ``sel_lane`` from ``LANE_SEL``; ``err_clear`` one-cycle pulse of
  ``CNT_CTRL.CLEAR_LANE``;
* counts and weights of 0 are passed as written; the units treat 0 as 1 (chapter "Register map",
  "Timers" and "Arbitration weights").

A write executed at the end of cycle n (pipeline cycle 2) shows in ``ctrl`` in cycle n + 2, a
command pulse likewise for one cycle. The value fields of ``ctrl`` are loaded every cycle, also
during reset, so they hold the effective reset values from the second reset cycle on; ``link_en``
and the pulses are reset to 0.

Status (``dnb_regs_status``). ``status`` is registered once; ``LINK_STATUS`` (with
``PARTNER_VALID = phy.partner.valid & adapter.partner.valid``), ``LINK_PARAMS``, ``TRAIN_STATUS``,
``LANE_REPAIR``, ``REPAIR_MAP_M<m>``, ``PARTNER_CAP_PHY``, ``PARTNER_LINK`` and ``PARTNER_POOLS0/1``
are field placements of it. Fields of absent module slots read 0. ``LANE_ERR`` is the registered
``lane_err_count``, forced to 0 when ``LANE_SEL`` names a module ``>= num_modules`` or a lane ``>=
lanes + spares``. The PHY presents a new selection within 4 cycles; a new ``LANE_SEL`` reaches
``ctrl`` 2 cycles after its write and the PHY's answer is registered once more, so a ``LANE_ERR``
read sees the new lane if its read level (cycle 2) comes at least 7 cycles after the ``LANE_SEL``
write executed. The same host cannot issue its next access sooner (an APB access or a remote access
takes far longer); an access of the other host can, and may see the previous lane.

Counters (``dnb_regs_counters``). The event record is registered once in the top (with reset, so
nothing from before a reset is counted). Each of the 24 counters (19 counts no event yet) adds
its count of the cycle with one 33-bit add: ``flit_tx``, ``flit_rx`` and ``crc_error`` are 0..7 per
cycle, ``fec_corr_sym`` 0..4; ``CNT_SB_STALE`` adds ``phy.stale_msg + adapter.stale_msg`` and
``CNT_LINKDOWN_SLVERR``
``proto.slverr_wr + proto.slverr_rd``; a carry out saturates the counter at ``0xFFFFFFFF``.
``CNT_CTRL.CLEAR`` is delayed by one cycle so that it coincides with the registered events of the
cycle of the write: those events are not counted. ``TIME`` is two 32-bit halves: the low half
increments every cycle, the high half when a flag registered one cycle earlier says the low half is
about to wrap, so no carry crosses 64 bits in one cycle. The CRC-threshold event compares, in
parallel, the previous and the current ``CNT_CRC_ERR`` value with the current ``CRC_ERR_THRESHOLD``
(``prev < threshold <= current``, threshold not 0) and is registered: it fires only on a step of the
counter, never when the threshold is written.

First-error capture (``dnb_regs_ferr``). The four reports and the coincidence flags are
registered. The lowest valid source is picked; while ``VALID`` is 0 it is captured with its code,
source, context, the ``TIME`` value and the registered link state (LTSM and LSM state, rate,
format, link up) of the capture cycle, which is the cycle after the unit's report; ``VALID`` and
the ``FIRST_ERROR`` cause follow. The errors of the cycle are the valid reports, the coincidence
flags and the reports' further errors (``more``, up to 255 each), at most 1,028 (11 bits): all of
them while ``VALID`` is 1, all but the captured one in a capture cycle. Their sum is registered
and added to ``FERR_MORE_COUNT`` (16 bits, saturating) in the next cycle, which also sets ``MORE``
when the sum is not 0; so ``MORE`` and the count show one cycle after ``VALID`` (cycle n + 3 for a
report of cycle n), and the adder of the count does not follow the sum in one cycle. Writing 1 to
``VALID`` clears ``VALID``, ``MORE``, the count and the sum waiting to be added (errors before the
write) and re-arms the capture; a report in the same cycle is captured at once and its errors are
counted (the set wins). Writing 1 to ``MORE`` clears ``MORE`` and the count the same way. All
``FERR_*`` fields reset to 0.

Mailbox (``dnb_regs_mbox``). A write of ``MBOX_CMD`` with ``READ`` or ``WRITE`` (not refused)
raises ``BUSY``, clears ``DONE`` and ``ERROR``, and pulses ``mbox_go`` one cycle later with
``mbox_req`` = ``{write, MBOX_ADDR.ADDR (bits 1:0 zero), MBOX_WDATA, MBOX_ADDR.STRB}`` from
registers; since the refusal rules forbid writes of ``MBOX_ADDR``, ``MBOX_WDATA`` and ``MBOX_CMD``
while ``BUSY``, ``mbox_req`` holds until the access ends. ``mbox_done`` while ``BUSY`` ends it:
``BUSY`` falls, ``ERR_CODE`` takes ``mbox_rsp.status``, ``MBOX_RDATA`` takes the data of a
successful read (it is unchanged by writes and errors), ``DONE`` rises and ``ERROR`` rises unless
the status is OK; in the same cycle the ``REMOTE_DONE`` (and ``REMOTE_ERROR``) causes pulse. A
``mbox_done`` while not ``BUSY`` is ignored. ``DONE`` and ``ERROR`` are W1C; a completion wins over
a clearing write of the same cycle.

Interrupts (``dnb_regs_irq``). The cause vector is built in the top from the edges of the
registered ``link_up`` (rise and fall) and ``width_mismatch`` (rise), the registered events
``phy.train_error``, ``phy.retrain``, ``adapter.escalation``, ``adapter.pm_entry``,
``adapter.pm_exit``, the CRC-threshold event, the FEC-threshold event of ``dnb_regs_fec`` (the
same rule on ``CNT_FEC_CORR_SYM`` and ``FEC_THRESHOLD``), the mailbox completion and the
first-error capture.
``IRQ_STATUS`` bit = (bit and not cleared) or set, with set = cause or a 1 written to ``IRQ_SET``:
the set wins over a W1C clear of the same cycle. ``IRQ_PENDING = IRQ_STATUS & IRQ_ENABLE``; the
interrupt level is its OR, registered in lclk, and crosses to pclk in a two-stage
``dnb_cdc_sync`` (X12, reset by ``px_rst_n``) whose last flop drives ``irq``. After a clearing
write the level falls at the end of the cycle after the write, before the completion has crossed
back; the smoke run saw ``irq`` low in the cycle ``PREADY`` of the clearing write ended (the
chapter allows 3 pclk cycles).

Latencies (lclk cycles, event of cycle n at the block's input):

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Path
     - Visible
   * - counter event
     - counter value in cycle n + 2
   * - status change
     - status register n + 1, edge cause n + 1, ``IRQ_STATUS`` n + 2
   * - event cause (train error, retrain, escalation, PM)
     - ``IRQ_STATUS`` n + 2, interrupt level n + 3
   * - error report
     - ``FERR_*``, ``VALID`` and ``IRQ_STATUS.FIRST_ERROR`` n + 2
   * - ``mbox_done``
     - ``MBOX_STATUS`` n + 1, ``IRQ_STATUS`` n + 1
   * - ``CNT_CRC_ERR`` showing the step across the threshold in cycle m
     - ``IRQ_STATUS.CRC_THRESHOLD`` m + 2
   * - register write (pipeline cycle 2 = n)
     - register n + 1, ``ctrl`` n + 2, ``mbox_go`` n + 1

Resets
------

``rst_n`` resets every register to its reset value, the access pipeline, the event register and
the interrupt level. ``lx_rst_n`` and ``px_rst_n`` reset the two sides of X10, X11 and X12 and the
lclk host side of the APB crossing; ``p_rst_n`` the APB state. ``irq`` is 0 while ``px_rst_n`` is
asserted and until the synchronizer has refilled. The status and report datapath registers follow
their inputs every cycle and have no reset.

Timing
------

Every path is meant to fit the 2 ns lclk cycle at the ASAP7 slow corner; nothing was synthesized
or timed. The longest paths by construction: a counter's 33-bit add plus the saturation and clear
multiplexers; the two 32-bit comparisons of the CRC threshold (in parallel); the 16-bit address
compares and the OR tree of the decode (cycle 1); a 9-bit compare and a 2-to-1 merge per register
on the write bus (cycle 2); the 64-to-1 read multiplexer per group and the 8-to-1 group select in
separate cycles. ``ctrl`` is registered; the timer test-length select and the clipping of
``LINK_CFG`` are before that register.

Bound checker
-------------

``dnb_regs_sva`` (bound to ``dnb_regs``). In pclk: the APB requester's phases (SETUP followed by
ACCESS, signals held until ``PREADY``) and the completer's (``PREADY`` only in ACCESS and never in
its first cycle, ``PSLVERR`` only with ``PREADY``, ``PRDATA`` 0 on a refused read, ``PREADY`` and
``irq`` low after reset); one access in flight on the crossing (a launch only when no completion is
owed, a completion taken only when owed); ``irq`` equals the lclk level of two pclk cycles earlier.
In lclk: remote requests held until ready; ready only to a requester, at most one; one request in
flight per host and one response per request; one access in the register file (the next grant at
the earliest in the response cycle); a remote access to the mailbox range is refused; every
``IRQ_STATUS`` bit follows the W1C/W1S rules (set wins, no other change) and reserved bits read 0;
``IRQ_PENDING`` = status and enable; the interrupt level is the OR of the previous cycle's
``IRQ_PENDING``; ``FERR_STATUS.VALID`` rises only by a capture, holds until written, and a
re-arming write clears ``VALID`` and ``MORE``; ``MORE`` rises only while ``VALID``;
``MBOX_STATUS.DONE`` rises with a completion and holds until cleared or a new access starts;
``mbox_go`` is a one-cycle pulse that starts ``BUSY``, ``mbox_done`` comes only while ``BUSY``,
and ``mbox_req`` is stable while ``BUSY``. The checker arms each domain's checks once it has seen
that domain's reset (the reset synchronizers start from random values). Coverage in lclk: a
covergroup of the outcome of every mailbox access (read or write crossed with ``ERR_CODE`` 0 to 3)
and one of the interrupt causes that fire (one bin per ``IRQ_STATUS`` bit); they are read from the
coverage data of a build with Verilator's ``--coverage-user``.

What was run
------------

Module failover region (this change): ``regs_apb`` (seeds 1 2 3) and ``regs_apb_rfctl`` (seed
1) passed with the model extended by the region, counter 24 and interrupt 15; ``regs_top`` seed
1 passed at the top level.

In a scratch folder outside the repository, on a harness that instantiates ``dnb_regs`` with
``CFG_BASEBAND_DFE`` and with ``CFG_RF_CONTROL`` and brings every port and every interface signal
out: ``verilator --lint-only -Wall`` with ``lint/verilator.vlt`` and ``slang -f lint/slang.f``
(no warning), the Yosys ``read_slang -D SYNTHESIS``, ``proc``, latch and undriven selections and
``check -assert`` of ``scripts/elab.sh`` (no latch, no undriven net, no problem), and
``verible-verilog-format --verify`` on every file of this unit and the checker. A directed smoke
run (Verilator, assertions on, this checker and the common cells' checkers bound, random initial
values, seeds 1 to 4, both configurations, 100 MHz pclk, 500 MHz lclk, reset synchronizers as at
the top level): reset values and capabilities; RW write and read back with byte strobes and
reserved bits; effective ``ctrl`` values with ``TEST_TIMERS`` and the ``LINK_CFG`` clipping;
``PSLVERR`` on unmapped, misaligned, above ``0x0FFF``, absent module slot and RO-write accesses;
counter increments (single, multi-count, summed) and ``CNT_CTRL.CLEAR``; interrupts from an event,
from ``IRQ_SET`` and from the CRC threshold, masking, W1C clearing and the fall of ``irq``;
``LINK_UP``; first-error capture with two simultaneous reports, ``MORE`` and re-arming; mailbox
read and write with a sideband model, refusals while ``BUSY`` and for both command bits; remote
reads and writes, remote mailbox refusal, remote and APB accesses interleaved; an lclk reset during
an APB read (``PSLVERR``, ``PRDATA`` 0, registers reset) and a pclk reset during an access
(abandoned, registers kept). The smoke run is not part of the project's test suite: the unit's
tests are written from the specification separately. Not run: ``TIME`` wrap to the high half, the
counter saturation at ``0xFFFFFFFF`` (neither reachable in a short simulation), the status field
placement of every status register beyond ``LINK_STATUS.LINK_UP``, and ``LANE_ERR``.

The project's tests of this unit: ``dv/tests/regs/regs_apb`` (Baseband-DFE, seeds 1 to 3) and
``regs_apb_rfctl`` (seed 1), the block against its model over APB and the remote host; and between
two RF-control dies ``dv/tests/top/regs_top`` (capabilities, flit counters against the traffic
with injected word errors, first-error capture with ``MORE`` and ``FERR_MORE_COUNT``, interrupt
mask, status and clear on the ``irq`` pin, a commanded retrain with the per-lane error counter
against the injected bit errors), ``regs_sw`` (the shipped C driver of ``sw/`` through DPI-C:
bring-up, probe, status, interrupt service, counters, remote access and its errors),
``regs_loopback`` (near-end loopback, each die its own partner) and ``rra_mailbox`` (remote
accesses before the sideband is up, during training, after link up from both dies, with the error
responses, beside traffic and L1, with the sideband cut each way, and with the partner in reset),
each with seeds 1 to 3 (``python3 scripts/run_tests.py dv/tests/regs dv/tests/top/regs_
dv/tests/top/rra_``). In the full ``make test`` run every seed passed except ``regs_top``
seed 3, which ended with the lane repaired after the commanded retrain: the lane did not bit-lock
in the ALIGN part of MBTRAIN.DATATRAIN (errors on its ALIGN marker words), a failure that
``LANE_ERR_LIMIT`` does not cover (chapter "Logical PHY", "Deskew FIFOs and module alignment").
The test's random errors now spare the marker words, and ``regs_top`` passes seeds 1 to 3. The
unit test ``regs_apb`` built by hand with the runner's Verilator options and ``--coverage-user``
(seed 1) hit all 12 interrupt-cause bins and 6 of the 8 mailbox crosses (not read with no
sideband, not read with a remote error, which ``rra_mailbox`` makes); no coverage build of the
top-level tests was run.

Known limitations
-----------------

* The access pipeline serves one access at a time (4 lclk cycles each). Register accesses have no
  throughput requirement, and both hosts wait for their response before the next request anyway.
* ``FERR_TIME_*`` holds the ``TIME`` value of the capture cycle, one cycle after the cycle in which
  the unit raised the report; ``FERR_STATE`` is the link state of the same cycle.
* ``LANE_ERR`` read by one host right after the other host wrote ``LANE_SEL`` may show the previous
  lane (see "Register groups").
* ``PENABLE`` is not used by the completer (the launch is at SETUP and ``PREADY`` comes two cycles
  later at the earliest); it is sunk into a signal named ``unused_penable`` with the attribute
  ``(* maybe_unused *)``, as is ``PPROT``.
