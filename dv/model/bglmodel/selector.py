import bisect
from dataclasses import dataclass, field

# TOKENS (token_t, burst_desc_t, sel_report_t and sel_events_t of the package)
START, BYTE, END, CLEAN, SLIPPED, MISSING, ABORT, UNVERIFIED = range(8)
KIND_NAMES = ("START", "BYTE", "END", "CLEAN", "SLIPPED", "MISSING", "ABORT", "UNVERIFIED")
VERDICTS = (CLEAN, SLIPPED, UNVERIFIED)


def combine_verdicts(voters):
    """Verdict of a burst from its voting copies. A slip shown at a UW wins, then a verified copy. A slip
    that no UW showed (the erased flag of SLIPPED) loses to a verified copy and beats an unverified one.
    The burst is unverified only when every voter is, and clean when there is no voter."""
    kinds = [(copy.verdict, copy.unchecked) for copy in voters]
    if (SLIPPED, False) in kinds:
        return SLIPPED
    if any(kind == CLEAN for kind, _ in kinds):
        return CLEAN
    if (SLIPPED, True) in kinds:
        return SLIPPED
    if kinds:
        return UNVERIFIED
    return CLEAN

COPY_NONE, COPY_PATH0, COPY_PATH1, COPY_MIXED = range(4)

BYTE_DEPTH = 192
CONTROL_DEPTH = 16
FORCE_BYTES = 176
FORCE_CONTROL = 12
TIMEOUT_MAX = 160  # larger register values act as this
REPORT_COUNT_MAX = 2047
CLOSED_FRAMES = 15  # frame counters behind the last key that are late

TOKEN_BITS = 59
REPORT_BITS = 74


@dataclass(frozen=True)
class Desc:
    frame_count: int
    b: int
    n: int = 3
    p: int = 2
    m: int = 1
    d: int = 1
    modulation: int = 0

    @property
    def key(self):
        return (self.frame_count << 4) | self.b

    @property
    def payload(self):
        return self.m * self.n

    def pack(self):
        value = self.frame_count & 0xFFF
        value = (value << 4) | (self.b & 0xF)
        value = (value << 8) | (self.n & 0xFF)
        value = (value << 6) | (self.p & 0x3F)
        value = (value << 3) | ((self.m - 1) & 7)
        value = (value << 4) | ((self.d - 1) & 0xF)
        return (value << 2) | (self.modulation & 3)

    @classmethod
    def unpack(cls, value):
        return cls(frame_count=(value >> 27) & 0xFFF, b=(value >> 23) & 0xF, n=(value >> 15) & 0xFF,
                   p=(value >> 9) & 0x3F, m=((value >> 6) & 7) + 1, d=((value >> 2) & 0xF) + 1,
                   modulation=value & 3)

    def __str__(self):
        return f"({self.frame_count},{self.b} n={self.n} p={self.p} m={self.m} D={self.d} mod={self.modulation})"


@dataclass(frozen=True)
class Token:
    kind: int
    desc: Desc = Desc(0, 0)
    data: int = 0
    erased: int = 0
    reliability: int = 0

    def pack(self):
        value = self.kind
        value = (value << 39) | self.desc.pack()
        value = (value << 8) | (self.data & 0xFF)
        value = (value << 1) | (self.erased & 1)
        return (value << 8) | (self.reliability & 0xFF)

    @classmethod
    def unpack(cls, value):
        return cls(kind=(value >> 56) & 7, desc=Desc.unpack((value >> 17) & ((1 << 39) - 1)),
                   data=(value >> 9) & 0xFF, erased=(value >> 8) & 1, reliability=value & 0xFF)

    def same(self, other):
        """Equal in the fields that the token kind uses."""
        if self.kind != other.kind:
            return False
        if self.kind == BYTE:
            return (self.data, self.erased, self.reliability) == (other.data, other.erased, other.reliability)
        return self.desc == other.desc

    def __str__(self):
        if self.kind == BYTE:
            return f"BYTE {self.data:02x} e{self.erased} r{self.reliability}"
        return f"{KIND_NAMES[self.kind]} {self.desc}"


@dataclass(frozen=True)
class Report:
    desc: Desc
    copy: int
    path0_bytes: int
    path1_bytes: int
    late_bytes: int = 0

    @classmethod
    def unpack(cls, value):
        return cls(desc=Desc.unpack(value >> 35), copy=(value >> 33) & 3, path0_bytes=(value >> 22) & 0x7FF,
                   path1_bytes=(value >> 11) & 0x7FF, late_bytes=value & 0x7FF)


