Common cells
============

The common cells are the small building blocks every unit uses: synchronizers and the other clock
and reset crossings, FIFOs, a skid buffer, the RAM wrappers, the clock-gate wrapper, two arbiters
and the credit counter. Every clock or reset crossing of the block, every RAM and every clock gate
goes through one of them. Their names and port lists are fixed (other units are written against
them); parameters may be added with defaults.

Files: ``rtl/common/*.sv`` (one module per file), the ASAP7 mapping of the RAM wrappers in
``rtl/common/tech/asap7/``, and the file list ``rtl/common/common.f``, usable by ``verilator -f``,
``slang -f`` and ``yosys read_slang -f``. The file list needs no ``+define``: the mapping files are
always listed, and the choice between flops and macros is made inside the wrappers (section "RAM
wrappers"). Bound checkers: ``dv/assertions/dnb_<cell>_sva.sv``, listed in
``dv/assertions/common_sva.f``. Formal harnesses: ``dv/formal/``. Macro and cell models for simulation: ``dv/models/asap7/``, listed
in ``dv/models/asap7/asap7_models.f``. Unit tests: ``dv/tests/common/<cell>/``.

.. list-table:: Cells
   :header-rows: 1
   :widths: 20 46 34

   * - Cell
     - Function
     - Latency
   * - ``dnb_cdc_sync``
     - per-bit multi-flop synchronizer (``WIDTH``, ``STAGES`` = 2, ``RESET_VALUE``)
     - ``STAGES`` destination cycles (+1 sampling)
   * - ``dnb_rst_sync``
     - reset synchronizer: asynchronous assertion, synchronous release (``STAGES`` = 2)
     - assertion at once; release on the ``STAGES``-th rising edge
   * - ``dnb_cdc_pulse``
     - single-cycle pulse crossing by a toggle level
     - ``SYNC_STAGES`` to ``SYNC_STAGES`` + 1 destination cycles
   * - ``dnb_cdc_handshake``
     - bus crossing by a two-phase request/acknowledge handshake, one word in flight
     - ``SYNC_STAGES`` (+1) destination cycles to ``dst_valid``; as many source cycles back
   * - ``dnb_fifo_async``
     - gray-pointer asynchronous FIFO, flop storage, first-word-fall-through read side
     - ``SYNC_STAGES`` (+1) read cycles from a write to ``rd_valid``
   * - ``dnb_fifo_sync``
     - synchronous FIFO, flop storage, first-word-fall-through, any ``DEPTH`` >= 2
     - 1 cycle from a write to ``rd_valid``
   * - ``dnb_skid_buffer``
     - two-entry pipeline register, registered ``in_ready``, one word per cycle
     - 1 cycle
   * - ``dnb_ram_1p``
     - single-port RAM wrapper; flops up to 4,096 bits, ASAP7 SRAM macros above
     - read data the cycle after the read
   * - ``dnb_ram_1r1w``
     - one-write one-read RAM wrapper; flops up to 4,096 bits, ASAP7 register files above
     - read data the cycle after the read
   * - ``dnb_clk_gate``
     - clock-gate wrapper: latch model, or the ASAP7 integrated clock gate
     - gate delay; enable taken at the rising edge
   * - ``dnb_rr_arb``
     - round-robin arbiter, combinational one-hot grant
     - grant combinational; priority moves on a used grant
   * - ``dnb_wrr_arb``
     - weighted round-robin arbiter (turns of up to ``weight[i]`` uses), work-conserving
     - grant combinational; state moves on a used grant
   * - ``dnb_credit_counter``
     - available-credit counter of one pool; consume and release in the same cycle
     - ``available`` registered, one cycle

Conventions of all cells
------------------------

- Clock ``clk`` and synchronous active-low reset ``rst_n`` unless the port list names them per
  domain (``src_``/``dst_``, ``wr_``/``rd_``). ``dnb_rst_sync`` is the only cell with an
  asynchronous reset. Control state is reset; datapath registers (FIFO storage, skid and source
  registers, RAM arrays, read registers) have enables and no reset. Nothing relies on initial
  values: every test runs from random initial state.
- valid/ready: a transfer happens in a cycle with ``valid && ready``. No cell makes a ``valid``
  depend combinationally on a ``ready``; every ``valid`` and ``ready`` output of a FIFO, skid
  buffer or handshake is a register or a comparison of registers. Once ``valid`` is high, ``valid``
  and data hold until the transfer; the cells keep this rule on their outputs and the bound
  checkers assert it on their inputs as well.
- Parameters are checked at elaboration with a generate-``if`` and ``$error`` (for example
  ``DEPTH`` a power of 2 and at least 4 for ``dnb_fifo_async``, ``N`` between 1 and 16 for the
  arbiters). slang and Yosys stop with an error; Verilator reports ``%Warning-USERERROR``, which is
  fatal.
- Timing: every cell is written for the 2.0 ns link clock at the ASAP7 slow corner. The longest
  paths inside a cell are a ``DEPTH``:1 read mux (FIFOs), a prefix OR over ``N`` requests plus a
  2:1 select (arbiters), a ``WIDTH`` + 2 bit three-operand add, a compare and a 3:1 select (credit
  counter), and a row select plus a 2:1 hold select after the macro clock-to-output (RAM macro
  path). None has an adder chain or a wide mux spanning more than one stage.

Crossings
---------

Rules the crossing cells rely on, and which the chapter "Clocks, resets and crossings" applies to
every crossing of the block:

- Single bits and quasi-static values cross in ``dnb_cdc_sync``; pulses in ``dnb_cdc_pulse``;
  words in ``dnb_cdc_handshake`` (low rate) or ``dnb_fifo_async`` (streams). No other path crosses.
- Both sides of a crossing cell are reset in the same reset event: the reset of each side comes
  from a ``dnb_rst_sync`` in that side's clock, and all of them are driven by one asynchronous
  source (the crossing reset of rule RS2 of that chapter), so all sides enter reset at the same
  instant and each leaves it in its own time. The source must stay low for at least two cycles of
  the slowest clock of the crossing, so that every side has taken its synchronous reset before any
  side leaves reset (otherwise, for example, the write side of an async FIFO could see the read
  side's old pointer). A reset of one side alone can create or drop a pulse or a word.
- Words cross as the outputs of registers that are stable while the other side samples them:
  the gray pointers of ``dnb_fifo_async`` (one bit changes per step, checked by the bound checker),
  the FIFO entries (read only after their pointer has crossed) and the source register of
  ``dnb_cdc_handshake`` (stable from before ``dst_valid`` rises until the acknowledge returns).
  Static timing constrains these paths by a maximum delay of one destination period (data path
  only) and does not time the first synchronizer stage; the flow's SDC has to carry these
  constraints. The synchronizer stages must stay separate flops placed near each other.
- Simulation does not model metastability: the tests check function, ordering, flag latency and
  reset behaviour with clocks of unrelated periods, not the resolution of a metastable flop.
- At time zero a simulation must give ``rst_async_n`` of ``dnb_rst_sync`` a falling edge (start it
  high and drive it low), or the flops, which start with random values, miss the assertion. The
  unit tests do this.

dnb_cdc_sync
^^^^^^^^^^^^

``WIDTH`` independent chains of ``STAGES`` flops on the destination clock. Reset loads
``RESET_VALUE`` into every stage (default zero; a synchronizer of an active-low signal can reset
to one). A multi-bit value is only coherent at ``q`` if at most one bit changes at a time or the
value is held longer than the latency.

dnb_rst_sync
^^^^^^^^^^^^

A ``STAGES``-bit shift register cleared asynchronously by ``rst_async_n`` and filled with ones on
each rising edge; ``rst_n`` is its last stage. Assertion reaches ``rst_n`` without a clock;
release happens on the ``STAGES``-th rising edge after ``rst_async_n`` rises (one more if that rise
misses setup). Pulses of ``rst_async_n`` shorter than a clock period still reset the domain.

dnb_cdc_pulse
^^^^^^^^^^^^^

Each ``src_pulse`` flips a toggle flop; the toggle crosses through a ``dnb_cdc_sync`` and every
change of it gives one ``dst_pulse`` of one destination cycle (XOR of the synchronized toggle and
its delayed copy). Works for any clock ratio. Rule for the source: one pulse in flight. The next
pulse may only come once the previous one has been received, about ``SYNC_STAGES`` + 2
destination cycles plus one source cycle after it; closer pulses can merge or be lost. The bound
checker flags a pulse sent while the previous one is still in flight. A source that cannot keep
this spacing uses ``dnb_cdc_handshake`` or a counter crossed by ``dnb_fifo_async``.

dnb_cdc_handshake
^^^^^^^^^^^^^^^^^

Two-phase handshake. Source side: ``src_ready`` is high while the request and the synchronized
acknowledge toggles agree (nothing in flight); a transfer stores ``src_data`` in the source
register and flips the request toggle. Destination side: ``dst_valid`` is high while the
synchronized request differs from the acknowledge toggle; ``dst_data`` is the source register
itself, and a destination transfer flips the acknowledge toggle, which crosses back and frees the
source. One word is in flight; the cycle time of one word is about ``SYNC_STAGES`` + 1 cycles of
each clock. The register is written only on a source transfer, so it is stable during the whole
flight; the bound checker asserts this.

dnb_fifo_async
^^^^^^^^^^^^^^

``DEPTH`` (power of 2, at least 4) entries of flops written in ``wr_clk``. Each side keeps a binary
pointer one bit wider than the address and its gray code in a register; only the gray registers
cross, each through a ``dnb_cdc_sync`` of ``SYNC_STAGES``. ``wr_ready`` is low when the write gray
pointer equals the synchronized read gray pointer with its two top bits inverted (one lap ahead);
``rd_valid`` is high while the read gray pointer differs from the synchronized write gray pointer.
Both flags are conservative: the other side's progress appears late, never early. The read side is
first-word-fall-through: ``rd_data`` is the head entry through a ``DEPTH``:1 mux.
Storage: each entry's flops are clocked by their own ``dnb_clk_gate`` on ``wr_clk``, enabled by
the write of that entry (section "Gated flop storage").

Between two clocks of equal frequency a write needs ``SYNC_STAGES`` + 1 read cycles to become
visible and the freed entry as many write cycles to come back, so ``DEPTH`` = 8 sustains one word
per cycle; the unit test measures this (DEPTH 8 and 16, equal periods, 19 µs at full rate).

dnb_fifo_sync
^^^^^^^^^^^^^

Flop storage, write and read pointers that wrap at ``DEPTH`` - 1 (``DEPTH`` need not be a power of
2) and an occupancy register ``count``. ``wr_ready = (count != DEPTH)``, ``rd_valid = (count !=
0)``; a write is refused while full even if a read frees an entry in the same cycle, so that
``wr_ready`` never depends on ``rd_ready``. ``rd_data`` is the head entry (first word fall
through). Latency one cycle; one word per cycle in each direction while neither full nor empty.
Intended for small depths; large buffers use a RAM wrapper with their own pointers. Storage: one
``dnb_clk_gate`` per entry, as in ``dnb_fifo_async`` (section "Gated flop storage").

dnb_skid_buffer
^^^^^^^^^^^^^^^

An output register and a skid register. ``in_ready`` is the inverse of the skid register's valid
flag, so it is a register; when ``out_ready`` falls, the word that arrives in that cycle goes to
the skid register, and the output register takes the skid word first when the output moves again.
It behaves as a two-entry FIFO: ``out_valid`` while a word is stored, ``in_ready`` while fewer than
two are stored, one word per cycle with ``out_ready`` high, latency one cycle.

RAM wrappers
------------

``dnb_ram_1p`` (one port: ``req``, ``we``, ``addr``) and ``dnb_ram_1r1w`` (write port ``we``,
``waddr``, ``wdata``; read port ``re``, ``raddr``) on one clock, read latency one cycle, no write
mask.

Behaviour seen by the caller:

- Read data is valid in the cycle after the read. With ``RDATA_HOLD`` = 1 (default) it then holds
  until the next read, over writes and idle cycles. With ``RDATA_HOLD`` = 0 it is defined only in
  the cycle after the read, which saves the capture register of the macro path.
- ``dnb_ram_1r1w``: a read of the address written in the same cycle returns the old data
  (``COLLISION_OLD_DATA`` = 1, default); a write is visible to reads from the next cycle on. A
  caller that never reads an address in the cycle it writes it, or ignores that data, sets
  ``COLLISION_OLD_DATA`` = 0 and saves the write register and bypass of the macro path.
- Addresses at or above ``DEPTH`` are not allowed (``DEPTH`` need not be a power of 2).
- Where the behaviour is undefined (``RDATA_HOLD`` = 0 after a cycle without a read;
  ``COLLISION_OLD_DATA`` = 0 on a collision) the simulation model drives X, which Verilator's
  ``-x-assign unique`` turns into a random value, so that a caller relying on more fails its test.
  Synthesis never sees these X (they sit under ``ifndef SYNTHESIS``).

Implementation choice, made at elaboration:

.. list-table::
   :header-rows: 1

   * - Array size ``WIDTH * DEPTH``
     - ``SYNTHESIS`` or ``DNB_RAM_MACROS`` defined
     - neither defined (simulation default)
   * - up to 4,096 bits
     - flops, one ``dnb_clk_gate`` per word and one for the read register
     - the same gated flops
   * - over 4,096 bits
     - ASAP7 macros (``dnb_ram_1p_asap7``, ``dnb_ram_1r1w_asap7``)
     - behavioural array (one array with enables, the macros' stand-in; simulates fast)

Yosys ``read_slang`` and the layout flow define ``SYNTHESIS``; the layout flow refuses a memory
over 4,096 bits that is not a macro, so every larger RAM of the block must come through these
wrappers. ``DNB_RAM_MACROS`` selects the macro path in simulation, together with the macro models
of ``dv/models/asap7/``; the ``ram_1p_macro`` and ``ram_1r1w_macro`` tests use it (``+define`` in a
``.f`` file of the test folder).

Macros
^^^^^^

From the platform's LEF and Liberty files (names ``<kind>_<depth>x<width>``):

.. list-table::
   :header-rows: 1

   * - Kind
     - Macros (words x bits)
     - Pins
   * - ``fakeram7`` single port (read or write per cycle)
     - 64x256, 256x256, 128x64, 256x32, 256x34, 64x21, 64x25, 64x28, 2048x39
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``
   * - ``fakeregfile`` 1R1W
     - 32x46, 64x64, 128x64
     - ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``, ``rclk``, ``ren_in``,
       ``raddr_in``, ``rdata_out``

The Liberty views give timing only (clock to output about 0.22 ns); they define nothing about the
output after a write or an idle cycle, or about a read of the address written on the same edge.
The wrappers therefore use the macro outputs only in the cycle after a read, and the simulation
models (``dnb_asap7_sram_model``, ``dnb_asap7_regfile_model`` behind one thin module per macro
name) drive X in all those cases, so that a wrapper relying on them fails its test. ``dnb_ram_1p``
needs no 1R1W macro and ``dnb_ram_1r1w`` no single-port macro: every 1R1W need of the block is met
by register-file tiles (deep arrays by more rows), so no 1R1W RAM is emulated on single-port SRAMs.

Tile choice
^^^^^^^^^^^

``dnb_asap7_ram_pkg`` holds the macro table and the elaboration-time functions ``best_sram`` and
``best_regfile``. For each macro of the kind the cost is ::

    tiles = ceil(WIDTH / macro width) * ceil(DEPTH / macro depth)
    cost  = tiles * (footprint + 500 um^2)

where the footprint is the macro outline from its LEF grown by the 2 µm placement halo on each side
(``MACRO_PLACE_HALO`` of the flow), and the 500 µm² per macro stands for the routing, pin access
and power connection each extra macro costs, so that a few large tiles win over many small ones of
similar area. The lowest cost wins; ties go to the earlier table entry. Results for the expected
users (checked by the macro-path tests where marked):

.. list-table::
   :header-rows: 1

   * - User (configuration)
     - Wrapper, words x bits
     - Tiles
   * - Retry buffer (Baseband-DFE)
     - 1P, 64 x 2048
     - 8 x ``fakeram7_64x256`` (1 row, 8 columns) [tested]
   * - Retry buffer (RF-control)
     - 1P, 16 x 512
     - 2 x ``fakeram7_64x256`` (16 of 64 words used) [tested]
   * - Write-data buffer
     - 1R1W, 128 x 1152
     - 18 x ``fakeregfile_128x64`` [tested]
   * - Ingress buffer bank
     - 1R1W, 64 x 1100
     - 18 x ``fakeregfile_64x64`` (52 bits padding) [tested]
   * - Read reorder buffer
     - 1R1W, 128 x 1030
     - 17 x ``fakeregfile_128x64`` (58 bits padding) [tested]
   * - Deskew FIFOs
     - 16 or 8 words of one lane
     - flops (far below 4,096 bits)

The other shapes of the tests: 1P 300 x 39 (3 rows of ``fakeram7_128x64``, last row partly used),
1P 50 x 100 (2 columns of ``fakeram7_128x64``), 1P 3000 x 39 (2 rows of ``fakeram7_2048x39``),
1R1W 300 x 100 (3 rows, 2 columns of ``fakeregfile_128x64``), 1R1W 100 x 50 and 241 x 17 (the
first size over the limit, 4,097 bits, 2 rows), and flop arrays including the 4,096-bit boundary.

Tiling
^^^^^^

``COLS`` macros side by side cover ``WIDTH``; the unused top bits of the last column are written as
zero and dropped on read. ``ROWS`` macros cover ``DEPTH``: the low address bits address the macro,
the high bits select the row, and only the selected row is enabled (``ce_in``, ``wen_in`` and
``ren_in`` per row). The row of a read is registered and selects the row outputs in the next cycle.
Generate loops over rows and columns instantiate ``dnb_asap7_sram_tile`` or
``dnb_asap7_regfile_tile``, each a generate-``case`` over the macro names. The register file's
two clocks are both ``clk`` and its bit write mask is all ones.

Single port, read hold: with ``RDATA_HOLD`` = 1 a ``WIDTH``-bit capture register takes the macro
output in the cycle after each read, and ``rdata`` is the macro output in that cycle and the
capture register afterwards.

1R1W, old data on a collision (``COLLISION_OLD_DATA`` = 1): every write first goes to a write
register (valid, address, data) and reaches the macros one cycle later, so the macros always hold
everything except the newest write. A read of the address in the write register (a write of the
previous cycle) does not access the macros; it takes the register's data through a registered
bypass into the output register. A read of the address written in the same cycle by the caller
sees the macros, which still hold the old word. The macros thus never see a read and a write of
one address on the same edge. The output register also serves as the capture register of
``RDATA_HOLD``. Cost per instance: ``2 * WIDTH`` + address + 2 flops with
``COLLISION_OLD_DATA`` = 1 (either value of ``RDATA_HOLD``), ``WIDTH`` + 1 with ``RDATA_HOLD``
alone, none with both off; ``dnb_ram_1p`` with ``RDATA_HOLD`` costs ``WIDTH`` + 1. For the
Baseband-DFE users that is about 2,300 flops per 1R1W instance with the defaults, so callers that
read only entries written at least a cycle earlier (FIFO-like buffers) should turn both off.

Power-up: the wrappers have no reset port. The read bookkeeping flops (fresh-read flag, read row,
write-register valid) start random; before the first read ``rdata`` is undefined anyway, and a
random write-register valid can only write a random word at the first edge, before any caller
write reaches the macros.

Layout flow: the macros are black boxes read from their Liberty files; the flow's settings list
the LEF and Liberty of each macro type the synthesized netlist uses (``ADDITIONAL_LEFS``,
``ADDITIONAL_LIBS``; Yosys ``stat`` on the netlist lists them). The RTL declares no stub modules
for the macros.

Gated flop storage
------------------

Every flop array of the common cells (``dnb_fifo_async``, ``dnb_fifo_sync``, the flop path of the
RAM wrappers up to 4,096 bits), the flit packer's unit buffer, message and output registers, and
the flit unpacker's flit, assembly and output-slot registers clock each entry (word, unit,
register row) through its own ``dnb_clk_gate``, whose enable is the entry's write enable of the
same cycle (for example ``wr_fire`` and a pointer compare). Synthesis merges gates with the same
enable (RF-control: 271 gates). The entry's flops take their data
input on every gated edge, so a stored bit is a flop and its share of the read multiplexer, with
no write-enable multiplexer in front of it (ASAP7 has no flop with an enable; each enabled bit
otherwise costs a 2:1 multiplexer and its share of the enable's buffer tree).

- Function is that of an enabled flop: the gate's latch takes the enable while ``clk`` is low, so
  the enable is timed like a D input to the rising edge (the integrated cell's setup and hold
  checks in the layout flow), and the gated edge is the same rising edge as that of the
  ungated flops of the clock, delayed by the gate. A read through the read multiplexer in the cycle
  of a write therefore sees the old word, as before.
- Simulation runs the gates (the behavioural model, or the cell model with ``DNB_ASAP7_CELLS``):
  each gated clock is an event of its own for the simulator, which costs run time in arrays of
  many words; the behavioural stand-in for a macro (a RAM wrapper over 4,096 bits without
  macros) is therefore one array with enables, since synthesis never builds it from flops.
- ``test_en`` is tied low: the block has no scan mode yet. A scan insertion would connect it.
- Hazard: the gated clock is a clock. Nothing but the entry's flops may use it, and its enable
  must come from logic of the same clock (it does: pointers, handshakes, write enables).

dnb_clk_gate
------------

``gclk`` follows ``clk`` while ``en || test_en`` was high just before the rising edge and stays
low otherwise, without glitches or shortened pulses. ``test_en`` forces the clock on for scan shift.

- Behavioural model (default): a latch transparent while ``clk`` is low holds ``en || test_en``,
  and ``gclk = clk && latch``. The enable may change anywhere during the high phase of the cycle
  before (it normally comes from a flop on ``clk``); changes while ``clk`` is high do not reach
  ``gclk``. This latch is the one intended latch of the design; the elaboration check
  (``scripts/elab.sh``) accepts latches from ``dnb_clk_gate.sv`` only.
- With ``DNB_ASAP7_CELLS`` defined: the cell ``ICGx1_ASAP7_75t_R`` of the platform (pins ``CLK``,
  ``ENA``, ``SE``, ``GCLK``; Liberty ``clock_gating_integrated_cell : latch_posedge_precontrol``),
  whose latch and clock-gating checks replace the model. The layout flow's settings define
  ``DNB_ASAP7_CELLS``; without it synthesis would build the model's latch and AND gate from
  ordinary cells, without clock-gating timing checks. ``SYNTHESIS`` alone does not select the cell
  so that a plain ``read_slang`` of the RTL (no standard-cell library loaded) still elaborates.
- ``dv/models/asap7/ICGx1_ASAP7_75t_R.v`` is a simulation model of the cell (same function as the
  behavioural model); the ``clk_gate_icg`` test runs the cell path with it.

Arbiters
--------

dnb_rr_arb
^^^^^^^^^^

Priority starts just after the last requester whose grant was used (``advance``) and wraps around.
State: one ``N``-bit mask register, the positions above the last winner. ``gnt`` is the lowest
request inside the mask if there is one, else the lowest request overall: two priority picks
(prefix-OR chains) and a 2:1 select. This equals a priority pick over the request vector rotated
to start after the last winner, without a barrel rotator. With ``advance`` and a grant the mask
becomes the positions above the winner; without ``advance`` the priority stays, so a grant that was
not used is offered again. A requester that keeps requesting waits for at most ``N`` - 1 used
grants of others. ``N`` from 1 to 16; the timing was reasoned for ``N`` up to 8, the project's use.

dnb_wrr_arb
^^^^^^^^^^^

A requester that wins starts a turn of ``max(weight[i], 1)`` uses; the weight is sampled when the
turn starts, and weight 0 counts as 1 so that no setting stalls the rotation. The holder keeps the
grant while it requests and uses remain (registered holder, one-hot, and remaining-uses counter);
otherwise an inner ``dnb_rr_arb``, whose priority moves only when a new turn starts, picks the next
requester after the holder. Work-conserving: when the holder stops requesting another requester
wins in the same cycle, and a lone requester wins again when its turn ends. ``weight`` is a packed
array, ``weight[i]`` the weight of requester ``i``. A requester that keeps requesting waits for at
most ``(N - 1) * (2**WEIGHT_W - 1)`` used grants of others. The grant path is the holder check
(AND and OR of ``N`` bits), the inner arbiter's grant and a 2:1 select; the weight select and the
decrement feed only the state registers.

dnb_credit_counter
------------------

Counter of the credits available in one pool. ``load`` sets the pool size and ``available`` to
``load_value`` and clears the error flag; it wins over a consume or release in the same cycle.
Otherwise both changes of the cycle are applied: ``available' = available - consume + (release_valid
? release_count : 0)``, with ``consume`` up to ``MAX_CONSUME`` (the caller checks ``available``
first). A result below 0 is an underflow, above the pool an overflow; either sets the sticky
``error`` flag in both modes. ``saturate`` = 1 (Raw format, where a corrupted credit return goes
unseen) clips the result to 0 or to the pool. ``saturate`` = 0 does not clip: there an underflow or
overflow is a design error, and the bound checker's assertions ``a_no_underflow`` and
``a_no_overflow`` fail. ``available`` and ``error`` are registers. One three-operand add of
``WIDTH`` + 2 bits, one compare with the pool and a 3:1 select.

Bound checkers
--------------

Each checker is a module ``dnb_<cell>_sva`` in ``dv/assertions/`` that ends with its ``bind``
statement, so compiling ``common_sva.f`` with the RTL attaches it to every instance. Properties use
``|->``, ``|=>``, ``$past``, ``$stable`` and ``disable iff`` on the cell's reset; the data-order
checks keep a shadow queue (or, across clocks, a ring indexed by the transfer counts of each side)
and use immediate assertions.

.. list-table::
   :header-rows: 1

   * - Checker
     - Checks
   * - ``dnb_fifo_sync_sva``
     - full blocks a write, ``wr_ready`` whenever not full, ``rd_valid`` exactly when not empty,
       ``count`` within 0..``DEPTH``, equal to the shadow queue's size and moving by exactly the
       transfers of the cycle, no write with ``DEPTH`` words stored, read side held until taken,
       write side held until accepted, data order
   * - ``dnb_fifo_async_sva``
     - gray pointers change by at most one bit per clock, no write with ``DEPTH`` words stored, no
       read with none stored, ``wr_ready`` only with a free entry and ``rd_valid`` only with a
       stored word, both sides held until the transfer, data order
   * - ``dnb_skid_buffer_sva``
     - output held until taken, input held until accepted, at most two words stored, ``in_ready``
       low only with two stored, ``out_valid`` exactly when a word is stored, data order
   * - ``dnb_cdc_handshake_sva``
     - both sides held until the transfer, source register stable while a word is in flight, one
       word in flight, every word delivered once, in order, with the accepted data
   * - ``dnb_cdc_pulse_sva``
     - a source pulse only when the previous one has been received; every destination pulse
       answers a source pulse
   * - ``dnb_rr_arb_sva``
     - grant one-hot or zero, only to a requester, non-zero whenever there is a request,
       ``advance`` only with a grant, a requester that keeps requesting waits for at most
       ``N`` - 1 used grants of others
   * - ``dnb_wrr_arb_sva``
     - as ``dnb_rr_arb_sva`` (the waiting bound being ``(N - 1) * (2**WEIGHT_W - 1)``), plus
       holder one-hot or zero, round-robin mask equal to the positions above the holder,
       remaining uses below the largest weight
   * - ``dnb_credit_counter_sva``
     - ``consume`` at most ``MAX_CONSUME``; in non-saturate mode no underflow and no overflow;
       ``available`` never above the pool; a clip sets ``error``; ``error`` sticky until ``load``;
       ``available`` and ``error`` equal to an integer model of the pool (no wrap below zero)

The synchronizers, the reset synchronizer, the clock gate and the RAM wrappers have no handshake,
FIFO, credit or one-hot select and no checker; their tests check them directly.

Unit tests
----------

One test per cell in ``dv/tests/common/<name>/`` (``test.cfg`` and the testbench: a harness module
per cell instance and a top module). Every test compares the cell with an independent model
written from this chapter, runs random traffic with random backpressure on fixed seeds from random
initial state with the bound checkers compiled in, prints ``TEST PASSED`` only after its coverage
conditions (below) are met, and fails with ``TEST FAILED: <reason>`` and ``$fatal`` on any
mismatch, on a missed coverage condition or on its watchdog.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus and checks
   * - ``fifo_sync``
     - DEPTH 5, 2 and 16; fill, drain, balanced and full-rate phases, two resets in traffic; queue
       model checked every cycle (``count``, flags, head data); full and empty reached; one word
       per cycle at full rate
   * - ``fifo_async``
     - DEPTH 4 (2.0 -> 7.3 ns), 8 (6.1 -> 1.9 ns, 3 stages), 16 (equal periods, offset), 8 with
       1,100 bits (2.0 -> 2.1 ns), 8 (equal periods, offset); two resets in traffic; data order,
       no overflow or underflow, flags never stuck longer than the synchronizer latency, full
       reached, drained at the end, one word per cycle at full rate between equal clocks
   * - ``skid_buffer``
     - WIDTH 1, 33, 128; two-entry queue model every cycle, skid register used, one word per
       cycle at full rate, resets in traffic
   * - ``cdc_sync``
     - three shapes and clocks; inputs changing off the clock edges; ``q`` against a shift
       register of sampled inputs, reset value, resets
   * - ``rst_sync``
     - STAGES 2 and 3, three clocks; random reset pulses down to a fraction of a period;
       asynchronous assertion within 1 ps, release exactly on the ``STAGES``-th edge
   * - ``cdc_pulse``
     - fast to slow, slow to fast, near-equal clocks; spacing down to the minimum; count, width and
       latency of every pulse, resets in traffic, all pulses received at the end
   * - ``cdc_handshake``
     - the same three clock pairs; data and order, one word in flight, both latency bounds, resets
       in traffic, nothing in flight at the end
   * - ``ram_1p`` and ``ram_1p_macro``
     - seven shapes (above) with and without ``RDATA_HOLD``; array model; read data in the cycle
       after each read and, with hold, on every later cycle until the next read; the implementation
       (flops or macros, macro type, columns, rows) checked against the table above
   * - ``ram_1r1w`` and ``ram_1r1w_macro``
     - seven shapes over all four combinations of ``RDATA_HOLD`` and ``COLLISION_OLD_DATA``; reads
       of the address written in the same cycle and in the previous cycle; old data on a collision;
       implementation checked as for ``ram_1p``
   * - ``clk_gate`` and ``clk_gate_icg``
     - enable from a flop, glitches in the high phase, changes in the low phase, ``test_en``; a
       gated edge exactly when the enable was on before the edge, ``gclk`` changing only with
       ``clk``, edge count; ``clk_gate_icg`` runs the ASAP7 cell path and checks that the cell
       drives ``gclk``
   * - ``rr_arb``
     - N 1, 3, 8; random and client-style requests, random ``advance``; grant against a reference
       round-robin arbiter every cycle; waiting bound ``N`` - 1, reached for N 3 and 8
   * - ``wrr_arb``
     - N 1, 4, 8; weights (including 0) changing during turns; grant against a reference weighted
       round-robin arbiter every cycle; waiting bound; turns of more than two uses happen
   * - ``credit_counter``
     - WIDTH 8 / MAX_CONSUME 2, 4 / 3, 12 / 1; non-saturate phases as a correct caller, saturate
       phases with violating steps, loads, resets; ``available`` and ``error`` against an integer
       model; both bounds reached, both clip directions exercised

What was run
^^^^^^^^^^^^

- Every test above with Verilator 5.052 (``--binary --timing --assert -x-assign unique
  -x-initial unique``, ``+verilator+rand+reset+2``, seeds 1 to 3, credit counter 1 to 5), with the
  bound checkers compiled in, through ``scripts/run_tests.py``: all seeds pass.
- Each test's ability to fail was checked by hand on copies of the RTL with one-line faults (for
  example a binary instead of a gray pointer, a write accepted while full, a missing collision
  bypass, a missing read hold, a wrong row enable, a latch transparent in the wrong phase, a
  synchronous instead of an asynchronous reset assertion, a wrong turn length, an ignored
  ``release_valid``): each made its test fail. Two faults changed nothing observable and are
  equivalent (the read row register of ``dnb_ram_1p_asap7`` also loading on writes; the macro read
  enable of ``dnb_ram_1r1w_asap7`` not gated by the bypass).
- Lint, each cell as top with default parameters: ``verilator --lint-only -Wall``, slang with the
  project's options (``lint/slang.f``, plus ``-Wno-unused-def`` because one cell as top leaves the
  other modules of the file list unused) and ``yosys read_slang; proc; check -assert``, all clean;
  the only latch is the clock gate's. ``make lint`` and ``make elab`` (target ``common``) pass for
  these files. The RAM macro path was linted the same way (``DNB_RAM_MACROS``
  with the macro models) for the shapes above and both values of each option, and elaborated by
  Yosys with the macro Liberty files, which confirmed the macro counts of the table. The clock
  gate's cell path elaborates with the ASAP7 sequential Liberty file.

- Formal proofs: ``make formal`` proves the arbiters, ``dnb_fifo_sync``, ``dnb_skid_buffer``,
  ``dnb_credit_counter`` and the gray pointers and flags of ``dnb_fifo_async`` (with two free
  clocks) with SymbiYosys; the properties and parameters are listed in chapter "Build and check
  flow", section "Formal proofs". Each property is also a concurrent SVA of the cell's checker
  above.

Not run: formal proofs of the other cells, synthesis with timing of the cells, layout, gate-level
simulation, and any metastability model.
