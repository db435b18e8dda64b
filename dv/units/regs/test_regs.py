"""Unit tests of crs_regs, crs_reset_sync and the C register header."""

import os
import re
import subprocess
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE))

from common.runner import ROOT, rtl, run  # noqa: E402
import regs_model as rm  # noqa: E402

# a mutant run gives its own build tree
if "CRS_BUILD_ROOT" in os.environ:
    BUILD_DIR = Path(os.environ["CRS_BUILD_ROOT"]) / "regs"
else:
    BUILD_DIR = ROOT / "build" / "regs"
HEADER = ROOT / "include" / "crs_rsfec_regs.h"


@pytest.mark.parametrize("build", ["large", "small"])
def test_regs(build):
    prof = rm.RESET_PROFILES[build]
    params = dict(rm.BUILDS[build])
    params["RESET_PROFILE"] = f"{rm.PROFILE_W}'h{prof.packed():x}"
    # the same sources as the H-bank bench, which shares this build
    sources = [rtl("rtl/pkg/crs_pkg.sv"), rtl("rtl/regs/crs_hbank.sv"),
               rtl("rtl/regs/crs_regs.sv"), rtl("rtl/chk/crs_regs_chk.sv"),
               rtl("rtl/chk/crs_hbank_chk.sv")]
    run("crs_regs", "regs_tb", HERE, sources, str(BUILD_DIR / build), parameters=params,
        extra_env={"CRS_REGS_BUILD": build})


def test_regs_reduced():
    """Reset values, BUILD and LIMITS of the reduced build's register block."""
    prof = rm.RESET_PROFILES["reduced"]
    params = dict(rm.BUILDS["reduced"])
    params["RESET_PROFILE"] = f"{rm.PROFILE_W}'h{prof.packed():x}"
    sources = [rtl("rtl/pkg/crs_pkg.sv"), rtl("rtl/regs/crs_hbank.sv"),
               rtl("rtl/regs/crs_regs.sv"), rtl("rtl/chk/crs_regs_chk.sv"),
               rtl("rtl/chk/crs_hbank_chk.sv")]
    run("crs_regs", "regs_tb", HERE, sources, str(BUILD_DIR / "reduced"), parameters=params,
        testcase="reset_values", extra_env={"CRS_REGS_BUILD": "reduced"})


def test_reset_sync():
    sources = [rtl("rtl/common/crs_reset_sync.sv")]
    run("crs_reset_sync", "reset_sync_tb", HERE, sources, str(BUILD_DIR / "reset_sync"))


def header_defines():
    defines = {}
    for match in re.finditer(r"^#define\s+(CRS_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$",
                             HEADER.read_text(), re.MULTILINE):
        defines[match.group(1)] = int(match.group(2), 0)
    return defines


def test_header_syntax():
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-fsyntax-only", "-x", "c",
                    str(HEADER)], check=True)


