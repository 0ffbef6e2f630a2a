Parameters and configurations
==============================

Every build-time parameter of the block is a field of one record, ``dnb_pkg::cfg_t``, passed as the
parameter ``CFG`` to the top level and to every unit. Each unit derives its widths from it with the
functions of ``dnb_pkg`` (``rdi_bytes``, ``fdi_units``, ``data_units``, ``strb_units``,
``max_msg_units``, ``payload_units``). Two configurations ship, each a thin wrapper that only sets
``CFG``: ``dnb_d2d_bbdfe`` (Baseband-DFE, ``CFG_BASEBAND_DFE``) and ``dnb_d2d_rfctl`` (RF-control,
``CFG_RF_CONTROL``).

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - Baseband-DFE
     - RF-control
     - Legal values
   * - ``pkg_style``
     - package style (capability, informational)
     - advanced
     - standard
     - standard, advanced
   * - ``num_modules``
     - mainband modules
     - 2
     - 1
     - 1, 2, 4 (with ``rdi_bytes <= fdi_bytes``, see below)
   * - ``lanes``
     - data lanes per module
     - 64
     - 16
     - 16, 64
   * - ``spares``
     - spare lanes per module
     - 4
     - 2
     - 0..4
   * - ``word_w``
     - bits per lane per word strobe
     - 16
     - 16
     - 16 (32 is a next-release value)
   * - ``max_rate``
     - top of the rate ladder 2, 4, 8 GT/s
     - 8 GT/s
     - 4 GT/s
     - 2, 4, 8 GT/s
   * - ``fdi_bytes``
     - flit datapath width (bytes per FDI beat)
     - 256
     - 64
     - 64, 256
   * - ``formats``
     - supported flit formats
     - Raw, F68, F256
     - Raw, F68
     - any non-empty set; F256 needs fdi_bytes = 256
   * - ``axi_data_w``
     - AXI4 and AXI4-Stream data width (bits)
     - 1024
     - 256
     - 256, 512, 1024
   * - ``axi_addr_w``
     - AXI4 address width
     - 64
     - 64
     - 32..64
   * - ``axi_id_w``
     - AXI4 subordinate ID width
     - 8
     - 8
     - 1..8
   * - ``axi_user_w``
     - AXI4 user width, every channel
     - 16
     - 16
     - 1..16
   * - ``axis_id_w, axis_dest_w``
     - TID and TDEST widths
     - 8, 8
     - 8, 8
     - 1..8
   * - ``axis_user_w``
     - TUSER width
     - 32
     - 32
     - 1..32
   * - ``wr_tags, rd_tags``
     - outstanding writes and reads (tracker tags)
     - 64, 64
     - 8, 8
     - power of 2, 2..256
   * - ``retry_flits``
     - retry buffer depth (flits)
     - 64
     - 16
     - power of 2, 4..128
   * - ``deskew_depth``
     - receive deskew FIFO depth (words)
     - 16
     - 8
     - power of 2, 4..64
   * - ``sb_word_w``
     - sideband deserializer bits per sideband clock per module
     - 8
     - 8
     - 8
   * - ``seq_explicit_max``
     - F68: explicit sequence number at least every N sequenced flits
     - 8
     - 8
     - 1..16
   * - ``pool_wreq_hdr, pool_wreq_data``
     - receive pools: AW headers, W beats
     - 32, 128
     - 8, 32
     - 1..255
   * - ``pool_rreq_hdr``
     - receive pool: AR headers
     - 32
     - 8
     - 1..255
   * - ``pool_rsp_hdr, pool_rsp_data``
     - receive pools: B headers, R beats
     - 64, 96
     - 8, 32
     - 1..255
   * - ``pool_strm_data``
     - receive pool: stream beats
     - 96
     - 32
     - 1..255
   * - ``wdb_beats``
     - write-data buffer depth (beats)
     - 128
     - 64
     - >= 2
   * - ``rob_beats``
     - read reorder buffer depth (beats)
     - 128
     - 64
     - >= 2
   * - ``xing_depth``
     - depth of the bridges' aclk/lclk crossing queues (chapter "Clocks, resets and crossings", X1..X6)
     - 8
     - 4
     - power of 2, ``xing_min_depth`` (the 8-cycle round trip times the top beat rate, at least
       4) to 64

Derived values:

* RDI word: ``num_modules * lanes * word_w / 8`` bytes: 256 (Baseband-DFE), 32 (RF-control).
* Data units per beat ``D = axi_data_w / 64``: 16 and 4; strobe units ``S = ceil(axi_data_w / 512)``:
  2 and 1; longest message ``1 + D + 2S`` units: 21 and 7.
* Bandwidth at the top rate: Baseband-DFE 2 x 64 lanes x 8 GT/s = 1,024 Gb/s = 128 GB/s per
  direction, one 256-byte RDI word per 500 MHz cycle; RF-control 16 lanes x 4 GT/s = 8 GB/s, one
  32-byte RDI word every second cycle.

Legal combinations of modules, lanes and flit datapath
-------------------------------------------------------

