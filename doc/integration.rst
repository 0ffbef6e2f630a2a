Integration
===========

This chapter tells an SoC integrator how to put the block on a chip: which module to instantiate,
which files to read, how to connect clocks, resets and the front end, and how software brings the
link up. The port list itself is chapter "Top-level ports" and chapter "Analog front-end ports";
the clock domains and crossings are chapter "Clocks, resets and crossings".

Modules and file lists
----------------------

.. list-table::
   :header-rows: 1

   * - Module
     - File list
     - Use
   * - ``dnb_d2d_bbdfe``
     - ``rtl/dnb_d2d_bbdfe.f``
     - Baseband-DFE configuration (main)
   * - ``dnb_d2d_rfctl``
     - ``rtl/dnb_d2d_rfctl.f``
     - RF-control configuration (smallest)
   * - ``dnb_d2d_top #(.CFG(...))``
     - either list
     - any other legal configuration record (chapter "Parameters and configurations"); the record
       is checked at elaboration

The file lists hold paths relative to the repository root and nest the per-unit lists
(``rtl/<unit>/<unit>.f``) with ``-f``; read them from the repository root. The lists are the same
for simulation and synthesis. Define ``SYNTHESIS`` for synthesis: the RAM wrappers then map
arrays over 4,096 bits to the ASAP7 macros (``fakeram7`` single-port, ``fakeregfile`` 1R1W), and
the clock-gate wrapper uses the platform's integrated clock-gate cell (chapter "Common cells").
Simulation uses the behavioural RAM models and needs no define.

The wrappers only fix ``CFG``; their ports are those of ``dnb_d2d_top``.

Clocks and resets
-----------------

* Four clocks, ``lclk`` (500 MHz), ``aclk`` (500 MHz, asynchronous to ``lclk``), ``pclk``
  (100 MHz) and ``sbclk`` (100 MHz), all asynchronous to each other. Both dies' ``lclk`` must be
  frequency-locked (common reference); the block does not track a frequency offset between them.
* Four reset inputs, active low, asynchronous at the pin. Each is synchronized inside the block in
  its own clock; every crossing gets the AND of its two domains' resets synchronized into both
  clocks, so the integrator needs no reset sequencing. Hold each reset low for at least 4 cycles of
  its own running clock.
* Every clock-domain crossing is inside the block and goes through the common cells
  (``dnb_cdc_sync``, ``dnb_cdc_pulse``, ``dnb_cdc_handshake``, ``dnb_fifo_async``,
  ``dnb_rst_sync``).
* Constraints: use ``syn/dnb_d2d.sdc``, one file for both configurations (OpenSTA's Tcl dialect of
  SDC; read it for the block as top, without the environment variable ``DNB_SDC_UNIT``, which
  selects the project's unit-by-unit flow). It creates the four clocks on the ports ``lclk``,
  ``aclk`` (2,000 ps), ``pclk`` and ``sbclk`` (10,000 ps) and holds these exceptions, each with its
  reason in the file; nothing else is relaxed (no multicycle path, no other false path):

  - the four clocks asynchronous to each other (``set_clock_groups -asynchronous
    -allow_paths``). Every path from a register of one clock to a register of another is instead
    bounded by one period of the destination clock, measured on the data path alone
    (``set_max_delay -ignore_clock_latency``), with no hold check
    (``set_false_path -hold``): the handshake data of ``dnb_cdc_handshake`` (``src_data_q`` to the
    destination logic), the storage of ``dnb_fifo_async`` (``mem_q`` to the read data) and every
    synchronizer input;
  - the gray pointers of every ``dnb_fifo_async`` (``wr_gray_q`` into ``u_wr_ptr_sync``,
    ``rd_gray_q`` into ``u_rd_ptr_sync``): a maximum delay of the shortest of the four periods
    (2,000 ps), so that the arrival spread between the bits of a pointer stays below the shorter
    of the FIFO's two periods and the synchronized value is one the source has held;
  - false paths from the four reset inputs (asynchronous assertion into ``dnb_rst_sync``;
    deassertion is re-timed by its two stages) and from ``afe_pll_lock`` and
    ``afe_rx_clk_lock`` (asynchronous status sampled by a ``dnb_cdc_sync``);
  - port delays: every port is in the clock of chapter "Top-level ports" and has an input or
    output delay of 20 % of that clock's period for setup, and for hold a minimum input delay of
    0 ps and a minimum output delay of -35 ps (the receiving flop's hold time at the fast corner);
    each input is driven by a ``BUFx2_ASAP7_75t_R`` and each output loads 4 fF. Replace the port
    delays by the budget of the surrounding logic once it is known.

Front end and channel
---------------------

Connect the ``afe_*`` ports to the analog front end per chapter "Analog front-end ports": one
16-bit word per lane per word strobe, in ``lclk``; the front end drives ``afe_tx_strobe`` at the
rate the block selects on ``afe_rate`` and one receive strobe per module; ``afe_pll_lock`` and
``afe_rx_clk_lock`` are asynchronous and synchronized inside. The lclk reset (``l_rst_n``) returns
``afe_rate`` to ``RATE_GT2`` without ``afe_pll_relock_req``: the front end must return its PLL to
2 GT/s on that reset, with ``afe_pll_lock`` at 0 until it is locked there (for example by
resetting the PLL with ``l_rst_n``), or training after the reset runs on a PLL still at the old
rate. The sideband words are 8 bits per ``sbclk`` cycle per module. Lane and module numbering of
the physical bumps is that of chapter "Logical PHY". That chapter specifies reversal detection and
spare-lane repair; the README's feature list says which of them this release has built and tested.

Software bring-up
-----------------

The sequence of chapter "Register map" ("Programming sequence") applies. In short: check
``VERSION``; program the timers (or set ``LINK_CTRL.TEST_TIMERS`` in simulation), arbitration
weights and the partial-flit timeout; clear ``IRQ_STATUS``, re-arm the first-error capture and
enable the interrupts; set ``LINK_CTRL.LINK_EN`` on both dies; wait for ``IRQ_STATUS.LINK_UP`` or
poll ``LINK_STATUS.LINK_UP``. ``sw/dnb_regs.h`` and ``sw/dnb_drv.c`` implement it in C.

What the integrator must not do
-------------------------------

* Do not add a FIFO between the block and the front end on the receive path: the flit-aware
  receive interface has no backpressure, and the deskew FIFOs inside expect the front end's
  strobes as they come.
* Do not feed ``aclk`` from a clock that stops while AXI transactions are outstanding; a stopped
  ``aclk`` stalls the bridges, and the link's credits stay taken until it runs again.
