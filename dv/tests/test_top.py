import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parent
ROOT = DV.parent

# cocotb hands this process's sys.path to the simulator, so the bench and the model go on it here
for path in (DV / "model", DV, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from common import runner  # noqa: E402

# assertion rewriting of galois breaks its numba kernels, so only the test modules are rewritten
ENV = {"COCOTB_REWRITE_ASSERTION_FILES": "top_*.py"}
HEADER_ENV = {"NUMBA_CACHE_DIR": str(ROOT / "build" / "hdr_dv" / "numba")}

BUILDS = {
    "large": dict(runner.LARGE, RESET_N=544, RESET_K=514, RESET_TAG=0),
    "small": dict(runner.SMALL, RESET_N=255, RESET_K=223, RESET_TAG=0),
}


def sources():
    paths = runner.filelist("rtl/crs_rsfec.f") + runner.filelist("rtl/crs_rsfec_chk.f")
    paths += sorted((DV / "models").glob("*.sv"))
    return paths


def run(build, module, testcase, seed=1, extra_env=None):
    runner.run("crs_rsfec_top", module, HERE, sources(), f"top_{build}", parameters=BUILDS[build],
               testcase=testcase, seed=seed, extra_env=ENV | {"CRS_BUILD": build} | (extra_env or {}),
               **runner.top_options(build))


@pytest.mark.parametrize("build", list(BUILDS))
def test_build(build):
    runner.build("crs_rsfec_top", sources(), f"top_{build}", parameters=BUILDS[build],
                 **runner.top_options(build))


def test_large_line_rate():
    run("large", "top_rx", "line_rate")


def test_large_errors():
    run("large", "top_rx", "random_errors,miscorrection,soft_rescue")


def test_large_split_switch():
    run("large", "top_rx", "split_switch")


def test_large_framing():
    run("large", "top_rx", "framing")


def test_large_idle():
    run("large", "top_rx", "idle_gaps")


def test_large_resets():
    run("large", "top_control", "resets_rst_n,resets_presetn")


def test_large_rst_n_inside_presetn():
    run("large", "top_control", "rst_n_inside_presetn")


def test_large_presetn_inside_rst_n():
    run("large", "top_control", "presetn_inside_rst_n")


def test_large_presetn_ready_count():
    run("large", "top_control", "presetn_ready_count")


def test_large_commit_rules():
    run("large", "top_control", "commit_rules")


def test_large_commit_latency():
    run("large", "top_control", "commit_latency")


def test_large_registers():
    run("large", "top_control", "registers")


def test_large_tx():
    run("large", "top_tx", "transmit,loopback,output_rate")


def test_large_tx_resets():
    run("large", "top_tx", "resets")


def test_small_errors():
    run("small", "top_rx", "random_errors,miscorrection,soft_rescue")


def test_small_framing():
    run("small", "top_rx", "framing,idle_gaps")


def test_small_tx():
    run("small", "top_tx", "transmit,loopback,output_rate")


def test_small_soak():
    run("small", "top_soak", "soak", extra_env=HEADER_ENV)


def test_small_rst_n_output():
    run("small", "top_soak", "rst_n_output", extra_env=HEADER_ENV)


def test_small_presetn_pready():
    run("small", "top_soak", "presetn_pready", extra_env=HEADER_ENV)


def test_small_bank_in_use_strobe():
    run("small", "top_banks", "bank_in_use_strobe", extra_env=HEADER_ENV)


def test_small_bank_in_use_idle_end():
    run("small", "top_banks", "bank_in_use_idle_end", extra_env=HEADER_ENV)


def test_small_bank_in_use_search_end():
    run("small", "top_banks", "bank_in_use_search_end", extra_env=HEADER_ENV)


def test_small_bank_in_use_abort():
    run("small", "top_banks", "bank_in_use_abort", extra_env=HEADER_ENV)


def test_large_profile_switches():
    run("large", "top_profiles", "switch_traffic")


def test_large_profile_commit_at_start():
    run("large", "top_profiles", "commit_at_start")


def test_large_profile_presetn():
    run("large", "top_profiles", "presetn_traffic")


def test_large_profile_latency():
    run("large", "top_profiles", "commit_latency_phases")


def test_large_status_after_presetn():
    run("large", "top_profiles", "status_after_presetn")


def test_large_status_after_rst_n():
    run("large", "top_profiles", "status_after_rst_n")


def test_large_profile_presetn_handover():
    run("large", "top_profiles", "presetn_handover_edge")


def test_large_profile_tx_message_end():
    run("large", "top_profiles", "tx_adopt_at_message_end")


def test_large_profile_tx_status_after_end():
    run("large", "top_profiles", "tx_status_after_message_end")


def test_small_profile_switches():
    run("small", "top_profiles", "switch_traffic")


def test_small_profile_commit_at_start():
    run("small", "top_profiles", "commit_at_start")


def test_small_profile_presetn():
    run("small", "top_profiles", "presetn_traffic,status_after_presetn")


def test_small_profile_latency():
    run("small", "top_profiles", "commit_latency_phases")


def test_small_status_after_rst_n():
    run("small", "top_profiles", "status_after_rst_n")
