import os
from dataclasses import replace
from pathlib import Path

# compiled kernels are cached in the build folder
os.environ.setdefault("NUMBA_CACHE_DIR",
                      str(Path(__file__).resolve().parents[2] / "build" / "hdr_dv" / "numba"))

import numpy as np
import pytest

from crs_model import LATENCY, Build, Profile, RegModel, RxModel
from crs_model import regs as regmap
from crs_model.header import (FAILURE, LOW_CONFIDENCE, RECEIVED, VALID, HeaderSettings,
                              check_settings, decode)
from crs_model.header_bench import CORRELATION, TARGET, header_words
from crs_model.header_codes import header_code, join_levels, split_levels
from crs_model.rx_header import (CTRL, SEARCH, STEPS, LIMIT, CODE, METRIC0, BankCode,
                                 BankDescriptor, bank_writes, h_rows, pack_header)

BUILDS = {"large": Build.large(), "small": Build.small()}
BANK = regmap.HBANK_BASE


def program(reg, index, code, settings, basis=0, edge=None):
    """Rows and descriptor, then the valid bit. Returns the PSLVERR of the valid write."""
    base = BANK[index]
    for offset, value in bank_writes(code, settings, basis):
        assert reg.write(base + offset, value, edge=edge) is False
    return reg.write(base + CTRL, 1, edge=edge)


def header_profile(build, hbank, tag):
    n = 11 * build.w
    return Profile(n, n - 8, 4, hbank=hbank, tag=tag)


class Feed:
    """Beats into an RxModel, one edge each, with commits placed through the register model."""

    def __init__(self, build, seed=1):
        self.build = build
        self.rng = np.random.default_rng(seed)
        self.rx = RxModel(build, build.reset_profile)
        self.reg = RegModel(build)
        self.reg.attach("rx", self.rx)
        self.edge = 10

    def commit(self, profile):
        self.reg.write(regmap.PROF_NK, profile.nk_word(), edge=self.edge)
        self.reg.write(regmap.PROF_CTL, profile.ctl_word(), edge=self.edge + 1)
        assert self.reg.write(regmap.COMMIT, 1, edge=self.edge + 2) is False
        self.rx.commit(self.edge + 2, profile)
        self.edge += 5

    def beat(self, hard=None, levels=None, **strobe):
        w, m = self.build.w, self.build.m
        if hard is None:
            hard = self.rng.integers(0, 1 << m, w).tolist()
        if levels is None:
            levels = [7 if (s >> i) & 1 else 0 for s in hard for i in range(m)]
        self.rx.beat(self.edge, hard, levels, **strobe)
        self.edge += 1

    def header(self, levels, spare=0):
        """A header from symbol 0; the rest of its last beat is filler. Returns its first edge."""
        w, m = self.build.w, self.build.m
        symbols, flat = pack_header(levels, m, spare)
        first = self.edge
        while symbols:
            hard = symbols[:w] + self.rng.integers(0, 1 << m, max(0, w - len(symbols))).tolist()
            beat_levels = flat[:w * m] + [7 if (s >> i) & 1 else 0 for s in hard[len(symbols):]
                                          for i in range(m)]
            strobe = dict(sop=True, sop_idx=0, kind=1) if self.edge == first else {}
            self.beat(hard, beat_levels, **strobe)
            symbols, flat = symbols[w:], flat[w * m:]
        return first

    def idle(self, count):
        self.edge += count

    def output(self, edge):
        return {out.edge: out for out in self.rx.outputs()}[edge + LATENCY]


@pytest.fixture(scope="module")
def words():
    code = header_code(15, 9)
    sent, levels = header_words(code, words=400)
    return code, sent, levels


# bank registers and the bank check

def test_bank_code_matches_header_code():
    for nk in ((7, 3), (15, 9), (31, 27)):
        code = header_code(*nk)
        descriptor = BankDescriptor.from_settings(code, TARGET)
        bank = BankCode(descriptor, h_rows(code))
        assert np.array_equal(bank.columns, code.columns.astype(np.int64))
        assert np.array_equal(bank.permutations, code.permutations)
        assert np.array_equal(bank.H, code.H)


