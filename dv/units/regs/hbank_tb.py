"""cocotb tests of the H-bank registers and their check in crs_regs."""

import logging
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

from common.reset import assert_before_clock

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
os.environ.setdefault("NUMBA_CACHE_DIR",
                      str(Path(__file__).resolve().parents[3] / "build" / "hdr" / "numba"))

import regs_model as rm  # noqa: E402
from crs_model.header import HeaderSettings, check_settings, extension_budget  # noqa: E402
from crs_model.header_codes import header_code  # noqa: E402

CORRELATION = (0, -1, 0, -3, 0, -5, 0, -7)
NONPOSITIVE = (0, -2, -1, -4, 0, -6, -2, -9)
FANO_2 = (0, -3, 1, -9, 1, -16, 1, -24)
BASE = (0x1000, 0x2000)
CTRL, CODE, SEARCH, STEPS, METRIC_LOW, METRIC_HIGH, LIMIT = (0x800, 0x804, 0x808, 0x80C, 0x810,
                                                            0x814, 0x840)
MODES = {"cyclic": 0, "squaring": 1, "hybrid": 2}
# implemented bits of the descriptor words, the rest read as zero
DESC_MASKS = {CODE: 0x13FFFF0F, SEARCH: 0xFFFF7F1F, STEPS: 0x3FF, METRIC_LOW: 0xFFFFFFFF,
              METRIC_HIGH: 0xFFFFFFFF}
LIMIT_MASK = 0x1FFF


def row_addr(bank, row, word):
    return BASE[bank] + row * 0x40 + word * 4


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.build = rm.BUILDS[os.environ["CRS_REGS_BUILD"]]
        self.rows = rm.limit(self.build, "HDR_ROWS")
        self.words = rm.limit(self.build, "HDR_BITS") // 32
        self.seqs = rm.limit(self.build, "HDR_SEQS")
        self.errors = []
        self.waits = []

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
        dut.front_regs_hbank_use_q.value = 0
        dut.hdr_regs_hbank_busy_q.value = 0
        await assert_before_clock(dut.rst_n)
        Clock(dut.clk, 10, unit="ns").start()
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "apb"), dut.clk, seednum=1)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.CRITICAL)
        cocotb.start_soon(self.monitor())
        await self.idle(3)
        await self.release()
        dut.dp_rst_edge_n.value = 1
        await self.idle(3)

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and \
                    int(dut.apb_pready.value):
                self.errors.append((int(dut.apb_paddr.value), int(dut.apb_pwrite.value),
                                    int(dut.apb_pslverr.value)))
            elif int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.rst_n.value):
                self.waits.append(int(dut.apb_paddr.value))

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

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

    async def write(self, addr, data, err=False):
        await self.apb.write(addr, data & 0xFFFFFFFF, error_expected=err)
        await RisingEdge(self.dut.clk)
        assert self.errors[-1] == (addr, 1, int(err)), f"write {addr:#x}: {self.errors[-1]}"

    async def read(self, addr):
        value = await self.apb.read(addr)
        await RisingEdge(self.dut.clk)
        return value

    def row_addrs(self, bank):
        return [row_addr(bank, row, word) for row in range(self.rows) for word in range(self.words)]

    def desc_addrs(self, bank):
        return [BASE[bank] + offset for offset in DESC_MASKS] + \
            [BASE[bank] + LIMIT + 4 * seq for seq in range(16)]

    def kept(self, addr, value):
        """What a word reads after a write of value into a bank that takes it."""
        offset = addr & 0xFFF
        if offset < 0x800:
            return value
        if offset >= LIMIT:
            return value & LIMIT_MASK if (offset - LIMIT) // 4 < self.seqs else 0
        return value & DESC_MASKS[offset]

    async def load(self, bank, code, settings, basis=0, rows=True):
        """Write H and the descriptor of a bank whose valid bit is clear."""
        if rows:
            for row in range(self.rows):
                for word in range(self.words):
                    value = 0
                    for bit in range(32):
                        column = word * 32 + bit
                        if row < code.H.shape[0] and column < code.H.shape[1]:
                            value |= int(code.H[row, column]) << bit
                    await self.write(row_addr(bank, row, word), value)
        await self.write(BASE[bank] + CODE, code.m | (code.n << 8) | (code.k << 16)
                         | (MODES[settings.mode] << 24) | (basis << 28))
        await self.write(BASE[bank] + SEARCH, settings.sequences | (settings.delta_t << 8)
                         | ((settings.bias & 0xFFFF) << 16))
        await self.write(BASE[bank] + STEPS, settings.step_limit)
        table = [v & 0xFF for v in settings.table]
        await self.write(BASE[bank] + METRIC_LOW, sum(v << (8 * i) for i, v in enumerate(table[:4])))
        await self.write(BASE[bank] + METRIC_HIGH,
                         sum(v << (8 * i) for i, v in enumerate(table[4:])))
        for seq, limit in enumerate(settings.limits):
            await self.write(BASE[bank] + LIMIT + 4 * seq, limit)

    async def validate(self, bank, legal):
        await self.write(BASE[bank] + CTRL, 1, err=not legal)
        assert await self.read(BASE[bank] + CTRL) == int(legal)
        status = await self.read(rm.STATUS)
        assert (status >> (18 + bank)) & 1 == int(legal)
        if legal:
            await self.write(BASE[bank] + CTRL, 0)


