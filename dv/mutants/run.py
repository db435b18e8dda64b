"""Apply each mutant of the table to a copy of the RTL and run its catching test.

Usage: python3 run.py [ID ...]

A mutant is killed when its test fails, including by the cycle watchdog. A copy
that does not build, or a line whose text no longer matches, is reported as
such and is never counted as killed.
"""

import os
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
WAIVED = HERE / "waived.tsv"


def rows():
    lines = TABLE.read_text().splitlines()
    head = lines[0].split("\t")
    return [dict(zip(head, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    text = lines[number - 1]
    if row["old"] not in text:
        return False
    lines[number - 1] = text.replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def build_ok(tree):
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "--top-module", "crs_rsfec_top", "-f", "rtl/crs_rsfec.f"],
        cwd=tree, capture_output=True, text=True)
    return result.returncode == 0


def main():
    wanted = set(sys.argv[1:])
    waived = {}
    if WAIVED.exists():
        for line in WAIVED.read_text().splitlines()[1:]:
            if line.strip():
                ident, reason = line.split("\t", 1)
                waived[ident] = reason
    summary = []
    for row in rows():
        ident = row["id"]
        if wanted and ident not in wanted:
            continue
        tree = WORK / ident
        shutil.rmtree(tree, ignore_errors=True)
        tree.mkdir(parents=True)
        shutil.copytree(ROOT / "rtl", tree / "rtl")
        if not apply(row, tree):
            summary.append((ident, "line gone"))
            continue
        if not build_ok(tree):
            summary.append((ident, "does not build"))
            continue
        env = dict(os.environ, CRS_RTL_ROOT=str(tree), CRS_BUILD_ROOT=str(tree / "sim"))
        test = subprocess.run([sys.executable, "-m", "pytest", "-q", "-x", row["test"]],
                              cwd=ROOT, env=env, capture_output=True, text=True)
        verdict = "killed" if test.returncode != 0 else "survived"
        if verdict == "survived" and ident in waived:
            verdict = "survived, waived: " + waived[ident]
        summary.append((ident, verdict))
        print(ident, verdict, flush=True)
    killed = sum(1 for _, v in summary if v == "killed")
    waived_count = sum(1 for _, v in summary if v.startswith("survived, waived"))
    bad = [(i, v) for i, v in summary if v not in ("killed",) and not v.startswith("survived, waived")]
    print(f"mutants: {killed} killed, {waived_count} waived, {len(bad)} other")
    for ident, verdict in bad:
        print(f"  {ident}: {verdict}")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
