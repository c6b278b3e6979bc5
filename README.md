# Bargello-BDM

Bargello-BDM is a blind-acquisition PSK burst demodulator with cross-burst
Reed-Solomon errors-and-erasures decoding, for railway satellite terminals whose
roof antenna loses the forward carrier at masts, bridges and tunnels. It takes
12-bit complex samples at four samples per symbol (1 to 100 Msym/s on one
400 MHz clock), finds frequency and symbol timing with no preamble, locks to the
unique word of each burst and turns blocked bursts into erasures for the outer
code.

```
 samples[p] ─► ingest ─► derotator ─► matched filter ─┬─► interpolator ─► carrier ─► demapper ─► frame sync ─┐
                 │           ▲                         ├─► blind timing ──┘ recovery   & SNR      & header    │
                 │           │                         └─► frequency search                                    │
                 │           └── acquisition controller and offset store ◄── lock, search and header results   │
                 └─ blocked tag                                                                                 ▼
  m_axis_data ◄── RS decoder ◄── deinterleaver ◄── diversity selector (diversity build) ◄── token stream per path
  m_axis_report, irq_o, AXI4-Lite ◄── registers, counters, interrupts, reports
```

The interface (ports, waveform, framing, registers, report and TUSER layouts)
is specified in `doc/interface.rst`. The design review findings and the tests
that cover them are in `doc/design_review.rst`. Each unit has engineering notes
in `doc/`, and `doc/implementation.rst` describes synthesis and timing.

## Repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog, one module per file, with `.f` file lists (`rtl/bdm.f` is the whole block) |
| `rtl/gen/` | generators of the constant tables committed in `rtl/` |
| `dv/model/` | Python model: channel, floating-point receiver, transaction model of framing and RS |
| `dv/tests/` | cocotb tests with pytest entry points; `cases/` and `fixtures/` hold test inputs |
| `dv/sva/` | checker modules bound to the units |
| `dv/mutants/` | mutant table (deliberate test bugs, applied to a copy only) and its scripts |
| `sw/bgl_bdm_regs.h` | register header for software |
| `syn/` | elaboration, synthesis and timing scripts |
| `doc/` | specification and engineering notes, reStructuredText |

## Running the checks

The test command is

```
make ci
```

It creates `.venv` from `dv/requirements.txt` and runs `make lint`
(`verible-verilog-format --verify` on every SystemVerilog file, then Verilator
`-Wall` and slang on both builds), `make elab` (Yosys with read_slang on both
builds: no latch, combinational loop, undriven or multiply driven net),
`make formal` (the SymbiYosys proofs in `dv/formal/`, see `doc/formal.rst`),
`make mutants` (the mutant rows of the units listed in
`dv/mutants/enabled.txt`), `make test` (every cocotb test not marked as a
target measurement or as regress-only, on builds instrumented for line, branch
and cover-point coverage) and `make coverage` (the merged coverage of that
run, per unit and in total, against 90 % and the cover points of
`doc/test_plan.rst`). It ends with a table of the wall and CPU time of each
stage, taken with `/usr/bin/time`. Verilator, slang, Yosys, SymbiYosys and
Verible must be on `PATH`; `.ci/run` installs the rest and calls `make ci`.
Tests listed in `dv/known_failures.txt` are reported as expected failures,
and proofs listed in `dv/formal/known_failures.txt` as known failures. Any
other failure, a unit under 90 % or a cover point not hit fails the run.

`make regress` runs the whole suite with coverage, as a release does. One test
runs only there, because a shorter test in `make ci` checks the same feature:

| test in `make regress` only | stand-in in `make ci` |
|---|---|
| `dv/tests/model/test_model.py::test_rs_encode_matches_galois[255-32]` | `test_rs_encode_matches_galois[33-32]` (the same p = 32 encoder against galois) and `[255-2]` (a full-length codeword) |

The whole-block models make public only the ports and the signals listed in
`dv/tests/top/bgl_bdm_public.vlt`, which keeps them about six times faster. A
whole-block bench that reads another internal signal adds it there.

The target measurements have their own targets: `make acquisition`,
`make reacquisition`, `make evm`, `make implementation-loss`,
`make diversity-gain`, `make verdict-threshold` and `make targets` (all of
them). `make synth` synthesizes every unit and both whole builds to ASAP7 and
times them at the slow corner. It needs `FLOW_HOME`. It has not been timed as
one run, and its longest top, the whole diversity build, took 11,212 s on a
loaded machine (`doc/implementation.rst`). `make pnr` lays out the units one
after the other with the stock OpenROAD flow (`make pnr UNIT=name` for one),
and `make gate-sim` and `make gate-reset` run the synthesized whole-block
netlist (see `doc/implementation.rst`). `make prove` runs the equivalence
proofs of the mutant rows listed in `dv/mutants/proved.tsv`. It is not part of
`make ci` because its proofs take about 33 minutes.

## Features

