import os
import random
import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE.parents[1] / "model"))

from common import runner  # noqa: E402
from common.reset import assert_before_clock  # noqa: E402
from crs_model.erasure import BurstTracker, codeword_marks, pack_marks, runs  # noqa: E402
from units.crs_structs import ERS_COUNT, unpack  # noqa: E402

CONF_OF_LEVEL = (3, 2, 1, 0, 0, 1, 2, 3)
CW_GAP_MAX = 8
ROWS = 1024
QUEUE_DEPTH = 256
FRONT_LATENCY = 4
CW_MIN_CYCLES = 11
BLOCK_MAX_BEATS = 64
KIND_PAYLOAD = 0
KIND_HEADER = 1
# results of crs_rx_runs leave this many cycles after the row that ends the block
RUNS_LATENCY = 7
ILV_MAX = 4
ERS_RUNS = 4
RHO_SAT = 33
PROF_W = 47

# crs_marks_t, first field in the most significant bits
MARK_FIELDS = (
    ("mark_err", 1),
    ("row", 10),
    ("valid", 1),
    ("sop", 1),
    ("rej", 1),
    ("sop_idx", 6),
    ("sop_kind", 1),
    ("sop_prof", PROF_W),
    ("eop", 1),
    ("eop_idx", 6),
    ("eop_kind", 1),
    ("eop_overrun", 1),
    ("eop_entry", 8),
    ("eop_start_row", 10),
    ("eop_prof", PROF_W),
    ("abort", 1),
    ("abort_kind", 1),
    ("abort_tag", 8),
)


@dataclass(frozen=True)
class Profile:
    n: int
    tag: int
    t: int = 8
    eta: int = 0
    soft_en: int = 0
    hbank: int = 0
    ilv: int = 0
    ers_max: int = 0

    @property
    def k(self):
        return self.n - 2 * self.t

    @property
    def depth(self):
        return 1 << self.ilv

    def pack(self):
        word = (((self.ers_max << 2) | self.ilv) << 8) | self.tag
        for value, width in ((self.hbank, 2), (self.soft_en, 1), (self.eta, 3), (self.t, 5),
                             (self.k, 10), (self.n, 10)):
            word = (word << width) | value
        return word


@dataclass
class Stim:
    valid: bool = True
    sop: bool = False
    idx: int = 0
    kind: int = KIND_PAYLOAD
    commit: Profile | None = None
    # burst mark indices, None for no mark
    start: int | None = None
    end: int | None = None

    def burst(self):
        return dict(burst_start=int(self.start is not None), burst_start_idx=self.start or 0,
                    burst_end=int(self.end is not None), burst_end_idx=self.end or 0)


def beat(idx=None, kind=KIND_PAYLOAD, commit=None, start=None, end=None):
    return Stim(valid=True, sop=idx is not None, idx=idx or 0, kind=kind, commit=commit,
                start=start, end=end)


def idle(commit=None):
    return Stim(valid=False, commit=commit)


def beats(count):
    return [beat() for _ in range(count)]


def idles(count):
    return [idle() for _ in range(count)]


def read(handle):
    return int(handle.value)


def unpack_marks(word):
    marks = {}
    for name, width in reversed(MARK_FIELDS):
        marks[name] = word & ((1 << width) - 1)
        word >>= width
    return marks


@dataclass
class Codeword:
    kind: int
    prof: Profile
    start_row: int
    length: int
    count: int = 0
    gap: int = 0
    marks: list = field(default_factory=list)


class FrontModel:
    """Framing, adoption and entry rules of the receive front end, symbol by symbol."""

    def __init__(self, width):
        self.width = width
        self.cur = None
        self.pend = None
        self.open = None
        self.entry = 0
        self.hbank_syms = (0, 0)
        self.last_header = None
        self.cycle = 0
        self.tracker = BurstTracker(width)

    def reset(self, prof):
        self.cur = prof
        self.pend = None
        self.open = None
        self.entry = 0
        self.last_header = None
        self.cycle = 0
        self.tracker.reset()

    def commit(self, prof):
        self.pend = prof

    def adopt(self):
        if self.pend is not None:
            self.cur = self.pend
            self.pend = None
        return self.cur

    def remaining(self):
        return None if self.open is None else self.open.length - self.open.count

    def _abort(self, row):
        row.update(abort=1, abort_kind=self.open.kind, abort_tag=self.open.prof.tag)
        self.open = None

    def _close(self, row, sym):
        """End of the open block or header, with its queue entries and header spacing."""
        cw = self.open
        row.update(eop=1, eop_idx=sym, eop_kind=cw.kind, eop_prof=cw.prof.pack(),
                   eop_start_row=cw.start_row)
        overrun = False
        if cw.kind == KIND_HEADER:
            overrun = (self.last_header is not None
                       and self.cycle - self.last_header < CW_MIN_CYCLES)
            if not overrun:
                self.last_header = self.cycle
        if overrun:
            row["eop_overrun"] = 1
        else:
            row["eop_entry"] = self.entry
            self.entry = (self.entry + cw.prof.depth) % QUEUE_DEPTH
        if cw.kind == KIND_PAYLOAD:
            row["runs"] = (cw.prof.ilv, runs_results(cw.marks, cw.prof.depth, row["eop_entry"]))
        self.open = None

    def step(self, accepted, stim, hbank_valid, row_number):
        row = {name: 0 for name, _ in MARK_FIELDS}
        row["row"] = row_number
        row["valid"] = int(accepted)
        row["ers"] = [0] * self.width
        row["header_marked"] = [0] * self.width
        self.cycle += 1
        if not accepted:
            if self.open is not None:
                self.open.gap += 1
                if self.open.gap > CW_GAP_MAX:
                    self._abort(row)
            return row

        prof = None
        reject = False
        if stim.sop:
            prof = self.adopt()
            bank_ok = prof.hbank in (1, 2) and (hbank_valid >> (prof.hbank - 1)) & 1
            header_bad = stim.kind == KIND_HEADER and (stim.idx != 0 or not bank_ok)
            reject = stim.idx >= self.width or header_bad
            # a header is one codeword whatever the depth
            if stim.kind == KIND_HEADER:
                prof = replace(prof, ilv=0)
                length = self.hbank_syms[prof.hbank == 2]
            else:
                length = prof.n << prof.ilv
            start_fields = dict(sop_idx=stim.idx, sop_kind=stim.kind, sop_prof=prof.pack())

        # burst state on every accepted beat
        bits, error = self.tracker.beat(**stim.burst())
        row["mark_err"] = int(error)

        for sym in range(self.width):
            if stim.sop and sym == stim.idx:
                if self.open is not None:
                    self._abort(row)
                if reject:
                    row.update(rej=1, **start_fields)
                else:
                    self.open = Codeword(stim.kind, prof, row_number, length)
                    row.update(sop=1, **start_fields)
            if self.open is not None:
                # a mark acts only in a codeword whose profile allows erasures
                acting = bits[sym] if self.open.prof.ers_max else 0
                if self.open.kind == KIND_PAYLOAD:
                    row["ers"][sym] = acting
                    self.open.marks.append(acting)
                else:
                    row["header_marked"][sym] = acting
                self.open.count += 1
                if self.open.count == self.open.length:
                    self._close(row, sym)

        # a strobe past the beat's last symbol comes after every symbol of the beat
        if stim.sop and stim.idx >= self.width:
            if self.open is not None:
                self._abort(row)
            row.update(rej=1, **start_fields)
        return row


