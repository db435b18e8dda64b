import json
import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from common.reset import assert_before_clock  # noqa: E402
from crs_model import Build  # noqa: E402
from crs_model.erasure import RX_IN_MARK_FIELDS, BurstTracker, pack_marks  # noqa: E402
from crs_model.pcs import MarkedPcsStream  # noqa: E402

CFG = json.loads(os.environ["CRS_RX_MARKS_CFG"])
W = CFG["BEAT_SYMS"]
SEED = CFG["SEED"]
BUILD = Build(CFG["GF_M"], W, CFG["N_MAX"], CFG["ETA_MAX"], CFG["GF_POLY"], CFG["FCR"])

# in_marks holds the mark fields of s_axis_rx_tuser from the lowest one up
MARKS_LSB = min(low for _, low, _ in RX_IN_MARK_FIELDS)
MARKS_W = sum(width for _, _, width in RX_IN_MARK_FIELDS)
IDX_TOP = (1 << dict((name, width) for name, _, width in RX_IN_MARK_FIELDS)["burst_start_idx"]) - 1
FIELDS = ("burst_start", "burst_start_idx", "burst_end", "burst_end_idx")

# mark kinds a beat can be given, by the burst state before it
OPEN_KINDS = ["none", "end", "end_start", "stray_start", "open_order", "start_index", "end_index",
              "random"]
CLOSED_KINDS = ["none", "start", "start_end", "stray_end", "closed_order", "start_index",
                "end_index", "random"]


def marks_word(fields):
    return pack_marks(**fields) >> MARKS_LSB


def pick_marks(rng, kind):
    """Start and end indices (None for no mark) of one mark kind."""
    top = W - 1
    start = end = None
    if kind == "start":
        start = rng.randint(0, top)
    elif kind == "end":
        end = rng.randint(0, top)
    elif kind == "start_end":
        start = rng.randint(0, top)
        end = rng.randint(start, top)
    elif kind == "end_start" and top > 0:
        end = rng.randint(0, top - 1)
        start = rng.randint(end + 1, top)
    elif kind == "stray_start":
        start = rng.randint(0, top)
    elif kind == "stray_end":
        end = rng.randint(0, top)
    elif kind == "open_order":
        end = rng.randint(0, top)
        start = rng.randint(0, end)
    elif kind == "closed_order" and top > 0:
        start = rng.randint(1, top)
        end = rng.randint(0, start - 1)
    elif kind in ("start_index", "end_index"):
        wide = rng.randint(W, IDX_TOP)
        other = rng.choice([None, rng.randint(0, top), rng.randint(0, IDX_TOP)])
        start, end = (wide, other) if kind == "start_index" else (other, wide)
    elif kind == "random":
        start = rng.choice([None, rng.randint(0, IDX_TOP), rng.randint(0, top)])
        end = rng.choice([None, rng.randint(0, IDX_TOP), rng.randint(0, top)])
    return start, end