def events_unpack(value):
    """(late_byte, header_mismatch, overflow, absent) of sel_events_t."""
    return (value >> 3) & 1, (value >> 2) & 1, (value >> 1) & 1, value & 1


def key_late(key, last):
    """A key is late when it names the last burst passed on or one before it (the deinterleaver's closed rule)."""
    if last is None:
        return False
    behind = ((last >> 4) - (key >> 4)) % 4096
    if behind == 0:
        return (key & 0xF) <= (last & 0xF)
    return behind <= CLOSED_FRAMES


def key_earlier(a, b):
    """Half-range compare of two 16-bit keys: a before b."""
    return a != b and ((b - a) % 65536) < 32768


def better(a, b):
    """Byte choice between copies a (path 0) and b (path 1): True when a wins."""
    return (1 - a.erased, a.reliability) >= (1 - b.erased, b.reliability)


# COPIES OF A BURST AS A PATH DELIVERED THEM
@dataclass
class Copy:
    path: int
    kind: int  # START or MISSING
    desc: Desc
    start_time: int
    byte_base: int  # bytes the path delivered before this copy
    bytes: list = field(default_factory=list)  # (Token, arrival)
    end: int | None = None  # END or ABORT
    end_time: int | None = None
    verdict: int | None = None
    verdict_time: int | None = None
    unchecked: bool = False  # SLIPPED with no UW that showed the slip

    @property
    def key(self):
        return self.desc.key

    def last_time(self):
        times = [self.start_time] + [t for _, t in self.bytes]
        times += [t for t in (self.end_time, self.verdict_time) if t is not None]
        return max(times)


def parse_path(path, events):
    """Split one path's (arrival cycle, Token) list into copies; tokens outside the grammar are returned apart."""
    copies = []
    stray = []
    open_copy = None
    waiting_verdict = None
    delivered = 0
    for time, token in events:
        if token.kind == START:
            open_copy = Copy(path, START, token.desc, time, delivered)
            copies.append(open_copy)
            waiting_verdict = None
        elif token.kind == MISSING:
            copies.append(Copy(path, MISSING, token.desc, time, delivered))
            open_copy = None
            waiting_verdict = None
        elif token.kind == BYTE and open_copy is not None:
            open_copy.bytes.append((token, time))
            delivered += 1
        elif token.kind in (END, ABORT) and open_copy is not None:
            open_copy.end = token.kind
            open_copy.end_time = time
            waiting_verdict = open_copy if token.kind == END else None
            open_copy = None
        elif token.kind in VERDICTS and waiting_verdict is not None:
            waiting_verdict.verdict = token.kind
            waiting_verdict.verdict_time = time
            waiting_verdict.unchecked = token.kind == SLIPPED and bool(token.erased)
            waiting_verdict = None
        else:
            stray.append((time, token))
    return copies, stray


def byte_times(events):
    return [time for time, token in events if token.kind == BYTE]


# EXPECTED BURSTS
@dataclass
class Burst:
    """One burst leaving the selector: its tokens, report and how it was decided."""

    tokens: list
    report: Report
    rule: str
    decided: int
    copies: tuple = ()
    forced_cut: int | None = None  # path whose copy the force rule may cut

    def describe(self):
        return f"{self.rule} burst {self.report.desc} decided at {self.decided}"


@dataclass
class Expected:
    bursts: list = field(default_factory=list)
    late_bytes: int = 0
    header_mismatches: int = 0
    absent: int = 0
    overflows: int = 0
    ambiguous: list = field(default_factory=list)  # decisions too close to call
    force_risk: list = field(default_factory=list)  # a buffer near the force level

    def tokens(self):
        return [token for burst in self.bursts for token in burst.tokens]


# TIMING OF THE UNIT (interface of the selector, pipeline section)
VISIBLE = 2   # input cycle to FIFO head
MARGIN = 8    # decisions closer than this to a deadline are not predicted