def runs_results(line_marks, depth, entry):
    """Runs of every codeword of a block, codeword 0 first, as crs_rx_runs gives them."""
    results = []
    for slot, marks in enumerate(codeword_marks(line_marks, depth)):
        spans = runs(marks)
        results.append({
            "entry": (entry + slot) % QUEUE_DEPTH,
            "run_cnt": min(len(spans), ERS_RUNS + 1),
            "ers": {"rho": min(sum(marks), RHO_SAT),
                    "runs": [{"start": start, "len": min(length, RHO_SAT)}
                             for start, length in spans[:ERS_RUNS]]
                    + [{"start": 0, "len": 0}] * max(ERS_RUNS - len(spans), 0)},
        })
    return results + [{"entry": 0, "run_cnt": 0, "ers": {"rho": 0, "runs": [
        {"start": 0, "len": 0}] * ERS_RUNS}}] * (ILV_MAX - depth)


def bits_of(word, width):
    return [(word >> lane) & 1 for lane in range(width)]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.width = len(dut.front_rx_conf_q) // 2
        self.m = len(dut.front_rx_hard_q) // self.width
        self.n_max = int(os.environ["CRS_N_MAX"])
        self.rng = random.Random(seed)
        self.model = FrontModel(self.width)
        self.hbank_valid = 0
        self.edge = 0
        self.first_edge = None
        self.ready = False
        self.expected = {}
        self.beat_data = {}
        self.outputs = {}
        self.status = {}
        self.hbank_use = {}
        self.ready_seen = {}
        self.rows_checked = 0
        self.runs_checked = 0
        # marks and erasure limits of the random tests, apart from the framing draws
        self.mark_rng = random.Random(seed + 1000)
        self.at_falling_edge = False
        self.stalled = None
        self.clock_started = False
        dut.rst_n.value = 0
        dut.rst_edge_n.value = 0

    def profile(self, tag, extra=0, **kwargs):
        return Profile(n=11 * self.width + extra, tag=tag, **kwargs)

    def depths(self, n):
        """Depths allowed with codeword length n."""
        return [ilv for ilv in range(3) if n << ilv <= BLOCK_MAX_BEATS * self.width]

    def _drive(self, stim):
        """Apply one cycle's inputs, keeping a stalled beat unchanged until it is taken."""
        dut = self.dut
        if self.stalled is not None:
            held_stim, hard, levels = self.stalled
            assert stim.valid and (stim.sop, stim.idx, stim.kind) == (
                held_stim.sop, held_stim.idx, held_stim.kind), "stalled beat withdrawn"
        else:
            hard = self.rng.getrandbits(self.width * self.m)
            levels = self.rng.getrandbits(3 * self.width * self.m)
        dut.s_axis_rx_tvalid.value = int(stim.valid)
        dut.s_axis_rx_tuser.value = (pack_marks(**stim.burst()) | (stim.kind << 7) |
                                     (stim.idx << 1) | int(stim.sop))
        dut.regs_front_commit_q.value = int(stim.commit is not None)
        if stim.commit is not None:
            dut.regs_front_prof_q.value = stim.commit.pack()
        dut.regs_front_hbank_valid_q.value = self.hbank_valid
        syms = self.model.hbank_syms
        dut.regs_front_hbank_syms_q.value = (syms[1] << 6) | syms[0]
        dut.s_axis_rx_tdata.value = (levels << (self.width * self.m)) | hard
        return hard, levels

    def _observe(self):
        dut = self.dut
        out = unpack_marks(read(dut.front_rx_marks_q))
        out["hard"] = read(dut.front_rx_hard_q)
        out["second"] = read(dut.front_rx_second_q)
        out["conf"] = read(dut.front_rx_conf_q)
        out["bitconf"] = read(dut.front_rx_bitconf_q)
        out["ers"] = bits_of(read(dut.front_rx_ers_q), self.width)
        out["ers_valid"] = read(dut.front_ers_valid_q)
        out["ers_ilv"] = read(dut.front_ers_ilv_q)
        out["ers_cw"] = unpack((ERS_COUNT, ILV_MAX), read(dut.front_ers_cw_q))
        self.outputs[self.edge] = out
        self.status[self.edge] = (read(dut.front_regs_cur_tag_q),
                                  read(dut.front_regs_pend_q))
        self.hbank_use[self.edge] = read(dut.front_regs_hbank_use_q)
        self.ready_seen[self.edge] = read(dut.s_axis_rx_tready)
        return out

    async def reset(self, prof, cycles=3):
        """Hold both resets, then release them and start from the given profile."""
        dut = self.dut
        if not self.clock_started:
            await assert_before_clock(dut.rst_n)
            Clock(dut.clk, 2, unit="ns").start(start_high=False)
            self.clock_started = True
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.rst_edge_n.value = 0
        dut.s_axis_rx_tvalid.value = 0
        dut.s_axis_rx_tuser.value = 0
        dut.s_axis_rx_tdata.value = 0
        dut.regs_front_commit_q.value = 1
        dut.regs_front_prof_q.value = prof.pack()
        dut.regs_front_hbank_valid_q.value = self.hbank_valid
        syms = self.model.hbank_syms
        dut.regs_front_hbank_syms_q.value = (syms[1] << 6) | syms[0]
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.edge += 1
            await ReadOnly()
            out = self._observe()
            assert self.ready_seen[self.edge] == 0, "tready high during reset"
            assert out["valid"] == 0 and out["row"] == 0 and out["mark_err"] == 0
            assert out["ers_valid"] == 0, "runs results during reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.regs_front_commit_q.value = 0
        dut.s_axis_rx_tvalid.value = 0
        self.first_edge = self.edge + 1
        self.ready = False
        self.stalled = None
        self.expected = {}
        self.model.reset(prof)
        self.at_falling_edge = True

    def row_of(self, edge):
        return (edge + FRONT_LATENCY - self.first_edge) % ROWS

    async def cycle(self, stim):
        dut = self.dut
        if not self.at_falling_edge:
            await FallingEdge(dut.clk)
        self.at_falling_edge = False
        # the edge copy of the reset is released one edge after rst_n
        if self.edge >= self.first_edge:
            dut.rst_edge_n.value = 1
        hard, levels = self._drive(stim)
        await RisingEdge(dut.clk)
        self.edge += 1
        accepted = stim.valid and self.ready
        if stim.commit is not None:
            self.model.commit(stim.commit)
        self.expected[self.edge] = self.model.step(accepted, stim, self.hbank_valid,
                                                   self.row_of(self.edge))
        if accepted:
            self.beat_data[self.edge] = (hard, levels)
        self.stalled = (stim, hard, levels) if stim.valid and not accepted else None
        await ReadOnly()
        out = self._observe()
        self.ready = bool(self.ready_seen[self.edge])
        self._check(out)
        return self.edge

    def _expected_data(self, hard, levels, header_marked):
        bitconf = 0
        conf = 0
        second = hard
        for sym in range(self.width):
            low_conf = 4
            low_bit = 0
            for bit in range(self.m):
                pos = sym * self.m + bit
                bit_conf = CONF_OF_LEVEL[(levels >> (3 * pos)) & 7]
                if not header_marked[sym]:
                    bitconf |= bit_conf << (2 * pos)
                if bit_conf < low_conf:
                    low_conf = bit_conf
                    low_bit = bit
            conf |= low_conf << (2 * sym)
            second ^= 1 << (sym * self.m + low_bit)
        return dict(hard=hard, second=second, conf=conf, bitconf=bitconf)

    def _check(self, out):
        since = self.edge - self.first_edge
        if since < 0:
            return
        assert out["row"] == (since + 1) % ROWS, f"edge {self.edge}: row {out['row']}"
        if since >= 1 and self.ready_seen[self.edge - 1]:
            assert self.ready_seen[self.edge], f"edge {self.edge}: tready fell"
        if since == 3:
            assert self.ready_seen[self.edge], "tready still low four cycles after reset"
        self._check_runs(out)
        source = self.edge - (FRONT_LATENCY - 1)
        if source < self.first_edge:
            assert all(out[name] == 0 for name, _ in MARK_FIELDS if name != "row"), (
                f"edge {self.edge}: marks before the first row")
            return
        exp = self.expected[source]
        for name, _ in MARK_FIELDS:
            assert out[name] == exp[name], (
                f"row of edge {source}: {name} is {out[name]:#x}, expected {exp[name]:#x}\n"
                f"got {out}\nexpected {exp}")
        if exp["valid"]:
            data = self._expected_data(*self.beat_data.pop(source), exp["header_marked"])
            for name, value in data.items():
                assert out[name] == value, f"row of edge {source}: {name} differs"
            assert out["ers"] == exp["ers"], (
                f"row of edge {source}: erasure bits {out['ers']}, expected {exp['ers']}")
        self.rows_checked += 1

    def _check_runs(self, out):
        source = self.edge - (FRONT_LATENCY - 1) - RUNS_LATENCY
        want = self.expected[source].get("runs") if source >= self.first_edge else None
        assert out["ers_valid"] == int(want is not None), (
            f"edge {self.edge}: runs valid {out['ers_valid']} for the row of edge {source}")
        if want is not None:
            ilv, sets = want
            assert out["ers_ilv"] == ilv, f"edge {self.edge}: runs depth {out['ers_ilv']}"
            assert out["ers_cw"] == sets, (
                f"row of edge {source}: runs {out['ers_cw']}, expected {sets}")
            self.runs_checked += 1

    async def run(self, stims):
        return [await self.cycle(stim) for stim in stims]

    async def drain(self):
        await self.run(idles(FRONT_LATENCY + RUNS_LATENCY))

    def out_for(self, edge):
        return self.outputs[edge + FRONT_LATENCY - 1]

    def runs_for(self, edge):
        """Runs results of the block whose last beat was accepted at edge."""
        out = self.outputs[edge + FRONT_LATENCY - 1 + RUNS_LATENCY]
        assert out["ers_valid"], f"no runs results for the block ending at edge {edge}"
        return out["ers_ilv"], out["ers_cw"]

    async def start(self, prof):
        await self.reset(prof)
        await self.run(idles(3))


