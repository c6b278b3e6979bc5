# Bargello-BDM

Bargello-BDM is a blind-acquisition PSK burst demodulator with cross-burst
Reed-Solomon errors-and-erasures decoding, for railway satellite terminals whose
roof antenna loses the forward carrier at masts, bridges and tunnels. It takes
12-bit complex samples at four samples per symbol (1 to 100 Msym/s on one
400 MHz clock), finds frequency and symbol timing with no preamble, locks to the
unique word of each burst and turns blocked bursts into erasures for the outer
code.

```
 samples ─► ingest ─► derotator ─► matched filter ─┬─► interpolator ─► carrier ─► demapper ─► frame sync ─┐
              │           ▲                         ├─► blind timing ──┘ recovery   & SNR      & header    │
              │           │                         └─► frequency search                                    │
              │           └──── acquisition controller ◄──── lock and search results                       │
              └─ blocked tag                                                                                 ▼
              m_axis_data ◄── RS decoder ◄── deinterleaver ◄──────────────── token stream ◄─────────────────┘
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

It creates `.venv` from `dv/requirements.txt` and runs `make lint` (Verilator
`-Wall` and slang on both builds), `make elab` (Yosys with read_slang on both
builds: no latch, combinational loop, undriven or multiply driven net),
`make mutants` (the mutant rows of the units listed in
`dv/mutants/enabled.txt`) and `make test` (every cocotb test not marked as a
target measurement). Verilator, slang and Yosys must be on `PATH`; `.ci/run`
installs the rest and calls `make ci`. Tests listed in `dv/known_failures.txt`
are reported as expected failures.

The target measurements have their own targets: `make acquisition`,
`make evm`, `make implementation-loss` and `make targets` (all of them).
`make synth` synthesizes every unit and the whole block to ASAP7 and times them
at the slow corner. It needs `FLOW_HOME` and takes about 70 minutes.

## Features

| feature | state |
|---|---|
| ingest with DC removal, AGC and a blockage detector with hysteresis | built, unit tests |
| 32-bit NCO derotator, RRC matched filter with four roll-offs | built, unit tests bit-exact against a model |
| cold frequency search with a 256-point FFT on the M-th power | built, unit and path tests |
| Oerder-Meyr blind timing with a two-gear tracker, cubic Farrow interpolator | built, unit tests |
| carrier recovery with an M-th power seed and a two-gear decision-directed loop | built, unit tests |
| demapper with reliability, erasures and M2M4 Es/N0 | built, unit tests |
| frame sync, Golay header, descrambling, token stream | built, unit tests |
| deinterleaver with two banks and erasure bits | built, own bench |
| RS errors-and-erasures decoder at one byte per cycle | built, own bench |
| registers, counters, interrupts, report stream | built, top-level tests |
| single-path build from samples to decoded bytes | runs end to end in the top-level tests |
| acquisition trials during long blockages | built, unit and path tests |
| warm search around the frequency held at the start of a blockage | built with one held entry, path and top-level tests |
| 16-carrier offset store with drift extrapolation | not built |
| diversity selector | not built |

## Measured results

| figure | target | result | make target |
|---|---|---|---|
| cold acquisition at Es/N0 6 dB, BPSK and QPSK, M_acq = 4 | at most 2,048 symbols | 1,459 to 1,555 symbols | `make acquisition` |
| cold acquisition at Es/N0 6 dB, 8PSK, M_acq = 8 | at most 2,048 symbols | 2,611 to 4,595 symbols, or no lock | `make acquisition` |
| EVM against the floating-point receiver at Es/N0 30 dB (QPSK) | -40 dB | -74.3 dB | `make evm` |
| implementation loss at SER 1e-2, QPSK | 0.5 dB | 0.07 dB | `make implementation-loss` |
| implementation loss at SER 1e-2, 8PSK | 0.5 dB | 0.23 dB | `make implementation-loss` |
| carrier loop noise bandwidth, acquisition and tracking gears, QPSK at 10 dB | within 10 % | -1.1 % and +0.2 % | `make targets` |
| timing loop noise bandwidth, both gears, L = 256 at 10 dB | within 10 % | 0.0 % and +0.2 % | `make targets` |
| derotator worst spur over 8 FCWs | below -80 dBc | -100.2 dBc | `make targets` |
| RS decoder throughput at n = 33, p = 32 and n = 255 | 1 byte per cycle | 1.000 byte per cycle | `make test` |
| setup slack at 2,500 ps, slow corner, before layout | no negative slack | +746.8 ps (whole single-path block, before the last acquisition fixes) | `make synth` |

## Known issues

| issue | reason |
|---|---|
| 8PSK cold acquisition at Es/N0 6 dB misses 2,048 symbols | the eighth-power line is too weak there (design review R1); `acq_search::search_8psk_6db`, `acq_target::cold_8psk` and `path::acquisition_8psk_6db` are listed failures |
| offset store with drift and stored modulation order | not built: the controller keeps one held frequency, extrapolates no drift and hunts with M_acq after a warm return, and the 256-symbol reacquisition target is not measured |
| dropped report keeps its codeword counts | built, but no test covers it yet (design review R17) |
| diversity selector | not built: the diversity build decodes path 0 only |
| layout (`make pnr`), coverage and formal targets | not built; timing is known only before layout |
| roll-off 0.05 and 0.10 | timing acquisition was run at 0.20 and 0.35 only |
| a slip before a unique word that is never seen | the burst is reported clean, its bytes keep their own erasure flags |
| deinterleaver backstop | counts cycles for 1 Msym/s, so a silent frame holds its bank up to about 0.26 s at 100 Msym/s and could close early below 1 Msym/s |
| 8PSK cold start at Es/N0 13.8 dB with M_acq = 8 | the search can take the line Rs/8 away, and a false carrier lock that drops and returns keeps restarting the retry timer, so no frame lock follows (`perf::wrong_line_retry_8psk`, listed) |
| CTRL carrier select | has no effect until the offset store exists |
| mutants | the register file, report and interrupt units are not in the draw because their only tests are top-level; two surviving rows (M24, M25) are waived as equivalent by reading, not proved, and M16 is proved equivalent with eqy by hand, not in CI |
