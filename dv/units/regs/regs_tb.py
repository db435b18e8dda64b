"""cocotb tests of crs_regs against the cycle model in regs_model."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

import regs_model as rm
from common.reset import assert_before_clock

CLK_NS = 10


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.build_name = os.environ["CRS_REGS_BUILD"]
        self.build = rm.BUILDS[self.build_name]
        self.reset_prof = rm.RESET_PROFILES[self.build_name]
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.model = rm.RegsModel(self.build, self.reset_prof)
        self.history = []
        self.evt_mode = "off"
        self.evt_queue = []
        self.status_inputs_random = False
        self.apb = None

    @classmethod
    async def create(cls, dut):
        tb = cls(dut)
        await tb.start()
        return tb

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.rst_edge_n.value = 0
        dut.dp_rst_edge_n.value = 0
        dut.out_regs_evt_valid_q.value = 0
        dut.out_regs_evt_q.value = 0
        dut.front_regs_cur_tag_q.value = 0
        dut.front_regs_pend_q.value = 0
        dut.enc_regs_cur_tag_q.value = 0
        dut.enc_regs_pend_q.value = 0
        await assert_before_clock(dut.rst_n)
        Clock(dut.clk, CLK_NS, unit="ns").start()
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "apb"), dut.clk, seednum=1)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        for _ in range(2):
            await RisingEdge(dut.clk)
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.drive_inputs())
        for _ in range(4):
            await RisingEdge(dut.clk)
        await self.release()
        dut.dp_rst_edge_n.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)

    # resets, shaped as crs_reset_sync shapes them
    async def assert_reset(self):
        await RisingEdge(self.dut.clk)
        await Timer(2, unit="ns")
        self.dut.rst_n.value = 0
        await RisingEdge(self.dut.clk)
        self.dut.rst_edge_n.value = 0

    async def release(self):
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.rst_edge_n.value = 1

    # rst_n of the datapaths, seen here only through its edge-aligned copy
    async def assert_datapath_reset(self):
        await RisingEdge(self.dut.clk)
        self.dut.dp_rst_edge_n.value = 0

    async def release_datapath(self):
        await RisingEdge(self.dut.clk)
        self.dut.dp_rst_edge_n.value = 1

    # receive output events and datapath status
    def random_event(self):
        rng = self.rng
        fields = {}
        if rng.random() < 0.05:
            kind = rng.getrandbits(1)
            fields.update(nodata=1, abort=1, abort_kind=kind, abort_tag=rng.getrandbits(8),
                          abort_ilv=0 if kind else rng.randrange(3))
            return fields
        fields["mark_err"] = int(rng.random() < 0.1)
        start = rng.random()
        if start < 0.3:
            fields.update(sop=1, sop_idx=rng.randrange(self.build["BEAT_SYMS"]),
                          sop_kind=rng.getrandbits(1), sop_tag=rng.getrandbits(8))
        elif start < 0.45:
            fields.update(rej=1, sop_idx=rng.getrandbits(6), sop_kind=rng.getrandbits(1),
                          sop_tag=rng.getrandbits(8))
        if rng.random() < 0.2:
            kind = rng.getrandbits(1)
            fields.update(abort=1, abort_kind=kind, abort_tag=rng.getrandbits(8),
                          abort_ilv=0 if kind else rng.randrange(3))
        if rng.random() < 0.6:
            kind = rng.getrandbits(1)
            ilv = 0 if kind else rng.choice((0, 0, 1, 2))
            codewords = [self.random_status(kind) for _ in range(1 << ilv)]
            fields.update(eop=1, eop_idx=rng.randrange(self.build["BEAT_SYMS"]), eop_kind=kind,
                          eop_tag=rng.getrandbits(8), eop_ilv=ilv,
                          overrun=int(kind == 1 and rng.random() < 0.2), **codewords[0])
            # slots past the block's I are zero, and now and then not, which must not count
            slots = codewords[1:]
            while len(slots) < rm.ILV_MAX - 1:
                junk = rng.random() < 0.1
                slots.append(self.random_status(kind) if junk else {})
            fields["slots"] = slots
            fields["ers"] = [self.random_ers() if kind == 0 and index < 1 << ilv else
                             self.junk_ers() for index in range(rm.ILV_MAX)]
        else:
            # erasure flags without an end must not count
            fields["ers"] = [self.junk_ers() for _ in range(rm.ILV_MAX)]
        return fields

    def random_ers(self):
        """(used, drop) of one payload codeword."""
        return self.rng.choice([(0, 0), (0, 0), (1, 0), (0, 1)])

    def junk_ers(self):
        if self.rng.random() < 0.1:
            return (self.rng.getrandbits(1), self.rng.getrandbits(1))
        return (0, 0)

    def random_status(self, kind):
        rng = self.rng
        uncorr = int(rng.random() < 0.25)
        corr = rng.randrange(512) if rng.random() < 0.2 else rng.randrange(22)
        return dict(corr_cnt=corr, uncorr=uncorr, rescued=int(not uncorr and rng.random() < 0.2),
                    timeout=int(rng.random() < 0.15),
                    lowconf=int(kind == 1 and rng.random() < 0.2))

    async def drive_inputs(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if self.evt_queue:
                valid, fields = self.evt_queue.pop(0)
            elif self.evt_mode == "random" and self.rng.random() < 0.8:
                valid, fields = 1, self.random_event()
            else:
                valid, fields = 0, None
            if valid:
                dut.out_regs_evt_q.value = rm.tuser_pack(fields)
            else:
                # fields of an invalid beat must be ignored
                dut.out_regs_evt_q.value = self.rng.getrandbits(rm.TUSER_W)
            dut.out_regs_evt_valid_q.value = valid
            if self.status_inputs_random and self.rng.random() < 0.2:
                dut.front_regs_cur_tag_q.value = self.rng.getrandbits(8)
                dut.front_regs_pend_q.value = self.rng.getrandbits(1)
                dut.enc_regs_cur_tag_q.value = self.rng.getrandbits(8)
                dut.enc_regs_pend_q.value = self.rng.getrandbits(1)

    # cycle checks against the model
    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            s = rm.Sample(
                rst_n=int(dut.rst_n.value), rst_edge_n=int(dut.rst_edge_n.value),
                dp_rst_edge_n=int(dut.dp_rst_edge_n.value),
                psel=int(dut.apb_psel.value), penable=int(dut.apb_penable.value),
                pwrite=int(dut.apb_pwrite.value), paddr=int(dut.apb_paddr.value),
                pwdata=int(dut.apb_pwdata.value), pstrb=int(dut.apb_pstrb.value),
                evt_valid=int(dut.out_regs_evt_valid_q.value), evt=int(dut.out_regs_evt_q.value),
                front_tag=int(dut.front_regs_cur_tag_q.value),
                front_pend=int(dut.front_regs_pend_q.value),
                enc_tag=int(dut.enc_regs_cur_tag_q.value),
                enc_pend=int(dut.enc_regs_pend_q.value))
            exp = self.model.step(s)
            got = dict(
                pready=int(dut.apb_pready.value),
                front_commit=int(dut.regs_front_commit_q.value),
                enc_commit=int(dut.regs_enc_commit_q.value),
                front_prof=rm.Profile.from_packed(int(dut.regs_front_prof_q.value)),
                enc_prof=rm.Profile.from_packed(int(dut.regs_enc_prof_q.value)),
                irq=int(dut.irq.value),
                hbank_valid=int(dut.regs_front_hbank_valid_q.value))
            want = dict(pready=exp.pready, front_commit=exp.front_commit,
                        enc_commit=exp.enc_commit, front_prof=exp.front_prof,
                        enc_prof=exp.enc_prof, irq=exp.irq, hbank_valid=0)
            if exp.access:
                got["pslverr"] = int(dut.apb_pslverr.value)
                want["pslverr"] = exp.pslverr
                if exp.prdata is not None:
                    got["prdata"] = int(dut.apb_prdata.value)
                    want["prdata"] = exp.prdata
            record = dict(cycle=len(self.history), sample=s, access=exp.access, **got)
            self.history.append(record)
            for key, value in want.items():
                assert got[key] == value, (
                    f"cycle {record['cycle']}: {key} is {got[key]}, model says {value} "
                    f"({s})")

    def mark(self):
        return len(self.history)

    def accesses(self, since, addr=None):
        return [r for r in self.history[since:]
                if r["access"] and (addr is None or r["sample"].paddr == addr)]

    def pulses(self, since, key):
        return [r["cycle"] for r in self.history[since:] if r[key]]

    # register access
    async def write(self, addr, data, strb=0xF, err=False):
        await self.apb.write(addr, data, strb=strb, error_expected=err)
        await RisingEdge(self.dut.clk)

    async def read(self, addr, err=False):
        value = await self.apb.read(addr, error_expected=err)
        await RisingEdge(self.dut.clk)
        return value

    async def set_shadow(self, prof):
        await self.write(rm.PROF_NK, prof.nk_word())
        await self.write(rm.PROF_CTL, prof.ctl_word())

    async def irq(self):
        await FallingEdge(self.dut.clk)
        return int(self.dut.irq.value)

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def all_registers(self):
        return {addr: await self.read(addr) for addr in rm.MAPPED}


@cocotb.test()
async def reset_values(dut):
    """Spec reset values, the first ready cycle and the release commit pulse."""
    tb = await Bench.create(dut)
    prof = tb.reset_prof
    b = tb.build
    limit = {name: rm.limit(b, name) for name in rm.LIMIT_DEFAULTS}
    expect = {
        rm.ID: 0xC5EC0000 | (b["GF_M"] << 8) | b["BEAT_SYMS"],
        rm.BUILD: (b["N_MAX"] | (b["ETA_MAX"] << 12) | (2 * limit["T_LIMIT"] << 16)
                   | (rm.ERS_RUNS << 24)),
        rm.LIMITS: (limit["ILV_LIMIT"] | limit["HDR_SEQS"] << 8 | limit["HDR_ROWS"] << 16
                    | limit["HDR_BITS"] << 23),
        rm.PROF_NK: prof.n | (prof.k << 16),
        rm.PROF_CTL: prof.t | (prof.tag << 24),
    }
    regs = await tb.all_registers()
    for addr, value in regs.items():
        assert value == expect.get(addr, 0), f"{addr:#x} reads {value:#x}"

    hist = tb.history
    released = next(r["cycle"] for r in hist if r["sample"].rst_n)
    ready = next(r["cycle"] for r in hist if r["pready"])
    edge_released = next(r["cycle"] for r in hist if r["sample"].rst_edge_n)
    assert all(not r["pready"] for r in hist if not r["sample"].rst_n)
    assert released + 1 == edge_released
    assert ready == edge_released + rm.READY_WAIT
    assert tb.pulses(0, "front_commit") == [edge_released + 1]
    assert tb.pulses(0, "enc_commit") == [edge_released + 1]
    for r in hist:
        assert r["front_prof"] == prof and r["enc_prof"] == prof


@cocotb.test()
async def access_types(dut):
    """RW read back, RO and WO behaviour, STATUS fields, W1C and irq."""
    tb = await Bench.create(dut)
    rng = tb.rng

    for addr, mask in rm.RW_MASK.items():
        for _ in range(12):
            value = rng.getrandbits(32)
            await tb.write(addr, value)
            assert await tb.read(addr) == value & mask

    before = await tb.all_registers()
    for addr in rm.RO:
        await tb.write(addr, rng.getrandbits(32))
    after = await tb.all_registers()
    for addr in rm.RO:
        assert after[addr] == before[addr], f"{addr:#x} changed by a write"
    for addr in rm.WO:
        assert after[addr] == 0

    # STATUS follows the datapath inputs
    for _ in range(10):
        fields = [rng.getrandbits(8), rng.getrandbits(1), rng.getrandbits(8), rng.getrandbits(1)]
        dut.front_regs_cur_tag_q.value = fields[0]
        dut.front_regs_pend_q.value = fields[1]
        dut.enc_regs_cur_tag_q.value = fields[2]
        dut.enc_regs_pend_q.value = fields[3]
        await RisingEdge(dut.clk)
        value = await tb.read(rm.STATUS)
        assert value == fields[0] | (fields[2] << 8) | (fields[1] << 16) | (fields[3] << 17)

    # each interrupt source, W1C of one bit at a time
    sources = [
        (rm.IRQ_UNCORR, dict(eop=1, uncorr=1)),
        (rm.IRQ_TIMEOUT, dict(eop=1, timeout=1)),
        (rm.IRQ_FRAMING, dict(abort=1)),
        (rm.IRQ_FRAMING, dict(rej=1, sop_idx=63)),
        (rm.IRQ_OVERRUN, dict(eop=1, eop_kind=1, overrun=1)),
        (rm.IRQ_MARKER, dict(mark_err=1)),
        (rm.IRQ_MARKER, dict(mark_err=1, sop=1, eop=1, eop_ilv=2)),
    ]
    await tb.write(rm.IRQ_ENABLE, rm.IRQ_ALL)
    for bit, fields in sources:
        tb.evt_queue.append((1, fields))
        await tb.idle(3)
        assert await tb.read(rm.IRQ_STATUS) == 1 << bit
        assert await tb.irq() == 1
        await tb.write(rm.IRQ_STATUS, rm.IRQ_ALL ^ (1 << bit))
        assert await tb.read(rm.IRQ_STATUS) == 1 << bit
        await tb.write(rm.IRQ_ENABLE, rm.IRQ_ALL ^ (1 << bit))
        assert await tb.irq() == 0
        await tb.write(rm.IRQ_ENABLE, rm.IRQ_ALL)
        assert await tb.irq() == 1
        await tb.write(rm.IRQ_STATUS, 1 << bit)
        assert await tb.read(rm.IRQ_STATUS) == 0
        assert await tb.irq() == 0


@cocotb.test()
async def byte_strobes(dut):
    """Every PSTRB pattern on every writable register."""
    tb = await Bench.create(dut)
    rng = tb.rng
    for addr, mask in rm.RW_MASK.items():
        for strb in range(16):
            before = await tb.read(addr)
            value = rng.getrandbits(32)
            await tb.write(addr, value, strb=strb)
            lanes = rm.strobe_mask(strb)
            assert await tb.read(addr) == ((before & ~lanes) | (value & lanes)) & mask

    # byte 0 off: no commit, no clear, no W1C, but the erasure counters clear from byte 1
    tb.evt_queue.append((1, dict(eop=1, eop_ilv=1, uncorr=1, abort=1, mark_err=1,
                                 ers=[(1, 0), (0, 1)])))
    await tb.idle(3)
    mark = tb.mark()
    await tb.write(rm.COMMIT, 0x3, strb=0xE)
    await tb.write(rm.CNT_CLEAR, rm.CNT_CLEAR_ALL, strb=0xC)
    await tb.write(rm.IRQ_STATUS, rm.IRQ_ALL, strb=0xE)
    assert not tb.pulses(mark, "front_commit") and not tb.pulses(mark, "enc_commit")
    assert await tb.read(rm.CNT_CW) == 2
    assert await tb.read(rm.CNT_ERS) == 1 and await tb.read(rm.CNT_ERS_DROP) == 1
    assert await tb.read(rm.IRQ_STATUS) == ((1 << rm.IRQ_UNCORR) | (1 << rm.IRQ_FRAMING)
                                            | (1 << rm.IRQ_MARKER))
    await tb.write(rm.CNT_CLEAR, rm.CNT_CLEAR_ALL, strb=0x2)
    assert await tb.read(rm.CNT_CW) == 2
    assert await tb.read(rm.CNT_ERS) == 0 and await tb.read(rm.CNT_ERS_DROP) == 0
    await tb.write(rm.CNT_CLEAR, rm.CNT_CLEAR_ALL, strb=0x1)
    await tb.write(rm.IRQ_STATUS, rm.IRQ_ALL, strb=0x1)
    assert await tb.read(rm.CNT_CW) == 0
    assert await tb.read(rm.IRQ_STATUS) == 0


@cocotb.test()
async def unmapped_addresses(dut):
    """Gaps, unaligned addresses and the holes of both H-bank windows complete with PSLVERR."""
    tb = await Bench.create(dut)
    rng = tb.rng
    tb.evt_mode = "random"
    addrs = [0x001, 0x002, 0x003, 0x00C, 0x012, 0x028, 0x02C, 0x031, 0x052, 0x056, 0x058,
             0x05C, 0x0FC, 0x100, 0x800, 0xFFC, 0x1030, 0x1002, 0x1600, 0x1818, 0x1FFC, 0x1FFF,
             0x2030, 0x2838, 0x2ABC, 0x2FFC, 0x3000, 0x3010, 0x3FFC, 0x3FFF]
    while len(addrs) < 60:
        addr = rng.randrange(1 << 14)
        if addr not in rm.MAPPED and not rm.hbank_mapped(addr):
            addrs.append(addr)
    before = await tb.all_registers()
    mark = tb.mark()
    for addr in addrs:
        assert await tb.read(addr, err=True) == 0
        await tb.write(addr, rng.getrandbits(32), strb=rng.randrange(16), err=True)
    tb.evt_mode = "off"
    await tb.idle(2)
    after = await tb.all_registers()
    for addr in (rm.PROF_NK, rm.PROF_CTL, rm.IRQ_ENABLE):
        assert after[addr] == before[addr]
    assert not tb.pulses(mark, "front_commit") and not tb.pulses(mark, "enc_commit")
    errors = [r for r in tb.accesses(mark) if r["pslverr"]]
    assert len(errors) == 2 * len(addrs)


def rule_cases(build):
    """Profiles at the edge of every commit rule, with the outcome the spec gives."""
    w = build["BEAT_SYMS"]
    n_min = 11 * w
    n_max = build["N_MAX"]
    eta_max = build["ETA_MAX"]
    p = rm.Profile
    cases = [
        ("n = 11W - 1", p(n=n_min - 1, k=n_min - 17, t=8), False),
        ("n = 11W", p(n=n_min, k=n_min - 16, t=8), True),
        ("n = 11W + 1", p(n=n_min + 1, k=n_min - 15, t=8), True),
        ("n = N_MAX", p(n=n_max, k=n_max - 32, t=16), True),
        ("n = N_MAX - 1", p(n=n_max - 1, k=n_max - 3, t=1), True),
        ("t = 0", p(n=n_min, k=n_min, t=0), False),
        ("t = 1", p(n=n_min, k=n_min - 2, t=1), True),
        ("t = 16", p(n=n_min, k=n_min - 32, t=16), True),
        ("t = 17", p(n=n_min + 40, k=n_min + 6, t=17), False),
        ("t = 31", p(n=n_max, k=n_max - 62, t=31), False),
        ("n - k = 2t + 1", p(n=n_min, k=n_min - 17, t=8), False),
        ("n - k = 2t - 1", p(n=n_min, k=n_min - 15, t=8), False),
        ("n - k = t", p(n=n_min, k=n_min - 8, t=8), False),
        ("k > n", p(n=n_min, k=n_min + 16, t=8), False),
        ("eta = ETA_MAX", p(n=n_min, k=n_min - 16, t=8, eta=eta_max), True),
        ("eta = ETA_MAX + 1", p(n=n_min, k=n_min - 16, t=8, eta=eta_max + 1), False),
        ("eta = 7", p(n=n_min, k=n_min - 16, t=8, eta=7), False),
        ("hbank 0", p(n=n_min, k=n_min - 16, t=8, hbank=1), False),
        ("hbank 1", p(n=n_min, k=n_min - 16, t=8, hbank=2), False),
        ("hbank 3", p(n=n_min, k=n_min - 16, t=8, hbank=3), False),
        ("soft on, tag 255", p(n=n_min, k=n_min - 16, t=8, soft_en=1, tag=255), True),
        ("n = 0", p(n=0, k=0, t=0), False),
        ("I = 2, n = N_MAX", p(n=n_max, k=n_max - 32, t=16, ilv=1), True),
        ("I = 2, n = 11W", p(n=n_min, k=n_min - 16, t=8, ilv=1), True),
        ("I = 4, n = 11W", p(n=n_min, k=n_min - 16, t=8, ilv=2), True),
        # n << 3 wraps to 128 in a 12-bit block length on the large build
        ("ilv = 3, n = 11W", p(n=n_min, k=n_min - 16, t=8, ilv=3), False),
        ("ilv = 3, n = N_MAX", p(n=n_max, k=n_max - 32, t=16, ilv=3), False),
        ("ers_max = 1, t = 1", p(n=n_min, k=n_min - 2, t=1, ers_max=1), True),
        ("ers_max = 2t, t = 1", p(n=n_min, k=n_min - 2, t=1, ers_max=2), True),
        ("ers_max = 2t + 1, t = 1", p(n=n_min, k=n_min - 2, t=1, ers_max=3), False),
        ("ers_max = 2t, t = 8", p(n=n_min, k=n_min - 16, t=8, ers_max=16), True),
        ("ers_max = 2t + 1, t = 8", p(n=n_min, k=n_min - 16, t=8, ers_max=17), False),
        ("ers_max = 2t, t = 16", p(n=n_max, k=n_max - 32, t=16, ers_max=32, ilv=1), True),
        ("ers_max = 2t + 1, t = 16", p(n=n_max, k=n_max - 32, t=16, ers_max=33), False),
        ("ers_max = 63, t = 16", p(n=n_max, k=n_max - 32, t=16, ers_max=63), False),
        ("ers_max = 0, t = 0", p(n=n_min, k=n_min, t=0, ers_max=0), False),
    ]
    block_max = rm.BLOCK_MAX_BEATS * w
    for ilv in (1, 2):
        # I·n = 64W where n allows it, and the next multiple of I above it
        n = block_max >> ilv
        if n <= n_max:
            cases.append((f"I·n = 64W, I = {1 << ilv}", p(n=n, k=n - 32, t=16, ilv=ilv), True))
        if n + 1 <= n_max:
            cases.append((f"I·n = 64W + {1 << ilv}", p(n=n + 1, k=n - 31, t=16, ilv=ilv), False))
        if n_max << ilv > block_max:
            cases.append((f"I = {1 << ilv}, n = N_MAX", p(n=n_max, k=n_max - 2, t=1, ilv=ilv),
                          False))
    if n_max < 1023:
        cases.append(("n = N_MAX + 1", p(n=n_max + 1, k=n_max - 31, t=16), False))
    else:
        cases.append(("n = 1023, t = 16", p(n=1023, k=991, t=16, eta=eta_max, soft_en=1), True))
    return cases


@cocotb.test()
async def commit_rules(dut):
    """Each commit rule at its edge: PSLVERR and no change on refusal, a pulse otherwise."""
    tb = await Bench.create(dut)
    front = enc = tb.reset_prof
    for index, (name, prof, ok) in enumerate(rule_cases(tb.build)):
        assert rm.profile_ok(prof, tb.build) == ok, name
        dirs = index % 3 + 1
        await tb.set_shadow(prof)
        mark = tb.mark()
        await tb.write(rm.COMMIT, dirs, err=not ok)
        await tb.idle(2)
        access = tb.accesses(mark, rm.COMMIT)
        assert len(access) == 1 and access[0]["pslverr"] == int(not ok), name
        done = access[0]["cycle"]
        if ok:
            front = prof if dirs & 1 else front
            enc = prof if dirs & 2 else enc
        assert tb.pulses(mark, "front_commit") == ([done + 1] if ok and dirs & 1 else []), name
        assert tb.pulses(mark, "enc_commit") == ([done + 1] if ok and dirs & 2 else []), name
        assert tb.history[-1]["front_prof"] == front, name
        assert tb.history[-1]["enc_prof"] == enc, name

    # naming no direction is no commit
    await tb.set_shadow(rm.Profile(n=0, k=0, t=0))
    mark = tb.mark()
    await tb.write(rm.COMMIT, 0)
    await tb.write(rm.COMMIT, 0xFFFFFFFC)
    await tb.idle(2)
    assert not tb.pulses(mark, "front_commit") and not tb.pulses(mark, "enc_commit")
    assert tb.model.cover["commit_refused"] > 10 and tb.model.cover["commit_ok"] > 5


@cocotb.test()
async def commit_timing(dut):
    """Pulse in the cycle after the access, back-to-back commits, shadow rewritten at once."""
    tb = await Bench.create(dut)
    rng = tb.rng
    w = tb.build["BEAT_SYMS"]

    def random_profile():
        t = rng.randint(1, 16)
        n = rng.randint(11 * w, tb.build["N_MAX"])
        ilv = rng.choice([ilv for ilv in range(3)
                          if n << ilv <= rm.BLOCK_MAX_BEATS * w])
        return rm.Profile(n=n, k=n - 2 * t, t=t, eta=rng.randint(0, tb.build["ETA_MAX"]),
                          soft_en=rng.getrandbits(1), tag=rng.getrandbits(8), ilv=ilv,
                          ers_max=rng.randint(0, 2 * t))

    for _ in range(20):
        first = random_profile()
        second = random_profile()
        dirs = [rng.randint(1, 3) for _ in range(3)]
        await tb.set_shadow(first)
        mark = tb.mark()
        # three commits and a shadow rewrite queued back to back
        tb.apb.write_nowait(rm.COMMIT, dirs[0])
        tb.apb.write_nowait(rm.COMMIT, dirs[1])
        tb.apb.write_nowait(rm.PROF_NK, second.nk_word())
        tb.apb.write_nowait(rm.PROF_CTL, second.ctl_word())
        tb.apb.write_nowait(rm.COMMIT, dirs[2])
        await tb.apb.wait()
        await tb.idle(3)
        commits = tb.accesses(mark, rm.COMMIT)
        assert len(commits) == 3
        assert commits[1]["cycle"] - commits[0]["cycle"] == 2
        profs = [first, first, second]
        for key, bit in (("front_commit", 1), ("enc_commit", 2)):
            want = [c["cycle"] + 1 for c, d in zip(commits, dirs) if d & bit]
            assert tb.pulses(mark, key) == want, key
            prof_key = key.replace("commit", "prof")
            for c, d, prof in zip(commits, dirs, profs):
                if d & bit:
                    assert tb.history[c["cycle"] + 1][prof_key] == prof


@cocotb.test()
async def presetn_mid_traffic(dut):
    """presetn in random traffic, an access in the first ready cycle, events not counted."""
    tb = await Bench.create(dut)
    rng = tb.rng
    reset_t = tb.reset_prof.t
    w = tb.build["BEAT_SYMS"]
    tb.evt_mode = "random"
    tb.status_inputs_random = True

    def valid_profile():
        # same t as the reset profile, so any mix of old and new words stays valid
        n = rng.randint(11 * w, tb.build["N_MAX"])
        return rm.Profile(n=n, k=n - 2 * reset_t, t=reset_t,
                          eta=rng.randint(0, tb.build["ETA_MAX"]), tag=rng.getrandbits(8),
                          ers_max=rng.randint(0, 2 * reset_t))

    def queue_random_op():
        choice = rng.random()
        if choice < 0.3:
            tb.apb.read_nowait(rng.choice(rm.MAPPED))
        elif choice < 0.4:
            tb.apb.read_nowait(rng.choice([0x00C, 0x1030, 0x2FFC]), error_expected=True)
        elif choice < 0.55:
            prof = valid_profile()
            tb.apb.write_nowait(rm.PROF_NK, prof.nk_word())
            tb.apb.write_nowait(rm.PROF_CTL, prof.ctl_word())
        elif choice < 0.7:
            tb.apb.write_nowait(rm.COMMIT, rng.randint(1, 3))
        elif choice < 0.8:
            tb.apb.write_nowait(rm.CNT_CLEAR, rng.getrandbits(10))
        elif choice < 0.9:
            tb.apb.write_nowait(rm.IRQ_ENABLE, rng.getrandbits(5))
        else:
            tb.apb.write_nowait(rm.IRQ_STATUS, rng.getrandbits(5))

    async def traffic(stop):
        while not stop[0]:
            if tb.apb.count_tx < 2:
                queue_random_op()
            await RisingEdge(dut.clk)

    stop = [False]
    task = cocotb.start_soon(traffic(stop))
    counted = []
    for _ in range(6):
        await tb.idle(rng.randint(40, 120))
        counted.append(sum(tb.model.cnt))
        await tb.assert_reset()
        await tb.idle(rng.randint(2, 8))
        await tb.release()
        await tb.idle(4)
    assert all(counted)

    # one stuck access of each kind across a reset
    stop[0] = True
    await task
    await tb.apb.wait()
    await tb.idle(2)
    new = valid_profile()
    stuck_ops = [
        lambda: tb.apb.write_nowait(rm.PROF_NK, new.nk_word()),
        lambda: tb.apb.write_nowait(rm.COMMIT, 3),
        lambda: tb.apb.read_nowait(rm.CNT_CW),
        lambda: tb.apb.read_nowait(0x1030, error_expected=True),
    ]
    for number, op in enumerate(stuck_ops):
        await tb.assert_reset()
        await tb.idle(2)
        op()
        await tb.idle(3)
        mark = tb.mark()
        await tb.release()
        await tb.apb.wait()
        await tb.idle(3)
        hist = tb.history[mark:]
        ready = next(r["cycle"] for r in hist if r["pready"])
        assert tb.history[ready]["access"], "stuck access not taken in the first ready cycle"
        # the reset profile goes out before ready, a stuck commit after it
        pulses = [ready + 1 - rm.READY_WAIT] + ([ready + 1] if number == 1 else [])
        assert tb.pulses(mark, "front_commit") == pulses
        assert tb.pulses(mark, "enc_commit") == pulses
    assert await tb.read(rm.PROF_NK) == tb.reset_prof.nk_word()

    # pready low over every reset cycle
    assert all(not r["pready"] for r in tb.history if not r["sample"].rst_n)


@cocotb.test()
async def status_datapath_reset(dut):
    """STATUS shows the committed tags with nothing pending while the datapaths are in reset."""
    tb = await Bench.create(dut)
    rng = tb.rng
    reset_t = tb.reset_prof.t
    w = tb.build["BEAT_SYMS"]
    tb.status_inputs_random = True

    def valid_profile():
        n = rng.randint(11 * w, tb.build["N_MAX"])
        return rm.Profile(n=n, k=n - 2 * reset_t, t=reset_t, tag=rng.getrandbits(8))

    async def traffic(stop):
        while not stop[0]:
            if tb.apb.count_tx < 2:
                choice = rng.random()
                if choice < 0.6:
                    tb.apb.read_nowait(rm.STATUS)
                elif choice < 0.8:
                    prof = valid_profile()
                    tb.apb.write_nowait(rm.PROF_NK, prof.nk_word())
                    tb.apb.write_nowait(rm.PROF_CTL, prof.ctl_word())
                else:
                    tb.apb.write_nowait(rm.COMMIT, rng.randint(1, 3))
            await RisingEdge(dut.clk)

    # random commits and STATUS reads across datapath resets, now and then with presetn inside
    stop = [False]
    task = cocotb.start_soon(traffic(stop))
    for number in range(12):
        await tb.idle(rng.randint(10, 60))
        await tb.assert_datapath_reset()
        await tb.idle(rng.randint(0, 8))
        if number % 4 == 3:
            await tb.assert_reset()
            await tb.idle(rng.randint(2, 6))
            await tb.release()
        await tb.idle(rng.randint(0, 8))
        await tb.release_datapath()
    stop[0] = True
    await task
    await tb.apb.wait()

    # without commits, every read from the second edge of the reset on
    for hold in range(2, 6):
        await tb.idle(4)
        mark = tb.mark()
        await tb.assert_datapath_reset()
        await tb.idle(hold - 1)
        front, enc = tb.model.front_prof.tag, tb.model.enc_prof.tag
        for _ in range(3):
            tb.apb.read_nowait(rm.STATUS)
        await tb.release_datapath()
        await tb.apb.wait()
        await tb.idle(3)
        asserted = mark + 1
        released = next(r["cycle"] for r in tb.history[asserted:] if r["sample"].dp_rst_edge_n)
        reads = [r for r in tb.accesses(mark, rm.STATUS) if r["cycle"] >= asserted + 1]
        assert reads, "no STATUS read in the datapath reset"
        for r in reads:
            if r["cycle"] <= released:
                assert r["prdata"] & 0x3FFFF == front | enc << 8, (
                    f"cycle {r['cycle']}: STATUS 0x{r['prdata']:05x} in the datapath reset")


@cocotb.test()
async def counters_random(dut):
    """Counters and irq under a random event stream and random register traffic."""
    tb = await Bench.create(dut)
    rng = tb.rng
    tb.evt_mode = "random"
    for _ in range(700):
        choice = rng.random()
        if choice < 0.45:
            await tb.read(rng.choice(rm.COUNTERS))
        elif choice < 0.55:
            await tb.read(rm.IRQ_STATUS)
        elif choice < 0.75:
            await tb.write(rm.CNT_CLEAR, rng.getrandbits(10), strb=rng.choice([0xF, 0x1, 0xE]))
        elif choice < 0.9:
            await tb.write(rm.IRQ_STATUS, rng.getrandbits(5), strb=rng.choice([0xF, 0x1]))
        else:
            await tb.write(rm.IRQ_ENABLE, rng.getrandbits(5), strb=rng.choice([0xF, 0x1, 0x2]))
        if rng.random() < 0.05:
            await tb.idle(rng.randint(1, 20))
    cover = tb.model.cover
    dut._log.info(f"coverage {cover}")
    for key in ("clear_evt", "read_evt", "w1c_set", "irq_rise", "irq_fall"):
        assert cover[key] > 5, key


@cocotb.test()
async def counter_saturation(dut):
    """Counters preloaded near 2^32 - 1 saturate, and a clear still works."""
    tb = await Bench.create(dut)
    await tb.idle(2)
    start = [rm.COUNT_MAX - 2, rm.COUNT_MAX - 600, rm.COUNT_MAX - 1, rm.COUNT_MAX - 1,
             rm.COUNT_MAX - 2, rm.COUNT_MAX - 3, rm.COUNT_MAX, rm.COUNT_MAX - 5, rm.COUNT_MAX - 1]
    await RisingEdge(dut.clk)
    dut.cnt_q.value = sum(value << (32 * i) for i, value in enumerate(start))
    tb.model.cnt = list(start)
    await tb.idle(2)
    for addr, value in zip(rm.COUNTERS, start):
        assert await tb.read(addr) == value
    beat = dict(eop=1, eop_ilv=2, corr_cnt=511, rescued=1, timeout=1, abort=1, rej=1,
                ers=[(1, 0), (1, 0), (0, 1), (1, 0)])
    fail = dict(eop=1, eop_kind=1, uncorr=1, corr_cnt=100, overrun=1)
    tb.evt_queue.extend([(1, beat), (1, beat), (1, fail), (1, beat), (1, fail)])
    await tb.idle(8)
    for addr in rm.COUNTERS:
        assert await tb.read(addr) == rm.COUNT_MAX, f"{addr:#x} did not saturate"
    assert tb.model.cover["saturated"] > 0
    # clear meeting an event at saturation
    tb.evt_queue.extend([(1, beat)] * 6)
    cover = tb.model.cover["clear_evt"]
    await tb.write(rm.CNT_CLEAR, rm.CNT_CLEAR_ALL)
    tb.evt_queue.clear()
    await tb.idle(2)
    assert tb.model.cover["clear_evt"] > cover
    assert await tb.read(rm.CNT_CW) < 6 * 4


@cocotb.test()
async def interleaved_counters(dut):
    """Blocks of two and four codewords add one event per codeword at their end beat."""
    tb = await Bench.create(dut)
    await tb.write(rm.IRQ_ENABLE, rm.IRQ_ALL)

    def status(corr=0, uncorr=0, rescued=0, timeout=0):
        return dict(corr_cnt=corr, uncorr=uncorr, rescued=rescued, timeout=timeout)

    # 4-way block: 3 + 511 + 0 corrected, one failure with a stale count, one rescue, one timeout
    # erasures used by codewords 0 and 2 and dropped by codeword 3
    four = dict(eop=1, eop_ilv=2, eop_tag=0x44, slots=[
        status(corr=511, rescued=1), status(corr=9, uncorr=1), status(timeout=1)],
        ers=[(1, 0), (0, 0), (1, 0), (0, 1)], **status(corr=3))
    # 2-way block, codeword 1 fails after dropping its erasures, flags of codewords 2 and 3 unused
    two = dict(eop=1, eop_ilv=1, slots=[status(uncorr=1)], ers=[(1, 0), (0, 1), (1, 1), (1, 1)],
               **status(corr=7, rescued=1))
    # abort of a 4-way block with a rejected strobe, a header end and a marker error in the same
    # beat, the header's erasure flags not counted
    framing = dict(abort=1, abort_ilv=2, rej=1, sop_idx=63, eop=1, eop_kind=1, corr_cnt=5,
                   overrun=1, mark_err=1, ers=[(1, 1)])
    for fields in (four, two, framing):
        tb.evt_queue.append((1, fields))
    await tb.idle(4)
    got = [await tb.read(addr) for addr in rm.COUNTERS]
    assert got == [4 + 2 + 1, 3 + 511 + 7, 2, 1, 2, 5, 1, 3, 2], got
    assert await tb.read(rm.IRQ_STATUS) == rm.IRQ_ALL

    # a timeout or failure in codeword 3 alone raises its interrupt
    await tb.write(rm.IRQ_STATUS, rm.IRQ_ALL)
    tb.evt_queue.append((1, dict(eop=1, eop_ilv=2, slots=[{}, {}, status(timeout=1)])))
    tb.evt_queue.append((1, dict(eop=1, eop_ilv=2, slots=[{}, {}, status(uncorr=1)])))
    await tb.idle(4)
    assert await tb.read(rm.IRQ_STATUS) == (1 << rm.IRQ_TIMEOUT) | (1 << rm.IRQ_UNCORR)

    # clears and reads meeting 4-way ends, every read checked against the model
    cover = dict(tb.model.cover)
    for lead in range(4):
        tb.evt_queue.extend([(0, None)] * lead + [(1, four)])
        await tb.write(rm.CNT_CLEAR, rm.CNT_CLEAR_ALL)
        tb.evt_queue.extend([(0, None)] * lead + [(1, four)])
        await tb.read(rm.CNT_CORR)
        await tb.idle(2)
    assert tb.model.cover["clear_evt"] > cover["clear_evt"]
    assert tb.model.cover["read_evt"] > cover["read_evt"]


@cocotb.test()
async def ers_max_field(dut):
    """ers_max in PROF_NK: every write taken, read back and committed, a commit above 2t refused."""
    tb = await Bench.create(dut)
    rng = tb.rng
    w = tb.build["BEAT_SYMS"]
    n = 11 * w

    # no value of the field makes a PROF_NK write fail, whatever the rest of the shadow holds
    for ers_max in list(range(64)) + [rng.getrandbits(6) for _ in range(10)]:
        word = ers_max << 26 | rng.getrandbits(26)
        await tb.write(rm.PROF_NK, word)
        assert await tb.read(rm.PROF_NK) == word & rm.RW_MASK[rm.PROF_NK]
    await tb.write(rm.PROF_NK, 0xFC00_0000, strb=0x8)
    assert await tb.read(rm.PROF_NK) >> 26 == 63

    # every t against every ers_max near 2t, the committed profiles carrying the field
    for t in range(1, rm.limit(tb.build, "T_LIMIT") + 1):
        for ers_max in sorted({0, t, 2 * t - 1, 2 * t, 2 * t + 1, 63}):
            prof = rm.Profile(n=n, k=n - 2 * t, t=t, tag=rng.getrandbits(8), ers_max=ers_max)
            ok = ers_max <= 2 * t
            await tb.set_shadow(prof)
            mark = tb.mark()
            await tb.write(rm.COMMIT, rng.randint(1, 3), err=not ok)
            await tb.idle(2)
            assert tb.accesses(mark, rm.COMMIT)[0]["pslverr"] == int(not ok), prof
            if ok:
                assert prof in (tb.history[-1]["front_prof"], tb.history[-1]["enc_prof"]), prof

    # the field on its own changes the outcome
    prof = rm.Profile(n=n, k=n - 16, t=8, tag=0x42, ers_max=17)
    await tb.set_shadow(prof)
    await tb.write(rm.COMMIT, 3, err=True)
    want = rm.Profile(n=n, k=n - 16, t=8, tag=0x42, ers_max=16)
    await tb.write(rm.PROF_NK, want.nk_word())
    await tb.write(rm.COMMIT, 3)
    await tb.idle(2)
    assert tb.history[-1]["front_prof"] == want and tb.history[-1]["enc_prof"] == want


@cocotb.test()
async def erasure_events(dut):
    """CNT_ERS, CNT_ERS_DROP and the marker interrupt on chosen beats."""
    tb = await Bench.create(dut)
    await tb.write(rm.IRQ_ENABLE, 1 << rm.IRQ_MARKER)

    async def counts(*beats):
        for fields in beats:
            tb.evt_queue.append((1, fields))
        await tb.idle(len(beats) + 3)
        return await tb.read(rm.CNT_ERS), await tb.read(rm.CNT_ERS_DROP)

    async def clear():
        await tb.write(rm.CNT_CLEAR, rm.CNT_CLEAR_ALL)

    # each codeword of a block counts once, up to four a beat
    for ilv in range(3):
        for used in range(1 << (1 << ilv)):
            flags = [((used >> c) & 1, 1 - ((used >> c) & 1)) for c in range(1 << ilv)]
            got = await counts(dict(eop=1, eop_ilv=ilv, ers=flags))
            assert got == (bin(used).count("1"), (1 << ilv) - bin(used).count("1")), (ilv, used)
            await clear()

    # flags that must not count: above I, on a header, without eop, on an invalid beat
    got = await counts(dict(eop=1, eop_ilv=0, ers=[(0, 0), (1, 1), (1, 1), (1, 1)]),
                       dict(eop=1, eop_ilv=1, ers=[(0, 0), (0, 0), (1, 1), (1, 1)]),
                       dict(eop=1, eop_kind=1, ers=[(1, 1)] * 4),
                       dict(sop=1, abort=1, abort_ilv=2, ers=[(1, 1)] * 4),
                       dict(rej=1, ers=[(1, 1)] * 4))
    assert got == (0, 0), got
    tb.evt_queue.append((0, None))
    await tb.idle(3)
    assert (await tb.read(rm.CNT_ERS), await tb.read(rm.CNT_ERS_DROP)) == (0, 0)

    # both flags of one codeword count in both counters, and other counters are unaffected
    got = await counts(dict(eop=1, eop_ilv=2, ers=[(1, 1)] * 4, mark_err=1))
    assert got == (4, 4), got
    assert await tb.read(rm.CNT_CW) > 0

    # clear bits 8 and 9 each clear their own counter only
    await tb.write(rm.CNT_CLEAR, 1 << rm.clear_bit(rm.CNT_ERS))
    assert (await tb.read(rm.CNT_ERS), await tb.read(rm.CNT_ERS_DROP)) == (0, 4)
    await tb.write(rm.CNT_CLEAR, 1 << rm.clear_bit(rm.CNT_ERS_DROP))
    assert (await tb.read(rm.CNT_ERS), await tb.read(rm.CNT_ERS_DROP)) == (0, 0)
    # bits 0 to 6 leave them
    await counts(dict(eop=1, ers=[(1, 0)]))
    await tb.write(rm.CNT_CLEAR, 0x7F)
    assert (await tb.read(rm.CNT_ERS), await tb.read(rm.CNT_ERS_DROP)) == (1, 0)
    assert await tb.read(rm.CNT_CW) == 0

    # clears meeting erasure events, every read checked against the model
    cover = tb.model.cover["clear_evt"]
    for lead in range(4):
        tb.evt_queue.extend([(0, None)] * lead + [(1, dict(eop=1, eop_ilv=2, ers=[(1, 0)] * 4))])
        await tb.write(rm.CNT_CLEAR, 3 << 8)
        await tb.read(rm.CNT_ERS)
        await tb.idle(2)
    assert tb.model.cover["clear_evt"] > cover

    # marker errors: any valid beat sets bit 4, an invalid one never
    await tb.write(rm.IRQ_STATUS, rm.IRQ_ALL)
    assert await tb.irq() == 0
    tb.evt_queue.append((0, None))
    await tb.idle(3)
    assert await tb.read(rm.IRQ_STATUS) == 0
    for fields in (dict(mark_err=1), dict(mark_err=1, sop=1), dict(mark_err=1, abort=1)):
        tb.evt_queue.append((1, fields))
        await tb.idle(3)
        assert (await tb.read(rm.IRQ_STATUS)) & (1 << rm.IRQ_MARKER), fields
        assert await tb.irq() == 1
        await tb.write(rm.IRQ_STATUS, 1 << rm.IRQ_MARKER)
        assert (await tb.read(rm.IRQ_STATUS)) & (1 << rm.IRQ_MARKER) == 0
        await tb.write(rm.IRQ_STATUS, rm.IRQ_ALL)

    # a marker error in the cycle of its clear keeps the bit set
    cover = tb.model.cover["w1c_set"]
    for lead in range(4):
        tb.evt_queue.extend([(0, None)] * lead + [(1, dict(mark_err=1))])
        await tb.write(rm.IRQ_STATUS, 1 << rm.IRQ_MARKER)
        await tb.idle(2)
    assert tb.model.cover["w1c_set"] > cover
