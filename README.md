# Danube-D2D die-to-die link controller

Danube-D2D is a die-to-die link controller IP for 2D and 2.5D chiplet packages, written in
SystemVerilog: AXI4 and AXI4-Stream ports over a flit-based die-to-die adapter (CRC, go-back-N
replay, credits) and a logical PHY with sideband-driven training, lane repair and width degrade.
It links only to another copy of itself and claims no conformance to any open standard.

```
 aclk |                        lclk                                                 | AFE
 AXI sub  -> TX bridge ==CDC==> credit check -> packer --FDI--> adapter TX --RDI--> PHY TX -> lanes
 AXIS in  ->  (tracker, write-data buffer)     (arbiter)       (CRC, retry)        (stripe, scramble)
 AXI mgr  <- RX bridge <==CDC== ingress buffers <- unpacker <--FDI-- adapter RX <--RDI-- PHY RX <- lanes
 AXIS out <-  (reorder, SLVERR)                                (CRC check, ack/nak) (deskew, unmap)
                        adapter LSM <-> LTSM <-> sideband controller ==CDC==> sbclk packet engine
                  registers, interrupts, error log (lclk) <==CDC== APB4 (pclk)
```


## Status

Every unit of the architecture is in RTL and wired into `dnb_d2d_top`; both shipped
configurations lint and elaborate clean, and every feature below runs between two dies at the top
level, through the front-end and channel models, with the end-to-end scoreboard fed by the
reference model and the bound checkers on. A Baseband-DFE die and an RF-control die carry AXI4
and AXI4-Stream traffic through the data-width converters (its throughput target is missed:
known issues). Three test configurations of the parameter range (four 16-lane modules, one
64-lane module, two 16-lane modules without spares) are linted, elaborated and run at the top
level. CI (`make ci`) runs lint, test, elab, coverage, the formal proofs and the planted faults
(mutants); the layout target has laid out two units so far (known issues). This is not a
release: release 1.0 waits for the layout of every RF-control unit, the gate-level checks and
the known-failing tests below. Two next-release units, the F256 forward error correction codec
and the receiver margin engine, are built and tested on their own benches and not yet wired
into the block.

## Features

Each item names the tests (`dv/tests/top/` unless a path is given) that show it working.

- **AXI4 both ways.** Subordinate (outbound) and manager (inbound) ports with the full signal set;
  IDs remapped to link tags (64 write and 64 read tags in Baseband-DFE, 8 + 8 in RF-control);
  INCR, WRAP and FIXED bursts, narrow and partial-strobe beats, RRESP and BRESP per beat passed
  through, RUSER; responses per original ID in order; reads of different IDs interleave on
  R per burst, never per beat; the first beat of a read at the head of its ID bypasses the
  reorder buffer; ARREADY depends on no AR input (`wr_random_both`, `rd_random_both`,
  `mixed_both` and their `_rfctl` twins). Requests that break an AXI rule (reserved burst, WRAP
  length or alignment, FIXED or WRAP over 16 beats, beat size above the bus, INCR across 4 KB)
  are answered SLVERR locally and never forwarded; a WLAST that disagrees with AWLEN is framed by
  the count; both are counted and captured (`axi_rule_rfctl`).
- **AXI4-Stream** from `s_axis` to the partner's `m_axis` by TDEST with TID, TUSER, TLAST and
  sparse TKEEP/TSTRB, `m_axis` backpressure held back by the stream credits (`strm_tdest`,
  `strm_tdest_rfctl`, `perf_stream`).
- **Link loss.** Every outstanding read and write answered SLVERR once, in per-ID order (a failed
  read returns ARLEN+1 beats), partly sent writes completed on the partner with zero-strobe
  beats, old-epoch responses dropped, tags reused after link-up, with 64 writes or 64 reads
  outstanding in each direction (`linkdrop_wr`, `linkdrop_rd`, `_rfctl` twins); a retrain and a
  reset of one die's aclk domain under traffic (`retrain_traffic`, `aclk_reset_traffic`).
