"""Sample-accurate model of the ingest unit, written from the recurrences in doc/frontend.rst.

Everything is counted in input samples: edge e is the clock edge at which
input sample e is taken. A reload is given as the index of the first input
sample after the idle cycle that carries the pulse.
"""

from dataclasses import dataclass

from fixed_point import round_sat, round_shift, saturate

GAIN_MIN = -(1 << 29)
GAIN_MAX = (12 << 27) - (1 << 12)
GEAR_FIRST = 2
GEAR_LAST = 15
FIRST_REFERENCE_WINDOWS = 8  # the window that sets the first reference


@dataclass
class IngestConfig:
    enter_threshold: int = 0x2000
    exit_threshold: int = 0x8000
    agc_target: int = 8192
    agc_shift: int = 2
    dc_shift: int = 8
    ref_shift: int = 4

    def packed(self):
        """ingest_cfg_t as one integer, first field in the top bits."""
        value = self.enter_threshold
        value = (value << 16) | self.exit_threshold
        value = (value << 16) | self.agc_target
        value = (value << 4) | self.agc_shift
        value = (value << 4) | self.dc_shift
        value = (value << 4) | self.ref_shift
        return value


class IngestModel:
    def __init__(self, config, window_log2=6):
        self.cfg = config
        self.window = 1 << window_log2

    # -------------------------------------------------------------------------
    # Window energy, blockage decisions and DC removal
    # -------------------------------------------------------------------------
    def detect(self, samples, reloads=()):
        """Returns (dc_free, tags, states): the DC-free Q12.3 samples and tags
        that reach the AGC, and the detector state after each decision."""
        cfg, window = self.cfg, self.window
        span = 2 * window  # samples tagged by a blocked decision
        n = len(samples)
        reloads = set(reloads)
        dc = [0, 0]
        gear, gear_steps = GEAR_FIRST, 0  # DC loop gear and the steps taken in it
        free = []  # DC-free samples on the aligned side
        power = []  # |x|^2 against the running DC estimate, in whole LSBs
        energy = []
        state = 0
        clear = 0
        reference = 0
        reference_valid = False
        reference_before = {}
        valid_before = {}
        pending = {}  # edge -> new reference
        cancelled = set()
        tags = []
        states = []
        below = {}  # decision -> energy below the entry threshold

        for edge in range(n + span + 12):
            # reload pulse in the idle cycle before this edge
            if edge in reloads:
                reference = energy[edge - 6] if edge >= 6 else 0
                reference_valid = True
                state = 0
                below.clear()
                cancelled.update((edge - 7, edge - 8))
                pending.pop(edge, None)
            reference_before[edge] = reference
            valid_before[edge] = reference_valid
            if edge in pending:
                reference = pending.pop(edge)
                reference_valid = True

            # energy of input sample edge - 1 against the estimate before this edge
            if 1 <= edge <= n:
                j = edge - 1
                rounded = [round_sat((samples[j][rail] << 20) - dc[rail], 20, 12)[0] for rail in range(2)]
                power.append(rounded[0] ** 2 + rounded[1] ** 2)
                previous = energy[-1] if energy else 0
                dropped = power[j - window] if j >= window else 0
                energy.append(previous + power[j] - dropped)

            # decision on sample edge - 8
            j = edge - 8
            if 0 <= j < n:
                compare = valid_before[j + 6] and j not in cancelled
                if compare:
                    scaled = energy[j] << 16
                    ref = reference_before[j + 6]
                    below[j] = scaled < cfg.enter_threshold * ref
                    if state:
                        state = 0 if scaled > cfg.exit_threshold * ref else 1
                    else:
                        state = 1 if below[j] and below.get(j - window, False) else 0
                states.append(state)
                clear = 0 if state else min(clear + 1, span)
                if j >= span - 1:
                    tags.append(clear < span)
                if j % window == window - 1 and j not in cancelled:
                    if not valid_before[edge]:
                        if j == FIRST_REFERENCE_WINDOWS * window - 1:
                            pending[j + 9] = energy[j]
                    elif compare and not state:
                        base = reference_before[j + 7]
                        step = round_shift((energy[j] - base) << (15 - cfg.ref_shift), 15)
                        pending[j + 9] = base + step

            # DC removal of aligned sample edge - 2W - 9, then the step from the one before
            s = edge - span - 9
            if 0 <= s < n and s < len(tags):
                free.append(tuple(round_sat((samples[s][rail] << 20) - dc[rail], 17, 16)[0] for rail in range(2)))
            s = edge - span - 10
            if 0 <= s < len(free) and not tags[s] and cfg.dc_shift:
                shift = min(gear, cfg.dc_shift)
                for rail in range(2):
                    step = (free[s][rail] << 17) >> shift
                    dc[rail] = saturate(dc[rail] + step, 32)[0]
                if gear < GEAR_LAST:
                    gear_steps += 1
                    if gear_steps == 1 << gear:
                        gear, gear_steps = gear + 1, 0
        return free, tags, states

    # -------------------------------------------------------------------------
    # AGC
    # -------------------------------------------------------------------------
    def agc(self, free, tags):
        cfg = self.cfg
        target = 32767 if cfg.agc_target & 0x8000 else cfg.agc_target
        msb = max(target.bit_length() - 1, 8)
        error_shift = 30 - 2 * msb
        gain = 0
        outputs = []
        for s in range(min(len(free), len(tags))):
            if s >= 8 and not tags[s - 8]:
                re, im = outputs[s - 8][0]
                error = target * target - (re * re + im * im)
                normal = round_sat(error << error_shift, 16, 17)[0]
                step = round_sat(normal << (15 - cfg.agc_shift), 9, 24)[0]
                gain = min(max(gain + step, GAIN_MIN), GAIN_MAX)
            rounded = round_shift(gain, 12)
            mantissa = (1 << 15) + (rounded & 0x7FFF)
            exponent = (rounded >> 15) + 4
            out = tuple(round_sat((v * mantissa) << exponent, 19, 16)[0] for v in free[s])
            outputs.append((out, tags[s]))
        return outputs

    def run(self, samples, reloads=()):
        """[((re, im), blocked)] for every sample whose output is known."""
        free, tags, _ = self.detect(samples, reloads)
        return self.agc(free, tags)
