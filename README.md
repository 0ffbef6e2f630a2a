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
(mutants) and passes. Every unit of both configurations meets setup in synthesis under constraints
that give every port a minimum delay and every unit boundary an exact budget (three Baseband-DFE
units from an older tree); in layout, timed with the extracted parasitics, three units
of RF-control sign off, and the gate-level checks of RF-control pass on an earlier netlist. This is
not a release: release 1.0 waits for the layout of every RF-control unit, the gate-level checks on
this tree, the mixed-pair throughput target and a CI that fits a 2-core machine
(known issues). Three next-release features run at the top level: module failover, forward
error correction on the F256 flit (selected by register) and margin sweeps with link-health
monitoring on the lanes that carry no data; 16 GT/s with 32-bit lane words, the latency-
optimized flit format and the sideband-only management path are not built.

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
  training again (`CNT_PARTNER_RESET`; `die_reset`, `die_reset_bbdfe`); a lost final response
  of a handshake (LINKINIT into ACTIVE, the PM handshake of ACTIVE into L1 or L2, and every
  other handshake) is answered again when the partner resends its request, with nothing acted on
  twice (`train_lost_rsp_rfctl`, `train_lost_rsp_retrain_rfctl`, `train_lost_rsp_bbdfe`,
  `pm_lost_rsp`) (`bringup_*`, `train_*`, `dv/tests/ltsm/*`).
- **Power management.** L1 and L2 entered and left from either die, with traffic before and
  after; entry waits until the retry buffer is empty and every flit acknowledged; wake by traffic
  from either side, also by a credit return held back by the drain; traffic offered at the FDI
  before a die's part of the PM handshake is complete aborts the entry (`LM_PM_NAK`, both dies
  back in ACTIVE.RUN, `CNT_PM_ABORT`), after it the normal wake applies; a PM request lost on the
  sideband ends in `ERR_PM_TIMEOUT` and the entry is asked again; a lost final `LM_PM_ACK` is
  sent again on the resend timer (`CNT_PM_RESEND`) and the entry completes, only repeated loss
  up to `TMR_LSM_TIMEOUT` ending in LINKERROR; front-end power controls (`pm_l1`, `pm_l2`,
  `pm_unacked`, `pm_late_rsp`, `pm_timeout`, `pm_abort`, `pm_lost_ack`, `pm_lost_ack_bbdfe`,
  `pm_lost_ack_all`, `pm_lost_nak`).
- **Registers** over APB4: capabilities, control, status, per-lane and per-flit counters,
  first-error capture with a sticky further-errors count that counts every report a crossing or
  a merge combines (`ferr_rule_burst_rfctl`, `dv/tests/events/*`), interrupts on `irq`, every
  status register at its documented reset value after a reset from any initial state
  (`regs_reset`, `regs_reset_m2x16`), near-end loopback, also with no forwarded-clock lock from
  the front end (`loopback_nolock_rfctl`), remote register access over the sideband mailbox with
  error response, timeout and a timeout of 0 that never expires (`regs_top`, `regs_loopback`,
  `rra_mailbox`, `dv/tests/regs/*`). The C driver in `sw/` runs in these tests through DPI-C
  (`regs_sw` and the others of `dv/tests/top/regs_*`).
- **Parameter range.** Besides the two shipped configurations, test configurations of four
  16-lane modules (standard package, 8 GT/s, 256-byte flits), one 64-lane module and two 16-lane
  modules without spares train, carry AXI traffic both ways, repair a lane (or degrade to half
  width without spares) and retrain; four modules with a different skew per module, module-level
  reversal and repairs in every module at once (`bringup_m4x16`, `mixed_both_m4x16`,
  `train_retrain_lane_m4x16`, `train_repair_m4x16`, `train_skew_m4x16`, `train_reversal_m4x16`,
  the `_m1x64` and `_m2x16` tests). A configuration whose lanes would carry more bytes per RDI
  word than the flit datapath holds is refused at elaboration with a message (`make lint`,
  check `refused_m4x64`).
- **Module failover (next release).** A module that cannot be repaired (more failed lanes than
  spares, a lost forwarded clock, a failed valid lane or alignment) is taken out at the retrain
  and the link returns to ACTIVE on the largest power-of-two count of working modules, with
  nothing lost and every request answered; verdict order repair, failover, half width, speed;
  both dies derive the mask from the exchanged repair records; a failed-over module is tried
  again at every retrain or on `FAILOVER_CMD.REJOIN`; `FAILOVER_STATUS`, `FAILOVER_REASON`,
  `CNT_MODULE_FAILOVER` and interrupt `MODULE_FAILOVER` (chapter "Link training state machine",
  section "Module failover"; `failover_bbdfe`, `failover_train_bbdfe`, `failover_m4x16`,
  `perf_failover_bbdfe`).
