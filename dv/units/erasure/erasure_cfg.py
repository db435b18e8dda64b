import json
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import LARGE, RTL_ROOT, SMALL, run  # noqa: E402

# width of crs_hard_ctx_t, the context that the solver carries
CTX_W = 61

CONFIGS = {
    "large": dict(GF_M=LARGE["GF_M"], GF_POLY=LARGE["GF_POLY"], FCR=LARGE["FCR"], STAGES=3,
                  ITER_PER_STAGE=11),
    "small": dict(GF_M=SMALL["GF_M"], GF_POLY=SMALL["GF_POLY"], FCR=SMALL["FCR"], STAGES=3,
                  ITER_PER_STAGE=11),
    # t up to 4 as in the reduced build, in one stage with one slot more than the erasures
    "reduced": dict(GF_M=SMALL["GF_M"], GF_POLY=SMALL["GF_POLY"], FCR=SMALL["FCR"], STAGES=1,
                    ITER_PER_STAGE=9, PAR=8),
}

SOURCES = [
    RTL_ROOT / "rtl/pkg/crs_pkg.sv",
    RTL_ROOT / "rtl/pkg/crs_gf_pkg.sv",
    RTL_ROOT / "rtl/common/crs_gf_mul.sv",
    RTL_ROOT / "rtl/rx/crs_erasure_pow.sv",
    RTL_ROOT / "rtl/rx/crs_erasure.sv",
    RTL_ROOT / "rtl/chk/crs_erasure_chk.sv",
]


def elaborate(params):
    """Exit code and messages of slang on the unit with the given parameters."""
    command = ["slang", "--quiet", "--top", "crs_erasure"] + [str(s) for s in SOURCES]
    command += [f"-G{key}={value}" for key, value in params.items()]
    done = subprocess.run(command, capture_output=True, text=True)
    return done.returncode, done.stdout + done.stderr


def run_erasure(name):
    """Build and run the erasure bench for one configuration."""
    cfg = {"PAR": 32, **CONFIGS[name], "CTX_W": CTX_W, "SEED": 4000 + list(CONFIGS).index(name)}
    params = {key: cfg[key] for key in ("GF_M", "GF_POLY", "PAR", "STAGES", "ITER_PER_STAGE",
                                         "CTX_W")}

    # Verilator keeps an elaboration $error as a warning under -Wno-fatal, so the parameter
    # checks are run in slang first.
    code, output = elaborate(params)
    assert code == 0, f"{name}: the unit refuses its parameters\n{output}"

    run(
        toplevel="crs_erasure",
        test_module="erasure_tb",
        test_dir=HERE,
        sources=SOURCES,
        build_name=f"../ers/erasure_{name}",
        public="ports",
        parameters=params,
        extra_env={
            "CRS_ERS_CFG": json.dumps(cfg),
            # galois compiles its own asserts with numba, so only the bench is rewritten
            "COCOTB_REWRITE_ASSERTION_FILES": "erasure_tb.py",
        },
    )
