"""Elaboration of the reset profile against the commit rules, in slang and Verilator."""

import re
import subprocess
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE))

from common import runner  # noqa: E402
import regs_model as rm  # noqa: E402

REGS_SOURCES = ["rtl/pkg/crs_pkg.sv", "rtl/regs/crs_hbank.sv", "rtl/regs/crs_regs.sv"]


def makefile_builds():
    """Parameters of the shipped builds as the Makefile's lint and elab steps give them."""
    text = (runner.ROOT / "Makefile").read_text().replace("\\\n", " ")
    builds = {}
    for name in ("large", "small", "reduced"):
        line = re.search(rf"^{name.upper()}_PARAMS\s*:=\s*(.*)$", text, re.M).group(1)
        builds[name] = dict(word.split("=") for word in line.split())
    return builds


def slang(top, sources, parameters):
    command = ["slang", "--quiet", "--top", top] + sources
    command += [f"-G{name}={value}" for name, value in parameters.items()]
    done = subprocess.run(command, cwd=runner.RTL_ROOT, capture_output=True, text=True)
    return done.returncode, done.stdout + done.stderr


def verilator(top, sources, parameters):
    command = ["verilator", "--lint-only", "-Wall", "--top-module", top,
               "rtl/lint/verilator.vlt"] + sources
    command += [f"-G{name}={value}" for name, value in parameters.items()]
    done = subprocess.run(command, cwd=runner.RTL_ROOT, capture_output=True, text=True)
    return done.returncode, done.stdout + done.stderr


def top_parameters(reset_n, reset_k):
    params = makefile_builds()["reduced"]
    params.update(RESET_N=reset_n, RESET_K=reset_k)
    return params


def regs_parameters(build, prof, **limits):
    params = dict(rm.BUILDS[build], **limits)
    params["RESET_PROFILE"] = f"{rm.PROFILE_W}'h{prof.packed():x}"
    return params


P = rm.Profile
REDUCED_RESET = rm.RESET_PROFILES["reduced"]

# rule, the reset profile that breaks it given to the reduced register block, and the message
REGS_CASES = [
    ("n_min", P(n=43, k=35, t=4), "reset profile n is below 11*BEAT_SYMS"),
    ("n_max", P(n=64, k=56, t=4), "reset profile n is above N_MAX"),
    ("parity_odd", P(n=63, k=56, t=3), "reset profile n - k is not even"),
    ("parity_k_above_n", P(n=55, k=63, t=4), "reset profile n - k is not even"),
    ("parity_t", P(n=63, k=55, t=3), "reset profile t is not (n - k)/2"),
    ("t_zero", P(n=63, k=63, t=0), "reset profile t is outside 1 to T_LIMIT"),
    ("t_above_limit", P(n=63, k=53, t=5), "reset profile t is outside 1 to T_LIMIT"),
    ("eta", P(n=63, k=55, t=4, eta=2), "reset profile eta is above ETA_MAX"),
    ("ilv_three", P(n=63, k=55, t=4, ilv=3), "reset profile I is not 1, 2 or 4"),
    ("ilv_limit", P(n=63, k=55, t=4, ilv=1), "reset profile I is above ILV_LIMIT"),
    ("hbank", P(n=63, k=55, t=4, hbank=1), "reset profile names an H bank"),
    ("ers_max", P(n=63, k=55, t=4, ers_max=9), "reset profile ers_max is above 2t"),
    ("ers_max_full", P(n=63, k=61, t=1, ers_max=63), "reset profile ers_max is above 2t"),
]

# the same rules at their edges, which elaborate
REGS_EDGES = [
    ("n_min", P(n=44, k=36, t=4)),
    ("n_max", P(n=63, k=61, t=1)),
    ("t_limit", P(n=63, k=55, t=4, eta=1, tag=0xFF)),
    ("ers_max", P(n=63, k=55, t=4, ers_max=8)),
]

# rules that RESET_N and RESET_K of the top can break
TOP_CASES = [
    ("n_min", 43, 35, "reset profile n is below 11*BEAT_SYMS"),
    ("n_max", 64, 56, "reset profile n is above N_MAX"),
    ("parity_odd", 63, 56, "reset profile n - k is not even"),
    ("t_zero", 63, 63, "reset profile t is outside 1 to T_LIMIT"),
    ("t_above_limit", 63, 53, "reset profile t is outside 1 to T_LIMIT"),
    ("n_wraps", 1024 + 63, 1024 + 55, "RESET_N and RESET_K must fit the N_W bits of a profile"),
]


@pytest.mark.parametrize("tool", [slang, verilator], ids=["slang", "verilator"])
@pytest.mark.parametrize("rule, prof, message", REGS_CASES, ids=[c[0] for c in REGS_CASES])
def test_regs_reset_rule(tool, rule, prof, message):
    params = regs_parameters("reduced", prof)
    code, output = tool("crs_regs", REGS_SOURCES, params)
    assert code != 0, f"{rule}: {prof} elaborates"
    assert message in output, f"{rule}: no message naming the rule\n{output}"


@pytest.mark.parametrize("tool", [slang, verilator], ids=["slang", "verilator"])
def test_regs_block_rule(tool):
    """I·n above 64·W needs a depth that the reduced build refuses, so it runs on the large
    build."""
    prof = P(n=1023, k=991, t=16, ilv=2)
    code, output = tool("crs_regs", REGS_SOURCES, regs_parameters("large", prof))
    assert code != 0, f"{prof} elaborates"
    assert "reset profile I*n is above 64*BEAT_SYMS" in output, output
    edge = P(n=768, k=736, t=16, ilv=2)
    code, output = tool("crs_regs", REGS_SOURCES, regs_parameters("large", edge))
    assert code == 0, output


@pytest.mark.parametrize("tool", [slang, verilator], ids=["slang", "verilator"])
@pytest.mark.parametrize("rule, prof", REGS_EDGES, ids=[c[0] for c in REGS_EDGES])
def test_regs_reset_edge(tool, rule, prof):
    code, output = tool("crs_regs", REGS_SOURCES, regs_parameters("reduced", prof))
    assert code == 0, f"{rule}: {prof} does not elaborate\n{output}"


@pytest.mark.parametrize("rule, reset_n, reset_k, message", TOP_CASES,
                         ids=[c[0] for c in TOP_CASES])
def test_top_reset_rule(rule, reset_n, reset_k, message):
    code, output = slang("crs_rsfec_top", ["-f", "rtl/crs_rsfec.f"],
                         top_parameters(reset_n, reset_k))
    assert code != 0, f"{rule}: RESET_N {reset_n}, RESET_K {reset_k} elaborates"
    assert message in output, f"{rule}: no message naming the rule\n{output}"


@pytest.mark.parametrize("build", ["large", "small", "reduced"])
def test_shipped_builds(build):
    code, output = slang("crs_rsfec_top", ["-f", "rtl/crs_rsfec.f"], makefile_builds()[build])
    assert code == 0, output
