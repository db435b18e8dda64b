import json
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from common.reset import assert_before_clock  # noqa: E402
from crs_structs import ERS, ERS_COUNT, ERS_CTX, HARD_CTX, pack, unpack  # noqa: E402

CFG = json.loads(os.environ["CRS_ERS_QUEUE_CFG"])
M = CFG["GF_M"]
PAR = CFG["PAR"]
ILV_LIMIT = CFG["ILV_LIMIT"]
LATENCY = CFG["SYN_DELAY"] + 1

ILV_MAX = 4
ERS_RUNS = 4
SYN_LATENCY = 6
RUNS_LAG = 7
CW_MIN_CYCLES = 11
RHO_SAT = 33
ERS_IN = [("n", 10), ("t", 5), ("used", 1), ("ers", ERS)]


def random_ers(rng, t):
    """Counts as crs_rx_runs gives them, saturated one above what a profile can use."""
    rho = rng.choice([0, 0, 1, rng.randrange(1, 2 * t + 1), 2 * t, RHO_SAT])
    run_cnt = 0 if rho == 0 else rng.choice([1, 1, 2, ERS_RUNS, ERS_RUNS + 1])
    runs = [dict(start=rng.randrange(1024), len=rng.randrange(1, 64)) for _ in range(min(run_cnt, 4))]
    return dict(rho=rho, runs=runs), run_cnt


def expected(ctx, ers, run_cnt):
    """The use rule of the interface specification."""
    rho = ers["rho"]
    used = 1 <= rho <= ctx["prof"]["ers_max"] and run_cnt <= ERS_RUNS
    drop = rho >= 1 and not used
    kept = ers if used else {}
    flags = dict(used=int(used), drop=int(drop))
    ers_in = dict(n=ctx["prof"]["n"], t=ctx["prof"]["t"], used=int(used), ers=kept)
    return pack(ERS_IN, ers_in), pack(ERS_CTX, dict(hard=ctx, flags=flags, ers=kept))


def plan(rng, blocks, shortest):
    """Block ends, syndrome sets and runs results as crs_syndrome and crs_rx_runs time them."""
    syn_at, runs_at = {}, {}
    end = 10
    entry = rng.randrange(256)
    free = 0
    for index in range(blocks):
        depth = rng.choice([d for d in (1, 2, 4) if d <= ILV_LIMIT])
        if shortest == "deep":
            depth = ILV_LIMIT if index % 4 == 0 else 1
        elif shortest:
            depth = ILV_LIMIT
        end += CW_MIN_CYCLES * depth + (0 if shortest else rng.choice([0, 0, 1, 5, 40]))
        t = rng.randrange(1, PAR // 2 + 1)
        prof = dict(n=rng.randrange(2 * t + 1, 1024), t=t, ilv={1: 0, 2: 1, 4: 2}[depth],
                    ers_max=rng.choice([0, 1, t, 2 * t, rng.randrange(1, 2 * t + 1)]))
        cws = []
        for slot in range(depth):
            ctx = dict(prof=prof, slot=slot, entry=(entry + slot) % 256,
                       start_row=rng.randrange(1024))
            ers, run_cnt = random_ers(rng, t)
            syn = rng.getrandbits(PAR * M)
            leave = max(end + SYN_LATENCY, free)
            free = leave + CW_MIN_CYCLES
            syn_at[leave] = (syn, ctx, ers, run_cnt)
            cws.append(dict(entry=ctx["entry"], run_cnt=run_cnt, ers=ers))
        runs_at[end + RUNS_LAG] = (prof["ilv"], cws)
        entry = (entry + depth) % 256
    return syn_at, runs_at, max(syn_at) + LATENCY + 4


async def run_plan(dut, syn_at, runs_at, last):
    await assert_before_clock(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    for port in (dut.in_syn_valid, dut.in_syn, dut.in_syn_ctx, dut.in_runs_valid,
                 dut.in_runs_ilv, dut.in_runs_cw):
        port.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    waiting = {}
    failures = []
    checked = 0
    for cycle in range(last):
        await FallingEdge(dut.clk)
        if int(dut.out_valid_q.value):
            want = waiting.pop(cycle, None)
            if want is None:
                failures.append(f"cycle {cycle}: unexpected result")
            else:
                syn, ers_in, ctx = want
                if int(dut.out_syn_q.value) != syn:
                    failures.append(f"cycle {cycle}: syndromes")
                if int(dut.out_ers_q.value) != ers_in:
                    failures.append(f"cycle {cycle}: erasure input "
                                    f"{unpack(ERS_IN, int(dut.out_ers_q.value))}, expected "
                                    f"{unpack(ERS_IN, ers_in)}")
                if int(dut.out_ctx_q.value) != ctx:
                    failures.append(f"cycle {cycle}: context "
                                    f"{unpack(ERS_CTX, int(dut.out_ctx_q.value))}, expected "
                                    f"{unpack(ERS_CTX, ctx)}")
                checked += 1
        elif cycle in waiting:
            failures.append(f"cycle {cycle}: result missing")
            waiting.pop(cycle)

        item = syn_at.get(cycle)
        dut.in_syn_valid.value = int(item is not None)
        if item is not None:
            syn, ctx, ers, run_cnt = item
            dut.in_syn.value = syn
            dut.in_syn_ctx.value = pack(HARD_CTX, ctx)
            ers_in, out_ctx = expected(ctx, ers, run_cnt)
            waiting[cycle + LATENCY] = (syn, ers_in, out_ctx)
        else:
            dut.in_syn.value = random.getrandbits(PAR * M)
        runs = runs_at.get(cycle)
        dut.in_runs_valid.value = int(runs is not None)
        if runs is not None:
            ilv, cws = runs
            dut.in_runs_ilv.value = ilv
            dut.in_runs_cw.value = sum(pack(ERS_COUNT, cw) << (slot * 81) for slot, cw in enumerate(cws))
        else:
            dut.in_runs_ilv.value = random.randrange(4)
            dut.in_runs_cw.value = random.getrandbits(ILV_MAX * 81)
    for line in failures[:8]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} failing results"
    assert not waiting, f"{len(waiting)} results missing"
    dut._log.info(f"{checked} results checked")


@cocotb.test()
async def random_blocks(dut):
    """Blocks of every allowed depth with random gaps and counts."""
    rng = random.Random(CFG["SEED"])
    random.seed(CFG["SEED"])
    await run_plan(dut, *plan(rng, 120, False))


@cocotb.test()
async def shortest_blocks(dut):
    """Blocks of the deepest allowed depth at the shortest spacing."""
    rng = random.Random(CFG["SEED"] + 1)
    random.seed(CFG["SEED"] + 1)
    await run_plan(dut, *plan(rng, 60, True))


@cocotb.test()
async def deep_then_single(dut):
    """A deep block followed by single codewords at the shortest spacing, which backs up the sets."""
    rng = random.Random(CFG["SEED"] + 2)
    random.seed(CFG["SEED"] + 2)
    await run_plan(dut, *plan(rng, 80, "deep"))
