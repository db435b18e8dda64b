"""cocotb tests of crs_hdr_dec against the header decoder model."""

import os
import random
from dataclasses import replace

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge

import hdr_model as hm
from common.reset import assert_before_clock
from crs_model.header import decode_batch
from crs_model.header_bench import TARGET, header_words

cs = hm.cs
GF_M = int(os.environ["CRS_GF_M"])
BEAT_SYMS = int(os.environ["CRS_BEAT_SYMS"])
DEADLINE = int(os.environ.get("CRS_DEADLINE", "990"))
CONTEXTS = int(os.environ.get("CRS_HDR_CONTEXTS", "16"))
ROWS = int(os.environ.get("CRS_HDR_ROWS", "24"))
ROW_BITS = int(os.environ.get("CRS_HDR_BITS", "384"))
SYMS_W = GF_M * BEAT_SYMS
BANK_BITS = ROWS * ROW_BITS
FLAG_NAMES = ("received", "valid", "low_confidence", "failure")


def profile(bank, tag):
    return dict(tag=tag, hbank=bank + 1, n=0, k=0, t=0)


class DecBench:
    def __init__(self, dut):
        self.dut = dut
        self.rows = 0
        self.descs = [0, 0]
        self.rows_word = [0, 0]
        self.entry = 0
        self.claims = []
        self.merges = []

    async def start(self):
        dut = self.dut
        await assert_before_clock(dut.rst_n)
        Clock(dut.clk, 2, unit="ns").start()
        dut.rst_n.value = 0
        dut.rst_edge_n.value = 0
        dut.front_hdr_marks_q.value = 0
        dut.front_hdr_hard_q.value = 0
        dut.front_hdr_bitconf_q.value = 0
        dut.queue_hdr_merge_ack_q.value = 0
        dut.queue_hdr_merge_drop_q.value = 0
        dut.regs_hdr_hbank_rows_q.value = 0
        dut.regs_hdr_hbank_desc_q.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        dut.rst_edge_n.value = 1
        cocotb.start_soon(self.monitor())
        await RisingEdge(dut.clk)

    async def monitor(self):
        dut = self.dut
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            cycle += 1
            if int(dut.hdr_queue_claim_valid_q.value):
                self.claims.append((cycle, int(dut.hdr_queue_claim_entry_q.value)))
            if int(dut.hdr_queue_merge_valid_q.value):
                merge = cs.unpack(cs.MERGE, int(dut.hdr_queue_merge_q.value))
                word = int(dut.hdr_queue_merge_q.value) & ((1 << cs.width(hm.HDR_DESC)) - 1)
                self.merges.append((cycle, merge["entry"], cs.unpack(hm.HDR_DESC, word)))
            self.cycle = cycle

    def set_bank(self, bank, code, settings):
        self.descs[bank] = hm.bank_desc(code, settings, GF_M)
        self.rows_word[bank] = hm.h_rows(code, ROW_BITS)
        self.dut.regs_hdr_hbank_desc_q.value = hm.pack(self.descs, cs.width(hm.HBANK_DESC))
        self.dut.regs_hdr_hbank_rows_q.value = hm.pack(self.rows_word, BANK_BITS)

    async def send(self, code, levels, bank=0, tag=0x5A, overrun=False):
        """Drive one header as front-end rows, symbol 0 first, then return its entry."""
        dut = self.dut
        hard, conf = hm.split_levels(levels)
        bits = len(hard)
        syms = -(-bits // GF_M)
        beats = -(-syms // BEAT_SYMS)
        stream_hard = hm.pack(hard, 1)
        stream_conf = hm.pack(conf, 2)
        entry = self.entry
        prof = profile(bank, tag)
        await FallingEdge(dut.clk)
        for beat in range(beats):
            marks = dict(row=self.rows & 0x3FF, valid=1)
            if beat == 0:
                marks.update(sop=1, sop_idx=0, sop_kind=1, sop_prof=prof)
            if beat == beats - 1:
                marks.update(eop=1, eop_idx=syms - 1 - beat * BEAT_SYMS, eop_kind=1,
                             eop_overrun=int(overrun), eop_entry=0 if overrun else entry,
                             eop_prof=prof)
            dut.front_hdr_marks_q.value = cs.pack(cs.MARKS, marks)
            dut.front_hdr_hard_q.value = (stream_hard >> (beat * SYMS_W)) & ((1 << SYMS_W) - 1)
            dut.front_hdr_bitconf_q.value = (stream_conf >> (2 * beat * SYMS_W)) & (
                (1 << (2 * SYMS_W)) - 1)
            self.rows += 1
            await FallingEdge(dut.clk)
        dut.front_hdr_marks_q.value = cs.pack(cs.MARKS, dict(row=self.rows & 0x3FF))
        self.end_cycle = self.cycle
        if not overrun:
            self.entry = (self.entry + 1) & 0xFF
        return entry

    async def merge_of(self, entry, timeout=2000):
        """Wait for the merge of an entry, or None when none comes within timeout cycles."""
        for _ in range(timeout):
            for cycle, got, desc in self.merges:
                if got == entry:
                    self.merges.remove((cycle, got, desc))
                    return cycle, desc
            await RisingEdge(self.dut.clk)
        return None


def expected(code, levels, settings):
    out = decode_batch(code, np.asarray(levels)[None, :], settings)
    return {key: value[0] for key, value in out.items()}


def check(dut, code, levels, settings, desc, label):
    want = expected(code, levels, settings)
    flag = int(want["flag"])
    mask = hm.pack(want["mask"], 1)
    got_flag = 3 if desc["fail"] else 2 if desc["lowconf"] else None
    ok = (desc["mask"] == mask and desc["corr_cnt"] == int(want["mask"].sum())
          and desc["fail"] == int(flag == 3) and desc["lowconf"] == int(flag == 2)
          and desc["rescued"] == 0)
    if not ok:
        dut._log.error("%s: flag %s got %s, mask %x got %x, corr %d got %d", label,
                       FLAG_NAMES[flag], got_flag, mask, desc["mask"], int(want["mask"].sum()),
                       desc["corr_cnt"])
    return ok, want


async def decode_one(bench, code, levels, settings, bank=0, label=""):
    entry = await bench.send(code, levels, bank)
    end = bench.end_cycle
    got = await bench.merge_of(entry)
    assert got is not None, f"{label}: no result"
    cycle, desc = got
    ok, want = check(bench.dut, code, levels, settings, desc, label)
    return ok, want, cycle - end


@cocotb.test()
async def target_set(dut):
    """RS(15,9) words of the 4.0 dB target set against the model, bit for bit."""
    bench = DecBench(dut)
    await bench.start()
    code = hm.header_code(15, 9)
    bench.set_bank(0, code, TARGET)
    count = int(os.environ.get("CRS_HDR_WORDS", "300"))
    _, levels = header_words(code)
    matches = 0
    flags = [0, 0, 0, 0]
    latency = 0
    late = []
    for index in range(count):
        ok, want, cycles = await decode_one(bench, code, levels[index], TARGET, 0,
                                            f"word {index}")
        matches += ok

        # merge time from the header's end row: 3 cycles for a received codeword, otherwise
        # 19 + 2 n_h + Y plus the model's search cycles
        if int(want["flag"]) == 0:
            due = 3
        else:
            due = 19 + 2 * code.n + TARGET.sequences + int(want["cycles"])
        if cycles != due:
            late.append((index, cycles, due))
        flags[int(want["flag"])] += 1
        latency = max(latency, cycles)
    dut._log.info("target set: %d of %d words match the model, flags %s, longest %d cycles",
                  matches, count, dict(zip(FLAG_NAMES, flags)), latency)
    assert matches == count
    assert latency <= DEADLINE
    assert not late, f"merge times off the documented latency: {late[:5]}"


@cocotb.test()
async def equal_metrics(dut):
    """Low-confidence words whose best metric is shared by several sequences."""
    bench = DecBench(dut)
    await bench.start()
    code = hm.header_code(15, 9)
    bench.set_bank(0, code, TARGET)
    _, levels = header_words(code)
    out = decode_batch(code, levels[:3000], TARGET)
    picks = []
    for index in range(3000):
        if out["flag"][index] != 2:
            continue
        best = out["best"][index][out["found"][index]]
        winner = out["sequence"][index]
        tied = (out["found"][index] & (out["best"][index] == out["best"][index][winner]))
        # a tie where the winning sequence is not the only holder of that metric
        if tied.sum() > 1 and len(best):
            picks.append(index)
    assert len(picks) >= 5, "no tied words in the set"
    for index in picks[:20]:
        ok, _, _ = await decode_one(bench, code, levels[index], TARGET, 0, f"tie {index}")
        assert ok
    dut._log.info("tied words checked: %d of %d found", min(20, len(picks)), len(picks))


@cocotb.test()
async def permutation_modes(dut):
    """Cyclic, squaring and hybrid ranking on RS(15,9) and RS(7,3), both banks."""
    bench = DecBench(dut)
    await bench.start()
    rng = np.random.default_rng(11)
    for nk in ((15, 9), (7, 3), (31, 27)):
        code = hm.header_code(*nk)
        for mode, seqs in (("cyclic", min(code.n, 16)), ("squaring", code.m), ("hybrid", 16)):
            probe = hm.HeaderSettings(limits=(1,), table=hm.CORRELATION, delta_t=4, bias=-3)
            budget = hm.extension_budget(probe, code.info_bits)
            limit = min(budget, 4096 // seqs)
            settings = hm.HeaderSettings.uniform(seqs, limit, table=hm.CORRELATION, delta_t=4,
                                                 bias=-3, mode=mode)
            bank = len(mode) % 2
            bench.set_bank(bank, code, settings)
            _, levels = hm.noisy_levels(code, 12, 3.0, rng)
            for index, row in enumerate(levels):
                ok, _, _ = await decode_one(bench, code, row, settings, bank,
                                            f"RS{nk} {mode} word {index}")
                assert ok


@cocotb.test()
async def full_limit(dut):
    """RS(63,59) searches in which every context spends its whole limit meet the deadline."""
    bench = DecBench(dut)
    await bench.start()
    code = hm.header_code(63, 59)
    table = (-4, -5, -4, -6, -4, -7, -4, -8)
    probe = hm.HeaderSettings(limits=(1,), table=table, delta_t=1, bias=100)
    budget = hm.extension_budget(probe, code.info_bits)
    settings = hm.HeaderSettings.uniform(16, budget, table=table, delta_t=1, bias=100)
    bench.set_bank(1, code, settings)
    rng = np.random.default_rng(5)
    _, levels = hm.noisy_levels(code, 30, 1.0, rng)
    out = decode_batch(code, levels, settings)
    order = np.argsort(-out["cycles"], kind="stable")[:3]
    worst = 0
    for index in order:
        assert (out["extensions"][index] == budget).all()
        ok, _, cycles = await decode_one(bench, code, levels[index], settings, 1,
                                         f"full word {index}")
        assert ok
        worst = max(worst, cycles)
        dut._log.info("word %d: %d extensions in %d search cycles, result %d cycles after the "
                      "end row", index, out["extensions"][index].sum(), out["cycles"][index],
                      cycles)
    assert worst <= DEADLINE


@cocotb.test()
async def reduced_banks(dut):
    """Codes that fit banks of fewer rows and bits, one sequence a context, in every mode."""
    if CONTEXTS == 16:
        return
    bench = DecBench(dut)
    await bench.start()
    rng = np.random.default_rng(23)
    codes = [hm.header_code(*nk) for nk in ((15, 9), (7, 3), (7, 1), (3, 1))]
    codes = [code for code in codes if code.bits <= ROW_BITS and code.parity_bits <= ROWS]
    assert codes
    for code in codes:
        for mode in ("cyclic", "squaring", "hybrid"):
            settings = replace(TARGET, limits=TARGET.limits[:CONTEXTS], mode=mode)
            bank = len(mode) % 2
            bench.set_bank(bank, code, settings)
            _, levels = hm.noisy_levels(code, 12, 3.0, rng)
            for index, row in enumerate(levels):
                ok, _, _ = await decode_one(bench, code, row, settings, bank,
                                            f"RS({code.n},{code.k}) {mode} word {index}")
                assert ok


@cocotb.test()
async def deadline_abandon(dut):
    """With a short deadline a long search is abandoned: no result, decoder free again."""
    if DEADLINE >= 990:
        return
    bench = DecBench(dut)
    await bench.start()
    code = hm.header_code(15, 9)
    bench.set_bank(0, code, TARGET)
    _, levels = header_words(code)
    out = decode_batch(code, levels[:200], TARGET)
    slow = [i for i in range(200) if out["cycles"][i] > DEADLINE]
    quick = [i for i in range(200) if 0 < out["cycles"][i] < DEADLINE // 4]
    first = await bench.send(code, levels[slow[0]], 0)
    assert await bench.merge_of(first, timeout=DEADLINE + 50) is None
    assert int(dut.hdr_regs_hbank_busy_q.value) == 0
    ok, _, _ = await decode_one(bench, code, levels[quick[0]], TARGET, 0, "after abandon")
    assert ok


@cocotb.test()
async def busy_decoder(dut):
    """A header that arrives during a search is claimed and never merged."""
    bench = DecBench(dut)
    await bench.start()
    code = hm.header_code(15, 9)
    bench.set_bank(0, code, TARGET)
    _, levels = header_words(code)
    out = decode_batch(code, levels[:200], TARGET)
    slow = [i for i in range(200) if out["cycles"][i] > 300]
    first = await bench.send(code, levels[slow[0]], 0)
    await ClockCycles(dut.clk, 40)
    second = await bench.send(code, levels[slow[1]], 0)
    got = await bench.merge_of(first)
    assert got is not None
    ok, _ = check(dut, code, levels[slow[0]], TARGET, got[1], "first")
    assert ok
    assert [e for _, e in bench.claims][-2:] == [first, second]
    assert await bench.merge_of(second, timeout=1200) is None
    assert int(dut.hdr_regs_hbank_busy_q.value) == 0
    # the decoder takes the next header again
    ok, _, _ = await decode_one(bench, code, levels[slow[2]], TARGET, 0, "after busy")
    assert ok


@cocotb.test()
async def reset_mid_search(dut):
    """rst_n during a search discards it, and the next header decodes."""
    bench = DecBench(dut)
    await bench.start()
    code = hm.header_code(15, 9)
    bench.set_bank(0, code, TARGET)
    _, levels = header_words(code)
    out = decode_batch(code, levels[:200], TARGET)
    slow = [i for i in range(200) if out["cycles"][i] > 300]
    first = await bench.send(code, levels[slow[0]], 0)
    await ClockCycles(dut.clk, 200)
    assert int(dut.hdr_regs_hbank_busy_q.value) == 1
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.rst_edge_n.value = 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.hdr_regs_hbank_busy_q.value) == 0
    dut.rst_n.value = 1
    dut.rst_edge_n.value = 1
    assert await bench.merge_of(first, timeout=1000) is None
    ok, _, _ = await decode_one(bench, code, levels[slow[1]], TARGET, 0, "after reset")
    assert ok


@cocotb.test()
async def overrun_ignored(dut):
    """An overrun header has no entry, so it is neither claimed nor decoded."""
    bench = DecBench(dut)
    await bench.start()
    code = hm.header_code(15, 9)
    bench.set_bank(0, code, TARGET)
    _, levels = header_words(code)
    claims = len(bench.claims)
    await bench.send(code, levels[1], 0, overrun=True)
    await ClockCycles(dut.clk, 20)
    assert len(bench.claims) == claims and not bench.merges
