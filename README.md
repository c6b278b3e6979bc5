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
`make mutants` (the mutant rows of the units listed in
`dv/mutants/enabled.txt`) and `make test` (every cocotb test not marked as a
target measurement). Verilator, slang, Yosys and Verible must be on `PATH`; `.ci/run`
installs the rest and calls `make ci`. Tests listed in `dv/known_failures.txt`
are reported as expected failures.

The target measurements have their own targets: `make acquisition`,
`make reacquisition`, `make evm`, `make implementation-loss` and
`make targets` (all of them). `make synth` synthesizes every unit and both
whole builds to ASAP7 and times them at the slow corner. It needs `FLOW_HOME`
and takes about three hours on one core. `make prove` runs the eqy proofs of
the mutant rows listed in `dv/mutants/proved.tsv`. It is not part of `make ci`
because its three proofs take about 33 minutes. `make diversity-gain` measures
the selection gain of the diversity build.

## Features

| feature | state |
|---|---|
| ingest with DC removal, AGC and a blockage detector with hysteresis | built, unit tests |
| 32-bit NCO derotator, RRC matched filter with four roll-offs | built, unit tests bit-exact against a model |
| cold frequency search with a 256-point FFT on the M-th power | built, unit and path tests |
| 16-carrier offset store with alpha-beta drift learning, extrapolation over the gap and register access | built, own bench against the model |
| warm search from the stored prediction with the stored modulation order, retry of the other line | built, controller, path and top-level tests |
| Oerder-Meyr blind timing with a two-gear tracker, held phase through gaps weighted per roll-off, cubic Farrow interpolator | built, unit, path and top-level tests at every roll-off |
| carrier recovery with an M-th power seed, a two-gear decision-directed loop and a lock detector with hysteresis | built, unit tests |
| demapper with reliability, erasures and M2M4 Es/N0 | built, unit tests |
| frame sync, Golay header, descrambling, token stream, burst verdicts from the next unique word found | built, unit tests |
| deinterleaver with two banks, erasure bits and a backstop counted in symbols, erasing a burst with no verdict at an early close | built, own bench |
| RS errors-and-erasures decoder at one byte per cycle | built, own bench |
| diversity selector with skew FIFOs, byte-level choice and a verdict timer | built, own bench, top-level tests of the diversity build for every single-path top-level test except the reacquisition corner tests, selection gain measured |
| registers, counters, interrupts, report stream with selection reports | built, top-level tests |
| single-path and diversity builds from samples to decoded bytes | run end to end in the top-level tests |
| acquisition trials during long blockages | built, unit and path tests |

## Measured results

