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

- Ingest with DC removal that starts in fast gears after reset and, while the carrier loop is locked, takes back each decided symbol's own share of the input mean at any carrier frequency, an AGC and a blockage detector that tags blocked samples.
- 32-bit NCO derotator and RRC matched filter with four run-time roll-offs.
- Cold frequency search with a 256-point FFT on the M-th power, its input normalized so that the limiter clips hard at every input level.
- 16-carrier offset store, learned from a trusted lock, with the set of modulation orders each carrier carried and an error bound with every prediction.
- Warm search around the prediction, alternating M = 4 and M = 8 on an entry that carried 8PSK, and a carrier seed whose rate is clamped to the prediction's error bound.
- A cold fallback when a warm line gives no lock within 256 symbols, and cold searches after an 8PSK header that begin with M = 8.
- A line check that compares the spectral centre of the matched-filter output with the carrier loop's frequency, so a loop locked on an alias of the M-th power line is left, and that also reads the cold search itself, so that the search's result takes the carrier instead of an alias Rs/M away when the last two half-blocks of the search agree.
- A line timer that holds a line with both loops locked, a steady carrier lock and the line check on the carrier until the longest legal burst has passed without frame lock, leaves any other line without frame lock after 512 symbols (longer after each fruitless cold search), never leaves while a header is read, and returns to the line it left, or held before COMMAND[0] or a disable, when frame lock comes during the cold search that follows; a resume past PHASE_GAP gives a locked line W from the return; a line with frame lock that loses its carrier lock is seeded again on its last steady total frequency every 512 symbols until the lock is back, and left for a cold search after a re-seed that found no lock with the timing lock held.
- A first cold search at the first sample, with the registers written before it, and a disabled path that holds frame sync and accepts no burst.
- Gap limits counted from the last lock in the tracking gears, and a stale limit where the prediction's error bound reaches half the warm window.
- Oerder-Meyr blind timing with a two-gear tracker and a cubic Farrow interpolator.
- Carrier recovery with an M-th power seed that holds frame sync from every reseed until the seed has set the loop phase, a two-gear decision-directed loop whose tracking gear is taken after three settled windows and given back after two far ones, and a lock detector.
- Demapper with a log-likelihood reliability, erasures and an M2M4 Es/N0 per burst.
- Frame sync, Golay header and a verdict for every burst at the next unique word, with a check of the carrier loop's phase walk when that word is blocked, and a flywheel that searches the next set of candidates beside the open one after missed unique words.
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
Verilator, slang, Yosys, SymbiYosys and Verible must be on `PATH`; `.ci/run` installs the rest and calls `make ci`, which needs about 8 GB of free disk for its builds.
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
figure that was recorded without its commit. The rows of synthesis, the
netlist checks, EVM, implementation loss, coverage, formal, mutants and CI
time, and the layouts of the units changed last, are of the present RTL
(`4607a19`; the commits after it change documents, the list of known failures and the duration table
only). The other rows come from the commits they name. Their tests that run
in `make ci` passed on the present RTL, and the other target measurements
were not run again on it, unless the row says so.

