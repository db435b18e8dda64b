"""Directed unit tests of crs_rx_out on both builds."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE))

from common.runner import ROOT, RTL_ROOT, run  # noqa: E402

BUILD_DIR = ROOT / "build" / "out" / "rx_out"

VARIANTS = {
    "large": dict(GF_M=10, BEAT_SYMS=48),
    "small": dict(GF_M=8, BEAT_SYMS=16),
}


@pytest.mark.parametrize("variant", list(VARIANTS))
def test_rx_out(variant):
    params = VARIANTS[variant]
    sources = [
        RTL_ROOT / "rtl" / "pkg" / "crs_pkg.sv",
        RTL_ROOT / "rtl" / "rx" / "crs_rx_out.sv",
        RTL_ROOT / "rtl" / "chk" / "crs_rx_out_chk.sv",
    ]
    env = {f"CRS_{name}": str(value) for name, value in params.items()}
    run("crs_rx_out", "rx_out_tb", HERE, sources, str(BUILD_DIR / variant), parameters=params,
        extra_env=env)