| figure | target | result | make target |
|---|---|---|---|
| cold acquisition at Es/N0 6 dB, BPSK and QPSK, M_acq = 4 | at most 2,048 symbols | 1,459 to 1,555 symbols | `make acquisition` |
| cold acquisition at Es/N0 6 dB, 8PSK, M_acq = 8 | at most 2,048 symbols | 2,611 to 4,595 symbols, or no lock | `make acquisition` |
| lowest Es/N0 at which 8PSK with M_acq = 8 acquires cold within 2,048 symbols at all five test offsets | (reported) | 10 dB (9 dB misses one offset) | `make acquisition` |
| reacquisition after 10 ms, 100 ms, 1 s and 2 s gaps, both locks after the return, worst over the runs made | at most 256 symbols | 215 symbols (BPSK 6 dB, QPSK 8.5 dB and 8PSK 14 dB at roll-off 0.20, QPSK at 0.05, 0.10 and 0.35, 100 and 1 Msym/s, both builds; 11 of the 24 defined runs were made) | `make reacquisition` |
| first whole burst after each return decoded with no erasures beyond the blocked bytes | every burst | met in every run except QPSK at roll-off 0.05, where the first burst after the 1 s return fails (listed) | `make reacquisition` |
| cold timing and carrier lock at roll-off 0.05 and 0.10, QPSK at 6 dB, top level | at most 2,048 symbols | 1,460 and 1,459 symbols | `make test` (`top::timing_cold_rolloff_*`) |
| warm relock at roll-off 0.05, 20 returns, QPSK 8.5 dB, timing bench | at most 256 symbols | 19 of 20 within 256, worst 328 (listed) | `make targets` (`timing/bench::warm_rate_r005`) |
| warm relock at roll-off 0.10, 20 returns, QPSK 8.5 dB, timing bench | at most 256 symbols | 20 of 20, worst 168 | `make targets` (`timing/bench::warm_rate_r010`) |
| carrier lock drops of a locked loop, QPSK and BPSK 6 dB, 8PSK 14 dB, register reset counts (enter 1, leave 8) | none | none in 4,752, 4,752 and 1,752 windows | `make targets` (`carrier/bench::lock_missed_default`) |
| offset store drift learned from a steady drift, store bench | (reported) | 37.36 FCW per tick for 37.3 | `make test` (`store`) |
| symbol errors with unequal Es/N0 per path (QPSK 9.0 and 10.5 dB), diversity build | fewer than either path | 25 (path 0), 1 (path 1), 0 (selected) | `make targets` (`diversity/top::unequal_esn0`) |
| RS symbol errors, path 0 alone / path 1 alone / selected, diversity build, 48 codewords of RS(64,32) per run, one seed: QPSK at 7 and 7, 7 and 9, 6 and 10 dB, 8PSK at 12 and 12, 11 and 14 dB | selected fewer than the better path alone | 280/300/102, 314/44/34, 531/20/32 (not met, listed), 279/265/101, 426/66/47 | `make diversity-gain` |
| EVM against the floating-point receiver at Es/N0 30 dB (QPSK) | -40 dB | -74.3 dB | `make evm` |
| implementation loss at SER 1e-2, QPSK | 0.5 dB | 0.07 dB | `make implementation-loss` |
| implementation loss at SER 1e-2, 8PSK | 0.5 dB | 0.22 dB | `make implementation-loss` |
| carrier loop noise bandwidth, acquisition and tracking gears | within 10 % | -1.1 % and +0.2 % | `make targets` |
| timing loop noise bandwidth, both gears, L = 256 at 10 dB | within 10 % | 0.0 % and +0.2 % | `make targets` |
| derotator worst spur over 8 FCWs | below -80 dBc | -100.2 dBc | `make targets` |
| RS decoder throughput at n = 33, p = 32 and n = 255 | 1 byte per cycle | 1.000 byte per cycle | `make test` |
| setup slack at 2,500 ps, slow corner, before layout | no negative slack | +718.0 ps, whole single-path block with the offset store (459,216 cells); every unit meets it, worst +510.8 ps in a matched-filter rail; whole diversity build +688.6 ps (880,427 cells) (`doc/implementation.rst`) | `make synth` |

The loop bandwidths, EVM and implementation loss were measured again after
the offset store, the lock detector hysteresis and the timing changes for gaps
went in.

## Known issues

