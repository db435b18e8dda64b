"""Rerun the equivalence proofs of the mutants listed in proved.tsv.

Usage: python3 prove.py [-j JOBS] [ID ...]

Each proof compares the RTL with a mutated copy in build/mutants/ID, using
dv/mutants/eqy/ID.eqy or dv/mutants/sby/ID.sby. A proof passes only when the
tool reports it proved; a missing tool, a failed or unknown result or a
missing configuration fails the run.
"""

import argparse
import shutil
import subprocess
import sys

from run import HERE, PROVED, ROOT, WORK, apply, rows, table

PROOFS = ROOT / "build" / "eqy"


def prove(row, jobs):
    ident = row["id"]
    tree = WORK / ident
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    if not apply(row, tree):
        return "line gone"
    work = PROOFS / ident
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    eqy = HERE / "eqy" / f"{ident}.eqy"
    sby = HERE / "sby" / f"{ident}.sby"

    # both configurations name their sources from a directory three levels below the root
    if eqy.exists():
        command, success = ["eqy", "-f", "-j", str(jobs), "-d", "proof", str(eqy)], "Successfully proved designs equivalent"
        where = work
    elif sby.exists():
        command, success = ["sby", "-f", "-d", str(work / "proof"), str(sby)], "DONE (PASS, rc=0)"
        where = sby.parent
    else:
        return "no proof configuration"
    if shutil.which(command[0]) is None:
        return f"{command[0]} is not installed"
    result = subprocess.run(command, cwd=where, capture_output=True, text=True)
    log = result.stdout + result.stderr
    (tree / "proof.log").write_text(log)
    if result.returncode == 0 and success in log:
        return "proved equivalent"
    return f"not proved, see {tree / 'proof.log'}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    proved = table(PROVED)
    wanted = set(args.ids) or set(proved)
    chosen = [row for row in rows() if row["id"] in wanted]
    missing = wanted - {row["id"] for row in chosen}
    failed = bool(missing)
    for ident in sorted(missing):
        print(ident, "not in the mutant table")
    for row in chosen:
        verdict = prove(row, args.jobs)
        print(row["id"], verdict)
        failed |= verdict != "proved equivalent"
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