| figure | target | result | make target | commit |
|---|---|---|---|---|
| cold acquisition, BPSK and QPSK at 6 dB, five offsets | 2,048 symbols | 1,457 to 1,550 symbols (path bench 1,459 to 1,555) | `make targets` (`top::cold_bpsk`, `cold_qpsk`), `make acquisition` | `710b022` |
| cold acquisition, 8PSK at 6 dB, M_acq = 8 | 2,048 symbols | missed, 2,833 at one offset, false locks after 3,185 to 4,435 at three, none at one | `make targets` (`top::cold_8psk`) | `fb54947` |
| reacquisition after 10 ms to 2 s gaps, both locks | 256 symbols | met in all 56 runs at every return, worst 255.75 symbols (table below) | `make reacquisition` | `4607a19` |
| both locks on the carrier after a 3,000-symbol untagged fade, QPSK at 20 dB (four seeds) and at 8.5 dB with 4,256-symbol bursts (two seeds) | 2,048 symbols | 90 to 315 symbols after the return | `make test` (`top::long_fade_*`) | `41d3379` |
| both locks on the carrier after a 3,000-symbol untagged fade whose carrier comes back 0.02 Rs from the last lock, two-frame searches, reset RETRY and RETRY = 0 (three seeds each) | 2,048 symbols | 1,084 to 1,272 symbols after the return | `make test` (`top::long_fade_return_off*`) | `b6c00df` |
| first whole burst after each return decoded clean | every burst | 223 of 224 returns; single-path BPSK 1 Msym/s seed 1 has one erasure in the first codeword after its 0.1 s return from a false blockage, and four of its frames (9, 14, 15 and 16) were not delivered (known issues) | `make reacquisition` | `4607a19` |
| wrong eighth-power line, 8PSK at 22 dB, M_acq = 8, two-frame searches, five offsets | both locks on the carrier within 2,048 symbols | met at all five; at +0.0880 Rs the wrong line is taken at symbol 490, left at its first line-check verdict at 1,559 and both locks are on the carrier at 1,653 | `make test` (`top::wrong_line_*`) | `641c8b0` |
| wrong eighth-power line taken by the reset 16-frame search, 8PSK at 14 dB, M_acq = 8, carrier -0.04995 Rs, +42.8 ppm, 2,040-byte payloads | both locks on the carrier within 2,048 symbols | met: the search's result takes the carrier at symbol 1,390 and both locks come at 1,559 (1,547 and 1,528 on the two paths of the diversity build); the three cases listed before (`long_low_8psk_14db_s41`, `s46`, diversity `s44`) lock on the carrier at 1,482 to 1,485 | `make test`, `make regress` (`top::test_cold_line`) | `78eb7f8` |
| DC loop with the carrier on a line of the burst rate (k / UW spacing), QPSK at 20 dB, DEMAP = 185 | no codeword failed, erasures within the model's count on the same samples | met on nine line cases and four controls of `top::test_dc_line` (total erasures 1.1 to 1.4 times the model's) and `top::dc_burst_line_qpsk_s5` | `make test`, `make regress` (`top::test_dc_line`) | `4efc518` |
| DC offset of 0.5 to 1.5 times the RMS from the first sample, QPSK at 20 dB | both locks on the carrier within 2,048 symbols | met in 8 of 8 CI cases (`8c3bd62`, and again on the present RTL) and in 36 of 36 scan cases (`1263208`, before the decision steps) | `make test` (`top::dc*`) | `8c3bd62`, `1263208` |
| return outside the stored window | cold lock within 2,048 symbols | 1,340.5 symbols after the cold search starts | `make test` (`top::return_outside_window`) | not recorded |
| 8PSK warm returns at 14 dB, predictions written up to 1e-3 Rs off | 256 symbols | missed at 2 of 96 returns (seeds 6 and 13, 528.75 and 273.75), 22 of 24 seeds pass | `make targets` (`top::warm_return_8psk_s1` to `s24`) | `8fb2d6e` (s6 and s13 again on `e4433e8`, same figures; s6 passes on `a142f42`) |
| EVM against the floating-point receiver, QPSK at 30 dB | -40 dB | -65.52 dB, worst 1,000-symbol block -59.22 dB, with the carrier at the window edge; -64.82 dB, worst block -58.93 dB, with the carrier at -3e-5 Rs, the DC decision steps running in both | `make evm` | `4607a19` |
| implementation loss at SER 1e-2, QPSK and 8PSK | 0.5 dB | 0.086 dB and 0.207 dB | `make implementation-loss` | `4607a19` |
| carrier and timing loop bandwidths | within 10 % | -1.1 % to +0.2 % | `make targets` | not recorded |
| derotator worst spur | -80 dBc | -100.2 dBc | `make targets` | not recorded |
| RS decoder throughput | 1 byte per cycle | 1.000 | `make test` | not recorded |
| diversity selection gain, eight Es/N0 pairs | fewer errors than the better path | met in every pair and seed | `make diversity-gain` | `b8496c1` |
| blocked-UW bursts with a loop slip passed unverified, lowest Es/N0 of each modulation | slipped ones refused | 0 of 200 slipped bursts passed, 199 or 200 of 200 clean ones passed | `make verdict-threshold` | `f680073` |
| setup slack at 2,500 ps before layout | no negative slack | single-path +589.9 ps (506,189 cells), diversity +516.9 ps (972,805 cells) | `make synth` (`syn/synth.sh bgl_bdm`, `bgl_bdm NUM_PATHS=2`) | `4607a19` |
| layout at the slow and fast corner, every port with a minimum delay of 0 ps | no negative slack or DRC, every net routed | met by all 20 units on their present RTL: the ingest (+83.5 ps setup at the slow corner), the derotator, the controller, the line check and the search's power stage laid out on it; carrier recovery (`f4e0640`) and the reduced RS decoder (`59148be`, second attempt, with a 20 ps hold margin), their sources unchanged since; the other units from earlier runs at 0 ps, their sources unchanged except that `bgl_pkg` gained the line check's angle type | `make pnr` | per unit (implementation notes) |
| single-path netlist | known outputs from reset, one test passes | both pass; `stream_dense` gives the same 750 output beats on the netlist as on the RTL | `make gate-reset`, `make gate-sim` | `4607a19` |
| line and branch coverage, cover points | 90 % per unit, every point | 99.2 % and 98.8 %, every unit above 90 %, 119 of 119 points | `make ci` | `42a6f36` |
| formal proofs and mutants | every proof, no open survivor | 11 of 11 (six bounded); 61 rows in CI with none open (rows whose lines are gone left the table); the survivors M16, M64 and M69 rest on the eqy proofs recorded in `dv/mutants/proved.tsv` and M24 on its waiver; M16's file changed and its proof (`dv/mutants/prove_equivalent.py M16`) passed again on `4607a19`; the files of M64 and M69 have not changed since `59148be`, where their proofs ran | `make formal`, `make mutants`, `make prove` | `4607a19` |
| time of `make ci` on eight cores | 30 minutes, 200 CPU-minutes | 22.0 minutes and 168.7 CPU-minutes, 757 tests passed and 7 listed failures; the whole `.ci/run` 22.4 minutes and 169.1 CPU-minutes, with 7.4 GB of disk in `build/` | `make ci` (`.ci/run` on a clean clone with an empty HOME) | `42a6f36` |