- **Mixed pairs and data-width conversion.** A Baseband-DFE die against an RF-control die trains
  to 4 GT/s, the 64-lane module at quarter width against 16 lanes, and the best common format
  (`train_mixed`, `train_mixed_repair`, `train_mixed_degrade`), and carries AXI4 and AXI4-Stream
  traffic both ways through data-width converters on the wider die (chapter "Protocol layer",
  section "Data-width conversion"): the link carries beats of the narrower width; requests wider
  than the partner's beat are split into pieces (INCR stays one burst, WRAP one burst or two INCR,
  FIXED one INCR per beat), one B per original request with the worst response and the R beats
  packed back into the original beats; the partner's narrow requests issued as narrow transfers
  on the wide `m_axi`; the stream split going out and packed per TID and TDEST coming in; at
  ratio 1 every converter is bypassed with no added cycle (`wconv_wr_rd`, `wconv_stream`,
  `wconv_linkdrop`, `mixed_width`, `pm_mixed`; unit benches `dv/tests/wconv/*`). A pair whose
  widths cannot be converted still trains and answers SLVERR (`ERR_WIDTH_MISMATCH`); the shipped
  widths (256, 512, 1024) always convert.
- **Credits** per class with separate request and response pools; return on count threshold and
  timer; the round trip per pool printed by the TX bridge checker in every top-level test.
- **Flit packer** with weighted round-robin arbitration of request, response, stream and
  credit-return classes (the credit-return weight included; a due credit return waits at most
  16 cycles that take a message, rule P2a of chapter "Protocol layer", asserted in the packer
  checker), messages straddling flits, partial-flit timeout (24 bits), no partly filled flit
  while a message that fits waits (`dv/tests/packer/*`, `pack_arb_weights` against the shares
  computed from the programmed weights).
- **Formats.** F256 with CRC-32C, F68 with CRC-16 checked once per flit, Raw with CRC and retry
  bypassed; F256 falling back to F68 when the partner lacks F256; the F68 gearbox over the
  256-byte Baseband-DFE word with the pause-of-data-stream and idle flits (`f68_wr_rfctl`,
  `f68_wr_bbdfe`, `raw_wr_rfctl`, `dv/tests/retry/f68_tx_bbdfe`, `f68_tx_zero_word`); a pause
  of the F68 stream inside a block of a wider partner's RDI word closes it with a PDS flit and
  zero fill at once, so no zero word splits a flit (`f68_zero_word`, a mixed pair with traffic).
- **Replay.** Retry buffer with coalesced acks, nak, go-back-N replay, replay timer, lost final
  ack sent again, escalation to retrain and to LINKERROR with SLVERR for every outstanding
  request, no replay counted toward escalation after a return to ACTIVE until the partner's
  first good flit (retrains across a sideband delayed 550 cycles each way:
  `train_sb_delay_retrain_rfctl`, `train_sb_delay_retrain_bbdfe`); random and directed
  corruptions (the flit carrying an ack or a nak, a nak during a replay, the first replayed
  flit), with the CRC error, nak and replay counters checked against the corruptions the channel
  model reports (`err_*`, `dv/tests/retry/f256_lossy`); flits with an unsupported protocol or
  stack ID dropped and counted (`err_id_drop_f68`). Every NOP carries the transmitter's next
  sequence number and a nak with nothing to replay is answered with such a NOP at once, so a
  receiver that naked a corrupted NOP or last payload flit on an idle link leaves NAK_SENT within
  one nak round trip and a PM entry then completes (`err_nop_idle_f68`, `err_nop_idle_f256`).
- **Logical PHY:** striping across modules, valid framing, per-lane scrambling, PRBS and training
  patterns from one LFSR bank, one lane-select module for transmit and receive, deskew FIFOs and
  multi-module alignment, lane reversal mirror, pattern compare with per-lane error counters
  (`dv/tests/phy/*`).
- **Training.** Sideband-driven training from reset to ACTIVE with the capability exchange and the
  rate ladder; lane repair of stuck and noisy data lanes in either module, as many failures as
  spares, half-width degrade and then a rate step, clock, track and valid lane repair; reversed
  wiring and crossed lanes, a lane failing right after reversal detect; speed change waiting on a
  slow PLL relock, a relock that never comes (TRAINERROR), speed degrade; RETRAIN with
  MBTRAIN.REPAIR onto a spare from ACTIVE with nothing lost; sideband messages ahead of the
  partner's state held, those of an earlier attempt discarded; equalization presets per module;
  a die reset seen by its partner through a reset notice on the sideband and taken as link down
  within a bound of 300 link-clock cycles, with SLVERR for every outstanding request and
  training again (`CNT_PARTNER_RESET`; `die_reset`, `die_reset_bbdfe`) (`bringup_*`, `train_*`,
  `dv/tests/ltsm/*`).
