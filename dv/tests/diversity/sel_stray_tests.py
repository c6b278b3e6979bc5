import random

import cocotb

from model.bglmodel import selector as sm
from sel_stim import copy_tokens, followed_by, missing_tokens, random_desc
from sel_tests import SEED, drops, later_traffic, lone_burst, run_streams


@cocotb.test()
async def stray_verdict_dropped(dut):
    """A verdict not following END is dropped and takes no control entry. While the selector is busy
    with path 1's burst, path 0 sends a 4-byte burst with a CLEAN between its second and third byte,
    then END, CLEAN, a second CLEAN and 13 MISSING tokens. The burst's three entries and the 13
    MISSING tokens fill the 16 control entries exactly, so nothing is dropped. Had either stray
    CLEAN been written, the last MISSING would have been dropped."""
    rng = random.Random(SEED + 29)
    timeout = 100
    _, path0, path1 = lone_burst(rng, 2300)
    short = random_desc(rng, 2301, 0, (4, 2, 1, 1))
    copy = copy_tokens(rng, short, 1, spacing=2)
    path0 += copy[:3] + [(copy[2][0] + 1, sm.Token(sm.CLEAN, short))] + copy[3:]
    path0.append((path0[-1][0] + 1, sm.Token(sm.CLEAN, short)))
    frame = [random_desc(rng, 2302, b, (3, 2, 1, 13)) for b in range(13)]
    path0 += missing_tokens(frame, path0[-1][0] + 2, 1)
    streams = followed_by([path0, path1], later_traffic(rng, 2303), 300)

    model = sm.SelectorModel(timeout)
    expected = sm.run_admitted(model, streams)
    assert not expected.ambiguous, expected.ambiguous
    assert not any(model.left), "stimulus: tokens left in the model"
    assert [token.kind for _, _, token in model.stray] == [sm.CLEAN] * 2, f"stimulus: stray {model.stray}"
    assert drops(model) == [[], []], drops(model)
    left = [burst.report.desc for burst in expected.bursts]
    assert short in left and frame[12] in left, [str(desc) for desc in left]
    await run_streams(dut, streams, expected, timeout, SEED + 29)
