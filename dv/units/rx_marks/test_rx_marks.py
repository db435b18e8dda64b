"""Burst-mark unit at the beat widths of the large, small and reduced builds."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import LARGE, REDUCED, ROOT, RTL_ROOT, SMALL, run  # noqa: E402

BUILD_DIR = ROOT / "build" / "rx_marks"

CONFIGS = {"large": LARGE, "small": SMALL, "reduced": REDUCED}

SOURCES = [
    RTL_ROOT / "rtl/pkg/crs_pkg.sv",
    RTL_ROOT / "rtl/rx/crs_rx_marks.sv",
    RTL_ROOT / "rtl/chk/crs_rx_marks_chk.sv",
]


@pytest.mark.parametrize("name", list(CONFIGS))
def test_rx_marks(name):
    build = CONFIGS[name]
    cfg = {key: build[key] for key in ("GF_M", "BEAT_SYMS", "N_MAX", "ETA_MAX", "GF_POLY", "FCR")}
    cfg["SEED"] = 4100 + list(CONFIGS).index(name)
    run(
        toplevel="crs_rx_marks",
        test_module="rx_marks_tb",
        test_dir=HERE,
        sources=SOURCES,
        build_name=str(BUILD_DIR / name),
        public="ports",
        parameters={"BEAT_SYMS": cfg["BEAT_SYMS"]},
        extra_env={
            "CRS_RX_MARKS_CFG": json.dumps(cfg),
            # galois compiles its own asserts with numba, so only the bench is rewritten
            "COCOTB_REWRITE_ASSERTION_FILES": "rx_marks_tb.py",
        },
    )