- **Power management.** L1 and L2 entered and left from either die, with traffic before and
  after; entry waits until the retry buffer is empty and every flit acknowledged; wake by traffic
  from either side, also by a credit return held back by the drain; traffic offered at the FDI
  before a die's part of the PM handshake is complete aborts the entry (`LM_PM_NAK`, both dies
  back in ACTIVE.RUN, `CNT_PM_ABORT`), after it the normal wake applies; a PM request lost on the
  sideband ends in `ERR_PM_TIMEOUT` and the entry is asked again; a lost final `LM_PM_ACK` is
  sent again on the resend timer (`CNT_PM_RESEND`) and the entry completes, only repeated loss
  up to `TMR_LSM_TIMEOUT` ending in LINKERROR; front-end power controls (`pm_l1`, `pm_l2`,
  `pm_unacked`, `pm_late_rsp`, `pm_timeout`, `pm_abort`, `pm_lost_ack`, `pm_lost_ack_bbdfe`).
- **Registers** over APB4: capabilities, control, status, per-lane and per-flit counters,
  first-error capture with a sticky further-errors count, interrupts on `irq`, near-end loopback,
  remote register access over the sideband mailbox with error response, timeout and a timeout of
  0 that never expires (`regs_top`, `regs_loopback`, `rra_mailbox`, `dv/tests/regs/*`). The C driver in `sw/` runs in
  these tests through DPI-C (`regs_sw` and the others of `dv/tests/top/regs_*`).
- **Parameter range.** Besides the two shipped configurations, test configurations of four
  16-lane modules (standard package, 8 GT/s, 256-byte flits), one 64-lane module and two 16-lane
  modules without spares train, carry AXI traffic both ways, repair a lane (or degrade to half
  width without spares) and retrain; four modules with a different skew per module, module-level
  reversal and repairs in every module at once (`bringup_m4x16`, `mixed_both_m4x16`,
  `train_retrain_lane_m4x16`, `train_repair_m4x16`, `train_skew_m4x16`, `train_reversal_m4x16`,
  the `_m1x64` and `_m2x16` tests). A configuration whose lanes would carry more bytes per RDI
  word than the flit datapath holds is refused at elaboration with a message (`make lint`,
  check `refused_m4x64`).
- **Not yet wired into the block (next release):** the F256 forward error correction code (four
  interleaved RS(64,62) codewords over GF(2^8), chapter "Flit and message formats") with its
  encoder and decoder at one 256-byte flit per cycle (`rtl/fec/`, `dv/tests/fec/fec_random`
  against an independent model of the code); the receiver margin engine with its results RAM
  (`rtl/phy_rx/dnb_phy_rx_margin.sv`, chapter "Logical PHY", `dv/tests/phy/margin_sweep*`
  against a per-lane eye model). Neither is in the shipped file lists.
- **Checkers** bound in every top-level test: AXI and FDI protocol, TX and RX bridge, packer,
  unpacker, retry engine, adapter (no flit lost, duplicated or reordered across a replay, retry
  buffer never overwritten, PM entry only with the buffer empty), PM, logical PHY (lane map a
  permutation, no unused lane driven), LTSM (legal states and transitions), sideband and register
  block; covergroups of credit levels, bursts, responses, keep patterns, reorder depth, flit
  formats, replay causes, LTSM states and transitions, repair outcomes, PM states, mailbox
  outcomes and interrupt causes, and cover properties, read from the coverage data of every seed
  by `make coverage` (`dv/coverage/exclusions.txt` holds every exclusion with its reason).

## Configurations

| | Baseband-DFE (`dnb_d2d_bbdfe`) | RF-control (`dnb_d2d_rfctl`) |
|---|---|---|
| Modules, lanes | 2 x (64 + 4 spares) | 1 x (16 + 2 spares) |
| Rate ladder | 2, 4, 8 GT/s | 2, 4 GT/s |
| Flit datapath, formats | 256 B; Raw, F68, F256 | 64 B; Raw, F68 |
| AXI4 / AXI4-Stream data | 1024 bits | 256 bits |
| Outstanding, retry buffer | 64 + 64; 64 flits | 8 + 8; 16 flits |
| Receive pools (W / R / stream beats) | 128 / 96 / 96 | 32 / 32 / 32 |
| Deskew FIFO | 16 words | 8 words |
| Bridge crossing queues (aclk/lclk) | 8 entries | 4 entries |

File lists: `rtl/dnb_d2d_bbdfe.f`, `rtl/dnb_d2d_rfctl.f` (read from the repository root). See
`doc/integration.rst`. The test configurations of the parameter range are defined in
`dv/tb/dnb_tb_cfgs_pkg.sv` (not shipped; chapter "Parameters" says which combinations are legal).