@cocotb.test()
async def latency_and_confidence(dut):
    """Rows leave FRONT_LATENCY stages after acceptance, with confidences of every beat."""
    bench = Bench(dut, seed=11)
    await bench.start(bench.profile(0x10))

    [edge] = await bench.run([beat()])
    await bench.run(idles(6))
    for later in range(edge, edge + 7):
        assert bench.outputs[later]["valid"] == int(later == edge + FRONT_LATENCY - 1)

    pattern = [bench.rng.random() < 0.7 for _ in range(300)]
    edges = await bench.run([beat() if valid else idle() for valid in pattern])
    await bench.drain()
    for edge, valid in zip(edges, pattern):
        assert bench.out_for(edge)["valid"] == int(valid)
    assert bench.rows_checked > 300


@cocotb.test()
async def split_and_straddle(dut):
    """Codewords straddle beats, and one beat can end one codeword and start the next."""
    bench = Bench(dut, seed=12)
    width = bench.width
    prof = bench.profile(0x21, extra=5)
    prof_full = bench.profile(0x22)
    await bench.start(prof)

    # 11 full beats, then the last five symbols
    split_edges = await bench.run([beat(0)] + beats(10) + [beat(5)] + beats(10) + [beat(9)] +
                                  beats(3))
    # three symbols in the first beat, then back to back codewords
    edges = await bench.run([idle(commit=prof_full), beat(width - 3)] + beats(10) + [beat()] +
                            [beat(0)] + beats(10) + [beat(0)] + beats(2))
    await bench.drain()

    split = bench.out_for(split_edges[11])
    assert split["eop"] and split["sop"] and not split["abort"]
    assert (split["eop_idx"], split["sop_idx"]) == (4, 5)
    assert split["eop_start_row"] == bench.out_for(split_edges[0])["row"]
    assert split["eop_entry"] == 0
    # a strobe on the last symbol is one symbol too early
    early = bench.out_for(split_edges[22])
    assert early["abort"] and early["sop"] and not early["eop"]
    assert early["abort_tag"] == 0x21

    end = bench.out_for(edges[12])
    assert end["eop"] and end["eop_idx"] == width - 4 and end["eop_prof"] == prof_full.pack()
    assert end["eop_entry"] == 1
    assert bench.out_for(edges[23])["eop"] and bench.out_for(edges[23])["eop_idx"] == width - 1
    back = bench.out_for(edges[24])
    assert back["sop"] and not back["abort"] and not back["eop"]


@cocotb.test()
async def ninth_idle_cycle(dut):
    """Eight idle cycles inside a codeword are tolerated, the ninth aborts it."""
    bench = Bench(dut, seed=13)
    prof = bench.profile(0x31)
    await bench.start(prof)

    tolerated = await bench.run([beat(0)] + beats(2) + idles(3) + beats(3) + idles(5) + beats(5))
    edges = await bench.run([beat(7)] + beats(1) + idles(4) + beats(2) + idles(6) + beats(3) +
                            [beat(2)])
    await bench.drain()

    assert bench.out_for(tolerated[-1])["eop"]
    assert not any(bench.out_for(edge)["abort"] for edge in tolerated)
    ninth = bench.out_for(edges[12])
    assert ninth["abort"] and not ninth["valid"] and ninth["abort_tag"] == 0x31
    assert not any(bench.out_for(edge)["abort"] for edge in edges[:12] + edges[13:])
    assert not any(bench.out_for(edge)["eop"] for edge in edges)
    assert bench.out_for(edges[-1])["sop"]


@cocotb.test()
async def strobe_while_open(dut):
    """A strobe or a rejected strobe in an open codeword aborts it in the strobe's beat."""
    bench = Bench(dut, seed=14)
    width = bench.width
    first = bench.profile(0x41)
    second = bench.profile(0x42, extra=3)
    await bench.start(first)

    edges = await bench.run([beat(9)] + beats(4) + [beat(7, commit=second)] + beats(2) +
                            [beat(width)] + beats(2))
    # a rejected strobe past the beat lets a codeword ending in that beat close normally
    late_edges = await bench.run([beat(0)] + beats(10) + [beat(63)] + beats(2))
    await bench.drain()

    restart = bench.out_for(edges[5])
    assert restart["abort"] and restart["sop"] and restart["sop_idx"] == 7
    assert restart["abort_tag"] == 0x41 and restart["sop_prof"] == second.pack()
    rejected = bench.out_for(edges[8])
    assert rejected["abort"] and rejected["rej"] and not rejected["sop"]
    assert rejected["abort_tag"] == 0x42 and rejected["sop_idx"] == width
    assert not bench.out_for(edges[9])["abort"]
    late = bench.out_for(late_edges[11])
    assert late["eop"] and late["eop_idx"] == 2 and late["rej"] and not late["abort"]


