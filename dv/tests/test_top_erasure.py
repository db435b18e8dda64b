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
ENV = {
    "COCOTB_REWRITE_ASSERTION_FILES": "top_*.py",
    "NUMBA_CACHE_DIR": str(ROOT / "build" / "hdr_dv" / "numba"),
}

BUILDS = {
    "large": dict(runner.LARGE, RESET_N=544, RESET_K=514, RESET_TAG=0),
    "small": dict(runner.SMALL, RESET_N=255, RESET_K=223, RESET_TAG=0),
}


def sources():
    paths = runner.filelist("rtl/crs_rsfec.f") + runner.filelist("rtl/crs_rsfec_chk.f")
    paths += sorted((DV / "models").glob("*.sv"))
    return paths


def run(build, testcase, seed=1):
    runner.run("crs_rsfec_top", "top_erasure", HERE, sources(), f"top_{build}",
               parameters=BUILDS[build], testcase=testcase, seed=seed,
               extra_env=ENV | {"CRS_BUILD": build}, **runner.top_options(build))


def test_large_target1_erasures():
    run("large", "target1_erasures")


def test_large_target2_erasures():
    run("large", "target2_erasures")


def test_large_hard_corners():
    run("large", "hard_corners")


def test_large_marks_framing():
    run("large", "marks_framing")


def test_large_rst_n_burst():
    run("large", "rst_n_burst")


def test_large_ers_commits():
    run("large", "ers_commits")


def test_large_marked_headers():
    run("large", "marked_headers")


def test_large_dropped_rescue():
    run("large", "dropped_rescue")


def test_large_ers_max_zero():
    run("large", "ers_max_zero")


def test_large_block_lock_erasures():
    run("large", "block_lock_erasures")


def test_small_target1_erasures():
    run("small", "target1_erasures")


def test_small_target2_erasures():
    run("small", "target2_erasures")


def test_small_hard_corners():
    run("small", "hard_corners")


def test_small_marks_framing():
    run("small", "marks_framing")


def test_small_rst_n_burst():
    run("small", "rst_n_burst")


def test_small_ers_commits():
    run("small", "ers_commits")


def test_small_marked_headers():
    run("small", "marked_headers")


def test_small_dropped_rescue():
    run("small", "dropped_rescue")


def test_small_ers_max_zero():
    run("small", "ers_max_zero")
