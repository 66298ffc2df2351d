#!/usr/bin/env python3
import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import mutants  # noqa: E402

# equivalent rows with their module, sources and unmatched nets
PROOFS = {
    "9": {
        "top": "eel_ctl",
        "files": ["eel_pkg.sv", "eel_ctl.sv"],
        "nomatch": ["wr_ok", "wr_known"],
    },
}


def config(proof, gold, gate):
    def design(folder):
        files = " ".join(str(folder / name) for name in proof["files"])
        return (f"read_slang -D SYNTHESIS -I {folder} {files} --top {proof['top']}\n"
                f"prep -top {proof['top']}\n")

    nomatch = "".join(f"gold-nomatch {net}\ngate-nomatch {net}\n" for net in proof["nomatch"])
    return (f"[gold]\n{design(gold)}\n[gate]\n{design(gate)}\n"
            f"[match {proof['top']}]\n{nomatch}\n"
            "[strategy sat]\nuse sat\ndepth 10\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants" / "equiv"))
    parser.add_argument("rows", nargs="*", default=sorted(PROOFS, key=int))
    args = parser.parse_args()
    table = {row["number"]: row for row in mutants.read_table()}
    failed = 0
    for number in args.rows:
        if number not in PROOFS:
            raise SystemExit(f"row {number} has no equivalence proof")
        work = Path(args.build).resolve() / f"m{int(number):02d}"
        work.mkdir(parents=True, exist_ok=True)
        if mutants.apply_mutant(table[number], work) is None:
            print(f"{number} line gone")
            failed += 1
            continue
        script = work / "row.eqy"
        script.write_text(config(PROOFS[number], mutants.RTL, work / "rtl"))
        result = subprocess.run(["eqy", "-f", "-d", str(work / "eqy"), str(script)],
                                capture_output=True, text=True)
        (work / "eqy.log").write_text(result.stdout + result.stderr)
        verdict = "equivalent" if result.returncode == 0 else "not proved"
        failed += result.returncode != 0
        print(f"{number} {verdict} ({PROOFS[number]['top']}, log in {work / 'eqy.log'})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