### Reacquisition table

`make reacquisition` on `4607a19`, 69 minutes on five workers beside a
synthesis and the netlist checks: the worst number of symbols from a return
to both locks over the four returns (10 ms, 100 ms, 1 s and 2 s) of each run,
on every path of the build. Every return was warm and its first whole burst
decoded clean, except where noted.

| build | modulation, roll-off, rate | gap | seed 1 | seed 2 |
|---|---|---|---|---|
| single | 8PSK 0.20, 100 Msym/s | noise | 241.75 | 240.75 |
| single | 8PSK 0.20, 1 Msym/s | noise | 196.75 | 196.75 |
| single | 8PSK 0.20, 1 Msym/s | dead | 194.75 | n/a |
| single | BPSK 0.20, 100 Msym/s | noise | 215.5 | 212.75 |
| single | BPSK 0.20, 1 Msym/s | noise | 215.5 (first burst after the 0.1 s return with one erasure, false blockages) | 198.5 |
| single | QPSK 0.05, 100 Msym/s | noise | 211 | 233.25 |
| single | QPSK 0.05, 1 Msym/s | noise | 200.75 | 199.75 |
| single | QPSK 0.10, 100 Msym/s | noise | 211 | 211.75 |
| single | QPSK 0.10, 1 Msym/s | noise | 200.75 | 199.75 |
| single | QPSK 0.20, 100 Msym/s | noise | 211 | 211.75 |
| single | QPSK 0.20, 100 Msym/s | dead | 208.75 | n/a |
| single | QPSK 0.20, 1 Msym/s | noise | 200.75 | 200.75 |
| single | QPSK 0.20, 1 Msym/s | noise, stress drift | 198.75 | n/a |
| single | QPSK 0.35, 100 Msym/s | noise | 211 | 211.75 |
| single | QPSK 0.35, 1 Msym/s | noise | 200.75 | 200.75 |
| diversity | 8PSK 0.20, 100 Msym/s | noise | 242.75 | 210.75 |
| diversity | 8PSK 0.20, 1 Msym/s | noise | 228.75 | 197.75 |
| diversity | 8PSK 0.20, 1 Msym/s | dead | 196.75 | n/a |
| diversity | BPSK 0.20, 100 Msym/s | noise | 214.75 | 219.75 |
| diversity | BPSK 0.20, 1 Msym/s | noise | 206.75 | 202.75 |
| diversity | QPSK 0.05, 100 Msym/s | noise | 213.75 | 235 |
| diversity | QPSK 0.05, 1 Msym/s | noise | 255.75 | 199.75 |
| diversity | QPSK 0.10, 100 Msym/s | noise | 213.75 | 235 |
| diversity | QPSK 0.10, 1 Msym/s | noise | 207.75 | 199.75 |
| diversity | QPSK 0.20, 100 Msym/s | noise | 213.75 | 214.75 |
| diversity | QPSK 0.20, 100 Msym/s | dead | 209.75 | n/a |
| diversity | QPSK 0.20, 1 Msym/s | noise | 206.75 | 200.75 |
| diversity | QPSK 0.20, 1 Msym/s | noise, stress drift | 199.75 | n/a |
| diversity | QPSK 0.35, 100 Msym/s | noise | 213.75 | 214.75 |
| diversity | QPSK 0.35, 1 Msym/s | noise | 206.75 | 200.75 |