def test_descriptor_words_round_trip():
    code = header_code(15, 9)
    settings = HeaderSettings(limits=(5, 17, 282), delta_t=64, bias=-300, table=(3, -128, 0, -1,
                              127, 100, -2, -7), step_limit=760, mode="squaring")
    descriptor = BankDescriptor.from_settings(code, settings)
    words = descriptor.words()
    assert words[CODE] == 4 | 15 << 8 | 9 << 16 | 1 << 24
    assert words[SEARCH] == 3 | 64 << 8 | (-300 & 0xFFFF) << 16
    assert words[STEPS] == 760
    assert words[METRIC0] == 0xFF00_8003 and words[LIMIT + 8] == 282
    back = BankDescriptor.from_words(words | {CTRL: 0})
    assert back == descriptor and back.settings() == settings


@pytest.mark.parametrize("name", ["large", "small"])
def test_bank_map_and_status(name):
    build = BUILDS[name]
    reg = RegModel(build)
    code = header_code(15, 9)
    for index in range(2):
        base = BANK[index]
        for offset in (0x030, 0x5FC, 0x600, 0x7FC, 0x818, 0x83C, 0x880, 0xFFC, 0x002):
            assert reg.read(base + offset) == (0, True)
            assert reg.write(base + offset, 1) is True
        assert reg.write(base + 0x5EC, 0xDEAD_BEEF) is False
        assert reg.read(base + 0x5EC) == (0xDEAD_BEEF, False)
        assert reg.write(base + 0x5EC, 0, strb=0x3) is False
        assert reg.read(base + 0x5EC) == (0xDEAD_0000, False)
        assert reg.write(base + STEPS, 0xFFFF_FFFF) is False
        assert reg.read(base + STEPS) == (0x3FF, False)
        assert reg.write(base + CODE, 0xFFFF_FFFF) is False
        assert reg.read(base + CODE) == (0x13FF_FF0F, False)
        assert reg.write(base + LIMIT + 60, 0xFFFF_FFFF) is False
        assert reg.read(base + LIMIT + 60) == (0x1FFF, False)

        # a bad descriptor stays invalid, a good one sets the STATUS bit
        assert reg.write(base + CTRL, 1) is True
        assert reg.read(base + CTRL) == (0, False)
        assert program(reg, index, code, TARGET) is False
        assert reg.read(base + CTRL) == (1, False)
        assert reg.read(regmap.STATUS)[0] >> 18 & 3 == (1 if index == 0 else 3)
        rows = h_rows(code)
        assert reg.read(base + 5 * 0x40 + 4) == (rows[5] >> 32 & 0xFFFF_FFFF, False)


def test_bank_check_rules():
    code = header_code(15, 9)
    base = BankDescriptor.from_settings(code, TARGET)
    assert base.check() == [] and base.extension_budget() == 282
    limits = lambda *values: tuple(values) + (0,) * (16 - len(values))
    broken = [
        replace(base, m=7, n=127, k=125),
        replace(base, n=14),
        replace(base, k=0),
        replace(base, k=15),
        replace(base, m=5, n=31, k=26, limits=limits(*[200] * 16)),
        replace(base, m=6, n=63, k=58),
        replace(base, mode=3),
        replace(base, basis=1),
        replace(base, basis=1, mode=1),
        replace(base, sequences=0),
        replace(base, sequences=17),
        replace(base, mode=1, sequences=5, limits=limits(*[200] * 5)),
        replace(base, mode=0, sequences=16, limits=limits(*[200] * 16)),
        replace(base, delta_t=0),
        replace(base, delta_t=3),
        replace(base, delta_t=128),
        replace(base, table=(0, 1, 0, -3, 0, -5, 0, -7)),
        replace(base, delta_t=4, table=(0, -1, -5, -6, 0, -5, 0, -7)),
        replace(base, step_limit=0),
        replace(base, step_limit=761),
        replace(base, step_limit=1, limits=limits(*[1] * 16)),
        replace(base, limits=limits(*[256] * 15, 283)),
        replace(base, limits=limits(*[256] * 15, 0)),
        replace(base, limits=limits(*[256] * 15, 257)),
    ]
    for descriptor in broken:
        assert descriptor.check(), descriptor
    legal = [
        replace(base, m=6, n=63, k=59, limits=limits(*[256] * 16)),
        replace(base, basis=1, mode=0, sequences=15),
        replace(base, mode=1, sequences=4, limits=limits(*[282] * 4)),
        replace(base, limits=limits(*[256] * 15, 256)),
        replace(base, sequences=15, limits=limits(*[256] * 14, 282)),
        replace(base, delta_t=64, table=(-64, -64, 0, -3, 0, -5, 0, -7), limits=limits(*[189] * 16)),
        replace(base, step_limit=3, limits=limits(*[1] * 16)),
    ]
    for descriptor in legal:
        assert descriptor.check() == [], descriptor


