"""Fixed-point model of the derotator: NCO, interpolated quarter-wave table and mixer.

Output = input * exp(-j 2 pi phase / 2^32). The phase of the first sample after
reset is 0, and each sample adds the FCW present with it to the phase of the
next sample. The table holds round(32767 sin(pi k / 512)) for k = 0..256.
"""

import math

from fixed_point import round_sat

TABLE = [round(32767 * math.sin(math.pi * k / 512)) for k in range(257)]
DELTA = [TABLE[k + 1] - TABLE[k] for k in range(256)] + [0]


def wave(quadrant, position):
    """Interpolated sine of one quarter-wave position (18 bits) in a quadrant."""
    folded = (1 << 18) - position if quadrant & 1 else position
    addr, fraction = folded >> 10, folded & 0x3FF
    value = (TABLE[addr] << 10) + DELTA[addr] * fraction
    if quadrant & 2:
        value = -value
    return round_sat(value, 10, 16)[0]


def sin_cos(phase):
    top = (phase >> 12) & 0xFFFFF
    quadrant, position = top >> 18, top & 0x3FFFF
    return wave(quadrant, position), wave((quadrant + 1) & 3, position)


class Derotator:
    def __init__(self):
        self.phase = 0

    def step(self, re, im, fcw):
        """One sample with the FCW presented alongside it; returns (re, im)."""
        sine, cosine = sin_cos(self.phase)
        self.phase = (self.phase + fcw) & 0xFFFFFFFF
        out_re = round_sat(re * cosine + im * sine, 15, 16)[0]
        out_im = round_sat(im * cosine - re * sine, 15, 16)[0]
        return out_re, out_im


class IngestOutputs:
    """Cycle model of the phase sent to ingest, one call per clock edge.

    The phase is the accumulator less the FCW times (samples + valids of the last window cycles), taken on
    the top 20 bits and three cycles late."""

    LEAD_BITS = 20

    def __init__(self, samples=35, cycles=39):
        self.samples = samples
        self.window = [0] * (cycles - 4)
        self.phase = 0
        self.pending = (0, 0, 0)  # top phase, top FCW and lag in the first lead stage
        self.product = (0, 0)  # phase and product in the second
        self.lead = 0  # the third

    @property
    def phase_out(self):
        return self.lead >> (self.LEAD_BITS - 16)

    def edge(self, valid, fcw):
        mask = (1 << self.LEAD_BITS) - 1
        shift = 32 - self.LEAD_BITS
        fcw &= 0xFFFFFFFF
        self.lead = (self.product[0] - self.product[1]) & mask
        self.product = (self.pending[0], (self.pending[1] * self.pending[2]) & mask)
        self.pending = (self.phase >> shift, fcw >> shift, self.samples + sum(self.window))
        self.window = [valid] + self.window[:-1]
        if valid:
            self.phase = (self.phase + fcw) & 0xFFFFFFFF