## Known issues

The listed failures of `dv/known_failures.txt` follow, with the RTL each was
measured on in that file.

| test | reason |
|---|---|
| `acq_search::search_8psk_6db` | the eighth-power line of 8PSK at 6 dB is below the detection limit (design review R1) |
| `acq_search::search_alternate_wide` | with a window of Rs/8 the 8PSK line at +0.075 Rs and its eighth-power alias at -0.05 Rs both lie inside the clamped window, the alias is the larger bin in about two draws of three (26 of 40 before the higher normalization target, 24 of 40 after it), and the case accepts only the line; its own draw now takes the alias |
| `top::cold_8psk`, `path::acquisition_8psk_6db` | that line is too weak for a cold lock within 2,048 symbols (R1) |
| `top::warm_return_8psk_s13` | the test writes predictions up to 1e-3 Rs off, 28 times the error bound of a fresh entry, and the clamped warm seed leaves that error to the loop (locks after 273.75 symbols, `e4433e8`); seed 6, listed for the same cause before, passes on `a142f42` |
| `diversity/top::cold_after_warm_fail_staggered` | a loop held at a prediction 0.05 Rs off the carrier passes one lock window by chance (about one window in 45), and both locks hold until the warm search fails; listed after two attempts at the lock entry (two windows, settled windows), neither merged |
| `top::false_lock_inside_window` and its diversity case | an 8PSK loop slipping through pi/4 inside the window passes the lock detector, whose cos(8e) cannot see the slip; listed after the same two attempts |
| `diversity/top::gap_between_phase_gap_and_gap_staggered` | the lenient burst that holds the gap (frame 6) leaves the decoder unflagged with wrong data: from the blockage on its bytes are the sent ones taken one QPSK symbol later, so the resume's timing restart after the test's half-symbol step dropped a symbol, and with 30 bytes erased its two parity bytes left decoded the shifted word to another codeword (`641c8b0`, traced, not mended) |
| `top::qpsk_return_after_8psk_header` and its diversity case | a QPSK return after an 8PSK header and a failed warm search takes the 16-frame cold search with M = 8 first, and both locks come 2,536 symbols after the first cold search starts (`b2342d1`) |
| `top::warm_dead_gap_8db5_s6`, `s11` | target seeds of the 8.5 dB warm return: the acquisition gear's own noise at 8.5 dB (1.7e-4 Rs rms) leaves the loop 4.0e-4 Rs off when the tracking gear is taken, 73 symbols before the first UW, and it is 2.84e-4 and 2.27e-4 Rs off at that UW against the test's 2e-4; the first whole burst is verified; a take after two settled windows passes them but raises the slips after the take (12.8 % to 28 % from 4e-3 Rs, BPSK at 6 dB with M = 4, a scratch test on the carrier bench), so it was not merged |
| `top::bpsk_r020_1m_s1` | reacquisition target, single path, BPSK 6 dB at 1 Msym/s: the blockage detector's first reference, from one window, reads 1.185 times the open level and tracks down at 1/1024 per window, so noise dips are tagged as blockages (nine against four gaps); a header and a UW are lost, the flywheel then misses three frames of other lengths, and four frames are not delivered; traced on `8c3bd62`, and the same on `44574e5` |
| `top::fade_bpsk_framed_s53` and its diversity case | after an untagged fade before 16,480-symbol BPSK bursts the loop is back on the carrier, but the next two UWs are missed and frame 5 is never reported; not traced (`59148be`) |
| `top::cold_line_8psk_10db_*` (10 of 12) and their diversity cases (11 of 12) | 8PSK at 10 dB with M_acq = 8 and the reset search: the 16-frame search often ends with no line (every run of 2,040-byte bursts on path 0), and right lines with both locks are left for the other line before their next UW, because at 10 dB with M = 8 a window on the carrier passes the reset CARRIER_LOCK threshold only about a third of the time, so the carrier lock falls after its leave count and never becomes steady (traced, the exit comes one cycle after the fall); the 10 dB of the acquisition notes was measured on bursts that are 60 % BPSK (`c939444`, `9eb75b9`) |
| `diversity/top::right_line_bpsk_6db_uw_3676_s3` | BPSK at 6 dB: path 1 locks by chance on one window 4.9e-3 Rs off the carrier, the loop having walked off in the acquisition gear from a seed 2.8e-4 Rs off, and the lock falls eight windows later, past W and before the first verdict, so the line is left for a cold search (traced), so both locks are on the carrier at 3,208 symbols (`4a236d7`, the same on `c939444`) |
| `diversity/top::right_line_bpsk_6db_uw_2676_s3` | the same carrier and path 1 with the first UW at 2,676 symbols: the line taken at 1,398 symbols has both locks from 1,593 and is left for a cold search at 1,943, before the first verdict (the same on `564dc2d` and with the search read in halves) |