def settings_with(table, limits, delta_t=4, bias=-3, mode="hybrid", step_limit=760):
    return HeaderSettings(limits=tuple(limits), delta_t=delta_t, bias=bias, table=table,
                          step_limit=step_limit, mode=mode)


@cocotb.test()
async def check_at_bounds(dut):
    """Each L_y at P and P + 1 for every table kind, and the sum at 4,096 and 4,097."""
    tb = Bench(dut)
    await tb.start()
    code = header_code(15, 9)
    await tb.load(0, code, settings_with(CORRELATION, [1]))
    cases = []
    for nk, table in (((15, 9), CORRELATION), ((7, 3), CORRELATION), ((31, 27), CORRELATION),
                      ((15, 9), NONPOSITIVE), ((15, 9), FANO_2)):
        probe = settings_with(table, [1])
        budget = extension_budget(probe, header_code(*nk).info_bits)
        for seq in (0, 3):
            limits = [budget] * 4
            cases.append((nk, settings_with(table, limits)))
            limits[seq] = budget + 1
            cases.append((nk, settings_with(table, limits)))
    cases.append(((15, 9), settings_with(CORRELATION, [256] * 16)))
    cases.append(((15, 9), settings_with(CORRELATION, [256] * 15 + [257])))
    cases.append(((15, 9), settings_with(CORRELATION, [257] + [256] * 15)))
    for nk, settings in cases:
        code = header_code(*nk)
        legal = not check_settings(settings, code)
        await tb.load(0, code, settings, rows=False)
        await tb.validate(0, legal)
        dut._log.info("RS%s limits %s sum %d: %s", nk, settings.limits[:4],
                      sum(settings.limits), "accepted" if legal else "refused")
    assert [not check_settings(s, header_code(*nk)) for nk, s in cases[-3:]] == [True, False,
                                                                                  False]


