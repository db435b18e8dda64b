import json
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.reset import assert_before_clock
from units.crs_structs import MARKS, pack, unpack

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from crs_model.erasure import BurstTracker, codeword_marks, runs  # noqa: E402

CFG = json.loads(os.environ["CRS_RX_RUNS_CFG"])
W = CFG["BEAT_SYMS"]
N_MAX = CFG["N_MAX"]
SEED = CFG["SEED"]

ERS_RUNS = 4
T_MAX = 16
RHO_SAT = 2 * T_MAX + 1
ILV_MAX = 4
QIDX = 256
CW_GAP_MAX = 8
# cycles from a beat at the input to the results of the block it closes
LATENCY = 7

RUN = [("start", 10), ("len", 6)]
ERS = [("rho", 6), ("runs", (RUN, ERS_RUNS))]
COUNT = [("entry", 8), ("run_cnt", 3), ("ers", ERS)]
COUNT_W = 8 + 3 + 6 + ERS_RUNS * 16


# corner cases among the checked codewords
CORNERS = {"five runs": 0, "more than five runs": 0, "rho 2t": 0, "rho above 2t": 0, "run at 0": 0,
           "run to n-1": 0}


def count_corners(marks, spans):
    rho = sum(marks)
    CORNERS["five runs"] += len(spans) == ERS_RUNS + 1
    CORNERS["more than five runs"] += len(spans) > ERS_RUNS + 1
    CORNERS["rho 2t"] += rho == 2 * T_MAX
    CORNERS["rho above 2t"] += rho > 2 * T_MAX
    CORNERS["run at 0"] += bool(marks[0])
    CORNERS["run to n-1"] += bool(marks[-1])


def expected_sets(line_marks, depth, entry):
    """Results of a block from the model, codeword 0 first."""
    sets = []
    for slot, marks in enumerate(codeword_marks(line_marks, depth)):
        spans = runs(marks)
        count_corners(marks, spans)
        sets.append({
            "entry": (entry + slot) % QIDX,
            "run_cnt": min(len(spans), ERS_RUNS + 1),
            "ers": {"rho": min(sum(marks), RHO_SAT),
                    "runs": [{"start": start, "len": min(length, RHO_SAT)}
                             for start, length in spans[:ERS_RUNS]]},
        })
    return sets + [{}] * (ILV_MAX - depth)


def profile(rng, ilv=0, n=0):
    return {"ilv": ilv, "tag": rng.randrange(256), "hbank": rng.randrange(3), "soft_en": rng.randrange(2),
            "eta": rng.randrange(6), "t": rng.randrange(1, 17), "k": rng.randrange(1024), "n": n}