Every field of the table may take any of its legal values, with two rules that join fields:
F256 needs ``fdi_bytes = 256`` (rule 7), and the lane bytes of one RDI word must fit in one FDI
beat, ``rdi_bytes <= fdi_bytes`` (rule 26). The second rule follows from the adapter (chapter
"Die-to-die adapter", TG5 and RW1): it sends each FDI beat, a whole flit or a Raw beat, as
``fdi_bytes / rdi_bytes`` whole RDI words, and never packs two beats into one word; the FDI moves
one beat per cycle, so a wider RDI word could not be filled at the top rate either. Spare lanes
(0..4) and the rate ladder are free: with no spares a failed lane cannot be repaired and training
degrades the link to half width instead (chapter "Link training state machine", repair verdicts).

.. list-table:: RDI word bytes per strobe (``num_modules * lanes * 2``) and legal flit datapaths
   :header-rows: 1

   * - Modules x data lanes
     - RDI word
     - ``fdi_bytes = 64``
     - ``fdi_bytes = 256``
   * - 1 x 16
     - 32 bytes
     - legal (RF-control)
     - legal
   * - 2 x 16
     - 64 bytes
     - legal
     - legal
   * - 4 x 16
     - 128 bytes
     - refused (rule 26)
     - legal
   * - 1 x 64
     - 128 bytes
     - refused (rule 26)
     - legal
   * - 2 x 64
     - 256 bytes
     - refused (rule 26)
     - legal (Baseband-DFE)
   * - 4 x 64
     - 512 bytes
     - refused (rule 26)
     - refused (rule 26)

Four modules of 16 lanes at 8 GT/s, for instance, carry 4 x 16 lanes x 16 bits = 128 bytes per
strobe: a 256-byte FDI beat (one F256 flit) takes two RDI words. Narrower active widths (training)
divide the strobe further inside the logical PHY (its width gearbox, at most 8 strobes per RDI
word; chapter "Logical PHY").

Elaboration checks
------------------

``dnb_pkg::cfg_error(CFG)`` returns 0 for a legal record and otherwise the number of a failing rule
(the highest, when several fail; the order of the table above, 24: the RDI word must be a whole
number of 8-byte units, 25: the crossing queue depth, 26: ``rdi_bytes <= fdi_bytes``), and
``dnb_pkg::cfg_error_text`` the rule in words. The top level stops elaboration with ``$error`` when
``cfg_error`` is not 0, naming the rule number and its text (for instance ``dnb_d2d_top: illegal
configuration record, cfg_error rule 26: the lane bytes of one RDI word (rdi_bytes) exceed the flit
datapath (fdi_bytes)``); each unit also stops on it and checks the fields it depends on.

Test configurations
-------------------

Three configurations that no shipped wrapper uses are defined in the testbench
(``dv/tb/dnb_tb_cfgs_pkg.sv``, not shipped; chosen by a define), so that every module count, both
lane widths and zero spares are linted, elaborated and run between two dies:

.. list-table::
   :header-rows: 1

   * - Name (define)
     - Modules, lanes
     - Package, top rate
     - Flit datapath, formats
     - AXI data
     - Deskew FIFO
   * - ``m4x16`` (``DNB_TB_M4X16``)
     - 4 x (16 + 2 spares)
     - standard, 8 GT/s
     - 256 B; Raw, F68, F256 (RDI word 128 B)
     - 1024 bits
     - 16 words
   * - ``m1x64`` (``DNB_TB_M1X64``)
     - 1 x (64 + 4 spares)
     - advanced, 8 GT/s
     - 256 B; Raw, F68, F256 (RDI word 128 B)
     - 512 bits
     - 16 words
   * - ``m2x16`` (``DNB_TB_M2X16``)
     - 2 x 16, no spares
     - standard, 8 GT/s
     - 64 B; Raw, F68 (RDI word 64 B)
     - 256 bits
     - 16 words

Each has a lint and elaboration target of the design alone (``lint/targets.txt``: ``m4x16``,
``m1x64``, ``m2x16``, wrapper ``dnb_tb_cfg_dut`` with the shipped wrappers' ports) and of the
two-die testbench (``tb_m4x16``, ...; file lists ``dv/tb/tb_m4x16.f``, ...), and top-level tests
(``dv/tests/top/*_m4x16``, ``*_m1x64``, ``*_m2x16``). A fourth record, four 64-lane modules on a
256-byte datapath (``DNB_TB_M4X64``), is the negative target ``refused_m4x64``: ``make lint``
passes it only when slang stops on it with the rule-26 message above.

Mixed pairs
-----------

Two dies of different configurations train to the lower rate, the lower module count and lane
width, and the best common flit format (F256, then F68, then Raw), from the capability exchange in
training (chapter "Link training state machine"). AXI and stream traffic of a pair whose
``axi_data_w`` differ (a ratio of 2 or 4, either way) passes through the data-width converters of
the wider die (chapter "Protocol layer", section "Data-width conversion"); the link then carries
beats of the narrower width. A pair whose widths cannot be converted (none of the shipped widths)
trains, keeps the sideband and remote register access, reports the mismatch in a status register
and an interrupt, and answers every AXI request with SLVERR. Every configuration keeps
``pool_rsp_hdr`` at most ``wr_tags`` and at most ``rd_tags``: a wider partner limits the tags it
sends to this pool size (same section, DW15).