def test_bank_check_agrees_with_header_model():
    rng = np.random.default_rng(5)
    for nk in ((7, 3), (15, 9), (31, 27)):
        code = header_code(*nk)
        for _ in range(300):
            mode = ("cyclic", "squaring", "hybrid")[rng.integers(3)]
            table = tuple(int(v) for v in rng.integers(-9, 3, 8))
            step_limit = int(rng.choice([1, 100, 380, 759, 760]))
            settings = HeaderSettings(
                limits=tuple(int(v) for v in rng.integers(1, 300, rng.integers(1, 17))),
                delta_t=int(rng.choice([1, 2, 3, 4, 64])), bias=-3, table=table,
                step_limit=step_limit, mode=mode)
            expected = not check_settings(settings, code)
            assert (BankDescriptor.from_settings(code, settings).check() == []) == expected


def test_extension_budget_edges():
    code = header_code(15, 9)
    base = BankDescriptor.from_settings(code, TARGET)
    p = base.extension_budget()
    at = replace(base, sequences=1, limits=(p,) + (0,) * 15)
    over = replace(base, sequences=1, limits=(p + 1,) + (0,) * 15)
    assert at.check() == [] and over.check()
    nonpositive = replace(base, table=(0, -2, -1, -4, 0, -6, -2, -9), sequences=1)
    assert nonpositive.extension_budget() == 189
    positive = replace(base, table=(0, -3, 1, -9, 1, -16, 1, -24), sequences=1)
    assert positive.extension_budget() == 151


# register rules around banks

def test_commit_needs_a_valid_bank():
    build = BUILDS["large"]
    reg = RegModel(build)
    profile = header_profile(build, 1, 7)
    reg.write(regmap.PROF_NK, profile.nk_word())
    reg.write(regmap.PROF_CTL, profile.ctl_word())
    assert reg.write(regmap.COMMIT, 1) is True
    assert program(reg, 0, header_code(15, 9), TARGET) is False
    assert reg.write(regmap.COMMIT, 1) is False
    assert reg.committed("rx") == profile
    reg.write(regmap.PROF_CTL, replace(profile, hbank=2).ctl_word())
    assert reg.write(regmap.COMMIT, 1) is True
    reg.write(regmap.PROF_CTL, replace(profile, hbank=3).ctl_word())
    assert reg.write(regmap.COMMIT, 1) is True


def test_bank_in_use_and_presetn():
    build = BUILDS["large"]
    feed = Feed(build)
    reg = feed.reg
    code = header_code(15, 9)
    base = BANK[0]
    assert program(reg, 0, code, TARGET, edge=2) is False

    # a valid bank refuses row and descriptor writes, CTRL can clear it while unused
    assert reg.write(base + 0x40, 0, edge=3) is True
    assert reg.write(base + SEARCH, 0, edge=4) is True
    assert reg.write(base + CTRL, 0, edge=5) is False
    assert reg.write(base + 0x40, 0x1234, edge=6) is False
    assert reg.write(base + 0x40, h_rows(code)[1] & 0xFFFF_FFFF, edge=7) is False
    assert reg.write(base + CTRL, 1, edge=8) is False

    # named by the committed profile: every write refused, even CTRL
    feed.commit(header_profile(build, 1, 3))
    for offset in (CTRL, 0x40, SEARCH):
        assert reg.write(base + offset, 0, edge=feed.edge) is True
        feed.idle(1)
    assert reg.write(BANK[1] + 0x40, 5, edge=feed.edge) is False

    # presetn clears valid and keeps the contents; valid alone brings the bank back
    reg.reset()
    feed.idle(4)
    feed.rx.finish(feed.edge)
    assert reg.read(regmap.STATUS)[0] >> 18 & 3 == 0
    assert reg.read(base + SEARCH)[0] == BankDescriptor.from_settings(code, TARGET).words()[SEARCH]
    feed.rx.commit(feed.edge, build.reset_profile)
    feed.idle(4)
    assert reg.write(base + CTRL, 1, edge=feed.edge) is False
    assert reg.read(regmap.STATUS)[0] >> 18 & 3 == 1


