import numpy as np

from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx


def schedule():
    specs = [(tx.Code(40, 8, 1, 2), tx.MOD_QPSK), (tx.Code(48, 16, 1, 4), tx.MOD_BPSK),
             (tx.Code(33, 32, 2, 1), tx.MOD_8PSK), (tx.Code(48, 16, 1, 4), tx.MOD_QPSK)]
    return tx.build_schedule(specs, np.random.default_rng(4))


def output(frames, results=None):
    """Codewords as the block should send them."""
    codewords = []
    for index, frame in enumerate(frames):
        for result in (results or {}).get(index) or tx.expected_frame(frame):
            tuser = result.corrected | (result.erasures << 8) | (int(result.failed) << 16)
            tuser |= int(result.frame_first) << 17
            data = result.data if result.data is not None else bytes(frame.code.k)
            codewords.append(sb.ObservedCodeword(bytes(data), [tuser] * len(data)))
    return codewords


def test_clean_output_passes():
    s = schedule()
    board = sb.Scoreboard(s)
    assert board.compare(output(s.frames)), board.errors
    assert [index for index, _ in board.matched] == [0, 1, 2, 3]


def test_missing_frame_and_wrong_byte_are_caught():
    s = schedule()
    codewords = output(s.frames[:2] + s.frames[3:])
    board = sb.Scoreboard(s)
    assert not board.compare(codewords)
    assert any("frame 2" in e and "not delivered" in e for e in board.errors)

    codewords = output(s.frames)
    codewords[5].data = codewords[5].data[:3] + bytes([codewords[5].data[3] ^ 1]) + codewords[5].data[4:]
    board = sb.Scoreboard(s)
    assert not board.compare(codewords)


def test_tuser_checks():
    s = schedule()
    codewords = output(s.frames)
    codewords[2].tuser = [codewords[2].tuser[0] | (1 << 20)] * len(codewords[2].tuser)
    codewords[3].tuser = [codewords[3].tuser[0] | 1] + codewords[3].tuser[1:]
    board = sb.Scoreboard(s, default=sb.FrameCheck(True, True))
    assert not board.compare(codewords)
    text = " ".join(board.errors)
    assert "TUSER[23:18]" in text and "changes within" in text


def test_lost_burst_exact_and_lenient_prefix():
    s = schedule()
    lost = tx.expected_frame(s.frames[1], missing_bursts=[2])
    codewords = output(s.frames[1:], {0: lost})
    checks = {0: sb.FrameCheck(strict=False), 1: sb.FrameCheck(True, True, lost)}
    board = sb.Scoreboard(s, checks)
    assert board.compare(codewords), board.errors
    # the erasures must be reported
    wrong = output(s.frames[1:])
    board = sb.Scoreboard(s, {0: sb.FrameCheck(strict=False), 1: sb.FrameCheck(True, True, lost)})
    assert not board.compare(wrong)
    assert any("erasures 0, expected 12" in e for e in board.errors)


def test_failed_codeword_must_be_flagged():
    s = schedule()
    results = tx.expected_frame(s.frames[0], missing_bursts=[1])
    assert all(r.failed for r in results)
    codewords = output(s.frames, {0: results})
    board = sb.Scoreboard(s, {0: sb.FrameCheck(True, True, results)})
    assert board.compare(codewords), board.errors
    for cw in codewords[:2]:
        cw.tuser = [t & ~(1 << 16) for t in cw.tuser]
    board = sb.Scoreboard(s, {0: sb.FrameCheck(True, True, results)})
    assert not board.compare(codewords)