@cocotb.test()
async def other_rules(dut):
    """Every other rule of the model's bank check, plus the code shape rules."""
    tb = Bench(dut)
    await tb.start()
    base = settings_with(CORRELATION, [100] * 8)
    code = header_code(15, 9)
    variants = [
        dict(), dict(delta_t=3), dict(delta_t=64), dict(delta_t=128 - 1), dict(delta_t=0),
        dict(table=(0, 1, 0, -3, 0, -5, 0, -7)), dict(table=(-5, -6, 0, -3, 0, -5, 0, -7)),
        dict(table=(-4, -6, 0, -3, 0, -5, 0, -7)), dict(step_limit=0), dict(step_limit=761),
        dict(step_limit=760), dict(limits=()), dict(limits=(50,) * 16),
        dict(limits=(10,) * 5, mode="squaring"), dict(limits=(10,) * 4, mode="squaring"),
        dict(limits=(10,) * 15, mode="cyclic"), dict(limits=(0, 5)), dict(bias=-30000),
    ]
    for change in variants:
        fields = dict(table=base.table, limits=base.limits, delta_t=base.delta_t,
                      bias=base.bias, mode=base.mode, step_limit=base.step_limit)
        fields.update(change)
        settings = settings_with(**fields)
        legal = not check_settings(settings, code) if settings.sequences else False
        if settings.delta_t == 0:
            legal = False
        await tb.load(0, code, settings, rows=(change == {}))
        await tb.validate(0, legal)
    # code shapes outside the model
    for m, n, k, basis, mode, legal in ((4, 15, 9, 1, "cyclic", True),
                                        (4, 15, 9, 1, "hybrid", False),
                                        (4, 14, 9, 0, "hybrid", False),
                                        (4, 15, 15, 0, "hybrid", False),
                                        (4, 15, 0, 0, "hybrid", False),
                                        (5, 31, 25, 0, "hybrid", False),
                                        (7, 127, 125, 0, "hybrid", False),
                                        (6, 63, 59, 0, "hybrid", True),
                                        (6, 63, 58, 0, "hybrid", False)):
        await tb.write(BASE[0] + CODE, m | (n << 8) | (k << 16) | (MODES[mode] << 24)
                       | (basis << 28))
        await tb.validate(0, legal)


@cocotb.test()
async def check_follows_last_write(dut):
    """A control write right behind a limit write waits, then is checked on the new limit."""
    tb = Bench(dut)
    await tb.start()
    code = header_code(15, 9)
    await tb.load(0, code, settings_with(CORRELATION, [256] * 16))
    ctrl = BASE[0] + CTRL
    last = BASE[0] + LIMIT + 4 * 15
    for limit in (257, 256, 257, 1):
        settings = settings_with(CORRELATION, [256] * 15 + [limit])
        legal = not check_settings(settings, code)
        mark = len(tb.waits)
        # back to back, so the control write's setup follows the limit write's access
        tb.apb.write_nowait(last, limit)
        tb.apb.write_nowait(ctrl, 1, error_expected=not legal)
        await tb.apb.wait()
        await RisingEdge(dut.clk)
        assert tb.errors[-2:] == [(last, 1, 0), (ctrl, 1, int(not legal))], tb.errors[-2:]
        waits = tb.waits[mark:]
        assert 1 <= len(waits) <= 3 and set(waits) == {ctrl}, waits
        assert await tb.read(ctrl) == int(legal)
        if legal:
            # no descriptor write since, so no wait
            mark = len(tb.waits)
            await tb.write(ctrl, 0)
            assert tb.waits[mark:] == []
    assert [not check_settings(settings_with(CORRELATION, [256] * 15 + [lim]), code)
            for lim in (257, 256)] == [False, True]


@cocotb.test()
async def in_use_refused(dut):
    """Writes to a bank that a profile or a search uses, or that is valid, are refused."""
    tb = Bench(dut)
    await tb.start()
    code = header_code(15, 9)
    settings = settings_with(CORRELATION, [256] * 16)
    await tb.load(0, code, settings)
    await tb.write(BASE[0] + CTRL, 1)
    row = row_addr(0, 3, 1)
    before = await tb.read(row)
    # valid bank: contents locked, valid can be cleared and set again
    await tb.write(row, ~before, err=True)
    await tb.write(BASE[0] + LIMIT, 5, err=True)
    for signal in ("front_regs_hbank_use_q", "hdr_regs_hbank_busy_q"):
        getattr(dut, signal).value = 1
        await tb.write(BASE[0] + CTRL, 0, err=True)
        await tb.write(row, ~before, err=True)
        assert await tb.read(BASE[0] + CTRL) == 1
        getattr(dut, signal).value = 0
        await tb.idle(1)
    # the other bank stays free
    dut.hdr_regs_hbank_busy_q.value = 1
    await tb.write(row_addr(1, 0, 0), 0x1234)
    dut.hdr_regs_hbank_busy_q.value = 0
    # a commit that names the bank
    await tb.write(rm.PROF_NK, 544 | (514 << 16) if tb.build["GF_M"] == 10 else 255 | (223 << 16))
    t = 15 if tb.build["GF_M"] == 10 else 16
    await tb.write(rm.PROF_CTL, t | (1 << 16) | (0x77 << 24))
    await tb.write(rm.COMMIT, 1)
    await FallingEdge(dut.clk)
    assert int(dut.regs_front_prof_q.value) >> 29 & 3 == 1
    await tb.write(BASE[0] + CTRL, 0, err=True)
    await tb.write(rm.PROF_CTL, t | (0x78 << 24))
    await tb.write(rm.COMMIT, 1)
    await tb.write(BASE[0] + CTRL, 0)
    await tb.write(row, ~before)
    assert await tb.read(row) == ~before & 0xFFFFFFFF


