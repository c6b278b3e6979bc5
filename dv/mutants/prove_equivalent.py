"""Prove surviving mutants equivalent to the original unit with eqy.

Writes the original and the mutated unit side by side in build/mutants/proof_<id>/
and runs eqy on them; exits non-zero unless eqy reports PASS. A row listed in
SBY_PROOFS is proved by its own SBY harness instead, and a row listed in
MACHINE_PROOFS by eqy with its state registers unmatched and ABC's PDR. With
--all every row of proved.tsv is proved again, and a missing tool or row fails
the run.
"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import bgl_sim  # noqa: E402
from run_mutants import HERE, ROOT, misplaced, read_tsv  # noqa: E402

# Children kept as black boxes, for units whose flattened proof does not finish.
# Both sides read them from the same unchanged sources, so eqy proves the inputs
# of each instance equal and takes its outputs as shared free inputs.
BLACK_BOXES = {
    "M38": ("bgl_regs_axil", "bgl_regs_status", "bgl_regs_store"),
}

# A row that differs from its unit only outside the reachable states is proved by SBY on the
# original unit instead. Its harness carries the mutated line, so the row's new text is checked.
SBY_PROOFS = {
    "M58": ("demap_quality_leak.sby", ".value_i    ({1'b1, energy_sum_q}),"),
}


# A row that differs only in states its state machine never enters is proved by eqy on the
# whole machine. The state registers stay unmatched on both sides and the ports that decode
# them are bound, so no partition takes them as free inputs. Induction then fails from pairs
# of machines that disagree, and ABC's PDR finds the invariant that rules them out.
MACHINE_PROOFS = {
    "M64": {
        "mutated": "from_hunt_q       <= 1'b1;",
        "unmatched": ("state_q", "from_hunt_q"),
        "bound": ("hunt_o", "header_wait_o", "in_window_o", "window_valid_o"),
    },
}
MACHINE_TIMEOUT = 1200  # seconds per partition


def prove_reachable(row):
    proof, mutated = SBY_PROOFS[row["id"]]
    if row["new"] != mutated:
        print(f"{row['id']}: the harness of {proof} carries {mutated!r}, not the row's new text, not proved")
        return 1
    work = ROOT / "build" / "mutants" / f"proof_{row['id']}"
    result = subprocess.run(["sby", "-f", "-d", str(work), proof], cwd=HERE, capture_output=True, text=True)
    print(result.stdout[-1500:])
    passed = result.returncode == 0 and "DONE (PASS" in result.stdout
    print(f"{row['id']}: {'proved equivalent over the reachable states' if passed else 'not proved'}")
    return 0 if passed else 1


def prove(mutant_id, jobs):
    rows = [r for r in read_tsv(HERE / "mutants.tsv") if r["id"] == mutant_id]
    if not rows:
        print(f"{mutant_id}: no such row in mutants.tsv, not proved")
        return 1
    row = rows[0]
    faults = misplaced([row])
    if faults:
        print(f"{faults[0]}, not proved")
        return 1
    if mutant_id in SBY_PROOFS:
        return prove_reachable(row)
    work = ROOT / "build" / "mutants" / f"proof_{mutant_id}"
    work.mkdir(parents=True, exist_ok=True)
    target = ROOT / row["file"]
    text = target.read_text()
    lines = text.splitlines(keepends=True)
    index = int(row["line"]) - 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    (work / "gold.sv").write_text(text)
    lines[index] = indent + row["new"] + "\n"
    (work / "gate.sv").write_text("".join(lines))

    others = " ".join(str(s) for s in bgl_sim.file_list("bdm.f") if s != target)
    boxes = BLACK_BOXES.get(mutant_id, ())
    boxed_here = [name for name in boxes if re.search(rf"^\s*module\s+{name}\b", text, re.M)]
    if boxed_here:
        print(f"{mutant_id}: {' '.join(boxed_here)} is defined in the mutated file and cannot be a black box, not proved")
        return 1
    machine = MACHINE_PROOFS.get(mutant_id)
    if machine and row["new"] != machine["mutated"]:
        print(f"{mutant_id}: its machine proof was set up for {machine['mutated']!r}, not the row's new text, not proved")
        return 1
    box_options = "".join(f" --blackboxed-module {name}" for name in boxes)
    config = ""
    # A generate loop run one past its array (M42) indexes out of range, which
    # slang refuses by default. Verilator builds such a mutant with a warning,
    # so the proof turns the error into a warning too.
    for side in ("gold", "gate"):
        config += (f"[{side}]\nread_slang {others} {work / (side + '.sv')} --top {row['unit']} -Wno-error=index-oob"
                   f"{box_options}\n")
        config += f"prep -top {row['unit']}\n\n"
    if machine:
        config += "[match *]\n"
        config += "".join(f"{side}-nomatch {name}\n" for name in machine["unmatched"] for side in ("gold", "gate"))
        config += "\n[collect *]\n" + "".join(f"bind {name}\n" for name in machine["bound"])
        config += f"\n[strategy sby]\nuse sby\ndepth 4\nengine abc pdr\ntimeout {MACHINE_TIMEOUT}\n"
    else:
        config += "[strategy sby]\nuse sby\ndepth 4\nengine smtbmc bitwuzla\n"
    (work / "proof.eqy").write_text(config)
    result = subprocess.run(["eqy", "-f", "proof.eqy", "-j", str(jobs)], cwd=work, capture_output=True, text=True)
    print(result.stdout[-1500:])
    passed = result.returncode == 0 and "DONE (PASS" in result.stdout
    print(f"{mutant_id}: {'proved equivalent' if passed else 'not proved'}")
    return 0 if passed else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids to prove")
    parser.add_argument("--all", action="store_true", help="every row of proved.tsv")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    ids = list(args.ids)
    if args.all:
        ids += [row["id"] for row in read_tsv(HERE / "proved.tsv")]
    if not ids:
        print("prove: no mutant to prove")
        return 1
    for tool in ("eqy", "sby", "yosys", "yosys-smtbmc", "bitwuzla"):
        if shutil.which(tool) is None:
            print(f"prove: {tool} is not on PATH, so no proof can run")
            return 1
    failed = [mutant_id for mutant_id in ids if prove(mutant_id, args.jobs) != 0]
    print(f"prove: {len(ids) - len(failed)} of {len(ids)} proved" + (f", not proved: {' '.join(failed)}" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