class Block:
    """An open codeword or block and the plan of its forced marks."""

    def __init__(self, rng, kind, depth, n, mode):
        self.kind = kind
        self.depth = depth
        self.n = n
        self.span = depth * n
        self.seen = 0
        self.gap = 0
        self.line = []
        self.mode = mode
        self.forced = set()
        if kind == 0:
            self.plan(rng)

    def lines(self, symbols):
        """Line indices of every codeword symbol in the list."""
        return {self.depth * j + c for c in range(self.depth) for j in symbols}

    def plan(self, rng):
        n, depth = self.n, self.depth
        if self.mode == "full":
            # exactly 2·T_MAX in one run of every codeword, at the first, last or any symbol
            first = rng.choice([0, n - 2 * T_MAX, rng.randrange(n - 2 * T_MAX)])
            self.forced = self.lines(range(first, first + 2 * T_MAX))
        elif self.mode == "over":
            first = rng.randrange(n - RHO_SAT)
            self.forced = self.lines(range(first, first + RHO_SAT + rng.randrange(3)))
        elif self.mode in ("four", "five", "six"):
            count = {"four": 4, "five": 5, "six": 6}[self.mode]
            # the short codewords of a narrow beat still take every run
            edges = sorted(rng.sample(range(1, max(n // 4, 2 * count + 1)), 2 * count))
            if rng.random() < 0.5:
                edges[0] = 0
            symbols = [j for k in range(count) for j in range(edges[2 * k], edges[2 * k + 1])]
            if rng.random() < 0.5:
                symbols += list(range(n - rng.randint(1, 4), n))
            self.forced = self.lines(symbols)
        elif self.mode == "edges":
            self.forced = self.lines(list(range(rng.randint(1, 5))) + list(range(n - rng.randint(1, 5), n)))
        elif self.mode == "dense":
            low = rng.randrange(self.span)
            high = min(self.span, low + rng.randint(1, 8 * W))
            self.forced = {q for q in range(low, high) if rng.random() < 0.4}
        elif self.mode == "long":
            low = rng.randrange(self.span)
            self.forced = set(range(low, min(self.span, low + rng.randint(depth, 6 * W))))
        elif self.mode == "burst":
            # a line burst of up to I·2t symbols, one run in each codeword
            low = rng.randrange(self.span - depth * 2 * T_MAX)
            self.forced = set(range(low, low + rng.randint(1, depth * 2 * T_MAX)))

    def background(self):
        return self.mode in ("background", "edges", "dense", "long")


class Stream:
    """Beats as the front end gives them, with mark bits and the model's results of every block."""

    def __init__(self, rng, idle=0.0, aborts=False, headers=False, resets=()):
        self.rng = rng
        self.idle = idle
        self.aborts = aborts
        self.headers = headers
        self.resets = resets
        self.tracker = BurstTracker(W)
        self.open = None
        self.entry = rng.randrange(QIDX)
        self.cycles = []
        self.modes = {}

    def background_bits(self):
        rng = self.rng
        marks = {}
        if rng.random() < (0.03 if self.tracker.open else 0.08):
            marks.update(burst_start=1, burst_start_idx=rng.randrange(W))
        if rng.random() < (0.35 if self.tracker.open else 0.05):
            marks.update(burst_end=1, burst_end_idx=rng.randrange(W))
        bits, _ = self.tracker.beat(**marks)
        if rng.random() < 0.1:
            bits = [bit | (rng.random() < 0.1) for bit in bits]
        return bits

    def new_block(self, lane):
        rng = self.rng
        depth = rng.choice([1, 2, 4])
        n_top = min(N_MAX, 64 * W // depth)
        n = rng.choice([11 * W, n_top, rng.randint(11 * W, n_top)])
        mode = rng.choice(["background"] * 4 + ["full", "over", "four", "five", "six", "edges", "dense",
                                                "long", "burst"])
        self.modes[mode] = self.modes.get(mode, 0) + 1
        block = Block(rng, 0, depth, n, mode)
        block.start_lane = lane
        return block

    def header(self):
        return Block(self.rng, 1, 1, self.rng.randint(1, 3 * W), "header")

    def beat(self):
        """One accepted beat."""
        rng = self.rng
        bits = self.background_bits()
        marks = {"valid": 1, "row": rng.randrange(1024)}
        lane = 0
        results = None
        strobe = None

        # a strobe somewhere in the beat, which may cut the open codeword short
        if self.open is None or (self.aborts and rng.random() < 0.03):
            choice = rng.random()
            if self.headers and choice < 0.08:
                strobe = ("header", 0)
            elif self.aborts and choice < 0.12:
                strobe = ("rej", rng.randrange(W))
            elif self.open is not None or choice < 0.7:
                strobe = ("payload", rng.randrange(W))

        if self.open is not None:
            block = self.open
            left = block.span - block.seen
            cut = strobe[1] if strobe else W
            take = min(left, cut, W)
            use_background = block.kind == 1 or block.background()
            for index in range(take):
                q = block.seen + index
                bit = (bits[index] if use_background else 0) | (q in block.forced)
                bits[index] = int(bit)
                block.line.append(int(bit))
            block.seen += take
            if block.seen == block.span:
                marks.update(eop=1, eop_idx=take - 1, eop_kind=block.kind,
                             eop_prof=profile(rng, 0 if block.kind else {1: 0, 2: 1, 4: 2}[block.depth], block.n),
                             eop_entry=self.entry)
                if block.kind == 0:
                    results = expected_sets(block.line, block.depth, self.entry)
                self.entry = (self.entry + block.depth) % QIDX
                self.open = None
                if strobe and strobe[1] <= take - 1:
                    strobe = None
                # a following strobe in the same beat, the beat being split
                if strobe is None and take < W and rng.random() < 0.6:
                    strobe = ("payload", rng.randint(take, W - 1))
            elif strobe:
                marks.update(abort=1, abort_kind=block.kind, abort_tag=rng.randrange(256))
                self.open = None
            lane = take

        if strobe:
            what, index = strobe
            index = max(index, lane) if what != "header" else 0
            if what == "header" and lane > 0:
                strobe = None
            elif what == "rej":
                marks.update(rej=1, sop_idx=index, sop_kind=rng.randrange(2), sop_prof=profile(rng))
            elif what == "header":
                self.open = self.header()
                marks.update(sop=1, sop_idx=0, sop_kind=1, sop_prof=profile(rng))
            else:
                block = self.new_block(index)
                self.open = block
                marks.update(sop=1, sop_idx=index, sop_kind=0,
                             sop_prof=profile(rng, {1: 0, 2: 1, 4: 2}[block.depth], block.n))
            if strobe and what != "rej":
                block = self.open
                take = min(block.span, W - index)
                for lane_index in range(index, index + take):
                    q = lane_index - index
                    bit = (bits[lane_index] if block.kind == 1 or block.background() else 0) | (q in block.forced)
                    bits[lane_index] = int(bit)
                    block.line.append(int(bit))
                block.seen = take
                if block.seen == block.span:
                    # a header inside one beat
                    marks.update(eop=1, eop_idx=index + take - 1, eop_kind=1, eop_prof=profile(rng),
                                 eop_entry=self.entry)
                    self.entry = (self.entry + 1) % QIDX
                    self.open = None
        return marks, bits, results

    def idle_cycle(self):
        """A cycle without a transfer, which aborts an open codeword on its ninth."""
        marks = {"valid": 0, "row": self.rng.randrange(1024)}
        if self.open is not None:
            self.open.gap += 1
            if self.open.gap > CW_GAP_MAX:
                marks.update(abort=1, abort_kind=self.open.kind, abort_tag=self.rng.randrange(256))
                self.open = None
        return marks, [self.rng.randrange(2) for _ in range(W)], None

    def build(self, cycles):
        rng = self.rng
        in_reset = set()
        for first, length in self.resets:
            in_reset.update(range(first, first + length))
        for cycle in range(cycles):
            if cycle in in_reset:
                self.open = None
                self.tracker.reset()
                self.cycles.append(None)
                continue
            burst_idle = self.open is not None and self.aborts and rng.random() < 0.004
            if burst_idle:
                for _ in range(CW_GAP_MAX + 1):
                    self.cycles.append(self.idle_cycle())
            elif rng.random() < self.idle:
                self.cycles.append(self.idle_cycle())
            else:
                self.cycles.append(self.beat())
        return self.cycles


async def run_stream(dut, stream, cycles):
    """Drive the stream, check every block's results against the model at a fixed latency."""
    await assert_before_clock(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.in_marks.value = 0
    dut.in_ers.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    for name in CORNERS:
        CORNERS[name] = 0
    plan = stream.build(cycles)
    expected = {}
    failures = []
    checked = 0
    lost = 0
    depths = {}
    for cycle in range(len(plan) + LATENCY + 2):
        await FallingEdge(dut.clk)
        entry = plan[cycle] if cycle < len(plan) else ({"valid": 0}, [0] * W, None)
        if entry is None:
            dut.rst_n.value = 0
            lost += len(expected)
            expected.clear()
        else:
            dut.rst_n.value = 1
            if int(dut.out_valid_q.value):
                want = expected.pop(cycle, None)
                if want is None:
                    failures.append(f"cycle {cycle}: results without a block ending {LATENCY} cycles before")
                else:
                    got = unpack((COUNT, ILV_MAX), int(dut.out_cw_q.value))
                    want_sets = unpack((COUNT, ILV_MAX), pack((COUNT, ILV_MAX), want))
                    depth = sum(1 for item in want if item)
                    if got != want_sets or int(dut.out_ilv_q.value) != {1: 0, 2: 1, 4: 2}[depth]:
                        failures.append(f"cycle {cycle}: I={depth} got {got}, expected {want_sets}")
                    checked += 1
                    depths[depth] = depths.get(depth, 0) + 1
            elif cycle in expected:
                failures.append(f"cycle {cycle}: no results for the block ending {LATENCY} cycles before")
                expected.pop(cycle)
            marks, bits, results = entry
            dut.in_marks.value = pack(MARKS, marks)
            dut.in_ers.value = sum(bit << lane for lane, bit in enumerate(bits))
            if results is not None:
                expected[cycle + LATENCY] = results
    for line in failures[:6]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} failing results"
    assert not expected, f"{len(expected)} results missing"
    dut._log.info(f"codewords by corner case {CORNERS}")
    dut._log.info(f"{checked} blocks checked (by depth {dict(sorted(depths.items()))}), {lost} lost to resets, "
                  f"block plans {dict(sorted(stream.modes.items()))}")
    return checked


@cocotb.test()
async def back_to_back(dut):
    """Blocks back to back at every depth and start index, split beats, no idle cycle."""
    rng = random.Random(SEED)
    checked = await run_stream(dut, Stream(rng), 4000)
    assert checked > 60
    assert all(CORNERS.values()), f"corner case missing: {CORNERS}"


@cocotb.test()
async def gaps_and_aborts(dut):
    """Idle cycles inside blocks, gap and strobe aborts, rejected strobes and headers."""
    rng = random.Random(SEED + 1)
    checked = await run_stream(dut, Stream(rng, idle=0.05, aborts=True, headers=True), 5000)
    assert checked > 40
    assert all(CORNERS.values()), f"corner case missing: {CORNERS}"


@cocotb.test()
async def resets_in_traffic(dut):
    """Traffic with reset asserted at random points, results in flight lost."""
    rng = random.Random(SEED + 2)
    resets = sorted((rng.randrange(50, 3000), rng.randint(1, 3)) for _ in range(6))
    checked = await run_stream(dut, Stream(rng, idle=0.05, aborts=True, headers=True, resets=resets), 3200)
    assert checked > 20
