"""Winner pass and check of the Chase engine with erasures, on the large, small and reduced builds."""

import json
import sys
from pathlib import Path

import galois
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import LARGE, REDUCED, SMALL, rtl, run  # noqa: E402

BUILDS = {
    "large": dict(LARGE, PAR=32, COUNT=24),
    "small": dict(SMALL, PAR=32, COUNT=40),
    "reduced": dict(GF_M=REDUCED["GF_M"], BEAT_SYMS=REDUCED["BEAT_SYMS"], N_MAX=REDUCED["N_MAX"],
                    ETA_MAX=REDUCED["ETA_MAX"], GF_POLY=REDUCED["GF_POLY"], FCR=REDUCED["FCR"],
                    PAR=2 * REDUCED["T_LIMIT"], COUNT=40),
}


def sources():
    return [
        rtl("rtl/pkg/crs_pkg.sv"),
        rtl("rtl/pkg/crs_gf_pkg.sv"),
        rtl("rtl/common/crs_gf_mul.sv"),
        rtl("rtl/common/crs_gf_inv.sv"),
        rtl("rtl/rx/crs_bm.sv"),
        rtl("rtl/rx/crs_key_equation.sv"),
    ] + [rtl(f"rtl/rx/crs_chase_{name}.sv") for name in ("pow", "eval", "forney", "check", "win")]


def small_alt():
    other_poly = int(list(galois.primitive_polys(2, 8))[1])
    return dict(SMALL, GF_POLY=other_poly, FCR=0, PAR=32, COUNT=24)


@pytest.mark.parametrize("case", ["errors_only", "with_erasures"])
@pytest.mark.parametrize("build", ["large", "small", "small_alt", "reduced"])
def test_chase_win_ers(build, case):
    cfg = small_alt() if build == "small_alt" else dict(BUILDS[build])
    cfg["SEED"] = 300 + ["large", "small", "small_alt", "reduced"].index(build)
    params = {name: cfg[name] for name in ("GF_M", "GF_POLY", "BEAT_SYMS", "ETA_MAX", "FCR", "PAR")}
    run(
        toplevel="crs_chase_win",
        test_module="win_ers_tb",
        test_dir=HERE,
        sources=sources(),
        build_name=f"../chase/win_ers_{build}",
        public="ports",
        parameters=params,
        testcase=case,
        extra_env={
            "CRS_WIN_ERS_CFG": json.dumps(cfg),
            "COCOTB_REWRITE_ASSERTION_FILES": "win_ers_tb.py",
        },
    )
