import os
import random

import cocotb
import galois
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.reset import assert_before_clock

GF_M = int(os.environ["INV_GF_M"])
GF_POLY = int(os.environ["INV_GF_POLY"])
LATENCY = GF_M - 1


@cocotb.test()
async def every_element(dut):
    field = galois.GF(2**GF_M, irreducible_poly=galois.Poly.Int(GF_POLY))
    rng = random.Random(GF_M)
    await assert_before_clock(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_a.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    inputs = list(range(1 << GF_M))
    rng.shuffle(inputs)
    # None marks a cycle without an input
    schedule = []
    for value in inputs:
        schedule.append(value)
        if rng.random() < 0.2:
            schedule.append(None)
    sent = {}
    seen = 0
    for cycle in range(len(schedule) + LATENCY + 4):
        await RisingEdge(dut.clk)
        value = schedule[cycle] if cycle < len(schedule) else None
        dut.in_valid.value = int(value is not None)
        dut.in_a.value = value or 0
        if value is not None:
            sent[cycle + LATENCY] = value
        await ReadOnly()
        valid = int(dut.out_valid_q.value)
        assert valid == int(cycle in sent), f"out_valid_q wrong in cycle {cycle}"
        if valid:
            value = sent[cycle]
            expected = 0 if value == 0 else int(field(value) ** -1)
            assert int(dut.out_inv_q.value) == expected, f"inverse of {value}"
            seen += 1
    assert seen == 1 << GF_M
