import numpy as np

from model.bglmodel import transaction as tx


def clock_ppm(seed):
    return round(float(np.random.default_rng([seed, 67]).uniform(-30, 30)), 1)


# carrier at or near DC, and a control at 5e-4 Rs: (seed, carrier in Rs, clock offset in ppm)
DC_CARRIER_CASES = {
    "dc_carrier_m3e5_s1": (1, -3e-5, clock_ppm(1)),
    "dc_carrier_zero_s2": (2, 0.0, clock_ppm(2)),
    "dc_carrier_control_5e4_s3": (3, 5e-4, clock_ppm(3)),
}


# The shortest legal payloads at or near DC, so the UW and header are 87 to 95 % of every burst:
# (seed, modulation, code, carrier in Rs, Es/N0 in dB, clock offset in ppm)
SHORT_3 = tx.Code(3, 2, 1, 1)  # P = 3 bytes, 8 symbols of 8PSK, 12 of QPSK
SHORT_6 = tx.Code(6, 2, 1, 1)  # P = 6 bytes, 16 symbols of 8PSK
SHORT_9 = tx.Code(9, 4, 1, 1)  # P = 9 bytes, 24 symbols of 8PSK
DC_SHORT_CASES = {
    "dc_short_8psk_3_zero_s1": (1, tx.MOD_8PSK, SHORT_3, 0.0, 25.0, clock_ppm(1)),
    "dc_short_8psk_3_m3e5_s2": (2, tx.MOD_8PSK, SHORT_3, -3e-5, 20.0, clock_ppm(2)),
    "dc_short_qpsk_3_zero_s3": (3, tx.MOD_QPSK, SHORT_3, 0.0, 30.0, clock_ppm(3)),
    "dc_short_8psk_6_m3e5_s4": (4, tx.MOD_8PSK, SHORT_6, -3e-5, 30.0, clock_ppm(4)),
    "dc_short_8psk_9_zero_s5": (5, tx.MOD_8PSK, SHORT_9, 0.0, 20.0, clock_ppm(5)),
}