@cocotb.test()
async def presetn_keeps_contents(dut):
    """presetn clears the valid bits, keeps the contents, and a search keeps its bank locked."""
    tb = Bench(dut)
    await tb.start()
    code = header_code(15, 9)
    settings = settings_with(CORRELATION, [256] * 16)
    await tb.load(1, code, settings)
    await tb.write(BASE[1] + CTRL, 1)
    words = {addr: await tb.read(addr) for addr in
             [row_addr(1, r, w) for r in (0, 11, 23) for w in (0, 5, 11)]
             + [BASE[1] + a for a in (CODE, SEARCH, STEPS, METRIC_LOW, METRIC_HIGH, LIMIT)]}
    desc = int(dut.regs_hdr_hbank_desc_q.value)
    dut.hdr_regs_hbank_busy_q.value = 2
    await tb.assert_reset()
    await tb.idle(2)
    # queued during reset, so it completes in the first ready cycle
    tb.apb.write_nowait(row_addr(1, 0, 0), 0xFFFFFFFF, error_expected=True)
    await tb.idle(2)
    await tb.release()
    await tb.apb.wait()
    await RisingEdge(dut.clk)
    assert tb.errors[-1] == (row_addr(1, 0, 0), 1, 1)
    assert int(dut.regs_front_hbank_valid_q.value) == 0
    assert (await tb.read(rm.STATUS) >> 18) & 3 == 0
    for addr, value in words.items():
        assert await tb.read(addr) == value, f"{addr:#x} changed over presetn"
    assert int(dut.regs_hdr_hbank_desc_q.value) == desc
    dut.hdr_regs_hbank_busy_q.value = 0
    await tb.idle(1)
    await tb.write(BASE[1] + CTRL, 1)
    await FallingEdge(dut.clk)
    assert int(dut.regs_front_hbank_valid_q.value) == 2


