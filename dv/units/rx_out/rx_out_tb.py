"""Directed cocotb tests of crs_rx_out against beats predicted from the codeword list."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from common.reset import assert_before_clock
from units import crs_structs as cs

GF_M = int(os.environ["CRS_GF_M"])
W = int(os.environ["CRS_BEAT_SYMS"])
HDR_BITS_MAX = 384
# crs_hdr_desc_t, the header result in the same queue word
HDR_PAD = cs.width(cs.DESC) - cs.width(cs.PROFILE) - 5 - 9 - HDR_BITS_MAX
HDR_DESC = [
    ("prof", cs.PROFILE), ("fail", 1), ("rescued", 1), ("lowconf", 1), ("ers", cs.ERS_FLAGS),
    ("pad", HDR_PAD), ("corr_cnt", 9), ("mask", HDR_BITS_MAX),
]
ERS_KINDS = [{"drop": 0, "used": 0}, {"drop": 0, "used": 1}, {"drop": 1, "used": 0}]
OUT_LATENCY = 8
FETCH_LATENCY = 3
ILV_MAX = 4
ROWS = 1024

SLOT = [("lowconf", 1), ("timeout", 1), ("rescued", 1), ("uncorr", 1), ("corr_cnt", 9)]
USER = [
    ("mark_err", 1), ("eop_ers", (cs.ERS_FLAGS, 4)), ("eop_slot", (SLOT, 3)), ("abort_ilv", 2),
    ("eop_ilv", 2), ("overrun", 1), ("lowconf", 1), ("timeout", 1), ("rescued", 1), ("uncorr", 1),
    ("corr_cnt", 9), ("eop_tag", 8), ("eop_kind", 1), ("eop_idx", 6), ("eop", 1),
    ("abort_tag", 8), ("abort_kind", 1), ("abort", 1), ("sop_tag", 8), ("sop_kind", 1),
    ("sop_idx", 6), ("rej", 1), ("sop", 1), ("nodata", 1),
]


class Codeword:
    """A single codeword, or a block of I codewords sent symbol by symbol in turn."""

    def __init__(self, kind, tag, ilv=0):
        self.kind = kind
        self.tag = tag
        self.ilv = 0 if kind else ilv
        self.depth = 1 << self.ilv
        self.slots = []
        self.entry = None
        self.descs = []
        self.timeouts = []
        self.start_row = None
        self.start_index = None

    @property
    def desc(self):
        return self.descs[0] if self.descs else None

    @property
    def timeout(self):
        return self.timeouts[0] if self.timeouts else 0


class Stream:
    """Rows of the delay-buffer output with the codewords they carry."""

    def __init__(self, rng, first_row):
        self.rng = rng
        self.first_row = first_row
        self.rows = []
        self.pos = W
        self.open = None
        self.entries = []
        self.words = []

    def row_number(self, index):
        return (self.first_row + index) % ROWS

    def new_row(self):
        self.rows.append({
            "side": {"valid": 1, "mark_err": int(self.rng.random() < 0.1)},
            "symbols": [self.rng.randrange(1 << GF_M) for _ in range(W)],
            "abort_of": None,
        })
        self.pos = 0

    def slot(self):
        if self.pos == W:
            self.new_row()
        position = (len(self.rows) - 1, self.pos)
        self.pos += 1
        return position

    def idle(self, count):
        """Idle cycles; the ninth idle cycle of an open codeword aborts it."""
        for index in range(count):
            # an idle row still carries whatever the buffer held
            row = {"side": {"valid": 0}, "abort_of": None,
                   "symbols": [self.rng.randrange(1 << GF_M) for _ in range(W)]}
            if self.open is not None and index == 8:
                row["side"]["abort"] = 1
                row["abort_of"] = self.open
                self.open = None
            self.rows.append(row)
        self.pos = W

    def skip(self, count):
        for _ in range(count):
            self.slot()

    def strobe(self, kind, tag, rejected=False, ilv=0):
        row_index, idx = self.slot()
        self.pos -= 1
        side = self.rows[row_index]["side"]
        assert not side.get("sop") and not side.get("rej"), "two starts in one beat"
        side.update({"rej" if rejected else "sop": 1, "sop_idx": idx, "sop_kind": kind,
                     "sop_tag": tag, "sop_ilv": ilv})
        if self.open is not None:
            side["abort"] = 1
            self.rows[row_index]["abort_of"] = self.open
            self.open = None
        return row_index, idx

    def reject(self, kind, tag):
        self.strobe(kind, tag, rejected=True)
        self.slot()

    def codeword(self, n, kind=0, tag=None, length=None, overrun=False, gaps=None,
                 desc=None, timeout=0, ilv=0, side_ilv=None):
        """Opens a codeword of n symbols, or a block of I·n with ilv = log2 I; with `length`
        below that it stays open to be aborted. `side_ilv` puts another depth in the start
        row's sideband, as a header strobe under an interleaved profile does."""
        tag = self.rng.randrange(256) if tag is None else tag
        word = Codeword(kind, tag, ilv)
        row_index, _ = self.strobe(kind, tag, ilv=word.ilv if side_ilv is None else side_ilv)
        word.start_row = self.row_number(row_index)
        word.start_index = row_index
        self.words.append(word)
        gaps = gaps or {}
        count = word.depth * n
        length = count if length is None else length
        waiting = 0
        for offset in range(length):
            # idle cycles fall between beats, at the next row boundary
            waiting += gaps.get(offset, 0)
            if waiting and self.pos == W:
                self.idle(waiting)
                waiting = 0
            word.slots.append(self.slot())
        if length < count:
            self.open = word
            return word
        last_row, last_idx = word.slots[-1]
        side = self.rows[last_row]["side"]
        assert not side.get("eop"), "two ends in one beat"
        side.update({"eop": 1, "eop_idx": last_idx, "eop_overrun": int(overrun)})
        self.rows[last_row]["eop_of"] = word
        if not overrun:
            word.entry = len(self.entries)
            for slot in range(word.depth):
                if kind:
                    word.descs.append(desc or self.random_hdr_desc(word, n))
                else:
                    word.descs.append(desc if desc and slot == 0 else self.random_desc(word, n))
                word.timeouts.append(timeout if slot == 0 else 0)
                self.entries.append((word, slot))
        return word

    def random_desc(self, word, n, ncorr=None):
        if ncorr is None:
            ncorr = self.rng.randrange(min(cs.CORR_MAX, n) + 1)
        offsets = sorted(self.rng.sample(range(n), ncorr))
        if ncorr >= 2:
            offsets[0], offsets[-1] = 0, n - 1
        corr = [{"offset": o, "value": self.rng.randrange(1, 1 << GF_M)} for o in offsets]
        # entries above ncorr hold junk that must be ignored
        corr += [{"offset": self.rng.randrange(n), "value": self.rng.randrange(1, 1 << GF_M)}
                 for _ in range(cs.CORR_MAX - ncorr)]
        return {"prof": {"tag": word.tag, "n": n}, "fail": 0, "rescued": 0, "lowconf": 0,
                "ers": dict(self.rng.choice(ERS_KINDS)), "ncorr": ncorr, "corr": corr}

    def random_hdr_desc(self, word, n):
        """Changed bits over the header's symbols, which start at symbol 0."""
        bits = min(n * GF_M, HDR_BITS_MAX)
        mask = self.rng.getrandbits(bits)
        # flags in a header word must not reach the status
        return {"prof": {"tag": word.tag}, "fail": 0, "rescued": 0,
                "lowconf": self.rng.getrandbits(1), "ers": dict(self.rng.choice(ERS_KINDS)),
                "corr_cnt": bin(mask).count("1"), "mask": mask}

    # expected output
    def expected(self):
        beats = []
        for row in self.rows:
            symbols = list(row["symbols"])
            beats.append({"row": row, "symbols": symbols})
        for word, slot in self.entries:
            desc = word.descs[slot]
            if word.kind:
                if not word.timeout and not desc["fail"]:
                    for b in range(HDR_BITS_MAX):
                        if (desc["mask"] >> b) & 1:
                            row_index, idx = word.slots[b // GF_M]
                            beats[row_index]["symbols"][idx] ^= 1 << (b % GF_M)
                continue
            if desc["fail"] and not desc["rescued"]:
                continue
            for corr in desc["corr"][:desc["ncorr"]]:
                row_index, idx = word.slots[word.depth * corr["offset"] + slot]
                beats[row_index]["symbols"][idx] ^= corr["value"]
        result = []
        for beat in beats:
            row = beat["row"]
            side = row["side"]
            tvalid = int(side.get("valid", 0) or side.get("abort", 0))
            user = {}
            data = 0
            if tvalid:
                user["nodata"] = int(not side["valid"])
                user["mark_err"] = side.get("mark_err", 0)
                for name in ("sop", "rej", "sop_idx", "sop_kind", "sop_tag"):
                    user[name] = side.get(name, 0)
                if side.get("abort"):
                    user.update(abort=1, abort_kind=row["abort_of"].kind,
                                abort_tag=row["abort_of"].tag, abort_ilv=row["abort_of"].ilv)
                if side.get("eop"):
                    word = row["eop_of"]
                    user.update(eop=1, eop_idx=side["eop_idx"], eop_kind=word.kind,
                                overrun=side.get("eop_overrun", 0), eop_tag=word.tag,
                                eop_ilv=word.ilv)
                    if word.desc is not None and word.kind:
                        desc = word.desc
                        if word.timeout:
                            user.update(timeout=1)
                        else:
                            user.update(eop_tag=desc["prof"]["tag"], uncorr=desc["fail"],
                                        corr_cnt=0 if desc["fail"] else desc["corr_cnt"],
                                        lowconf=desc["lowconf"])
                    elif word.desc is not None:
                        desc = word.desc
                        uncorr = int(desc["fail"] and not desc["rescued"])
                        user.update(eop_tag=desc["prof"]["tag"], uncorr=uncorr,
                                    corr_cnt=0 if uncorr else desc["ncorr"],
                                    rescued=desc["rescued"], lowconf=desc["lowconf"],
                                    timeout=word.timeout)
                        user["eop_slot"] = [self.slot_status(word, slot)
                                            for slot in range(1, word.depth)]
                        user["eop_ers"] = [word.descs[slot]["ers"] for slot in range(word.depth)]
                if side["valid"]:
                    for j, symbol in enumerate(beat["symbols"]):
                        data |= symbol << (j * GF_M)
            result.append((tvalid, cs.pack(USER, user), data))
        return result

    @staticmethod
    def slot_status(word, slot):
        desc = word.descs[slot]
        uncorr = int(desc["fail"] and not desc["rescued"])
        return {"corr_cnt": 0 if uncorr else desc["ncorr"], "uncorr": uncorr,
                "rescued": desc["rescued"], "timeout": word.timeouts[slot],
                "lowconf": desc["lowconf"]}


class Bench:
    def __init__(self, dut, stream):
        self.dut = dut
        self.stream = stream
        self.fetched = set()
        self.results = {}
        # rows between a fetch and its start row, by entry
        self.leads = {}

    async def start(self):
        dut = self.dut
        await assert_before_clock(dut.rst_n)
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.drive_row(None)
        dut.queue_out_probe_live.value = 0
        dut.queue_out_probe_start_row.value = 0
        dut.queue_out_probe_ilv.value = 0
        dut.queue_out_fetch_valid_q.value = 0
        dut.queue_out_fetch_desc_q.value = 0
        dut.queue_out_fetch_timeout_q.value = 0
        dut.rst_n.value = 0
        dut.rst_edge_n.value = 0
        await Timer(5, unit="ns")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        dut.rst_edge_n.value = 1
        await FallingEdge(dut.clk)

    def drive_row(self, index):
        dut = self.dut
        if index is None or index >= len(self.stream.rows):
            dut.delay_out_valid_q.value = 0
            dut.delay_out_row_q.value = 0
            dut.delay_out_side_q.value = 0
            dut.delay_out_hard_q.value = 0
            return
        row = self.stream.rows[index]
        dut.delay_out_valid_q.value = 1
        dut.delay_out_row_q.value = self.stream.row_number(index)
        dut.delay_out_side_q.value = cs.pack(cs.ROW_SIDE, row["side"])
        word = 0
        for j, symbol in enumerate(row["symbols"]):
            word |= symbol << (j * GF_M)
        dut.delay_out_hard_q.value = word

    def serve_queue(self, cycle):
        """Probe answer for the entry shown and the one above it, and the fetch result three
        stages after a fetch."""
        dut = self.dut
        entry = int(dut.out_queue_probe_entry.value)
        entries = self.stream.entries
        live = start_row = ilv = 0
        for index in range(2):
            probe = entry + index
            if probe < len(entries) and probe not in self.fetched:
                word, _ = entries[probe]
                live |= 1 << index
                start_row |= word.start_row << (10 * index)
                ilv |= word.ilv << (2 * index)
        dut.queue_out_probe_live.value = live
        dut.queue_out_probe_start_row.value = start_row
        dut.queue_out_probe_ilv.value = ilv
        if int(dut.out_queue_fetch_valid.value):
            fetch = int(dut.out_queue_fetch_entry.value)
            assert fetch < len(entries) and fetch not in self.fetched, f"fetch of {fetch}"
            self.fetched.add(fetch)
            word, slot = entries[fetch]
            # the fetch was decided while row cycle - 1 was at the input
            self.leads[fetch] = word.start_index - (cycle - 1)
            self.results[cycle + FETCH_LATENCY] = (word, slot)
        result = self.results.pop(cycle, None)
        dut.queue_out_fetch_valid_q.value = int(result is not None)
        if result is not None:
            word, slot = result
            layout = HDR_DESC if word.kind else cs.DESC
            dut.queue_out_fetch_desc_q.value = cs.pack(layout, word.descs[slot])
            dut.queue_out_fetch_timeout_q.value = word.timeouts[slot]
        else:
            dut.queue_out_fetch_timeout_q.value = 0

    async def run(self):
        expected = self.stream.expected()
        total = len(self.stream.rows) + OUT_LATENCY + 4
        for cycle in range(total):
            self.drive_row(cycle)
            self.serve_queue(cycle)
            await FallingEdge(self.dut.clk)
            source = cycle + 1 - OUT_LATENCY
            tvalid = int(self.dut.m_axis_rx_tvalid.value)
            user = int(self.dut.m_axis_rx_tuser.value)
            if source < 0 or source >= len(expected):
                assert tvalid == 0, f"cycle {cycle}: beat without a row"
                continue
            want_valid, want_user, want_data = expected[source]
            assert tvalid == want_valid, f"row {source}: tvalid {tvalid}"
            if not want_valid:
                continue
            assert user == want_user, (f"row {source}: tuser {cs.unpack(USER, user)} "
                                       f"expected {cs.unpack(USER, want_user)}")
            data = int(self.dut.m_axis_rx_tdata.value)
            assert data == want_data, f"row {source}: data differs by {data ^ want_data:x}"
        assert self.fetched == set(range(len(self.stream.entries))), "entries left unfetched"
        for index, (word, slot) in enumerate(self.stream.entries):
            lead = self.leads[index]
            assert 0 <= lead <= ILV_MAX - 1, f"entry {index} fetched {lead} rows ahead"
            if all(other.depth == 1 for other in self.stream.words):
                assert lead == 0, f"entry {index} of single codewords fetched {lead} rows ahead"


async def check(dut, stream):
    bench = Bench(dut, stream)
    await bench.start()
    await bench.run()
    return bench


@cocotb.test()
async def split_rows_and_corrections(dut):
    """Back-to-back payload codewords sharing rows, with corrections at both ends of each,
    in the same beat as the neighbour's, plus idle gaps and symbols outside codewords."""
    rng = random.Random(1)
    stream = Stream(rng, first_row=1000)
    stream.idle(3)
    stream.skip(3)
    n = 11 * W + 5
    stream.codeword(n, tag=10)
    stream.codeword(n, tag=11, gaps={2 * W: 3, 5 * W + 1: 8})
    stream.codeword(n + 7, tag=12)
    stream.skip(W + 2)
    stream.codeword(n, tag=13)
    stream.idle(2)
    for index in range(6):
        stream.codeword(n + rng.randrange(W), tag=20 + index)
    await check(dut, stream)


@cocotb.test()
async def status_fields(dut):
    """Uncorrectable, rescued, timeout and low-confidence results, and an end tag taken from
    the descriptor."""
    rng = random.Random(2)
    stream = Stream(rng, first_row=5)
    n = 11 * W
    word = stream.codeword(n, tag=1)
    word.desc["fail"] = 1
    word = stream.codeword(n, tag=2)
    word.desc.update(fail=1, rescued=1)
    stream.codeword(n, tag=3, timeout=1)
    word = stream.codeword(n, tag=4)
    word.desc.update(lowconf=1)
    word.desc["prof"]["tag"] = 99
    word = stream.codeword(n, tag=5)
    word.desc["ncorr"] = cs.CORR_MAX
    word.desc["corr"] = [{"offset": 3 * j, "value": 1 + j} for j in range(cs.CORR_MAX)]
    stream.idle(1)
    await check(dut, stream)


@cocotb.test()
async def framing_cases(dut):
    """Aborts by a strobe, by a rejected strobe and by a gap, a header within one beat that
    aborts the open codeword in its own beat, an overrun header, and decodes around them."""
    rng = random.Random(3)
    stream = Stream(rng, first_row=300)
    n = 11 * W
    stream.codeword(n, tag=1)
    stream.codeword(n, tag=2, length=3 * W + 4)
    stream.codeword(n, tag=3)
    stream.codeword(n, tag=4, length=W)
    stream.reject(1, 77)
    stream.skip(W)
    stream.reject(0, 78)
    stream.skip(W)
    stream.codeword(n, tag=5, length=2 * W)
    stream.idle(9)
    stream.idle(2)
    stream.codeword(n, tag=6, length=W + 3)
    stream.skip(W - 3)
    stream.codeword(W // 2, kind=1, tag=7)
    stream.skip(W // 2)
    stream.codeword(W // 2, kind=1, tag=8, overrun=True)
    stream.skip(W // 2)
    stream.codeword(W, kind=1, tag=9)
    stream.codeword(n, tag=10)
    stream.idle(3)
    await check(dut, stream)


@cocotb.test()
async def reset_then_passthrough(dut):
    """Rows outside every codeword leave unchanged after an rst_n that came while a decoded
    codeword with corrections was open, so nothing of that codeword survives the reset."""
    rng = random.Random(4)
    stream = Stream(rng, first_row=40)
    n = 11 * W
    for tag in (1, 2):
        word = stream.codeword(n, tag=tag)
        word.desc.update(fail=0, rescued=0, ncorr=cs.CORR_MAX)
        word.desc["corr"] = [{"offset": j, "value": 1 + j} for j in range(cs.CORR_MAX)]
    bench = Bench(dut, stream)
    await bench.start()

    # stop in the middle of the second codeword, well after its descriptor arrived
    for cycle in range(11 + 5 + OUT_LATENCY):
        bench.drive_row(cycle)
        bench.serve_queue(cycle)
        await FallingEdge(dut.clk)

    dut.rst_n.value = 0
    dut.rst_edge_n.value = 0
    bench.drive_row(None)
    dut.queue_out_probe_live.value = 0
    dut.queue_out_probe_ilv.value = 0
    dut.queue_out_fetch_valid_q.value = 0
    dut.queue_out_fetch_timeout_q.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    dut.rst_edge_n.value = 1

    after = Stream(rng, first_row=700)
    after.skip(6 * W)
    await Bench(dut, after).run()


N_MAX = 255 if W == 16 else 1023


def block_length(rng, ilv):
    """A random n of the profile rules, 11·W ≤ n ≤ N_MAX and I·n ≤ 64·W."""
    return rng.randrange(11 * W, min(N_MAX, 64 * W >> ilv) + 1)


def ends_corrected(stream, word, n):
    """Every codeword of the block corrected at its first and last symbol at least."""
    rng = stream.rng
    word.descs = [stream.random_desc(word, n, ncorr=rng.randrange(2, cs.CORR_MAX + 1))
                  for _ in word.descs]


@cocotb.test()
async def blocks_on_any_lane(dut):
    """Two- and four-way blocks and single codewords back to back in split rows, each starting
    where the previous one ended, so blocks open on every lane class, with idle gaps, and every
    codeword corrected at its first and last symbol."""
    rng = random.Random(11)
    stream = Stream(rng, first_row=700)
    stream.idle(4)
    stream.skip(1)
    phase = 0
    for index, ilv in enumerate([2, 1, 2, 0, 2, 2, 1, 0, 2, 1, 1, 2]):
        n = block_length(rng, ilv)
        if ilv == 2:
            # open four-way blocks on lanes of every class in turn
            lane = 0 if stream.pos == W else stream.pos
            stream.skip((phase - lane) % 4)
            phase = (phase + 1) % 4
        gaps = {rng.randrange(n): rng.randrange(1, 5)} if index % 3 == 1 else None
        word = stream.codeword(n, tag=30 + index, ilv=ilv, gaps=gaps)
        ends_corrected(stream, word, n)
    stream.idle(2)
    bench = await check(dut, stream)
    lanes = {(word.depth, word.slots[0][1] % word.depth) for word in stream.words}
    assert {(4, r) for r in range(4)} <= lanes, lanes


@cocotb.test()
async def block_status(dut):
    """Each codeword of a block keeps its own status in its slot (uncorrectable, rescued,
    timeout, low confidence, corrected count), slots above I stay zero, and a block with every
    correction slot used in every codeword is patched in full."""
    rng = random.Random(12)
    stream = Stream(rng, first_row=20)
    stream.idle(4)
    n = 11 * W + 1
    word = stream.codeword(n, tag=1, ilv=2)
    word.descs[0].update(lowconf=1)
    word.descs[0]["prof"]["tag"] = 99
    word.descs[1].update(fail=1)
    word.descs[2].update(fail=1, rescued=1)
    word.descs[3].update(fail=1)
    word.timeouts[3] = 1
    word = stream.codeword(n, tag=2, ilv=1)
    word.descs[0].update(fail=1)
    word.timeouts[1] = 1
    word = stream.codeword(n, tag=3, ilv=2)
    for desc in word.descs:
        desc["ncorr"] = cs.CORR_MAX
        desc["corr"] = [{"offset": 3 * j + (n - 3 * cs.CORR_MAX) * (j % 2),
                         "value": 1 + j} for j in range(cs.CORR_MAX)]
    word = stream.codeword(n, tag=4, ilv=2)
    for desc in word.descs:
        desc.update(fail=1)
    stream.codeword(n, tag=5)
    stream.idle(1)
    await check(dut, stream)


@cocotb.test()
async def block_aborts(dut):
    """Two- and four-way blocks aborted by a strobe, by a rejected strobe and by a ninth idle
    cycle, each followed at once by a block of another depth and tag, which decodes."""
    rng = random.Random(13)
    stream = Stream(rng, first_row=500)
    stream.idle(4)
    n = 11 * W + 3
    stream.codeword(n, tag=1, ilv=2, length=5 * W + 1)
    stream.codeword(n, tag=2, ilv=1, length=2 * W)
    stream.codeword(n, tag=3, ilv=0)
    stream.codeword(n, tag=4, ilv=2, length=3 * W)
    stream.idle(9)
    stream.idle(1)
    stream.codeword(n, tag=5, ilv=1, length=W + 5)
    stream.reject(0, 66)
    stream.skip(W)
    word = stream.codeword(n, tag=6, ilv=2)
    ends_corrected(stream, word, n)
    stream.codeword(n, tag=7, ilv=1, length=W + 7)
    word = stream.codeword(n, tag=8, ilv=1)
    ends_corrected(stream, word, n)
    stream.codeword(n, tag=9, ilv=2, length=4 * n - 1)
    word = stream.codeword(n, tag=10, ilv=0)
    ends_corrected(stream, word, n)
    stream.idle(2)
    await check(dut, stream)


@cocotb.test()
async def header_then_block(dut):
    """A header under an interleaved profile ends as a single codeword, and a four-way or
    two-way block that starts in the next row, whose entries are fetched right behind the
    header's, still meets every descriptor at its start row."""
    rng = random.Random(14)
    stream = Stream(rng, first_row=1020)
    stream.idle(4)
    n = 11 * W + 2
    for ilv, skip in ((2, 0), (1, 3), (2, 5)):
        stream.codeword(W // 2, kind=1, tag=40 + ilv, side_ilv=2)
        stream.skip(W // 2 + skip)
        word = stream.codeword(n, tag=50 + ilv + skip, ilv=ilv)
        ends_corrected(stream, word, n)
        stream.skip(W - stream.pos if stream.pos < W else 0)
        stream.idle(2)
    stream.idle(1)
    bench = await check(dut, stream)
    assert max(bench.leads.values()) == ILV_MAX - 1, bench.leads


@cocotb.test()
async def random_blocks(dut):
    """Random traffic of single codewords, two- and four-way blocks, headers under any depth,
    aborts by strobe, rejected strobe and idle cycles, and symbols outside codewords."""
    rng = random.Random(15)
    stream = Stream(rng, first_row=rng.randrange(1024))
    stream.idle(4)
    tag = 0
    while len(stream.rows) < 850:
        tag = (tag + 1) % 256
        choice = rng.random()
        ilv = rng.choice([0, 1, 2])
        n = block_length(rng, ilv)
        if choice < 0.1:
            stream.skip(W - stream.pos if stream.pos < W else 0)
            stream.codeword(rng.randrange(1, W + 1), kind=1, tag=tag, side_ilv=ilv)
            stream.skip(W - stream.pos if stream.pos < W else 0)
        elif choice < 0.2:
            stream.codeword(n, tag=tag, ilv=ilv, length=rng.randrange(W, 2 * W << ilv))
            if rng.random() < 0.3:
                stream.idle(9)
        elif choice < 0.25:
            stream.codeword(n, tag=tag, ilv=ilv, length=rng.randrange(W, 2 * W))
            stream.reject(0, tag)
            stream.skip(W)
        else:
            gaps = {rng.randrange(n): rng.randrange(1, 5)} if rng.random() < 0.3 else None
            word = stream.codeword(n, tag=tag, ilv=ilv, gaps=gaps)
            for slot, desc in enumerate(word.descs):
                desc["fail"] = int(rng.random() < 0.15)
                desc["rescued"] = int(desc["fail"] and rng.random() < 0.5)
                desc["lowconf"] = int(rng.random() < 0.1)
                word.timeouts[slot] = int(rng.random() < 0.1)
        if rng.random() < 0.3:
            stream.skip(rng.randrange(1, 2 * W))
    stream.idle(2)
    await check(dut, stream)


def full_desc(stream, word, n, slot):
    """CORR_MAX corrections over the whole codeword, its first and last symbol included."""
    desc = stream.random_desc(word, n, ncorr=cs.CORR_MAX)
    step = (n - 1) / (cs.CORR_MAX - 1)
    desc["corr"] = [{"offset": round(j * step), "value": stream.rng.randrange(1, 1 << GF_M)}
                    for j in range(cs.CORR_MAX)]
    return desc


@cocotb.test()
async def erasure_flags(dut):
    """Each codeword slot of an ending block reports its own erasure flags, also when it is
    uncorrectable, rescued or timed out, while headers, overruns and slots at or above I report
    none, and every beat carries its marker error."""
    rng = random.Random(16)
    stream = Stream(rng, first_row=900)
    stream.idle(3)
    n = 11 * W + 4
    word = stream.codeword(n, tag=1, ilv=2)
    for slot, kind in enumerate([1, 2, 1, 2]):
        word.descs[slot]["ers"] = dict(ERS_KINDS[kind])
    word.descs[0].update(fail=1)
    word.descs[1].update(fail=1, rescued=1)
    word.timeouts[0] = 1
    word.descs[3].update(fail=1)
    word = stream.codeword(n, tag=2, ilv=1)
    word.descs[0]["ers"] = dict(ERS_KINDS[2])
    word.descs[1]["ers"] = dict(ERS_KINDS[1])
    word.timeouts[0] = 1
    stream.skip(W - stream.pos if stream.pos < W else 0)
    stream.codeword(W // 2, kind=1, tag=3, side_ilv=2).descs[0]["ers"] = dict(ERS_KINDS[1])
    stream.skip(W // 2)
    stream.codeword(W // 2, kind=1, tag=4, overrun=True)
    stream.skip(W // 2)
    for kind in range(3):
        word = stream.codeword(n, tag=5 + kind)
        word.descs[0]["ers"] = dict(ERS_KINDS[kind])
        word.descs[0]["fail"] = int(kind == 1)
    for ilv in (1, 2, 2, 1, 0):
        word = stream.codeword(block_length(rng, ilv), tag=10 + ilv, ilv=ilv)
        for desc in word.descs:
            desc["fail"] = int(rng.random() < 0.3)
            desc["rescued"] = int(desc["fail"] and rng.random() < 0.5)
    for row in stream.rows:
        if row["side"]["valid"]:
            row["side"]["mark_err"] = int(rng.random() < 0.3)
    stream.idle(2)
    await check(dut, stream)


@cocotb.test()
async def many_corrections_split_rows(dut):
    """Blocks of every depth end and start in the same row with CORR_MAX corrections in every
    codeword, spread over the codeword from its first to its last symbol, so one row takes the
    corrections of two blocks, 2·I codewords."""
    rng = random.Random(17)
    stream = Stream(rng, first_row=100)
    stream.idle(4)
    stream.skip(3)
    for index, ilv in enumerate([2, 2, 1, 2, 0, 1, 1, 2, 0, 0, 2]):
        n = 11 * W + rng.randrange(W)
        word = stream.codeword(n, tag=60 + index, ilv=ilv)
        word.descs = [full_desc(stream, word, n, slot) for slot in range(word.depth)]
    stream.idle(2)
    await check(dut, stream)
