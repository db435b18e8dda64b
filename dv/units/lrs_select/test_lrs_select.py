"""Unit tests of crs_lrs_select on the large and small builds."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import LARGE, SMALL, rtl, run  # noqa: E402

SOURCES = [
    rtl("rtl/pkg/crs_pkg.sv"),
    rtl("rtl/rx/crs_lrs_select.sv"),
    rtl("rtl/chk/crs_lrs_select_chk.sv"),
]

BUILDS = {"large": LARGE, "small": SMALL}


@pytest.mark.parametrize("build", list(BUILDS))
def test_lrs_select(build):
    params = BUILDS[build]
    hdl = dict(GF_M=params["GF_M"], BEAT_SYMS=params["BEAT_SYMS"], ETA_MAX=params["ETA_MAX"])
    cfg = dict(hdl, N_MAX=params["N_MAX"], SEED=31 + list(BUILDS).index(build))
    run(
        toplevel="crs_lrs_select",
        test_module="lrs_select_tb",
        test_dir=HERE,
        sources=SOURCES,
        build_name=f"../chase/lrs_{build}",
        public="ports",
        parameters=hdl,
        extra_env={"CRS_LRS_CFG": json.dumps(cfg)},
    )
