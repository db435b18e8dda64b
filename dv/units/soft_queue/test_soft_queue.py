"""Unit tests of crs_soft_queue with the behavioural RAM and with the macro tiling."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE))

from common.runner import ROOT, RTL_ROOT, run  # noqa: E402

BUILD_DIR = ROOT / "build" / "out" / "soft_queue"


@pytest.mark.parametrize("macros", [False, True], ids=["behavioural", "macros"])
def test_soft_queue(macros):
    sources = [
        RTL_ROOT / "rtl" / "pkg" / "crs_pkg.sv",
        RTL_ROOT / "rtl" / "ram" / "crs_ram_sp.sv",
        RTL_ROOT / "rtl" / "rx" / "crs_soft_queue.sv",
        RTL_ROOT / "rtl" / "chk" / "crs_soft_queue_chk.sv",
    ]
    build_args = []
    if macros:
        sources.append(ROOT / "dv" / "models" / "fakeram7_256x256.sv")
        build_args.append("+define+CRS_ASAP7_MACROS")
    name = "macros" if macros else "behavioural"
    run("crs_soft_queue", "soft_queue_tb", HERE, sources, str(BUILD_DIR / name),
        build_args=build_args)
