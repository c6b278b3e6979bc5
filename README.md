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

The ports, framing and registers are specified in the Bargello-BDM interface
specification. The engineering notes of each unit, the design review, the test
plan and the implementation notes are in `doc/` as well.

## Repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog, one module per file, with `.f` file lists (`rtl/bdm.f` is the whole block) |
| `rtl/gen/` | generators of the constant tables committed in `rtl/` |
| `dv/model/` | Python model: channel, floating-point receiver, transaction model of framing and RS |
| `dv/tests/` | cocotb tests with pytest entry points, and their inputs in `cases/` and `fixtures/` |
| `dv/sva/` | checker modules bound to the units |
| `dv/mutants/` | mutant table (deliberate test bugs, applied to a copy only) and its scripts |
| `sw/bgl_bdm_regs.h` | register header for software |
| `syn/` | elaboration, synthesis and timing scripts |
| `doc/` | specification and engineering notes, reStructuredText |

## Features

- Ingest with DC removal, AGC and a blockage detector that tags blocked samples.
- 32-bit NCO derotator and RRC matched filter with four run-time roll-offs.
- Cold frequency search with a 256-point FFT on the M-th power.
- 16-carrier offset store, learned from a trusted lock, and a warm search around its prediction.
- Oerder-Meyr blind timing with a two-gear tracker and a cubic Farrow interpolator.
- Carrier recovery with an M-th power seed, a two-gear decision-directed loop and a lock detector.
- Demapper with a log-likelihood reliability, erasures and an M2M4 Es/N0 per burst.
- Frame sync, Golay header and a verdict for every burst at the next unique word.
- Deinterleaver over 1 to 16 bursts and an RS errors-and-erasures decoder at one byte per cycle.
- Diversity build with a byte-level selector between the two paths.
- AXI4-Lite registers, counters, one interrupt and a per-burst report stream.

## Running the checks

The test command is

```
make ci
```

It creates `.venv` from `dv/requirements.txt` and runs `make lint`, `make elab`,
`make formal`, `make mutants`, `make test` (on builds instrumented for
coverage) and `make coverage`.
Verilator, slang, Yosys, SymbiYosys and Verible must be on `PATH`; `.ci/run` installs the rest and calls `make ci`.
Tests listed in `dv/known_failures.txt` are reported as expected failures,
and proofs listed in `dv/formal/known_failures.txt` as known failures. Any
other failure, a unit under 90 % or a cover point not hit fails the run.

`make regress` runs the whole suite, as a release does, and `make targets`
runs every target measurement. `make synth` synthesizes the units and both
builds to ASAP7, `make pnr` lays out the units, and `make gate-sim` and
`make gate-reset` check the single-path netlist. These need `FLOW_HOME`.
`make prove` runs the equivalence proofs of the mutant rows.

## Measured results

The unit notes give the conditions of each figure. "Not recorded" marks a
figure that was recorded without its commit.

