import sys
from pathlib import Path

import galois
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import ROOT, RTL_ROOT, run  # noqa: E402


@pytest.mark.parametrize("gf_m", [10, 8])
def test_gf_inv(gf_m):
    poly = int(galois.primitive_poly(2, gf_m))
    run(
        toplevel="crs_gf_inv",
        test_module="gf_inv_tb",
        test_dir=HERE,
        sources=[RTL_ROOT / "rtl/pkg/crs_gf_pkg.sv", RTL_ROOT / "rtl/common/crs_gf_inv.sv"],
        build_name=str(ROOT / "build" / "chien" / f"gf_inv_{gf_m}"),
        public="ports",
        parameters=dict(GF_M=gf_m, GF_POLY=poly),
        extra_env={"INV_GF_M": str(gf_m), "INV_GF_POLY": str(poly),
                   "COCOTB_REWRITE_ASSERTION_FILES": "gf_inv_tb.py"},
    )
