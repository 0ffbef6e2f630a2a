Flit and message formats
========================

This chapter fixes the bit layouts that pass between the two dies and between the protocol layer
and the adapter. The SystemVerilog package ``dnb_pkg`` (``rtl/pkg/dnb_pkg.sv``) holds the same
layouts as packed structs and enumerations; the two must agree.

Conventions
-----------

* Byte *k* of a flit, an FDI beat or an RDI word is bits ``[8k+7:8k]`` of its vector (byte 0 is
  the least significant byte). Bit 0 of a multi-byte field is bit 0 of its lowest byte.
* A *unit* is 8 bytes (64 bits). Unit *u* of a payload is payload bytes ``8u .. 8u+7``; unit bit
  ``[7:0]`` is the first of those bytes.
* Sequence numbers are 8 bits and count modulo 256.

Flit formats
------------

.. list-table::
   :header-rows: 1

   * - Format
     - Size
     - Header
     - Payload
     - CRC
     - Retry
   * - F256
     - 256 bytes
     - bytes 0..3
     - bytes 4..251, 31 units
     - CRC-32 in bytes 252..255
     - yes
   * - F68
     - 68 bytes
     - bytes 0..1
     - bytes 2..65, 8 units
     - CRC-16 in bytes 66..67
     - yes
   * - Raw
     - one FDI beat
     - none
     - the whole beat: 32 units (256-byte FDI) or 8 units (64-byte FDI)
     - none
     - no

