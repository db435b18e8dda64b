import json
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import LARGE, REDUCED, RTL_ROOT, SMALL, run  # noqa: E402

CONFIGS = {
    "large": dict(GF_M=LARGE["GF_M"], BEAT_SYMS=LARGE["BEAT_SYMS"], N_MAX=LARGE["N_MAX"]),
    "small": dict(GF_M=SMALL["GF_M"], BEAT_SYMS=SMALL["BEAT_SYMS"], N_MAX=SMALL["N_MAX"]),
    "reduced": dict(GF_M=REDUCED["GF_M"], BEAT_SYMS=REDUCED["BEAT_SYMS"], N_MAX=REDUCED["N_MAX"]),
}

SOURCES = [
    RTL_ROOT / "rtl/pkg/crs_pkg.sv",
    RTL_ROOT / "rtl/rx/crs_rx_runs.sv",
    RTL_ROOT / "rtl/chk/crs_rx_runs_chk.sv",
]


def run_rx_runs(name):
    """Build and run the erasure-run bench for one field."""
    cfg = dict(CONFIGS[name], SEED=4100 + list(CONFIGS).index(name))
    run(
        toplevel="crs_rx_runs",
        test_module="rx_runs_tb",
        test_dir=HERE,
        sources=SOURCES,
        build_name=f"../ers/rx_runs_{name}",
        public="ports",
        parameters={"BEAT_SYMS": cfg["BEAT_SYMS"]},
        extra_env={
            "CRS_RX_RUNS_CFG": json.dumps(cfg),
            "COCOTB_REWRITE_ASSERTION_FILES": "rx_runs_tb.py",
        },
    )
