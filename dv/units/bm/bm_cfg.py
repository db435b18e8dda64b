import json
import sys
from pathlib import Path

import galois

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import LARGE, ROOT, RTL_ROOT, SMALL, run  # noqa: E402

CTX_W = 57
OTHER_POLY = int(list(galois.primitive_polys(2, 8))[1])

CONFIGS = {
    "large": dict(GF_M=LARGE["GF_M"], GF_POLY=LARGE["GF_POLY"], FCR=LARGE["FCR"], STAGES=3,
                  ITER_PER_STAGE=11),
    "small": dict(GF_M=SMALL["GF_M"], GF_POLY=SMALL["GF_POLY"], FCR=SMALL["FCR"], STAGES=3,
                  ITER_PER_STAGE=11),
    "other_poly": dict(GF_M=8, GF_POLY=OTHER_POLY, FCR=0, STAGES=3, ITER_PER_STAGE=11),
    "one_stage": dict(GF_M=LARGE["GF_M"], GF_POLY=LARGE["GF_POLY"], FCR=LARGE["FCR"], STAGES=1,
                      ITER_PER_STAGE=32),
}

MUL_SOURCES = [
    RTL_ROOT / "rtl/pkg/crs_pkg.sv",
    RTL_ROOT / "rtl/pkg/crs_gf_pkg.sv",
    RTL_ROOT / "rtl/common/crs_gf_mul.sv",
]

BM_SOURCES = MUL_SOURCES + [
    RTL_ROOT / "rtl/rx/crs_bm.sv",
    RTL_ROOT / "rtl/chk/crs_bm_chk.sv",
]


def run_bm(name):
    """Build and run the solver bench for one configuration."""
    cfg = dict(CONFIGS[name], PAR=32, CTX_W=CTX_W, SEED=2000 + list(CONFIGS).index(name))
    params = {key: cfg[key] for key in ("GF_M", "GF_POLY", "PAR", "STAGES", "ITER_PER_STAGE",
                                         "CTX_W")}
    run(
        toplevel="crs_bm",
        test_module="bm_tb",
        test_dir=HERE,
        sources=BM_SOURCES,
        build_name=f"../synbm/bm_{name}",
        public="ports",
        parameters=params,
        extra_env={
            "CRS_BM_CFG": json.dumps(cfg),
            # galois compiles its own asserts with numba, so only the bench is rewritten
            "COCOTB_REWRITE_ASSERTION_FILES": "bm_tb.py",
        },
    )


def run_gf_mul(name):
    """Build and run the multiplier bench for the field of one configuration."""
    cfg = dict(GF_M=CONFIGS[name]["GF_M"], GF_POLY=CONFIGS[name]["GF_POLY"], SEED=3000)
    run(
        toplevel="crs_gf_mul",
        test_module="gf_mul_tb",
        test_dir=HERE,
        sources=MUL_SOURCES,
        build_name=f"../synbm/gf_mul_{name}",
        public="ports",
        parameters={"GF_M": cfg["GF_M"], "GF_POLY": cfg["GF_POLY"]},
        extra_env={
            "CRS_GF_MUL_CFG": json.dumps(cfg),
            "COCOTB_REWRITE_ASSERTION_FILES": "gf_mul_tb.py",
        },
    )
