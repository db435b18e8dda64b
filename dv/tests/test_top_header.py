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
    runner.run("crs_rsfec_top", "top_header", HERE, sources(), f"top_{build}",
               parameters=BUILDS[build], testcase=testcase, seed=seed,
               extra_env=ENV | {"CRS_BUILD": build}, **runner.top_options(build))


def test_large_traffic():
    run("large", "bank_and_traffic")


def test_large_target_words():
    run("large", "target_words")


def test_large_search_corners():
    run("large", "search_corners,step_limit_rebank")


def test_large_bank_rules():
    run("large", "ctrl_upper_bits,bank_rules")


def test_large_reset_in_search():
    run("large", "reset_in_search")


def test_large_worst_case():
    run("large", "worst_case_words")


def test_small_traffic():
    run("small", "ctrl_upper_bits,bank_and_traffic,bank_rules")


def test_small_bank_presetn():
    run("small", "bank_words_presetn")


def test_small_search():
    run("small", "reset_in_search,worst_case_words,step_limit_rebank")


def test_large_presetn_at_strobe():
    run("large", "presetn_at_strobe")


def test_large_busy_edge():
    run("large", "busy_edge,unused_rows,unused_rows_random")


def test_small_busy_edge():
    run("small", "busy_edge,unused_rows,unused_rows_random")
