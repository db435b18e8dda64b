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
    runner.run("crs_rsfec_top", "top_interleave", HERE, sources(), f"top_{build}",
               parameters=BUILDS[build], testcase=testcase, seed=seed,
               extra_env=ENV | {"CRS_BUILD": build}, **runner.top_options(build))


def test_large_target1_switches():
    run("large", "target1_switches")


def test_large_commit_checks():
    run("large", "commit_checks")


def test_large_transmit():
    run("large", "transmit_blocks")


def test_large_odd_switch_loopback():
    run("large", "odd_switch_loopback")


def test_large_line_bursts():
    run("large", "line_bursts")


def test_large_framing():
    run("large", "block_framing")


def test_large_chase():
    run("large", "chase_blocks")


def test_large_longest_blocks():
    run("large", "longest_blocks")


def test_large_commit_latency():
    run("large", "commit_latency_blocks")


def test_large_resets():
    run("large", "resets_in_block")


def test_large_headers_in_blocks():
    run("large", "headers_in_blocks")


def test_small_target1_switches():
    run("small", "target1_switches")


def test_small_commit_checks():
    run("small", "commit_checks")


def test_small_transmit():
    run("small", "transmit_blocks")


def test_small_odd_switch_loopback():
    run("small", "odd_switch_loopback")


def test_small_line_bursts():
    run("small", "line_bursts")


def test_small_framing():
    run("small", "block_framing")


def test_small_chase():
    run("small", "chase_blocks")


def test_small_longest_blocks():
    run("small", "longest_blocks")


def test_small_commit_latency():
    run("small", "commit_latency_blocks")


def test_small_resets():
    run("small", "resets_in_block")


def test_small_headers_in_blocks():
    run("small", "headers_in_blocks")
