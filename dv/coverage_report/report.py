"""Merge the coverage of the last test run and report it per unit of the shipped RTL."""

import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
WORK = ROOT / "build" / "coverage"
DATA = WORK / "data"
EXCLUSIONS = HERE / "exclusions.tsv"
MISSES = HERE / "misses.tsv"
GOAL = 90.0


def shipped_files():
    files = []
    for line in (ROOT / "rtl" / "crs_rsfec.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            files.append(line)
    return files


def relative(path):
    """Path of a source inside the tree, whichever copy of the tree the bench was built from."""
    match = re.search(r"(?:^|/)(rtl/.*)$", path)
    return match.group(1) if match else path


def read_table(path, columns):
    rows = []
    lines = path.read_text().splitlines()
    if lines[0].split("\t") != columns:
        sys.exit(f"{path.name}: header is not {' '.join(columns)}")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(columns) or not fields[-1].strip():
            sys.exit(f"{path.name}:{number}: expected {len(columns)} fields with a reason")
        rows.append(dict(zip(columns, fields)))
    return rows


def merge(files):
    merged = WORK / "merged.dat"
    info = WORK / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    return merged, info


def cover_points(merged):
    """Hits of every user cover point, summed over its instances."""
    hits = defaultdict(int)
    for number, line in enumerate(merged.read_text().splitlines(), start=1):
        if line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            sys.exit(f"merged.dat:{number}: unparsed line")
        keys = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01]*)", match.group(1)))
        if keys.get("t") == "user":
            hits[(relative(keys["f"]), keys["o"])] += int(match.group(2))
    return hits


def line_data(info):
    """Per source line, its hit count and the hit counts of its branches."""
    lines = defaultdict(dict)
    branches = defaultdict(lambda: defaultdict(dict))
    source = None
    for number, text in enumerate(info.read_text().splitlines(), start=1):
        record, _, value = text.partition(":")
        if record == "SF":
            source = relative(value)
        elif record == "DA":
            line, count = value.split(",")[:2]
            lines[source][int(line)] = max(int(count), lines[source].get(int(line), 0))
        elif record == "BRDA":
            line, block, branch, count = value.split(",")
            taken = 0 if count == "-" else int(count)
            branches[source][int(line)][(block, branch)] = taken
        elif record in ("TN", "BRF", "BRH", "LF", "LH", "FNF", "FNH") or text == "end_of_record":
            continue
        else:
            sys.exit(f"merged.info:{number}: unparsed line")
    return lines, branches


def main():
    files = sorted(DATA.glob("*.dat"))
    if not files:
        sys.exit(f"no coverage data in {DATA.relative_to(ROOT)}: run make test first")
    merged, info = merge(files)
    lines, branches = line_data(info)
    errors = []

    # exclusions, a line or a range of lines each
    excluded = defaultdict(set)
    for row in read_table(EXCLUSIONS, ["file", "lines", "reason"]):
        path = row["file"]
        first, _, last = row["lines"].partition("-")
        numbers = set(range(int(first), int(last or first) + 1))
        found = numbers & (set(lines[path]) | set(branches[path]))
        if not found:
            errors.append(f"exclusion {path}:{row['lines']} names no instrumented line")
        elif all(lines[path].get(n, 1) and all(branches[path].get(n, {}).values())
                 for n in found):
            errors.append(f"exclusion {path}:{row['lines']} is covered, remove it")
        excluded[path] |= numbers

    # per unit figures
    misses = {row["unit"]: row["reason"] for row in read_table(MISSES, ["unit", "reason"])}
    report = [f"{'unit':<20} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6}"]
    totals = [0, 0, 0, 0]
    for path in shipped_files():
        unit = Path(path).stem
        kept = {n: c for n, c in lines[path].items() if n not in excluded[path]}
        arms = [c for n, arms in branches[path].items() if n not in excluded[path]
                for c in arms.values()]
        figures = [sum(1 for c in kept.values() if c), len(kept),
                   sum(1 for c in arms if c), len(arms)]
        totals = [a + b for a, b in zip(totals, figures)]
        line_pct = 100.0 * figures[0] / figures[1] if figures[1] else 100.0
        branch_pct = 100.0 * figures[2] / figures[3] if figures[3] else 100.0
        shown = [f"{line_pct:.1f}" if figures[1] else "n/a", f"{branch_pct:.1f}"]
        report.append(f"{unit:<20} {figures[0]:>5}/{figures[1]:<5} {shown[0]:>6} "
                      f"{figures[2]:>5}/{figures[3]:<5} {shown[1]:>6}")
        low = line_pct < GOAL or branch_pct < GOAL or not figures[1]
        if not figures[1] and unit not in misses:
            errors.append(f"{unit}: no line coverage data")
        elif low and unit not in misses:
            errors.append(f"{unit}: {line_pct:.1f}% of lines and {branch_pct:.1f}% of branches, "
                          f"goal {GOAL:.0f}%")
        elif not low and unit in misses:
            print(f"note: {unit} now meets the goal and can leave {MISSES.name}")
    report.append(f"{'total':<20} {totals[0]:>5}/{totals[1]:<5} "
                  f"{100.0 * totals[0] / totals[1]:>6.1f} {totals[2]:>5}/{totals[3]:<5} "
                  f"{100.0 * totals[2] / totals[3]:>6.1f}")

    # cover points of the bound checkers
    hits = cover_points(merged)
    report += ["", f"{'cover point':<28} {'checker':<24} {'hits':>8}"]
    for checker in sorted((ROOT / "rtl" / "chk").glob("crs_*_chk.sv")):
        path = f"rtl/chk/{checker.name}"
        for name in re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", checker.read_text(), re.M):
            count = hits.get((path, name))
            report.append(f"{name:<28} {checker.stem:<24} "
                          f"{'missing' if count is None else count:>8}")
            if not name.startswith("cp_"):
                errors.append(f"cover point {name} is not named cp_<name>")
            if not count:
                errors.append(f"cover point {name} was not hit")

    text = "\n".join(report) + "\n"
    (WORK / "report.txt").write_text(text)
    print(text, end="")
    for error in errors:
        print(f"error: {error}")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