@cocotb.test()
async def datapath_view(dut):
    """Rows, descriptor and header length as the decoder and the front end see them."""
    tb = Bench(dut)
    await tb.start()
    gf_m = tb.build["GF_M"]
    for bank, nk in ((0, (31, 27)), (1, (63, 59))):
        code = header_code(*nk)
        settings = settings_with(CORRELATION, [100] * 3, delta_t=8, bias=-5, mode="cyclic")
        await tb.load(bank, code, settings)
        await tb.write(BASE[bank] + CTRL, 1)
        rows = int(dut.regs_hdr_hbank_rows_q.value) >> (bank * 24 * 384)
        for r in range(code.H.shape[0]):
            got = (rows >> (r * 384)) & ((1 << 384) - 1)
            assert got == sum(int(b) << i for i, b in enumerate(code.H[r])), f"row {r}"
        syms = (int(dut.regs_front_hbank_syms_q.value) >> (6 * bank)) & 0x3F
        assert syms == -(-code.bits // gf_m)
        desc = (int(dut.regs_hdr_hbank_desc_q.value) >> (bank * 292)) & ((1 << 292) - 1)
        assert desc & 0x3F == syms
        assert (desc >> 6) & 0x1FF == code.bits
        assert (desc >> 15) & 0x1F == code.parity_bits
        assert (desc >> 20) & 0x1FF == code.info_bits


@cocotb.test()
async def limits_above_contexts(dut):
    """LIMIT_y at and above HDR_CONTEXTS on a free, a valid and an in-use bank."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(cocotb.RANDOM_SEED)
    code = header_code(15, 9)
    limits = [256] * tb.seqs
    await tb.load(0, code, settings_with(CORRELATION, limits))
    addrs = [BASE[0] + LIMIT + 4 * seq for seq in range(16)]

    # free bank: every word takes its write, the words above the contexts keep nothing
    written = {addr: rng.getrandbits(32) for addr in addrs}
    for addr, value in written.items():
        await tb.write(addr, value)
    for addr, value in written.items():
        assert await tb.read(addr) == tb.kept(addr, value), f"{addr:#x}"
    # the decoder's view, limit y in bits 148 + 9y of the bank's descriptor
    desc = int(dut.regs_hdr_hbank_desc_q.value) & ((1 << 292) - 1)
    for seq, addr in enumerate(addrs):
        assert (desc >> (148 + 9 * seq)) & 0x1FF == tb.kept(addr, written[addr]) & 0x1FF, seq

    # a write above the contexts is a descriptor write, so a control write behind it waits
    for addr, limit in zip(addrs, limits):
        await tb.write(addr, limit)
    for seq in range(tb.seqs, 16):
        mark = len(tb.waits)
        tb.apb.write_nowait(addrs[seq], rng.getrandbits(32))
        tb.apb.write_nowait(BASE[0] + CTRL, 1)
        await tb.apb.wait()
        await RisingEdge(dut.clk)
        assert tb.errors[-2:] == [(addrs[seq], 1, 0), (BASE[0] + CTRL, 1, 0)], tb.errors[-2:]
        assert 1 <= len(tb.waits[mark:]) <= 3, tb.waits[mark:]
        await tb.write(BASE[0] + CTRL, 0)

    # valid bank: every limit word is refused and nothing changes
    await tb.write(BASE[0] + CTRL, 1)
    before = {addr: await tb.read(addr) for addr in addrs}
    for addr in addrs:
        await tb.write(addr, rng.getrandbits(32), err=True)
    assert {addr: await tb.read(addr) for addr in addrs} == before

    # bank in use, marked by the receive side or by the header decoder, with valid clear
    await tb.write(BASE[0] + CTRL, 0)
    for signal in ("front_regs_hbank_use_q", "hdr_regs_hbank_busy_q"):
        getattr(dut, signal).value = 1
        for addr in addrs:
            await tb.write(addr, rng.getrandbits(32), err=True)
        getattr(dut, signal).value = 0
        await tb.idle(1)
        assert {addr: await tb.read(addr) for addr in addrs} == before, signal

    # free again, and the bank still passes its check
    for seq in range(tb.seqs, 16):
        await tb.write(addrs[seq], rng.getrandbits(32))
        assert await tb.read(addrs[seq]) == 0
    await tb.validate(0, True)
    assert {addr: await tb.read(addr) for addr in addrs} == before


@cocotb.test()
async def presetn_keeps_every_word(dut):
    """Every row and descriptor word of both banks reads back unchanged after presetn."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(cocotb.RANDOM_SEED + 1)

    # bank 0 valid over random rows, bank 1 with random words and valid clear
    code = header_code(15, 9)
    await tb.load(0, code, settings_with(CORRELATION, [256] * tb.seqs), rows=False)
    expect = {}
    for addr in tb.row_addrs(0) + tb.row_addrs(1) + tb.desc_addrs(1):
        value = rng.getrandbits(32)
        await tb.write(addr, value)
        expect[addr] = tb.kept(addr, value)
    for addr in tb.desc_addrs(0):
        expect[addr] = await tb.read(addr)
    await tb.write(BASE[0] + CTRL, 1)
    for addr, value in expect.items():
        assert await tb.read(addr) == value, f"{addr:#x} before presetn"

    # presetn alone, the datapaths stay out of reset
    await tb.assert_reset()
    await tb.idle(3)
    await tb.release()
    await tb.apb.wait()
    await tb.idle(4)
    assert int(dut.dp_rst_edge_n.value) == 1
    assert await tb.read(BASE[0] + CTRL) == 0
    assert await tb.read(BASE[1] + CTRL) == 0
    assert (await tb.read(rm.STATUS) >> 18) & 3 == 0
    for addr, value in expect.items():
        assert await tb.read(addr) == value, f"{addr:#x} changed over presetn"

    # the kept descriptor still passes its check
    await tb.validate(0, True)
