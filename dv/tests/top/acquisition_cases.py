# DC offset at start-up: (seed, DC magnitude in complex signal RMS, carrier in Rs), the angle of the
# offset drawn from the seed. 0.7071 is the magnitude of 0.5 times the RMS on each rail.
DC_CASES = {
    "dc050_s9": (9, 0.5, 0.036),
    "dc071_s9": (9, 0.7071, 0.036),
    "dc071_s13": (13, 0.7071, 0.051),
    "dc071_s17": (17, 0.7071, -0.040),
    "dc100_s1": (1, 1.0, 0.0451),
    "dc100_s3": (3, 1.0, 0.0588),
    "dc150_s6": (6, 1.5, 0.0468),
    "dc150_s8": (8, 1.5, -0.0572),
}

# disabled path: (seed, carrier in Rs)
DISABLE_CASES = {
    "disable_s1": (1, 0.031),
    "disable_s2": (2, -0.047),
}
