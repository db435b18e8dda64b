"""Least-reliable symbol selection: front-end rows in, one list per payload codeword out."""

import json
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.reset import assert_before_clock

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from crs_structs import MARKS, pack  # noqa: E402

CFG = json.loads(os.environ["CRS_LRS_CFG"])
GF_M = CFG["GF_M"]
W = CFG["BEAT_SYMS"]
ETA_MAX = CFG["ETA_MAX"]
N_MAX = CFG["N_MAX"]
SEED = CFG["SEED"]
LATENCY = 6
LRS_FIELDS = [("offset", 10), ("hard", 10), ("second", 10), ("conf", 2)]
LRS_W = 32


class Rows:
    """Front-end rows, one a cycle, with the framing marks of the interface specification."""

    def __init__(self, rng):
        self.rng = rng
        self.rows = []
        self.entry = 0
        self.open = None
        self.lane = W
        self.expected = []
        self.aborted = 0

    def _row(self, valid=True):
        row = dict(marks=dict(row=len(self.rows) % 1024, valid=int(valid)),
                   hard=[self.rng.randrange(1 << GF_M) for _ in range(W)],
                   second=[self.rng.randrange(1 << GF_M) for _ in range(W)],
                   conf=[self.rng.randrange(4) for _ in range(W)],
                   ers=[int(self.rng.random() < 0.1) for _ in range(W)])
        self.rows.append(row)
        return row

    def idle(self, count):
        for _ in range(count):
            self._row(valid=False)
        self.lane = W

    def _next_row(self):
        if self.lane >= W:
            self._row()
            self.lane = 0
        return self.rows[-1]

    def codeword(self, n, split, confs, idles=0, stop=None, abort_idle=False, kind=0, depth=1,
                 marks=None):
        """One codeword, or a block of depth codewords of n symbols each with confs and mark
        bits in line order; stop cuts it after that many line symbols. Lanes outside every
        codeword keep random mark bits, which the unit must ignore."""
        if marks is None:
            marks = [0] * (depth * n)
        if not split or self.lane >= W:
            self.lane = W
            self._next_row()
            self.lane = self.rng.randrange(W)
        row = self.rows[-1]
        ilv = {1: 0, 2: 1, 4: 2}[depth]
        row["marks"].update(sop=1, sop_idx=self.lane, sop_kind=kind, sop_prof=dict(ilv=ilv))
        start = len(self.rows) - 1
        boundaries = list(range(1, depth * n // W))
        idle_at = sorted(self.rng.sample(boundaries, min(idles, len(boundaries))))
        symbols = [[] for _ in range(depth)]
        count = depth * n if stop is None else stop
        for line in range(count):
            if self.lane >= W:
                while idle_at and idle_at[0] * W <= line:
                    idle_at.pop(0)
                    self.idle(1)
                self._next_row()
            row = self.rows[-1]
            lane = self.lane
            row["conf"][lane] = confs[line]
            row["ers"][lane] = marks[line]
            symbols[line % depth].append(
                (confs[line], line // depth, row["hard"][lane], row["second"][lane], marks[line]))
            self.lane += 1
        if stop is None:
            marks = row["marks"]
            marks.update(eop=1, eop_idx=self.lane - 1, eop_kind=kind, eop_entry=self.entry,
                         eop_start_row=start % 1024, eop_prof=dict(ilv=ilv))
            if kind == 0:
                for slot in range(depth):
                    self.expected.append((len(self.rows) - 1 + slot, (self.entry + slot) % 256,
                                          select(symbols[slot], False),
                                          select(symbols[slot], True)))
            self.entry = (self.entry + depth) % 256
            return
        self.aborted += 1
        if abort_idle:
            for _ in range(9):
                self._row(valid=False)
            self.rows[-1]["marks"].update(abort=1, abort_kind=kind)
            self.lane = W

    def strobe_abort(self, kind):
        """Marks the start that follows as aborting the open codeword."""
        row = self.rows[-1]
        row["marks"].update(abort=1, abort_kind=kind)


def select(symbols, clean):
    """The ETA_MAX least reliable symbols, lowest confidence first and earlier offset first
    among equals, of all symbols or of the unmarked ones; a short list ends in zero entries."""
    chosen = sorted((c, o, h, s) for c, o, h, s, marked in symbols if not (clean and marked))
    chosen = chosen[:ETA_MAX]
    return chosen + [(0, 0, 0, 0)] * (ETA_MAX - len(chosen))


def random_marks(rng, count, style, confs):
    """Mark bits in line order: line bursts, marks on the least reliable symbols, or nearly
    every symbol marked."""
    marks = [0] * count
    if style == "bursts":
        for _ in range(rng.randint(1, 4)):
            start = rng.randrange(count)
            for line in range(start, min(count, start + rng.randint(1, 3 * W))):
                marks[line] = 1
    elif style == "low":
        for line in range(count):
            if confs[line] <= 1 and rng.random() < 0.6:
                marks[line] = 1
    elif style == "most":
        marks = [int(rng.random() < 0.995) for _ in range(count)]
    return marks


def random_confs(rng, n, style):
    if style == "flat":
        level = rng.randrange(4)
        return [level] * n
    if style == "few_low":
        confs = [rng.choice([2, 3]) for _ in range(n)]
        for _ in range(rng.randint(0, 8)):
            confs[rng.randrange(n)] = rng.choice([0, 1])
        return confs
    if style == "two_levels":
        low, high = sorted(rng.sample(range(4), 2))
        return [low if rng.random() < 0.01 else high for _ in range(n)]
    return [rng.randrange(4) for _ in range(n)]


def unpack_list(word):
    result = []
    for slot in range(ETA_MAX):
        item = (word >> (slot * LRS_W)) & ((1 << LRS_W) - 1)
        fields = {}
        shift = LRS_W
        for name, width in LRS_FIELDS:
            shift -= width
            fields[name] = (item >> shift) & ((1 << width) - 1)
        result.append((fields["conf"], fields["offset"], fields["hard"], fields["second"]))
    return result


async def run_rows(dut, rows, tail=20):
    await assert_before_clock(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.front_lrs_marks_q.value = 0
    dut.front_lrs_hard_q.value = 0
    dut.front_lrs_second_q.value = 0
    dut.front_lrs_conf_q.value = 0
    dut.front_lrs_ers_q.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    seen = []
    for cycle in range(len(rows.rows) + tail):
        await RisingEdge(dut.clk)
        if cycle < len(rows.rows):
            row = rows.rows[cycle]
            dut.front_lrs_marks_q.value = pack(MARKS, row["marks"])
            dut.front_lrs_hard_q.value = sum(v << (GF_M * i) for i, v in enumerate(row["hard"]))
            dut.front_lrs_second_q.value = sum(v << (GF_M * i) for i, v in enumerate(row["second"]))
            dut.front_lrs_conf_q.value = sum(v << (2 * i) for i, v in enumerate(row["conf"]))
            dut.front_lrs_ers_q.value = sum(v << i for i, v in enumerate(row["ers"]))
        else:
            dut.front_lrs_marks_q.value = pack(MARKS, dict(row=cycle % 1024))
            dut.front_lrs_ers_q.value = 0
        await ReadOnly()
        if dut.lrs_chase_valid_q.value == 1:
            seen.append((cycle, dut.lrs_chase_entry_q.value.to_unsigned(),
                         unpack_list(dut.lrs_chase_list_q.value.to_unsigned()),
                         unpack_list(dut.lrs_chase_clean_q.value.to_unsigned())))
    return seen


def check(dut, rows, seen):
    assert len(seen) == len(rows.expected), \
        f"{len(seen)} lists for {len(rows.expected)} payload codewords"
    for (cycle, entry, got, got_clean), (end, want_entry, want, want_clean) in zip(
            seen, rows.expected):
        assert cycle == end + LATENCY, f"list at cycle {cycle}, expected at {end + LATENCY}"
        assert entry == want_entry, f"entry {entry}, expected {want_entry}"
        assert got == want, f"entry {entry}: got {got}, expected {want}"
        assert got_clean == want_clean, \
            f"entry {entry}: unmarked list {got_clean}, expected {want_clean}"
    dut._log.info("%d lists checked, %d aborted codewords", len(seen), rows.aborted)


def n_range(rng):
    return rng.randint(11 * W, N_MAX)


@cocotb.test()
async def random_traffic(dut):
    """Split and fresh rows, idle rows, aborts by strobe and by idle cycles, tied confidences."""
    rng = random.Random(SEED)
    rows = Rows(rng)
    rows.idle(2)
    styles = ["flat", "few_low", "two_levels", "random"]
    for index in range(40):
        n = n_range(rng)
        confs = random_confs(rng, n, rng.choice(styles))
        split = rng.random() < 0.6
        roll = rng.random()
        if roll < 0.1:
            rows.codeword(n, split, confs, stop=rng.randrange(1, n), abort_idle=True)
        elif roll < 0.2:
            rows.codeword(n, split, confs, stop=rng.randrange(W, n))
            rows.lane = W if rng.random() < 0.5 else rows.lane
            nxt = n_range(rng)
            if rows.lane >= W:
                rows._row()
                rows.lane = rng.randrange(W)
            rows.strobe_abort(0)
            rows.codeword(nxt, True, random_confs(rng, nxt, "random"))
        elif roll < 0.25:
            # a header codeword passes by untouched
            rows.codeword(n, split, confs, kind=1)
        else:
            rows.codeword(n, split, confs, idles=rng.randint(0, 8))
        if rng.random() < 0.2:
            rows.idle(rng.randint(1, 5))
    seen = await run_rows(dut, rows)
    check(dut, rows, seen)


@cocotb.test()
async def back_to_back(dut):
    """Shortest codewords on split rows with their least-reliable symbols on row edges."""
    rng = random.Random(SEED + 7)
    rows = Rows(rng)
    rows.idle(1)
    for _ in range(30):
        n = 11 * W + rng.choice([0, 1, 5])
        confs = [3] * n
        for offset in rng.sample([0, 1, W - 1, W, n - 2, n - 1, n // 2], 4):
            confs[offset] = rng.choice([0, 1, 2])
        rows.codeword(n, True, confs)
    seen = await run_rows(dut, rows)
    check(dut, rows, seen)


@cocotb.test()
async def interleaved(dut):
    """Blocks of I = 2 and 4 at every start phase, split rows, idles, aborts and ties, between single codewords."""
    rng = random.Random(SEED + 13)
    rows = Rows(rng)
    rows.idle(2)
    styles = ["flat", "few_low", "two_levels", "random"]
    for index in range(36):
        depth = rng.choice([1, 2, 4, 4])
        n = rng.randint(11 * W, min(N_MAX, 64 * W // depth))
        confs = random_confs(rng, depth * n, rng.choice(styles))
        split = rng.random() < 0.7
        roll = rng.random()
        if roll < 0.1:
            rows.codeword(n, split, confs, stop=rng.randrange(1, depth * n), abort_idle=True,
                          depth=depth)
        elif roll < 0.15:
            rows.codeword(n, split, confs, kind=1)
        else:
            rows.codeword(n, split, confs, idles=rng.randint(0, 8), depth=depth)
        if rng.random() < 0.2:
            rows.idle(rng.randint(1, 5))
    seen = await run_rows(dut, rows)
    check(dut, rows, seen)


@cocotb.test()
async def erasure_marks(dut):
    """Marked symbols at I = 1, 2 and 4: line bursts, marks on the least reliable symbols and
    codewords marked almost whole, between unmarked ones."""
    rng = random.Random(SEED + 19)
    rows = Rows(rng)
    rows.idle(2)
    styles = ["flat", "few_low", "two_levels", "random"]
    mark_styles = ["none", "bursts", "bursts", "low", "low", "most"]
    for depth in [1, 2, 4] * 12:
        n = rng.randint(11 * W, min(N_MAX, 64 * W // depth))
        confs = random_confs(rng, depth * n, rng.choice(styles))
        marks = random_marks(rng, depth * n, rng.choice(mark_styles), confs)
        roll = rng.random()
        if roll < 0.08:
            rows.codeword(n, rng.random() < 0.7, confs, stop=rng.randrange(1, depth * n),
                          abort_idle=True, depth=depth, marks=marks)
        else:
            rows.codeword(n, rng.random() < 0.7, confs, idles=rng.randint(0, 4), depth=depth,
                          marks=marks)
        if rng.random() < 0.2:
            rows.idle(rng.randint(1, 5))
    seen = await run_rows(dut, rows)
    check(dut, rows, seen)
    short = sum(1 for *_, clean in rows.expected if clean[-1] == (0, 0, 0, 0))
    differ = sum(1 for *_, full, clean in rows.expected if full != clean)
    dut._log.info("%d unmarked lists differ from the full list, %d are short", differ, short)
    assert differ > len(rows.expected) // 5 and short > 0
