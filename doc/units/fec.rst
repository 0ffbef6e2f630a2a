FEC unit
========

The FEC unit (``rtl/fec/``) encodes and decodes the forward error correction code of the F256
flit, chapter "Flit and message formats", section "F256 with FEC": four interleaved RS(64,62)
codewords over GF(2^8), two parity bytes each in bytes 248..255, one symbol error corrected per
codeword. Both modules take one 256-byte flit per cycle with a valid bit; the encoder stalls with
an ``advance`` input, the decoder has no backpressure. The adapter (``dnb_adapter``) instantiates
both in the configurations with F256 (chapter "Die-to-die adapter", section "FEC"): the encoder
after the retry engine's CRC generator, the decoder before its CRC checker; ``rtl/fec/fec.f`` is in
the Baseband-DFE file list ``rtl/dnb_d2d_bbdfe.f`` and not in RF-control's, which does not build
them.

Files: ``rtl/fec/dnb_fec_pkg.sv`` (constants, GF(2^8) arithmetic and the mask functions, all
evaluated at elaboration), ``dnb_fec_enc.sv``, ``dnb_fec_dec.sv`` and the file list
``rtl/fec/fec.f``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Port
     - Meaning
   * - both
     - ``clk``, ``rst_n``
     - lclk and its synchronous reset (clears the valid bits only; the data registers load only
       with a valid flit and are never reset)
   * - encoder
     - ``advance``, ``flush``
     - ``advance`` low holds both stages (the transmit gearbox's backpressure); ``flush`` drops the
       flits of both stages and wins over ``advance`` (the link stops; the retry engine replays)
   * - both
     - ``in_valid``, ``in_flit[2047:0]``
     - one flit; the encoder ignores bytes 248..255
   * - both
     - ``out_valid``, ``out_flit[2047:0]``
     - encoder: the flit with its parity; decoder: the corrected flit (parity bytes as received)
   * - decoder
     - ``out_corrected[3:0]``
     - codeword *k* had one symbol corrected
   * - decoder
     - ``out_uncorr_cw[3:0]``, ``out_uncorrectable``
     - codeword *k* (any codeword) has an error the code cannot correct; those bytes pass unchanged
       and the adapter is to treat the flit as a CRC error
   * - decoder
     - ``out_corr_count[2:0]``
     - symbols corrected in the flit, 0..4 (for an error counter)

XOR matrices
------------

Parity and syndromes are linear in the flit bits. ``dnb_fec_pkg::check_mask(syndrome, i)`` returns
the set of flit bits that check bit *i* depends on: bit ``16k + t`` is bit *t* of codeword *k*'s
parity symbol 63 (or syndrome ``S0``), bit ``16k + 8 + t`` bit *t* of its symbol 62 (or ``S1``).
The columns come from GF(2^8) products with constant operands computed in the function
(``gf_mul``, ``gf_pow_alpha``, ``gf_inv``): with ``w = alpha^(63-n)`` the weight of symbol *n*,
a data bit ``a = 2^j`` of it contributes ``a + a*w`` times ``(alpha + 1)^-1`` to symbol 62 and
that plus ``a`` to symbol 63; to the syndromes it contributes ``a`` to ``S0`` and ``a*w`` to
``S1``. Each codeword has 16 bytes in every 64-byte quarter of the flit, so a partial reduction
over one quarter has at most 128 inputs (7 XOR2 levels, the same depth as the CRC unit's stage 1);
the four partials are combined in the next stage (2 levels).

Encoder pipeline
----------------

Two stages, latency two advancing cycles (both stages move together when ``advance`` is high):

1. E1: the 64 parity bits as partials over the four quarters (256 registers) and bytes 0..247 of
   the flit.
2. E2: the partials combined; the parity bytes placed by the interleave map (codeword 3 in bytes
   248, 249; codeword 0 in 250, 251; 1 in 252, 253; 2 in 254, 255) and the flit registered.

Decoder pipeline
----------------

Five stages, latency five cycles:

1. D1: syndrome partials over the quarters (64 check bits, 256 registers); the flit.
2. D2: ``S0`` and ``S1`` of each codeword (XOR of four partials).
3. D3: ``log S0`` and ``log S1`` from a 256-entry constant table (``dnb_fec_pkg::gf_log_table``,
   computed at elaboration: no generated file), the two nonzero flags and ``S0`` as the error
   value. The table is an 8-input function per output bit.
4. D4: position ``p = log S1 - log S0`` in 9 bits, plus 255 when negative (one 9-bit subtract and
   one add with a select: no modulo); decision ``fix = S0 != 0 and S1 != 0 and p < 64``,
   ``bad = (S0 != 0 or S1 != 0) and not fix``; symbol index ``63 - p`` (6 bits).
5. D5: every byte compares its constant symbol index with its codeword's error index (6-bit
   compare) and XORs in the error value on a hit; the flags, their OR and the count of corrected
   codewords (a 4-input population count) are registered with the flit.

The flit is carried through all five stages (five 2,048-bit registers with enables); this is
the dominant area. Worst logic per stage: D1 a 128-input XOR tree, D3 a 256-entry table, D4 a
9-bit subtract followed by a 9-bit add and compare.

Area and timing
---------------

Synthesis of each unit alone at ASAP7's slow corner at 500 MHz (syn/config_fec.mk, the command
in syn/README.rst, section "FEC units"): decoder 49,085 cells, 7,817 um2, 10,745 flip-flops; encoder
20,533 cells, 3,475 um2, 4,290 flip-flops; worst setup slack +1,171 ps and +1,161 ps, both on an
input port path into the first stage's XOR trees.

Verification
------------

``dv/tests/fec/fec_random`` (seeds 1, 2, 3): both units against ``dnb_fec_ref_pkg``, a model
written from the specification (symbols gathered by the inverse byte formula, parity by division
by ``g(x)``, syndromes by Horner's rule, decoding by trying every position), with a cycle model of
both pipelines checking every output cycle: every single-symbol error at each of the 256 symbol
positions corrected back to the codeword; random flits (clean, one error in each codeword,
double errors in one codeword, up to three errors in each codeword, random bytes); double errors
never taken for clean and miscorrected at the specified rate (62/255, checked within 0.18..0.31);
one flit per cycle through both units back to back, random gaps, a reset under traffic.
A phase of the unit test stalls the encoder at random (``advance`` low 40 % of the cycles) and
flushes it (1 % of the cycles) against the cycle model. In the adapter the top-level FEC tests
(``dv/tests/top/fec_*``) run both units, and the wire checker
``dv/assertions/dnb_adapter_fec_sva.sv`` (counts in ``dnb_adapter_fec_sva_pkg``) compares
every transmitted flit's parity and CRC with the reference model. ``dnb_fec_ref_pkg`` is in
``dv/model``. The bound checkers
``dv/assertions/dnb_fec_enc_sva.sv`` and ``dnb_fec_dec_sva.sv`` (list
``dv/assertions/fec_sva.f``) check the latencies (the encoder's in advancing cycles, with flush,
and that its output holds while stalled), that no codeword is both corrected and flagged, the flit
flag and the count.