def test_bank_words_without_reset_value():
    """Rows and descriptor words read as unknown until written, keep the last accepted write
    through presetn, and only the valid bits clear."""
    build = BUILDS["small"]
    reg = RegModel(build)
    code = header_code(15, 9)
    base = BANK[1]
    descriptor = (CODE, SEARCH, STEPS, METRIC0, METRIC0 + 4) + tuple(LIMIT + 4 * y for y in range(16))
    for offset in (0x000, 0x5EC) + descriptor:
        assert reg.read(base + offset) == (None, False)
    assert reg.read(base + CTRL) == (0, False)

    # a byte of a word leaves the word unknown
    assert reg.write(base + 0x040, 0xAB, strb=0x1) is False
    assert reg.read(base + 0x040) == (None, False)
    assert reg.write(base + 0x040, 0x1234_5600, strb=0xE) is False
    assert reg.read(base + 0x040) == (0x1234_56AB, False)

    # the last accepted write stays, a refused one changes nothing
    assert program(reg, 1, code, TARGET) is False
    written = dict(bank_writes(code, TARGET))
    assert reg.write(base + 0x040, 0xFFFF, edge=None) is True
    assert reg.write(base + SEARCH, 0, edge=None) is True
    reg.reset(datapath=False)
    assert reg.read(regmap.STATUS)[0] >> 19 & 1 == 0
    assert reg.read(base + CTRL) == (0, False)
    for offset in (0x000, 0x040, 0x5EC) + descriptor:
        assert reg.read(base + offset) == (written[offset], False), hex(offset)
    reg.reset()
    assert reg.read(base + SEARCH) == (written[SEARCH], False)


