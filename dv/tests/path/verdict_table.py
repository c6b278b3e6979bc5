import json
import math
import sys
from pathlib import Path

RESULTS = Path(__file__).resolve().parents[3] / "build" / "verdict_threshold"
CASES = ["verdict_bpsk_6db", "verdict_bpsk_3db", "verdict_qpsk_8p5db", "verdict_qpsk_5p5db", "verdict_8psk_14db",
         "verdict_8psk_11db"]


def wilson(hits, total, z=1.96):
    if total == 0:
        return (0.0, 1.0)
    share = hits / total
    centre = (share + z * z / (2 * total)) / (1 + z * z / total)
    half = z * math.sqrt(share * (1 - share) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return (max(0.0, centre - half), min(1.0, centre + half))


def share_text(runs):
    hits = sum(run["unverified"] for run in runs)
    low, high = wilson(hits, len(runs))
    return f"{hits}/{len(runs)} = {hits / max(len(runs), 1):.3f} ({low:.3f} to {high:.3f})"


def percentiles(runs):
    codes = sorted(run["lowest"] for run in runs)
    if not codes:
        return "none"
    pick = lambda q: codes[min(len(codes) - 1, int(q * len(codes)))]  # noqa: E731
    return f"{codes[0]} / {pick(0.05)} / {pick(0.5)}"


def main():
    missing = [name for name in CASES if not (RESULTS / f"{name}.json").exists()]
    if missing:
        print(f"verdict-threshold: no results for {', '.join(missing)}")
        return 1
    lines = ["| modulation | Es/N0 dB | VERDICT field | clean unverified (95 % interval) | "
             "slipped unverified (95 % interval) | clean lowest code min / 5 % / median | "
             "slipped lowest code min / 5 % / median |",
             "|---|---|---|---|---|---|---|"]
    for name in CASES:
        result = json.loads((RESULTS / f"{name}.json").read_text())
        lines.append(f"| {result['modulation']} | {result['esn0_db']:.1f} | {result['threshold']:#04x} | "
                     f"{share_text(result['clean'])} | {share_text(result['slipped'])} | "
                     f"{percentiles(result['clean'])} | {percentiles(result['slipped'])} |")
    text = "\n".join(lines) + "\n"
    (RESULTS / "results.md").write_text(text)
    print(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
