import bisect

from .selector import (CLEAN, COPY_NONE, COPY_PATH0, COPY_PATH1, END, MISSING, SLIPPED, START, VISIBLE, Burst,
                       Report, SelectorModel, Token, combine_verdicts)

VERDICT_SYMBOLS = 104
END_SPREAD = 2  # cycles either side of the estimated END output
TIMER_MARGIN = 6  # verdicts closer than this to the limit are not predicted


class TimerSelectorModel(SelectorModel):
    """The selector model with the verdict timer.

    pulses holds the output cycles of sel_dil_symbol_o. After END leaves, a supplier's verdict is
    waited for until the 104th later pulse, and past it while no copy's verdict is in. A verdict that
    has not reached its FIFO head by then is given up, and the copy that is in decides. A verdict
    near the limit is listed as ambiguous.
    """

    def __init__(self, timeout, pulses, force_margin=12):
        super().__init__(timeout, force_margin)
        self.pulses = sorted(pulses)
        self.timer_notes = []
        self.given_up = []  # (copy, limit pulse)
        self.given_up_keys = set()
        self.waited_keys = set()  # bursts whose count started again at a verdict after the limit

    def run(self, events):
        self.timer_notes = []
        self.given_up = []
        self.given_up_keys = set()
        self.waited_keys = set()
        out = super().run(events)
        out.ambiguous += self.timer_notes
        return out

    def limit(self, end_out):
        index = bisect.bisect_right(self.pulses, end_out) + VERDICT_SYMBOLS - 1
        return self.pulses[index] if index < len(self.pulses) else None

    def limits(self, origin):
        """Earliest and latest cycle of the 104th pulse counted from an origin known within END_SPREAD."""
        return self.limit(origin - END_SPREAD), self.limit(origin + END_SPREAD)

    def verdict_state(self, copy, limits):
        """"taken" or "given up" for a copy's verdict against the limit; a case near it is noted and
        read as taken."""
        early, late = limits
        arrival = copy.verdict_time
        if arrival is None or arrival > late + TIMER_MARGIN:
            return "given up"
        if arrival + VISIBLE + 1 < early - TIMER_MARGIN:
            return "taken"
        self.timer_notes.append(f"verdict of {copy.desc} on path {copy.path} in at {arrival}, limit pulse "
                                f"between {early} and {late}")
        return "taken"

    def decide(self, voters, others, end_out):
        """Verdict kind and the cycle it leaves, or (None, None) while it would wait past the pulses.

        voters supplied bytes and ended with END, others are the remaining copies. The count starts
        when END leaves. While no copy's verdict is in, the selector waits, and a first verdict after
        the limit starts the count again. Once a verdict is in and the limit has passed, the missing
        ones are given up and the copy that is in decides.
        """
        enders = voters + [copy for copy in others if copy.kind == START and copy.end == END]
        arrivals = [copy.verdict_time for copy in enders if copy.verdict_time is not None]
        if not arrivals:
            return None, None
        first = min(arrivals)
        limits = self.limits(end_out)
        if None in limits:
            return None, None
        if first > limits[1] + TIMER_MARGIN:
            self.waited_keys.add(enders[0].key)
            limits = self.limits(first + VISIBLE)
            if None in limits:
                return None, None
        elif first + VISIBLE + 1 >= limits[0] - TIMER_MARGIN:
            self.timer_notes.append(f"first verdict of {enders[0].desc} in at {first}, limit pulse between "
                                    f"{limits[0]} and {limits[1]}")
        states = {id(copy): self.verdict_state(copy, limits) for copy in enders}
        if all(states[id(copy)] == "taken" for copy in voters):
            leave = max([end_out + 1] + [copy.verdict_time + VISIBLE + 1 for copy in voters])
            return combine_verdicts(voters), leave
        for copy in enders:
            if states[id(copy)] == "given up":
                self.given_up.append((copy, limits[1]))
        self.given_up_keys.add(enders[0].key)
        witnesses = [copy for copy in enders if states[id(copy)] == "taken"]
        kind = witnesses[0].verdict if len(witnesses) == 1 else SLIPPED
        return kind, limits[1] + 2

    def _alone(self, copy, when, index, ready, pops, absent):
        if copy.kind == MISSING or copy.end != END:
            return super()._alone(copy, when, index, ready, pops, absent)
        path = copy.path
        tokens = [Token(START, copy.desc)]
        t = when + 1
        first_pop = len(pops[path])
        for token, arrival in copy.bytes:
            t = max(t + 1, arrival + VISIBLE + 1)
            pops[path].append(t - 1)
            tokens.append(token)
        count = len(copy.bytes)
        tokens.append(Token(END, copy.desc))
        t = max(t + 1, copy.end_time + VISIBLE + 1)
        voters = [copy] if count else []
        others = [] if count else [copy]
        kind, leave = self.decide(voters, others, t) if voters else (CLEAN, t + 1)
        if kind is None:
            kind, leave = CLEAN, 10 ** 9
            self.timer_notes.append(f"{copy.desc} waits for its verdict past the last pulse")
        tokens.append(Token(kind, copy.desc))
        t = max(t + 1, leave)
        self._consume(copy, index, ready, max(t, copy.last_time() + VISIBLE + 1))
        self._pop_controls(copy, when, pops[path][first_pop:])
        counts = [0, 0]
        counts[path] = count
        copy_kind = COPY_NONE if count == 0 else (COPY_PATH0 if path == 0 else COPY_PATH1)
        return Burst(tokens, Report(copy.desc, copy_kind, counts[0], counts[1]), "", when, (copy,)), t + 1

    def _matched_verdict(self, copies, counts, desc, t):
        ends = [c.end_time + VISIBLE + 1 for c in copies if c.end == END]
        t = max([t + 1] + ends)
        voters = [c for c in copies if c.end == END and counts[c.path] > 0]
        others = [c for c in copies if c not in voters]
        kind, leave = self.decide(voters, others, t)
        if kind is None:
            kind, leave = CLEAN, 10 ** 9
            self.timer_notes.append(f"{desc} waits for its verdict past the last pulse")
        return kind, max(t + 1, leave)
