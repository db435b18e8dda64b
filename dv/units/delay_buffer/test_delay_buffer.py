"""Unit tests of crs_delay_buffer with the behavioural RAM and with the macro tiling."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE))

from common.runner import ROOT, RTL_ROOT, run  # noqa: E402

BUILD_DIR = ROOT / "build" / "out" / "delay_buffer"

VARIANTS = {
    "large": dict(GF_M=10, BEAT_SYMS=48, LATENCY=1012, macros=False),
    "small_macros": dict(GF_M=8, BEAT_SYMS=16, LATENCY=1012, macros=True),
    "small_shortest": dict(GF_M=8, BEAT_SYMS=16, LATENCY=4, macros=False),
}


@pytest.mark.parametrize("variant", list(VARIANTS))
def test_delay_buffer(variant):
    config = VARIANTS[variant]
    sources = [
        RTL_ROOT / "rtl" / "pkg" / "crs_pkg.sv",
        RTL_ROOT / "rtl" / "ram" / "crs_ram_sp.sv",
        RTL_ROOT / "rtl" / "rx" / "crs_delay_buffer.sv",
        RTL_ROOT / "rtl" / "chk" / "crs_delay_buffer_chk.sv",
    ]
    build_args = []
    if config["macros"]:
        sources.append(ROOT / "dv" / "models" / "fakeram7_256x256.sv")
        build_args.append("+define+CRS_ASAP7_MACROS")
    params = {name: config[name] for name in ("GF_M", "BEAT_SYMS", "LATENCY")}
    env = {f"CRS_{name}": str(value) for name, value in params.items()}
    env["CRS_MACROS"] = "1" if config["macros"] else "0"
    run("crs_delay_buffer", "delay_buffer_tb", HERE, sources, str(BUILD_DIR / variant),
        parameters=params, extra_env=env, build_args=build_args)