class Segment:
    """Beats and idle cycles between two resets, placed on a MarkedPcsStream."""

    def __init__(self, rng, beats, idle_chance=0.0, quiet_beats=0, end_open=None,
                 first_end=False, kinds=None):
        self.stream = MarkedPcsStream(BUILD, np.random.default_rng(rng.getrandbits(32)))
        self.beats = beats
        self.stream.add(np.zeros(beats * W, dtype=np.int64), strobe=False)
        planner = BurstTracker(W)
        quiet = 0
        for beat in range(beats):
            if beat == 0 and first_end:
                start, end = None, rng.randint(0, W - 1)
            elif beat == beats - 1 and end_open is not None:
                start = end = None
                if planner.open and not end_open:
                    end = rng.randint(0, W - 1)
                elif end_open and not planner.open:
                    start = rng.randint(0, W - 1)
            elif quiet:
                quiet -= 1
                start = end = None
            else:
                choices = kinds or (OPEN_KINDS if planner.open else CLOSED_KINDS)
                kind = rng.choice(choices)
                start, end = pick_marks(rng, kind)
            if start is not None:
                self.stream.start_mark(beat=beat, index=start)
            if end is not None:
                self.stream.end_mark(beat=beat, index=end)
            was_open = planner.open
            planner.beat(**self.fields(start, end))
            # bursts held over many beats
            if planner.open and not was_open and quiet_beats and rng.random() < 0.4:
                quiet = rng.randint(1, quiet_beats)
            if rng.random() < idle_chance:
                self.stream.idle(rng.choice([1, 1, 2, 3, 7, 20]), after_beat=beat)

    @staticmethod
    def fields(start, end):
        return dict(burst_start=int(start is not None), burst_start_idx=start or 0,
                    burst_end=int(end is not None), burst_end_idx=end or 0)

    def cycles(self):
        """One entry a cycle, None when idle, with the model's mark bits, marker error and the
        burst state after the beat."""
        schedule = self.stream.cycles()
        tracker = BurstTracker(W)
        for entry in schedule:
            if entry is None:
                continue
            fields = {name: entry[name] for name in FIELDS}
            bits, error = tracker.beat(**fields)
            assert (bits, error) == (entry["marked"], entry["mark_err"])
            entry["open"] = tracker.open
        return schedule


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.failures = []
        self.beats = 0
        self.errors = 0
        self.open_resets = 0
        self.open_idles = 0
        self.expect = None

    async def start(self):
        dut = self.dut
        await assert_before_clock(dut.rst_n)
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.drive_idle()
        for _ in range(3):
            await FallingEdge(dut.clk)
        self.expect = dict(valid=0, open=0, err=0, bits=[0] * W)

    def drive_idle(self, accept=0):
        self.dut.in_accept.value = accept
        self.dut.in_marks.value = self.rng.getrandbits(MARKS_W)

    def check(self, label):
        """Compare the outputs after the last edge with the expected ones, the bits on beats and
        after a reset only."""
        dut = self.dut
        seen = dict(valid=int(dut.out_valid_q.value), open=int(dut.out_open_q.value),
                    err=int(dut.out_err_q.value))
        word = int(dut.out_bits_q.value)
        bits = [word >> lane & 1 for lane in range(W)]
        expect = self.expect
        wrong = [name for name in ("valid", "open", "err") if seen[name] != expect[name]]
        if expect["bits"] is not None and bits != expect["bits"]:
            wrong.append("bits")
        if wrong:
            self.failures.append(f"{label}: {', '.join(wrong)} seen {seen} bits {bits}, "
                                 f"expected {expect}")

    async def reset(self, cycles):
        """rst_n over a number of cycles with random inputs, released with the next drive."""
        dut = self.dut
        if self.expect["open"]:
            self.open_resets += 1
        for cycle in range(cycles):
            await FallingEdge(dut.clk)
            self.check(f"reset cycle {cycle}")
            dut.rst_n.value = 0
            self.drive_idle(accept=self.rng.getrandbits(1))
            self.expect = dict(valid=0, open=0, err=0, bits=[0] * W)

    async def play(self, segment, name):
        dut = self.dut
        for number, entry in enumerate(segment.cycles()):
            await FallingEdge(dut.clk)
            self.check(f"{name} cycle {number}")
            dut.rst_n.value = 1
            if entry is None:
                if self.expect["open"]:
                    self.open_idles += 1
                self.drive_idle()
                self.expect = dict(self.expect, valid=0, err=0, bits=None)
                continue
            fields = {key: entry[key] for key in FIELDS}
            dut.in_accept.value = 1
            dut.in_marks.value = marks_word(fields)
            self.expect = dict(valid=1, open=int(entry["open"]), err=int(entry["mark_err"]),
                               bits=list(entry["marked"]))
            self.beats += 1
            self.errors += int(entry["mark_err"])

    async def finish(self):
        await FallingEdge(self.dut.clk)
        self.check("last beat")
        self.drive_idle()
        self.expect = dict(self.expect, valid=0, err=0, bits=None)
        await FallingEdge(self.dut.clk)
        self.check("after the last beat")
        for line in self.failures[:8]:
            self.dut._log.error(line)
        assert not self.failures, f"{len(self.failures)} mismatches"
        self.dut._log.info(f"{self.beats} beats checked, {self.errors} marker errors, "
                           f"{self.open_resets} resets and {self.open_idles} idle cycles with a "
                           "burst open")


