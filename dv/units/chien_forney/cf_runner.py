import sys
from pathlib import Path

import galois

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import LARGE, ROOT, RTL_ROOT, SMALL, run  # noqa: E402

SOURCES = [
    RTL_ROOT / "rtl/pkg/crs_pkg.sv",
    RTL_ROOT / "rtl/pkg/crs_gf_pkg.sv",
    RTL_ROOT / "rtl/common/crs_gf_inv.sv",
    RTL_ROOT / "rtl/rx/crs_erasure_pow.sv",
    RTL_ROOT / "rtl/rx/crs_chien_errata_horner.sv",
    RTL_ROOT / "rtl/rx/crs_chien_errata.sv",
    RTL_ROOT / "rtl/rx/crs_chien_replay.sv",
    RTL_ROOT / "rtl/rx/crs_chien_start.sv",
    RTL_ROOT / "rtl/rx/crs_chien_lane.sv",
    RTL_ROOT / "rtl/rx/crs_chien_compact.sv",
    RTL_ROOT / "rtl/rx/crs_chien_roots.sv",
    RTL_ROOT / "rtl/rx/crs_chien_desc.sv",
    RTL_ROOT / "rtl/rx/crs_chien_forney.sv",
    RTL_ROOT / "rtl/chk/crs_chien_errata_chk.sv",
    RTL_ROOT / "rtl/chk/crs_chien_forney_chk.sv",
]

NAMES = ("GF_M", "BEAT_SYMS", "N_MAX", "GF_POLY", "FCR")


def _build(base):
    params = {name: base[name] for name in NAMES}
    params["GF_POLY"] = int(galois.primitive_poly(2, base["GF_M"]))
    return params


BUILDS = {
    "large": _build(LARGE),
    "small": _build(SMALL),
    # another primitive polynomial, FCR = 0 and a shorter N_MAX
    "small_alt": dict(GF_M=8, BEAT_SYMS=16, N_MAX=240,
                      GF_POLY=int(list(galois.primitive_polys(2, 8))[1]), FCR=0),
    # the layout parameters of the unit in syn/config.mk
    "reduced": dict(GF_M=10, BEAT_SYMS=4, N_MAX=1023, GF_POLY=0x409, FCR=1, T_LIMIT=2,
                    REPLAY_LATENCY=64, TAGS=8, PICKS=1),
}


def run_build(build, seed=1, test_module="chien_forney_tb"):
    params = BUILDS[build]
    env = {f"CF_{name}": str(value) for name, value in params.items()}
    env["CF_SEED"] = str(seed)
    # galois compiles its own asserts with numba, so only the bench is rewritten
    env["COCOTB_REWRITE_ASSERTION_FILES"] = ("chien_forney_tb.py chien_forney_reduced_tb.py cf_stream.py "
                                             "rs_model.py")
    run(
        toplevel="crs_chien_forney",
        test_module=test_module,
        test_dir=HERE,
        sources=SOURCES,
        build_name=str(ROOT / "build" / "chien" / build),
        public="ports",
        parameters=params,
        extra_env=env,
    )