class SelectorModel:
    """Transaction model of the selector over the two paths' token streams with their arrival cycles.

    Decisions follow the rules of the selector specification. Their times are
    estimated from the arrival cycles, so a decision whose outcome depends on
    a few cycles is listed in ambiguous rather than guessed.
    """

    def __init__(self, timeout, force_margin=12):
        self.timeout = min(timeout, TIMEOUT_MAX)
        self.force_margin = force_margin

    def run(self, events):
        """events: per path a list of (arrival cycle, Token) in arrival order."""
        out = Expected()
        copies = []
        self.stray = []
        for path in range(2):
            parsed, stray = parse_path(path, events[path])
            copies.append(parsed)
            self.stray += [(path, t, token) for t, token in stray]
        times = [byte_times(events[path]) for path in range(2)]
        index = [0, 0]
        ready = [0, 0]  # a path shows no head before this cycle (flush of a dropped copy)
        free = 0
        last = None
        pops = [[], []]  # cycles at which each path's bytes leave its FIFO
        self.byte_pops = pops
        self.control_pops = [[], []]
        self.head_pops = [[], []]
        self.flush_jobs = []
        late_pending = 0

        def head(path):
            if index[path] >= len(copies[path]):
                return None, None
            copy = copies[path][index[path]]
            return copy, max(copy.start_time + VISIBLE, ready[path])

        def deadline(path, copy):
            """Cycle from which a lone head may leave: its path's timeout-th byte after it, or a MISSING
            of its path behind it."""
            if self.timeout == 0:
                return 0
            limits = []
            position = copy.byte_base + self.timeout - 1
            if position < len(times[path]):
                limits.append(times[path][position] + VISIBLE)
            later = copies[path][index[path] + 1:]
            missing = next((c.start_time for c in later if c.kind == MISSING), None)
            if missing is not None:
                limits.append(missing + VISIBLE)
            return min(limits) if limits else None

        def flush(path, copy, when):
            count = len(copy.bytes)
            done = max(when + count + 1, copy.last_time() + VISIBLE + 1)
            self.flush_jobs.append((copy, when, done))
            ready[path] = done
            index[path] += 1
            return count

        while True:
            heads = [head(0), head(1)]
            if heads[0][0] is None and heads[1][0] is None:
                break
            # rule 1: late heads, path 0 first
            candidates = []
            for path in range(2):
                copy, visible = heads[path]
                if copy is not None and key_late(copy.key, last):
                    candidates.append((max(free, visible), 0, path))
            live = [path for path in range(2) if heads[path][0] is not None and
                    not key_late(heads[path][0].key, last)]
            if len(live) == 2:
                candidates.append((max(free, heads[0][1], heads[1][1]), 1, None))
            for path in live:
                copy, visible = heads[path]
                limit = deadline(path, copy)
                if limit is None:
                    continue
                when = max(free, visible, limit)
                other = 1 - path
                other_visible = heads[other][1] if heads[other][0] is not None else None
                if other_visible is not None and other_visible <= when:
                    continue
                if other_visible is not None and other_visible - when <= MARGIN:
                    out.ambiguous.append(f"{copy.desc} on path {path} times out at {when}, the other path's head "
                                         f"{heads[other][0].desc} shows at {other_visible}")
                elif other_visible is None and self._next_start_near(copies[other], index[other], when):
                    out.ambiguous.append(f"{copy.desc} on path {path} times out at {when} near the other path's "
                                         "next start")
                candidates.append((when, 2, path))
            if not candidates:
                # a lone head that never reaches the timeout stays in the unit
                break
            when, rule, path = min(candidates)
            if rule == 0:
                copy = heads[path][0]
                late_pending += flush(path, copy, when)
                out.late_bytes += len(copy.bytes)
                free = when + 1
                continue
            if rule == 1:
                burst, free, last = self._pair(heads[0][0], heads[1][0], when, index, ready, pops, out, last)
            else:
                other = 1 - path
                absent = 1
                burst, free = self._alone(heads[path][0], when, index, ready, pops, absent)
                out.absent += absent
                last = heads[path][0].key
                burst.rule = f"alone on path {path}, path {other} absent"
            burst.report = Report(burst.report.desc, burst.report.copy, burst.report.path0_bytes,
                                  burst.report.path1_bytes, min(late_pending, REPORT_COUNT_MAX))
            late_pending = 0
            out.bursts.append(burst)
        self.pending_late = late_pending
        self.left = [copies[path][index[path]:] for path in range(2)]
        self._arbitrate_flushes(out)
        self._check_force(times, pops, out)
        return out

    def _arbitrate_flushes(self, out):
        """Pop cycles of the flushed bytes: one flushed byte a cycle over both paths, and when both ask,
        the path not served last. A path's next head was estimated to show after one byte a cycle,
        so a decision on it before its slower flush ends is listed as ambiguous."""
        queues = [[], []]  # per path (earliest pop, job)
        for number, (copy, when, _) in enumerate(self.flush_jobs):
            queues[copy.path] += [(max(when + 1, arrival + VISIBLE), number) for _, arrival in copy.bytes]
        popped = [[] for _ in self.flush_jobs]
        position = [0, 0]
        last = 0
        cycle = 0
        while position[0] < len(queues[0]) or position[1] < len(queues[1]):
            waiting = [queues[path][position[path]][0] for path in range(2) if position[path] < len(queues[path])]
            cycle = max(cycle, min(waiting))
            asking = [path for path in range(2)
                      if position[path] < len(queues[path]) and queues[path][position[path]][0] <= cycle]
            grant = 1 - last if len(asking) == 2 else asking[0]
            popped[queues[grant][position[grant]][1]].append(cycle)
            position[grant] += 1
            last = grant
            cycle += 1
        for (copy, when, done), job_pops in zip(self.flush_jobs, popped):
            self.byte_pops[copy.path] += job_pops
            self._pop_controls(copy, when, job_pops)
            finish = max(job_pops) + 1 if job_pops else when + 1
            if finish > done and any(done <= head < finish for head in self.head_pops[copy.path]):
                out.ambiguous.append(f"flush of {copy.desc} on path {copy.path} ends at {finish}, after the next "
                                     f"head was estimated to show at {done}")

    def _next_start_near(self, copies, index, when):
        if index >= len(copies):
            return False
        return abs(copies[index].start_time + VISIBLE - when) <= MARGIN

    def _check_force(self, times, pops, out):
        """Byte FIFO occupancy from the estimated pops; a buffer near the force level makes the run unpredictable."""
        for path in range(2):
            visible = sorted(t + VISIBLE for t in times[path])
            popped = sorted(pops[path])
            j = 0
            for i, t in enumerate(visible):
                while j < len(popped) and popped[j] <= t:
                    j += 1
                level = i + 1 - j
                if level >= FORCE_BYTES - self.force_margin:
                    out.force_risk.append(f"path {path} holds about {level} bytes at cycle {t}")
                    break

    def _pop_controls(self, copy, when, byte_pops):
        """Estimated pops of a copy's control entries: its START or MISSING at the decision, its END or
        ABORT after its last byte, its verdict after that."""
        pops = self.control_pops[copy.path]
        pops.append(when)
        self.head_pops[copy.path].append(when)
        if copy.kind != START or copy.end is None:
            return
        close = max([when + 1, copy.end_time + VISIBLE] + [cycle + 1 for cycle in byte_pops])
        pops.append(close)
        if copy.verdict_time is not None:
            pops.append(max(close + 1, copy.verdict_time + VISIBLE))

    def _consume(self, copy, index, ready, done):
        index[copy.path] += 1
        ready[copy.path] = max(ready[copy.path], done)

    def _alone(self, copy, when, index, ready, pops, absent):
        path = copy.path
        if copy.kind == MISSING:
            self._consume(copy, index, ready, when + 1)
            self._pop_controls(copy, when, [])
            report = Report(copy.desc, COPY_NONE, 0, 0)
            return Burst([Token(MISSING, copy.desc)], report, "", when, (copy,)), when + 2
        tokens = [Token(START, copy.desc)]
        t = when + 1
        first_pop = len(pops[path])
        for token, arrival in copy.bytes:
            t = max(t + 1, arrival + VISIBLE + 1)
            pops[path].append(t - 1)
            tokens.append(token)
        count = len(copy.bytes)
        counts = [0, 0]
        counts[path] = count
        if copy.end == END:
            tokens.append(Token(END, copy.desc))
            t = max(t + 1, copy.end_time + VISIBLE + 1)
            tokens.append(Token(copy.verdict if copy.verdict is not None else CLEAN, copy.desc))
            if copy.verdict_time is not None:
                t = max(t + 1, copy.verdict_time + VISIBLE + 1)
        else:
            tokens.append(Token(ABORT, copy.desc))
            t = max(t + 1, (copy.end_time or t) + VISIBLE + 1)
        self._consume(copy, index, ready, t)
        self._pop_controls(copy, when, pops[path][first_pop:])
        kind = COPY_NONE if count == 0 else (COPY_PATH0 if path == 0 else COPY_PATH1)
        return Burst(tokens, Report(copy.desc, kind, counts[0], counts[1]), "", when, (copy,)), t + 1

    def _pair(self, first, second, when, index, ready, pops, out, last):
        a, b = first, second
        if a.key != b.key:
            earlier = a if key_earlier(a.key, b.key) else b
            burst, free = self._alone(earlier, when, index, ready, pops, 1)
            out.absent += 1
            burst.rule = f"earlier key on path {earlier.path}, path {1 - earlier.path} absent"
            return burst, free, earlier.key
        if a.kind == MISSING and b.kind == MISSING:
            self._consume(a, index, ready, when + 1)
            self._consume(b, index, ready, when + 1)
            self._pop_controls(a, when, [])
            self._pop_controls(b, when, [])
            return Burst([Token(MISSING, a.desc)], Report(a.desc, COPY_NONE, 0, 0), "missing on both", when,
                         (a, b)), when + 2, a.key
        if a.kind == MISSING or b.kind == MISSING:
            received, missing = (b, a) if a.kind == MISSING else (a, b)
            self._consume(missing, index, ready, when + 1)
            self._pop_controls(missing, when, [])
            burst, free = self._alone(received, when, index, ready, pops, 0)
            burst.rule = f"path {received.path} against a missing copy"
            return burst, free, a.key
        if a.desc != b.desc:
            out.header_mismatches += 1
            for copy in (a, b):
                self._flush_copy(copy, when, index, ready)
            return Burst([Token(MISSING, a.desc)], Report(a.desc, COPY_NONE, 0, 0), "header mismatch", when,
                         (a, b)), when + 2, a.key
        return self._matched(a, b, when, index, ready, pops)

    def _flush_copy(self, copy, when, index, ready):
        done = max(when + len(copy.bytes) + 1, copy.last_time() + VISIBLE + 1)
        self.flush_jobs.append((copy, when, done))
        index[copy.path] += 1
        ready[copy.path] = max(ready[copy.path], done)

    def _matched(self, a, b, when, index, ready, pops):
        desc = a.desc
        size = desc.payload
        tokens = [Token(START, desc)]
        counts = [0, 0]
        t = when + 1
        position = 0
        copies = (a, b)
        copy_pops = ([], [])
        while position < size:
            able = [c for c in copies if position < len(c.bytes)]
            if not able:
                break
            waits = []
            for c in copies:
                if position < len(c.bytes):
                    waits.append(c.bytes[position][1])
                elif c.end_time is not None:
                    waits.append(c.end_time)
            t = max([t + 1] + [w + VISIBLE + 1 for w in waits])
            if len(able) == 2:
                winner = a if better(a.bytes[position][0], b.bytes[position][0]) else b
            else:
                winner = able[0]
            for c in able:
                pops[c.path].append(t - 1)
                copy_pops[c.path].append(t - 1)
            tokens.append(winner.bytes[position][0])
            counts[winner.path] += 1
            position += 1
        if position == size and any(c.end == END for c in copies):
            tokens.append(Token(END, desc))
            verdict, t = self._matched_verdict(copies, counts, desc, t)
            tokens.append(Token(verdict, desc))
        else:
            tokens.append(Token(ABORT, desc))
            ends = [c.end_time for c in copies if c.end_time is not None]
            t = max([t + 1] + [e + VISIBLE + 1 for e in ends])
        for c in copies:
            self._consume(c, index, ready, max(t, c.last_time() + VISIBLE + 1))
            self._pop_controls(c, when, copy_pops[c.path])
        if counts[0] and counts[1]:
            kind = COPY_MIXED
        elif counts[0]:
            kind = COPY_PATH0
        elif counts[1]:
            kind = COPY_PATH1
        else:
            kind = COPY_NONE
        burst = Burst(tokens, Report(desc, kind, counts[0], counts[1]), "matched", when, copies)
        return burst, t + 1, desc.key

    def _matched_verdict(self, copies, counts, desc, t):
        """The verdict of a matched burst whose END left in cycle t, and the cycle it leaves."""
        t += 1
        voters = [c for c in copies if c.end == END and counts[c.path] > 0]
        for c in voters:
            if c.verdict_time is not None:
                t = max(t + 1, c.verdict_time + VISIBLE + 1)
        return combine_verdicts(voters), t


