"""cocotb tests of crs_soft_queue with a scoreboard of entries and descriptors."""

import os
import random
from collections import defaultdict

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from common.reset import assert_before_clock
from units import crs_structs as cs

FETCH_LATENCY = 3
ANSWER_WINDOW = 6
CORR_LIMIT = int(os.environ.get("CRS_CORR_LIMIT", cs.CORR_MAX))
CORR_W = cs.width(cs.CORR)
HDR_BITS_MAX = 384
CNT_W = 9


def kept(desc):
    """The stored word: corrections from CORR_LIMIT on cleared, a header's bit count kept."""
    word = cs.pack(cs.DESC, desc)
    count = (word >> HDR_BITS_MAX) & ((1 << CNT_W) - 1)
    word &= ~(((1 << ((cs.CORR_MAX - CORR_LIMIT) * CORR_W)) - 1) << (CORR_LIMIT * CORR_W))
    word = (word & ~(((1 << CNT_W) - 1) << HDR_BITS_MAX)) | (count << HDR_BITS_MAX)
    return cs.unpack(cs.DESC, word)


def random_desc(rng):
    # one word in four is random in every bit, as a header result can be
    if rng.random() < 0.25:
        return cs.unpack(cs.DESC, rng.getrandbits(cs.width(cs.DESC)))
    ncorr = rng.randrange(cs.CORR_MAX + 1)
    desc = {
        "prof": {"tag": rng.randrange(256), "n": rng.randrange(1024), "k": rng.randrange(1024),
                 "t": rng.randrange(32), "eta": rng.randrange(8), "soft_en": rng.randrange(2),
                 "ers_max": rng.randrange(64)},
        "fail": rng.randrange(2),
        "rescued": rng.randrange(2),
        "lowconf": rng.randrange(2),
        "ers": {"drop": rng.randrange(2), "used": rng.randrange(2)},
        "ncorr": ncorr,
        "corr": [{"offset": rng.randrange(1024), "value": rng.randrange(1024)}
                 for _ in range(cs.CORR_MAX)],
    }
    return cs.unpack(cs.DESC, cs.pack(cs.DESC, desc))


class Entry:
    def __init__(self, start_row, kind, ilv=0):
        self.start_row = start_row
        self.kind = kind
        self.ilv = ilv
        self.hard = None
        self.merged = None
        self.claimed = False
        self.fetched = False
        self.fetch_sampled = False


