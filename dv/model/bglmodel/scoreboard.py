from dataclasses import dataclass, field

from . import transaction as tx

TUSER_RESERVED_MASK = 0xFC0000


@dataclass
class ObservedCodeword:
    data: bytes
    tuser: list
    time: float = 0.0

    @property
    def corrected(self):
        return self.tuser[0] & 0xFF

    @property
    def erasures(self):
        return (self.tuser[0] >> 8) & 0xFF

    @property
    def failed(self):
        return bool((self.tuser[0] >> 16) & 1)

    @property
    def frame_first(self):
        return bool((self.tuser[0] >> 17) & 1)

    def describe(self):
        return (f"k={len(self.data)} corrected={self.corrected} erasures={self.erasures} "
                f"failed={int(self.failed)} frame_first={int(self.frame_first)}")


def codewords_from_packets(packets):
    """AXI4-Stream packets of m_axis_data (one per codeword, TLAST on the last byte)."""
    return [ObservedCodeword(bytes(p.tdata), list(p.tuser), getattr(p, "sim_time_end", 0) or 0) for p in packets]


@dataclass
class FrameCheck:
    """What a frame of the schedule must look like at the output.

    strict: the frame must be delivered, with every codeword checked;
    otherwise it may be missing or partial (before lock, around a reset),
    and only what it shows is checked. exact: TUSER counts must equal the
    model (no channel noise); otherwise the noise may add erasures and
    corrections up to the code's capacity.
    """

    strict: bool = True
    exact: bool = False
    results: list | None = None  # CodewordResult per codeword; default clean decode


@dataclass
class Scoreboard:
    schedule: tx.Schedule
    checks: dict = field(default_factory=dict)  # frame index -> FrameCheck
    default: FrameCheck = field(default_factory=FrameCheck)
    errors: list = field(default_factory=list)
    matched: list = field(default_factory=list)  # (frame index, observed codewords)

    def check_for(self, index):
        check = self.checks.get(index, self.default)
        if check.results is None:
            check = FrameCheck(check.strict, check.exact, tx.expected_frame(self.schedule.frames[index]))
            self.checks[index] = check
        return check

    def error(self, text):
        if len(self.errors) < 50:
            self.errors.append(text)

    def group(self, codewords):
        groups = []
        for position, codeword in enumerate(codewords):
            if len(set(codeword.tuser)) != 1:
                self.error(f"codeword {position}: TUSER changes within the codeword")
            if codeword.tuser[0] & TUSER_RESERVED_MASK:
                self.error(f"codeword {position}: TUSER[23:18] not zero ({codeword.tuser[0]:#08x})")
            if codeword.frame_first or not groups:
                if not codeword.frame_first:
                    self.error(f"codeword {position}: output starts without frame_first")
                groups.append([])
            groups[-1].append(codeword)
        return groups

    def compatible(self, index, group):
        frame = self.schedule.frames[index]
        if len(group) != frame.code.codewords:
            return None
        if any(len(cw.data) != frame.code.k for cw in group):
            return None
        hits = 0
        for cw, data in zip(group, frame.data):
            if cw.failed:
                continue
            if cw.data != data:
                return None
            hits += 1
        return hits

    def compare(self, codewords, last_index=None):
        """Check the observed codewords; last_index is the last frame that must have left."""
        frames = self.schedule.frames
        last_index = len(frames) - 1 if last_index is None else last_index
        next_index = 0
        for group in self.group(codewords):
            found = None
            for index in range(next_index, len(frames)):
                hits = self.compatible(index, group)
                if hits is None:
                    continue
                check = self.check_for(index)
                if hits or not check.strict or all(result.failed for result in check.results):
                    found = index
                    break
            if found is None:
                self.error(f"output frame of {len(group)} codewords ({group[0].describe()}) matches no "
                           f"frame from {next_index} on")
                continue
            for skipped in range(next_index, found):
                if self.check_for(skipped).strict:
                    self.error(f"frame {skipped} ({frames[skipped].code}) was not delivered")
            self.check_frame(found, group)
            self.matched.append((found, group))
            next_index = found + 1
        for index in range(next_index, last_index + 1):
            if self.check_for(index).strict:
                self.error(f"frame {index} ({frames[index].code}) was not delivered by the end")
        return not self.errors

    def check_frame(self, index, group):
        frame = self.schedule.frames[index]
        check = self.check_for(index)
        for c, (cw, expected) in enumerate(zip(group, check.results)):
            where = f"frame {index} ({frame.code}) codeword {c}"
            if cw.frame_first != (c == 0):
                self.error(f"{where}: frame_first {int(cw.frame_first)}")
            if not check.strict:
                continue
            if expected.failed:
                if not cw.failed:
                    self.error(f"{where}: expected failed, got {cw.describe()}")
                elif check.exact and cw.erasures != expected.erasures:
                    self.error(f"{where}: erasures {cw.erasures}, expected {expected.erasures}")
                continue
            if cw.failed:
                self.error(f"{where}: flagged failed, expected a repair ({cw.describe()}, "
                           f"model erasures {expected.erasures})")
                continue
            if cw.data != expected.data:
                wrong = sum(a != b for a, b in zip(cw.data, expected.data))
                self.error(f"{where}: {wrong} data bytes differ")
            p = frame.code.p
            if check.exact:
                if cw.erasures != expected.erasures:
                    self.error(f"{where}: erasures {cw.erasures}, expected {expected.erasures}")
                if not expected.corrected <= cw.corrected <= expected.corrected_max:
                    self.error(f"{where}: corrected {cw.corrected}, expected "
                               f"{expected.corrected}..{expected.corrected_max}")
            else:
                if not expected.erasures <= cw.erasures <= p:
                    self.error(f"{where}: erasures {cw.erasures}, expected {expected.erasures}..{p}")
                if cw.corrected > p:
                    self.error(f"{where}: corrected {cw.corrected} beyond p = {p}")