@pytest.mark.parametrize("name", ["large", "small"])
def test_header_framing_and_results(name, words):
    build = BUILDS[name]
    code, sent, levels = words
    feed = Feed(build, seed=3)
    assert program(feed.reg, 1, code, TARGET, edge=2) is False
    feed.commit(header_profile(build, 2, 9))
    feed.beat()
    m, w = build.m, build.w
    symbols = -(-code.bits // m)
    assert symbols == (6 if name == "large" else 8)

    expected = decode_all(code, levels[:60])
    firsts = []
    for row in levels[:60]:
        firsts.append(feed.header(row, spare=0b1011))
        feed.idle(700)
    feed.rx.finish(feed.edge + LATENCY)
    records = feed.rx.headers.records()
    assert len(records) == 60
    flags = set()
    for record, first, row, result in zip(records, firsts, levels[:60], expected):
        hard, _ = split_levels(row)
        flags.add(result.flag)
        assert record["start_edge"] == first and record["outcome"] == result.flag_name
        mask = result.mask if result.flag != FAILURE else np.zeros(code.bits, np.uint8)
        bits = hard ^ mask
        released = record["released"]
        for b in range(code.bits):
            assert (released[b // m] >> (b % m)) & 1 == bits[b]
        spare = symbols * m - code.bits
        assert released[-1] >> (m - spare) == 0b1011 & ((1 << spare) - 1)
        status = record["status"]
        assert status["corr_cnt"] == int(mask.sum())
        assert status["lowconf"] == int(result.flag == LOW_CONFIDENCE)
        assert status["uncorr"] == int(result.flag == FAILURE)
        assert not status["timeout"] and not status["overrun"]

        # released in place, status on the beat of the last symbol
        end = record["end_edge"]
        assert end == first + (symbols - 1) // w
        out = feed.output(end)
        assert out.tuser["eop"] == 1 and out.tuser["eop_kind"] == 1 and out.tuser["eop_tag"] == 9
        assert out.tuser["eop_idx"] == (symbols - 1) % w
        assert out.tuser["corr_cnt"] == status["corr_cnt"]
        assert feed.output(first).tuser["sop"] == 1
        seen = [s for e in range(first, end + 1) for s in feed.output(e).data][:symbols]
        assert seen == released
    assert {RECEIVED, VALID, LOW_CONFIDENCE} <= flags


def decode_all(code, rows):
    return [decode(code, row, TARGET) for row in rows]


def test_failure_overrun_and_busy(words):
    build = BUILDS["large"]
    code, sent, levels = words
    feed = Feed(build, seed=4)
    short = HeaderSettings.uniform(4, 1, delta_t=4, bias=-3, table=CORRELATION)
    assert program(feed.reg, 0, code, short, edge=2) is False
    assert program(feed.reg, 1, code, TARGET, edge=3) is False
    noisy = [row for row in levels if not code.is_codeword(split_levels(row)[0])]
    clean = join_levels(sent[0], np.full(code.bits, 3))

    # one extension per context never reaches depth K
    feed.commit(header_profile(build, 1, 1))
    feed.header(noisy[0])
    feed.idle(200)
    record = feed.rx.headers.records()[-1]
    assert record["outcome"] == "failure" and record["status"]["uncorr"] == 1
    assert record["released"] == record["received"]

    # overrun: a header ending fewer than 11 cycles after the last one taken
    feed.commit(header_profile(build, 2, 2))
    taken = feed.header(clean)
    feed.idle(9)
    over = feed.header(noisy[1])
    feed.idle(10)
    feed.header(clean)
    records = feed.rx.headers.records()[-3:]
    assert [r["outcome"] for r in records] == ["received", "overrun", "received"]
    assert records[1]["status"]["overrun"] == 1 and records[1]["released"] == records[1]["received"]
    assert over - taken == 10

    # busy: a header inside the previous search times out, one after it decodes
    feed.idle(100)
    searched = feed.header(noisy[2])
    record = feed.rx.headers.records()[-1]
    end = record["decode_end"]
    assert end - searched == 2 * 15 + 16 + 19 + record["result"].cycles - 1
    feed.idle(40)
    feed.header(noisy[3])
    feed.idle(end + 10 - feed.edge)
    feed.header(noisy[4])
    records = feed.rx.headers.records()[-2:]
    assert records[0]["outcome"] == "busy" and records[0]["status"]["timeout"] == 1
    assert records[0]["status"]["uncorr"] == 0 and records[0]["released"] == records[0]["received"]
    assert records[1]["outcome"] in ("valid", "low_confidence")

    # one edge before the end of a decode times out, the end itself is decoded
    feed.idle(records[1]["decode_end"] - 1 - feed.edge)
    feed.header(noisy[5])
    feed.idle(20)
    feed.header(noisy[6])
    feed.idle(feed.rx.headers.records()[-1]["decode_end"] - feed.edge)
    feed.header(noisy[7])
    records = feed.rx.headers.records()[-3:]
    assert [r["outcome"] == "busy" for r in records] == [True, False, False]
    assert records[2]["end_edge"] == records[1]["decode_end"]

    # the decode keeps its bank in use, rst_n ends it
    assert feed.reg.bank_in_use(1, feed.edge)
    feed.commit(build.reset_profile)
    feed.idle(3)
    assert feed.reg.bank_in_use(1, feed.edge)
    feed.rx.reset(feed.edge)
    feed.idle(3)
    assert not feed.reg.bank_in_use(1, feed.edge)


def test_rejected_headers():
    build = BUILDS["small"]
    code = header_code(15, 9)
    feed = Feed(build, seed=6)
    feed.beat(sop=True, sop_idx=0, kind=1)
    assert program(feed.reg, 0, code, TARGET, edge=feed.edge) is False
    feed.idle(1)
    feed.commit(header_profile(build, 1, 5))
    feed.beat(sop=True, sop_idx=3, kind=1)
    feed.beat(sop=True, sop_idx=0, kind=1)
    outputs = {out.edge - LATENCY: out.tuser for out in feed.rx.outputs()}
    strobes = [(e, u["rej"], u["sop"], u["sop_tag"]) for e, u in sorted(outputs.items())
               if u["rej"] or u["sop"]]
    assert [s[1:] for s in strobes] == [(1, 0, 0), (1, 0, 5), (0, 1, 5)]

    # presetn clears the valid bit, so the next header strobe is rejected
    feed.idle(2000)
    feed.reg.reset()
    feed.beat(sop=True, sop_idx=0, kind=1)
    assert feed.output(feed.edge - 1).tuser["rej"] == 1
