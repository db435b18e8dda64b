"""cocotb tests of one Fano context against the model's per-context search."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import hdr_model as hm
from common.reset import assert_before_clock

METRIC_W = 18


def signed(value, width):
    value = int(value)
    return value - (1 << width) if value >> (width - 1) else value


class CtxBench:
    def __init__(self, dut):
        self.dut = dut

    async def start(self):
        dut = self.dut
        await assert_before_clock(dut.rst_n)
        Clock(dut.clk, 2, unit="ns").start()
        dut.rst_n.value = 0
        for name in ("load_valid", "load_parity", "load_hard", "load_conf", "start", "enable",
                     "run", "ext_grant", "stop_all"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def search(self, code, hard, conf, limit, step_limit, table, delta_t, bias,
                     global_limit):
        dut = self.dut
        m, n, k = code.m, code.n, code.k
        await FallingEdge(dut.clk)
        dut.info_bits.value = code.info_bits
        dut.parity_mask.value = (1 << code.parity_bits) - 1
        dut.m.value = m
        dut.metric.value = hm.pack(table, 8)
        dut.delta_t.value = delta_t
        dut.bias.value = bias & 0xFFFF
        dut.limit.value = limit
        dut.step_limit.value = step_limit
        dut.h_rows.value = hm.h_rows(code)

        # last symbol first, parity symbols flagged
        for u in range(n - 1, -1, -1):
            dut.load_valid.value = 1
            dut.load_parity.value = int(u >= k)
            dut.load_hard.value = hm.pack(hard[u * m:(u + 1) * m], 1)
            dut.load_conf.value = hm.pack(conf[u * m:(u + 1) * m], 2)
            await FallingEdge(dut.clk)
        dut.load_valid.value = 0
        dut.start.value = 1
        dut.enable.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0

        granted = 0
        cycles = 0
        dut.run.value = 1
        while True:
            # shortly after the falling edge the request of this cycle has settled
            await Timer(100, unit="ps")
            request = int(dut.ext_req_d.value)
            grant = int(granted < global_limit)
            dut.ext_grant.value = grant
            dut.stop_all.value = int(request and not grant)
            granted += request and grant
            cycles += 1
            await FallingEdge(dut.clk)
            if int(dut.done_q.value):
                break
            assert cycles <= step_limit + 1, "context runs past its step limit"
        dut.run.value = 0
        dut.stop_all.value = 0

        bits = code.bits
        info = code.info_bits
        taken = int(dut.best_taken_q.value)
        state = int(dut.best_state_q.value)
        word = np.zeros(bits, np.uint8)
        for b in range(info):
            word[b] = hard[b] ^ ((taken >> b) & 1)
        for j in range(code.parity_bits):
            word[info + j] = (state >> j) & 1
        return dict(found=bool(int(dut.found_q.value)),
                    best=signed(dut.best_q.value, METRIC_W),
                    passed=bool(int(dut.valid_q.value)), extensions=int(dut.ext_q.value),
                    steps=int(dut.steps_q.value), cycles=cycles, word=word)


def cases(rng):
    """(code, levels index, limit, step, table, delta_t, bias, global) tuples for every limit."""
    out = []
    for nk in ((7, 3), (15, 9), (31, 27)):
        code = hm.header_code(*nk)
        _, levels = hm.noisy_levels(code, 40, 3.0, np.random.default_rng(rng.getrandbits(32)))
        for index, row in enumerate(levels):
            kind = index % 8
            table = (hm.CORRELATION, hm.FANO_2, hm.NONPOSITIVE)[index % 3]
            delta_t = 1 << rng.randrange(7)
            bias = -3 if table != hm.FANO_2 else 16
            probe = hm.HeaderSettings(limits=(1,), table=table, delta_t=delta_t, bias=bias)
            budget = hm.extension_budget(probe, code.info_bits)
            limit, step, glob = min(budget, 256), 760, 4096
            if kind == 1:
                limit = rng.randrange(1, 12)
            elif kind == 2:
                step = rng.randrange(1, 60)
            elif kind == 3:
                glob = rng.randrange(1, 20)
            elif kind == 4:
                bias = -200
            elif kind == 5:
                bias = 20
            out.append((code, row, limit, step, table, delta_t, bias, glob))
    return out


@cocotb.test()
async def context_against_model(dut):
    """Random permuted words of three codes, every stop reason, compared at the end."""
    bench = CtxBench(dut)
    await bench.start()
    rng = random.Random(7)
    reasons = dict(limit=0, steps=0, glob=0, valid=0, exhausted=0)
    for code, levels, limit, step, table, delta_t, bias, glob in cases(rng):
        hard, conf = hm.split_levels(levels)
        perm = code.permutations[rng.randrange(len(code.permutations))]
        hard, conf = hard[perm], conf[perm]
        want = hm.single_search(code, hard, conf, limit, step, table, delta_t, bias, glob)
        got = await bench.search(code, hard, conf, limit, step, table, delta_t, bias, glob)
        label = f"RS({code.n},{code.k}) L={limit} S={step} G={glob} dT={delta_t} B={bias}"
        for key in ("found", "best", "passed", "extensions", "steps", "cycles"):
            assert got[key] == want[key], f"{label}: {key} {got[key]} != {want[key]}"
        if want["found"]:
            assert np.array_equal(got["word"], want["word"]), f"{label}: best path differs"
        if want["passed"]:
            reasons["valid"] += 1
        elif want["steps"] >= step:
            reasons["steps"] += 1
        elif want["extensions"] >= glob:
            reasons["glob"] += 1
        elif want["extensions"] >= limit:
            reasons["limit"] += 1
        else:
            reasons["exhausted"] += 1
    dut._log.info("stop reasons %s", reasons)
    for key in ("limit", "steps", "glob", "valid"):
        assert reasons[key] > 0, f"no search stopped on {key}"
