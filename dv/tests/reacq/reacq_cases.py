from dataclasses import dataclass

BPSK, QPSK, PSK8 = 0, 1, 2
MOD_LABELS = {BPSK: "bpsk", QPSK: "qpsk", PSK8: "8psk"}
GAPS_S = (0.01, 0.1, 1.0, 2.0)
SPARSE_CYCLES = {100: 1, 1: 100}  # cycles per sample at 100 and 1 Msym/s


@dataclass(frozen=True)
class Case:
    modulation: int
    rolloff: float
    rate_msym: int
    seed: int

    @property
    def name(self):
        return f"{MOD_LABELS[self.modulation]}_r{round(self.rolloff * 100):03d}_{self.rate_msym}m_s{self.seed}"


PAIRS = [(BPSK, 0.20), (QPSK, 0.20), (PSK8, 0.20), (QPSK, 0.05), (QPSK, 0.10), (QPSK, 0.35)]
# two seeds at 100 Msym/s; one at 1 Msym/s, where a run takes about four times as long
SEEDS = {100: (1, 2), 1: (1,)}

SINGLE = [Case(m, r, rate, seed) for m, r in PAIRS for rate in (100, 1) for seed in SEEDS[rate]]
DIVERSITY = [Case(m, 0.20, 100, 1) for m in (BPSK, QPSK, PSK8)]
