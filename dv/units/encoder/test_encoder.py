import json
import sys
from pathlib import Path

import galois
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import LARGE, SMALL, rtl, run  # noqa: E402

OTHER_POLY = int(list(galois.primitive_polys(2, 8))[1])

CONFIGS = {
    "large": dict(GF_M=LARGE["GF_M"], BEAT_SYMS=LARGE["BEAT_SYMS"], N_MAX=LARGE["N_MAX"],
                  GF_POLY=LARGE["GF_POLY"], FCR=LARGE["FCR"]),
    "small": dict(GF_M=SMALL["GF_M"], BEAT_SYMS=SMALL["BEAT_SYMS"], N_MAX=SMALL["N_MAX"],
                  GF_POLY=SMALL["GF_POLY"], FCR=SMALL["FCR"]),
    "other_poly": dict(GF_M=8, BEAT_SYMS=16, N_MAX=255, GF_POLY=OTHER_POLY, FCR=0),
}

SOURCES = [
    rtl("rtl/pkg/crs_pkg.sv"),
    rtl("rtl/pkg/crs_gf_pkg.sv"),
    rtl("rtl/common/crs_syndrome.sv"),
    rtl("rtl/ram/crs_ram_sp.sv"),
    rtl("rtl/tx/crs_enc_frame.sv"),
    rtl("rtl/tx/crs_enc_solve.sv"),
    rtl("rtl/tx/crs_enc_insert.sv"),
    rtl("rtl/tx/crs_encoder.sv"),
    rtl("rtl/chk/crs_syndrome_chk.sv"),
    rtl("rtl/chk/crs_encoder_chk.sv"),
]


@pytest.mark.parametrize("name", list(CONFIGS))
def test_encoder(name):
    params = CONFIGS[name]
    cfg = dict(params, SEED=2000 + list(CONFIGS).index(name))
    run(
        toplevel="crs_encoder",
        test_module="encoder_tb",
        test_dir=HERE,
        sources=SOURCES,
        build_name=f"../enc/encoder_{name}",
        public="ports",
        parameters=params,
        # rewriting the asserts of galois breaks its compiled kernels
        extra_env={"CRS_ENC_CFG": json.dumps(cfg), "COCOTB_REWRITE_ASSERTION_FILES": "encoder_tb.py"},
    )
