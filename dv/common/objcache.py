"""Compile the Verilator run-time library once for all benches that share its options.

Usage: objcache.py CACHE_DIR COMPILER ARGS...

The bench makefiles call this in place of the compiler. A source that, with every header it
reads, lies outside the bench's own folder is compiled once per command line and copied into
the later benches, as long as none of the files it read has changed. Every other source is
compiled as usual.
"""

import fcntl
import hashlib
import json
import os
import shutil
import subprocess
import sys
from pathlib import Path


def compile_parts(args):
    """The output and source of a single-source compile, or None for any other command."""
    if "-c" not in args or "-o" not in args:
        return None
    output = args[args.index("-o") + 1]
    sources = [arg for arg in args if arg.endswith((".cpp", ".cc", ".c"))]
    if len(sources) != 1:
        return None
    return Path(output), Path(sources[0])


def depends(depfile):
    """Paths of a make dependency file, target left out."""
    text = depfile.read_text().replace("\\\n", " ")
    return text.split(":", 1)[1].split()


def stamp(path):
    stat = os.stat(path)
    return [stat.st_size, stat.st_mtime_ns]


def main(cache_dir, command):
    parts = compile_parts(command)
    if parts is None or parts[1].resolve().parent == Path.cwd().resolve():
        os.execvp(command[0], command)
    output, source = parts

    # the output name is the same in every bench, so the command line keys the entry
    key = hashlib.sha256(json.dumps([command, str(source.resolve())]).encode()).hexdigest()[:24]
    entry = Path(cache_dir) / key
    entry.parent.mkdir(parents=True, exist_ok=True)
    depfile = output.with_suffix(".d")
    skip = entry.with_name(f"{key}.skip")
    if skip.exists():
        os.execvp(command[0], command)
    with open(f"{entry}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        manifest = entry / "manifest.json"
        if manifest.exists():
            recorded = json.loads(manifest.read_text())
            try:
                fresh = all(stamp(path) == value for path, value in recorded.items())
            except OSError:
                fresh = False
            if fresh:
                shutil.copyfile(entry / "object", output)
                shutil.copyfile(entry / "depend", depfile)
                return 0

        result = subprocess.run(command)
        if result.returncode != 0 or not depfile.exists():
            return result.returncode
        files = depends(depfile)
        if any(not Path(path).is_absolute() or Path(path).resolve().parent == Path.cwd().resolve()
               for path in files):
            # a header of the bench's own folder ties the object to that bench
            skip.touch()
            return 0
        staging = entry.with_name(f"{key}.new")
        shutil.rmtree(staging, ignore_errors=True)
        staging.mkdir()
        shutil.copyfile(output, staging / "object")
        shutil.copyfile(depfile, staging / "depend")
        (staging / "manifest.json").write_text(json.dumps({path: stamp(path) for path in files}))
        shutil.rmtree(entry, ignore_errors=True)
        staging.rename(entry)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2:]))
