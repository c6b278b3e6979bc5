"""Bit layouts of bgl_pkg packed types and register reset values, read from the RTL sources."""

import re
from functools import lru_cache

from bgl_sim import ROOT

PKG = ROOT / "rtl" / "common" / "bgl_pkg.sv"
REGS = ROOT / "rtl" / "top" / "bgl_regs.sv"


def _strip_comments(text):
    return re.sub(r"//[^\n]*", "", text)


class Layout:
    """A packed struct: fields from the MSB down, each a width or a nested Layout."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields  # [(name, width, Layout or None)]
        self.width = sum(width for _, width, _ in fields)

    def offsets(self):
        shift = self.width
        for name, width, sub in self.fields:
            shift -= width
            yield name, shift, width, sub

    def pack(self, values):
        word = 0
        for name, shift, width, sub in self.offsets():
            value = values.get(name, 0)
            if sub is not None and isinstance(value, dict):
                value = sub.pack(value)
            word |= (int(value) & ((1 << width) - 1)) << shift
        return word

    def unpack(self, word):
        out = {}
        for name, shift, width, sub in self.offsets():
            value = (int(word) >> shift) & ((1 << width) - 1)
            out[name] = sub.unpack(value) if sub is not None else value
        return out


class Package:
    def __init__(self, path=PKG):
        text = _strip_comments(path.read_text())
        self.constants = {}
        for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
            try:
                self.constants[name] = self._eval(value)
            except (NameError, SyntaxError):
                pass
        self.enums = {}
        for width, name in re.findall(r"typedef\s+enum\s+logic\s*\[([^\]]+)\]\s*\{[^}]*\}\s*(\w+)\s*;", text):
            self.enums[name] = self._range_width(width)
        self.structs = {}
        for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
            self.structs[name] = body
        self.aliases = {}
        for width, name in re.findall(r"typedef\s+logic(?:\s+signed)?\s*\[([^\]]+)\]\s*(\w+)\s*;", text):
            self.aliases[name] = self._range_width(width)

    def _eval(self, expression):
        expression = expression.replace("'", "")
        return int(eval(expression, {"__builtins__": {}}, dict(self.constants)))

    def _range_width(self, text):
        high, low = text.split(":")
        return abs(self._eval(high) - self._eval(low)) + 1

    @lru_cache(maxsize=None)
    def layout(self, name):
        fields = []
        for line in self.structs[name].split(";"):
            line = line.strip()
            if not line:
                continue
            match = re.match(r"(\w+)(?:\s+signed)?\s*((?:\[[^\]]+\]\s*)*)\s*(\w+)$", line)
            if not match:
                raise ValueError(f"{name}: cannot read field '{line}'")
            kind, ranges, field = match.groups()
            width, sub = self.type_width(kind)
            for text in re.findall(r"\[([^\]]+)\]", ranges):
                width *= self._range_width(text)
                sub = None
            fields.append((field, width, sub))
        return Layout(name, fields)

    def type_width(self, kind):
        if kind == "logic":
            return 1, None
        if kind in self.enums:
            return self.enums[kind], None
        if kind in self.aliases:
            return self.aliases[kind], None
        if kind in self.structs:
            sub = self.layout(kind)
            return sub.width, sub
        raise ValueError(f"unknown type {kind}")


@lru_cache(maxsize=1)
def package():
    return Package()


@lru_cache(maxsize=1)
def register_resets():
    """{NAME: value} of the configuration reset values in the register file."""
    text = _strip_comments(REGS.read_text())
    return {name: int(value.replace("_", ""), 16)
            for name, value in re.findall(r"localparam\s+logic\s*\[31:0\]\s+(\w+)_RESET\s*=\s*32'h([0-9A-Fa-f_]+)", text)}


def gain(value):
    return {"mantissa": (value >> 5) & 0xF, "shift": value & 0x1F}


def path_config(**overrides):
    """path_cfg_t fields as the register file drives them from its reset values.

    overrides replace whole register values by name (CTRL, SEARCH, ...)."""
    regs = dict(register_resets())
    regs.setdefault("BASE_FCW", 0)
    regs.update(overrides)
    ctrl = regs["CTRL"]
    return {
        "ingest": {
            "enter_threshold": regs["BLOCK_THRESHOLD"] & 0xFFFF,
            "exit_threshold": regs["BLOCK_THRESHOLD"] >> 16,
            "agc_target": regs["AGC"] & 0xFFFF,
            "agc_shift": (regs["AGC"] >> 16) & 0xF,
            "dc_shift": (regs["AGC"] >> 20) & 0xF,
            "ref_shift": (regs["AGC"] >> 24) & 0xF,
        },
        "search": {
            "m_acq_log2": (ctrl >> 12) & 3,
            "search_frames": regs["SEARCH"] & 0x3F,
            "peak_threshold": regs["SEARCH"] >> 16,
            "warm_window": regs["SEARCH_WINDOW"],
        },
        "timing": {
            "block_log2": regs["TIMING"] & 3,
            "squared_envelope": (regs["TIMING"] >> 4) & 1,
            "rate_clamp_ppm": regs.get("TIMING_RATE", 0) & 0xFF,
            "rate_span_log2": (regs.get("TIMING_RATE", 0) >> 8) & 3,
            "acq_kp": gain(regs["TIMING_ACQ_GAIN"]),
            "acq_ki": gain(regs["TIMING_ACQ_GAIN"] >> 16),
            "track_kp": gain(regs["TIMING_TRACK_GAIN"]),
            "track_ki": gain(regs["TIMING_TRACK_GAIN"] >> 16),
        },
        "carrier": {
            "acq_kp": gain(regs["CARRIER_ACQ_GAIN"]),
            "acq_ki": gain(regs["CARRIER_ACQ_GAIN"] >> 16),
            "track_kp": gain(regs["CARRIER_TRACK_GAIN"]),
            "track_ki": gain(regs["CARRIER_TRACK_GAIN"] >> 16),
            "seed_log2": regs["CARRIER_LOCK"] & 0x1F,
            "lock_threshold": regs["CARRIER_LOCK"] >> 16,
            "lock_enter": (regs["CARRIER_LOCK"] >> 8) & 0xF,
            "lock_leave": (regs["CARRIER_LOCK"] >> 12) & 0xF,
        },
        "demap": {"erase_threshold": regs["DEMAP"] & 0xFF},
        "frame": {
            "uw_threshold": regs["FRAME"] & 0xFFFF,
            "miss_limit": (regs["FRAME"] >> 16) & 0xF,
            "verdict_bpsk": regs.get("VERDICT", 0) & 0xFF,
            "verdict_qpsk": (regs.get("VERDICT", 0) >> 8) & 0xFF,
            "verdict_8psk": (regs.get("VERDICT", 0) >> 16) & 0xFF,
            "verdict_walk": (regs.get("VERDICT", 0) >> 24) & 0xFF,
        },
        "acq": {
            "enable": ctrl & 1,
            "restart": 0,
            "carrier_select": (ctrl >> 4) & 0xF,
            "rolloff": (ctrl >> 8) & 3,
            "base_fcw": regs["BASE_FCW"],
            "short_gap_ticks": regs["GAP"] & 0xFFFF,
            "phase_gap_ticks": regs.get("PHASE_GAP", 0) & 0xFFFFFF,
            "retry_ticks": regs["RETRY"] & 0xFFFF,
            "trial_delay_ticks": regs.get("TRIAL_DELAY", 0) & 0xFFFFFF,
            "trial_period_ticks": regs.get("TRIAL_PERIOD", 0) & 0xFFFF,
            "store_update_log2": regs.get("STORE", 0) & 0xF,
            "store_alpha_shift": (regs.get("STORE", 0) >> 4) & 0xF,
            "store_beta_shift": (regs.get("STORE", 0) >> 8) & 0xF,
            "warm_window": regs["SEARCH_WINDOW"],
            "store_freq_error": regs.get("STORE_ERROR", 0) & 0xFFFF,
            "store_drift_error": regs.get("STORE_ERROR", 0) >> 16,
        },
    }
