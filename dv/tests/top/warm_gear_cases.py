# warm return after a dead gap at 8.5 dB: QPSK, RS(40,24) m = 1 D = 3, eleven frames (and a short tail
# frame that closes the last one), SEARCH = 0x02000008, STORE = 0x714 (U = 4, alpha shift 1, beta
# shift 7), a tick every 40 samples, and 11,773 samples at zero from symbol 4,045. The noise and the
# carrier phase come from the seed.
DEAD_GAP = dict(esn0_db=8.5, frequency=0.05147, clock_ppm=15.8, timing=0.389, block_symbol=4045,
                gap_samples=11_773, frames=11, search=0x0200_0008, store=0x714)
SEEDS = range(1, 49)
