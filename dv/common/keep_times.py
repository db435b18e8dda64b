"""Give generated C++ that Verilator rewrote unchanged its earlier time, so make skips it.

Verilator skips a later run only when its outputs still have the times it recorded, so the
record is rewritten with the times given here.
"""

import hashlib
import json
import os
import sys
from pathlib import Path

SUFFIXES = {".cpp", ".h", ".mk"}


def main(build_dir):
    build_dir = Path(build_dir)
    manifest = build_dir / "keep_times.json"
    try:
        earlier = json.loads(manifest.read_text())
    except (OSError, ValueError):
        earlier = {}
    current = {}
    for path in sorted(build_dir.iterdir()):
        if path.suffix not in SUFFIXES or not path.is_file():
            continue
        digest = hashlib.sha1(path.read_bytes()).hexdigest()
        mtime = path.stat().st_mtime_ns
        if earlier.get(path.name, [None])[0] == digest:
            mtime = earlier[path.name][1]
            os.utime(path, ns=(mtime, mtime))
        current[path.name] = [digest, mtime]
    manifest.write_text(json.dumps(current))

    for record in build_dir.glob("*__verFiles.dat"):
        lines = record.read_text().splitlines()
        for index, line in enumerate(lines):
            fields = line.split()
            target = Path(fields[-1].strip('"')) if fields and fields[0] == "T" else None
            if target is None or not target.exists() or target.resolve().parent != build_dir.resolve():
                continue
            stat = target.stat()
            lines[index] = (f"T {stat.st_size:9d} {stat.st_ino:8d} {stat.st_ctime_ns // 10**9:11d} "
                            f"{stat.st_ctime_ns % 10**9:11d} {stat.st_mtime_ns // 10**9:11d} "
                            f"{stat.st_mtime_ns % 10**9:11d} {fields[-2]} {fields[-1]}")
        record.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main(sys.argv[1])
