# warm returns: QPSK with RS(40,24), m = 1, D = 3, the store at U = 4, alpha shift 1, beta shift 3. The
# seeds of ci_seeds run in make test and the others with the targets.
WARM_CASES = {
    # carrier drifting at the stored rate, a noise gap at 1 % of the signal with ticks compressed to one
    # every second sample (about 10,000 ticks), so the return is warm
    "warm_drift_noise_gap": dict(esn0_db=20.0, frequency=-0.03, drift_fcw=1200.0, clock_ppm=0.0, tick_samples=20,
                                 gap_samples=2, gap_length=21_000, dead=False, gap_attenuation_db=40.0,
                                 store=0x314, search=None, seeds=range(1, 21), ci_seeds=(2, 3, 5)),
    # no drift, 8.5 dB, a dead input of 11,773 samples (294 ticks)
    "warm_dead_gap_8db5": dict(esn0_db=8.5, frequency=0.0515, drift_fcw=0.0, clock_ppm=16.0, tick_samples=40,
                               gap_samples=None, gap_length=11_773, dead=True, gap_attenuation_db=None,
                               store=0x314, search=0x0200_0008, seeds=range(1, 21), ci_seeds=(16, 20)),
}