async def run_segments(dut, rng, segments):
    """Play the segments with a reset of one to three cycles between them, each released with
    the segment's first beat."""
    bench = Bench(dut, rng)
    await bench.start()
    for number, segment in enumerate(segments):
        if number:
            await bench.reset(rng.randint(1, 3))
        await bench.play(segment, f"segment {number}")
    await bench.finish()
    return bench


@cocotb.test()
async def random_marks(dut):
    """Random marks of every kind, idle cycles and resets with bursts open or closed."""
    rng = random.Random(SEED)
    segments = [Segment(rng, rng.randint(100, 400), idle_chance=0.2, quiet_beats=40,
                        end_open=rng.random() < 0.7, first_end=rng.random() < 0.5)
                for _ in range(10)]
    bench = await run_segments(dut, rng, segments)
    assert bench.open_resets >= 3 and bench.open_idles > 0


@cocotb.test()
async def back_to_back(dut):
    """Beats in every cycle, with dense marks and resets in mid-burst."""
    rng = random.Random(SEED + 1)
    segments = [Segment(rng, rng.randint(200, 600), end_open=True, first_end=number % 2 == 1)
                for number in range(4)]
    bench = await run_segments(dut, rng, segments)
    assert bench.open_resets == 3


@cocotb.test()
async def accepted_orders(dut):
    """Both accepted same-beat orders and both rejected ones, beat after beat."""
    rng = random.Random(SEED + 2)
    kinds = ["start_end", "end_start", "open_order", "closed_order", "start", "end"]
    segments = [Segment(rng, 300, idle_chance=0.1, kinds=kinds, end_open=True) for _ in range(2)]
    await run_segments(dut, rng, segments)


def directed_segments(rng):
    """The cases of the interface specification, at the indices that the beat width allows."""
    top = W - 1
    low = min(2, top)
    high = min(4, top)
    segments = []

    def segment(marks, idles=(), beats=None):
        count = beats or max([beat for beat, _, _ in marks] + [beat for beat, _ in idles]) + 1
        seg = Segment(rng, count, kinds=["none"])
        for beat, which, index in marks:
            getattr(seg.stream, f"{which}_mark")(beat=beat, index=index)
        for beat, cycles in idles:
            seg.stream.idle(cycles, after_beat=beat)
        return seg

    # open, end at 4 and start at 2, then none open with start at 10 and end at 3
    segments.append(segment([(0, "start", 0), (1, "end", high), (1, "start", low),
                             (2, "start", min(10, top)), (2, "end", min(3, top - 1)),
                             (3, "end", 0)]))
    # every row of the table of taken marks
    segments.append(segment([(1, "start", top), (2, "end", 0), (3, "start", 0), (3, "end", top),
                             (4, "start", low), (4, "end", low), (5, "start", 0), (7, "end", top),
                             (8, "start", 0), (9, "end", low), (9, "start", low + 1),
                             (10, "end", top)], beats=12))
    # indices at and above the beat width, alone and beside a taken mark
    segments.append(segment([(0, "start", W), (1, "end", IDX_TOP), (2, "start", 0),
                             (2, "end", W), (3, "start", IDX_TOP), (4, "end", W),
                             (4, "start", 0), (5, "start", W), (5, "end", top)]))
    # a burst over many beats and idle cycles, given by stream positions
    seg = segment([], idles=[(3, 20), (30, 1), (60, 5)], beats=80)
    seg.stream.mark(2 * W + 1, 70 * W + top)
    segments.append(seg)
    # a reset while open, then an end mark in the first beat after it
    segments.append(segment([(0, "start", top)]))
    segments.append(segment([(0, "end", 0), (1, "start", 0), (1, "end", 0)]))
    return segments


@cocotb.test()
async def directed(dut):
    """Table rows, examples and corners of the order rules."""
    rng = random.Random(SEED + 3)
    bench = await run_segments(dut, rng, directed_segments(rng))
    assert bench.open_resets >= 1
