import json
import math
import os
import sys
from pathlib import Path

RESULTS = Path(__file__).resolve().parents[3] / "build" / os.environ.get("BGL_VERDICT_RESULTS", "verdict_threshold")
CASES = ["verdict_bpsk_6db", "verdict_bpsk_3db", "verdict_qpsk_8p5db", "verdict_qpsk_5p5db", "verdict_8psk_14db",
         "verdict_8psk_11db"]
WALK_THRESHOLDS = (2, 3, 4, 6, 8)  # sixteenths of 2 pi / M


def wilson(hits, total, z=1.96):
    if total == 0:
        return (0.0, 1.0)
    share = hits / total
    centre = (share + z * z / (2 * total)) / (1 + z * z / total)
    half = z * math.sqrt(share * (1 - share) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return (max(0.0, centre - half), min(1.0, centre + half))


def share_text(hits, total):
    if total == 0:
        return "none"
    low, high = wilson(hits, total)
    return f"{hits}/{total} = {hits / total:.3f} ({low:.3f} to {high:.3f})"


def classes(result):
    """Bursts by the step planned in them and by their rotation against the sent symbols."""
    runs = result["clean"] + result["slipped"]
    return {
        "clean": [run for run in runs if not run["stepped"] and run["rotation"] == 0],
        "stepped, slipped": [run for run in runs if run["stepped"] and run["rotation"] != 0],
        "stepped, clean": [run for run in runs if run["stepped"] and run["rotation"] == 0],
        "noise slip": [run for run in runs if not run["stepped"] and run["rotation"] != 0],
    }


def walk_share(group, sixteenths):
    sizes = [abs(run["walk"]) for run in group]
    return f"{sum(size < sixteenths / 16 for size in sizes)}/{len(sizes)}" if sizes else "none"


def main():
    missing = [name for name in CASES if not (RESULTS / f"{name}.json").exists()]
    if missing:
        print(f"verdict-threshold: no results for {', '.join(missing)}")
        return 1
    shares = ["| modulation | Es/N0 dB | class | bursts | quality rule passes | walk check passes | "
              "both pass: unverified (95 % interval) |",
              "|---|---|---|---|---|---|---|"]
    walks = ["| modulation | Es/N0 dB | class | "
             + " | ".join(f"walk under {t}/16 of 2 pi/M" for t in WALK_THRESHOLDS) + " | walk min / max |",
             "|---|---|---|" + "---|" * len(WALK_THRESHOLDS) + "---|"]
    for name in CASES:
        result = json.loads((RESULTS / f"{name}.json").read_text())
        point = f"| {result['modulation']} | {result['esn0_db']:.1f} |"
        for label, group in classes(result).items():
            if not group:
                continue
            walk_field = result.get("walk_field", 0)
            passes = sum(abs(run["walk"]) < walk_field / 256 for run in group) if walk_field else len(group)
            shares.append(f"{point} {label} | {len(group)} | {sum(run['quality'] for run in group)} | {passes} | "
                          f"{share_text(sum(run['unverified'] for run in group), len(group))} |")
            sizes = [abs(run["walk"]) for run in group]
            walks.append(f"{point} {label} | " + " | ".join(walk_share(group, t) for t in WALK_THRESHOLDS)
                         + f" | {min(sizes):.3f} / {max(sizes):.3f} |")
        if result.get("unjudged"):
            shares.append(f"{point} no blocked-UW verdict | {len(result['unjudged'])} | | | |")
        fields = f"VERDICT field {result['threshold']:#04x}, walk field {result.get('walk_field', 0):#04x}"
        shares.append(f"{point} ({fields}) | | | | |")
    text = "\n".join(shares) + "\n\n" + "\n".join(walks) + "\n"
    (RESULTS / "results.md").write_text(text)
    print(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
