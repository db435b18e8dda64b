"""Chase engine: syndromes, lists, hard results and confidence rows in, claims and merges out."""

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

from chase_model import ErasureCodes, Field, erased_root_patterns  # noqa: E402
from chase_traffic import ErasureBuilder, Stream  # noqa: E402
from crs_structs import DESC, ERS_CTX, MERGE, ROW_SIDE, pack, unpack, width  # noqa: E402

CFG = json.loads(os.environ["CRS_CHASE_CFG"])
GF_M = CFG["GF_M"]
W = CFG["BEAT_SYMS"]
N_MAX = CFG["N_MAX"]
ETA_MAX = CFG["ETA_MAX"]
SEED = CFG["SEED"]
FIELD = Field(GF_M, CFG["GF_POLY"], CFG["FCR"])
CODES = ErasureCodes(GF_M, CFG["GF_POLY"], CFG["FCR"], W, N_MAX, ETA_MAX)
N_MIN = 11 * W
T_MAX = 16

LRS = [("offset", 10), ("hard", 10), ("second", 10), ("conf", 2)]
SIDE_W = width(ROW_SIDE)


def pack_list(items, layout, width):
    word = 0
    for index, item in enumerate(items):
        word |= pack(layout, item) << (index * width)
    return word


def pack_syms(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= int(value) << (index * bits)
    return word


class Bench:
    def __init__(self, dut, stream):
        self.dut = dut
        self.stream = stream
        self.ram = [dict(conf=[0] * W, side=dict()) for _ in range(1024)]
        self.claims = []
        self.merges = []
        self.returns = {}
        self.acks = {}
        self.stages = {}
        self.watch = []
        self.driven = {}
        self.reads = 0
        self.cycle = 0

    async def reset(self, clock=True):
        dut = self.dut
        if clock:
            await assert_before_clock(dut.rst_n)
            cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("ers_chase_valid_q", "ers_chase_forney_q", "ers_chase_gamma_q",
                     "ers_chase_ctx_q", "lrs_chase_valid_q", "lrs_chase_list_q",
                     "lrs_chase_clean_q", "lrs_chase_entry_q",
                     "chien_chase_valid_q", "chien_chase_entry_q", "chien_chase_desc_q",
                     "delay_chase_rd_ready_q", "delay_chase_rd_valid_q",
                     "delay_chase_rd_conf_q", "delay_chase_rd_side_q",
                     "queue_chase_merge_ack_q", "queue_chase_merge_drop_q"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1

    def schedule(self):
        events = {}
        for cw in self.stream.codewords:
            events.setdefault(cw.syn_at, []).append(("syn", cw))
            events.setdefault(cw.lrs_at, []).append(("lrs", cw))
            events.setdefault(cw.hard_at, []).append(("hard", cw))
        return events

    def set(self, name, value):
        """Writes a strobe only when it changes, to keep the bench cheap per cycle."""
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def drive(self, cycle, events):
        dut = self.dut
        syn = lrs = hard = None
        for kind, cw in events.get(cycle, []):
            if kind == "syn":
                syn = cw
            elif kind == "lrs":
                lrs = cw
            else:
                hard = cw
        self.set("ers_chase_valid_q", int(syn is not None))
        if syn is not None:
            dut.ers_chase_forney_q.value = pack_syms(syn.syn, GF_M)
            dut.ers_chase_gamma_q.value = pack_syms(syn.gamma, GF_M)
            ctx = dict(prof=syn.profile(), slot=syn.slot, entry=syn.entry,
                       start_row=syn.start % 1024)
            dut.ers_chase_ctx_q.value = pack(ERS_CTX, dict(hard=ctx, flags=syn.flags(),
                                                           ers=syn.ers()))
        self.set("lrs_chase_valid_q", int(lrs is not None))
        if lrs is not None:
            dut.lrs_chase_list_q.value = pack_list(lrs.lrs, LRS, 32)
            dut.lrs_chase_clean_q.value = pack_list(lrs.clean, LRS, 32)
            dut.lrs_chase_entry_q.value = lrs.entry
        self.set("chien_chase_valid_q", int(hard is not None))
        if hard is not None:
            dut.chien_chase_entry_q.value = hard.entry
            dut.chien_chase_desc_q.value = pack(DESC, dict(prof=hard.profile(), fail=int(hard.fail)))

        # rows enter the confidence array as they pass
        if cycle < len(self.stream.rows):
            row = self.stream.rows[cycle]
        else:
            row = dict(conf=[0] * W, side=dict())
        self.ram[cycle % 1024] = row

        self.set("delay_chase_rd_ready_q", int(cycle % 2 == 0))
        word = self.returns.pop(cycle, None)
        self.set("delay_chase_rd_valid_q", int(word is not None))
        if word is not None:
            dut.delay_chase_rd_conf_q.value = pack_syms(
                [pack_syms(r["conf"], 2) for r in word], 2 * W)
            dut.delay_chase_rd_side_q.value = pack_syms(
                [pack(ROW_SIDE, r["side"]) for r in word], SIDE_W)
        answer = self.acks.pop(cycle, None)
        self.set("queue_chase_merge_ack_q", int(answer == "ack"))
        self.set("queue_chase_merge_drop_q", int(answer == "drop"))

    def sample(self, cycle):
        dut = self.dut
        for name, handle in self.watch:
            if handle.value == 1:
                self.stages.setdefault(name, []).append(cycle)
        if dut.chase_delay_rd_valid.value == 1 and cycle % 2 == 0:
            row = dut.chase_delay_rd_row.value.to_unsigned()
            base = row & ~1
            self.returns[cycle + 2] = [self.ram[base], self.ram[base + 1]]
            self.reads += 1
        if dut.chase_queue_claim_valid_q.value == 1:
            self.claims.append((cycle, dut.chase_queue_claim_entry_q.value.to_unsigned()))
        if dut.chase_queue_merge_valid_q.value == 1:
            merge = unpack(MERGE, dut.chase_queue_merge_q.value.to_unsigned())
            self.merges.append((cycle, merge))
            self.acks[cycle + 2] = "ack"

    async def run(self, tail=1200, clock=True, until=None):
        """Runs the stream, or stops as soon as until(bench) holds and returns True."""
        await self.reset(clock)
        self.driven = {}
        events = self.schedule()
        last = max([cw.hard_at for cw in self.stream.codewords] + [len(self.stream.rows)])
        expected = sum(1 for cw in self.stream.codewords if cw.eligible and not cw.dropped)
        cycle = 0
        while cycle < last + tail:
            await RisingEdge(self.dut.clk)
            self.cycle = cycle
            self.drive(cycle, events)
            await ReadOnly()
            self.sample(cycle)
            if until is not None and until(self):
                await RisingEdge(self.dut.clk)
                return True
            if cycle > last and len(self.merges) >= expected and not self.acks:
                # a few more cycles for anything unexpected to show
                tail = min(tail, cycle - last + 40)
            cycle += 1
        await RisingEdge(self.dut.clk)
        return False

    def check(self):
        log = self.dut._log
        stream = self.stream
        eligible = [cw for cw in stream.codewords if cw.eligible]
        claimed = [entry for _, entry in self.claims]
        assert claimed == [cw.entry for cw in eligible], \
            f"claims {claimed}, expected {[cw.entry for cw in eligible]}"
        expected = [cw for cw in eligible if not cw.dropped]
        got = list(self.merges)
        assert len(got) == len(expected), f"{len(got)} merges for {len(expected)} contexts"
        slack = None
        rescued = 0
        for (cycle, merge), cw in zip(got, expected):
            want = stream.desc(cw)
            have = merge["desc"]
            assert merge["entry"] == cw.entry, f"merge for entry {merge['entry']}, expected {cw.entry}"
            for name in ("fail", "rescued", "lowconf", "ers", "ncorr"):
                assert have[name] == want[name], \
                    f"entry {cw.entry} ({cw.note}): {name} {have[name]}, expected {want[name]}"
            assert have["prof"] == want["prof"], f"entry {cw.entry}: profile {have['prof']}"
            corr = [(c["offset"], c["value"]) for c in have["corr"][:have["ncorr"]]]
            want_corr = [(c["offset"], c["value"]) for c in want["corr"]]
            assert corr == want_corr, f"entry {cw.entry} ({cw.note}): corrections {corr}, expected {want_corr}"
            assert all(c["offset"] == 0 and c["value"] == 0 for c in have["corr"][have["ncorr"]:])
            margin = stream.lock(cw) - cycle
            assert margin > 0, f"entry {cw.entry} merged {-margin} cycles after its lock"
            slack = margin if slack is None else min(slack, margin)
            rescued += want["rescued"]
        log.info("%d codewords, %d claimed, %d merged (%d rescued), %d dropped, lock slack %s",
                 len(stream.codewords), len(claimed), len(got), rescued,
                 len(eligible) - len(expected), slack)
        return slack


def new_stream(seed):
    rng = random.Random(seed)
    stream = Stream(FIELD, rng, W, ETA_MAX, CODES)
    return rng, stream, ErasureBuilder(FIELD, rng, ETA_MAX)


def any_n(rng):
    return rng.randint(N_MIN, N_MAX)


def padding(stream, rng, builder, cycles):
    """Good codewords and idle rows for about the given number of cycles."""
    target = len(stream.rows) + cycles
    while len(stream.rows) < target:
        if rng.random() < 0.5:
            stream.idle(rng.randint(1, 40))
        else:
            cw = builder.good(N_MIN + rng.randint(0, 8), rng.randint(1, T_MAX),
                              rng.randint(0, ETA_MAX), rng.randint(0, 1))
            stream.add(cw, split=rng.random() < 0.5)


@cocotb.test()
async def random_rescue(dut):
    """Bursts of one to four failures of random profile, rescuable or not, between quiet gaps."""
    rng, stream, builder = new_stream(SEED)
    stream.idle(4)
    for _ in range(CFG["BURSTS"]):
        burst = rng.randint(1, 4)
        for _ in range(burst):
            n = any_n(rng)
            t = rng.randint(1, T_MAX)
            eta = rng.randint(1, ETA_MAX)
            roll = rng.random()
            if roll < 0.6:
                cw = builder.rescuable(n, t, eta, rng.randint(1, eta))
            elif roll < 0.8:
                cw = builder.rescuable(n, t, eta, rng.randint(1, eta),
                                       filler_conf=rng.choice([0, 1]), low_conf=(0, 1))
            else:
                cw = builder.hopeless(n, t, eta)
            stream.add(cw, split=rng.random() < 0.6, idles=rng.randint(0, 8))
        padding(stream, rng, builder, 300 * burst)
    bench = Bench(dut, stream)
    await bench.run()
    bench.check()


@cocotb.test()
async def special_cases(dut):
    """Equal scores, a root on a flipped symbol, soft off, eta = 0, no candidate, small t."""
    rng, stream, builder = new_stream(SEED + 1)
    stream.idle(3)
    cases = [
        builder.tie(any_n(rng), rng.randint(2, T_MAX), ETA_MAX),
        builder.tie(any_n(rng), T_MAX, 2),
        builder.flip_root(any_n(rng), rng.randint(2, T_MAX), ETA_MAX),
        builder.rescuable(N_MAX, T_MAX, ETA_MAX, ETA_MAX),
        builder.rescuable(N_MIN, 1, 1, 1),
        builder.hopeless(any_n(rng), 2, ETA_MAX),
    ]
    soft_off = builder.rescuable(any_n(rng), 8, ETA_MAX, 2)
    soft_off.soft_en = 0
    eta_zero = builder.rescuable(any_n(rng), 8, 0, 1)
    for index, cw in enumerate(cases + [soft_off, eta_zero]):
        stream.add(cw, split=index % 2 == 0, idles=index % 3)
        padding(stream, rng, builder, 250)
    bench = Bench(dut, stream)
    await bench.run()
    notes = {cw.note: cw for cw in cases}
    assert notes["tie"].result is not None
    assert not soft_off.eligible and not eta_zero.eligible and soft_off.fail and eta_zero.fail
    bench.check()


@cocotb.test()
async def contexts_full(dut):
    """Six failures in a row: four contexts start, the fifth and sixth are claimed and dropped."""
    rng, stream, builder = new_stream(SEED + 2)
    stream.idle(2)
    burst = []
    for _ in range(6):
        cw = builder.rescuable(N_MIN + rng.randint(0, 20), rng.randint(4, T_MAX), ETA_MAX, 2)
        stream.add(cw, split=True)
        burst.append(cw)
    for cw in burst[4:]:
        cw.dropped = True
    padding(stream, rng, builder, 1200)
    late = builder.rescuable(any_n(rng), T_MAX, ETA_MAX, 3)
    stream.add(late)
    bench = Bench(dut, stream)
    await bench.run()
    bench.check()


@cocotb.test()
async def burst_budget(dut):
    """Four failures of the longest profile with eta = ETA_MAX, t = 16 and idle rows, then good ones."""
    rng, stream, builder = new_stream(SEED + 3)
    stream.idle(2)
    for _ in range(4):
        cw = builder.rescuable(N_MAX, T_MAX, ETA_MAX, rng.randint(1, ETA_MAX), filler_conf=1)
        stream.add(cw, split=True, idles=8)
    for _ in range(48):
        cw = builder.good(N_MAX, T_MAX, ETA_MAX, 1)
        stream.add(cw, split=True)
    bench = Bench(dut, stream)
    # internal strobes, for the cycle budget of the reference manual; a renamed one is skipped
    for name in ("pre_start", "pre_done", "fill_done", "lanes_done", "pass_grant", "u_win.start",
                 "u_win.solved", "u_win.walk_end", "u_win.send"):
        handle = dut
        try:
            for part in name.split("."):
                handle = getattr(handle, part)
        except AttributeError:
            continue
        bench.watch.append((name, handle))
    await bench.run()
    slack = bench.check()
    dut._log.info("smallest margin to the lock: %d cycles", slack)
    dut._log.info("pass grants %s", bench.stages.get("pass_grant"))
    for index, cw in enumerate(c for c in stream.codewords if c.eligible):
        times = {name: bench.stages[name][index] - cw.end for name in bench.stages
                 if name != "pass_grant" and index < len(bench.stages[name])}
        dut._log.info("codeword %d after its end row: hard result %d, %s, merge %d, lock %d",
                      index, cw.hard_at - cw.end, times, bench.merges[index][0] - cw.end,
                      stream.lock(cw) - cw.end)


def handle(dut, name):
    """An internal signal the test cannot do without."""
    for part in name.split("."):
        dut = getattr(dut, part)
    return dut


def burst_stream(seed, count):
    rng, stream, builder = new_stream(seed)
    stream.idle(2)
    for _ in range(count):
        n = rng.randint(N_MIN, N_MAX)
        cw = builder.rescuable(n, rng.randint(2, T_MAX), ETA_MAX, rng.randint(1, ETA_MAX))
        stream.add(cw, split=rng.random() < 0.5, idles=rng.randint(0, 4))
    padding(stream, rng, builder, 300 * count)
    return stream


@cocotb.test()
async def reset_in_flight(dut):
    """Resets during soft work, a confidence copy, a lane pass and a winner walk, each followed by clean traffic."""
    # the walk is stopped while its picker still holds two positions or more, so
    # one is left over whatever the next edge takes
    held = handle(dut, "u_win.held_events_q")

    def after_claim(cycles):
        return lambda bench: bool(bench.claims) and bench.cycle >= bench.claims[0][0] + cycles

    passing = handle(dut, "u_store.read_active_q")
    stops = [
        ("soft work", after_claim(20)),
        ("confidence copy", lambda bench: bench.reads == 3),
        ("lane pass", lambda bench: passing.value == 1),
        ("winner walk", lambda bench: bin(held.value.to_unsigned()).count("1") >= 2),
    ]
    clock = True
    for index, (name, until) in enumerate(stops):
        stream = burst_stream(SEED + 10 + 2 * index, 3)
        bench = Bench(dut, stream)
        stopped = await bench.run(clock=clock, until=until)
        clock = False
        assert stopped, f"the stream never reached the {name}"
        dut._log.info("reset during the %s at cycle %d", name, bench.cycle)

        # clean traffic after the reset, checked against the model
        clean = Bench(dut, burst_stream(SEED + 11 + 2 * index, 3))
        await clean.run(clock=False)
        clean.check()


def block_n(rng, depth):
    """A length that fits a block of the given depth, I n at most 64 W."""
    return rng.randint(N_MIN, min(N_MAX, 64 * W // depth))


@cocotb.test()
async def interleaved_rescue(dut):
    """Blocks of I = 1, 2 and 4 at any start lane, up to four failing codewords in each, between good ones."""
    rng, stream, builder = new_stream(SEED + 20)
    stream.idle(3)
    for _ in range(CFG["BURSTS"]):
        depth = rng.choice([1, 2, 4, 4])
        n = block_n(rng, depth)
        failures = rng.randint(1, depth)
        fail_at = set(rng.sample(range(depth), failures))
        t = rng.randint(1, T_MAX)
        eta = rng.randint(1, ETA_MAX)
        cws = []
        for slot in range(depth):
            roll = rng.random()
            if slot not in fail_at:
                cw = builder.good(n, t, eta, 1)
            elif roll < 0.6:
                cw = builder.rescuable(n, t, eta, rng.randint(1, eta))
            elif roll < 0.8:
                cw = builder.rescuable(n, t, eta, rng.randint(1, eta),
                                       filler_conf=rng.choice([0, 1]), low_conf=(0, 1))
            else:
                cw = builder.hopeless(n, t, eta)
            cws.append(cw)
        stream.add_block(cws, split=rng.random() < 0.7, idles=rng.randint(0, 8))
        padding(stream, rng, builder, 330 * failures)
    bench = Bench(dut, stream)
    await bench.run()
    bench.check()


@cocotb.test()
async def two_and_two(dut):
    """Two failing codewords at the end of one 2-way block and two at the start of the next."""
    rng, stream, builder = new_stream(SEED + 21)
    stream.idle(2)
    n = block_n(rng, 2)
    for _ in range(2):
        t = rng.randint(2, T_MAX)
        pair = [builder.rescuable(n, t, ETA_MAX, rng.randint(1, ETA_MAX)) for _ in range(2)]
        stream.add_block(pair, split=True, idles=rng.randint(0, 8))
    padding(stream, rng, builder, 1300)
    bench = Bench(dut, stream)
    await bench.run()
    bench.check()


@cocotb.test()
async def start_phases(dut):
    """Failing 4-way blocks from lanes of phase 1, 2 and 3, and a failing 2-way block from an odd
    lane, half of their codewords ties whose winner depends on every stored confidence."""
    rng, stream, builder = new_stream(SEED + 23)
    stream.idle(2)
    for depth, phase in ((4, 1), (4, 2), (4, 3), (2, 1)):
        n = block_n(rng, depth)
        t = rng.randint(2, T_MAX)
        cws = [builder.tie(n, t, ETA_MAX) if slot % 2 == 0 else
               builder.rescuable(n, t, ETA_MAX, rng.randint(1, ETA_MAX)) for slot in range(depth)]
        stream.add_block(cws, idles=rng.randint(0, 8), lane=rng.randrange(0, W, 4) + phase)
        padding(stream, rng, builder, 1300)
    bench = Bench(dut, stream)
    await bench.run()
    bench.check()


@cocotb.test()
async def block_budget(dut):
    """Four failing codewords in one 4-way block, eta = ETA_MAX and t = 16, the last hard result late."""
    rng, stream, builder = new_stream(SEED + 22)
    stream.idle(2)
    n = 64 * W // 4 if N_MAX >= 64 * W // 4 else N_MAX
    cws = [builder.rescuable(n, T_MAX, ETA_MAX, rng.randint(1, ETA_MAX), filler_conf=1)
           for _ in range(4)]
    # the block starts on the last lane, so it spans 65 rows, and has 8 idle rows
    stream.add_block(cws, idles=8, hard_delay=(217, 217), lane=W - 1)
    for _ in range(8):
        good = [builder.good(n, T_MAX, ETA_MAX, 1) for _ in range(4)]
        stream.add_block(good, split=True)
    bench = Bench(dut, stream)
    for name in ("fill_done", "lanes_done", "u_win.send"):
        bench.watch.append((name, handle(dut, name)))
    await bench.run()
    slack = bench.check()
    end = cws[0].end
    span = end - cws[0].start + 1
    dut._log.info("block of 4 x %d symbols over %d rows, smallest margin to the lock: %d cycles",
                  n, span, slack)
    for index, cw in enumerate(cws):
        dut._log.info("codeword %d after the block's end row: hard result %d, copy done %d, "
                      "search done %d, merge %d, lock %d", index, cw.hard_at - end,
                      bench.stages["fill_done"][0] - end, bench.stages["lanes_done"][index] - end,
                      bench.merges[index][0] - end, stream.lock(cw) - end)


def marked_failure(rng, builder, n, t, eta):
    """A failing codeword with marked symbols, its erasures used, dropped or crowded."""
    roll = rng.random()
    if roll < 0.5:
        rho = rng.randint(1, 2 * t - 2)
        return builder.erased(n, t, eta, rng.randint(1, eta), rho,
                              runs=rng.randint(1, min(4, rho)))
    if roll < 0.8:
        rho = rng.randint(2, 2 * t)
        runs = rng.choice([1, 2, 4, 5, 6])
        return builder.dropped(n, t, eta, rng.randint(1, eta), rho, runs=min(runs, rho))
    return builder.crowded(n, t, eta, 2 * t - 2, rng.randint(2, 4))


def erased_root_case(builder):
    """A failing codeword with erasures near 2t and a pattern whose root falls on an erasure."""
    for _ in range(500):
        cw = builder.crowded(N_MIN, T_MAX, ETA_MAX, 2 * T_MAX - 2, 2)
        code = CODES.code(cw.n, cw.t)
        erasures = [j for j, bit in enumerate(cw.marks) if bit]
        if code.decode_errata(cw.recv, erasures).ok:
            continue
        order = [j for j in sorted(range(cw.n), key=lambda j: (cw.conf[j], j))
                 if not cw.marks[j]][:cw.eta]
        if erased_root_patterns(code, cw.recv, cw.second, order, erasures):
            return cw
    raise AssertionError("no codeword with a root on an erasure")


def erased_roots(stream):
    """Codewords of the stream whose model decode rejects a pattern for a root on an erasure."""
    count = 0
    for cw in stream.codewords:
        if cw.eligible and cw.plan.used:
            clean = [item["offset"] for item in cw.clean[:cw.eta]]
            count += bool(erased_root_patterns(CODES.code(cw.n, cw.t), cw.recv, cw.second,
                                               clean, cw.plan.erasures))
    return count


def outcomes(stream):
    kinds = {}
    for cw in stream.codewords:
        if cw.eligible:
            key = ("used" if cw.plan.used else "dropped" if cw.plan.dropped else "plain",
                   "rescued" if cw.result is not None else "failed")
            kinds[key] = kinds.get(key, 0) + 1
    return kinds


@cocotb.test()
async def erasure_rescue(dut):
    """Failures with marked symbols at I = 1: erasures used and rescued from the unmarked list,
    erasures dropped and rescued by flipping marked symbols, and erasures near 2t."""
    rng, stream, builder = new_stream(SEED + 30)
    stream.idle(3)
    for _ in range(CFG["BURSTS"] + 4):
        burst = rng.randint(1, 4)
        for _ in range(burst):
            n = any_n(rng)
            t = rng.randint(2, T_MAX)
            eta = rng.randint(1, ETA_MAX)
            if rng.random() < 0.85:
                cw = marked_failure(rng, builder, n, t, eta)
            else:
                cw = builder.rescuable(n, t, eta, rng.randint(1, eta))
            stream.add(cw, split=rng.random() < 0.6, idles=rng.randint(0, 8))
        padding(stream, rng, builder, 300 * burst)
    for _ in range(2):
        stream.add(erased_root_case(builder), split=True)
        padding(stream, rng, builder, 300)
    bench = Bench(dut, stream)
    await bench.run()
    bench.check()
    kinds = outcomes(stream)
    dut._log.info("outcomes %s, %d with an erased root", kinds, erased_roots(stream))
    assert kinds.get(("used", "rescued")) and kinds.get(("dropped", "rescued"))
    assert erased_roots(stream)


@cocotb.test()
async def erasure_blocks(dut):
    """Blocks of I = 2 and 4 whose failing codewords carry marked symbols, between good ones."""
    rng, stream, builder = new_stream(SEED + 31)
    stream.idle(3)
    for _ in range(CFG["BURSTS"] + 1):
        depth = rng.choice([2, 4, 4])
        n = block_n(rng, depth)
        t = rng.randint(2, T_MAX)
        eta = rng.randint(1, ETA_MAX)
        fail_at = set(rng.sample(range(depth), rng.randint(1, depth)))
        cws = [marked_failure(rng, builder, n, t, eta) if slot in fail_at else
               builder.good(n, t, eta, 1) for slot in range(depth)]
        stream.add_block(cws, split=rng.random() < 0.7, idles=rng.randint(0, 8))
        padding(stream, rng, builder, 330 * len(fail_at))
    bench = Bench(dut, stream)
    await bench.run()
    bench.check()
    dut._log.info("outcomes %s", outcomes(stream))


@cocotb.test()
async def erasure_budget(dut):
    """Four failing codewords with erasures near 2t in one 4-way block, eta = ETA_MAX and
    t = 16, the last hard result late."""
    rng, stream, builder = new_stream(SEED + 32)
    stream.idle(2)
    n = 64 * W // 4 if N_MAX >= 64 * W // 4 else N_MAX
    cws = [builder.erased(n, T_MAX, ETA_MAX, rng.randint(1, ETA_MAX), 2 * T_MAX - 4 + slot % 2,
                          runs=rng.randint(1, 4))
           for slot in range(4)]
    stream.add_block(cws, idles=8, hard_delay=(217, 217), lane=W - 1)
    for _ in range(8):
        good = [builder.good(n, T_MAX, ETA_MAX, 1) for _ in range(4)]
        stream.add_block(good, split=True)
    bench = Bench(dut, stream)
    for name in ("pre_done", "fill_done", "lanes_done", "u_win.send"):
        bench.watch.append((name, handle(dut, name)))
    await bench.run()
    slack = bench.check()
    end = cws[0].end
    dut._log.info("block of 4 x %d symbols, rho %s, smallest margin to the lock: %d cycles",
                  n, [cw.plan.rho for cw in cws], slack)
    for index, cw in enumerate(cws):
        dut._log.info("codeword %d after the block's end row: hard result %d, contributions %d, "
                      "copy done %d, search done %d, merge %d, lock %d", index, cw.hard_at - end,
                      bench.stages["pre_done"][index] - end, bench.stages["fill_done"][0] - end,
                      bench.stages["lanes_done"][index] - end, bench.merges[index][0] - end,
                      stream.lock(cw) - end)
