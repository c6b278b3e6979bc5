from pathlib import Path

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = file_list("common.f") + file_list("framing.f") + file_list("dv/sva/framing.f")


def test_frame_lock():
    run("framing/frame_sync", "bgl_frame_sync", SOURCES, HERE / "frame_lock_cocotb.py", "lock_from_reset")
