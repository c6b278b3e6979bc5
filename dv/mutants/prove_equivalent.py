"""Prove a surviving mutant equivalent to the original unit with eqy.

Writes the original and the mutated unit side by side in build/mutants/proof_<id>/
and runs eqy on them; exits non-zero unless eqy reports PASS.
"""

import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import bgl_sim  # noqa: E402
from run_mutants import HERE, ROOT, read_tsv  # noqa: E402


def main(mutant_id):
    row = next(r for r in read_tsv(HERE / "mutants.tsv") if r["id"] == mutant_id)
    work = ROOT / "build" / "mutants" / f"proof_{mutant_id}"
    work.mkdir(parents=True, exist_ok=True)
    target = ROOT / row["file"]
    text = target.read_text()
    lines = text.splitlines(keepends=True)
    index = [i for i, line in enumerate(lines) if line.strip() == row["old"]][0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    (work / "gold.sv").write_text(text)
    lines[index] = indent + row["new"] + "\n"
    (work / "gate.sv").write_text("".join(lines))

    others = " ".join(str(s) for s in bgl_sim.file_list("bdm.f") if s != target)
    config = ""
    for side in ("gold", "gate"):
        config += f"[{side}]\nread_slang {others} {work / (side + '.sv')} --top {row['unit']}\n"
        config += f"prep -top {row['unit']}\n\n"
    config += "[strategy sby]\nuse sby\ndepth 4\nengine smtbmc bitwuzla\n"
    (work / "proof.eqy").write_text(config)
    result = subprocess.run(["eqy", "-f", "proof.eqy", "-j", "4"], cwd=work, capture_output=True, text=True)
    print(result.stdout[-1500:])
    passed = result.returncode == 0 and "DONE (PASS" in result.stdout
    print(f"{mutant_id}: {'proved equivalent' if passed else 'not proved'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
