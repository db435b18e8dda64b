"""Key-equation stage on both fields and at a second folding."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import LARGE, ROOT, RTL_ROOT, SMALL, run  # noqa: E402

BUILD_DIR = ROOT / "build" / "key_equation"
CTX_W = 61

CONFIGS = {
    "large": dict(GF_M=LARGE["GF_M"], GF_POLY=LARGE["GF_POLY"], FCR=LARGE["FCR"], PAR=32,
                  FOLD_CYCLES=11),
    "small": dict(GF_M=SMALL["GF_M"], GF_POLY=SMALL["GF_POLY"], FCR=SMALL["FCR"], PAR=32,
                  FOLD_CYCLES=11),
    # t up to 4, five cycles a codeword
    "reduced": dict(GF_M=SMALL["GF_M"], GF_POLY=SMALL["GF_POLY"], FCR=SMALL["FCR"], PAR=8,
                    FOLD_CYCLES=5),
}

SOURCES = [
    RTL_ROOT / "rtl/pkg/crs_pkg.sv",
    RTL_ROOT / "rtl/pkg/crs_gf_pkg.sv",
    RTL_ROOT / "rtl/common/crs_gf_mul.sv",
    RTL_ROOT / "rtl/rx/crs_key_equation.sv",
    RTL_ROOT / "rtl/chk/crs_key_equation_chk.sv",
]


@pytest.mark.parametrize("name", list(CONFIGS))
def test_key_equation(name):
    cfg = dict(CONFIGS[name], CTX_W=CTX_W, SEED=4000 + list(CONFIGS).index(name))
    params = {key: cfg[key] for key in ("GF_M", "GF_POLY", "PAR", "FOLD_CYCLES", "CTX_W")}
    run(
        toplevel="crs_key_equation",
        test_module="key_equation_tb",
        test_dir=HERE,
        sources=SOURCES,
        build_name=str(BUILD_DIR / name),
        public="ports",
        parameters=params,
        extra_env={
            "CRS_KEY_EQUATION_CFG": json.dumps(cfg),
            # galois compiles its own asserts with numba, so only the bench is rewritten
            "COCOTB_REWRITE_ASSERTION_FILES": "key_equation_tb.py",
        },
    )
