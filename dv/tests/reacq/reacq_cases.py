from dataclasses import dataclass

BPSK, QPSK, PSK8 = 0, 1, 2
MOD_LABELS = {BPSK: "bpsk", QPSK: "qpsk", PSK8: "8psk"}
GAPS_S = (0.01, 0.1, 1.0, 2.0)
SPARSE_CYCLES = {100: 1, 1: 100}  # cycles per sample at 100 and 1 Msym/s
NOISE, DEAD = "noise", "dead"  # blockage leaves the noise, or a dead input
NOMINAL, STRESS = "nominal", "stress"  # channel drift


@dataclass(frozen=True)
class Case:
    modulation: int
    rolloff: float
    rate_msym: int
    seed: int
    blockage: str = NOISE
    drift: str = NOMINAL

    @property
    def name(self):
        suffix = "" if self.blockage == NOISE else f"_{self.blockage}"
        suffix += "" if self.drift == NOMINAL else f"_{self.drift}"
        return f"{MOD_LABELS[self.modulation]}_r{round(self.rolloff * 100):03d}_{self.rate_msym}m_s{self.seed}{suffix}"


PAIRS = [(BPSK, 0.20), (QPSK, 0.20), (PSK8, 0.20), (QPSK, 0.05), (QPSK, 0.10), (QPSK, 0.35)]
RATES = (100, 1)
SEEDS = (1, 2)

# the 24 runs (six pairs, two rates, two builds), each with two seeds; the first seed of every run
# comes first, so that a cut campaign still covers every run once
TARGET = [Case(m, r, rate, seed) for seed in SEEDS for rate in RATES for m, r in PAIRS]
# dead-input blockages, kept beside the target runs
DEAD_INPUT = [Case(QPSK, 0.20, 100, 1, DEAD), Case(PSK8, 0.20, 1, 1, DEAD)]
# The stress drift runs at 1 Msym/s, where 240 ms of learning traffic gives 234 updates at the
# store's reset interval of 1,024 ticks, past the 0.2 s in which the specification has the drift
# learned. At 100 Msym/s the same learning takes 24 million symbols, which the bench cannot drive
# in a run.
STRESS_RUNS = [Case(QPSK, 0.20, 1, 1, drift=STRESS)]
# Learning traffic before the first gap. The store writes an entry only after a whole update
# interval of trust (1,024 ticks at reset), which is 102,400 symbols at 100 Msym/s, so a shorter
# stretch leaves the entry empty and every return cold.
LEARN_SYMBOLS = {100: 110_000, 1: 1_600}
STRESS_LEARN_SYMBOLS = 240_000

BUILDS = {1: "reacq", 2: "reacq_div"}
RUNS = [(paths, case) for case in TARGET + STRESS_RUNS + DEAD_INPUT for paths in BUILDS]
SINGLE = [case for paths, case in RUNS if paths == 1]
DIVERSITY = [case for paths, case in RUNS if paths == 2]
