import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent
ROOT = DV.parent

for path in (DV / "model", DV, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from common import runner  # noqa: E402

# galois kernels break under assertion rewriting, so only the test modules are rewritten
ENV = {"COCOTB_REWRITE_ASSERTION_FILES": "top_*.py"}

BUILDS = {
    "large": dict(runner.LARGE, RESET_N=544, RESET_K=514, RESET_TAG=0),
    "small": dict(runner.SMALL, RESET_N=255, RESET_K=223, RESET_TAG=0),
}
CORNERS = "equal_scores,flip_corrected,soft_off,busy,reset_queue"


def sources():
    paths = runner.filelist("rtl/crs_rsfec.f") + runner.filelist("rtl/crs_rsfec_chk.f")
    paths += sorted((DV / "models").glob("*.sv"))
    return paths


def run(build, testcase, seed=1, module="top_chase", extra_env=None):
    runner.run("crs_rsfec_top", module, HERE, sources(), f"top_{build}",
               parameters=BUILDS[build], testcase=testcase, seed=seed,
               extra_env=ENV | {"CRS_BUILD": build} | (extra_env or {}), **runner.top_options(build))


def test_large_target_528():
    run("large", "target_528")


def test_large_target_1023():
    run("large", "target_1023")


def test_small_target():
    run("small", "target_small")


def test_large_corners():
    run("large", CORNERS)


def test_small_corners():
    run("small", CORNERS)


# the overload cases share this file's builds, so they stay in it to run in the same worker
OVERLOAD_ENV = {"NUMBA_CACHE_DIR": str(ROOT / "build" / "hdr_dv" / "numba")}


def test_large_overload():
    run("large", "soft_overload", module="top_overload", extra_env=OVERLOAD_ENV)


def test_small_overload():
    run("small", "soft_overload", module="top_overload", extra_env=OVERLOAD_ENV)