- **Forward error correction (next release).** F256 with four interleaved RS(64,62) codewords
  over GF(2^8) (chapter "Flit and message formats", "F256 with FEC"): encoder after the retry
  engine, decoder with single-symbol correction per codeword before it, an uncorrectable flit
  naked and replayed; agreed in the parameter exchange when both dies ask (`FEC_CTRL.FEC_REQ`;
  on by rule at 16 GT/s, a rate not built yet); 30 payload units per flit; corrected-symbol,
  corrected-flit and uncorrectable counters and a threshold interrupt (`fec_bringup_bbdfe`,
  `fec_errors_bbdfe`, `fec_wr_4k_bbdfe`, `fec_perf_stream_bbdfe`; codec unit bench
  `dv/tests/fec/fec_random` against an independent model of the code). Baseband-DFE only
  (RF-control has no F256 and no FEC logic).
- **Margin sweeps and link health (next release).** The margin engine steps each selected
  lane's receiver phase and reference offsets (flat ports `afe_rx_phase_ofs`, `afe_rx_vref_ofs`)
  outward from the trained point, runs the PRBS compare at each step and keeps the last passing
  step per direction and the error count per step in a results RAM read through the margin
  registers; in ACTIVE on the lanes that carry no data (the partner sends PRBS on them,
  `MARGIN_CTRL.TX_PRBS`) without disturbing traffic (rate within 5 %, enforced); link health
  marks a lane whose errors over a window pass a threshold, with an interrupt, an optional
  retrain and the lane kept out of later repairs; C driver functions in `sw/` (chapter
  "Logical PHY", sections "Margin engine" and "Link health"; `margin_active_rfctl`,
  `margin_active_bbdfe`, `link_health_rfctl`, `sw_margin`, unit benches
  `dv/tests/phy/margin_sweep*` against a per-lane eye model). The training-time substate
  MBTRAIN.MARGIN and a sweep of the partner's receiver over the sideband are not built.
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
| Bring-up, two RF-control dies | 6,530 to 6,534 link-clock cycles on die A, 6,464 on die B (seed 1); why die A takes 66 cycles more than die B is not traced | `make test TESTS=bringup_rfctl` |
| 4 KB writes both ways, W beats per cycle of the sending die's aclk (target 0.9, enforced) | A to B 0.958, B to A 0.994 (seeds 1, 2) | `make test TESTS=wr_4k_throughput` |
| 4 KB writes and saturated stream both ways, payload of raw lane bandwidth (target 85 %, enforced) | 89.6 to 89.7 % per direction; W 0.934 to 0.936, stream 0.856 to 0.857 beats per cycle (seeds 1, 2) | `make test TESTS=perf_stream` |
| Stream beat `s_axis` to `m_axis`, idle link, 6-cycle channel (target 32, enforced) | 25.06 to 25.54 link-clock cycles | `make test TESTS=perf_stream` |
| Stream beat FDI to FDI, idle link, 6-cycle channel (target 14, enforced) | 14 cycles, idle and under load | `make test TESTS=perf_stream` |
| Credit round trip per pool, 6-cycle channel (budget 47) | 42.7 to 44.8 cycles mean (WREQ_DATA, RSP_HDR, STRM_DATA); 63.6 to 65.1 with the bring-up lane skew | `make test TESTS=perf_stream`, `TESTS=wr_4k_throughput` |
| Throughput cost of one corrupted flit in 10,000, 4 KB writes both ways (target 3 %, enforced) | 0.32 to 0.34 % per direction scaled from 31 to 38 corruptions at one in 400 strobes (about 32 link-clock cycles lost per corruption, error bound 0.04 to 0.05 %); a direct run at one in 10,000: 0.09 to 0.54 % from 1 to 3 corruptions (seeds 1, 2) | `make test TESTS=err_cost_f256` |
| Retrain that repairs one lane, RETRAIN to ACTIVE (target 4,000 cycles, enforced) | Baseband-DFE 3,055 cycles; RF-control 3,143 and 3,172; four 16-lane modules 3,667; one 64-lane module 2,735 to 2,736 | `make test TESTS=train_retrain_repair`, `TESTS=train_retrain_lane` |
| Nak decision to first replayed flit | 5 cycles without stalls (budget 2) | `make test TESTS=f256_lossy` |
| NAK_SENT ended on an idle link after a corrupted NOP or last payload flit (bound 96 cycles, enforced) | RF-control, F68: 62 to 64 cycles; Baseband-DFE, F256: 52 to 53 cycles | `make test TESTS="err_nop_idle_f68 err_nop_idle_f256" SEEDS=all` |
| Partner reset to LINK_DOWN on the other die (bound 300 link-clock cycles from the release of the reset, enforced) | RF-control 163 to 164 cycles; Baseband-DFE 164 (seed 1) | `make test TESTS="die_reset die_reset_bbdfe" SEEDS=all` |
| 4 KB writes both ways on the Baseband-DFE and RF-control pair, data bytes per link-clock cycle (target within 5 % of an RF-control pair, enforced) | 5.78 (A to B) and 6.08 (B to A) against 8.46, the RF-control pair moving 8.87: **missed** (known issues) | `make test TESTS="wconv_perf wconv_perf_rfctl"` |
| F256 with FEC on, Baseband-DFE, 4 KB writes both ways (target 0.9 W beats per cycle, enforced) | A to B 0.959 to 0.960, B to A 0.995 to 0.996 (seeds 1, 2) | `make test TESTS=fec_wr_4k_bbdfe SEEDS=all` |
| F256 with FEC on, 4 KB writes and saturated stream, payload of raw lane bandwidth (target 85 %, enforced) | 87.4 to 87.5 %; W 0.908 to 0.910 beats per cycle; FDI to FDI 21 cycles and AXI to AXI 32.02 to 32.20 (printed beside 14 and 32, the targets of the link without FEC) | `make test TESTS=fec_perf_stream_bbdfe SEEDS=all` |
| FEC correction at the top level, random single-symbol errors per codeword | corrected symbols and flits equal to what the channel model injected (die A 196 / 89 and 239 / 109), no uncorrectable flit, CRC error, nak or replay; double errors each caught by the CRC and replayed, nothing lost | `make test TESTS=fec_errors_bbdfe SEEDS=all` |
| Module failover, Baseband-DFE, from ACTIVE under traffic | ACTIVE on one module about 3,180 cycles after a forwarded-clock loss and 3,610 after five stuck lanes; rejoin by command and at a retrain | `make test TESTS=failover_bbdfe` |
| After failover to one module, 4 KB writes and saturated stream (targets 85 % payload of the remaining lanes, 32 AXI to AXI, enforced) | payload 90.5 % both ways, AXI to AXI 26.1 cycles idle; FDI to FDI 15 cycles (printed; the 14-cycle target is the full link's) | `make test TESTS=perf_failover_bbdfe` |
| Margin sweep in ACTIVE on the spare lanes under AXI traffic (W rate within 5 %, each margin within one step of the channel's eye, enforced) | W beats per cycle before / during the sweep: RF-control 0.252 / 0.248, 0.249 / 0.249, 0.240 / 0.243; Baseband-DFE 0.806 / 0.804, 0.807 / 0.805; every margin equal to the model's eye | `make test TESTS="margin_active_rfctl margin_active_bbdfe" SEEDS=all` |
| Sideband message, one way, near-end loopback (100 MHz sbclk, 500 MHz lclk) | header only 89 to 94 link-clock cycles, with data 129 to 134 (seed 1, both dies; the receive-head register slice of the sideband controller takes one cycle of it) | `make test TESTS=regs_loopback` |
| Lint, both configurations, the test configurations and the testbench | Verilator `-Wall`, slang and Verible pass, 72 checks, including the refusal of a configuration whose RDI word exceeds the flit datapath | `make lint` |
| Elaboration, both configurations and the three test configurations, flattened and with the hierarchy kept | no latch outside the clock-gate wrapper, no combinational loop, undriven or multiply driven net | `make elab` |
| Formal proofs of the common cells and the retry pointer logic | 14 proofs in prove mode (k-induction or PDR), all PASS | `make formal` |
| Planted faults (deliberate test bugs, `dv/mutants/mutants.tsv`) | 30 of 30 killed, none survived, waived or in error, every anchor found once (`scripts/mutants.py --locate`); 895 s wall, 1,566 s CPU on 2 jobs in the CI run below | `make mutants` |
| Coverage of the RTL and the test plan's cover points (target 90 % lines, 90 % branches, every bin) | 95.1 % lines, 93.8 % branches over `rtl/` (the CI seed tier; the known-failing tests write none); per unit `lsm` 72.0 % / 74.8 %, `pkg` 80.6 % / 87.5 % and the top's own logic 90.0 % / 88.9 % below 90, every other unit above; every cover-point bin hit, excluded with its reason or one of 34 listed gaps (known issues): PASS | `make test COVERAGE=1 SEEDS=ci`, `make coverage SEEDS=ci` (in `make ci`) |
| Synthesis of RF-control, ASAP7, before placement | 316,143 cells, 59,084 um2, 55,707 flip-flops, 281 clock gates, 45 RAM macros; worst setup slack at the slow corner +491.9 ps at 500 MHz; no latch but the clock gates' (commit 854f952; goal under 200,000 cells: **missed**) | `make synth CONFIG=rfctl` |
| Gate-level checks of that RF-control netlist | Icarus, one die from X: all 23 control outputs (95 bits) known on every checked edge after reset: PASS; Verilator, two netlist dies: bring-up in 6,464 cycles and 24 writes each way checked against the reference model (`f68_wr_rfctl` seed 1; two of its four C++ compile units were compiled by hand with the script's make file to finish in time, `syn/README.rst`): PASS | `make gates CONFIG=rfctl` |
| Layout of RF-control, unit by unit, WC and BC, with the extracted parasitics under `syn/dnb_d2d.sdc` of this tree | `phy_tx` 8,567 cells, 41.4 % utilization, setup +52.5 ps (WC) and +419.9 ps (BC), hold +56.4 and +23.4 ps: **pass**; `ltsm` 8,753 cells, 42.7 %, setup +117.8 and +292.6 ps, hold +51.0 and +27.5 ps: **pass**; top's own logic 985 cells, setup +54.5 and +133.7 ps, hold +66.9 and +26.9 ps: **pass**; all three with no DRC violation and no unrouted net; `sideband` and `packer` stopped in detailed routing; the other units not laid out (known issues) | `make pnr CONFIG=rfctl` |
| F256 FEC codec units alone (not in the block), slow corner | encoder 20,533 cells, +1,161 ps; decoder 49,085 cells, +1,171 ps | `syn/README.rst`, section "FEC units" |
| Synthesis of Baseband-DFE unit by unit, slow corner, lclk and aclk 500 MHz | see the table below | `make synth CONFIG=bbdfe` |
| CI run, fresh clone, empty HOME (aim 30 min on 8 cores; limit 100 min on 2 cores) | `taskset -c 0,1 .ci/run` on commit b3e986b (this README's RTL and tests; only documents after it), machine otherwise idle: **101 min 1 s** wall, 196 CPU-minutes; lint 141 s (72 checks pass), test 4,641 s wall and 9,273 s CPU (58 builds 3,504 s, seeds 5,767 s; 265 passed, 0 failed, 1 known-fail), elab 306 s (pass), coverage 11 s (pass), formal 66 s (14 proofs pass), mutants 895 s (30 killed): 6 passed, 0 failed. On 6 cores (`taskset -c 2-7`, commit 84d95df, beside a 2-core run on the other two): 37 min 9 s, 184 CPU-minutes, 6 passed. Both time aims **missed**: 101 min against the 100-minute limit on 2 cores (inside CI's 120-minute stop); the 8-core run was not made, 37 min on 6 against the 30-minute aim | `.ci/run` (`make ci`) |

Baseband-DFE synthesis, unit by unit under the unit-boundary budgets (`make synth CONFIG=bbdfe`,
ASAP7 RVT, before placement; worst setup slack at the slow corner against 2,000 ps for lclk and
aclk, 10,000 ps for pclk and sbclk; `syn/README.rst`, section "Unit flow under the unit-boundary
budgets", names each row's commit and run):

| Unit | Cells | Flip-flops | Macros | Worst setup slack (ps) | RTL |
|---|---|---|---|---|---|
| tx_bridge | 192,261 | 50,482 | 19 | +136.6 | this tree |
| rx_bridge | 367,069 | 72,006 | 131 | +55.9 | this tree |
| packer | 117,105 | 13,176 | 0 | +62.9 | 54e8c62 (same files) |
| unpacker | 189,787 | 12,989 | 0 | +111.5 | 54e8c62 (same files) |
| adapter | 334,484 | 51,272 | 8 | +125.7 | 54e8c62 (files changed since) |
| phy_tx | 79,513 | 9,785 | 0 | +178.2 | this tree |
| phy_rx | 589,554 | 75,666 | 36 | +246.9 | this tree |
| ltsm | 16,942 | 2,819 | 0 | +198.4 | this tree |
| sideband | 26,616 | 6,781 | 0 | +158.5 | this tree |
| regs | 17,811 | 3,713 | 0 | +278.7 | this tree |
| top (the top's own logic) | 650 | 53 | 0 | +78.9 | this tree |

Every unit meets setup; the hold violations before layout are those of a pin or register
straight into a memory macro's data input (down to -42.2 ps in the TX bridge), left to the
layout's hold repair. Three paths that failed were fixed in the RTL this way: the RX bridge's
dequeue tag into the reorder buffer's head slot (-355.8 ps before), the receive PHY's margin
controls into the margin results memory (-326.6 ps) and the top's event merges (-120.5 ps).

The last full `make test` (the `.ci/run` above, CI seed tier, instrumented builds) closed with
`265 passed, 0 failed` and 1 known-fail (`wconv_perf`, the mixed-pair throughput miss);
`dv/tests/known_failing.txt` lists it with its reason.

## Known issues

- **Not a release yet.** Release 1.0 needs `make pnr` to pass on every RF-control unit, the
  Baseband-DFE synthesis of the three units still of an older tree, the gate-level checks on a
  netlist of this tree, the mixed-pair throughput target and CI to fit a 2-core machine; each is
  open below. The known-failing test is `wconv_perf` (the throughput target).
- **Layout: three of the eleven RF-control units sign off, the others missed after two
  attempts** (`make pnr CONFIG=rfctl`, `syn/README.rst`, section "Layout"): the logical PHY
  transmit, the LTSM and the top's own logic have no negative setup or hold slack at WC and BC
  with the extracted parasitics, no router DRC violation and no unrouted net (worst setup +52.5
  ps, `phy_tx`; worst hold +23.4 ps at BC). The sideband controller and the packer were still in
  detailed routing when the run was stopped (the sideband at 30 % of its second pass with 3,812
  violations, the packer at 80 % of its first), so neither has a timed layout. The register block
  was stopped in placement for memory, and the two bridges, the unpacker, the adapter and the
  logical PHY receive (35,000 to 80,000 cells each) were not started: on this shared machine the
  8,500-cell units took 45 min (LTSM) to 2 h (PHY transmit) from floorplan to the final report,
  and the 21,600- and 25,500-cell sideband and packer had not finished after 3 h 40 min; the
  largest units may need more memory than 24 GB leaves beside other work (split them, or lay out
  on a larger machine). Unit-facing port
  delays take the clock's arrival at a reference register of the unit, so the clock-tree step
  does not charge the whole insertion delay to every unit input as hold buffers (section "Unit
  mode and the unit-boundary budgets" of `syn/README.rst`).
- **Synthesis under the unit-boundary budgets, what is not of this tree** (`make synth
  CONFIG=rfctl SYNTH_FLOW=units`, `make synth CONFIG=bbdfe`; `syn/README.rst`, section "Unit flow
  under the unit-boundary budgets"): every unit of both configurations and the top's own logic
  meet setup at WC before layout (Baseband-DFE table above; RF-control +106.0 to +376.9 ps). The
  Baseband-DFE packer, unpacker and adapter are from the runs of tree 54e8c62 (the packer's and
  the unpacker's files are unchanged since, the adapter's are not: the LSM's error merges and the
  F68 receive ring of 16 words are not synthesized in Baseband-DFE; their run was stopped for the
  machine's memory); the RF-control LTSM, register block and top's own logic are from the
  layout run's synthesis, the others from runs of this tree's commits. Tight budgets: the
  Baseband-DFE RX bridge's `link.link_up` into a stream ingress read pointer (+55.9 ps), the
  packer's message ready (+62.9 ps), the top's event merges (+78.9 ps). Pre-layout hold
  violations (pins and a flop straight into memory macros, down to -42.2 ps) are left to the
  layout's hold repair.
- **RF-control area: 304,988 cells against the goal of under 200,000** (`make synth
  CONFIG=rfctl`, commit d53eaca, best figure after two attempts: crossing queues 4 deep, then a
  clock gate per entry in every flop array through `dnb_clk_gate`, 343,743 before it). The flop
  count is unchanged (53,566); the read multiplexers and ABC's fanout buffers remain. Next
  items: the unpacker's routing (its clock-gated registers are in the RTL but not yet measured),
  the F68 transmit gearbox multiplexers, the two CRC-16 networks of the F68 path. Fast-corner
  hold before clock-tree synthesis: -2.02 ps at the retry buffer's macro input.
- **Gate-level checks** (`make gates CONFIG=rfctl`) pass on the netlist of commit 854f952, the
  tree before this README's next-release features; the netlist of this tree was not built. The
  Verilator half flattens the netlist in Yosys first (Verilator 5.052's inlining stage is
  quadratic in the instances of one cell type); its C++ compile was partly run by hand to finish
  in time. Each direction of that test shows one SLVERR, which the reference model predicts (the
  test passes); an RTL run of the same seed was not compared.
- **Coverage, what is not reached** (`make coverage SEEDS=ci`, in `make ci`): the targets are
  met over the RTL (95.1 % lines, 93.8 % branches), but `lsm` (72.0 % / 74.8 %: the PM drain,
  wake and parameter timeouts' paths and the LSM package's state-name functions), `pkg`
  (80.6 % / 87.5 %: two scrambler functions no unit calls) and the top's own logic (90.0 % /
  88.9 %: the event merges' saturation of the backlog) stay below 90 %. 34 cover-point bins
  are listed gaps in `dv/coverage/known_gaps.txt`, each with its reason: TRAINERROR from 10 LTSM
  states; rate x width x format outcomes no test trains (Raw at most rates, F256 at half width or
  2 GT/s); INCR bursts of 17 to 256 beats at some sizes; 16 or more writes outstanding behind a
  late response; a full retry buffer; both dies asking for PM entry at once; `c_w_before_aw` on
  `s_axi` (offered by the agent, never hit, not investigated); an aborted margin sweep at the
  top level; a failover by a valid lane alone, and the failover reason "VALID found by the
  partner", which `failover_bbdfe` reads from the register while the bin stays unhit (its
  sampling point is suspect, not investigated). A failed seed of a known-failing
  test writes no coverage data and is not counted (named in the report).
- **Bit lock under bit errors:** the lock rule of chapter "Logical PHY" now keeps up to three
  neighbouring candidate offsets and counts a marker word one bit from ALIGN_MARK or
  ALIGN_SPACE; `train_lane_ber_rfctl` passes all 12 seeds. Its figures are by exact
  enumeration (`scripts/bit_lock_enum.py`): lock failure 1.6e-4 at 4 % word errors on 6 marker
  words (8.4e-4 before), false lock 1.5e-7; a lane at true offset 1 or 2 whose marker shows one
  or two bits early is still hurt (2.3e-4 on 6 words); the figure on 8 marker words is a lower
  bound. The aligner's hunt stage gained about two gate levels; the receive PHY of this tree
  meets timing with it (synthesis, +246.9 ps in both configurations).
- **Escalation right after a partner's retrain:** a die whose partner has just left ACTIVE can
  escalate once before it learns of the retrain; that escalation only asks for the retrain
  already under way (specified; the tests show one retrain per die).
- **PM entry after the handshake:** traffic that arrives once a die has answered `LM_PM_ACK`
  no longer aborts the entry: the link enters the power state and wakes at once. The resend of a
  lost `LM_PM_ACK` also fires when the PHY takes longer than `TMR_RESEND_TIMEOUT` to enter L1 or
  L2 with nothing lost (counted in `CNT_PM_RESEND`; a duplicate that reaches the partner in WAKE
  or RUN is counted stale). Every resend lost ends in LINKERROR with `ERR_PM_TIMEOUT` at
  `TMR_LSM_TIMEOUT` (`pm_lost_ack_all`), a lost answer of the responder likewise (`pm_lost_nak`).
  The context of `ERR_PM_TIMEOUT` carries the awaited message's code in bits 15:8, which the error
  table does not document (it gives bits 2:0, the LSM state); the adapter chapter's state table
  names no state for the phase after `LM_PM_ACK` (the RTL reports ACTIVE).
- **Error-cost method:** `err_cost_f256` measures the cycles lost per corruption at one in 400
  strobes with non-overlapping replays and scales them to one in 10,000, beside a direct run at
  one in 10,000 (test plan, "Error cost"); the direct run meets about one corruption per
  direction in its length, so it shows little beside the scaled figure; one seed takes about
  260 s of CPU time.
- **Replay start** is 5 cycles after a nak is decoded against a budget of 2 (chapter "Retry
  engine" gives the reason).
- **Baseband-DFE synthesis, limits:** the whole configuration has not been synthesized as one
  design (its units alone are about 1.9 million cells); the units are timed before placement
  with ideal clocks, and the adapter's row is of the runs of 54e8c62, so the adapter RTL added
  since (the LSM's error merges, the 16-word F68 receive ring) is not synthesized in
  Baseband-DFE.
- **Retrain margin on four modules:** the `m4x16` retrain that repairs a lane takes 3,667 cycles
  against the 4,000 target (Baseband-DFE 3,055); the cause of the difference is not known.
- **F68 nak during the partner's resynchronization:** a nak flit that arrives while the partner's
  receive gearbox is in RESYNC after its own flit error lies between the positions RESYNC tests
  and is not seen; the partner's replay timer or this die's nak timer recovers (no flit is lost;
  `err_directed_f68` allows 0 or 1 naks received there, with the trace in the test). Starting
  every nak flit at a multiple of the gearbox granule would close it.
- **Mixed-pair throughput missed after two attempts** (`wconv_perf`, known-failing; `make test
  TESTS="wconv_perf wconv_perf_rfctl"`): 5.78 (A to B) and 6.08 (B to A) bytes per link-clock
  cycle against 8.46 (95 % of an RF-control pair's 8.90). Traced with the credit-loop trace
  (`+PERF_TRACE`, chapter "Performance", section "Mixed pair"): the Baseband-DFE die's logical
  PHY sends and delivers a 256-byte word over 16 cycles at quarter width, so each flit and ack
  waits up to a word's time at both ends (credit round trip 172 cycles against 109), the
  RF-control die's 16-flit retry buffer is full two thirds of the time and its packer then
  sends no credit return, and A to B is held by B's 32-beat WREQ_DATA pool. A transmit-gearbox
  change that closed a partial word only once the PHY asked for one reached 6.10 to 6.13 and
  6.32 to 6.33 but stopped die A's stream after a link drop (`wconv_linkdrop`), and was
  withdrawn. Closing the gap needs a logical PHY that sends and delivers words in strobe slices
  on a narrow link, or larger buffers on the RF-control die (its 16-flit retry buffer is the
  requirements').
- **Data-width conversion, limits** (chapter "Protocol layer", section "Data-width conversion",
  unit chapters): the converters are not synthesized or timed. A split read
  holds reads of other IDs back between its pieces (rule R6a kept for the original). The
  per-ID merge registers of a split write are 2^8 x 20 bits (5,120 flip-flops in Baseband-DFE).
  The partner's tag count is inferred from its RSP_HDR pool (the parameter exchange carries no
  tag count). A split exclusive access is never EXOKAY (specified), and since the link carries
  tags as `m_axi` IDs, an exclusive read and the exclusive write that follows it reach the
  partner's fabric under different IDs, so exclusive sequences do not succeed through the link
  even between equal widths (found by reasoning, no test).
- **FEC, limits:** FEC is selectable by register only; 16 GT/s, where it is on by rule, is not
  built. The codec corrects a failed lane only with 64 or more active lanes (not RF-control or
  quarter width; chapter "Flit and message formats") and miscorrects 24.3 % of random double
  errors in a codeword (left to the CRC). With FEC on, AXI to AXI is 32.02 to 32.20 cycles
  against the 32 of the link without it, and FDI to FDI 21 (printed, not enforced). Not tested
  with FEC on: retrain, L1 and L2, the link-stop flush; the encoder's stall only in the unit
  test; `crc_random` has no FEC-layout case (the top-level wire checker compares every flit
  against a bit-serial CRC). The channel model's symbol injection works at full width without
  repair or reversal only. `CNT_FLIT_TX` counts a flit at the encoder, so a flit flushed at a
  link stop is counted but not sent.
- **Margin and link health, limits:** the training-time substate MBTRAIN.MARGIN and a sweep of
  the partner's receiver over the sideband are not built (chapter "Link training state
  machine"); in ACTIVE only lanes that carry no data are swept or monitored, so no data lane is
  ever marked degrading and the repair action only keeps a marked spare out of later repairs;
  a lane receiving zeros passes the self-synchronizing PRBS check, so a dead spare, or a
  partner with `TX_PRBS` off, looks healthy; a margin compare clears every per-lane error
  counter; no top-level test aborts a sweep (a listed coverage gap). The margin
  results memory is in banks of 8 lanes with a read register each; a results read takes 3 cycles,
  which the register block's fixed read pipeline meets by analysis with no cycle to spare for the
  earliest following access from the other host (no test issues it); each 16-bit word takes a
  64-bit macro row (the RAM wrapper has no bit write mask), so three quarters of the macros' bits
  are unused.
- **Module failover, limits** (chapter "Link training state machine", "Module failover", FO8):
  a failed clock, track or valid lane in MBINIT.REPAIRCLK or REPAIRVAL of a first training is
  still TRAINERROR (such a module fails over only from the first retrain on); every retrain
  tries a dead module again (the clock wait plus an extra REPAIR and DATATRAIN pass, so a
  one-lane repair retrain on such a link may miss the 4,000-cycle target; not measured); the
  clock wait reuses `TMR_PLL_RELOCK`; with three working modules of four the third is switched
  off and not marked failed; `FAILOVER_STATUS.FAILED_MASK` reads 0 from a RETRAIN entry until
  that retrain's decision; the LTSM unit bench has no failover case; no test fails a valid lane
  alone (a listed coverage gap); `train_retrain_lane_m2x16` (no spares) now takes the failover
  path (2,765 cycles).
- **Checker limits:** the logical PHY checker bounds the lane-map permutation by the configured
  spares, not the negotiated ones; the AXI checker of `s_axi` does not check WLAST in a test that
  drives misplaced WLASTs on purpose (`+AXI_WLAST_ERRORS`, `axi_rule_rfctl` only); no bound
  assertion says "no zero word inside a block in F68" (the unit test checks it).
- **Packer:** the weighted shares hold within the window bound of rule P2b only while no share
  balance saturates: a class whose weight asks for more places than the per-flit limits allow
  (a CRED weight above 1 beside short messages) gets what the limits allow and the excess goes
  to the next class. The reset weights are 1 for every class (4/4/4/1 raised the credit round
  trip by 5 to 8 cycles).
- **Bridges:** the RX bridge's dequeue now reads a one-hot copy of the active read tag and a
  registered head slot; the other binary tags that select 64-entry vectors through multiplexers
  (the B and R picks' tags, the queue heads' tags, the staged read's tag) meet timing in
  Baseband-DFE but are the next such paths (found by reading). At most 16 writes wait on `m_axi`
  for their W beats; the first beat of a read
  behind another active burst bypasses the reorder buffer only when no other read is ready and
  no other first beat is staged (else up to 2 aclk cycles of R are lost).
- **Lost handshake responses, limits:** after a lost final LINKINIT response the dies return to
  ACTIVE up to one `TMR_RESEND_TIMEOUT` apart, as chapter "Die-to-die adapter", TR12, allows;
  a die may then capture `ERR_REPLAY_TIMEOUT` or a stale parameter answer first
  (`train_lost_rsp_retrain_rfctl`, `train_lost_rsp_rfctl` allow it). One answer slot: a second
  resent request waits until the first answer is out. The added acceptance compares are in the
  LTSM's message pop decision; the LTSM of this tree meets timing with them (Baseband-DFE
  synthesis +198.4 ps, RF-control layout +117.8 ps).
- **First-error capture, limits:** the count of merged reports adds up to three 8-bit saturating
  adds in series on the adapter's error path before the register block's input register (not
  synthesized). The merges in the retry engine, the adapter, the LSM's link-error unit, the LTSM's
  drive unit, both bridges' lclk halves and the top's group merge were mended by reading; no test
  makes their sources coincide, except in the LSM: the LINKERROR and retrain rows no longer hide
  a phase's own error of the same cycle (the report of the lowest code, the others counted),
  shown by the unit bench `lsm/lsm_err_coincide`, which moves four link-down sources around the
  expiry of three handshake timers; the LSM's added merge (two 8-bit compare-and-select levels
  before its report register) is in the adapter runs of synthesis only where the table says so.
  Found by reading and left: when a LINKERROR row and a phase's own error coincide, the reason
  field of `LM_LINKERROR` follows the row's cause; a PM abort event of a LINKERROR cycle is
  dropped (an event, not an error); `ERR_WIDTH_MISMATCH` is reported in the link-up cycle even
  when a LINKERROR row stops the link-up. In RESET.PARAM a format error and a timeout of one
  cycle are both reported (the format error acts, the timeout is captured; `lsm_err_coincide`),
  but once both dies have answered and `LM_ACTIVE_REQ` waits for the transmit register or the PHY,
  a partner's new `LM_PARAM_REQ` at the queue head is not examined (in RESET.ACTIVATE it is
  answered with the agreed format without checking its offer), and a request that arrives in
  LINKERROR is dropped on the way to RESET.IDLE, not kept for the next exchange (found by
  reading, no test). The 7- and 8-bit report counts saturate (the capture and the counter then
  fall short alike).
- **F68 receive ring, sizing:** the backlog bound (chapter "Die-to-die adapter", TG6; unit chapter
  "Die-to-die adapter and link state manager", "Ring sizing") assumes a word every cycle, so 128-
  and 256-byte words take a 16-word ring where the unit bench never held more than 6 words on
  Baseband-DFE: 16,392 more flip-flops there and a 16-input word select, not synthesized; for those
  widths the argument that the lag does not grow relies on TG2 (at most one flit per cycle from the
  partner), shown by the bench, not proved. A replay that lands in bytes skipped by the RESYNC lag
  limit is recovered only by the nak timer (two errors close together; no test).
- **Testbench front-end model:** in near-end loopback the scoreboard's summary lines keep their
  "A->B" and "B->A" labels (the counts and checks are right). The PLL model treats a link reset
  asserted again before the power-on reset is released as no PLL reset.
- **CI time over both aims after three attempts:** `.ci/run` on 2 idle cores (`taskset -c 0,1`)
  took 101 minutes (196 CPU-minutes), 1 minute over the 100-minute limit and inside CI's
  120-minute stop; on 6 cores 37 minutes against the 30-minute aim on 8 (measured above). The
  earlier figure of about 205 minutes was projected from CPU time on a machine loaded with layout
  and synthesis, which about doubles the CPU time of the same work. The cuts of chapter "Build
  and check flow", "CPU budget" (one seed of the target tests in CI, one Yosys read per
  elaboration target, the unmutated two-die runs of the mutants taken from the test run's pass
  records, ccache for the mutant builds) are in place. Measured since, side by side: clang
  instead of gcc, one class for both dies of a pair and other optimization levels gain nothing,
  no coverage kind is left to drop and no two builds differ by defines alone; none is taken. The
  largest lever left: Verilator's value-change triggers on the AFE interface knobs that the test
  classes write through the virtual interface (18 to 29 % of a seed in perf profiles; cut by
  hand from the generated C++, 13 to 23 % less CPU time for five RF-control seeds), about 10 to
  20 of the 96 CPU-minutes of seeds on 2 idle cores (a projection); taking it needs the knobs
  moved out of the interface and every top-level test run again. The 58 instrumented builds (58
  CPU-minutes) are the rest; that chapter has the figures.
- **Mutant and exclusion anchors:** `scripts/mutants.py` refuses an anchor found more than once
  within its 60-line window, and `scripts/coverage_report.py` an exclusion likewise; four mutant
  rows (m01, m07, m09, m25) and two exclusions name a neighbouring line as well to be unique (m07
  and m09 had been running on other lines of their files before). Ten exclusions have drifted
  from the line numbers their reasons give and are still found by their text.
- **Specification, not recomputed:** the CRC-32C Hamming distance at the F256 length is cited
  from the literature.