## Repository

- `rtl/`: one folder per unit, `rtl/pkg/` (shared packages and interfaces), `rtl/common/`
  (common cells and their ASAP7 mapping), `rtl/top/` (top level and configuration wrappers).
- `dv/`: `agents/`, `model/` (reference model), `scoreboard/`, `env/`, `tb/` (two-die
  testbench), `models/` (front-end and channel models), `assertions/` (bound checkers),
  `coverage/`, `sw/` (DPI-C host of the C driver), `tests/` (unit and top-level tests).
- `doc/`: specification, unit microarchitecture chapters, integration, test plan, build flow
  (reStructuredText).
- `lint/` (waivers, each with its reason), `scripts/`, `sw/`, `syn/`.

## Test

```
make ci
```

`make ci` is the CI command (`.ci/run` runs it, `scripts/ci.sh`): `make lint`, `make test
COVERAGE=1 SEEDS=ci`, `make elab`, `make coverage SEEDS=ci`, `make formal` and `make mutants`, one
after the other, each run even when an earlier one failed; it prints each target's verdict, wall
and CPU time and closes with `ci: N passed, N failed` over the six targets. `make test` prints one
line per test and seed and closes with `N passed, N failed`; the throughput and latency tests
print their figures against the targets. It runs the CI seed tier (each test's `CI_SEEDS`, else
its first seed; unit benches and the tests that measure a target keep all their seeds); `make
test SEEDS=all` runs every seed (chapter "Build and check flow", "Seed tiers", says what CI
skips). The suite is built once, instrumented, and `make coverage` reads that data: line and
branch coverage of `rtl/` (90 % each), a per-unit table, and every cover point hit, excluded
with a reason (`dv/coverage/exclusions.txt`) or listed as a known gap
(`dv/coverage/known_gaps.txt`). `make formal` runs the SymbiYosys proofs of `dv/formal/` (prove
mode; an undecided proof fails); `make mutants` plants each of the 30 deliberate test bugs of
`dv/mutants/mutants.tsv` in a copy of the tree and fails unless its test catches it. A test
listed in `dv/tests/known_failing.txt` that fails to build fails the run. Outside the CI
command: `make test SEEDS=all`, `make synth`, `make pnr` and `make gates` (chapter "Build and
check flow", `syn/README.rst`). Tools: Verilator 5.052,
slang, Verible, Yosys with read_slang, SymbiYosys, Icarus Verilog and the ASAP7 platform of the
OpenROAD flow scripts (`$FLOW_HOME`); see `doc/flow.rst`. `.ci/run` runs the command above.

## Measured results

Each figure names the command that measured it, on this repository at the state it describes
(Verilator 5.052, fixed seeds). `make test` runs every test below; a single test runs with
`make test TESTS=<name>`.

| What | Figure | Command |
|---|---|---|
| Bring-up, two Baseband-DFE dies, lane skew up to 159 UI, test-length timers | 6,713 to 6,717 link-clock cycles from `LINK_EN` to link up, full width, 8 GT/s, F256 | `make test TESTS=bringup_bbdfe` |
| Bring-up, two RF-control dies | 6,460 to 6,464 link-clock cycles | `make test TESTS=bringup_rfctl` |
| 4 KB writes both ways, W beats per cycle of the sending die's aclk (target 0.9, enforced) | A to B 0.958, B to A 0.994 (seeds 1, 2) | `make test TESTS=wr_4k_throughput` |
| 4 KB writes and saturated stream both ways, payload of raw lane bandwidth (target 85 %, enforced) | 89.6 to 89.7 % per direction; W 0.934 to 0.936, stream 0.856 to 0.857 beats per cycle (seeds 1, 2) | `make test TESTS=perf_stream` |
| Stream beat `s_axis` to `m_axis`, idle link, 6-cycle channel (target 32, enforced) | 25.06 to 25.54 link-clock cycles | `make test TESTS=perf_stream` |
| Stream beat FDI to FDI, idle link, 6-cycle channel (target 14, enforced) | 14 cycles, idle and under load | `make test TESTS=perf_stream` |
| Credit round trip per pool, 6-cycle channel (budget 47) | 42.7 to 44.8 cycles mean (WREQ_DATA, RSP_HDR, STRM_DATA); 63.6 to 65.1 with the bring-up lane skew | `make test TESTS=perf_stream`, `TESTS=wr_4k_throughput` |
| Throughput cost of one corrupted flit in 10,000, 4 KB writes both ways (target 3 %, enforced) | 0.32 to 0.34 % per direction scaled from 31 to 38 corruptions at one in 400 strobes (about 32 link-clock cycles lost per corruption, error bound 0.04 to 0.05 %); a direct run at one in 10,000: 0.09 to 0.54 % from 1 to 3 corruptions (seeds 1, 2) | `make test TESTS=err_cost_f256` |
| Retrain that repairs one lane, RETRAIN to ACTIVE (target 4,000 cycles, enforced) | Baseband-DFE 3,026 cycles; RF-control 3,143; four 16-lane modules 3,667; one 64-lane module 2,735 to 2,736 | `make test TESTS=train_retrain_repair`, `TESTS=train_retrain_lane` |
| Nak decision to first replayed flit | 5 cycles without stalls (budget 2) | `make test TESTS=f256_lossy` |
| NAK_SENT ended on an idle link after a corrupted NOP or last payload flit (bound 96 cycles, enforced) | RF-control, F68: 62 to 64 cycles; Baseband-DFE, F256: 52 to 53 cycles | `make test TESTS="err_nop_idle_f68 err_nop_idle_f256" SEEDS=all` |
| Partner reset to LINK_DOWN on the other die (bound 300 link-clock cycles from the release of the reset, enforced) | RF-control 158 to 163 cycles; Baseband-DFE 163 (was about 6,000) | `make test TESTS="die_reset die_reset_bbdfe" SEEDS=all` |
| 4 KB writes both ways on the Baseband-DFE and RF-control pair, data bytes per link-clock cycle (target within 5 % of an RF-control pair, enforced) | 5.78 (A to B) and 6.08 (B to A) against 8.46, the RF-control pair moving 8.87: **missed** (known issues) | `make test TESTS="wconv_perf wconv_perf_rfctl"` |
| Sideband message, one way, near-end loopback (100 MHz sbclk, 500 MHz lclk) | header only 88 to 93 link-clock cycles, with data 128 to 133 (seeds 1 to 3, both dies; on the tree before this README's changes) | `make test TESTS=regs_loopback` |
| Lint, both configurations, the test configurations and the testbench | Verilator `-Wall`, slang and Verible pass, 55 checks, including the refusal of a configuration whose RDI word exceeds the flit datapath | `make lint` |
| Elaboration, both configurations and the three test configurations, flattened and with the hierarchy kept | no latch outside the clock-gate wrapper, no combinational loop, undriven or multiply driven net | `make elab` |
| Formal proofs of the common cells and the retry pointer logic | 14 proofs in prove mode (k-induction or PDR), all PASS | `make formal` |
| Planted faults (deliberate test bugs, `dv/mutants/mutants.tsv`) | 30 of 30 killed, none survived or waived; 962 s wall, 4,003 s CPU on 8 jobs (the CI run below) | `make mutants` |
| Coverage of the RTL and the test plan's cover points (target 90 % lines, 90 % branches, every bin) | 95.1 % lines, 93.0 % branches over `rtl/` (228 data files, the CI seed tier of both configurations, the mixed pair and the test configurations); per unit `lsm` 72.7 % / 71.6 % and `pkg` 80.6 % / 87.5 % below 90, every other unit above; every cover-point bin hit, excluded with its reason or one of 33 listed gaps (known issues) | `make test COVERAGE=1 SEEDS=ci`, `make coverage SEEDS=ci` (in `make ci`) |
| Synthesis of RF-control, ASAP7, before placement | 304,988 cells, 57,348 um2, 53,566 flip-flops, 271 clock gates, 45 RAM macros; worst setup slack at the slow corner +503.0 ps at 500 MHz; no latch but the clock gates' (commit d53eaca; goal under 200,000 cells: **missed**) | `make synth CONFIG=rfctl` |
| Layout of RF-control, unit by unit, WC and BC | `ltsm`: 8,550 cells, 42.8 % utilization, setup +350.3 ps (WC) and +783.5 ps (BC), hold +74.8 and +37.5 ps, no DRC violation, no unrouted net (commit e0870a3); `phy_tx`: 7,608 cells, 41.6 %, setup +823.8 ps (WC) and +1,016.2 ps (BC), hold +86.6 and +44.4 ps, no DRC violation, no unrouted net (commit e2fb24d); the other eight units not laid out yet | `make pnr CONFIG=rfctl` |
| F256 FEC codec units alone (not in the block), slow corner | encoder 20,533 cells, +1,161 ps; decoder 49,085 cells, +1,171 ps | `syn/README.rst`, section "FEC units" |
| Synthesis of Baseband-DFE unit by unit, slow corner, lclk and aclk 500 MHz | see the table below | `make synth CONFIG=bbdfe` |
| CI run, fresh clone, empty HOME (aim 30 min on 8 cores; limit 100 min on 2 cores) | `.ci/run` on 8 cores, machine otherwise idle: 53 min 43 s wall, 330 CPU-minutes; lint 86 s (59 checks pass), test 1,804 s wall and 14,273 s CPU (45 builds 6,114 s, 232 seeds 8,157 s; 228 passed, 0 failed, 4 known-fail), elab 187 s (pass), coverage 21 s (**failed** in that run: two exclusions had moved off their lines and the failed seeds of known-failing tests wrote no data; both fixed after it, and the report on that run's data then passes), formal 155 s (14 proofs pass), mutants 963 s (pass). Both aims **missed**: 8 cores 54 min against 30; 2 cores not run with `taskset`, about 165 min by the CPU time, over the 100-minute limit and CI's 120-minute stop (known issues) | `.ci/run` (`make ci`) |

Baseband-DFE synthesis, unit by unit (`make synth CONFIG=bbdfe`, ASAP7 RVT, slow corner, before
placement; worst setup slack against 2,000 ps for lclk and aclk and 10,000 ps for pclk and sbclk):

| Unit | Cells | Area (um2) | Flip-flops | Worst setup slack (ps) |
|---|---|---|---|---|
| tx_bridge | 210,396 | 35,448 | 42,171 | +362.3 |
| rx_bridge | 381,347 | 81,148 | 60,583 | +136.2 |
| packer | 111,869 | 14,311 | 13,175 | +184.0 |
| unpacker | 194,048 | 23,188 | 12,895 | +690.2 |
| adapter | 256,261 | 47,720 | 36,258 | +517.3 |
| phy_tx | 69,007 | 9,899 | 9,783 | +657.4 |
| phy_rx | 413,562 | 56,354 | 64,911 | +594.1 |
| ltsm | 16,015 | 2,225 | 2,760 | +435.5 |
| regs | 13,152 | 2,011 | 2,888 | +978.7 |
| sideband | 34,846 | 4,965 | 6,249 | +1,066.5 |

Every unit meets setup with no negative slack; no latch, no unmapped cell; the RAM wrappers' macros
as intended (131 in rx_bridge, 19 in tx_bridge, 8 in the adapter). The units were measured on
different commits (packer and phy_tx on this change's RTL; the adapter, phy_rx and the rest on
earlier ones), named in `syn/README.rst`.

The last full `make test` (the `.ci/run` above, CI seed tier, instrumented builds) closed with
`228 passed, 0 failed` and 4 known-fail: `pm_abort_bbdfe`, `train_sb_delay_retrain_bbdfe` and
`train_lane_ber_rfctl` seed 5 (test limits and a lock-rule case, below) and `wconv_perf` (the
mixed-pair throughput miss, below). `dv/tests/known_failing.txt` lists each with its reason.

## Known issues

- **Not a release yet.** Release 1.0 needs `make pnr` to pass on every RF-control unit, the
  gate-level checks to pass, the known-failing tests below to pass and the mixed-pair throughput
  target to be met; each is open below.
- **Layout: two units of RF-control laid out** (`make pnr CONFIG=rfctl`, `syn/README.rst`,
  section "Layout"): the LTSM (8,550 cells, commit e0870a3; its RTL has changed since, the split
  into units and the partner reset rule, and it was not laid out again) and the logical PHY
  transmit (7,608 cells, commit e2fb24d, unchanged since) pass: no negative setup or hold slack
  at WC and BC, no router DRC violation, no unrouted net. The other eight units have not been
  laid out: on the shared, loaded machine detailed routing took over two hours for 7,600 cells;
  the largest units (the bridges, about 84,000 and 125,000 cells with the hierarchy kept) must
  be split to fit the machine's memory.
- **RF-control area: 304,988 cells against the goal of under 200,000** (`make synth
  CONFIG=rfctl`, commit d53eaca, best figure after two attempts: crossing queues 4 deep, then a
  clock gate per entry in every flop array through `dnb_clk_gate`, 343,743 before it). The flop
  count is unchanged (53,566); the read multiplexers and ABC's fanout buffers remain. Next
  items: the unpacker's routing (its clock-gated registers are in the RTL but not yet measured),
  the F68 transmit gearbox multiplexers, the two CRC-16 networks of the F68 path. Fast-corner
  hold before clock-tree synthesis: -2.02 ps at the retry buffer's macro input.
- **Gate-level checks not passed** (`make gates CONFIG=rfctl`): the Icarus X check on the
  netlist of commit d53eaca found `afe_tx_valid` and the odd bits of `afe_tx_track` X after
  reset (the logical PHY's valid and track output registers had no reset); those registers now
  reset to 0, and the check has not been run again on a netlist with the change. The Verilator
  half (one top-level test on two netlist dies) has not completed a run (its verilation had not
  finished after 57 minutes on the loaded machine).
- **Coverage, what is not reached** (`make coverage SEEDS=ci`, in `make ci`): the targets are
  met over the RTL (95.1 % lines, 93.0 % branches), but `lsm` (72.7 % / 71.6 %: the PM drain,
  wake and parameter timeouts' paths and the LSM package's state-name functions) and `pkg`
  (80.6 % / 87.5 %: two scrambler functions no unit calls) stay below 90 %. 33 cover-point bins
  are listed gaps in `dv/coverage/known_gaps.txt`, each with its reason: TRAINERROR from 10 LTSM
  states; rate x width x format outcomes no test trains (Raw at most rates, F256 at half width or
  2 GT/s); INCR bursts of 17 to 256 beats at some sizes; 16 or more writes outstanding behind a
  late response; a full retry buffer; both dies asking for PM entry at once; `c_w_before_aw` on
  `s_axi` (offered by the agent, never hit, not investigated). A failed seed of a known-failing
  test writes no coverage data and is not counted (named in the report).
- **Bit lock under bit errors: `train_lane_ber_rfctl` fails seed 5 of 12** (known-failing): with
  4 % word errors on one data lane the lane is repaired once in 12 seeds (3 with the stricter
  rule before). The rule of chapter "Logical PHY" works as written; the chapter's analysis now
  includes the case seen: a flipped last bit of ALIGN_MARK makes ALIGN_SPACE show at two
  neighbouring offsets, the rule takes the lower, wrong one, and the lane runs out of marker
  words before the window closes. Preferring the higher of two neighbouring offsets would need
  a change of the rule.
- **`pm_abort_bbdfe` fails (known-failing, test limit):** the partner's 12-write burst of the
  remote step leaves before `LM_PM_REQ` arrives on a Baseband-DFE pair, so the partner is
  drained and the entry completes; the stimulus needs a burst scaled to the bandwidth. The same
  steps pass on RF-control (`pm_abort`).
- **`train_sb_delay_retrain_bbdfe` fails (known-failing, test limit):** its commanded retrain
  passes, but the 400 writes per direction are done before its lane-repair step sticks the
  lane, so no retrain starts; the step needs writes queued when the lane sticks
  (`train_sb_delay_retrain_rfctl` passes both steps).
- **Escalation right after a partner's retrain:** a die whose partner has just left ACTIVE can
  escalate once before it learns of the retrain; that escalation only asks for the retrain
  already under way (specified; the tests show one retrain per die).
- **PM entry after the handshake:** traffic that arrives once a die has answered `LM_PM_ACK`
  no longer aborts the entry: the link enters the power state and wakes at once. The resend of a
  lost `LM_PM_ACK` also fires when the PHY takes longer than `TMR_RESEND_TIMEOUT` to enter L1 or
  L2 with nothing lost (counted in `CNT_PM_RESEND`; a duplicate that reaches the partner in WAKE
  or RUN is counted stale); no test loses every resend (the LINKERROR at `TMR_LSM_TIMEOUT`) or a
  `LM_PM_NAK`.
- **Error-cost method:** `err_cost_f256` measures the cycles lost per corruption at one in 400
  strobes with non-overlapping replays and scales them to one in 10,000, beside a direct run at
  one in 10,000 (test plan, "Error cost"); the direct run meets about one corruption per
  direction in its length, so it shows little beside the scaled figure; one seed takes about
  260 s of CPU time.
- **Replay start** is 5 cycles after a nak is decoded against a budget of 2 (chapter "Retry
  engine" gives the reason).
- **Baseband-DFE synthesis, limits:** the units were measured on different commits (named in
  `syn/README.rst`); phy_rx with the new bit aligner and deskew window has not been measured (its synthesis was still in technology mapping after 80 minutes on the loaded machine), nor the adapter, the unpacker and the RX bridge with this change's RTL. The whole configuration has not been synthesized as one
  design (its units alone are about 1.7 million cells). Timing is before placement.
- **Retrain margin on four modules:** the `m4x16` retrain that repairs a lane takes 3,667 cycles
  against the 4,000 target (Baseband-DFE 3,026); the cause of the difference is not known.
- **Not exercised by any test:** the sideband receive-queue overflow; a check that
  `CNT_PARTNER_RESET` stays 0 through retrains and stale sideband messages (the partner-reset
  rule is shown not to fire there only by those tests passing).
- **F68 nak during the partner's resynchronization:** a nak flit that arrives while the partner's
  receive gearbox is in RESYNC after its own flit error lies between the positions RESYNC tests
  and is not seen; the partner's replay timer or this die's nak timer recovers (no flit is lost;
  `err_directed_f68` allows 0 or 1 naks received there, with the trace in the test). Starting
  every nak flit at a multiple of the gearbox granule would close it.
- **Data-width conversion, limits** (chapter "Protocol layer", section "Data-width conversion",
  unit chapters): 4 KB writes on the Baseband-DFE and RF-control pair move 5.78 (A to B) and
  6.08 (B to A) bytes per link-clock cycle against the target of 95 % of an RF-control pair's
  8.90 (`wconv_perf`, known-failing; `make test TESTS="wconv_perf wconv_perf_rfctl"`): the
  credit round trip on the mixed pair is 190 to 220 link-clock cycles against about 110 on an
  RF-control pair, so the RF-control die's 32-beat WREQ_DATA pool limits A to B; where the
  longer round trip is spent (probably the Baseband-DFE die's F68 gearbox at quarter width) and
  why B to A is low are not yet found. The converters are not synthesized or timed. A split read
  holds reads of other IDs back between its pieces (rule R6a kept for the original). The
  per-ID merge registers of a split write are 2^8 x 20 bits (5,120 flip-flops in Baseband-DFE).
  The partner's tag count is inferred from its RSP_HDR pool (the parameter exchange carries no
  tag count). A split exclusive access is never EXOKAY (specified), and since the link carries
  tags as `m_axi` IDs, an exclusive read and the exclusive write that follows it reach the
  partner's fabric under different IDs, so exclusive sequences do not succeed through the link
  even between equal widths (found by reasoning, no test).
- **FEC and margin engine not integrated** (next release): the FEC codec corrects a failed lane
  only with 64 or more active lanes (not RF-control or quarter width; chapter "Flit and message
  formats"), miscorrects 24.3 % of random double errors in a codeword (left to the CRC); the
  margin engine's ACTIVE mode assumes idle lanes carry PRBS, which the transmitter does not send
  yet, and it has not been synthesized.
- **Checker limits:** the logical PHY checker bounds the lane-map permutation by the configured
  spares, not the negotiated ones; the AXI checker of `s_axi` does not check WLAST in a test that
  drives misplaced WLASTs on purpose (`+AXI_WLAST_ERRORS`, `axi_rule_rfctl` only); no bound
  assertion says "no zero word inside a block in F68" (the unit test checks it).
- **Packer:** the weighted shares hold within the window bound of rule P2b only while no share
  balance saturates: a class whose weight asks for more places than the per-flit limits allow
  (a CRED weight above 1 beside short messages) gets what the limits allow and the excess goes
  to the next class. The reset weights are 1 for every class (4/4/4/1 raised the credit round
  trip by 5 to 8 cycles).
- **Bridges:** at most 16 writes wait on `m_axi` for their W beats; the first beat of a read
  behind another active burst bypasses the reorder buffer only when no other read is ready and
  no other first beat is staged (else up to 2 aclk cycles of R are lost).
- **CI time over both aims; a 2-core machine would not finish CI:** the `.ci/run` above took
  53 min 43 s on 8 cores (aim 30) and 330 CPU-minutes, so about 165 minutes on 2 cores, over the
  100-minute limit and CI's 120-minute stop; not run with `taskset -c 0,1`. The test target is
  most of it (102 CPU-minutes in 45 instrumented builds, 136 in 232 seeds), then the mutants (67)
  and elab (16). The CI seed tier (one seed for most top-level tests) is the only cut so far;
  the next levers are one build for the three parameter-range configurations (about 35
  CPU-minutes), the mutants' two-die rebuilds, shorter long seeds (`err_cost_f256` 7 minutes
  each) and the cost of coverage instrumentation (chapter "Build and check flow", "CI").
- **Specification, not recomputed:** the CRC-32C Hamming distance at the F256 length is cited
  from the literature.