class QueueBench:
    """Actions are scheduled by falling-edge index and sampled at the next rising edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.actions = defaultdict(list)
        self.entries = {}
        self.alloc_next = 0
        self.fetch_next = 0
        self.merges = []
        self.answers = []
        self.fetch_due = {}
        self.fetched = []
        self.fetch_next_applied = 0
        self.walked = {0: 0, 1: 0}

    async def start(self):
        await assert_before_clock(self.dut.rst_n)
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.dut.out_queue_probe_entry.value = 0
        self.dut.rst_n.value = 0
        await Timer(5, unit="ns")
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    def idle(self):
        dut = self.dut
        dut.front_queue_marks_q.value = 0
        dut.chien_queue_wr_valid_q.value = 0
        dut.chien_queue_wr_entry_q.value = 0
        dut.chien_queue_wr_desc_q.value = 0
        dut.soft_queue_claim_valid_q.value = 0
        dut.soft_queue_claim_entry_q.value = 0
        dut.soft_queue_merge_valid_q.value = 0
        dut.soft_queue_merge_q.value = 0
        dut.hdr_queue_claim_valid_q.value = 0
        dut.hdr_queue_claim_entry_q.value = 0
        dut.hdr_queue_merge_valid_q.value = 0
        dut.hdr_queue_merge_q.value = 0
        dut.out_queue_fetch_valid.value = 0
        dut.out_queue_fetch_entry.value = 0

    # scheduling
    def at(self, cycle, action, *args):
        assert all(action != other for other, _ in self.actions[cycle]), \
            f"two {action} actions at cycle {cycle} share one port"
        self.actions[cycle].append((action, args))

    def free(self, cycle, action):
        return all(action != other for other, _ in self.actions[cycle])

    def alloc(self, cycle, start_row=None, kind=0, overrun=False, ilv=0):
        """Returns the first entry the front end would allocate, or None for an overrun. A
        payload block under depth 2**ilv takes that many entries, a header one."""
        if start_row is None:
            start_row = self.rng.randrange(1024)
        entry = None if overrun else self.alloc_next
        if not overrun:
            count = 1 if kind else 1 << ilv
            self.alloc_next = (self.alloc_next + count) % cs.QUEUE_DEPTH
        self.at(cycle, "alloc", entry, start_row, kind, overrun, ilv)
        return entry

    def block(self, cycle, ilv, start_row=None):
        """Entries of one payload block, codeword 0 first."""
        first = self.alloc(cycle, start_row=start_row, ilv=ilv)
        return [(first + slot) % cs.QUEUE_DEPTH for slot in range(1 << ilv)]

    def hard(self, cycle, entry, desc=None):
        desc = desc or random_desc(self.rng)
        self.at(cycle, "hard", entry, desc)
        return desc

    def claim(self, cycle, entry):
        self.at(cycle, "claim", entry)

    def merge(self, cycle, entry, desc=None):
        desc = desc or random_desc(self.rng)
        self.at(cycle, "merge", entry, desc)
        return desc

    def fetch(self, cycle):
        entry = self.fetch_next
        self.fetch_next = (self.fetch_next + 1) % cs.QUEUE_DEPTH
        self.at(cycle, "fetch", entry)
        return entry

    # driving
    def apply(self, action, args):
        dut = self.dut
        if action == "alloc":
            entry, start_row, kind, overrun, ilv = args
            marks = {"eop": 1, "eop_overrun": int(overrun), "eop_entry": entry or 0,
                     "eop_start_row": start_row, "eop_kind": kind, "valid": 1,
                     "row": self.rng.randrange(1024), "eop_prof": {"ilv": ilv}}
            dut.front_queue_marks_q.value = cs.pack(cs.MARKS, marks)
            if not overrun:
                depth = 1 if kind else 1 << ilv
                for slot in range(depth):
                    self.entries[(entry + slot) % cs.QUEUE_DEPTH] = Entry(
                        start_row, kind, 0 if kind else ilv)
        elif action == "hard":
            entry, desc = args
            dut.chien_queue_wr_valid_q.value = 1
            dut.chien_queue_wr_entry_q.value = entry
            dut.chien_queue_wr_desc_q.value = cs.pack(cs.DESC, desc)
            self.entries[entry].hard = desc
        elif action == "claim":
            (entry,) = args
            dut.soft_queue_claim_valid_q.value = 1
            dut.soft_queue_claim_entry_q.value = entry
            self.entries[entry].claimed = True
        elif action == "merge":
            entry, desc = args
            dut.soft_queue_merge_valid_q.value = 1
            dut.soft_queue_merge_q.value = cs.pack(cs.MERGE, {"entry": entry, "desc": desc})
            self.merges.append((self.cycle, entry, desc, self.entries.get(entry)))
        elif action == "fetch":
            (entry,) = args
            dut.out_queue_fetch_valid.value = 1
            dut.out_queue_fetch_entry.value = entry
            self.fetch_due[self.cycle + FETCH_LATENCY] = (entry, self.entries[entry])
            self.entries[entry].fetch_sampled = True
        elif action == "reset":
            dut.rst_n.value = 0
        elif action == "release":
            dut.rst_n.value = 1
        else:
            raise ValueError(action)

    async def run(self, cycles):
        for _ in range(cycles):
            self.idle()
            for action, args in self.actions.pop(self.cycle, []):
                self.apply(action, args)
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.observe()

    def drop_pending(self):
        """A reset discards the scheduled fetch results and unanswered merges."""
        self.fetch_due.clear()
        self.merges = self.merges[:len(self.answers)]
        self.entries.clear()
        self.alloc_next = 0
        self.fetch_next = 0

    # checking
    def observe(self):
        dut = self.dut
        ack = int(dut.queue_soft_merge_ack_q.value)
        drop = int(dut.queue_soft_merge_drop_q.value)
        assert not (ack and drop), f"cycle {self.cycle}: ack and drop together"
        if ack or drop:
            index = len(self.answers)
            assert index < len(self.merges), f"cycle {self.cycle}: answer without a merge"
            issued, entry, desc, record = self.merges[index]
            assert self.cycle - issued <= ANSWER_WINDOW, f"merge at {issued} answered late"
            self.answers.append("ack" if ack else "drop")
            if ack:
                assert record is not None and not record.fetched, \
                    f"cycle {self.cycle}: merge into entry {entry} acknowledged after its fetch"
                record.merged = desc
        for issued, _, _, _ in self.merges[len(self.answers):]:
            assert self.cycle - issued <= ANSWER_WINDOW, f"merge at {issued} not answered"

        valid = int(dut.queue_out_fetch_valid_q.value)
        due = self.fetch_due.pop(self.cycle, None)
        if due is None:
            assert valid == 0, f"cycle {self.cycle}: fetch result without a fetch"
            return
        assert valid == 1, f"cycle {self.cycle}: fetch result missing"
        entry, record = due
        got = cs.unpack(cs.DESC, int(dut.queue_out_fetch_desc_q.value))
        expected = record.merged if record.merged is not None else record.hard
        # an entry never written returns whatever the array holds
        if expected is not None:
            assert got == kept(expected), f"cycle {self.cycle}: descriptor of entry {entry}"
        timeout = int(dut.queue_out_fetch_timeout_q.value)
        expected_timeout = int(record.claimed and record.merged is None)
        assert timeout == expected_timeout, f"cycle {self.cycle}: timeout of entry {entry}"
        record.fetched = True
        self.fetched.append((entry, "merged" if record.merged is not None else "hard", timeout))

    async def sweep(self):
        """Steps the probe over every entry from 0, one a cycle, and returns the live entries."""
        live = []
        for entry in range(cs.QUEUE_DEPTH):
            self.dut.out_queue_probe_entry.value = entry
            await self.run(1)
            if int(self.dut.queue_out_probe_live.value) & 1:
                live.append(entry)
        return live

    def probe_expect(self, entry):
        record = self.entries.get(entry % cs.QUEUE_DEPTH)
        if record is None or record.fetch_sampled:
            return 0, None, None
        return 1, record.start_row, record.ilv

    async def walk(self, cycles):
        """Steps the probe as the output stage does, one entry up in the cycle of each fetch,
        and checks its answer before every edge against the entries as they were at the last
        edge."""
        for _ in range(cycles):
            self.idle()
            actions = self.actions.pop(self.cycle, [])
            fetches = sum(1 for action, _ in actions if action == "fetch")
            entry = (self.fetch_next_applied + fetches) % cs.QUEUE_DEPTH
            expected = [self.probe_expect(entry + index) for index in range(2)]
            for action, args in actions:
                self.apply(action, args)
            self.fetch_next_applied = entry
            self.dut.out_queue_probe_entry.value = entry
            await Timer(250, unit="ps")
            lives = int(self.dut.queue_out_probe_live.value)
            rows = int(self.dut.queue_out_probe_start_row.value)
            ilvs = int(self.dut.queue_out_probe_ilv.value)
            for index in range(2):
                live = (lives >> index) & 1
                row = (rows >> (10 * index)) & 0x3FF
                ilv = (ilvs >> (2 * index)) & 3
                probe = entry + index
                assert live == expected[index][0], \
                    f"cycle {self.cycle}: probe live of entry {probe}"
                if live:
                    assert (row, ilv) == expected[index][1:], \
                        f"cycle {self.cycle}: probe row and depth of entry {probe}"
            self.walked[lives & 1] += 1
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.observe()


async def fresh(dut, seed):
    bench = QueueBench(dut, seed)
    await bench.start()
    return bench


@cocotb.test()
async def alloc_hard_fetch_order(dut):
    """Entries wrap twice around the queue; each fetch returns its hard descriptor exactly
    three stages later, and the probe follows allocation and fetch."""
    bench = await fresh(dut, 3)
    count = 2 * cs.QUEUE_DEPTH + 40
    spacing = 11
    lag = 300
    for index in range(count):
        cycle = 5 + index * spacing
        entry = bench.alloc(cycle, start_row=(index * 37) % 1024, kind=0)
        # the hard result shares cycles with fetches of older entries
        bench.hard(cycle + 40 + (index % 3), entry)
        bench.fetch(cycle + lag + (index % 2))
        if index % 7 == 0:
            bench.alloc(cycle + 3, overrun=True)
    await bench.walk(5 + count * spacing + lag + 20)
    assert len(bench.fetched) == count
    assert min(bench.walked.values()) > 10, bench.walked


@cocotb.test()
async def merge_fetch_meeting(dut):
    """A merge before the fetch is returned, a merge in the fetch cycle or later is dropped,
    a hard result after a merge is discarded, and a hard write waiting for the port lands
    before a merge of the same entry."""
    bench = await fresh(dut, 5)
    entries = [bench.alloc(2 + index, start_row=index) for index in range(8)]
    for index, entry in enumerate(entries):
        if index not in (5, 6):
            bench.hard(20 + 11 * index, entry)

    # entry 0: merge two cycles before the fetch
    bench.merge(200, entries[0])
    # entry 1: merge and fetch in the same cycle
    bench.merge(215, entries[1])
    # entry 2: merge one cycle after the fetch
    bench.merge(231, entries[2])
    # entry 3: merge long after the fetch
    bench.merge(260, entries[3])
    # entry 4: merge one cycle before its fetch
    bench.merge(244, entries[4])
    # entry 5: merge first, hard result later is discarded
    bench.merge(150, entries[5])
    bench.hard(170, entries[5])
    # entry 6: hard write held by the fetch of entry 5, merge of the same entry behind it
    bench.hard(250, entries[6])
    bench.merge(251, entries[6])
    # entry 7: plain hard result

    bench.fetch(202)
    bench.fetch(215)
    bench.fetch(230)
    bench.fetch(240)
    bench.fetch(245)
    bench.fetch(250)
    bench.fetch(254)
    bench.fetch(270)
    await bench.run(300)

    outcome = {entry: kind for entry, kind, _ in bench.fetched}
    assert outcome == {0: "merged", 1: "hard", 2: "hard", 3: "hard", 4: "merged", 5: "merged",
                       6: "merged", 7: "hard"}, outcome
    assert bench.answers == ["ack", "ack", "drop", "drop", "ack", "ack", "drop"], bench.answers


@cocotb.test()
async def claim_and_timeout(dut):
    """Timeout is reported for a claimed entry without a merge, including one whose merge
    came too late, and never for unclaimed or merged entries."""
    bench = await fresh(dut, 7)
    entries = [bench.alloc(2 + index, start_row=index) for index in range(5)]
    for index, entry in enumerate(entries):
        bench.hard(20 + 11 * index, entry)
    bench.claim(80, entries[0])
    bench.claim(81, entries[1])
    bench.merge(90, entries[1])
    bench.claim(82, entries[3])
    bench.merge(151, entries[3])
    bench.merge(100, entries[4])
    for index in range(5):
        bench.fetch(120 + 10 * index)
    await bench.run(200)
    timeouts = {entry: timeout for entry, _, timeout in bench.fetched}
    assert timeouts == {0: 1, 1: 0, 2: 0, 3: 1, 4: 0}, timeouts
    assert bench.answers == ["ack", "ack", "drop"], bench.answers


@cocotb.test()
async def probe_walk(dut):
    """The probe steps as the output stage's does, with fetches in back-to-back cycles and
    idle spells that empty the queue, so entries are also allocated while probed. Its answer
    is checked before every edge."""
    bench = await fresh(dut, 17)
    cycle = 4
    for _ in range(300):
        cycle += bench.rng.choice([4, 5, 8, 40])
        for offset in range(2):
            entry = bench.alloc(cycle + offset, start_row=bench.rng.randrange(1024))
            bench.hard(cycle + offset + 2, entry)
            bench.fetch(cycle + offset + 10)
    await bench.walk(cycle + 30)
    assert len(bench.fetched) == 600
    assert min(bench.walked.values()) > 100, bench.walked


@cocotb.test()
async def random_traffic(dut):
    """Codewords end every 11 to 20 cycles, fetches follow in order, and claims and merges
    land at random times around the fetch, some in the fetch cycle."""
    bench = await fresh(dut, 9)
    cycle = 4
    last_merge = -100
    for _ in range(400):
        cycle += bench.rng.randrange(11, 21)
        entry = bench.alloc(cycle, start_row=bench.rng.randrange(1024),
                            kind=0)
        bench.hard(cycle + 100, entry)
        fetch_at = cycle + 400
        bench.fetch(fetch_at)
        if bench.rng.random() < 0.5:
            claim_at = cycle + bench.rng.randrange(5, 300)
            while not bench.free(claim_at, "claim"):
                claim_at += 1
            bench.claim(claim_at, entry)
        if bench.rng.random() < 0.5:
            merge_at = fetch_at + bench.rng.choice([-30, -3, -2, -1, 0, 0, 1, 2, 5])
            if merge_at - last_merge >= 8:
                bench.merge(merge_at, entry)
                last_merge = merge_at
    await bench.run(cycle + 420)
    assert len(bench.fetched) == 400
    kinds = {kind for _, kind, _ in bench.fetched}
    assert kinds == {"hard", "merged"}
    assert "drop" in bench.answers and "ack" in bench.answers


@cocotb.test()
async def reset_with_full_queue(dut):
    """A reset with every entry live, a merge in its holding register and a fetch in flight
    leaves no live entry, no fetch result and no merge answer; the queue then restarts at
    entry 0 with fresh descriptors."""
    bench = await fresh(dut, 13)
    for index in range(cs.QUEUE_DEPTH):
        entry = bench.alloc(2 + index, start_row=index)
        if index < 40:
            bench.hard(300 + 11 * index, entry)
            bench.claim(301 + 11 * index, entry)
    fetch_at = 800
    bench.fetch(fetch_at)
    bench.merge(fetch_at + 1, 100)
    bench.at(fetch_at + 2, "reset")
    bench.at(fetch_at + 5, "release")
    await bench.run(fetch_at + 2)
    assert bench.answers == []
    bench.drop_pending()
    await bench.run(11)
    live = await bench.sweep()
    assert live == [], f"entries {live} live after reset"

    start = bench.cycle + 2
    bench.merge(start, 0)
    bench.merge(start + 8, 200)
    entry = bench.alloc(start + 20, start_row=7)
    bench.hard(start + 40, entry)
    bench.fetch(start + 60)
    await bench.run(80)
    assert bench.answers == ["drop", "drop"], bench.answers
    assert bench.fetched and bench.fetched[-1] == (0, "hard", 0), bench.fetched


@cocotb.test()
async def block_entries(dut):
    """Two- and four-way blocks take consecutive entries at their end, codeword 0 first, each
    with the block's start row and depth, around the end of the queue; a header under an
    interleaved profile takes one. Hard results, claims and merges stay per entry, and the
    block's entries are fetched in consecutive cycles."""
    bench = await fresh(dut, 21)
    # start near the top of the queue so that blocks wrap
    for index in range(cs.QUEUE_DEPTH - 5):
        entry = bench.alloc(2 + index, start_row=index)
        bench.hard(20 + index, entry)
        bench.fetch(300 + index)
    await bench.walk(300 + cs.QUEUE_DEPTH)

    cycle = bench.cycle + 4
    plan = []
    depth = 1
    for index in range(60):
        # block ends are at least 11·I cycles apart
        cycle += 11 * depth + bench.rng.randrange(15)
        kind = int(index % 9 == 4)
        ilv = bench.rng.choice([0, 1, 2])
        if kind:
            first = bench.alloc(cycle, start_row=bench.rng.randrange(1024), kind=1, ilv=ilv)
            entries = [first]
        else:
            entries = bench.block(cycle, ilv, start_row=bench.rng.randrange(1024))
        for slot, entry in enumerate(entries):
            if kind:
                break
            bench.hard(cycle + 40 + 11 * slot, entry)
            if bench.rng.random() < 0.4:
                bench.claim(cycle + 60 + slot, entry)
        plan.append((cycle, entries))
        depth = len(entries)
    last_merge = -100
    for cycle, entries in plan:
        fetch_at = cycle + 200
        for slot, _ in enumerate(entries):
            bench.fetch(fetch_at + slot)
        for slot, entry in enumerate(entries):
            merge_at = fetch_at + bench.rng.choice([-40, -2, -1, 0, 1]) + slot
            if merge_at - last_merge >= 8 and bench.rng.random() < 0.5:
                bench.merge(merge_at, entry)
                last_merge = merge_at
    await bench.walk(plan[-1][0] + 240 - bench.cycle)
    fetched = len(bench.fetched) - (cs.QUEUE_DEPTH - 5)
    assert fetched == sum(len(entries) for _, entries in plan), fetched
    assert "ack" in bench.answers and "drop" in bench.answers
    depths = {len(entries) for _, entries in plan}
    assert depths == {1, 2, 4}, depths
