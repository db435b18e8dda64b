"""Unit tests of the header decoder: one Fano context, and the whole decoder."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE))

from common.runner import ROOT, rtl, run  # noqa: E402

BUILD_DIR = ROOT / "build" / "hdr" / "units"


def test_hdr_ctx():
    sources = [rtl("rtl/pkg/crs_pkg.sv"), rtl("rtl/rx/crs_hdr_ctx.sv"),
               rtl("rtl/chk/crs_hdr_ctx_chk.sv")]
    run("crs_hdr_ctx", "hdr_ctx_tb", HERE, sources, str(BUILD_DIR / "ctx"))


DEC_SOURCES = ["rtl/pkg/crs_pkg.sv", "rtl/rx/crs_hdr_check.sv", "rtl/rx/crs_hdr_rank_lane.sv",
               "rtl/rx/crs_hdr_rank.sv", "rtl/rx/crs_hdr_perm.sv", "rtl/rx/crs_hdr_ctx.sv",
               "rtl/rx/crs_hdr_search.sv", "rtl/rx/crs_hdr_result.sv", "rtl/rx/crs_hdr_dec.sv",
               "rtl/chk/crs_hdr_ctx_chk.sv", "rtl/chk/crs_hdr_dec_chk.sv"]
BUILDS = {
    "large": dict(GF_M=10, BEAT_SYMS=48),
    "small": dict(GF_M=8, BEAT_SYMS=16),
    "deadline": dict(GF_M=10, BEAT_SYMS=48, DEADLINE=300),
    "layout": dict(GF_M=10, BEAT_SYMS=48, HDR_CONTEXTS=2, HDR_ROWS=18, HDR_BITS=32),
}


@pytest.mark.parametrize("build", list(BUILDS))
def test_hdr_dec(build):
    params = BUILDS[build]
    env = {f"CRS_{name}": str(value) for name, value in params.items()}
    testcase = None
    if build == "small":
        env["CRS_HDR_WORDS"] = "40"
    if build == "deadline":
        testcase = ["deadline_abandon"]
    if build == "layout":
        testcase = ["reduced_banks"]
    run("crs_hdr_dec", "hdr_dec_tb", HERE, [rtl(path) for path in DEC_SOURCES],
        str(BUILD_DIR / f"dec_{build}"), parameters=params, extra_env=env, testcase=testcase)
