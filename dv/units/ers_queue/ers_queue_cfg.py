import json
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import RTL_ROOT, run  # noqa: E402

CONFIGS = {
    "large": dict(GF_M=10, PAR=32, ILV_LIMIT=4),
    "reduced": dict(GF_M=8, PAR=8, ILV_LIMIT=1),
}

SOURCES = [
    RTL_ROOT / "rtl/pkg/crs_pkg.sv",
    RTL_ROOT / "rtl/rx/crs_ers_queue.sv",
    RTL_ROOT / "rtl/chk/crs_ers_queue_chk.sv",
]


def run_ers_queue(name):
    """Build and run the erasure-queue bench for one configuration."""
    cfg = dict(CONFIGS[name], SYN_DELAY=2, SEED=5000 + list(CONFIGS).index(name))
    params = {key: cfg[key] for key in ("GF_M", "PAR", "ILV_LIMIT", "SYN_DELAY")}
    run(
        toplevel="crs_ers_queue",
        test_module="ers_queue_tb",
        test_dir=HERE,
        sources=SOURCES,
        build_name=f"../ers/ers_queue_{name}",
        public="ports",
        parameters=params,
        extra_env={
            "CRS_ERS_QUEUE_CFG": json.dumps(cfg),
            "COCOTB_REWRITE_ASSERTION_FILES": "ers_queue_tb.py",
        },
    )