Other missed targets and open weaknesses:

| issue | reason |
|---|---|
| carrier lock detector | with enter 1 a single window above the threshold locks a loop that is still pulling in or slipping; the line check, not the detector, rejects the wrong eighth-power line |
| software-written entries | STORE_ERROR's 16-bit frequency error cannot give the bound of an entry written more than about 6e-5 Rs off, and the clamped warm seed trusts the bound |
| alternating warm search | its result comes 975 to 1,040 symbols after the start, and with the carrier outside the window it takes a noise bin in 26.9 % of 8PSK and 19.4 % of QPSK returns (an uncommitted NumPy model of the search) |
| warm lock wait | a chance lock within 256 symbols of a warm noise bin takes tracking and is kept until its lock falls or its first line-check verdict (about 1,056 symbols); over 32 seeds of the case of `top::psk8_return_after_8psk_header` (prediction 2.34e-2 Rs off) such a lock held 256 symbols in 10 runs before the DC steps ran at every frequency and in 13 after (`4efc518`, before the search's level change), so that test and `top::cold_after_warm_fail` pass or fail by their seed |
| line timer | missed UWs in lock lengthen the measured spacing, and so W, up to 65,536 symbols; the cap of the backoff is checked by an assertion, not by a directed test; the held state is not visible in the registers, so the top-level tests bound it only through PATH_STATE and PATH_FCW; a frame lock gained on the held loop during the first cold search after reset, a cold search after a failed warm search or a trial is still dropped by that search's result, with the burst it was reading; RETRY does not count while frame lock is set; a line that loses its carrier lock under frame lock for 512 symbols is seeded again with frame sync restarted, which aborts a burst that might have decoded in part, and a lock slightly off the carrier after such a re-seed would not be caught by the line check (not seen in the runs); a carrier that comes back outside the re-seed's pull-in is found by the cold search after one missed re-seed, 1,084 to 1,272 symbols after the return with two-frame searches, but 2,096 to 2,415 with the reset 16-frame search (a run outside the suite); if the timing lock keeps dropping after such a return, the re-seeds never count as missed and the line stays until RETRY, or for good with RETRY = 0 |
| cold budget with the line check | a search that counts 2,560 samples or more (from about 6 frames, the start-up tag after reset counted) is judged at its result by the line check's reading of its last 4,096 samples in two halves, and a wrong eighth-power line is swapped for the carrier there only when both halves place the carrier within Rs/(2M) of the candidate; in a NumPy model of 8PSK at 10 and 14 dB the reading swapped a wrong line Rs/8 off for the carrier in 1,961 to 1,987 of 2,000 searches per offset, and a right line for its alias in at most 7 of 2,000 with the shortest reading (5 quarters) and at most 1 of 2,000 from 8 quarters on; QPSK at 6 dB searched with M = 8 was swapped in up to 37 of 2,000 near the window edge with 5 quarters and up to 3 of 2,000 with 10; either miss leaves a line for its first verdict, past the budget; when the signal comes on late in a search without a blockage tag, a half that holds noise reads nearer 0, and a right line more than Rs/16 from the base FCW that the search finds is still swapped when the signal fills less than about a third of the recent half (model: 16 to 34 of 500 with the signal over the last 1,536 samples of a 16-frame search, 242 to 433 over the last 512); a shorter search is judged by the first verdict, about 1,056 symbols after its line is taken; a wrong line that reads on the carrier at its first verdict (at most 1 block in 4,000 at 22 dB, 38 to 89 in 4,000 at 6 dB in a NumPy model) needs two more verdicts to be left |
| DC start-up gears | they run from reset only, so an offset that appears later is removed at the register's rate; until they reach the register's shift (2^shift - 4 samples) the DC estimate picks up signal near DC and costs up to about 2 dB of Es/N0 at 20 dB over the first 4,000 symbols |
| search level | the search's input lands with its mean \|re\| + \|im\| between 2^11 and 2^12, so the limiter clips 73 to 97 % of the M-th power samples over that octave; in a NumPy model of the power stage this costs up to 14 % of the median peak-to-mean ratio where the old level was best, and near the threshold lines are found less often (8PSK at 10 dB with M = 8 and 16 frames in 0 to 3 % of trials against 3 to 12 %, QPSK at 6 dB in one frame at roll-off 0.35 in 30 to 40 % against 38 to 47 %); on `42a6f36` `make acquisition` passed its BPSK and QPSK cases at 6 dB and its sweep still gave 10 dB as the lowest Es/N0 of cold 8PSK with M_acq = 8; the normalizer now saturates on a sample about 8 times the level block's mean, against 16 before |
| DC decision steps | they run while the carrier is locked, at any carrier frequency, and the gear drops back to 10 only at the first step after reset, so a mean learned while the carrier is unlocked later (an untagged fade or a cold search with the carrier at DC or on a burst-rate line) is taken out at the register's shift once the lock returns; a chance lock off the carrier takes steps with decisions that are noise, at that shift; the DC estimate also enters the blockage detector's energies, so it moves the detector's exits by a few samples and with them the warm search's level block and frames; the floating-point receiver has the gears and the decision steps only as options, which the EVM bench turns on; the saturation bench does not force the decision step's rounding |
| blockage reference at start-up | the first reference comes from samples 448 to 511 after reset, so a path that starts with a dead or weak input there takes that level as unblocked and misses blockage entries until the reference tracks up or is reloaded; a first reference taken from one window can also be about 20 % high at low Es/N0 and tag noise dips as blockages for thousands of symbols (`top::bpsk_r020_1m_s1`) |
| line check | a right line reads off the carrier in about 1 block of 1,000 at M = 8 and roll-off 0.05 (NumPy model), which leaves it only at its first verdict or on two off verdicts in a row; the method assumes the configured roll-off is the transmitter's, and a mismatch was not measured |
| tracking gear | while BPSK hunts with M_acq = 4 before its first header, a settled verdict comes in only about half the windows and 12.8 % of loops pulling in from 4e-3 Rs slip after the take in a scratch test on the carrier bench (500 loops, not in the suite; about 8 % in the review's model, design review G2); after a gap that resumes in the tracking gear, the gear is given back in 36 to 46 % of the returns, which withdraws the offset store's trust until the next accepted UW and holds the gap limits' reference before the gap until the gear is taken again (G3) |
| offset store learning | the reset gains are derived, not measured, and the 1 Msym/s runs do not learn the drift (`6985a02`); with the two steps after a re-anchor holding the drift, stretches of three to about 60 writes between returns still let it walk (acquisition notes, Drift across returns); trust follows the tracking gear the controller asks for, so the store can learn while carrier recovery still holds its acquisition gear |
| flywheel after a missed UW at b = 0 | the candidates come from the open frame's payload length, so a frame whose code changed at a blocked b = 0 UW loses its later bursts as well (design review H3); not mended |
| lock detector over a payload of unknown order | a carrier loss there shows only at the miss limit |
| unverified verdicts | a slip of exactly 2 pi/M that the loop does not follow is seen by neither the Es/N0 nor the phase-walk rule, and past p/2 such errors a wrong codeword leaves unflagged |
| running Es/N0 estimate | it is decision-directed and reads high at low Es/N0 |
| model receiver | it sums the running Es/N0 over payload symbols only, unlike the specification, and has no warm seed |
| EVM outside `make evm` | probes that are not tests: BPSK with M_acq = 2 and the carrier at DC reads -43.8 dB overall but -34.26 dB over its first 1,000-symbol block, along the BPSK axis and the same with the DC loop off (not traced); carriers 5e-4 to 1.2e-3 Rs off DC read -47 to -56 dB, because the receiver's sketch of the frequency search gives another FCW and the timing envelope at roll-off 0.20 depends on the rotation |
| timing envelope at roll-off 0.05 to 0.20 | the magnitude replaces the squared envelope of the requirements, which relocked after up to 330 symbols at 0.05 and 0.10 on an earlier tree and after up to 302 symbols for BPSK at 0.20 |
| cold timing rate | the tracking gear starts from the held rate, because no slope is good enough before a cold lock at 6 dB |
| seed wait | it ends 1.5 symbols before the first timing estimate at 100 Msym/s, so three symbols of the first seed block use the held timing |
| blockage entry over two windows | it adds 16 symbols of latency and leaves a gap under about 112 samples untagged |
| diversity selector | its skew FIFOs hold 192 bytes, not 256, to stay within 4,096 bits |
| deinterleaver backstop | a frame whose samples stop altogether closes only at the next frame or a reset |
| deinterleaver backstop proof | the backstop's count cannot be reached within the proof's depth, so `deinterleaver_backstop` drives its expiry from the harness; that proof never opens a frame with a missing burst 0, so a MISSING that meets the backstop is checked in simulation only |
| mutants | M24 rests on a waiver by reading and M58 on a SymbiYosys proof, not on eqy or mcy |
| formal proofs | the two deinterleaver proofs and those of the selector and RS decoder are bounded |
| coverage | most cover modules count from the start of the simulation, not from reset |
| layout | two layouts of the filter rail and one of the selector were stopped by us in detailed routing to make room for the units changed with them (not attempts) before the third and second finished; the RS decoder and FFT need about 12 GB in detailed routing, the ingest about 16 GB, the ingest's worst setup slack is +25.4 ps, and the wires between the search's parts are timed only in `make synth`; hold at a minimum input delay of 0 ps rests on many hold buffers per unit, with the repair's buffer limit raised to 60 % (`syn/pnr_hold.tcl`) |
| gate-level checks and whole builds | the single-path build and its netlist checks ran on `59148be` and the diversity build on `8d642bb`, not on the RTL merged after them |