F256 header (32 bits, bytes 0..3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Values
   * - 1:0
     - flit type
     - 0 payload, 1 NOP, 2 PDS, 3 reserved (a received reserved type is a flit error)
   * - 3:2
     - protocol ID
     - 0 the Danube AXI4/AXI4-Stream mapping; 1..3 unsupported (flit dropped after the retry
       check, counted)
   * - 4
     - stack ID
     - the receiver accepts only its configured local stack ID (register, reset 0); others are
       dropped after the retry check and counted
   * - 5
     - reserved
     - sent 0, ignored
   * - 7:6
     - ack command
     - 0 none, 1 ack, 2 nak, 3 reserved (treated as none, counted as a protocol error)
   * - 15:8
     - sequence number
     - this flit's sequence number (payload flits); in NOP flits the transmitter's next sequence
       number (the number its next new payload flit takes, chapter "Die-to-die adapter", TF5);
       0 in PDS flits
   * - 23:16
     - ack sequence number
     - the sequence number acked (cumulative: every flit up to and including it) or naked (the
       last good sequence number; the sender replays from the next one)
   * - 31:24
     - reserved
     - sent 0, ignored

F68 header (16 bits, bytes 0..1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits 5:0 are as in F256. Bits 7:6 are the *field command* and bits 15:8 the *shared field*:

.. list-table::
   :header-rows: 1

   * - Command (7:6)
     - Shared field (15:8)
     - Sequence number of this flit
   * - 0 SEQ
     - this flit's explicit sequence number
     - the field
   * - 1 ACK
     - acked sequence number
     - implicit: previous sequenced flit's number + 1
   * - 2 NAK
     - naked sequence number
     - implicit: previous sequenced flit's number + 1
   * - 3 reserved
     - ignored
     - flit error

F68 cannot carry a sequence number and an ack at once. The transmitter sends an explicit sequence
number (command SEQ) in at least every ``seq_explicit_max``-th sequenced flit (configuration, 8 in
both shipped configurations), in the first flit after link up and after every retrain, and in the
first flit of every replay; otherwise it sends a pending ack or nak in the field. The receiver keeps
the number of the last sequenced flit it accepted and derives implicit numbers from it. A NOP flit
is never sequenced; it may carry an ack or nak, or, with command SEQ, the transmitter's next
sequence number (sent in answer to a nak with nothing to replay, chapter "Die-to-die adapter", TF5
and TR5); that number is not a flit's number and does not enter the implicit numbering. A PDS flit
is never sequenced and carries no ack.

Flit types
~~~~~~~~~~

* **Payload**: sequenced, stored in the retry buffer, delivered to the receive FDI when good and in
  order.
* **NOP**: sent by the adapter when a nak is pending, when a nak found nothing to replay, or when
  an ack is pending for ``ack_interval`` cycles, and there is no payload flit to carry it. It
  carries the transmitter's next sequence number (F256 sequence field; F68 command SEQ). Payload
  all zero, not sequenced, not stored, not delivered.
* **PDS** (F68 only): pause of the data stream, see "68-byte gearbox". Payload all zero, not
  sequenced, not stored, not delivered.

CRC
~~~

.. list-table::
   :header-rows: 1

   * - Format
     - Polynomial (normal form)
     - Covered bytes
     - Initial value
     - Stored
   * - F256
     - CRC-32C, ``0x1EDC6F41`` (x^32 + x^28 + x^27 + x^26 + x^25 + x^23 + x^22 + x^20 + x^19 +
       x^18 + x^14 + x^13 + x^11 + x^10 + x^9 + x^8 + x^6 + 1)
     - 0..251 (2,016 bits)
     - ``0xFFFFFFFF``
     - crc[31:24] in byte 252 ... crc[7:0] in byte 255
   * - F68
     - CRC-16-CCITT, ``0x1021`` (x^16 + x^12 + x^5 + 1)
     - 0..65 (528 bits)
     - ``0xFFFF``
     - crc[15:8] in byte 66, crc[7:0] in byte 67

Both CRCs are computed non-reflected: bytes in order 0, 1, 2, ..., each byte most significant bit
first, the register shifted left, no final XOR. The bit-serial definition (used by the reference
implementation in the tests) is, for each message bit *b* in that order::

    feedback = crc[W-1] ^ b
    crc      = (crc << 1) ^ (feedback ? POLY : 0)

Error-detection properties at the covered length:

* CRC-16-CCITT is (x + 1) times a primitive polynomial of degree 15, so it detects every error of
  odd weight and every 2-bit error in codewords up to 32,767 bits: Hamming distance 4 at 544 bits
  (528 covered plus 16 check bits). It also detects every burst of 16 bits or fewer.
* CRC-32C was chosen for its Hamming distance at lengths of a few thousand bits: P. Koopman,
  "32-Bit Cyclic Redundancy Codes for Internet Applications" (DSN 2002), reports for it a Hamming
  distance of 6 over data words of several thousand bits, longer than the 2,016 covered bits of an
  F256 flit, which would make every error of up to 5 bits detectable; as a cyclic code of degree 32
  it detects every burst of 32 bits or fewer. This project did not recompute the distance; the CRC
  unit test samples random 1- to 5-bit errors and bursts and checks that each is detected.

Raw format
~~~~~~~~~~

Raw carries the FDI beat unchanged in one RDI word (256-byte FDI on a 256-byte RDI) or over as many
RDI words as it takes (64-byte FDI on a 32-byte RDI: two words, low half first). No header, CRC,
retry, NOP or PDS exists. Credit counters saturate and flag an error instead of asserting, because a
corrupted credit return is not detected.

68-byte gearbox
~~~~~~~~~~~~~~~

F68 flits are 68 bytes and RDI words 256 bytes (Baseband-DFE) or 32 bytes (RF-control), so flits
do not line up with words. The adapter places F68 flits back to back on the byte stream of RDI
words. The stream restarts at byte 0 of a word at every entry to ACTIVE; when the flit stream
pauses, or before a replay, the transmitter sends a PDS flit and zero bytes up to the next multiple
of the *granule* ``G`` (the larger of the two dies' RDI widths, from the parameter exchange), and
the next flit starts there. After any F68 flit error the receiver resynchronises at multiples of
``G``. The exact rules (TG1 to TG4) are in the chapter "Die-to-die adapter", section "68-byte
gearbox".

On the 256-byte FDI an F68 flit's payload occupies units 0..7 of one FDI beat; the F68 link then
runs at most one flit per cycle, about a quarter of the lane bandwidth (a compatibility mode).

F256 with FEC
-------------

At 16 GT/s and above the F256 flit carries a forward error correction (FEC) code inside its 256
bytes; below 16 GT/s it is selectable by register. Both dies agree on it in the adapter's
parameter exchange (chapter "Die-to-die adapter", PX5). The code covers header, payload and CRC; the
receiver corrects before the CRC check, and a flit the FEC flags uncorrectable is treated as a
CRC error (nak and replay). The flit datapath stays one 256-byte flit per cycle. This section
fixes the layout and the code; the encoder and decoder units are in the chapter "FEC unit", their
place in the adapter in the chapter "Die-to-die adapter" (section "FEC"), the agreement of both
dies in its parameter exchange (PX5) and the register in the chapter "Register map" (FEC region).
The 16 GT/s rate (32-bit lane words) is not built yet: FEC is selectable by register
(``FEC_CTRL.FEC_REQ``) at every F256 rate built, and PX5 states the rule for 16 GT/s.

Layout
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0..3
     - header, as in F256
   * - 4..243
     - payload, 30 units (unit 30 of the FDI beat is zero, like unit 31)
   * - 244..247
     - CRC-32C over bytes 0..243 (1,952 bits), stored as in F256: crc[31:24] in byte 244
   * - 248..255
     - FEC parity, two bytes per codeword (table below)

Code
~~~~

Four interleaved codewords ``k = 0..3``, each a Reed-Solomon code RS(64,62) over GF(2^8),
shortened from RS(255,253): 62 data symbols and 2 parity symbols, minimum distance 3.

* Field: GF(2^8) with the primitive polynomial ``x^8 + x^4 + x^3 + x^2 + 1`` (``0x11D``); a
  symbol is one flit byte, bit *i* of the byte the coefficient of ``x^i``; ``alpha = 0x02``.
* Generator: ``g(x) = (x + 1)(x + alpha) = x^2 + 0x03 x + 0x02`` (roots ``alpha^0``,
  ``alpha^1``).
* Symbol ``n = 0..63`` of codeword ``k`` is the coefficient of ``x^(63-n)``: symbol 0 first
  (highest degree), symbols 62 and 63 are the parity (``x^1`` and ``x^0``). Encoding is
  systematic: the parity is the remainder of ``m(x) x^2`` divided by ``g(x)``, so that
  ``c(1) = c(alpha) = 0``.
* Interleave map: flit byte ``b`` belongs to codeword ``k = (b[7:6] + b[2:1]) mod 4`` as symbol
  ``n = 2 * (b div 8) + b[0]``. Conversely symbol ``n`` of codeword ``k`` is byte
  ``b = 8 * (n div 2) + 2 * ((k - n div 16) mod 4) + n mod 2``. Every aligned 8-byte group holds
  two consecutive symbols of each codeword; the last group (bytes 248..255) holds the parity:

.. list-table:: Parity bytes
   :header-rows: 1

   * - Codeword
     - Symbol 62 (``x^1``)
     - Symbol 63 (``x^0``)
   * - 0
     - byte 250
     - byte 251
   * - 1
     - byte 252
     - byte 253
   * - 2
     - byte 254
     - byte 255
   * - 3
     - byte 248
     - byte 249

Decoding (receiver): syndromes ``S0 = c(1)`` (XOR of the 64 symbols) and
``S1 = c(alpha) = sum of c_n alpha^(63-n)`` per codeword.

* ``S0 = S1 = 0``: no error.
* ``S0 != 0``, ``S1 != 0`` and ``p = log(S1) - log(S0) mod 255`` below 64: one symbol error at
  symbol ``n = 63 - p`` with value ``S0``; the decoder adds ``S0`` to that byte (corrected).
* Anything else (one syndrome zero, or ``p`` of 64..254, a position outside the shortened code):
  uncorrectable; the flit is passed unchanged and flagged.

Properties
~~~~~~~~~~

* **Corrected:** any error pattern confined to one symbol (byte) in each codeword: up to four
  erroneous bytes per flit, one per codeword, of any value.
* **Double symbol errors in one codeword** are never taken for "no error" (distance 3). For a
  fixed pair of positions the map from the two error values to ``(S0, S1)`` is one-to-one, so
  with random nonzero values the syndrome is uniform over the 255 * 255 pairs with both errors
  nonzero. Of these, ``62 * 255`` are the syndrome of a single error at one of the 62 other
  positions of the shortened code: the decoder then miscorrects, leaving three wrong symbols.
  The miscorrection probability is ``62 / 255 = 24.3 %``; the other 75.7 % are flagged
  uncorrectable. A miscorrected flit goes to the CRC-32C check with three wrong symbols in that
  codeword (those in the parity bytes 248..255 do not reach the CRC), which the CRC misses with a
  probability of about ``2^-32``; an undetected flit therefore needs a double symbol error in a
  codeword, a miscorrection and a CRC miss. The unit test checks the miscorrection rate.
* **Lane failures.** Flits are aligned to RDI words and the striping of the chapter "Logical PHY"
  puts flit byte ``b`` on logical lane ``b mod T``, ``T = M * L`` the active data lanes of the
  link, for 16-bit and 32-bit lane words alike (the word width only sets how many strobes a
  flit takes). A lane carries ``256 / T`` bytes of a flit: ``b0 + T * j``. For ``T = 64`` these
  are four bytes with ``b[7:6] = 0, 1, 2, 3`` and the same ``b[2:1]``, hence four different
  codewords; for ``T = 128`` two bytes with ``b[7:6]`` two apart, two different codewords. So
  with 64 or 128 active data lanes (Baseband-DFE full and half width, one 64-lane module with
  32-bit words at 16 GT/s, four 16-lane modules) a whole failed lane is one symbol per codeword
  and is corrected. With 32 or 16 active lanes (RF-control, quarter width) a lane carries 8 or 16
  bytes of a flit, two or four per codeword: a lane failure is not correctable there and is
  flagged or passed to the CRC as above (lane repair handles it). A failing module of 64 lanes
  is never correctable.
* **Random bit errors:** one bit error per codeword is always corrected; at a raw bit error rate
  ``p`` a codeword (512 bits) holds two or more erroneous bytes with probability of about
  ``(64 * 8 p)^2 / 2``, about ``1.3e-7`` at ``p = 1e-6``.

Cost
~~~~

The FEC flit carries 30 payload units instead of 31 (240 of 256 bytes, 93.75 % instead of
96.9 %): one unit in 31, 3.2 % of the payload bandwidth. The throughput arithmetic of the chapter
"Latency and throughput budget" places the Baseband-DFE traffic mix behind the 85 % figure in 29.1
of 31 payload units per cycle; the same mix takes 29.1 of 30 units with FEC on, so the 85 % of raw
lane bandwidth still fits on paper, with 0.9 units of margin per flit instead of 1.9 (a W or
stream beat straddling flits has less slack). The FEC performance tests measure it (chapter
"Latency and throughput budget"). The encoder adds two ``lclk`` cycles to the transmit latency and
the decoder five to the receive latency (chapter "FEC unit").

FDI and RDI
-----------

The flit-aware interface (FDI, ``dnb_fdi_if``) carries one flit payload per beat between the
protocol layer and the adapter: unit *u* in bits ``[64u+63:64u]``. F256 uses units 0..30 (unit 31
is zero), F68 units 0..7, Raw the whole beat. The transmit side has a valid/ready handshake
(``lp_valid``, ``pl_trdy``); the adapter drops ``pl_trdy`` while the retry buffer is full, during a
replay, during retrain and outside ACTIVE. The receive side (``pl_valid``) has no backpressure: one
cycle per good, in-order payload flit. The protocol and stack IDs travel beside the data.

The raw interface (RDI, ``dnb_rdi_if``) carries RDI words of ``num_modules * lanes * word_w / 8``
bytes (256 in Baseband-DFE, 32 in RF-control) between the adapter and the logical PHY, with a
valid/ready handshake on transmit (``pl_trdy`` follows the word strobe and the width gearbox) and
valid only on receive, plus a per-word framing-error flag. It also carries the state handshake:
the adapter's request (``lp_state_req``: ACTIVE, RETRAIN, L1, L2, LINKERROR), the PHY's state
(``pl_state_sts``), the stall handshake (``pl_stall_req`` from the PHY before it leaves ACTIVE,
``lp_stall_ack`` from the adapter once it has stopped at a flit boundary and its gearbox is flushed)
and the negotiated rate, width and module mask.

Message unit stream
-------------------

The payload of every format is a stream of units. Messages are a header unit (two for AW and AR)
followed by data units, and straddle flit boundaries freely: a message may start in one flit and end
in a later one. A message's length in units is a function of its header unit and the configuration
only (``dnb_pkg::msg_units``), so the receiver finds the next header without any other framing.

Header unit, bits [3:0], message type:

.. list-table::
   :header-rows: 1

   * - Type
     - Name
     - Class
     - Credit pool
     - Units
   * - 0
     - PAD
     - (none)
     - (none)
     - the rest of the flit; only where no message is in progress
   * - 1
     - AW
     - request
     - WREQ_HDR
     - 2
   * - 2
     - AR
     - request
     - RREQ_HDR
     - 2
   * - 3
     - W beat
     - request
     - WREQ_DATA
     - 1 + D, plus S when the strobe is not all ones
   * - 4
     - R beat
     - response
     - RSP_DATA
     - 1 + D
   * - 5
     - B
     - response
     - RSP_HDR
     - 1
   * - 6
     - stream beat
     - stream
     - STRM_DATA
     - 1 + D, plus S when TKEEP is not all ones, plus S when TSTRB is not all ones
   * - 7
     - credit return
     - credit
     - never credited
     - 1
   * - 8..15
     - reserved
     - 
     - 
     - a protocol error: counted, the rest of the flit discarded

D = ``axi_data_w / 64`` data units (16 at 1024 bits, 4 at 256 bits); S = ``ceil(axi_data_w / 512)``
strobe units (2 at 1024 bits, 1 at 256 bits), 64 strobe bits per unit, bit 0 of the strobe (byte 0)
in unit bit 0, unused bits zero. Data unit *i* of a beat (i = 0 .. D-1) is AXI data bits
``[64i+63:64i]``. The units of a message are, in order: header unit(s), data units, keep units
(stream only), strobe units.

AW and AR (2 units)
~~~~~~~~~~~~~~~~~~~

Unit 0:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - type (1 AW, 2 AR)
   * - 7:4
     - reserved, 0
   * - 15:8
     - tag (the requester's tracker tag; the partner's manager port uses it as AXI ID)
   * - 23:16
     - AxLEN
   * - 26:24
     - AxSIZE
   * - 28:27
     - AxBURST
   * - 29
     - AxLOCK
   * - 33:30
     - AxCACHE
   * - 36:34
     - AxPROT
   * - 40:37
     - AxQOS
   * - 44:41
     - AxREGION
   * - 60:45
     - AxUSER (low ``axi_user_w`` bits; the rest 0)
   * - 63:61
     - reserved, 0

Unit 1: AxADDR in bits ``[axi_addr_w-1:0]``, the rest 0.

W beat
~~~~~~

Header unit: [3:0] type 3; [4] WLAST; [5] strobe units present (WSTRB not all ones); [7:6] reserved;
[15:8] tag of the write this beat belongs to; [31:16] WUSER; [63:32] reserved. W beats of a write
follow its AW on the link in order, and writes' beats are in AW order, but other messages may come
between them.

R beat and B
~~~~~~~~~~~~

Header unit: [3:0] type (4 R, 5 B); [4] RLAST (R) or 0 (B); [6:5] RRESP or BRESP; [7] reserved;
[15:8] tag of the request answered; [31:16] RUSER or BUSER; [63:32] reserved. An R beat is followed
by its D data units.

Stream beat
~~~~~~~~~~~

Header unit: [3:0] type 6; [4] TLAST; [5] keep units present (TKEEP not all ones); [6] strobe units
present (TSTRB not all ones); [7] reserved; [15:8] TID; [23:16] TDEST; [55:24] TUSER; [63:56]
reserved. Then D data units, the keep units if present, the strobe units if present.

Credit return
~~~~~~~~~~~~~

Header unit: [3:0] type 7; [7:4] reserved; then one 8-bit count of returned credits per pool:
[15:8] WREQ_HDR, [23:16] WREQ_DATA, [31:24] RREQ_HDR, [39:32] RSP_HDR, [47:40] RSP_DATA,
[55:48] STRM_DATA; [63:56] reserved.

Pad
~~~

A PAD unit is all zero. It may stand only where a message header would start; the receiver then
skips to the next flit. The rest of that flit must be zero.

Packing rules
-------------

The flit packer enforces these rules and the flit unpacker relies on them:

1. At most 4 message headers start in any flit (PAD does not count).
2. At most 2 messages of one class end in any flit (so the unpacker delivers at most two messages per
   class per cycle, into the two banks of the ingress buffers).
3. At most 1 credit-return message per flit.
4. The packer takes at most two new messages per cycle, at most one per class.
5. A flit is sent partly filled (the rest PAD) only when no message waits for the packer and the
   partial-flit timeout (register, in cycles; 0 = send at once) has expired, or when rule 1, 2 or 3
   would otherwise be broken. While messages wait, every flit is full.
6. Raw format packs by the same rules; its payload is the whole FDI beat.

Classes and credit pools
------------------------

Classes (packer inputs, arbiter order): request (AW, W, AR), response (B, R), stream, credit
return. Receive queues and their credit pools (six pools): WREQ (AW headers, W beats), RREQ (AR),
RSP (B headers, R beats), STRM (stream beats). A message consumes exactly one credit of one pool;
credit returns are never credited. Pool sizes are configuration fields (``pool_*``) advertised in the
parameter exchange; see the chapter "Protocol layer" for sizes, returns and invariants.
