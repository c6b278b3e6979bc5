import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

DESC_FIELDS = [("frame_count", 12), ("b", 4), ("n", 8), ("p", 6), ("m_minus1", 3), ("d_minus1", 4),
               ("modulation", 2)]
PATH_FIELDS = [("desc", DESC_FIELDS), ("verdict", 2), ("esn0", 16), ("frequency", 32)]
SELECTION_FIELDS = [("desc", DESC_FIELDS), ("copy", 2), ("path0_bytes", 11), ("path1_bytes", 11),
                    ("late_bytes", 11)]
PATH_REPORT_BITS = sum(width for _, width in DESC_FIELDS) + 2 + 16 + 32
DECODE_FIELDS = [("cw_ok", 1), ("cw_corrected", 1), ("cw_failed", 1), ("erasures", 8), ("frame_overflow", 1),
                 ("burst_dropped", 1)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        if isinstance(width, list):
            inner = pack(width, values[name])
            word = (word << sum(w for _, w in width)) | inner
        else:
            word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def random_desc(rng):
    return dict(frame_count=rng.randrange(4096), b=rng.randrange(16), n=rng.randrange(3, 256),
                p=rng.randrange(2, 33), m_minus1=rng.randrange(8), d_minus1=rng.randrange(16),
                modulation=rng.randrange(3))


def desc_beat(desc):
    return (desc["n"] | desc["p"] << 8 | desc["m_minus1"] << 14 | desc["d_minus1"] << 17 | desc["b"] << 21
            | desc["modulation"] << 25)


def path_packet(path, report, counts):
    """The four beats of a path report (Report packet table); counts are (ok, corrected, failed)."""
    beat1 = report["desc"]["frame_count"] | report["verdict"] << 12 | (report["esn0"] & 0xFFFF) << 16
    beat3 = counts[0] | counts[1] << 10 | counts[2] << 20
    return [desc_beat(report["desc"]) | path << 27, beat1, report["frequency"] & 0xFFFFFFFF, beat3]


def selection_packet(report):
    """The specified fields of a selection report (Selection report packet table) and their masks."""
    beats = [desc_beat(report["desc"]) | 1 << 28 | report["copy"] << 30, report["desc"]["frame_count"],
             report["path0_bytes"] | report["path1_bytes"] << 16, report["late_bytes"]]
    masks = [0xFFFFFFFF, 0xFFFF0FFF, 0x07FF07FF, 0x000007FF]
    return beats, masks


class ReportBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.beats = []  # (data, last)

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.path_report_valid_i.value = 0
        dut.path_report_i.value = 0
        dut.sel_report_valid_i.value = 0
        dut.sel_report_i.value = 0
        dut.decode_events_i.value = 0
        dut.report_ready_i.value = 1
        Clock(dut.clk_i, 2500, unit="ps").start(start_high=False)
        for _ in range(6):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.report_valid_o.value) and int(dut.report_ready_i.value):
                self.beats.append((int(dut.report_data_o.value), int(dut.report_last_o.value)))

    def path_report(self):
        return dict(desc=random_desc(self.rng), verdict=self.rng.randrange(3),
                    esn0=self.rng.randrange(-2000, 8000), frequency=self.rng.randrange(-(1 << 31), 1 << 31))

    def selection_report(self):
        return dict(desc=random_desc(self.rng), copy=self.rng.randrange(4), path0_bytes=self.rng.randrange(2048),
                    path1_bytes=self.rng.randrange(2048), late_bytes=self.rng.randrange(2048))

    async def present(self, paths, selection):
        """Reports of the given paths and a selection report (or None) in one cycle."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        valid, word = 0, 0
        for path, report in paths.items():
            valid |= 1 << path
            word |= pack(PATH_FIELDS, report) << (path * PATH_REPORT_BITS)
        dut.path_report_valid_i.value = valid
        dut.path_report_i.value = word
        dut.sel_report_valid_i.value = int(selection is not None)
        dut.sel_report_i.value = pack(SELECTION_FIELDS, selection) if selection is not None else 0
        await FallingEdge(dut.clk_i)
        dut.path_report_valid_i.value = 0
        dut.sel_report_valid_i.value = 0

    async def decode(self, kinds):
        for kind in kinds:
            await FallingEdge(self.dut.clk_i)
            self.dut.decode_events_i.value = pack(DECODE_FIELDS, dict({name: 0 for name, _ in DECODE_FIELDS},
                                                                      **{kind: 1}))
        await FallingEdge(self.dut.clk_i)
        self.dut.decode_events_i.value = 0

    async def idle(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)


@cocotb.test()
async def reports_meet(dut):
    """Reports of both paths and a selection report in one cycle are queued path 0, path 1, selection;
    every field is where the packet tables put it, and the codeword counts go with the first path
    report accepted after them."""
    bench = ReportBench(dut, 5)
    await bench.start()
    expected = []  # (beats, masks)
    full = [0xFFFFFFFF] * 4
    counts = [0, 0, 0]  # decoded since the last path report

    async def case(paths, selection, decoded=()):
        for kind in decoded:
            counts[("cw_ok", "cw_corrected", "cw_failed").index(kind)] += 1
        await bench.decode(decoded)
        await bench.present(paths, selection)
        for path in sorted(paths):
            expected.append((path_packet(path, paths[path], counts), full))
            counts[:] = [0, 0, 0]
        if selection is not None:
            expected.append(selection_packet(selection))
        await bench.idle(40)

    await case({0: bench.path_report()}, None, ["cw_ok"] * 3 + ["cw_failed"])
    await case({0: bench.path_report(), 1: bench.path_report()}, bench.selection_report(),
               ["cw_corrected"] * 2 + ["cw_ok"])
    await case({1: bench.path_report()}, bench.selection_report(), ["cw_failed"] * 2)
    await case({0: bench.path_report()}, bench.selection_report())
    await case({0: bench.path_report(), 1: bench.path_report()}, None, ["cw_ok"])
    await case({}, bench.selection_report(), ["cw_corrected"])
    await case({1: bench.path_report()}, None)

    errors = []
    packets = [bench.beats[i:i + 4] for i in range(0, len(bench.beats), 4)]
    if len(packets) != len(expected):
        errors.append(f"{len(packets)} packets, expected {len(expected)}")
    for number, (packet, (beats, masks)) in enumerate(zip(packets, expected)):
        data = [beat for beat, _ in packet]
        lasts = [last for _, last in packet]
        got = [value & mask for value, mask in zip(data, masks)]
        if got != beats or lasts != [0, 0, 0, 1]:
            errors.append(f"packet {number}: {[hex(v) for v in data]} last {lasts}, expected "
                          f"{[hex(v) for v in beats]}")
    for text in errors:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors"
