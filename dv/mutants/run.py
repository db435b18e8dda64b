"""Apply each mutant of the table to a copy of the RTL and run its catching test.

Usage: python3 run.py [-j JOBS] [ID ...]

A mutant is killed when its test fails, including by the cycle watchdog. A copy
that does not build, or a line whose text no longer matches, is reported as
such and is never counted as killed. Every other survivor fails the run unless
it is waived (two waivers at most) or its equivalence proof is recorded in
proved.tsv, which prove.py reruns.
"""

import argparse
import os
import shutil
from concurrent.futures import ThreadPoolExecutor
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
WAIVED = HERE / "waived.tsv"
PROVED = HERE / "proved.tsv"
WAIVERS_MAX = 2

# rough seconds of the first mutant of a test, which builds the bench, and of each later one,
# so that the longest groups start first
TEST_COST = {
    "dv/units/chase/test_chase_engine.py::test_chase[small]": (325, 115),
    "dv/units/encoder/test_encoder.py::test_encoder[small]": (136, 55),
    "dv/units/hdr_dec/test_hdr_dec.py::test_hdr_dec[small]": (174, 35),
    "dv/units/syndrome/test_syndrome_small.py": (123, 46),
    "dv/units/chien_forney/test_chien_forney_small.py": (107, 50),
    "dv/units/bm/test_bm_small.py": (77, 40),
    "dv/units/hdr_dec/test_hdr_dec.py::test_hdr_ctx": (52, 38),
    "dv/units/rx_front/test_rx_front.py::test_rx_front[small]": (35, 27),
    "dv/units/soft_queue/test_soft_queue.py::test_soft_queue[behavioural]": (35, 23),
    "dv/units/regs/test_regs.py::test_regs[small]": (34, 30),
    "dv/units/rx_out/test_rx_out.py::test_rx_out[small]": (29, 16),
    "dv/units/delay_buffer/test_delay_buffer.py::test_delay_buffer[small_shortest]": (29, 20),
}
DEFAULT_COST = (60, 30)


def rows():
    lines = TABLE.read_text().splitlines()
    head = lines[0].split("\t")
    return [dict(zip(head, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or row["old"] not in lines[number - 1]:
        # the line may have moved since the draw; it is gone only if its text is
        hits = [index for index, text in enumerate(lines, start=1) if row["old"] in text]
        if len(hits) != 1:
            return False
        number = hits[0]
    text = lines[number - 1]
    lines[number - 1] = text.replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def table(path):
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines()[1:]:
            if line.strip():
                ident, text = line.split("\t", 1)
                entries[ident] = text
    return entries


def reuse(previous, tree):
    """Move the bench builds of an earlier mutant of the same test into a new tree.

    The copied sources keep their times and only the mutated file is newer, so the
    build recompiles the C++ of the changed modules and relinks.
    """
    if previous is None:
        return
    for folder in previous.iterdir():
        if folder.is_dir() and folder.name != "rtl":
            shutil.move(folder, tree / folder.name)
    for runs in tree.glob("**/runs"):
        shutil.rmtree(runs)


def judge(row, waived, proved, previous=None):
    ident = row["id"]
    if ident in proved:
        # a proof takes minutes, so prove.py reruns it, not this run
        return ident, "proved equivalent: " + proved[ident]
    tree = WORK / ident
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    reuse(previous, tree)
    if not apply(row, tree):
        return ident, "line gone"
    env = dict(os.environ, CRS_RTL_ROOT=str(tree), CRS_BUILD_ROOT=str(tree / "sim"),
               CRS_COVERAGE="0")
    test = subprocess.run([sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
                           row["test"]], cwd=ROOT, env=env, capture_output=True, text=True)
    log = test.stdout + test.stderr
    (tree / "test.log").write_text(log)
    if "bench build failed" in log:
        return ident, "does not build"
    if test.returncode == 0:
        if ident in waived:
            return ident, "survived, waived: " + waived[ident]
        return ident, "survived"
    if "error: not found" in log or test.returncode in (4, 5):
        return ident, "test did not run"
    return ident, "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    wanted = set(args.ids)
    waived = table(WAIVED)
    proved = table(PROVED)
    chosen = [row for row in rows() if not wanted or row["id"] in wanted]

    # the mutants of one test run in turn, each on its own tree, and reuse the last build
    groups = {}
    for row in chosen:
        groups.setdefault(row["test"], []).append(row)

    seconds = {}

    def judge_group(group):
        verdicts = []
        previous = None
        for row in group:
            start = time.monotonic()
            verdicts.append(judge(row, waived, proved, previous))
            seconds[row["id"]] = time.monotonic() - start
            if (WORK / row["id"]).exists() and row["id"] not in proved:
                previous = WORK / row["id"]
        return verdicts

    # largest groups first, so that the workers finish together
    def cost(group):
        first, later = TEST_COST.get(group[0]["test"], DEFAULT_COST)
        runs = [row for row in group if row["id"] not in proved]
        return first + later * (len(runs) - 1) if runs else 0

    order = sorted(groups.values(), key=cost, reverse=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = dict(item for group in pool.map(judge_group, order) for item in group)
    summary = [(row["id"], verdicts[row["id"]]) for row in chosen]
    for ident, verdict in summary:
        print(f"{ident} {seconds[ident]:5.0f} s  {verdict}")
    killed = sum(1 for _, v in summary if v == "killed")
    waived_count = sum(1 for _, v in summary if v.startswith("survived, waived"))
    proved_count = sum(1 for _, v in summary if v.startswith("proved"))
    bad = [(i, v) for i, v in summary
           if v != "killed" and not v.startswith(("survived, waived", "proved"))]
    print(f"mutants: {killed} killed, {proved_count} proved equivalent, {waived_count} waived, "
          f"{len(bad)} surviving or not run, of {len(summary)}")
    if len(waived) > WAIVERS_MAX:
        print(f"{len(waived)} waivers, at most {WAIVERS_MAX} may stand")
    sys.exit(1 if bad or len(waived) > WAIVERS_MAX else 0)


if __name__ == "__main__":
    main()
