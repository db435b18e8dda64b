import subprocess
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parent
ROOT = DV.parent

for path in (DV / "model", DV, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from common import runner  # noqa: E402

# galois kernels break under assertion rewriting, so only the test modules are rewritten
ENV = {
    "COCOTB_REWRITE_ASSERTION_FILES": "top_*.py",
    "NUMBA_CACHE_DIR": str(ROOT / "build" / "hdr_dv" / "numba"),
}

# The reduced bench is built as dv/gates/run_top.py --rtl builds it, without coverage, so that
# one bench serves both.
REDUCED_OPTIONS = dict(runner.TOP_OPTIONS, coverage=False)

BUILDS = {
    "reduced": (runner.REDUCED, REDUCED_OPTIONS),
    "small": (dict(runner.SMALL, RESET_N=255, RESET_K=223, RESET_TAG=0), runner.top_options("small")),
    "large": (dict(runner.LARGE, RESET_N=544, RESET_K=514, RESET_TAG=0), runner.top_options("large")),
}


def sources():
    paths = runner.filelist("rtl/crs_rsfec.f") + runner.filelist("rtl/crs_rsfec_chk.f")
    return paths + sorted((DV / "models").glob("*.sv"))


def run(build, testcase, seed=1):
    parameters, options = BUILDS[build]
    runner.run("crs_rsfec_top", "top_limits", HERE, sources(), f"top_{build}", parameters=parameters,
               testcase=testcase, seed=seed, extra_env=ENV | {"CRS_BUILD": build}, **options)


@pytest.mark.parametrize("build", ["reduced"])
def test_build(build):
    parameters, options = BUILDS[build]
    runner.build("crs_rsfec_top", sources(), f"top_{build}", parameters=parameters, **options)


def test_reduced_registers():
    run("reduced", "build_register,profile_limits,bank_limits")


def test_reduced_traffic():
    run("reduced", "limit_traffic")


def test_reduced_rescue():
    run("reduced", "limit_rescue,limit_close_failures")


def test_reduced_limit_above_contexts():
    run("reduced", "limit_above_contexts")


def test_small_build_register():
    run("small", "build_register")


def test_large_build_register():
    run("large", "build_register")


def elaborate(parameters):
    """slang's elaboration of the top, as the synthesis flow reads it."""
    command = ["slang", "--quiet", "--top", "crs_rsfec_top", "-f", str(runner.rtl("rtl/crs_rsfec.f"))]
    command += [f"-G{name}={value}" for name, value in parameters.items()]
    return subprocess.run(command, cwd=runner.RTL_ROOT, capture_output=True, text=True)


def test_elaboration_reset_t_limit():
    parameters = dict(runner.REDUCED)
    limit = parameters["T_LIMIT"]
    at = elaborate(dict(parameters, RESET_K=parameters["RESET_N"] - 2 * limit))
    assert at.returncode == 0, f"reset t = T_LIMIT does not elaborate: {at.stdout}{at.stderr}"
    above = elaborate(dict(parameters, RESET_K=parameters["RESET_N"] - 2 * (limit + 1)))
    assert above.returncode != 0, "reset t = T_LIMIT + 1 elaborates"