@cocotb.test()
async def rejected_header(dut):
    """Header strobes are rejected, report the adopted tag and still abort an open codeword."""
    bench = Bench(dut, seed=15)
    base = bench.profile(0x51)
    bank_one = bench.profile(0x52, hbank=2)
    bench.hbank_valid = 0b01
    await bench.start(base)

    edges = await bench.run([beat(0, kind=KIND_HEADER)] + beats(2) +
                            [beat(0, kind=KIND_HEADER, commit=bank_one)] + beats(2) +
                            [beat(0)] + beats(3) + [beat(3, kind=KIND_HEADER)] + beats(2) +
                            [beat(bench.width + 1)] + beats(2))
    await bench.drain()

    none_bank = bench.out_for(edges[0])
    assert none_bank["rej"] and not none_bank["sop"] and not none_bank["abort"]
    assert none_bank["sop_kind"] == KIND_HEADER and (none_bank["sop_prof"] >> 31) == 0x51
    invalid_bank = bench.out_for(edges[3])
    assert invalid_bank["rej"] and (invalid_bank["sop_prof"] >> 31) == 0x52
    assert bench.status[edges[3] + 1] == (0x52, 0)
    opened = bench.out_for(edges[6])
    assert opened["sop"] and (opened["sop_prof"] >> 31) == 0x52
    misplaced = bench.out_for(edges[10])
    assert misplaced["rej"] and misplaced["abort"] and misplaced["sop_idx"] == 3
    assert misplaced["abort_tag"] == 0x52
    beyond = bench.out_for(edges[13])
    assert beyond["rej"] and not beyond["abort"] and beyond["sop_kind"] == KIND_PAYLOAD


@cocotb.test()
async def adoption_timing(dut):
    """A strobe adopts a commit whose pulse is sampled at or before the strobe's edge."""
    bench = Bench(dut, seed=16)
    profiles = [bench.profile(tag, extra=tag & 7) for tag in range(0x60, 0x68)]
    initial, before, same, after, older, newer, idle_commit, held = profiles
    await bench.start(initial)

    # pulse one cycle before, in the same cycle as, and one cycle after a strobe
    edges = await bench.run([idle(commit=before), beat(0)] + beats(2) +
                            [beat(1, commit=same)] + beats(2) +
                            [beat(2), beat(commit=after)] + beats(2) + [beat(3)] + beats(2))
    # two commits before a start
    twice = await bench.run([beat(commit=older), beat(commit=newer), beat(0)] + beats(2))
    # no codeword open after a rejected strobe
    closing = await bench.run([beat(bench.width)] + beats(2))
    quiet = await bench.run([beat(commit=idle_commit)] + beats(4))
    # an open codeword holds the pending profile until it closes
    held_edges = await bench.run([beat(0)] + beats(3) + [beat(commit=held)] + beats(7) + idles(6))
    await bench.drain()

    assert bench.out_for(edges[1])["sop_prof"] == before.pack()
    assert bench.out_for(edges[4])["sop_prof"] == same.pack()
    assert bench.out_for(edges[7])["sop_prof"] == same.pack()
    assert bench.status[edges[9]] == (same.tag, 1)
    assert bench.out_for(edges[11])["sop_prof"] == after.pack()
    assert bench.out_for(edges[11])["abort_tag"] == same.tag

    assert bench.out_for(twice[2])["sop_prof"] == newer.pack()

    assert bench.out_for(closing[0])["abort"]
    completed = quiet[0] - 1
    assert bench.status[completed + 2] == (idle_commit.tag, 0)

    close = next(edge for edge in held_edges if bench.out_for(edge)["eop"])
    for edge in range(held_edges[4], close + 1):
        assert bench.status[edge] == (idle_commit.tag, 1)
    assert bench.status[close + 2] == (held.tag, 0)


@cocotb.test()
async def reset_reload(dut):
    """After rst_n the last committed profile is current, nothing is pending, entries restart."""
    bench = Bench(dut, seed=17)
    first = bench.profile(0x71)
    pending = bench.profile(0x72)
    reloaded = bench.profile(0x73, extra=1)
    await bench.start(first)
    await bench.run([beat(0)] + beats(11) + [beat(0)] + beats(2) + [beat(commit=pending)])
    assert bench.status[bench.edge] == (first.tag, 1)

    # the first beat waits for tready
    await bench.reset(reloaded)
    held = beat(0)
    edges = await bench.run([held] * 3 + beats(11))
    await bench.drain()
    ready_edge = next(edge for edge in range(bench.first_edge, bench.edge + 1)
                      if bench.ready_seen[edge])
    assert ready_edge <= bench.first_edge + 3
    assert bench.status[ready_edge] == (reloaded.tag, 0)
    assert [bench.out_for(edge)["valid"] for edge in edges[:3]] == [0, 0, 1]
    assert bench.out_for(edges[2])["sop_prof"] == reloaded.pack()
    assert bench.out_for(edges[-1])["eop"] and bench.out_for(edges[-1])["eop_entry"] == 0


def with_ers_max(bench, commit):
    """A random erasure limit for a commit, from the marks' own draws."""
    rng = bench.mark_rng
    if commit is None:
        return None
    return replace(commit, ers_max=rng.choice((0, 0, rng.randint(1, 2 * commit.t))))


def with_marks(bench, stim):
    """Random burst marks on a beat, some of them marker errors."""
    rng = bench.mark_rng
    width = bench.width
    stim.commit = with_ers_max(bench, stim.commit)
    burst_open = bench.model.tracker.open
    if rng.random() < (0.05 if burst_open else 0.15):
        stim.start = rng.randint(width, 63) if rng.random() < 0.05 else rng.randrange(width)
    if rng.random() < (0.25 if burst_open else 0.05):
        stim.end = rng.randint(width, 63) if rng.random() < 0.05 else rng.randrange(width)
    return stim


def random_stim(bench):
    rng = bench.rng
    width = bench.width
    commit = None
    if rng.random() < 0.03:
        commit = Profile(n=rng.randint(11 * width, bench.n_max), tag=rng.getrandbits(8),
                         t=rng.randint(1, 16), hbank=rng.choice((0, 0, 0, 1)))
    if rng.random() < 0.1:
        return idle(with_ers_max(bench, commit))
    remaining = bench.model.remaining()
    idx = None
    if remaining is None:
        if rng.random() < 0.3:
            idx = rng.randrange(width)
    elif remaining <= width and rng.random() < 0.6:
        idx = rng.randint(max(remaining - 1, 0), width - 1)
    elif rng.random() < 0.01:
        idx = rng.randrange(width)
    kind = KIND_PAYLOAD
    if idx is not None:
        if rng.random() < 0.05:
            kind = KIND_HEADER
            idx = rng.choice((0, idx))
        elif rng.random() < 0.03:
            idx = rng.randint(width, 63)
    return with_marks(bench, beat(idx, kind, commit))


@cocotb.test()
async def random_stream(dut):
    """Random traffic with commits, strobes, gaps and rejected strobes against the model."""
    bench = Bench(dut, seed=18)
    bench.hbank_valid = 0b10
    await bench.start(bench.profile(0x01))
    for _ in range(1600):
        if bench.rng.random() < 0.01:
            await bench.run(idles(bench.rng.randint(3, 10)))
        await bench.cycle(random_stim(bench))
    await bench.drain()
    rows = [bench.outputs[edge] for edge in bench.outputs if edge >= bench.first_edge]
    for name in ("sop", "rej", "eop", "abort"):
        assert sum(row[name] for row in rows) >= 5, f"too few {name} rows"
    assert sum(row["mark_err"] for row in rows) >= 5
    assert sum(any(row["ers"]) for row in rows) >= 20
    assert bench.runs_checked >= 5
    assert any(row["abort"] and not row["valid"] for row in rows)
    assert any(row["eop"] and row["sop"] for row in rows)


