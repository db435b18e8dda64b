"""cocotb test of crs_reset_sync against a cycle model of the two outputs."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from common.reset import assert_before_clock

CLK_NS = 10


class SyncModel:
    def __init__(self):
        self.arst_n = 0
        self.stage1 = 0
        self.stage2 = 0
        self.edge = None

    def set_arst(self, value):
        self.arst_n = value
        if not value:
            self.stage1 = 0
            self.stage2 = 0

    def clock(self):
        self.edge = self.stage2
        if self.arst_n:
            self.stage2 = self.stage1
            self.stage1 = 1


@cocotb.test()
async def random_resets(dut):
    """Asynchronous assertion, two-edge release, edge copy one edge behind."""
    rng = random.Random(cocotb.RANDOM_SEED)
    model = SyncModel()
    dut.arst_n.value = 0
    await assert_before_clock(dut.arst_n)
    Clock(dut.clk, CLK_NS, unit="ns").start()
    stats = dict(asserted=0, glitches=0, checked=0)

    async def clock_model():
        while True:
            await RisingEdge(dut.clk)
            model.clock()

    async def check():
        while True:
            await FallingEdge(dut.clk)
            if model.edge is None:
                continue
            assert int(dut.rst_n.value) == model.stage2
            assert int(dut.rst_edge_n.value) == model.edge
            stats["checked"] += 1

    cocotb.start_soon(clock_model())
    cocotb.start_soon(check())

    async def change(value):
        # never at a rising edge and never at the falling edge where outputs are checked
        await RisingEdge(dut.clk)
        await Timer(rng.choice([1, 2, 3, 4, 6, 7, 8, 9]), unit="ns")
        dut.arst_n.value = value
        model.set_arst(value)
        await Timer(500, unit="ps")
        if not value:
            assert int(dut.rst_n.value) == 0, "rst_n did not assert at once"
            stats["asserted"] += 1

    for _ in range(3):
        await RisingEdge(dut.clk)
    for _ in range(60):
        await change(1)
        for _ in range(rng.randint(0, 6)):
            await RisingEdge(dut.clk)
        if rng.random() < 0.3:
            # assertion shorter than a cycle
            await RisingEdge(dut.clk)
            await Timer(2, unit="ns")
            dut.arst_n.value = 0
            model.set_arst(0)
            await Timer(1, unit="ns")
            assert int(dut.rst_n.value) == 0
            dut.arst_n.value = 1
            model.set_arst(1)
            stats["glitches"] += 1
            for _ in range(rng.randint(0, 4)):
                await RisingEdge(dut.clk)
        await change(0)
        for _ in range(rng.randint(0, 5)):
            await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut._log.info(f"stats {stats}")
    assert stats["glitches"] > 5 and stats["checked"] > 300
