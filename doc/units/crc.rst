CRC unit
========

The CRC unit (``rtl/crc/``) computes and checks the flit CRCs of the chapter "Flit and message
formats": CRC-32C (polynomial ``0x1EDC6F41``) over bytes 0..251 of an F256 flit and CRC-16-CCITT
(``0x1021``) over bytes 0..65 of an F68 flit, both non-reflected, initial value all ones, no final
XOR, bytes in order 0, 1, 2, ... and each byte most significant bit first. It takes one flit per
cycle in a two-stage pipeline. The retry engine instantiates the generator on its transmit side and
the checker on its receive side; the receive F68 gearbox has its own checker, because it needs the
result to find the flit boundaries (chapter on the adapter's gearboxes), and the retry engine's
checker then computes only the CRC-32C (below).

Files: ``rtl/crc/*.sv`` and the file list ``rtl/crc/crc.f`` (after ``rtl/pkg/pkg.f``).

.. list-table:: Modules
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``dnb_crc_pkg``
     - package: group size, covered lengths, check-byte positions, and the elaboration-time
       functions ``data_mask``, ``init_term``, ``pipe_bytes``, ``num_groups``
   * - ``dnb_crc_xor_groups``
     - combinational: for each 16-byte group and each check bit, ``^(flit & MASK)``
   * - ``dnb_crc_stage1``
     - pipeline stage 1 shared by both: partial registers, flit, format and tag registers, and the
       combination of the registered partials (feeds stage 2)
   * - ``dnb_crc_gen``
     - generator: stage 1, then the CRC of the flit's format registered with the flit (stage 2)
   * - ``dnb_crc_chk``
     - checker: stage 1, then the comparison with the check bytes the flit carries, registered as
       ``out_ok`` with the flit (stage 2)

Ports
-----

Both modules take ``CFG`` (``dnb_pkg::cfg_t``) and ``TAG_W`` (width of a user tag that travels with
the flit, at least 1).

.. list-table:: ``dnb_crc_gen``
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, synchronous active-low reset (valid bits only)
   * - ``flush``
     - in
     - empties both stages (wins over ``advance``); the retry engine drops its transmit pipeline
       with it when the link stops
   * - ``advance``
     - in
     - every stage moves one step; low: every output holds (the consumer stalls)
   * - ``in_valid``, ``in_fmt``, ``in_flit[2047:0]``, ``in_tag``
     - in
     - flit to protect; its check bytes are ignored
   * - ``out_valid``, ``out_fmt``, ``out_flit[2047:0]``, ``out_tag``
     - out
     - the flit two advancing cycles later
   * - ``out_crc[31:0]``
     - out
     - its CRC: F256 all 32 bits, F68 in bits 15:0, Raw 0. The caller places it: F256
       ``crc[31:24]`` in byte 252 .. ``crc[7:0]`` in byte 255, F68 ``crc[15:8]`` in byte 66 and
       ``crc[7:0]`` in byte 67

``dnb_crc_chk`` has the same ports without ``flush`` and ``advance`` (it never stalls) and with
``out_ok`` in place of ``out_crc``: 1 when the recomputed CRC equals the received check bytes of the
flit's format, and always 1 for Raw flits. Its parameter ``CHECK_FORMATS`` (and that of
``dnb_crc_stage1``; default: every format of ``CFG``) selects the formats whose CRC it computes;
flits of another format of ``CFG`` pass through the same pipeline with ``out_ok`` = 1, their
check having been made upstream, and the caller carries that result in the tag. The retry
engine's receiver uses ``CHECK_FORMATS`` = the configuration's formats without F68: an F68 flit
is checked once, in the receive gearbox, and its result (``rx_flit_crc_bad``) travels in the
checker's tag. This removes one CRC-16 tree and its partial registers (five groups of 16 bits)
per die; the flit pipeline width (``pipe_bytes``) is unchanged, so the receive latency is too.

Ports beyond the fixed list of the unit interface: ``flush`` and ``advance`` on the generator (the
transmit pipeline stalls with the gearbox and is dropped at a link stop), ``out_fmt`` on both, and
``in_fec`` on both (``out_fec`` on the generator): the F256 layout with FEC (next section).

F256 with FEC
-------------

With ``in_fec`` (chapter "Flit and message formats", section "F256 with FEC") the CRC covers bytes
0..243 and sits in bytes 244..247 (the generator's caller places it there, the checker reads it
there). The pipeline keeps its F256 XOR trees over bytes 0..251 and reads bytes 244..251 as zero
(an AND in front of the last group). The CRC over bytes 0..243 then follows from the CRC over the
252 bytes with eight zero bytes at the end: those zero bytes only step the register 64 times with
zero input, a linear map ``L`` that is invertible (the polynomial has its constant term), so
``CRC_244 = L^-1 (CRC_252)``. ``dnb_crc_pkg::fec_unshift_row`` computes the rows of the constant 32
x 32 matrix ``L^-1`` at elaboration (``unstep32`` takes one zero step back: bit 0 of the register
tells whether the polynomial was added). Stage 2 applies it after the XOR of the partials when the
flit's ``fec`` bit (registered in stage 1) is set: one more XOR level of up to 32 inputs (5
levels of 2-input XOR), so stage 2 is about 9 levels in the generator and 14 in the checker. No
second set of XOR trees or partial registers is needed. The top-level FEC tests check every
transmitted CRC against a bit-serial CRC over bytes 0..243 (``dnb_adapter_fec_sva``); the unit
test ``crc_random`` runs with ``in_fec`` 0 only.

Only the low ``pipe_bytes(CFG)`` bytes of the flit are registered: the widest of F256 (256 bytes),
F68 (68 bytes) and the Raw beat (``fdi_bytes``) among the configuration's formats, so 256 bytes in
Baseband-DFE and 68 bytes in RF-control. The remaining bits of ``out_flit`` are constant zero.

XOR matrix
----------

Each CRC is linear in the message bits and the initial value: check bit *i* is the XOR of a fixed
set of flit bits and of one constant bit. ``dnb_crc_pkg::data_mask(width, poly, cover_bytes, i)``
computes that set at elaboration. A single one at message bit *m*, with a zero register, leaves
``POLY`` in the register after that bit, and is then shifted through the remaining message bits
with zero input; walking the message from its last bit backwards therefore gives every bit's
column with one register step per bit (2,016 steps for F256), rather than one full CRC per bit.
Message bit *m* is flit bit ``8*(m/8) + 7 - m%8`` (byte 0 first, most significant bit first).
``init_term`` shifts the initial value through all covered bits with zero input; it is the
constant that stage 2 adds.

``dnb_crc_xor_groups`` writes each partial as ``^(flit[group] & MASK[i][group])`` with the mask a
localparam, one per check bit. Simulators evaluate this quickly and synthesis reduces it to the XOR
tree of the set bits; the constant AND costs nothing. The mask functions are evaluated once per
check bit and instance; Verilator elaborates the Baseband-DFE engine (two F256 and two F68 trees)
in about 2 seconds.

Pipeline, latency and timing
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Stage
     - Logic before the register
     - Registers
   * - 1
     - per 16-byte group and check bit: AND with the constant mask and a 128-input XOR tree
       (7 levels of 2-input XOR); F256: 16 groups of 32 bits, F68: 5 groups of 16 bits
     - partials (512 + 80 bits in Baseband-DFE), flit, format, tag, valid
   * - 2
     - XOR of the 16 (or 5) partials and the constant (4 levels), format select; checker: 32-bit
       equality with the received check bytes (about 5 more levels)
     - CRC (generator) or ok bit (checker), flit, format, tag, valid

Latency is two cycles from ``in_valid`` (with ``advance``) to ``out_valid``. Each stage is a
shallow XOR tree: about 7 and 4 to 9 gate levels, well within the 2 ns cycle at the ASAP7 slow
corner, leaving the rest of stage 1 to the caller's input multiplexers (the retry engine builds
the header and selects the payload in front of it). Only the partials of the flit's own format are
loaded, so the other format's registers do not toggle. The ``advance`` enable of the generator
fans out to about 2,600 flops per stage in Baseband-DFE; its driver (the gearbox's ready) should
come from a register.

Error detection
---------------

The chapter "Flit and message formats" states the detection properties at the covered lengths:
CRC-16-CCITT detects every odd-weight error and every 2-bit error (Hamming distance 4 at the F68
length) and every burst of up to 16 bits; CRC-32C detects every burst of up to 32 bits and, by the
reference the chapter cites, every error of up to 5 bits at the F256 length. The checker flags a
flit whose CRC fails; the decision to nak it is the retry engine's.

Verification
------------

The unit test ``dv/tests/crc/`` (test plan, "CRC unit") checks the generator and the checker
against a bit-serial implementation of the specification's definition written for the test, on
random and directed flits with single-bit, double-bit and burst errors. The unit is linted and
elaborated as part of both shipped configurations (``make lint``, ``make elab``).
