from dataclasses import dataclass, field

from model.bglmodel import selector as sm


@dataclass
class Shape:
    """How both paths send: byte spacing in cycles, gaps around the verdict, path 1's lag in cycles."""

    spacing: int = 3
    verdict_gap: tuple = (4, 40)
    header_gap: tuple = (16, 60)
    skew: int = 0  # path 1 minus path 0, cycles; negative when path 1 leads


@dataclass
class Plan:
    """One burst as sent, and what each path makes of it."""

    desc: sm.Desc
    fates: list = field(default_factory=lambda: ["normal", "normal"])  # normal, missing, drop, abort, slip, unchecked, unverified
    abort_at: list = field(default_factory=lambda: [0, 0])
    other_desc: sm.Desc | None = None  # path 1's header when it disagrees


def random_desc(rng, frame_count, b, code):
    n, p, m, d = code
    return sm.Desc(frame_count % 4096, b, n, p, m, d, rng.randrange(3))


def random_code(rng, min_payload=3, max_payload=160):
    while True:
        p = rng.randint(2, 16)
        low = max(p + 1, min_payload // 4)
        n = rng.randint(low, 255) if min_payload > 100 else rng.randint(p + 1, min(255, p + 60))
        m = rng.randint(1, 4)
        d = rng.randint(1, min(6, n))
        if min_payload <= m * n <= max_payload:
            return (n, p, m, d)


def plan_frames(rng, frames, first_frame=None, min_payload=3, max_payload=160):
    plans = []
    frame_count = rng.randrange(4096) if first_frame is None else first_frame
    for _ in range(frames):
        code = random_code(rng, min_payload, max_payload)
        for b in range(code[3]):
            plans.append(Plan(random_desc(rng, frame_count, b, code)))
        frame_count += 1
    return plans


def add_fates(rng, plans, rates):
    """rates: fate -> probability per path and burst; abort points and header disagreements drawn here."""
    for plan in plans:
        for path in range(2):
            draw = rng.random()
            total = 0.0
            for fate, rate in rates.items():
                if fate == "mismatch":
                    continue
                total += rate
                if draw < total:
                    plan.fates[path] = fate
                    break
            if plan.fates[path] == "abort":
                plan.abort_at[path] = rng.randrange(plan.desc.payload)
        if rng.random() < rates.get("mismatch", 0.0):
            other = plan.desc.modulation
            plan.other_desc = sm.Desc(plan.desc.frame_count, plan.desc.b, plan.desc.n, plan.desc.p, plan.desc.m,
                                      plan.desc.d, (other + 1 + rng.randrange(2)) % 3)


def byte_pair(rng, erase_state, tie_rate=0.1):
    """Bytes of both paths for one position: per-path data, erasure runs and reliabilities."""
    data = rng.randrange(256)
    out = []
    for path in range(2):
        # erasure runs like blockages: enter and leave with small probabilities
        if erase_state[path]:
            erase_state[path] = rng.random() > 0.1
        else:
            erase_state[path] = rng.random() < 0.03
        value = data if rng.random() < 0.7 else rng.randrange(256)
        out.append(sm.Token(sm.BYTE, data=value, erased=int(erase_state[path]), reliability=rng.randrange(256)))
    if rng.random() < tie_rate:
        out[1] = sm.Token(sm.BYTE, data=out[1].data, erased=out[0].erased, reliability=out[0].reliability)
    return out


def build_streams(rng, plans, shape):
    """Per path a list of (cycle, Token), one token a cycle at most; path 1 shifted by shape.skew."""
    streams = [[], []]
    erase_state = [False, False]
    t = 0
    for plan in plans:
        size = plan.desc.payload
        pairs = [byte_pair(rng, erase_state) for _ in range(size)]
        start = t
        first_byte = start + 1 + rng.randint(0, 2)
        byte_times = [first_byte + i * shape.spacing for i in range(size)]
        end = byte_times[-1] + 1
        verdict = end + rng.randint(*shape.verdict_gap)
        verdict_kind = [sm.SLIPPED if plan.fates[path] in ("slip", "unchecked") else
                        sm.UNVERIFIED if plan.fates[path] == "unverified" else sm.CLEAN for path in range(2)]
        for path in range(2):
            shift = shape.skew if path == 1 else 0
            fate = plan.fates[path]
            desc = plan.other_desc if path == 1 and plan.other_desc is not None else plan.desc
            out = streams[path]
            if fate == "drop":
                continue
            if fate == "missing":
                out.append((start + shift, sm.Token(sm.MISSING, desc)))
                continue
            out.append((start + shift, sm.Token(sm.START, desc)))
            count = plan.abort_at[path] if fate == "abort" else size
            for i in range(count):
                out.append((byte_times[i] + shift, pairs[i][path]))
            if fate == "abort":
                out.append(((byte_times[count] if count < size else end) + shift, sm.Token(sm.ABORT, desc)))
                continue
            out.append((end + shift, sm.Token(sm.END, desc)))
            unchecked = int(fate == "unchecked")
            out.append((verdict + shift, sm.Token(verdict_kind[path], desc, erased=unchecked)))
        t = verdict + rng.randint(*shape.header_gap)
    low = min(time for stream in streams for time, _ in stream) if any(streams) else 0
    result = []
    for stream in streams:
        stream.sort(key=lambda item: item[0])
        shifted = [(time - low, token) for time, token in stream]
        for (a, _), (b, _) in zip(shifted, shifted[1:]):
            assert b > a, "two tokens of one path in one cycle"
        result.append(shifted)
    return result


def closing_plans(rng, after, count=2):
    """Matched bursts of a new frame, long enough to time out any head left waiting, that carry the
    last late bytes in their reports."""
    frame_count = (after.frame_count + 1) % 4096
    code = (200, 8, 1, count)
    return [Plan(random_desc(rng, frame_count, b, code)) for b in range(count)]


def with_closing(rng, plans, shape, gap=600):
    """Streams of the plans, then after an idle gap the closing bursts sent in step on both paths."""
    streams = build_streams(rng, plans, shape)
    tail = build_streams(rng, closing_plans(rng, plans[-1].desc), Shape(spacing=shape.spacing))
    end = max(stream[-1][0] for stream in streams if stream) + gap
    return [stream + [(time + end, token) for time, token in extra] for stream, extra in zip(streams, tail)]


def copy_tokens(rng, desc, start, count=None, spacing=1, close=sm.END, verdict=sm.CLEAN, verdict_gap=1):
    """One path's copy of a burst from cycle start: START, count bytes (the whole payload unless given)
    every spacing cycles, then END and its verdict verdict_gap cycles later, or ABORT."""
    count = desc.payload if count is None else count
    out = [(start, sm.Token(sm.START, desc))]
    for i in range(count):
        out.append((start + 1 + i * spacing, sm.Token(sm.BYTE, data=rng.randrange(256), erased=int(rng.random() < 0.1),
                                                      reliability=rng.randrange(256))))
    end = out[-1][0] + 1
    out.append((end, sm.Token(close, desc)))
    if close == sm.END:
        out.append((end + verdict_gap, sm.Token(verdict, desc)))
    return out


def missing_tokens(descs, start, spacing):
    """MISSING tokens for the descriptors, one every spacing cycles from cycle start."""
    return [(start + i * spacing, sm.Token(sm.MISSING, desc)) for i, desc in enumerate(descs)]


def followed_by(streams, later, gap):
    """later's streams placed gap cycles after the last token of streams."""
    end = max(stream[-1][0] for stream in streams if stream) + gap
    return [stream + [(time + end, token) for time, token in extra] for stream, extra in zip(streams, later)]
