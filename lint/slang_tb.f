// Options of slang for the two-die testbench targets (tb_bbdfe, tb_rfctl): those of lint/slang.f,
// with every warning an error, and the waivers below, each with its reason.
-f lint/slang.f
// The agents, the environment and the testbench interfaces are a library for every top-level test
// of the test plan: the read, stream and link-loss paths (add_read_listener, randomize_read,
// put, link_lost, wait_cycles, ...) are there for the tests that use them, and not every test
// registered today calls every method.
-Wno-unused-class-method
-Wno-unused-subroutine
-Wno-unused-constructor
// The test base classes keep results and handles for the tests derived from them (the lane skew
// injected, the cycle of the interrupt's rise, the scoreboard handle), and the reference model's
// records keep what was observed of each write (AW seen, issued ID, B time) for the messages of a
// failing check; not every such property is read by the tests registered today.
-Wno-unused-but-set-property
// dnb_tests_pkg imports every environment package so that a test class file, included there,
// needs no imports of its own.
-Wno-unused-wildcard-import
// Constants the testbench takes from the specification as a set (register offsets and fields,
// driver status codes, encodings) are declared whole in the test bases and the software host,
// and not every registered test reads every one; the RAM test harnesses take the expected macro
// tiling (EXPECT_MACRO_ID, EXPECT_COLS, EXPECT_ROWS) from their bench in every build and read it
// only in the macro build (DNB_RAM_MACROS defined: dv/tests/common/ram_1p_macro, ram_1r1w_macro).
-Wno-unused-parameter
// Casts to a width parameter (AXI_ID_W'(t.id), AXI_ADDR_W'(page + offset), ...) are no-ops in the
// configurations where the two widths agree and needed in those where they do not; the testbench
// is compiled for both shipped configurations and the mixed pair, so a cast that slang finds
// useless in one of them stays.
-Wno-useless-cast
// Constructor and setup arguments are named like the property they set (this.name = name), the
// usual idiom of SystemVerilog classes; slang reports each such argument as shadowing the
// property.
-Wno-shadow-value
// The testbench file lists also name the C sources of the register driver and its DPI binding,
// which Verilator compiles into the simulation; slang reads SystemVerilog only.
--exclude-ext c
