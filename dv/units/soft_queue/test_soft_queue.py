"""Unit tests of crs_soft_queue with the behavioural RAM and with the macro tiling."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE))

from common.runner import ROOT, RTL_ROOT, run  # noqa: E402

BUILD_DIR = ROOT / "build" / "out" / "soft_queue"


# the full descriptor, and the corrections of the reduced build (one macro column)
VARIANTS = {
    "behavioural": dict(macros=False, limit=None),
    "macros": dict(macros=True, limit=None),
    "limit9_macros": dict(macros=True, limit=9),
}


@pytest.mark.parametrize("variant", list(VARIANTS))
def test_soft_queue(variant):
    macros = VARIANTS[variant]["macros"]
    limit = VARIANTS[variant]["limit"]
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
    parameters = {} if limit is None else {"CORR_LIMIT": limit}
    env = {} if limit is None else {"CRS_CORR_LIMIT": str(limit)}
    run("crs_soft_queue", "soft_queue_tb", HERE, sources, str(BUILD_DIR / variant),
        parameters=parameters, extra_env=env, build_args=build_args)