def chain(width, blocks, start=0):
    """Beats that send payload blocks back to back from lane start.

    blocks holds (length, commit) pairs, the commit going out with the block's strobe. Returns
    the stimuli and, for each block, its strobe beat, its last beat and the lane of its end.
    """
    spans = []
    pos = start
    for length, _ in blocks:
        spans.append((pos // width, (pos + length - 1) // width, (pos + length - 1) % width))
        pos += length
    stims = beats(spans[-1][1] + 1)
    pos = start
    for (length, commit), (first, _, _) in zip(blocks, spans):
        stims[first] = beat(pos % width, commit=commit)
        pos += length
    return stims, spans


@cocotb.test()
async def blocks_any_lane(dut):
    """Blocks of two and four codewords open at any lane, span I·n symbols and take I entries."""
    bench = Bench(dut, seed=21)
    width = bench.width
    single = bench.profile(0x80, extra=1)
    await bench.start(single)
    entry = 0
    lanes = sorted({0, 1, 2, 3, width // 2 + 1, width - 2, width - 1,
                    bench.rng.randrange(width)})
    for ilv in (1, 2):
        for extra in (0, 1, 3):
            prof = bench.profile(0x81 + 4 * ilv + extra, extra=extra, ilv=ilv)
            for lane in lanes:
                stims, [(first, last, end)] = chain(width, [(prof.n << ilv, prof)], lane)
                edges = await bench.run(stims + idles(FRONT_LATENCY))
                start_row = bench.out_for(edges[first])
                assert start_row["sop"] and start_row["sop_idx"] == lane
                assert start_row["sop_prof"] == prof.pack()
                closing = bench.out_for(edges[last])
                assert closing["eop"] and closing["eop_idx"] == end
                assert closing["eop_prof"] == prof.pack() and closing["eop_entry"] == entry
                assert closing["eop_start_row"] == start_row["row"]
                assert not any(bench.out_for(edge)["eop"] for edge in edges[:last])
                entry = (entry + (1 << ilv)) % QUEUE_DEPTH

    # the longest block, 64 beats from the last lane, then a single codeword
    big = Profile(n=min(bench.n_max, BLOCK_MAX_BEATS * width // 4), tag=0x9F, ilv=2)
    stims, spans = chain(width, [(big.n * 4, big), (single.n, single)], width - 1)
    edges = await bench.run(stims)
    await bench.drain()
    (_, last, end), (_, single_last, _) = spans
    closing = bench.out_for(edges[last])
    assert closing["eop"] and closing["eop_idx"] == end and closing["eop_entry"] == entry
    assert bench.out_for(edges[single_last])["eop_entry"] == (entry + 4) % QUEUE_DEPTH


@cocotb.test()
async def split_between_depths(dut):
    """A beat ends one block and opens the next, each under its own depth and profile."""
    bench = Bench(dut, seed=22)
    width = bench.width
    order = [(2, 3), (1, 1), (0, 5), (2, 0), (0, 2), (1, 7), (2, 1), (1, 0)]
    profiles = [bench.profile(0xA0 + index, extra=extra, ilv=ilv)
                for index, (ilv, extra) in enumerate(order)]
    await bench.start(profiles[0])
    blocks = [(prof.n << prof.ilv, prof) for prof in profiles]
    stims, spans = chain(width, blocks, start=5)
    edges = await bench.run(stims)
    await bench.drain()

    entry = 0
    splits = 0
    for index, (prof, (first, last, end)) in enumerate(zip(profiles, spans)):
        opening = bench.out_for(edges[first])
        assert opening["sop"] and opening["sop_prof"] == prof.pack()
        closing = bench.out_for(edges[last])
        assert closing["eop"] and closing["eop_idx"] == end and not closing["abort"]
        assert closing["eop_prof"] == prof.pack() and closing["eop_entry"] == entry
        entry += prof.depth
        if index + 1 < len(profiles) and spans[index + 1][0] == last:
            splits += 1
            assert closing["sop"] and closing["sop_prof"] == profiles[index + 1].pack()
            assert closing["sop_idx"] == end + 1
    assert splits >= 5


@cocotb.test()
async def block_timeout(dut):
    """A 4-way block takes eight idle cycles, the ninth aborts it under its own tag and depth."""
    bench = Bench(dut, seed=23)
    width = bench.width
    four = bench.profile(0xB4, extra=2, ilv=2)
    two = bench.profile(0xB2, extra=1, ilv=1)
    await bench.start(four)

    # eight idle cycles spread over the block, which still ends normally
    stims, [(first, last, end)] = chain(width, [(four.n * 4, None)], 3)
    for cut in sorted(bench.rng.sample(range(1, last), 4), reverse=True):
        stims[cut:cut] = idles(2)
    tolerated = await bench.run(stims)

    # nine idle cycles abort it, and a 2-way block opens right after with the next entries
    edges = await bench.run([beat(7)] + beats(30) + idles(4) + beats(3) + idles(5) +
                            [beat(1, commit=two)] + beats(2))
    stims, [(_, last_two, end_two)] = chain(width, [(two.n * 2, None)], 1)
    more = await bench.run(stims[3:] + idles(2))
    await bench.drain()
    closing = bench.out_for(tolerated[-1])
    assert closing["eop"] and closing["eop_idx"] == end and closing["eop_entry"] == 0
    assert not any(bench.out_for(edge)["abort"] for edge in tolerated)
    ninth = bench.out_for(edges[42])
    assert ninth["abort"] and not ninth["valid"] and ninth["abort_tag"] == four.tag
    assert ninth["abort_kind"] == KIND_PAYLOAD
    assert not any(bench.out_for(edge)["abort"] for edge in edges[:42] + edges[43:])
    assert not any(bench.out_for(edge)["eop"] for edge in edges)
    restart = bench.out_for(edges[43])
    assert restart["sop"] and restart["sop_prof"] == two.pack() and not restart["abort"]
    closing = bench.out_for(more[last_two - 3])
    assert closing["eop"] and closing["eop_idx"] == end_two and closing["eop_entry"] == 4


@cocotb.test()
async def strobe_inside_block(dut):
    """A strobe or rejected strobe at a symbol inside a block aborts the whole block."""
    bench = Bench(dut, seed=24)
    width = bench.width
    two = bench.profile(0xC2, extra=5, ilv=1)
    four = bench.profile(0xC4, ilv=2)
    await bench.start(two)

    # a 2-way block cut one symbol before its end by a 4-way strobe
    stims, [(_, last, end)] = chain(width, [(two.n * 2, None)], 2)
    assert end > 0
    stims[last] = beat(end, commit=four)
    cut = await bench.run(stims)

    # a rejected strobe past the beat inside the 4-way block, then a header strobe not at 0
    edges = await bench.run(beats(20) + [beat(width + 2)] + beats(2) + [beat(0)] + beats(30) +
                            [beat(3, kind=KIND_HEADER)] + beats(2))
    await bench.drain()
    early = bench.out_for(cut[last])
    assert early["abort"] and early["abort_tag"] == two.tag and early["sop"] and not early["eop"]
    assert early["sop_prof"] == four.pack()
    rejected = bench.out_for(edges[20])
    assert rejected["abort"] and rejected["rej"] and rejected["abort_tag"] == four.tag
    reopened = bench.out_for(edges[23])
    assert reopened["sop"] and reopened["sop_prof"] == four.pack() and not reopened["abort"]
    header = bench.out_for(edges[54])
    assert header["abort"] and header["rej"] and header["sop_kind"] == KIND_HEADER
    assert header["sop_prof"] == replace(four, ilv=0).pack()
    assert not any(bench.out_for(edge)["eop"] for edge in edges)


@cocotb.test()
async def header_under_depth(dut):
    """A header strobe opens one codeword and one entry whatever the profile's depth."""
    bench = Bench(dut, seed=25)
    width = bench.width
    bench.hbank_valid = 0b11
    syms = min(63, 3 * width - 5)
    bench.model.hbank_syms = (syms, 7)
    four = bench.profile(0xD4, extra=1, ilv=2, hbank=1)
    await bench.start(four)

    header_beats = (syms + width - 1) // width
    edges = await bench.run([beat(0, kind=KIND_HEADER)] + beats(header_beats - 1) + idles(12) +
                            [beat(0)] + beats(11 * 4 + 1) + idles(12) +
                            [beat(0, kind=KIND_HEADER)] + beats(header_beats + 1))
    await bench.drain()
    single = replace(four, ilv=0).pack()
    opening = bench.out_for(edges[0])
    assert opening["sop"] and opening["sop_kind"] == KIND_HEADER and opening["sop_prof"] == single
    closing = bench.out_for(edges[header_beats - 1])
    assert closing["eop"] and closing["eop_kind"] == KIND_HEADER
    assert closing["eop_prof"] == single and closing["eop_entry"] == 0
    block = bench.out_for(edges[header_beats + 12])
    assert block["sop"] and block["sop_prof"] == four.pack()
    ends = [bench.out_for(edge) for edge in edges if bench.out_for(edge)["eop"]]
    assert [row["eop_entry"] for row in ends] == [0, 1, 5]
    assert ends[2]["eop_prof"] == single and not ends[2]["eop_overrun"]


def random_block_stim(bench):
    """Random stream stimulus with interleaved profiles and headers that open."""
    rng = bench.rng
    width = bench.width
    commit = None
    if rng.random() < 0.04:
        n = rng.choice((11 * width, 11 * width + 1, rng.randint(11 * width, bench.n_max)))
        commit = Profile(n=n, tag=rng.getrandbits(8), t=rng.randint(1, 16),
                         hbank=rng.choice((0, 0, 1, 2)), ilv=rng.choice(bench.depths(n)))
    if rng.random() < 0.08:
        return idle(with_ers_max(bench, commit))
    remaining = bench.model.remaining()
    idx = None
    if remaining is None:
        if rng.random() < 0.3:
            idx = rng.randrange(width)
    elif remaining <= width and rng.random() < 0.7:
        idx = rng.randint(max(remaining - 1, 0), width - 1)
    elif rng.random() < 0.005:
        idx = rng.randrange(width)
    kind = KIND_PAYLOAD
    if idx is not None:
        if rng.random() < 0.1:
            kind = KIND_HEADER
            idx = rng.choice((0, 0, 0, idx))
        elif rng.random() < 0.02:
            idx = rng.randint(width, 63)
    return with_marks(bench, beat(idx, kind, commit))


@cocotb.test()
async def random_blocks(dut):
    """Random traffic over depths 1, 2 and 4, with headers, gaps and commits, against the model."""
    bench = Bench(dut, seed=26)
    bench.hbank_valid = 0b01
    bench.model.hbank_syms = (min(63, 2 * bench.width + 3), 9)
    await bench.start(bench.profile(0xE0, ilv=1))
    for _ in range(4000):
        if bench.rng.random() < 0.005:
            await bench.run(idles(bench.rng.randint(3, 10)))
        await bench.cycle(random_block_stim(bench))
    await bench.drain()
    rows = [bench.outputs[edge] for edge in bench.outputs if edge >= bench.first_edge]
    ends = [row for row in rows if row["eop"]]
    depths = {(row["eop_prof"] >> 39) & 3 for row in ends if row["eop_kind"] == KIND_PAYLOAD}
    assert depths == {0, 1, 2}, depths
    assert sum(row["eop_kind"] == KIND_HEADER for row in ends) >= 3
    assert any(row["eop"] and row["sop"] and row["eop_prof"] != row["sop_prof"] for row in rows)
    assert sum(row["abort"] for row in rows) >= 3
    assert sum(row["mark_err"] for row in rows) >= 5
    assert sum(any(row["ers"]) for row in rows) >= 20
    assert bench.runs_checked >= 20


@cocotb.test()
async def header_bank_hold(dut):
    """A header that ends or is aborted at edge e holds its bank in the flop through e + 4."""
    bench = Bench(dut, seed=27)
    width = bench.width
    bench.hbank_valid = 0b11
    syms = min(63, 2 * width + 3)
    bench.model.hbank_syms = (syms, syms)
    header_beats = (syms + width - 1) // width
    plain = bench.profile(0x91)
    await bench.start(bench.profile(0x90, hbank=1))

    # The register block reads the flop at the edge before a write completes, so a last
    # refused write at e + 5 (interface specification, H bank registers) needs it set at e + 4.
    def held(bank, start, end):
        bit = 1 << (bank - 1)
        for edge in range(start + 2, end + 5):
            assert bench.hbank_use[edge] & bit, f"edge {edge}: bank {bank} free, end at {end}"
        for edge in range(end + 5, end + 12):
            assert not bench.hbank_use[edge] & bit, f"edge {edge}: bank {bank} held, end at {end}"

    # the commit goes out in an idle cycle inside the header, which adopts it at its end
    opening = [beat(0, kind=KIND_HEADER), idle(commit=plain)]

    # last beat
    edges = await bench.run(opening + beats(header_beats - 1) + idles(14))
    assert bench.out_for(edges[header_beats])["eop"]
    held(1, edges[0], edges[header_beats])

    # payload strobe in the header's last beat, on bank 1
    await bench.run([beat(0, commit=bench.profile(0x92, hbank=2))] + beats(10) + idles(3))
    edges = await bench.run(opening + beats(header_beats - 2) + [beat(0)] + beats(10) + idles(14))
    aborted = bench.out_for(edges[header_beats])
    assert aborted["abort"] and aborted["sop"]
    held(2, edges[0], edges[header_beats])

    # ninth idle cycle, the commit's cycle the first
    await bench.run([beat(0, commit=bench.profile(0x93, hbank=1))] + beats(10) + idles(3))
    edges = await bench.run(opening + idles(8 + 14))
    assert bench.out_for(edges[9])["abort"] and not bench.out_for(edges[9])["valid"]
    held(1, edges[0], edges[9])
    await bench.drain()


def place_mark(stims, which, position, width):
    """A start or end mark at a symbol position counted over the beats of stims."""
    taken = [stim for stim in stims if stim.valid]
    stim = taken[position // width]
    assert getattr(stim, which) is None, f"beat {position // width} already has a {which} mark"
    setattr(stim, which, position % width)


def lanes(width, *spans):
    """Mark bits of a beat with lanes first to last of each span set."""
    bits = [0] * width
    for first, last in spans:
        bits[first:last + 1] = [1] * (last + 1 - first)
    return bits


def sym_conf(out, lane, m):
    return (out["bitconf"] >> (2 * m * lane)) & ((1 << (2 * m)) - 1)


# marks of eleven beats by the order rules, with the mark bits and marker error of each
ORDER_CASES = [
    (dict(start=5), lambda w: lanes(w, (5, w - 1)), 0),
    (dict(start=3), lambda w: lanes(w, (0, w - 1)), 1),
    (dict(end=4, start=2), lambda w: lanes(w, (0, 4)), 1),
    (dict(end=7), lambda w: lanes(w), 1),
    (dict(start=10, end=3), lambda w: lanes(w, (10, w - 1)), 1),
    (dict(end=6, start=9), lambda w: lanes(w, (0, 6), (9, w - 1)), 0),
    (dict(end=9), lambda w: lanes(w, (0, 9)), 0),
    (dict(start=2, end=2), lambda w: lanes(w, (2, 2)), 0),
    (dict(start=63, end=None), lambda w: lanes(w), 1),
    (dict(start=0, end=None), lambda w: lanes(w, (0, w - 1)), 0),
    (dict(end=None), lambda w: lanes(w, (0, w - 1)), 0),
]


def order_stims(width, first_idx=0, commit=None):
    stims = []
    for index, (fields, _, _) in enumerate(ORDER_CASES):
        fields = dict(fields)
        if index == 8:
            fields.update(start=width + 3, end=width)
        stims.append(beat(first_idx if index == 0 else None, commit=commit if index == 0 else None,
                          **fields))
    return stims


@cocotb.test()
async def burst_orders(dut):
    """Marks of one beat taken by the order rules, every ignored mark a marker error."""
    bench = Bench(dut, seed=31)
    width = bench.width
    prof = bench.profile(0x31, ers_max=4)
    await bench.start(prof)

    edges = await bench.run(order_stims(width))
    await bench.drain()
    for edge, (_, bits, error) in zip(edges, ORDER_CASES):
        out = bench.out_for(edge)
        assert out["mark_err"] == error, f"edge {edge}: marker error {out['mark_err']}"
        assert out["ers"] == bits(width), f"edge {edge}: erasure bits {out['ers']}"
    ilv, sets = bench.runs_for(edges[-1])
    assert ilv == 0 and sets[0]["ers"]["rho"] == min(sum(sum(bits(width)) for _, bits, _ in
                                                         ORDER_CASES), RHO_SAT)
    assert sets[0]["run_cnt"] == ERS_RUNS + 1


@cocotb.test()
async def burst_without_erasures(dut):
    """Under ers_max 0 the burst state and marker errors are kept and no symbol is marked."""
    bench = Bench(dut, seed=32)
    width = bench.width
    plain = bench.profile(0x32)
    limited = bench.profile(0x33, ers_max=3)
    await bench.start(plain)

    # the burst opened in the last beat stays open into a block that takes erasures
    edges = await bench.run(order_stims(width) + [beat(0, commit=limited, end=3)] + beats(10))
    await bench.drain()
    for edge, (_, _, error) in zip(edges, ORDER_CASES):
        out = bench.out_for(edge)
        assert out["mark_err"] == error and not any(out["ers"])
    _, sets = bench.runs_for(edges[10])
    assert sets[0]["ers"]["rho"] == 0 and sets[0]["run_cnt"] == 0
    follow = bench.out_for(edges[11])
    assert not follow["mark_err"] and follow["ers"] == lanes(width, (0, 3))
    _, sets = bench.runs_for(edges[-1])
    assert sets[0]["ers"] == {"rho": 4, "runs": [{"start": 0, "len": 4}] +
                              [{"start": 0, "len": 0}] * (ERS_RUNS - 1)}


@cocotb.test()
async def burst_split_beats(dut):
    """Bursts across split beats, idle cycles and block boundaries, each side by its own profile."""
    bench = Bench(dut, seed=33)
    width = bench.width
    first = bench.profile(0x41, extra=5, ers_max=6)
    second = bench.profile(0x42, extra=3, ilv=1)
    third = bench.profile(0x43, extra=1, ilv=2, ers_max=10)
    fourth = bench.profile(0x44, extra=2, ers_max=2)
    last = bench.profile(0x45, ers_max=3)
    await bench.start(bench.profile(0x40))

    blocks = [(prof.n << prof.ilv, prof) for prof in (first, second, third, fourth)]
    stims, spans = chain(width, blocks, start=3)
    origins = [3]
    for length, _ in blocks:
        origins.append(origins[-1] + length)
    # first to second, second to third, third to fourth, fourth to the block after the idles
    place_mark(stims, "start", origins[1] - 4, width)
    place_mark(stims, "end", origins[1] + 5, width)
    place_mark(stims, "start", origins[2] - 3, width)
    place_mark(stims, "end", origins[2] + 5, width)
    place_mark(stims, "start", origins[3] - 2, width)
    place_mark(stims, "end", origins[3] + 1, width)
    place_mark(stims, "start", origins[4] - 1, width)

    # idle cycles inside the third block's opening burst and after the fourth block
    cut = spans[2][0] + 1
    stims[cut:cut] = idles(3)
    later, [(_, last_end, _)] = chain(width, [(last.n, last)], 0)
    later[0].end = 2
    edges = await bench.run(stims + idles(5) + later)
    await bench.drain()
    beat_edges = [edge for edge, stim in zip(edges, stims + idles(5) + later) if stim.valid]

    to_second = bench.out_for(beat_edges[spans[0][1]])
    assert to_second["eop"] and to_second["sop"]
    assert to_second["ers"][to_second["eop_idx"]] and not any(to_second["ers"][to_second["sop_idx"]:])
    to_third = bench.out_for(beat_edges[spans[1][1]])
    assert to_third["eop"] and to_third["sop"]
    assert not any(to_third["ers"][:to_third["sop_idx"]]) and to_third["ers"][to_third["sop_idx"]]
    to_fourth = bench.out_for(beat_edges[spans[2][1]])
    assert to_fourth["ers"][to_fourth["eop_idx"]] and to_fourth["ers"][to_fourth["sop_idx"]]

    # the third block's codewords hold line symbols 0 to 5 and the last two
    ilv, sets = bench.runs_for(beat_edges[spans[2][1]])
    assert ilv == 2
    assert [item["ers"]["rho"] for item in sets] == [2, 2, 2, 2]
    assert [item["run_cnt"] for item in sets] == [1, 1, 2, 2]
    _, sets = bench.runs_for(beat_edges[spans[1][1]])
    assert [item["ers"]["rho"] for item in sets] == [0, 0, 0, 0]
    after_idles = bench.out_for(beat_edges[len([s for s in stims if s.valid])])
    assert after_idles["sop"] and after_idles["ers"] == lanes(width, (0, 2))
    assert last_end == len(later) - 1
    _, sets = bench.runs_for(edges[-1])
    assert sets[0]["ers"]["rho"] == 3 and sets[0]["ers"]["runs"][0] == {"start": 0, "len": 3}


@cocotb.test()
async def burst_across_aborts(dut):
    """A burst stays open across an aborted block, a rejected strobe and symbols outside blocks."""
    bench = Bench(dut, seed=34)
    width = bench.width
    prof = bench.profile(0x51, ers_max=8)
    two = bench.profile(0x52, ers_max=5, ilv=1)
    await bench.start(prof)

    edges = await bench.run(
        [beat(0)] + beats(1) + [beat(start=3)] + beats(2) + [beat(7, commit=two)] + beats(2) +
        [beat(width + 2)] + beats(3) + idles(9) + [beat(0, commit=prof)] + [beat(end=4)] + beats(9))
    await bench.drain()
    cut = bench.out_for(edges[5])
    assert cut["abort"] and cut["sop"] and cut["ers"] == [1] * width
    rejected = bench.out_for(edges[8])
    assert rejected["abort"] and rejected["rej"] and rejected["ers"] == [1] * width
    for edge in edges[9:12]:
        assert not any(bench.out_for(edge)["ers"]) and not bench.out_for(edge)["mark_err"]
    opened = bench.out_for(edges[21])
    assert opened["sop"] and opened["ers"] == [1] * width
    assert bench.out_for(edges[22])["ers"] == lanes(width, (0, 4))
    _, sets = bench.runs_for(edges[-1])
    assert sets[0]["ers"]["rho"] == min(width + 5, RHO_SAT) and sets[0]["run_cnt"] == 1
    assert sum(bench.outputs[edge]["ers_valid"] for edge in bench.outputs) == 1


@cocotb.test()
async def burst_reset(dut):
    """rst_n closes an open burst, so an end mark in the first beat after it is a marker error."""
    bench = Bench(dut, seed=35)
    width = bench.width
    prof = bench.profile(0x61, ers_max=4)
    await bench.start(prof)
    edges = await bench.run([beat(0, start=2)] + beats(3))
    assert bench.out_for(edges[0])["ers"] == lanes(width, (2, width - 1))

    await bench.reset(prof)
    held = beat(0, end=5)
    edges = await bench.run([held] * 3 + beats(10))
    await bench.drain()
    first = bench.out_for(edges[2])
    assert first["valid"] and first["mark_err"] and not any(first["ers"])
    _, sets = bench.runs_for(edges[-1])
    assert sets[0]["ers"]["rho"] == 0


@cocotb.test()
async def header_marks(dut):
    """Marked header symbols take confidence 0 under ers_max above zero, and never erasures."""
    bench = Bench(dut, seed=36)
    width = bench.width
    m = bench.m
    bench.hbank_valid = 0b01
    syms = min(63, 2 * width + 3)
    tail = syms % width
    bench.model.hbank_syms = (syms, 7)
    header_beats = (syms + width - 1) // width
    marked = bench.profile(0x71, hbank=1, ers_max=5)
    plain = bench.profile(0x72, hbank=1)
    await bench.start(marked)

    def header_stims(commit=None):
        # marks on symbols 2 to 6 and on the last header symbol, that burst running past it
        # into the payload block that opens in the header's last beat
        return ([beat(0, kind=KIND_HEADER, start=2, end=6, commit=commit)] +
                beats(header_beats - 2) + [beat(tail, start=tail - 1)] + [beat(end=3)] +
                beats(10) + idles(14))

    for prof in (marked, plain):
        commit = None if prof is marked else plain
        edges = await bench.run(header_stims(commit))
        opening = bench.out_for(edges[0])
        closing = bench.out_for(edges[header_beats - 1])
        assert opening["sop_kind"] == KIND_HEADER and closing["eop_kind"] == KIND_HEADER
        assert closing["sop"] and closing["sop_kind"] == KIND_PAYLOAD
        assert not any(opening["ers"]) and not any(closing["ers"][:tail])
        if prof.ers_max:
            for lane in range(2, 7):
                assert sym_conf(opening, lane, m) == 0
            assert sym_conf(closing, tail - 1, m) == 0
            assert closing["ers"][tail:] == [1] * (width - tail)
        else:
            assert not any(closing["ers"])
    await bench.drain()


@cocotb.test()
async def runs_every_depth(dut):
    """A line burst gives every codeword of a block one run, single symbols give one codeword many."""
    bench = Bench(dut, seed=37)
    width = bench.width
    await bench.start(bench.profile(0x80))
    for ilv in (0, 1, 2):
        depth = 1 << ilv
        prof = bench.profile(0x81 + ilv, extra=ilv, ilv=ilv, t=8, ers_max=16)
        # 2t symbols of each codeword from its symbol 3
        stims, [(_, last, _)] = chain(width, [(prof.n << ilv, prof)], 5)
        place_mark(stims, "start", 5 + 3 * depth, width)
        place_mark(stims, "end", 5 + 3 * depth + 16 * depth - 1, width)
        edges = await bench.run(stims + idles(2))
        # six single symbols of codeword 0, a beat or more apart
        more, [(_, more_last, _)] = chain(width, [(prof.n << ilv, None)], 1)
        for index in range(1, 7):
            place_mark(more, "start", 1 + index * depth * width, width)
            place_mark(more, "end", 1 + index * depth * width, width)
        more_edges = await bench.run(more + idles(2))
        await bench.drain()

        got_ilv, sets = bench.runs_for(edges[last])
        assert got_ilv == ilv
        for slot in range(depth):
            assert sets[slot]["run_cnt"] == 1
            assert sets[slot]["ers"]["runs"][0] == {"start": 3, "len": 16}
            assert sets[slot]["ers"]["rho"] == 16
        got_ilv, sets = bench.runs_for(more_edges[more_last])
        assert got_ilv == ilv and sets[0]["run_cnt"] == ERS_RUNS + 1 and sets[0]["ers"]["rho"] == 6
        assert [run["start"] for run in sets[0]["ers"]["runs"]] == [
            index * width for index in range(1, ERS_RUNS + 1)]
        assert all(sets[slot]["ers"]["rho"] == 0 for slot in range(1, depth))
        assert [sets[slot]["entry"] for slot in range(depth)] == [
            (sets[0]["entry"] + slot) % QUEUE_DEPTH for slot in range(depth)]


BUILDS = {
    "large": dict(GF_M=10, BEAT_SYMS=48, N_MAX=1023),
    "small": dict(GF_M=8, BEAT_SYMS=16, N_MAX=255),
    "reduced": dict(GF_M=8, BEAT_SYMS=4, N_MAX=63),
}

# the other tests place strobes and marks for beats of 16 symbols or more
REDUCED_CASES = ["latency_and_confidence", "random_stream", "blocks_any_lane", "random_blocks",
                 "runs_every_depth", "header_under_depth", "header_bank_hold"]


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_rx_front(build):
    root = runner.ROOT
    params = BUILDS[build]
    sources = [
        runner.rtl("rtl/pkg/crs_pkg.sv"),
        runner.rtl("rtl/pkg/crs_gf_pkg.sv"),
        runner.rtl("rtl/rx/crs_rx_marks.sv"),
        runner.rtl("rtl/rx/crs_rx_runs.sv"),
        runner.rtl("rtl/rx/crs_rx_front.sv"),
        runner.rtl("rtl/chk/crs_rx_marks_chk.sv"),
        runner.rtl("rtl/chk/crs_rx_runs_chk.sv"),
        runner.rtl("rtl/chk/crs_rx_front_chk.sv"),
    ]
    runner.run(
        toplevel="crs_rx_front",
        test_module="test_rx_front",
        test_dir=HERE,
        sources=sources,
        # an absolute name replaces the runner's default build folder
        build_name=str(root / "build" / "front" / build),
        public="ports",
        parameters=params,
        testcase=REDUCED_CASES if build == "reduced" else None,
        extra_env={"CRS_N_MAX": str(params["N_MAX"])},
    )
