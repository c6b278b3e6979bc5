import numpy as np


def clock_ppm(seed):
    return round(float(np.random.default_rng([seed, 67]).uniform(-30, 30)), 1)


# carrier at or near DC, and a control at 5e-4 Rs: (seed, carrier in Rs, clock offset in ppm)
DC_CARRIER_CASES = {
    "dc_carrier_m3e5_s1": (1, -3e-5, clock_ppm(1)),
    "dc_carrier_zero_s2": (2, 0.0, clock_ppm(2)),
    "dc_carrier_control_5e4_s3": (3, 5e-4, clock_ppm(3)),
}