| figure | target | result | make target | commit |
|---|---|---|---|---|
| cold acquisition, BPSK and QPSK at 6 dB, five offsets | 2,048 symbols | 1,457 to 1,550 symbols (path bench 1,459 to 1,555) | `make targets` (`top::cold_bpsk`, `cold_qpsk`), `make acquisition` | `710b022` |
| cold acquisition, 8PSK at 6 dB, M_acq = 8 | 2,048 symbols | missed, 2,833 at one offset, false locks after 3,185 to 4,435 at three, none at one | `make targets` (`top::cold_8psk`) | `fb54947` |
| reacquisition after 10 ms to 2 s gaps, both locks | 256 symbols | 28 of 54 runs made, missed by single-path BPSK at 1 Msym/s (302) and, at 100 Msym/s, single-path QPSK (up to 465), diversity QPSK at three roll-offs (278) and BPSK (268) | `make reacquisition` | `6985a02` |
| first whole burst after each return decoded clean | every burst | missed, 107 of 112 returns | `make reacquisition` | `6985a02` |
| return outside the stored window | cold lock within 2,048 symbols | 1,340.5 symbols after the cold search starts | `make test` (`top::return_outside_window`) | not recorded |
| 8PSK warm returns at 14 dB | 256 symbols | missed, 86 of 96 (worst 596.75) | `make targets` | not recorded |
| EVM against the floating-point receiver, QPSK at 30 dB | -40 dB | -73.7 dB | `make evm` | not recorded |
| implementation loss at SER 1e-2, QPSK and 8PSK | 0.5 dB | 0.07 dB and 0.22 dB | `make implementation-loss` | not recorded |
| carrier and timing loop bandwidths | within 10 % | -1.1 % to +0.2 % | `make targets` | not recorded |
| derotator worst spur | -80 dBc | -100.2 dBc | `make targets` | not recorded |
| RS decoder throughput | 1 byte per cycle | 1.000 | `make test` | not recorded |
| diversity selection gain, eight Es/N0 pairs | fewer errors than the better path | met in every pair and seed | `make diversity-gain` | `b8496c1` |
| blocked-UW bursts with a slip passed unverified | slipped ones refused | missed, 0.990 to 0.995 pass, as clean ones do | `make verdict-threshold` | not recorded |
| setup slack at 2,500 ps before layout | no negative slack | single-path +575.9 ps, diversity +688.6 ps | `make synth` | `6985a02`, `8d642bb` |
| layout at the slow and fast corner | no negative slack or DRC, every net routed | met by four units, the rest not finished | `make pnr` | per unit |
| single-path netlist | known outputs from reset, one test passes | both pass | `make gate-reset`, `make gate-sim` | `6985a02` |
| line and branch coverage, cover points | 90 % per unit, every point | 99.3 % and 99.0 %, lowest unit 95.0 %, 98 of 98 points | `make ci` | `a4d0fa1` |
| formal proofs and mutants | every proof, no open survivor | 10 of 10 (four bounded), 54 rows with none open | `make formal`, `make mutants` | `a4d0fa1` |
| time of `make ci` on eight cores | 30 minutes, 200 CPU-minutes | 21.8 minutes, 147.8 CPU-minutes | `make ci` | `a4d0fa1` |

## Known issues

The listed failures of `dv/known_failures.txt` follow. The reacquisition runs
are those of `6985a02` unless an earlier tree is named, and the warm-return
figures have no recorded commit.

| test | reason |
|---|---|
| `acq_search::search_8psk_6db` | the eighth-power line of 8PSK at 6 dB is below the detection limit (design review R1) |
| `top::cold_8psk`, `path::acquisition_8psk_6db` | that line is too weak for a cold lock within 2,048 symbols (R1) |
| `diversity/top::8psk_r020_100m_s1` | path 1's warm search fails at two returns, and three frames are lost |
| `diversity/top::qpsk_r020_100m_s1_dead` | path 1 locks after 297.75 symbols (an earlier tree) |
| `diversity/top::qpsk_r005_100m_s1` | path 0 locks after 277.75 symbols, and path 1's warm search fails once |
| `diversity/top::qpsk_r010_100m_s1` | as above, and frame 125 is lost |
| `diversity/top::qpsk_r020_100m_s1` | as above, every first burst clean |
| `diversity/top::bpsk_r020_100m_s1` | path 0 locks after 264 and 267.5 symbols |
| `diversity/top::qpsk_r020_1m_s1_stress` | path 1 stores a drift of 10.762 against 12 FCW per tick, out of bound |
| `top::qpsk_r005_100m_s1` | the 10 ms return locks after 368.75 symbols and its burst is lost (not traced) |
| `top::qpsk_r010_100m_s1` | as above (not traced) |
| `top::qpsk_r020_100m_s1` | the 10 ms return locks after 400.75 symbols (not traced) |
| `top::qpsk_r035_100m_s1` | the 10 ms return locks after 464.75 symbols and its burst is lost (not traced) |
| `top::8psk_r020_100m_s1` | the first burst after the 2 s return is erased with a slip |
| `top::bpsk_r020_1m_s1` | the 1 s return locks after 302 symbols |
| `top::qpsk_r020_1m_s2` | the first burst after the 1 s return is lost (an earlier tree) |
| `top::qpsk_r035_1m_s2` | the 1 s return locks after 255.5 symbols and two bursts are lost (an earlier tree) |
| `top::8psk_r020_1m_s2` | the first burst after the 0.1 s return is erased (an earlier tree) |
| `top::warm_return_8psk_s6` | the carrier seed leaves 4.8e-4 Rs, and frame 11 fails RS |
| `top::warm_return_8psk_s7` | the seed's rate wraps, both locks come after 596.75 symbols, and frames 19 to 21 are lost |
| `top::warm_return_8psk_s10` | the seed's rate wraps, both locks come after 593.5 symbols, and frame 19 is lost |
| `top::warm_return_8psk_s12` | the seed leaves 1.1e-3 Rs, and frames 15 and 16 are lost |
| `top::warm_return_8psk_s13` | the seed leaves 3.5e-4 Rs, and a return locks after 273.75 symbols |
| `top::warm_return_8psk_s14` | the seed leaves 5.3e-4 Rs, and a return locks after 273.75 symbols |
| `top::warm_return_8psk_s15` | the seed leaves 6.1e-4 Rs, and a return locks after 273.75 symbols |
| `top::warm_return_8psk_s16` | the seed leaves 6.4e-4 and 2.5e-3 Rs, and two returns lock after 306.75 symbols |
| `top::warm_return_8psk_s18` | the seed leaves 9.7e-4 Rs, and a return locks after 274.75 symbols |
| `diversity/top::trust_wrong_line_staggered` | path 1 no longer holds the wrong-line lock that the case needs (not traced) |