| issue | reason |
|---|---|
| 8PSK cold acquisition at Es/N0 6 dB misses 2,048 symbols | the eighth-power line is too weak there (design review R1); `acq_search::search_8psk_6db`, `acq_target::cold_8psk` and `path::acquisition_8psk_6db` are listed failures. It meets 2,048 symbols from 10 dB. |
| roll-off 0.05 after a return | both locks come within 183 symbols, but the first burst after a return can fail: the tracking gear carries a timing error of about +0.23 samples for some 2,600 symbols after a cold lock at 0.05 (it learns the 50 ppm rate slowly), and the held phase keeps it through the gap. Warm relock is within 256 symbols in 19 of 20 returns (worst 328). Two attempts were made (window weights per roll-off, then each loop taking its tracking gear on its own lock); `reacq::qpsk_r005_100m_s1`, `top::timing_warm_rolloff_005` and `timing/bench::warm_rate_r005` are listed failures |
| reacquisition runs | 11 of the 24 defined runs of `make reacquisition` were made; second seeds for most cases, 1 Msym/s at roll-offs other than 0.20, and the diversity build for BPSK and 8PSK were not run. The gaps are compressed (one bench tick stands for 100 us) and blockages are a dead input, so the top level never sees an age above about 20,000 ticks; large ages are covered by the store bench only |
| offset store drift learning is noisy | with the test settings (update every 16 ticks) the learned drift wanders by several hundred FCW per tick around the true value, and a path whose lock detector keeps dropping learns nothing. The drift update saturates but is not counted in the saturation count, because the store has no saturation output |
| the burst before a long gap is erased | a burst whose following unique word was lost in a gap that ends in a restart has no verdict and is given slipped, so it costs ceil(n/D) erasures per codeword even when it was good. In the diversity build this happens only when both paths lose that unique word; when one path still reports, its verdict decides the burst |
| diversity selector limits | the skew FIFOs hold 192 bytes (not 256), because 256 bytes with their erasure bit and reliability exceed 4,096 bits. A slipped copy that supplied any byte erases the whole burst, also when the slip comes from a path whose loop ran on noise through a fade. Once one copy's verdict is in, the other copy's verdict is given up 104 symbols after the burst's end, and the bytes taken from that copy pass without a slip check. The 104-symbol limit rests on the verdict latencies of one QPSK trace at 100 Msym/s. A lone copy whose next unique word is lost holds the other path's later bursts until its verdict comes or the force rule cuts it. A header error that passes the CRC is caught only when the other path decoded the same burst. Input drops and cuts at a full FIFO are tested from the ports with paths that send one token a cycle; we have not shown whether paths at one byte in eight cycles ever reach them |
| selection gain with paths 4 dB apart | at QPSK 6 and 10 dB the selected stream has 32 RS symbol errors against 20 on path 1 alone. The byte choice compares the copies' reliabilities as they are, without weighing them by each path's Es/N0. The measurement uses one seed and 48 codewords per pair, and with the erasure threshold at its reset value it does not exercise the choice of the unerased copy. `diversity/top::qpsk_6_10` is a listed failure |
| deinterleaver backstop | in the single-path build a frame whose input samples stop altogether is closed only by the next frame or a reset, and in the diversity build only when the samples of both paths stop. When path 0's samples stop, path 1's symbols stand in after 1,024 cycles, so the backstop runs out up to 1,024 cycles of symbols late (256 symbols at 100 Msym/s). A burst that has no verdict when its frame closes early is read as erased, so a good burst of an all-BPSK frame whose next two unique words are missed (on both paths in the diversity build) costs ceil(n/D) erasures per codeword |
| mutants | no survivor is open and all 44 rows run in CI. M24 and M25 take the two waivers by reading, not by proof. M16, M38 and M42 are proved equivalent with eqy by `make prove`, which is outside CI. M38 is proved on the register file with its three children as black boxes, because the flattened proof did not finish in 25 minutes (`dv/mutants/README.md`) |
| diversity-build tests not run | the ten reacquisition corner tests of the single-path build (`reacq/test_corners.py`) have no diversity counterpart, because their bench drives one path. The register race tests run on the diversity build but race path 0's interrupt bit only |
| whole builds not run again after the last RTL changes | both whole builds were synthesized on the tree before the selector's verdict timer, the deinterleaver's early close and the interrupt strobe fix; the selector alone was run again with the timer and meets the period |
| layout (`make pnr`), coverage and formal targets | not built; timing is known only before layout |
| carrier lock detector | it cannot reject the wrong line of an eighth-power search (M = 8 does not see a turn of 2 pi/8 per symbol), so the unique word has to; with enter 1 noise holds a false lock in about 8 % of the windows |
| CI time | `make ci` took 28 minutes on a clean clone of this tree (lint, elab, then the 44 mutant rows beside the 372 tests, with ccache), against the ten minutes it aims at. The run is about 170 CPU-minutes, most of it inside the whole-block simulations of the top-level, diversity and reacquisition tests and the top-level mutant rows, so eight cores cannot bring it near ten minutes. The order of the tests comes from a committed duration table (`dv/tests/durations.json`) that goes stale as tests are added |
