"""Unit tests of the H-bank registers of crs_regs."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE))

from common.runner import ROOT, rtl, run  # noqa: E402
import regs_model as rm  # noqa: E402

if "CRS_BUILD_ROOT" in os.environ:
    BUILD_DIR = Path(os.environ["CRS_BUILD_ROOT"]) / "regs"
else:
    BUILD_DIR = ROOT / "build" / "regs"


# the cases that hold on a bank of fewer rows, bits and sequences
REDUCED_CASES = ["limits_above_contexts", "presetn_keeps_every_word"]


@pytest.mark.parametrize("build", ["large", "small", "reduced"])
def test_hbank(build):
    prof = rm.RESET_PROFILES[build]
    params = dict(rm.BUILDS[build])
    params["RESET_PROFILE"] = f"{rm.PROFILE_W}'h{prof.packed():x}"
    sources = [rtl("rtl/pkg/crs_pkg.sv"), rtl("rtl/regs/crs_hbank.sv"),
               rtl("rtl/regs/crs_regs.sv"), rtl("rtl/chk/crs_regs_chk.sv"),
               rtl("rtl/chk/crs_hbank_chk.sv")]
    run("crs_regs", "hbank_tb", HERE, sources, str(BUILD_DIR / build), parameters=params,
        testcase=REDUCED_CASES if build == "reduced" else None,
        extra_env={"CRS_REGS_BUILD": build})