Other missed targets and open weaknesses:

| issue | reason |
|---|---|
| reacquisition runs | 28 of 54 were made, none after `6985a02`, for lack of machine time, and the bench passes a run whose returns are all cold |
| carrier seed after a warm start | its two 16-symbol blocks leave up to 4.1e-3 Rs at 8PSK (commit not recorded), more than the prediction's error |
| 8PSK warm search | it takes eight frames, and a failed one falls back to M_acq = 4, which has no 8PSK line |
| offset store learning | the reset gains are derived, not measured, and the 1 Msym/s runs do not learn the drift (`6985a02`) |
| carrier lock detector | it cannot reject the wrong eighth-power line, and with enter 1 a single window can lock a slipping loop |
| lock detector over a payload of unknown order | a carrier loss there shows only at the miss limit |
| unverified verdicts | a slip before a blocked unique word reaches RS as errors, and past p/2 of them a wrong codeword leaves unflagged |
| running Es/N0 estimate | it is decision-directed and reads high at low Es/N0 |
| model receiver | it sums the running Es/N0 over payload symbols only, unlike the specification |
| timing envelope at roll-off 0.05 and 0.10 | the magnitude replaces the squared envelope of the requirements, which relocked after up to 330 symbols on an earlier tree |
| cold timing rate | the tracking gear starts from the held rate, because no slope is good enough before a cold lock at 6 dB |
| held phase | PHASE_GAP is below GAP, so a gap between the two trusts the held phase fully |
| blockage entry over two windows | it adds 16 symbols of latency and leaves a gap under about 112 samples untagged |
| diversity selector | its skew FIFOs hold 192 bytes, not 256, to stay within 4,096 bits |
| deinterleaver backstop | a frame whose samples stop altogether closes only at the next frame or a reset |
| mutants | M24 and M25 are waived by reading, M58 is proved by SymbiYosys and not eqy or mcy, and the logic added last has no rows |
| formal proofs | the deinterleaver, selector and RS decoder proofs are bounded |
| coverage | most cover modules count from the start of the simulation, not from reset |
| layout | only four units are laid out, for lack of machine time |
| gate-level checks and whole builds | they ran on `6985a02` and `8d642bb`, not on the RTL merged after them |
| `make ci` on two cores | its 147.8 CPU-minutes on `a4d0fa1` take at least 74 minutes there |
