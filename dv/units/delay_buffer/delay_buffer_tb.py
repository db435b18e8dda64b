"""cocotb tests of crs_delay_buffer against a list of the rows driven."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from common.reset import assert_before_clock
from units import crs_structs as cs

GF_M = int(os.environ["CRS_GF_M"])
BEAT_SYMS = int(os.environ["CRS_BEAT_SYMS"])
LATENCY = int(os.environ["CRS_LATENCY"])
BEHAVIOURAL_RAM = os.environ.get("CRS_MACROS", "0") == "0"
ROWS = 1024


def random_marks(rng, row):
    """Random marks; the buffer does not interpret them, so any combination is legal."""
    busy = rng.random() < 0.8
    return {
        "mark_err": int(rng.random() < 0.1),
        "row": row,
        "valid": int(busy),
        "sop": int(rng.random() < 0.2),
        "rej": int(rng.random() < 0.1),
        "sop_idx": rng.randrange(64),
        "sop_kind": rng.randrange(2),
        "sop_prof": {"tag": rng.randrange(256), "n": rng.randrange(1024), "t": rng.randrange(32)},
        "eop": int(rng.random() < 0.2),
        "eop_idx": rng.randrange(64),
        "eop_kind": rng.randrange(2),
        "eop_overrun": int(rng.random() < 0.1),
        "eop_entry": rng.randrange(256),
        "eop_start_row": rng.randrange(ROWS),
        "eop_prof": {"tag": rng.randrange(256)},
        "abort": int(rng.random() < 0.1),
        "abort_kind": rng.randrange(2),
        "abort_tag": rng.randrange(256),
    }


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.row = 0
        self.driven = []
        self.in_reset = True
        self.checked = 0
        self.stale_free_cycles = 0

    async def start(self):
        await assert_before_clock(self.dut.rst_n)
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.drive_idle()
        self.dut.rst_n.value = 0
        await Timer(5, unit="ns")
        await FallingEdge(self.dut.clk)

    def drive_idle(self):
        self.dut.front_delay_marks_q.value = 0
        self.dut.front_delay_hard_q.value = 0
        self.dut.front_delay_conf_q.value = 0

    def drive_row(self):
        marks = random_marks(self.rng, self.row)
        hard = self.rng.getrandbits(BEAT_SYMS * GF_M)
        conf = self.rng.getrandbits(BEAT_SYMS * 2)
        self.dut.front_delay_marks_q.value = cs.pack(cs.MARKS, marks)
        self.dut.front_delay_hard_q.value = hard
        self.dut.front_delay_conf_q.value = conf
        self.row = (self.row + 1) % ROWS
        return {"marks": marks, "hard": hard, "conf": conf}

    def check_output(self, cycle):
        """Output seen at falling edge `cycle` belongs to the row driven LATENCY falling edges
        earlier, if that row was driven out of reset with no reset since."""
        dut = self.dut
        valid = int(dut.delay_out_valid_q.value)
        source = cycle - LATENCY
        expected = None
        if source >= 0 and self.driven[source] is not None:
            if all(self.driven[c] is not None for c in range(source, cycle)):
                expected = self.driven[source]
        if expected is None:
            assert valid == 0, f"cycle {cycle}: row appears before rows written since reset"
            assert int(dut.delay_out_side_q.value) == 0, f"cycle {cycle}: stale sideband"
            return
        assert valid == 1, f"cycle {cycle}: row driven at {source} is missing"
        row = int(dut.delay_out_row_q.value)
        assert row == expected["marks"]["row"], f"cycle {cycle}: row {row}"
        side = cs.unpack(cs.ROW_SIDE, int(dut.delay_out_side_q.value))
        assert side == cs.row_side(expected["marks"]), f"cycle {cycle}: sideband {side}"
        assert int(dut.delay_out_hard_q.value) == expected["hard"], f"cycle {cycle}: symbols"
        self.checked += 1

    async def run(self, cycles, reset_at=None, reset_len=3):
        """Drive `cycles` rows; `reset_at` gives falling-edge indices where rst_n is pulled low."""
        reset_at = set(reset_at or [])
        reset_left = 0
        for _ in range(cycles):
            cycle = len(self.driven)
            if cycle in reset_at:
                reset_left = reset_len
            if reset_left > 0:
                self.dut.rst_n.value = 0
                reset_left -= 1
                # the front end restarts its row count with the datapath
                self.row = 0
                self.drive_idle()
                self.driven.append(None)
            else:
                self.dut.rst_n.value = 1
                self.driven.append(self.drive_row())
            await FallingEdge(self.dut.clk)
            self.check_output(len(self.driven))


async def fresh(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    # first cycle: rows driven under reset do not exist
    bench.driven.append(None)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    return bench


@cocotb.test()
async def random_rows_exact_latency(dut):
    """Every row leaves exactly LATENCY - 1 edges after it is sampled, with its number,
    sideband and symbols."""
    bench = await fresh(dut, 11)
    await bench.run(2 * ROWS + 3 * LATENCY + 40)
    assert bench.checked > ROWS, "too few rows compared"


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in the middle of traffic leaves no stale row at the output, whether it lands
    while rows are leaving or while the buffer still fills."""
    bench = await fresh(dut, 23)
    first = LATENCY + 300
    second = first + 20 + LATENCY // 2
    await bench.run(second + 2 * LATENCY + 40, reset_at=[first, second], reset_len=4)
    assert bench.checked > LATENCY, "too few rows compared"


@cocotb.test(skip=not BEHAVIOURAL_RAM)
async def confidence_array_contents(dut):
    """Each word of the confidence array holds the even and odd rows of its pair, confidences
    low and sideband above, after one full turn of rows."""
    bench = await fresh(dut, 37)
    await bench.run(ROWS + 8)
    conf_w = 2 * BEAT_SYMS
    row_w = conf_w + 32
    words = {}
    for entry in bench.driven:
        if entry is None:
            continue
        row = entry["marks"]["row"]
        slot = cs.pack(cs.ROW_SIDE, cs.row_side(entry["marks"]))
        words.setdefault(row // 2, [None, None])[row % 2] = (slot << conf_w) | entry["conf"]
    # the last two rows driven may still be in the even-row register or in the write
    last_rows = {bench.row, (bench.row - 1) % ROWS, (bench.row - 2) % ROWS}
    compared = 0
    for word, (even, odd) in words.items():
        if even is None or odd is None or {2 * word, 2 * word + 1} & last_rows:
            continue
        got = int(dut.u_conf_ram.mem[word].value)
        assert got == (odd << row_w) | even, f"confidence word {word}"
        compared += 1
    assert compared > 400
