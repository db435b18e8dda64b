"""Unit tests of crs_chase on the large and small builds."""

import json
import sys
from pathlib import Path

import galois
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import LARGE, SMALL, rtl, run  # noqa: E402

CHASE = ["pow", "eval", "rows", "store", "pre", "lane", "lanes", "forney", "check", "win"]

# Internal strobes that the bench watches by name, public beside the ports. The large build
# keeps every signal public, because with only these its C++ grows by half and takes longer
# to compile than its faster run saves.
WATCHED = [f"crs_chase.{name}" for name in ("pre_start", "pre_done", "fill_done", "lanes_done",
                                            "pass_grant")]
WATCHED += [f"crs_chase_win.{name}" for name in ("start", "solved", "walk_end", "send",
                                                 "held_events_q")]
WATCHED += ["crs_chase_store.read_active_q"]


def sources():
    return [
        rtl("rtl/pkg/crs_pkg.sv"),
        rtl("rtl/pkg/crs_gf_pkg.sv"),
        rtl("rtl/common/crs_gf_mul.sv"),
        rtl("rtl/common/crs_gf_inv.sv"),
        rtl("rtl/ram/crs_ram_tp.sv"),
        rtl("rtl/rx/crs_bm.sv"),
        rtl("rtl/rx/crs_key_equation.sv"),
    ] + [rtl(f"rtl/rx/crs_chase_{name}.sv") for name in CHASE] + [
        rtl("rtl/rx/crs_chase.sv"),
        rtl("rtl/chk/crs_chase_chk.sv"),
    ]


def builds():
    other_poly = int(list(galois.primitive_polys(2, 8))[1])
    # the large build runs fewer random bursts and leaves the context-full case to the
    # small ones, whose logic does not depend on the field, to keep its run short
    return {
        "large": (LARGE, 3, ["random_rescue", "special_cases", "burst_budget",
                             "interleaved_rescue", "two_and_two", "block_budget",
                             "erasure_rescue", "erasure_blocks", "erasure_budget"]),
        "small": (SMALL, 6, None),
        "small_alt": (dict(SMALL, GF_POLY=other_poly, FCR=0), 4,
                      ["random_rescue", "special_cases", "interleaved_rescue",
                       "erasure_rescue"]),
    }


def check_sources():
    return [
        rtl("rtl/pkg/crs_pkg.sv"),
        rtl("rtl/pkg/crs_gf_pkg.sv"),
        rtl("rtl/common/crs_gf_mul.sv"),
        rtl("rtl/rx/crs_chase_pow.sv"),
        rtl("rtl/rx/crs_chase_check.sv"),
    ]


@pytest.mark.parametrize("build", ["large", "small", "small_alt"])
def test_chase(build):
    params, bursts, tests = builds()[build]
    params = dict(params)
    seed = 71 + ["large", "small", "small_alt"].index(build)
    cfg = dict(params, SEED=seed, BURSTS=bursts)

    # the check alone first, since the engine never hands it a wrong candidate
    run(
        toplevel="crs_chase_check",
        test_module="check_tb",
        test_dir=HERE,
        sources=check_sources(),
        build_name=f"../chase/check_{build}",
        public="ports",
        parameters={name: params[name] for name in ("GF_M", "GF_POLY", "FCR")},
        extra_env={
            "CRS_CHECK_CFG": json.dumps(dict(params, SEED=seed + 100)),
            "COCOTB_REWRITE_ASSERTION_FILES": "check_tb.py",
        },
    )

    run(
        toplevel="crs_chase",
        test_module="chase_tb",
        test_dir=HERE,
        sources=sources(),
        build_name=f"../chase/chase_{build}",
        public="all" if build == "large" else WATCHED,
        parameters=params,
        testcase=tests,
        build_args=["-CFLAGS", "-O0"],
        extra_env={
            "CRS_CHASE_CFG": json.dumps(cfg),
            # galois compiles its own asserts with numba, so only the bench is rewritten
            "COCOTB_REWRITE_ASSERTION_FILES": "chase_tb.py chase_traffic.py",
        },
    )
