"""Build and run cocotb benches on Verilator."""

import fcntl
import os
import re
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import Verilator

ROOT = Path(__file__).resolve().parents[2]

# a mutant run points these at its own copy of the sources and its own build tree
RTL_ROOT = Path(os.environ.get("CRS_RTL_ROOT", ROOT))
BUILD = Path(os.environ.get("CRS_BUILD_ROOT", ROOT / "build" / "sim"))
COVERAGE = os.environ.get("CRS_COVERAGE", "1") != "0"
COVERAGE_DATA = Path(os.environ.get("CRS_BUILD_ROOT", ROOT / "build")) / "coverage" / "data"
OBJECT_CACHE = ROOT / "build" / "objcache"

# the seed of Verilator's random initial state, which leaves the stimulus seeds alone
SIM_SEED = os.environ.get("CRS_SIM_SEED")

LARGE = dict(GF_M=10, BEAT_SYMS=48, N_MAX=1023, ETA_MAX=5, GF_POLY=0x409, FCR=1)
SMALL = dict(GF_M=8, BEAT_SYMS=16, N_MAX=255, ETA_MAX=4, GF_POLY=0x11D, FCR=1)

# the reduced build of the gate-level checks and the size-limit tests, as syn/config.mk gives it
REDUCED = dict(SMALL, BEAT_SYMS=4, N_MAX=63, ETA_MAX=1, RESET_N=63, RESET_K=55, RESET_TAG=0,
               CHASE_LANES=1, HDR_CONTEXTS=1, HDR_ROWS=24, HDR_BITS=64, T_LIMIT=4, ILV_LIMIT=1,
               CHIEN_REPLAY=80, CHIEN_TAGS=8, CHIEN_PICKS=1, CHASE_QUEUE_DEPTH=16, CHASE_CONTEXTS=4)

# the generated C++ builds faster at -O1 than at Verilator's default -Os and runs no slower
OPT_FAST = "-O1"

# the top-level tests drive and watch the ports only, so nothing below them is made public
TOP_OPTIONS = dict(public="ports")

# priority of the benches that yield to a top-level build
NICE = ["nice", "-n", "10"]


def top_options(build):
    """Options of a top-level build.

    The large build is not instrumented for coverage, to shorten its build and runs. Without its
    data the report had the same lines and cover points and two fewer branches. Most items wait
    for one of these builds, so they go ahead of the other benches.
    """
    return dict(TOP_OPTIONS, coverage=build != "large", urgent=True)


class BenchVerilator(Verilator):
    """Verilator whose rebuilds recompile only the C++ that changed."""

    def __init__(self, public="all", opt_fast=None, urgent=False):
        super().__init__()
        self.public = public
        self.opt_fast = opt_fast or OPT_FAST
        self.urgent = urgent

    def _build_command(self):
        verilate, make = super()._build_command()
        if self.public != "all":
            verilate = [arg for arg in verilate if arg != "--public-flat-rw"]
        # the set-up code stays unoptimized, its largest functions take minutes at -O1
        make = make + [f"OPT_FAST={self.opt_fast}"]
        # the run-time library is compiled once and copied into the other benches
        objcache = Path(__file__).with_name("objcache.py")
        make = make + [f"OBJCACHE={sys.executable} -S {objcache} {OBJECT_CACHE}"]
        keep_times = [sys.executable, str(Path(__file__).with_name("keep_times.py")), str(self.build_dir)]
        if not self.urgent:
            return [NICE + verilate, keep_times, NICE + make]

        # The items that wait for this build leave their cores idle, so its C++ is compiled on
        # every core that the run may use rather than on the four that cocotb allows.
        jobs = make.index("-j") + 1
        make[jobs] = str(max(int(make[jobs]), len(os.sched_getaffinity(0))))
        return [verilate, keep_times, make]

    def _get_sim_cmd_prefix(self):
        return super()._get_sim_cmd_prefix() + ([] if self.urgent else NICE)


def rtl(path):
    """A design source, from the tree under test."""
    return RTL_ROOT / path


