from cocotb.utils import get_time_from_sim_steps

from bdm_bench import CLOCK_NS, decode_report
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SLIPPED = 2
# symbols from a frame's backstop to its first codeword at the output
OUTPUT_MARGIN = 512


def frames_from_reports(schedule, packets, frames):
    """Scoreboard checks of the given frames from the path reports: a frame with a reported burst must be
    delivered whole, decoded as the model gives it with every burst lost that no path reported or that
    was reported slipped by any path; a frame with no reported burst may be missing."""
    kept, slipped, reported = set(), set(), set()
    for packet in packets:
        fields = decode_report(packet)
        if fields["kind"] != 0 or fields["beats"] != 4:
            continue
        key = (fields["frame_count"], fields["b"])
        (slipped if fields["verdict"] == SLIPPED else kept).add(key)
        reported.add(fields["frame_count"])
    # in the diversity build a copy that found a rotation erases the burst
    kept -= slipped
    checks = {}
    for index in frames:
        frame = schedule.frames[index]
        if frame.frame_count not in reported:
            checks[index] = sb.FrameCheck(strict=False)
            continue
        missing = [b for b in range(frame.code.depth) if (frame.frame_count, b) not in kept]
        checks[index] = sb.FrameCheck(strict=True, results=tx.expected_frame(frame, missing_bursts=missing))
    return checks


def output_symbol(codeword):
    """Symbol count at which a codeword left, with samples running one per cycle from reset."""
    return get_time_from_sim_steps(codeword.time, "ns") / CLOCK_NS / 4


class TimedScoreboard(sb.Scoreboard):
    """Scoreboard that places an output frame only on a sent frame that ended before it left, and that
    left no later than the deinterleaver's backstop (the frame's length in BPSK from its first symbol)
    plus a margin for the verdict and the decoder. The time alone places a frame of failed codewords,
    whose data match no frame."""

    def compatible(self, index, group):
        spans = [(start, start + burst.symbol_count()) for (f, burst), start in zip(self.schedule.bursts,
                                                                                   self.schedule.burst_start)
                 if f == index]
        code = self.schedule.frames[index].code
        backstop = code.depth * (tx.UW_LENGTH + tx.HEADER_SYMBOLS + tx.payload_symbol_count(code.payload_bytes,
                                                                                           tx.MOD_BPSK))
        left = output_symbol(group[0])
        if not max(end for _, end in spans) <= left <= min(start for start, _ in spans) + backstop + OUTPUT_MARGIN:
            return None
        hits = super().compatible(index, group)
        # a frame of failed codewords is placed by its time, and the frame check then says what failed
        if hits == 0 and all(cw.failed for cw in group):
            return 1
        return hits


def log_output_times(dut, scoreboard):
    for index, group in scoreboard.matched:
        dut._log.info("frame %d out at about symbol %.0f, %d of %d codewords failed, erasures %s", index,
                      output_symbol(group[0]), sum(1 for cw in group if cw.failed), len(group),
                      [cw.erasures for cw in group])