# INPUT STAGE
START_ROOM = 3  # START, END and verdict


@dataclass
class Admission:
    """One path's tokens as its input stage writes them into the skew buffer."""

    events: list
    overflows: list = field(default_factory=list)  # (arrival cycle, what was dropped)
    ambiguous: list = field(default_factory=list)


def admit(events, byte_pops, control_pops, margin=MARGIN):
    """The input rules of the selector specification for one path's (arrival cycle, Token) list.

    A START is taken with three free control entries and a MISSING with one, otherwise dropped, the
    START with its whole burst. A byte that finds the byte FIFO full cuts its burst: the rest of its
    bytes are dropped, its END is written as ABORT and its verdict is dropped. A token arriving in
    cycle t is pushed in cycle t + 1 against the entries pushed before that cycle less the pops
    before it (the model's estimates). A pop within margin cycles of a push that would decide
    otherwise makes the outcome ambiguous. Tokens outside the grammar are passed on untouched, so
    the parser still reports them.
    """
    out = Admission([])
    byte_pops = sorted(byte_pops)
    control_pops = sorted(control_pops)
    byte_pushes = []
    control_pushes = []
    in_burst = drop = cut = verdict_due = verdict_lost = False
    desc = None  # of the open burst
    position = 0  # bytes of the open burst so far

    def free(pushes, pops, depth, cycle, shift):
        return depth - bisect.bisect_left(pushes, cycle) + bisect.bisect_left(pops, cycle + shift)

    def room(pushes, pops, depth, need, cycle, what):
        nominal = free(pushes, pops, depth, cycle, 0) >= need
        if (free(pushes, pops, depth, cycle, -margin) >= need) != (free(pushes, pops, depth, cycle, margin)
                                                                     >= need):
            out.ambiguous.append(f"input stage: room for {what} in cycle {cycle} depends on a pop near it")
        return nominal

    def write(time, token, pushes):
        out.events.append((time, token))
        pushes.append(time + 1)

    for time, token in events:
        push = time + 1
        kind = token.kind
        lost, verdict_lost = verdict_lost, False
        if kind in (START, MISSING) and in_burst:
            # a path never sends this; the open burst is closed and the token lost
            in_burst = False
            verdict_due = False
            if not drop:
                write(time, Token(ABORT, token.desc), control_pushes)
        elif kind == START:
            in_burst = True
            cut = False
            desc = token.desc
            position = 0
            verdict_due = False
            drop = not room(control_pushes, control_pops, CONTROL_DEPTH, START_ROOM, push, token)
            if drop:
                out.overflows.append((time, f"START {token.desc} without three free control entries, burst "
                                            "dropped"))
            else:
                write(time, token, control_pushes)
        elif kind == MISSING:
            verdict_due = False
            if room(control_pushes, control_pops, CONTROL_DEPTH, 1, push, token):
                write(time, token, control_pushes)
            else:
                out.overflows.append((time, f"MISSING {token.desc} with the control FIFO full, dropped"))
        elif kind == BYTE and in_burst:
            if drop or cut:
                continue
            position += 1
            if room(byte_pushes, byte_pops, BYTE_DEPTH, 1, push, f"byte {position - 1} of {desc}"):
                write(time, token, byte_pushes)
            else:
                cut = True
                out.overflows.append((time, "byte with the byte FIFO full, burst cut"))
        elif kind in (END, ABORT) and in_burst:
            in_burst = False
            verdict_due = kind == END and not drop and not cut
            verdict_lost = kind == END and (drop or cut)
            if not drop:
                write(time, Token(ABORT, token.desc) if cut else token, control_pushes)
        elif kind in VERDICTS and verdict_due:
            verdict_due = False
            write(time, token, control_pushes)
        elif kind in VERDICTS and lost:
            continue
        else:
            out.events.append((time, token))
    return out


def run_admitted(model, events, rounds=8):
    """Run the model on the tokens each input stage keeps, found by iterating with the pop estimates
    of the previous run; the drops and cuts are added to the overflow count."""
    kept = [list(stream) for stream in events]
    for _ in range(rounds):
        expected = model.run(kept)
        admitted = [admit(events[path], model.byte_pops[path], model.control_pops[path]) for path in range(2)]
        again = [admission.events for admission in admitted]
        if again == kept:
            break
        kept = again
    else:
        expected.ambiguous.append(f"input stage: drops still changing after {rounds} runs")
    model.admitted = admitted
    expected.overflows += sum(len(admission.overflows) for admission in admitted)
    expected.ambiguous += [text for admission in admitted for text in admission.ambiguous]
    return expected
