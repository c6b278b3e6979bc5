"""Print the reacquisition results left by `make reacquisition` and the Es/N0 of the conditions."""

import json
import math
import sys
from pathlib import Path

from scipy import integrate, optimize

from reacq_cases import GAPS_S

RESULTS = Path(__file__).resolve().parents[3] / "build" / "reacq_results"
TARGET_SYMBOLS = 256
ESN0_DB = {"bpsk": 6.0, "qpsk": 8.5, "8psk": 14.0}
ORDERS = {"bpsk": 2, "qpsk": 4, "8psk": 8}


def psk_ser(order, esn0_db):
    """Exact uncoded symbol error rate of M-PSK on AWGN (Craig's integral)."""
    gamma = 10 ** (esn0_db / 10)
    if order == 2:
        return 0.5 * math.erfc(math.sqrt(gamma))
    angle = math.pi / order
    value, _ = integrate.quad(lambda theta: math.exp(-gamma * math.sin(angle) ** 2 / math.sin(theta) ** 2),
                              0, math.pi - angle)
    return value / math.pi


def esn0_at_ser(order, ser=1e-2):
    return optimize.brentq(lambda db: psk_ser(order, db) - ser, -5.0, 30.0)


def kind(record):
    """Blockage, and the drift when it is not the nominal one."""
    drift = record.get("drift", "nominal")
    return record.get("blockage", "dead") + ("" if drift == "nominal" else f"+{drift}")


def main():
    print("Es/N0 at an uncoded SER of 1e-2 (SciPy) against the Es/N0 of the runs:")
    low = False
    for name, order in ORDERS.items():
        needed = esn0_at_ser(order)
        print(f"  {name:5s} SER 1e-2 at {needed:5.2f} dB, runs at {ESN0_DB[name]:5.2f} dB")
        low |= ESN0_DB[name] < needed
    records = [json.loads(path.read_text()) for path in sorted(RESULTS.glob("*.json"))]
    if not records:
        print(f"no results in {RESULTS}")
        return 1
    print()
    header = ("build      case                             Es/N0  "
              + "  ".join(f"{g:>7g} s" for g in GAPS_S) + "  result")
    print(header)
    print("-" * len(header))
    worst = {}
    failed = set()
    unclean = 0
    for record in records:
        cells = []
        for gap in record["gaps"]:
            values = list(gap["lock"].values()) if gap["lock"] else [None]
            value = None if any(v is None for v in values) else max(values)
            counters = gap.get("counters") or {"0": (gap.get("warm"), gap.get("cold"), None)}
            warm_only = all(c[0] == 1 and c[1] == 0 for c in counters.values())
            clean = gap.get("first_clean")
            unclean += clean is not True
            mark = ("" if warm_only else "*") + ("" if clean else "x" if clean is False else "?")
            cells.append(f"{'  none' if value is None else f'{value:6.0f}'}{mark:2s}")
            key = (record["build"], record["modulation"], record["rolloff"], record["rate_msym"], kind(record),
                   gap["seconds"])
            previous = worst.get(key, 0)
            worst[key] = None if value is None or previous is None else max(previous, value)
        stray = sum(gap.get("stray_erasures", 0) for gap in record["gaps"])
        result = ("pass" if not record["errors"] else "FAIL: " + record["errors"][0][:70]) + (
            f" ({stray} stray erasures)" if stray else "")
        if record["errors"]:
            failed.add((record["build"], record["modulation"], record["rolloff"], record["rate_msym"], kind(record)))
        print(f"{record['build']:10s} {record['case']:32s} {record['esn0_db']:5.1f}  " + "  ".join(cells)
              + f"  {result}")
    print("\nsymbols from each return to both locks on every path of the build; * when the return was not one "
          "warm acquisition on every path, x when the first whole burst after the return was not decoded with "
          "no erasure, ? when it was not checked; stray erasures are erased bytes in later bursts, where no "
          "blockage was")
    print("\nworst over seeds against 256 symbols (lock), and whether every run of the group passed its other "
          "checks (bursts after each return decoded with no erasure, warm returns, tick count):")
    groups = sorted({key[:5] for key in worst})
    overall = 0.0
    for group in groups:
        values = [worst.get(group + (g,)) for g in GAPS_S]
        text = "  ".join("  none " if v is None else f"{v:6.0f} " for v in values)
        met = all(v is not None and v <= TARGET_SYMBOLS for v in values)
        if group[4].startswith("noise"):
            overall = None if overall is None or any(v is None for v in values) else max([overall] + values)
        build, modulation, rolloff, rate, blockage = group
        print(f"  {build:10s} {modulation:5s} roll-off {rolloff:.2f} {rate:3d} Msym/s {blockage:12s} {text}  "
              f"lock {'met' if met else 'MISSED'}, runs {'failed' if group in failed else 'passed'}")
    print()
    print_gap_rows(records)
    print(f"\nworst symbols to both locks over the runs with the noise through the gap: "
          f"{'none (a return never locked)' if overall is None else f'{overall:.0f}'} against {TARGET_SYMBOLS}")
    print(f"returns whose first whole burst was not shown clean: {unclean} of "
          f"{sum(len(r['gaps']) for r in records)}")
    return 1 if low else 0


def print_gap_rows(records):
    """One row per gap: locks, first burst, stored drift against the channel's and the error of the
    warm prediction at the return."""
    header = (f"{'build':10s} {'case':32s} {'gap s':>6s} {'locks':>6s}  {'first burst':11s} "
              f"{'stored drift':>20s} {'channel':>9s} {'prediction error, Rs':>22s}")
    print("per gap: symbols from the return to both locks (against 256), the first whole burst after the "
          "return, STORE_DRIFT read during the gap and the channel's drift in FCW per tick, and the warm "
          "prediction (PATH_FCW in the warm search) less the channel's carrier at the return, per path")
    print(header)
    print("-" * len(header))
    for record in records:
        for gap in record["gaps"]:
            values = list(gap["lock"].values()) if gap["lock"] else [None]
            value = None if any(v is None for v in values) else max(values)
            clean = gap.get("first_clean")
            first = "clean" if clean else "not clean" if clean is False else "not checked"
            stored = gap.get("stored_drift")
            channel = gap.get("channel_drift")
            errors = gap.get("prediction_error")
            if stored is None or channel is None or errors is None:
                raise SystemExit(f"{record['case']}: no drift or prediction figures in the results (an older run)")
            drifts = " ".join(f"{stored[path]:9.4f}" for path in sorted(stored))
            predictions = " ".join(f"{errors[path]:+10.2e}" for path in sorted(errors)) or "not warm"
            print(f"{record['build']:10s} {record['case']:32s} {gap['seconds']:6g} "
                  f"{'none' if value is None else f'{value:.0f}':>6s}  {first:11s} {drifts:>20s} {channel:9.4f} "
                  f"{predictions:>22s}")


if __name__ == "__main__":
    sys.exit(main())