| feature | state |
|---|---|
| ingest with DC removal, AGC and a blockage detector with hysteresis, its entry confirmed over two windows and its tag placed from the first | built, unit tests |
| 32-bit NCO derotator, RRC matched filter with four roll-offs | built, unit tests bit-exact against a model |
| cold frequency search with a 256-point FFT on the M-th power | built, unit and path tests |
| 16-carrier offset store with alpha-beta drift learning only from a trusted lock (a unique word with a valid header since the last withdrawal, both loops locked in their tracking gears over a whole update interval), trust kept through a gap short enough to resume, a re-anchor at the first write, the timing rate per carrier, extrapolation over the gap, a restart on a carrier change and register access | built, own bench against the model, controller tests, top-level trust tests in both builds |
| warm search from the stored prediction with the stored modulation order, retry of the other line, at least eight search frames with M = 8, the carrier lock detector held clear while the loop lies outside the searched window, the carrier seed held after a warm start past PHASE_GAP until the first timing estimate, a short gap while settling resumed without a search | built, controller, path and top-level tests, a directed 8PSK warm-return test over 24 seeds |
| Oerder-Meyr blind timing (squared envelope at roll-off 0.20 and 0.35, envelope magnitude at 0.05 and 0.10 unless TIMING.squared selects the squared envelope everywhere) with a two-gear tracker, a cold rate slope clamped by TIMING_RATE, the rate kept per carrier, the held phase used only below PHASE_GAP, cubic Farrow interpolator | built, unit, path and top-level tests at every roll-off |
| carrier recovery with an M-th power seed, a two-gear decision-directed loop and a lock detector with hysteresis | built, unit tests |
| demapper with a log-likelihood reliability weighted by a 64-symbol running Es/N0, erasure on the weighted code, M2M4 Es/N0 per burst | built, unit tests bit-exact against a fixed-point model |
| frame sync, Golay header, descrambling, token stream, burst verdicts at the expected position of the next unique word (verified, slipped, deferred, or unverified by the short-window Es/N0 against a per-modulation VERDICT field when that position is blocked) | built, unit and top-level tests in both builds |
| deinterleaver with two banks, erasure bits and a backstop counted in symbols, erasing a burst with no verdict at an early close | built, own bench |
| RS errors-and-erasures decoder at one byte per cycle | built, own bench |
| diversity selector with skew FIFOs, byte-level choice by likelihood, a verdict vote and timer | built, own bench, top-level tests of the diversity build for every single-path top-level test, the reacquisition corner tests with staggered and one-path blockages, selection gain measured at all eight pairs of `make diversity-gain` on `b8496c1` |
| registers, counters, interrupts, report stream with selection reports and burst verdicts | built, top-level tests |
| single-path and diversity builds from samples to decoded bytes | run end to end in the top-level tests |
| acquisition trials during long blockages | built, unit and path tests |
| formal proofs at small sizes: `bgl_fifo`, AXI4-Lite, report stream and selector input proved; deinterleaver, selector and RS decoder bounded | built, `make formal` in `make ci` (`doc/formal.rst`) |
| line, branch and cover-point coverage of the CI test run against the test plan | built, the test stage of `make ci` runs instrumented builds and `make coverage` reports them (`doc/test_plan.rst`) |
| unit-by-unit layout on ASAP7 and gate-level checks of the synthesized netlist, with size parameters for the RS decoder (PARITY_CAPACITY), the FFT (DATA_WIDTH) and the selector (BYTE_DEPTH), and the search accumulator as a module of its own | built, `make pnr`, `make gate-sim` (cells inlined from their Liberty functions), `make gate-reset`; four units laid out, two more routed globally, both gate-level targets passed on one netlist |

## Measured results

