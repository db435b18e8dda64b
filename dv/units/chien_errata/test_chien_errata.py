"""Errata-value unit on both fields, and at two points a cycle with another first root."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import LARGE, ROOT, RTL_ROOT, SMALL, run  # noqa: E402

BUILD_DIR = ROOT / "build" / "chien_errata"
CTX_W = 61

CONFIGS = {
    "large": dict(GF_M=LARGE["GF_M"], GF_POLY=LARGE["GF_POLY"], FCR=LARGE["FCR"], PAR=32,
                  POINTS=3, ROOTS=2),
    "small": dict(GF_M=SMALL["GF_M"], GF_POLY=SMALL["GF_POLY"], FCR=SMALL["FCR"], PAR=32,
                  POINTS=3, ROOTS=2),
    # t up to 8 at two points and one root a cycle, first root alpha^0
    "alt": dict(GF_M=SMALL["GF_M"], GF_POLY=SMALL["GF_POLY"], FCR=0, PAR=16, POINTS=2, ROOTS=1),
}

SOURCES = [
    RTL_ROOT / "rtl/pkg/crs_pkg.sv",
    RTL_ROOT / "rtl/pkg/crs_gf_pkg.sv",
    RTL_ROOT / "rtl/common/crs_gf_inv.sv",
    RTL_ROOT / "rtl/rx/crs_erasure_pow.sv",
    RTL_ROOT / "rtl/rx/crs_chien_errata_horner.sv",
    RTL_ROOT / "rtl/rx/crs_chien_errata.sv",
    RTL_ROOT / "rtl/chk/crs_chien_errata_chk.sv",
]


@pytest.mark.parametrize("name", list(CONFIGS))
def test_chien_errata(name):
    cfg = dict(CONFIGS[name], CTX_W=CTX_W, SEED=5000 + list(CONFIGS).index(name))
    params = {key: cfg[key] for key in ("GF_M", "GF_POLY", "FCR", "PAR", "POINTS", "ROOTS",
                                         "CTX_W")}
    run(
        toplevel="crs_chien_errata",
        test_module="chien_errata_tb",
        test_dir=HERE,
        sources=SOURCES,
        build_name=str(BUILD_DIR / name),
        public="ports",
        parameters=params,
        extra_env={
            "CRS_CHIEN_ERRATA_CFG": json.dumps(cfg),
            # galois compiles its own asserts with numba, so only the bench is rewritten
            "COCOTB_REWRITE_ASSERTION_FILES": "chien_errata_tb.py",
        },
    )