def filelist(name):
    """Source paths of a .f file list, relative lines taken from the tree under test."""
    paths = []
    for line in (RTL_ROOT / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            paths += filelist(line[3:].strip())
        else:
            paths.append(RTL_ROOT / line)
    return paths


def ports(source):
    """Port names of the module in a source, from the header that ends at the first ");"."""
    header = Path(source).read_text().split(");", 1)[0]
    # a port may carry a default value after its name
    return re.findall(r"^\s*(?:input|output|inout)\b[^;=]*?(\w+)\s*(?:=[^,]*)?,?\s*$", header, re.M)


def build(toplevel, sources, build_name, parameters=None, build_args=None, public="all", opt_fast=None,
          coverage=True, urgent=False):
    """Build a bench when stale, one process at a time per build folder.

    public is "all", "ports" (the toplevel's ports only) or a list of internal signals, each
    given as module.signal, that are made public beside the ports.
    """
    runner = BenchVerilator(public, opt_fast, urgent)
    build_dir = BUILD / build_name
    if "CRS_BUILD_ROOT" in os.environ and Path(build_name).is_absolute():
        # keep a redirected run out of the default tree
        try:
            build_dir = BUILD / Path(build_name).relative_to(ROOT / "build")
        except ValueError:
            build_dir = BUILD / Path(build_name).name
    args = [
        "--assert",
        "-Wno-fatal",
        "-Werror-USERERROR",
        "-Wno-lint",
        "-Wno-style",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-O2",
    ] + list(build_args or [])
    if COVERAGE and coverage:
        args += ["--coverage-line", "--coverage-user"]

    # benches that share a build wait for the one building it
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f".{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if public != "all":
            top_source = next(s for s in sources if Path(s).stem == toplevel)
            control = build_dir.parent / f"{build_dir.name}_ports.vlt"
            signals = [(toplevel, name) for name in ports(top_source)]
            if public != "ports":
                signals += [tuple(signal.split(".")) for signal in public]
            lines = ["`verilator_config"]
            lines += [f'public_flat_rw -module "{module}" -var "{name}"' for module, name in signals]
            text = "\n".join(lines) + "\n"
            if not control.exists() or control.read_text() != text:
                control.write_text(text)
            sources = [control] + list(sources)
        try:
            runner.build(
                sources=[str(s) for s in sources],
                hdl_toplevel=toplevel,
                parameters=parameters or {},
                build_args=args,
                build_dir=str(build_dir),
                timescale=("1ns", "1ps"),
            )
        except RuntimeError as error:
            # the mutant run tells a build failure from a failed test by this text
            raise RuntimeError(f"bench build failed: {build_dir.name}") from error
    return runner, build_dir


def run(toplevel, test_module, test_dir, sources, build_name, parameters=None, testcase=None,
        seed=1, extra_env=None, build_args=None, public="all", opt_fast=None, coverage=True,
        urgent=False):
    """Build (when stale) and run one cocotb module, failing on any failed test."""
    runner, build_dir = build(toplevel, sources, build_name, parameters, build_args, public, opt_fast,
                              coverage, urgent)

    # each run has its own folder, so runs of one build can go in parallel
    sim_seed = int(SIM_SEED) if SIM_SEED else seed
    name = re.sub(r"[^\w.-]+", "_", f"{test_module}-{testcase or 'all'}-{seed}")
    if sim_seed != seed:
        name += f"-sim{sim_seed}"
    run_dir = build_dir / "runs" / name
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{sim_seed}"]
    if COVERAGE and coverage:
        COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
        try:
            label = str(build_dir.resolve().relative_to(COVERAGE_DATA.parents[1]))
        except ValueError:
            label = build_dir.name
        label = re.sub(r"[^\w.-]+", "_", label)
        plusargs.append(f"+verilator+coverage+file+{COVERAGE_DATA / f'{label}-{name}.dat'}")
    env = {
        "PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(test_dir), os.environ.get("PYTHONPATH", "")]),
    }
    env.update(extra_env or {})
    results_xml = runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        testcase=testcase,
        build_dir=str(build_dir),
        test_dir=str(run_dir),
        seed=seed,
        plusargs=plusargs,
        extra_env=env,
    )
    total, failed = get_results(Path(results_xml))
    assert total > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} cocotb tests failed"