| figure | target | result | make target |
|---|---|---|---|
| cold acquisition at Es/N0 6 dB, BPSK and QPSK, M_acq = 4, five offsets | at most 2,048 symbols | path bench 1,459 to 1,555 symbols (`path::acquisition_bpsk_6db`, `acquisition_qpsk_6db`); whole block 1,457 to 1,550 (`top::cold_bpsk`, `cold_qpsk`); both recorded on the RTL of `710b022` and not since (`doc/acquisition.rst`) | `make acquisition` (path bench), `make targets` (whole block) |
| cold acquisition at Es/N0 6 dB, 8PSK, M_acq = 8, five offsets | at most 2,048 symbols | missed (listed). Path bench 2,611 to 4,595 symbols, or no lock (`path::acquisition_8psk_6db`; no record of that run is in the tree); whole block on `fb54947` 2,833 symbols on the right line at one offset, false locks on a wrong line after 3,185 to 4,435 at three, no lock at one (`top::cold_8psk`) | `make acquisition` (path bench), `make targets` (whole block) |
| lowest Es/N0 at which 8PSK with M_acq = 8 acquires cold within 2,048 symbols at all five test offsets | (reported) | 10 dB (9 dB misses one offset) | `make acquisition` |
| reacquisition after 10 ms, 100 ms, 1 s and 2 s gaps, signal 30 dB down with the noise going on, a random timing phase after each gap and the channel's own drift (300 Hz/s, and 12 FCW per tick in the stress run), both locks after the return, worst path | at most 256 symbols | On `6985a02`, seed 1, 28 of the 54 runs (all 24 nominal runs, both stress runs and the two 1 Msym/s dead-input runs). At 1 Msym/s met in every run but single-path BPSK: single-path QPSK at the four roll-offs 192 to 253 symbols, 8PSK 194 to 196 (dead input 193 to 226), BPSK 197 to 224 and 302 at the 1 s return (missed); diversity QPSK 197 to 229, 8PSK 195 to 229 (dead input 194 to 227), BPSK 203 to 256. At 100 Msym/s met for single-path BPSK (208 to 240) and 8PSK (209 to 242) and diversity QPSK 0.35 (212 to 246) and 8PSK (211 to 243); missed for single-path QPSK at every roll-off (369, 369, 401 and 465 at the 10 ms return, 243 to 275 at 100 ms), diversity QPSK 0.05 to 0.20 (278 at the 100 ms return) and diversity BPSK (264 and 268). No return went cold, but diversity path 1's warm search failed at five returns with predictions within 1.4e-5 Rs. Worst of the runs with the noise through the gap: 465. The 24 seed-2 runs and the two 100 Msym/s dead-input runs were not made, and no run was made on the RTL after `6985a02` (the warm window lock clear, the eight-frame warm search with M = 8, the store's boundary rule and the acquisition count at 1,000 symbols) | `make reacquisition` |
| first whole burst after each return decoded with no erasures beyond the blocked bytes | every burst | 107 of the 112 returns of the 28 runs on `6985a02`. Not clean: single-path QPSK 0.05, 0.10 and 0.35 after the 10 ms return and 8PSK after the 2 s return, all at 100 Msym/s, and diversity QPSK 0.10 after the 10 ms return; in the diversity 8PSK run at 100 Msym/s three later bursts were lost after path 1's failed warm searches | `make reacquisition` |
| return outside the stored window (the carrier three warm windows from the prediction), QPSK 12 dB | a failed warm search, then a cold search that locks within 2,048 symbols of its start | one warm failure, one cold acquisition, no carrier lock during the warm search, both locks 1,340.5 symbols after the cold search starts (2,580.5 after the return) | `make test` (`top::return_outside_window`) |
| 8PSK warm return, Es/N0 14 dB, 100 Msym/s, stored prediction within 1e-3 Rs, 96 returns over 24 seeds | line found by the warm search, both locks within 256 symbols | line found in 96 of 96 (60 of 96 with one frame, before the eight-frame search), result 753 to 817 symbols after the return; both locks within 256 symbols in 86 of 96 (median 210.75, worst 596.75), first whole burst clean in 92 of 96; nine seeds listed | `make targets` (`top::warm_return_8psk_s1` to `s24`; `s3` in `make test`) |
| weight of the first bytes after reset and after restarts | the filled estimate from the first payload byte | 0 of 16 bytes erased at 30 dB with DEMAP 184 (single-path), and 0 of 16 bytes taken from the 7 dB path against a 12 dB path (diversity), within the model's range, in each first burst | `make test` (`top::first_burst_weight_erasure`, `diversity/top::first_burst_weight_selection`) |
| cold timing and carrier lock at roll-off 0.05 and 0.10, QPSK at 6 dB, top level | at most 2,048 symbols | 1,460.25 and 1,459.25 symbols | `make test` (`top::timing_cold_rolloff_*`) |
| warm relock 100 ms after a blockage at roll-off 0.05 and 0.10, QPSK, top level, timing phase kept through the gap | at most 256 symbols | 182 and 185 symbols (diversity build 182/183 and 185/184) | `make test` (`top::timing_warm_rolloff_*`) |
| relock with TIMING.squared = 1 (the squared envelope at every roll-off), QPSK 8.5 dB, timing unit, after a 600-symbol gap | (reported) | roll-off 0.05, L = 512: cold lock 330, relock 136 symbols; roll-off 0.10, L = 256: 170 and 73 (with the magnitude 202/72 and 138/73) | `make test` (`timing::warm_r005_squared`, `warm_r010_squared`) |
| warm relock at roll-off 0.05, 20 returns, QPSK 8.5 dB, timing bench | at most 256 symbols | 20 of 20, median 73, worst 136 | `make targets` (`timing/bench::warm_rate_r005`) |
| warm relock at roll-off 0.10, 20 returns, QPSK 8.5 dB, timing bench | at most 256 symbols | 20 of 20, median 73, worst 73 | `make targets` (`timing/bench::warm_rate_r010`) |
| cold timing rate after a cold start, QPSK 6 dB, every roll-off, three seeds, span 2,048 symbols, against a 50 ppm clock | (reported) | rate error +50 ppm at the gear change in all 12 runs (the tracking gear starts from the held rate, gear change 106 to 266 symbols after the cold start); -12.1 to +1.6 ppm once the slope lands; timing error 512 symbols after the gear change -0.019 to +0.237 samples | `make targets` (`timing/bench::rate_cold_6db`) |
| carrier lock drops of a locked loop, QPSK and BPSK 6 dB, 8PSK 14 dB, register reset counts (enter 1, leave 8) | none | none in 4,752, 4,752 and 1,752 windows | `make targets` (`carrier/bench::lock_missed_default`) |
| offset store drift learned under the trust rule, 1,200 FCW per tick at STORE U = 4 and beta 3, top level | (reported) | 1,054 to 1,512 FCW per tick before the gap, single-path and diversity | `make test` (`top::drift_learned_then_long_gap`, `return_onto_selected_carrier`) |
| symbol errors with unequal Es/N0 per path (QPSK 9.0 and 10.5 dB), diversity build | fewer than either path | 25 (path 0), 1 (path 1), 0 (selected) | `make targets` (`diversity/top::unequal_esn0`) |
| RS symbol errors summed over 3 seeds of 48 codewords of RS(64,32), path 0 alone / path 1 alone / selected, diversity build, on `b8496c1`: QPSK 7 and 7 dB; 7 and 9; 6 and 10; 8PSK 12 and 12; 11 and 14; QPSK 7 and 9 with erasure below reliability 136; 8PSK 12 and 12 with erasure below 136; QPSK 11 and 8 with a 6 dB fade of path 0 over a quarter of each payload and no blockage flag | selected fewer than the better path alone, in every pair | 973/924/348; 884/160/65; 1,604/75/50; 812/821/308; 1,355/170/106; 2,989/610/161; 2,890/2,867/746; 650/443/106. Met in every pair and in every seed (per seed the selected stream has 14 to 267 against the better path's 20 to 930). The results file of that run is not in the tree. `bgl_div_select.sv` has changed since only in `f7964be`, which made the skew FIFO depths parameters and derived the force levels from them; at the defaults that the block uses, the depths (192 bytes, 16 entries), the force levels (176 and 12) and the timeout clamp (160 bytes) are the same as before. The paths ahead of the selector have changed since, and the pairs were not run again (`doc/selector.rst`) | `make diversity-gain` |
| stored drift before each gap in the stress run (12 FCW per tick at 1 Msym/s, 240 ms of learning), and the frequency error of the prediction at each return | within 1.05 FCW per tick (a quarter of the warm window's half-width over 2 s) | on `6985a02`: single-path 10.974 to 11.580 FCW per tick (met), diversity path 0 11.447 to 12.018 and path 1 10.762 to 11.421 (missed by 0.19 before the 2 s gap, listed); prediction errors down to -2.3e-3 Rs; every return warm, both locks within 196 to 200 symbols. In the nominal runs the stored drift is 0 against 0.0032 FCW per tick at 100 Msym/s (prediction errors within 5.6e-5 Rs) and -1.24 to +1.84 against 0.322 at 1 Msym/s (prediction errors up to 2.4e-3 Rs) | `make reacquisition` (`reacq-qpsk_r020_1m_s1_stress`, `reacq_div-qpsk_r020_1m_s1_stress`) |
| two 2 s gaps a few hundred milliseconds apart under the stress drift, and a second 2 s gap 30 ms after a return at 1 Msym/s, both returns warm | at most 256 symbols | stress: single-path 198.75 and 195.75 (stored drift 11.41 and 11.88 against 12), diversity build with staggered blockages 199.75/198.75 and 195.75/196.75; 30 ms: single-path 197.75 and 200.75, diversity 197.75/194.75 and 200.75/195.75; run one by one on the tree of the store's boundary rule before the merge with the warm window lock clear and the eight-frame search | `make targets` (`top::trust_two_long_gaps_stress`, `top::trust_second_gap_after_30ms` and their diversity forms) |
| EVM against the floating-point receiver at Es/N0 30 dB (QPSK) | -40 dB | -73.7 dB | `make evm` |
| implementation loss at SER 1e-2, QPSK | 0.5 dB | 0.07 dB | `make implementation-loss` |
| implementation loss at SER 1e-2, 8PSK | 0.5 dB | 0.22 dB | `make implementation-loss` |
| share of bursts with a blocked next unique word passed unverified, 400 bursts per point, half of them with a 2 pi/M slip forced in their last symbols, at the VERDICT reset values, with the carrier lock detector held over a payload of unknown modulation | clean bursts pass at the lowest Es/N0, slipped ones do not | clean: BPSK 6 dB 1.000, QPSK 8.5 dB 1.000, 8PSK 14 dB 1.000, and 0.010 to 0.020 at 3 dB below; slipped: 0.990, 0.995 and 0.995, about as often as clean ones (listed); at least 195 of 200 planned bursts per point got a blocked-UW verdict | `make verdict-threshold` |
| carrier loop noise bandwidth, acquisition and tracking gears | within 10 % | -1.1 % and +0.2 % | `make targets` |
| timing loop noise bandwidth, both gears, L = 256 at 10 dB | within 10 % | +0.1 % and 0.0 % (after the cold slope change) | `make targets` (`timing/bench::bandwidth_*`) |
| derotator worst spur over 8 FCWs | below -80 dBc | -100.2 dBc | `make targets` |
| RS decoder throughput at n = 33, p = 32 and n = 255 | 1 byte per cycle | 1.000 byte per cycle | `make test` |
| setup slack at 2,500 ps, slow corner, before layout | no negative slack | +575.9 ps, whole single-path block (481,766 cells, 92,341 um2, no latch, no memory over 4,096 bits) on `6985a02`, before the warm window lock clear, the eight-frame warm search and the store's boundary rule, whose units alone give `bgl_offset_store` +854.2 ps (23,443 cells) and `bgl_acq_ctrl` +735.8 ps (3,377 cells) on the final RTL; +688.6 ps, whole diversity build (880,427 cells), on an older tree (the run on `6985a02` was stopped in abc after two and a half hours); reduced layout tops RS decoder 33,718 cells (+1,364.2 ps), FFT 34,155 (+1,098.4 ps), selector 32,082 (+970.9 ps), `bgl_freq_accumulator` 28,557 (+829.7 ps), `bgl_freq_power` 18,740 (+973.8 ps) (`doc/implementation.rst`) | `make synth` |
| whole single-path netlist from unknown state through reset, Icarus with the ASAP7 cell models | every control output known | known from the last reset cycle for 512 cycles on the netlist of `6985a02` (481,766 cells, 3 min 46 s, 5.3 GB) and of `c6fd274`, all 17 output ports checked and every data output under its valid | `make gate-reset` |
| whole single-path netlist decoding a burst stream end to end, Verilator with every cell inlined from its Liberty function | one top-level test passes | `stream_dense` (a cold start and the frames after it, about 41,800 cycles) passes on the netlist of `6985a02` (481,766 cells) in 39 minutes at 3.2 GB, most of it the build; it also passed on the netlist of `c6fd274` | `make gate-sim` |
| layout at 2,500 ps, slow and fast corner | no negative setup or hold slack, no DRC, every net routed | `bgl_acq_ctrl` (4,153 cells, RTL of `978b786`): setup +766.8 / +1,435.8 ps, hold +26.4 / +5.1 ps (slow / fast); `bgl_deinterleaver` with eight macros (9,467 cells): setup +641.1 / +1,683.7 ps, hold +83.1 / +11.7 ps; `bgl_regs` (9,501 cells, RTL of `c6fd274`): setup +1,186.4 / +1,439.6 ps, hold +62.2 / +16.4 ps; `bgl_derotator` (13,345 cells): setup +617.7 / +1,377.9 ps, hold +85.7 / +24.5 ps; all four with no DRC and every net routed. After global routing only, on `6985a02`: RS decoder at PARITY_CAPACITY 14 with three register files (34,769 cells, 41 % utilization) setup +989.1 ps, worst hold +1.7 ps (fast corner, into a register file); FFT at DATA_WIDTH 11 (37,050 cells, 36 %) setup +898.7 ps, hold +22.0 ps; neither finished detailed routing. No other unit has a layout | `make pnr` |
| line and branch coverage of the `make ci` test run, per unit and whole block | 90 % | whole block 99.3 % of lines and 99.0 % of branches on `a4d0fa1`; lowest units the selector (96.6 % / 95.0 %), the registers (99.4 % / 96.5 %) and timing (97.4 % / 98.8 %); three constant functions excluded (`dv/coverage_exclusions.txt`) | `make ci` (`make coverage`) |
| cover points of the test plan | every one hit | 98 of 98 | `make ci` (`make coverage`) |
| formal proofs | every proof passes, bounded ones state their depth | 10 of 10 pass: six proved, deinterleaver to depth 24, selector to depths 24 and 11, RS decoder to depth 34; 3.2 CPU-minutes in the `make ci` run on `a4d0fa1`, 4.1 in the run of `doc/formal.rst` | `make formal` |
| `make ci` (lint, elab, formal, 54 mutant rows, 482 tests on instrumented builds, coverage report) on a clean clone with an empty HOME, eight cores | at most 30 minutes (the requirements' half hour) and 200 CPU-minutes (`doc/test_plan.rst`) | 21.8 minutes and 147.8 CPU-minutes, both met, on `a4d0fa1` (the whole `.ci/run` 22.6 minutes and 148.5 CPU-minutes, beside one synthesis job on one core): tests 99.8, mutants 42.3, formal 3.2, elab 1.3, lint 0.8, coverage 0.4; 480 tests passed and 2 listed failures were xfail (`doc/test_plan.rst`, Measured make ci) | `make ci` |

The EVM and implementation loss were measured after the timing rate change and
before the likelihood weight and the verdict changes. The carrier loop
bandwidth and the spur were not measured again.

## Known issues

| issue | reason |
|---|---|
| 8PSK cold acquisition at Es/N0 6 dB misses 2,048 symbols | the eighth-power line is too weak there (design review R1); `acq_search::search_8psk_6db`, `top::cold_8psk` and `path::acquisition_8psk_6db` are listed failures. It meets 2,048 symbols from 10 dB (`make acquisition`, `path::acquisition_8psk_sweep`). |
| cold timing rate | the tracking gear starts a cold acquisition from the rate held at the restart (0 ppm after reset), because no slope over the 105 to 585 symbols before a cold lock is better than about 900 ppm at 6 dB (computed in `doc/timing.rst`, Slope span). The measured slope replaces it 4,217 to 4,553 symbols after the cold start, and a blockage before that abandons it, after which the rate is learned by the loop alone. At 6 dB the tracking gear's own rate wanders by 30 to 44 ppm RMS at roll-off 0.35 (L = 128). Both figures come from `make targets` (`timing/bench::rate_cold_6db`) |
| timing envelope at roll-off 0.05 and 0.10 | the requirements name a squared-envelope (Oerder-Meyr) estimator. With it a return past PHASE_GAP at roll-off 0.05 relocked after up to 330 symbols (QPSK 8.5 dB, 1 Msym/s, `make reacquisition`, `top::qpsk_r005_1m_s1` on the RTL before the magnitude envelope), because three 64-symbol estimates that agree within 1/4 sample come late when each spreads by 0.8 samples. The estimator therefore takes the envelope magnitude at 0.05 and 0.10 at reset, which departs from the requirements' wording, and TIMING.squared = 1 brings back the squared envelope at every roll-off. No reacquisition run was made with TIMING.squared = 1. At L = 512 a return whose held phase is more than 1/4 sample off now relocks on the third estimate (201 symbols in `timing::warm_r005_bpsk`, 136 before) |
| carrier seed wait | a warm start past PHASE_GAP holds the carrier for 80 symbols so that its seed follows the first timing estimate. It moved the lock by 7 to 10 symbols at most returns and by -40 to +39 symbols at some (single-path seed-1 runs of `make reacquisition` against the runs before it, `doc/acquisition.rst`, Warm reacquisition). On the RTL of `99e0367` 8PSK returns locked in 196 to 242 symbols and BPSK ones in 197 to 224 (302 at one, listed), with little margin to 256 (`make reacquisition`, `top::8psk_r020_1m_s1`, `top::8psk_r020_100m_s1`, `top::bpsk_r020_1m_s1`). At 8PSK 14 dB and 100 Msym/s the seed itself leaves up to 4.1e-3 Rs after a warm start, more than the prediction's error in 26 of 96 returns, so 10 of 96 returns lock after 256 symbols (up to 596.75) and 4 of 96 first whole bursts are lost, one with a slip (`make targets`, `top::warm_return_8psk_s1` to `s24`, nine seeds listed); the seed now keeps the integrator on a warm start (RTL of `5893af5`), after which seven of those nine seeds pass, while returns whose written prediction is 8.5e-4 to 9.1e-4 Rs off lock after 272.75 to 274.75 symbols in seeds 8, 13 and 22 and seed 6 still loses frame 11 (four seeds listed); ending the wait on the first timing estimate was not tried |
| blockage entry over two windows | a blockage enters only after two windows below the threshold, with the tag placed from the first, which adds 64 samples (16 symbols) of latency through ingest, and a gap shorter than about two windows at the entry ratio (112 samples at reset with no noise in the gap, 81 at the reacquisition bench's BPSK 6 dB setting, both computed from the entry ratio in `doc/frontend.rst` and not measured) is not tagged, so its symbols reach RS as errors. A tagged stretch over a header or unique word still costs the burst (a frame at D = 1) |
| carrier lock detector held over a payload of unknown modulation | after a blocked unique word or a failed header the payload runs with M = 8 and the lock detector skips it, so a carrier loss without a blocked tag in that stretch is seen only after the miss limit sends frame sync back to hunting, and the offset store may learn from the M = 8 loop's integrator in a lost burst (not measured) |
| 8PSK warm search | a warm search with M = 8 takes at least eight frames whatever SEARCH holds, because one frame found the line in only 60 of 96 returns at 14 dB (`top::warm_return_8psk_s1` to `s24`). Its result comes 753 to 817 symbols after the return, so the first learning of the store and the FCW step of the result come about 450 symbols later, inside the first whole burst after the return. A separate warm frame count would be cleaner. A warm search that finds nothing is followed by a cold search at M_acq, which at 4 holds no line for 8PSK |
| false carrier lock inside the warm window | with enter 1 a single window above 0.25 locks a loop that still slips a fraction of a window off, and the tracking gear taken on it in ACQ_WARM stops the pull-in. The lock clear covers only a loop outside the window, and an 8PSK return between half a window and a window off can be left that way (reasoning, not tested) |
| noise-return trust case, diversity build | `diversity/top::trust_noise_at_tunnel_mouth_staggered` needs both paths locked on the noise for one update interval. With the phase-only warm seed (RTL of `5893af5`) path 1 holds both locks in 2 cycles against 481 before, mostly without the timing lock, so the case's precondition fails (listed); its entry stays unchanged, and path 0 and the single-path case pass. Not traced |
| wrong-line trust case, diversity build | `diversity/top::trust_wrong_line_staggered` needs both paths locked Rs/8 off the carrier after a warm search onto the neighbouring eighth-power line. With the eight-frame warm search and the warm window lock clear, path 1 holds both locks in only 1,032 of 8,000 cycles and its loop ends 0.117 Rs off, so the case's precondition fails (listed); its entry stays unchanged and no frame lock comes, and the single-path case passes. Not traced |
| held phase through short gaps | PHASE_GAP (20 ticks, from the 30 ppm of tracked rate error that `make targets` measured in `timing/bench::rate_cold_6db` before the slope over two spans, while the same test now measures up to 44 ppm at 6 dB, which would give 14 ticks) is below GAP (100 ticks), so a gap between the two resumes in the tracking gear and trusts the held phase fully, though 100 us at 100 Msym/s and 30 ppm moves it 1.2 samples (computed). A gap limit in milliseconds needs a rate averaged over seconds, which is not built. An offset store entry written by software keeps rate 0. A cold rate measurement abandoned by a blocked symbol is not retried until the next cold start |
| reacquisition runs | 28 of the 54 runs of `make reacquisition` were made on one RTL (`6985a02`, seed 1): the 24 seed-2 runs and the two 100 Msym/s dead-input runs were not, because a 100 Msym/s run takes 40 to 90 minutes of wall time beside other jobs and the whole set did not fit in the machine time left after the layouts, and no run was made on the RTL merged after it. Misses on that RTL, listed with their figures in `dv/known_failures.txt`: diversity QPSK 0.05 to 0.20 at 100 Msym/s, path 0 at 277.75 symbols after the 100 ms return in all three (at 0.20 the same carrier seed cause as below; with the phase-only warm seed path 0 locks within 213.75 symbols there, but frame 125 is lost after a slip on path 1 that follows its failed warm search, not traced); diversity BPSK at 100 Msym/s (264 and 268); single-path BPSK at 1 Msym/s (302 at the 1 s return); the first burst after the 2 s return of single-path 8PSK at 100 Msym/s erased whole with a slip; and on diversity path 1 five warm searches that failed with predictions within 1.4e-5 Rs, with three bursts lost after them in the 8PSK run (the eight-frame search with M = 8 came after these runs, so its effect on them is not measured). Single-path QPSK at 100 Msym/s, whose 10 ms return locked after 369 to 465 symbols on that RTL with its first burst lost at three roll-offs, was traced to the carrier seed's block rate (`doc/acquisition.rst`, Warm reacquisition). With the phase-only warm seed (RTL of `5893af5`) the four roll-offs lock within 206.75 to 211 symbols at every return, all warm, with every first burst clean and no slip (`reacq-qpsk_r005_100m_s1` to `reacq-qpsk_r035_100m_s1`). The bench counts the locks seen during a warm search that then fails as the return's lock, and it passes a run whose returns are all cold. With the noise going on, the reset blockage thresholds cannot see a 30 dB drop at BPSK 6 dB or QPSK 8.5 dB, so the bench sets BLOCK_THRESHOLD from the Es/N0. The scoreboard can match a failed strict frame to a later lenient frame of the same code, so the lost-frame lists of two runs are longer than the decoder's failure counts |
| offset store learning | the reset gains and interval (U = 10, alpha 1, beta 7) and the stale limit of 2.1 s come from a derivation in the acquisition notes (a drift error of 0.195 FCW per tick at one sigma), not from a measurement of the whole block. A bench that compresses the tick must set a short STORE interval, because an entry is first written one interval (1,024 ticks at reset) after the first accepted unique word. With 24,000 symbols of learning before the first gap the stress trust test stored 4.2 against 12 FCW per tick (`make targets`, `top::trust_two_long_gaps_stress`), so the bench now gives 240,000 symbols (0.24 s, past the 0.2 s the derivation needs), and `top::trust_two_long_gaps_stress` (target) passes with it. An update whose lock falls in the cycle of the tick that ends its interval is not written, and every write carries the count of its own tick whatever the tick spacing (`top::trust_lock_drop`, `diversity/top::trust_lock_drop_staggered` pass). A restart, gear drop or carrier change in exactly that cycle is covered by the rule and the checker but by no directed test. In the diversity corners with one path blocked the tick is compressed over that path's gap while the other path is in traffic, so the unblocked path learns under ticks a few cycles apart, which a terminal never sees. At 1 Msym/s the nominal runs do not learn the drift of 0.32 FCW per tick (the stored value wanders from -1.24 to +1.84 over the returns of the 1 Msym/s runs of `make reacquisition` on `6985a02`, and the diversity stress run misses its bound on path 1), because each return adds a re-anchor and at most one alpha-beta step; at 100 Msym/s the stored drift stays 0. The store's shifts and the prediction round toward minus infinity, not to even |
| unverified verdicts | VERDICT has one field per modulation (reset 0x00412414: BPSK 3.8, QPSK 6.8, 8PSK 12.2 dB), set from measured shares (`make verdict-threshold`). At the same Es/N0 a burst with a 2 pi/M slip before a blocked unique word passes unverified about as often as a clean one, because the decision-directed estimate does not move with the slip, so such a slip reaches RS as byte errors, and beyond p/2 of them a wrong codeword can leave unflagged. A slip check on the carrier loop's own phase (its phase against the line of its integrator over 256-symbol windows) was built and measured and not kept: a forced step of exactly 2 pi/M does not move a decision-directed loop, so the check never saw the slips of the verdict bench, and at a threshold of 7/16 of 2 pi/M it refused 8 of 200 clean BPSK bursts at 6 dB as it refused 9 of 200 slipped ones (`make verdict-threshold` with `BGL_VERDICT_SLIP=7`, on RTL with the check, which is not in this tree). A gap that leaves the noise at these Es/N0 is not tagged by the reset BLOCK_THRESHOLD, so its verdict is deferred to the next unique word found (not measured). A restart before the verdict point uses the same rule whatever its cause, a partly blocked unique word that is missed counts as blocked, and PATH_SLIPS does not count slips given by the quality rule. At BPSK 3 dB, 3 clean and 5 slipped planned bursts still get no blocked-UW verdict (`make verdict-threshold`, not traced) |
| running Es/N0 estimate | it is decision-directed, so it reads high at low Es/N0 (noise alone shows about 2 dB for QPSK and 9 dB for 8PSK, not measured by a make target), noise alone saturates the quality code (mask bit 31), the neutral weight assumes the AGC target of 8192, and up to five symbols inside carrier recovery at a reseed are summed after it |
| model receiver | the floating-point receiver of `dv/model` sums the running Es/N0 estimate over payload symbols only, while the specification (and the design) sums every unblocked symbol, the unique word and header included. Only `model::test_blind_receiver_decodes_stream` uses it, with no erasure threshold, and the bit-exact demapper model used by the weight tests follows the specification |
| diversity selector limits | the skew FIFOs hold 192 bytes (not 256), because 256 bytes with their erasure bit and reliability exceed 4,096 bits. A slipped copy shown at a unique word that supplied any byte erases the whole burst, also when the slip comes from a path whose loop ran on noise through a fade. Bytes of an unverified copy, or of a copy slipped with no unique word to show it, pass unchecked when the other copy is verified. Once one copy's verdict is in, the other copy's verdict is given up 104 symbols after the burst's end, and the bytes taken from that copy pass without a slip check. The 104-symbol limit rests on the verdict latencies of one QPSK trace at 100 Msym/s (52 and 157 symbols in `diversity/top::one_path_frame_blocked`, `make test`). A header error that passes the CRC is caught only when the other path decoded the same burst. We have not shown whether paths at one byte in eight cycles ever reach the input drops and cuts of a full FIFO |
| deinterleaver backstop | in the single-path build a frame whose input samples stop altogether is closed only by the next frame or a reset, and in the diversity build only when the samples of both paths stop. When path 0's samples stop, path 1's symbols stand in after 1,024 cycles, so the backstop runs out up to 1,024 cycles of symbols late (256 symbols at 100 Msym/s). A burst that has no verdict when its frame closes early is read as erased |
| mutants | no survivor is open and all 54 rows run in CI. M24 and M25 take the two waivers by reading, not by proof. M16, M38 and M42 are proved equivalent with eqy by `make prove`, which is outside CI. M58 (a bit of the likelihood weight's energy sum that the symbol spacing keeps clear) is shown equivalent over the reachable states by a SymbiYosys induction proof, not by eqy or mcy, which the requirements name, because eqy takes the matched registers as free inputs. No row was drawn from the timing rate, offset store, controller or verdict threshold logic, nor from the two-window blockage entry, the carrier seed wait, the timing envelope, the held lock detector, the warm window lock clear, the eight-frame warm search or the store's stamp and boundary rule added last. Rows whose lines moved with these changes were moved to the line that holds their text, and `make prove` was not run again after `bgl_regs.sv` changed under M38. Until the line check, M01, M06 and M32 ran on another line holding the same text; on their own lines they are killed |
| formal proofs are partly bounded | the deinterleaver, selector and RS decoder proofs are bounded at small sizes with stand-ins (a tracked RAM word, skew FIFOs of 4 entries, a free multiplier and buffer). Pauses in the token streams, the backstop, the verdict limit, overflow, the 16-entry control FIFO at its own depth and decoded values are not proved (`doc/formal.rst`) |
| coverage | every unit is above 90 % and every cover point of the plan is hit, from the test stage of `make ci`; three constant functions evaluated at elaboration are excluded (`dv/coverage_exclusions.txt`). The offset store's drift saturation point and three saturation sites were hit in ordinary cold path runs because Verilator can take a clock edge on the random start-up state before reset; the store and saturation cover modules now count from the first reset, and the frame, path, register, report, interrupt, deinterleaver, selector, RS and top cover modules still count from the start |
| layout (`make pnr`) | `bgl_acq_ctrl` (of an earlier controller, fast-corner hold +5.1 ps and reset removal +14.3 ps, thin), `bgl_deinterleaver` with its eight macros, `bgl_regs` (from `c6fd274`, before the TIMING.squared field) and `bgl_derotator` finished. On `6985a02` the RS decoder's detailed routing was killed by signal 9 a quarter of the way through its first pass (8.3 GB, 53 minutes into the router, with the machine's memory taken by other runs), and the FFT's was stopped halfway through its first pass (1,003 violations open, 9 GB) to keep the machine for CI; both are first attempts, with only their global-route figures. The matched-filter rail, the demapper, the accumulator, the selector, the power unit, timing, interpolator, offset store, frame sync, carrier recovery, ingest and report have no layout: at about 10,000 cells per hour of a loaded machine the remaining 260,000 cells did not fit in the machine time. The reduced FFT's twiddle multiplies are 11 by 16 bits, so its layout would be optimistic there, the search control left in `bgl_freq_search` is in no layout, the reduced tops run no test of the suite, and the matched-filter rail would be laid out at 10-bit samples and coefficients only |
| gate-level checks | both targets pass on the netlist of `6985a02`, which is before the last RTL changes (the warm window lock clear, the eight-frame warm search and the store's boundary rule have no netlist run). The C++ compile of `make gate-sim` takes about 35 minutes with two jobs. Verilator is two-state, so unknown values are checked by `make gate-reset` only, and the two targets use different cell models (the Liberty functions of the slow corner, and the typical Verilog models). The frames decoded by the netlist were scored against the model, not compared with an RTL run of the same stimulus |
| whole builds not run again after the last RTL changes | the single-path build was synthesized on `6985a02`, before the warm window lock clear, the eight-frame warm search and the store's boundary rule (those units alone were synthesized on the final RTL), and the diversity build on an older tree, because its run on `6985a02` was still in abc when it was stopped |
| carrier lock detector | it cannot reject the wrong line of an eighth-power search (M = 8 does not see a turn of 2 pi/8 per symbol), so the unique word has to; with enter 1 noise holds a false lock in about 8 % of the windows (`make targets`, `carrier/bench::lock_false_rates`) |
| CI time | `make ci` took 21.8 minutes and 147.8 CPU-minutes on eight cores with coverage, inside the test plan's 200 CPU-minutes, so on two cores it needs at least 74 minutes. The mutant stage runs instrumented and is the second largest (42.3 CPU-minutes); M25 still runs all ten RS tests. The order of the tests comes from a committed duration table (`dv/tests/durations.json`) that goes stale as tests are added, and the tests added last are not in it |