def test_header_values():
    d = header_defines()
    offsets = {
        "ID": rm.ID, "BUILD": rm.BUILD, "LIMITS": rm.LIMITS, "PROF_NK": rm.PROF_NK,
        "PROF_CTL": rm.PROF_CTL,
        "COMMIT": rm.COMMIT, "STATUS": rm.STATUS, "IRQ_STATUS": rm.IRQ_STATUS,
        "IRQ_ENABLE": rm.IRQ_ENABLE, "CNT_CW": rm.CNT_CW, "CNT_CORR": rm.CNT_CORR,
        "CNT_RESCUE": rm.CNT_RESCUE, "CNT_TIMEOUT": rm.CNT_TIMEOUT, "CNT_FAIL": rm.CNT_FAIL,
        "CNT_FRAMING": rm.CNT_FRAMING, "CNT_OVERRUN": rm.CNT_OVERRUN,
        "CNT_CLEAR": rm.CNT_CLEAR, "CNT_ERS": rm.CNT_ERS, "CNT_ERS_DROP": rm.CNT_ERS_DROP,
    }
    for name, addr in offsets.items():
        assert d[f"CRS_REG_{name}"] == addr, name
    assert d["CRS_HBANK0_BASE"] == 0x1000 and d["CRS_HBANK1_BASE"] == 0x2000
    assert d["CRS_ID_MAGIC"] == rm.ID_MAGIC
    fields = {
        "ID_MAGIC": (16, 16), "ID_SYM_BITS": (8, 8), "ID_BEAT_SYMS": (0, 8),
        "BUILD_N_MAX": (0, 10), "BUILD_ETA_MAX": (12, 3), "BUILD_PAR_MAX": (16, 6),
        "BUILD_ERS_RUNS": (24, 3),
        "LIMITS_ILV_LIMIT": (0, 3), "LIMITS_HDR_CONTEXTS": (8, 5), "LIMITS_HDR_ROWS": (16, 5),
        "LIMITS_HDR_BITS": (23, 9),
        "PROF_NK_N": (0, 10), "PROF_NK_K": (16, 10), "PROF_NK_ERS_MAX": (26, 6),
        "PROF_CTL_T": (0, 5),
        "PROF_CTL_ETA": (8, 3), "PROF_CTL_SOFT": (12, 1), "PROF_CTL_HBANK": (16, 2),
        "PROF_CTL_ILV": (20, 2), "PROF_CTL_TAG": (24, 8), "STATUS_RX_TAG": (0, 8), "STATUS_TX_TAG": (8, 8),
    }
    for name, (low, width) in fields.items():
        assert d[f"CRS_{name}_SHIFT"] == low, name
        assert d[f"CRS_{name}_MASK"] == ((1 << width) - 1) << low, name
    bits = {
        "COMMIT_RX": 0, "COMMIT_TX": 1, "STATUS_RX_PEND": 16, "STATUS_TX_PEND": 17,
        "STATUS_HBANK0_VALID": 18, "STATUS_HBANK1_VALID": 19,
        "IRQ_UNCORR": rm.IRQ_UNCORR, "IRQ_TIMEOUT": rm.IRQ_TIMEOUT,
        "IRQ_FRAMING": rm.IRQ_FRAMING, "IRQ_OVERRUN": rm.IRQ_OVERRUN,
        "IRQ_MARKER": rm.IRQ_MARKER,
    }
    for name, bit in bits.items():
        assert d[f"CRS_{name}"] == 1 << bit, name
    assert d["CRS_HBANK_NONE"] == 0 and d["CRS_HBANK_0"] == 1 and d["CRS_HBANK_1"] == 2
    assert d["CRS_ILV_1"] == 0 and d["CRS_ILV_2"] == 1 and d["CRS_ILV_4"] == 2
    assert d["CRS_BLOCK_MAX_BEATS"] == rm.BLOCK_MAX_BEATS
    assert d["CRS_IRQ_ALL"] == rm.IRQ_ALL
    assert d["CRS_CNT_CLEAR_ALL"] == rm.CNT_CLEAR_ALL
    assert d["CRS_CNT_NUM"] == len(rm.COUNTERS)
    assert d["CRS_ERS_RUNS"] == rm.ERS_RUNS


def test_header_pack():
    """Profile helper and clear-bit macro against the model's packing."""
    profiles = [rm.RESET_PROFILES["large"], rm.RESET_PROFILES["small"],
                rm.Profile(n=1023, k=991, t=16, eta=5, soft_en=1, hbank=2, tag=0xFF, ilv=1,
                           ers_max=32),
                rm.Profile(n=176, k=174, t=1, eta=7, soft_en=1, hbank=3, tag=0x81, ilv=3,
                           ers_max=63),
                rm.Profile(n=768, k=736, t=16, tag=0x5A, ilv=2, ers_max=5)]
    rows = "\n".join(
        f"    {{{p.n}u, {p.k}u, {p.t}u, {p.eta}u, {p.soft_en}u, {p.hbank}u, {p.tag}u, {p.ilv}u,"
        f" {p.ers_max}u}},"
        for p in profiles)
    program = f"""#include <stdio.h>
#include "crs_rsfec_regs.h"

static const struct crs_profile profiles[] = {{
{rows}
}};

int main(void)
{{
    unsigned i;
    uint32_t nk;
    uint32_t ctl;

    for (i = 0; i < sizeof(profiles) / sizeof(profiles[0]); i++) {{
        crs_profile_pack(&profiles[i], &nk, &ctl);
        printf("%08x %08x\\n", (unsigned)nk, (unsigned)ctl);
    }}
    printf("%08x\\n", (unsigned)CRS_CNT_CLEAR_BIT(CRS_REG_CNT_OVERRUN));
    printf("%08x\\n", (unsigned)CRS_CNT_CLEAR_BIT(CRS_REG_CNT_ERS));
    printf("%08x\\n", (unsigned)CRS_CNT_CLEAR_BIT(CRS_REG_CNT_ERS_DROP));
    return 0;
}}
"""
    work = BUILD_DIR / "header"
    work.mkdir(parents=True, exist_ok=True)
    (work / "pack.c").write_text(program)
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", str(HEADER.parent),
                    "-o", str(work / "pack"), str(work / "pack.c")], check=True)
    out = subprocess.run([str(work / "pack")], check=True, capture_output=True,
                         text=True).stdout.split("\n")
    for line, prof in zip(out, profiles):
        nk, ctl = (int(word, 16) for word in line.split())
        assert (nk, ctl) == (prof.nk_word(), prof.ctl_word()), prof
    assert int(out[len(profiles)], 16) == 1 << 6
    assert int(out[len(profiles) + 1], 16) == 1 << rm.clear_bit(rm.CNT_ERS) == 1 << 8
    assert int(out[len(profiles) + 2], 16) == 1 << rm.clear_bit(rm.CNT_ERS_DROP) == 1 << 9
