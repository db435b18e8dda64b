from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles
from crs_model import Profile
from crs_model.build import CW_MIN_CYCLES, LATENCY
from crs_model.header import (LOW_CONFIDENCE, RECEIVED, HeaderSettings, _search, decode,
                              decode_batch, rank_permutations)
from crs_model.header_bench import CORRELATION, TARGET, header_words
from crs_model.header_codes import header_code, join_levels, split_levels
from crs_model.regs import HBANK_BASE, STATUS, STATUS_BANK_VALID
from crs_model.rx_header import (CHECK_CYCLES, CODE, CTRL, LIMIT, METRIC0, METRIC1, ROW_WORDS, ROWS,
                                 SEARCH, STEPS, BankDescriptor, bank_writes, h_rows, offset_mask,
                                 pack_header)

from tb import apb as regs
from tb.fields import rx_out_user, unpack_symbols
from tb.plan import Plan
from tb.scoreboard import Scoreboard
from tb.traffic import finish, seed_for, settle_and_read, setup

DESCRIPTOR = (CODE, SEARCH, STEPS, METRIC0, METRIC1) + tuple(LIMIT + 4 * y for y in range(16))
OUTCOMES = ("corrected", "lowconf", "uncorr", "timeout", "overrun")

# headers that must all be decoded are placed this far past the end of the decode before them
SPACING_MARGIN = 8

# last beats of the second header of a pair, from the end of the first one's decode
BUSY_OFFSETS = (-3, -2, -1, 0, 1, 2)

# a legal bank that never accepts a path, so every context runs to its extension limit
EXHAUST = HeaderSettings.uniform(16, 256, delta_t=4, bias=1, table=CORRELATION)


def outcome(user):
    """Status class of a released header; None when the flags are not a defined combination."""
    flags = [name for name in ("lowconf", "uncorr", "timeout", "overrun") if user[name]]
    if user["rescued"] or len(flags) > 1:
        return None
    if flags and flags[0] != "lowconf" and user["corr_cnt"]:
        return None
    return flags[0] if flags else "corrected"


def payload_profile(build, tag, hbank=1, n=None, t=4):
    n = 11 * build.w if n is None else n
    return Profile(n, n - 2 * t, t, 0, 0, hbank, tag)


async def program_bank(registers, index, code, settings, rows=True, valid=True, values=None):
    """Rows (optional, `values` in place of those of the code) and descriptor back to back, then
    CTRL valid. Returns the last record."""
    base = HBANK_BASE[index]
    writes = [(o, v) for o, v in bank_writes(code, settings, rows=values) if rows or o >= CTRL]
    accesses = [(True, base + o, v, 0xF) for o, v in writes]
    if valid:
        accesses.append((True, base + CTRL, 1, 0xF))
    counts = registers.queue(accesses)
    return await registers.bench.apb_done(counts[-1])


async def write_words(registers, accesses):
    counts = registers.queue([(True, addr, data, 0xF) for addr, data in accesses])
    return [await registers.bench.apb_done(count) for count in counts]


async def expect_write(registers, addr, data, slverr, what):
    record = await registers.write(addr, data)
    assert record.slverr == slverr, f"{what}: pslverr {int(record.slverr)}, expected {int(slverr)}"
    return record


class HeaderPlan:
    """Receive schedule with headers placed from symbol 0, spaced by the model's decode times."""

    def __init__(self, bench, coder, profile, code, settings, lead=10):
        self.bench = bench
        self.build = bench.build
        self.plan = Plan(bench, coder, profile, lead=lead)
        self.code = code
        self.settings = settings
        self.outside = BankDescriptor.from_settings(code, settings).outside_search()
        self.headers = []
        self.free = 0
        self.last_end = -CW_MIN_CYCLES

    @property
    def index(self):
        return self.plan.index

    def beats(self):
        symbols = -(-self.code.bits // self.build.m)
        return -(-symbols // self.build.w)

    def header(self, levels, label="", gaps=None, fill=True):
        """One header at symbol 0 of the next beat. Returns its record with the model's decode.
        Without fill, the last beat of a header longer than one beat is left open for a strobe."""
        m = self.build.m
        self.plan.filler()
        spare_bits = -(-self.code.bits // m) * m - self.code.bits
        spare = self.bench.rng.getrandbits(spare_bits) if spare_bits else 0
        symbols, flat = pack_header(levels, m, spare)
        per_symbol = [flat[j * m:(j + 1) * m] for j in range(len(symbols))]
        record = self.plan.codeword(word=symbols, levels=per_symbol, kind=1, gaps=gaps)

        # a beat carries one strobe, so the rest of the header's last beat is filler
        if fill or self.beats() == 1:
            self.plan.filler()
        result = decode(self.code, levels, self.settings)
        end = record["index"] + self.beats() - 1 + sum((gaps or {}).values())
        busy = CHECK_CYCLES if result.flag == RECEIVED else self.outside + result.cycles
        record.update(label=label, levels=np.asarray(levels), result=result, end=end,
                      decoded=end >= self.free and end - self.last_end >= CW_MIN_CYCLES)
        if record["decoded"]:
            self.free = end + max(busy + SPACING_MARGIN, CW_MIN_CYCLES)
            self.last_end = end
        self.headers.append(record)
        return record

    def payload(self, errors=None):
        profile = self.plan.adopted(self.plan.index) or self.plan.profile
        errors = self.bench.rng.randint(0, profile.t) if errors is None else errors
        return self.plan.codeword(errors=errors)

    def payload_until(self, index):
        """Payload codewords back to back until the next header can follow at `index` or later."""
        while self.plan.index < index:
            self.payload()

    def wait_free(self):
        """Idle cycles until the decoder has finished with the last header."""
        self.plan.filler()
        if self.plan.index < self.free:
            self.plan.idle(self.free - self.plan.index)

    async def run(self, registers):
        self.plan.filler()
        start = await self.plan.run(registers)
        return start


def header_problems(bench, model_record):
    """Differences between the RTL release of a header and the model's."""
    end = model_record["end_edge"] + LATENCY
    seen = bench.rx_out
    if end not in seen:
        return ["not released"]
    user = rx_out_user(seen[end][1])
    m, w = bench.build.m, bench.build.w
    word = [unpack_symbols(seen[e][0], m, w)[s] if e in seen else None for e, s in model_record["slots"]]
    status = model_record["status"]
    expected = model_record["released"]
    problems = [f"{name} {user[name]}, expected {status[name]}" for name in status
                if user[name] != status[name]]
    if not user["eop"] or user["eop_kind"] != 1 or user["eop_idx"] != model_record["eop_idx"]:
        problems.append(f"end mark eop {user['eop']} kind {user['eop_kind']} idx {user['eop_idx']}")
    if word != expected:
        problems.append("released symbols differ")
    return problems


def summary(bench, board):
    counts = dict.fromkeys(OUTCOMES + ("undefined",), 0)
    for record in board.rx.headers.records():
        if record["state"] != "decoded":
            continue
        end = record["end_edge"] + LATENCY
        if end in bench.rx_out:
            counts[outcome(rx_out_user(bench.rx_out[end][1])) or "undefined"] += 1
    return ", ".join(f"{count} {name}" for name, count in counts.items() if count)


async def check(bench, registers, coder, label):
    await settle_and_read(bench, registers)
    board = Scoreboard(bench, check_tx=False, galois_code=coder.galois)
    failure = None
    try:
        board.check()
    except AssertionError as error:
        failure = error
    bench.log.info(f"{label}: headers seen {summary(bench, board)}")
    if failure:
        log_differences(bench, board)
    return board, failure


def log_differences(bench, board, limit=6):
    """Each header whose release differs from the model, with the two headers before it."""
    records = board.rx.headers.records()
    shown = 0
    for number, record in enumerate(records):
        if record["end_edge"] is None or not header_problems(bench, record):
            continue
        context = []
        for earlier in records[max(0, number - 2):number + 1]:
            end = earlier["end_edge"] + LATENCY if earlier["end_edge"] is not None else None
            user = rx_out_user(bench.rx_out[end][1]) if end in bench.rx_out else None
            seen = outcome(user) if user else "none"
            context.append(f"edge {earlier['start_edge']}..{earlier['end_edge']} model "
                           f"{earlier['outcome']} rtl {seen}")
        bench.log.info("header difference: " + " | ".join(context))
        shown += 1
        if shown == limit:
            break


def noisy_words(code, count, ebno, seed, errors=None):
    """Sent words and levels over AWGN; with errors, that many confident wrong bits instead."""
    rng = np.random.default_rng(seed)
    sent = code.encode(rng.integers(0, 2, (count, code.info_bits)))
    if errors is None:
        from crs_model import channel
        _, levels = channel.awgn_levels(sent, ebno, rng, rate=code.k / code.n)
        return sent, levels
    confidence = rng.integers(0, 4, sent.shape)
    hard = sent.copy()
    for row in range(count):
        flips = rng.choice(code.bits, errors, replace=False)
        hard[row, flips] ^= 1
        confidence[row, flips] = rng.integers(1, 4, errors)
    return sent, join_levels(hard, confidence)


def sequence_paths(code, levels, settings):
    """Best stored path of every ranked sequence searched alone, in received order. With a legal
    bank no context is stopped by the global count, so each runs as it does among the others."""
    hard, confidence = split_levels(np.asarray(levels)[None, :])
    ranking, _ = rank_permutations(code, confidence, settings.mode, settings.sequences)
    paths = []
    for y, permutation in enumerate(ranking[0]):
        gather = code.permutations[permutation]
        outputs = [np.zeros(1, np.int64), np.full(1, -1, np.int64), np.zeros(1, np.int64),
                   np.zeros((1, code.bits), np.uint8), np.zeros((1, 1), np.int64),
                   np.zeros((1, 1), np.int64), np.zeros(1, np.int64), np.zeros((1, 1), np.bool_),
                   np.zeros((1, 1), np.int64), np.zeros((1, 1), np.bool_)]
        _search(np.ascontiguousarray(hard[:, None, gather]),
                np.ascontiguousarray(confidence[:, None, gather]), np.ones(1, np.bool_), code.columns.astype(np.int64), code.info_bits,
                np.asarray(settings.table, np.int64), settings.delta_t, settings.bias,
                np.asarray(settings.limits[y:y + 1], np.int64), settings.step_limit,
                settings.global_limit, *outputs)
        found, best = bool(outputs[7][0, 0]), int(outputs[8][0, 0])
        word = outputs[3][0][code.inverse[permutation]] if found else None
        paths.append((found, best, word))
    return paths


def filled_rows(code, rng, columns=False):
    """Rows of H as a bank holds them, with random words in the rows past the code and, with
    columns, random bits past the code's columns of its own rows."""
    width = 32 * ROW_WORDS
    rows = [row | (rng.getrandbits(width - code.bits) << code.bits if columns else 0)
            for row in h_rows(code)]
    rows += [rng.getrandbits(width) | 1 for _ in range(code.parity_bits, ROWS)]
    return tuple(rows)


def caught_by_spare_rows(code, rows, bits):
    """A word that fails the parity of some row past the code, so a check over every row of the
    bank takes it for a corrupted one."""
    value = sum(int(bit) << b for b, bit in enumerate(bits))
    return any(bin(row & value).count("1") & 1 for row in rows[code.parity_bits:])


def busy_pairs(bench, coder, profile, code, settings, pairs, gaps=None):
    """Pairs of headers, the second one's last beat at its offset from the end of the first one's
    decode, each pair clear of the one before."""
    traffic = HeaderPlan(bench, coder, profile, code, settings)
    descriptor = BankDescriptor.from_settings(code, settings)
    placed = []
    for offset, first_levels, second_levels in pairs:
        traffic.plan.filler()
        traffic.plan.idle(1000)
        first = traffic.header(first_levels, "first of a pair")
        decode_end = first["end"] + descriptor.decode_time(first["result"]) - 1
        spread = traffic.beats() - 1 + sum((gaps or {}).values()) if traffic.beats() > 1 else 0
        traffic.plan.filler()
        traffic.plan.idle(decode_end + offset - spread - traffic.plan.index)
        later = traffic.header(second_levels, f"second at {offset:+d}", gaps=gaps if spread else None)
        assert later["end"] == decode_end + offset
        placed.append((offset, first, later))
    traffic.plan.filler()
    traffic.plan.idle(1000)
    return traffic, placed


# tests

@cocotb.test()
async def ctrl_upper_bits(dut):
    """CTRL writes with valid clear and other bits set, to banks never written and to one with
    legal contents, leave the bank invalid; a write without byte 0 leaves valid as it was."""
    bench, registers, coder = await setup(dut, seed_for(1111), 4000, galois_checks=False)
    code = header_code(15, 9)
    upper = (0x0000_0002, 0x0000_0100, 0x8000_0000, 0xFFFF_FFFE)
    problems = []

    async def probe(index, data, valid, strobes=0xF):
        base = HBANK_BASE[index]
        record = await registers.write(base + CTRL, data, strobes)
        ctrl = await registers.read(base + CTRL)
        status = await registers.read(STATUS)
        seen = status.data >> (STATUS_BANK_VALID + index) & 1
        if record.slverr or ctrl.data != valid or seen != valid:
            problems.append(f"bank {index} CTRL <= 0x{data:08x} strobes 0x{strobes:x}: pslverr "
                            f"{int(record.slverr)}, CTRL reads 0x{ctrl.data:x}, STATUS valid {seen}, "
                            f"expected {valid}")

    # both banks as after power-up, no word written
    for index in (1, 0):
        for data in upper:
            await probe(index, data, 0)
        await probe(index, 0xFFFF_FFFF, 0, strobes=0xE)

    # bank 1 with a legal descriptor, valid set and cleared by CTRL alone
    assert not (await program_bank(registers, 1, code, TARGET, valid=False)).slverr
    for data in upper:
        await probe(1, data, 0)
    await probe(1, 0xFFFF_FFFF, 0, strobes=0xE)
    await probe(1, 0x0000_0001, 1)
    await probe(1, 0xFFFF_FFFE, 1, strobes=0xE)
    await probe(1, 0xFFFF_FFFE, 0)

    for problem in problems:
        bench.log.error(problem)
    assert not problems, problems[0]
    await finish(bench, registers, coder, settle=20, check_tx=False)


@cocotb.test()
async def bank_and_traffic(dut):
    """Bank programming through APB, then payloads and headers at full rate."""
    bench, registers, coder = await setup(dut, seed_for(1101), 40000)
    build = bench.build
    code = header_code(15, 9)

    # program bank 0 row by row and read the descriptor back
    await expect_write(registers, HBANK_BASE[0] + CTRL, 1, True, "valid on an empty bank")
    record = await program_bank(registers, 0, code, TARGET)
    assert not record.slverr, "bank check refused the target bank"
    words = dict(bank_writes(code, TARGET))
    for offset in DESCRIPTOR[:6] + (0x000, 0x004, 0x17 * 0x40 + 4, CTRL):
        record = await registers.read(HBANK_BASE[0] + offset)
        expected = 1 if offset == CTRL else words[offset]
        assert record.data == expected, f"bank 0 offset 0x{offset:03x} reads 0x{record.data:x}"
    record = await registers.read(STATUS)
    assert record.data >> 18 & 3 == 1, f"STATUS bank valid bits {record.data >> 18 & 3}"

    # a header right after a payload, spaced so that every header is decoded
    profile = payload_profile(build, 0x21, n=min(build.n_max, 700), t=8)
    await registers.commit(profile, regs.COMMIT_RX)
    sent, levels = header_words(code)
    picks = [1000 + i for i in range(10)]
    traffic = HeaderPlan(bench, coder, profile, code, TARGET)
    traffic.payload()
    first = traffic.header(join_levels(sent[7], np.full(code.bits, 3)), "clean")
    for number in picks:
        traffic.payload_until(traffic.free)
        traffic.header(levels[number], f"target word {number}")
    traffic.payload_until(traffic.free)
    start = await traffic.run(registers)
    spaced = list(traffic.headers)
    assert all(r["decoded"] for r in spaced) and first["decoded"]
    bench.log.info(f"spaced headers from edge {start}, {len(spaced)} headers over {traffic.index} cycles")
    await bench.rx_drain()

    # alternating header and shortest payload, which packs the most live queue entries
    short = payload_profile(build, 0x22, t=16)
    await registers.commit(short, regs.COMMIT_RX)
    await ClockCycles(dut.clk, 4)
    alternating = HeaderPlan(bench, coder, short, code, TARGET)
    rng = np.random.default_rng(11)
    clean = join_levels(sent[:400], rng.integers(1, 4, (400, code.bits)))
    pairs = 1300 // 12 if build.w == 48 else 90
    for number in range(pairs):
        noisy = number % 9 == 4
        alternating.header(levels[2000 + number] if noisy else clean[number], "alternating")
        alternating.payload()
    # headers alone, 11 cycles apart, then one overrun at 10
    for number in range(100):
        alternating.plan.filler()
        alternating.plan.filler(build.w * (CW_MIN_CYCLES - alternating.beats()))
        alternating.header(clean[200 + number], "dense")
    alternating.plan.filler(build.w * (CW_MIN_CYCLES - 1 - alternating.beats()))
    alternating.header(clean[399], "overrun")
    start = await alternating.run(registers)
    bench.log.info(f"alternating headers from edge {start}, {len(alternating.headers)} headers "
                   f"over {alternating.index} cycles")

    board, failure = await check(bench, registers, coder, "bank and traffic")
    alternating.plan.check_edges()
    headers = board.rx.headers.records()
    problems = []
    for model_record in headers[:len(spaced)]:
        found = header_problems(bench, model_record)
        if model_record["outcome"] in ("busy", "overrun"):
            found.append(f"model outcome {model_record['outcome']}")
        if found:
            problems.append(f"spaced header at edge {model_record['start_edge']}: {'; '.join(found)}")
    gaps = [r["start_edge"] for r in headers[len(spaced):] if r["outcome"] in ("busy", "overrun")]
    bench.log.info(f"alternating and dense headers: {len(gaps)} released without a decode")
    for text in problems:
        bench.log.error(text)
    assert not problems, problems[0]
    if failure:
        raise failure


@cocotb.test()
async def target_words(dut):
    """RTL against the model on target words of the 20,000-word set at 4.0 dB."""
    bench, registers, coder = await setup(dut, seed_for(1102), 200000)
    build = bench.build
    code = header_code(15, 9)
    record = await program_bank(registers, 0, code, TARGET)
    assert not record.slverr
    profile = payload_profile(build, 0x31)
    await registers.commit(profile, regs.COMMIT_RX)

    sent, levels = header_words(code)
    picks = list(range(0, len(levels), 80))
    traffic = HeaderPlan(bench, coder, profile, code, TARGET)
    for number in picks:
        traffic.wait_free()
        traffic.header(levels[number], f"target word {number}")
    await traffic.run(registers)

    board, failure = await check(bench, registers, coder, "target words")
    headers = board.rx.headers.records()
    matched = 0
    for number, model_record in zip(picks, headers):
        problems = header_problems(bench, model_record)
        if model_record["outcome"] in ("busy", "overrun"):
            problems.append(f"model outcome {model_record['outcome']}")
        if problems:
            bench.log.error(f"target word {number}: {'; '.join(problems)}")
        else:
            matched += 1
    flags = [r["outcome"] for r in headers]
    bench.log.info(f"header rtl: {matched} of {len(picks)} match the model "
                   f"({flags.count('received')} received, {flags.count('valid')} valid, "
                   f"{flags.count('low_confidence')} low confidence, {flags.count('failure')} failures)")
    assert matched == len(picks) and len(headers) == len(picks)
    if failure:
        raise failure


@cocotb.test()
async def search_corners(dut):
    """Every permutation mode, a search that spends the whole extension budget, and equal best
    metrics on more than one sequence."""
    bench, registers, coder = await setup(dut, seed_for(1103), 60000)
    build = bench.build
    code = header_code(15, 9)
    cyclic = HeaderSettings.uniform(15, 273, delta_t=4, bias=-3, table=CORRELATION, mode="cyclic")
    squaring = HeaderSettings.uniform(4, 282, delta_t=4, bias=-3, table=CORRELATION, mode="squaring")
    assert not (await program_bank(registers, 0, code, cyclic)).slverr
    assert not (await program_bank(registers, 1, code, squaring)).slverr
    sent, levels = noisy_words(code, 40, 3.5, 31)

    # cyclic on bank 0, squaring on bank 1
    first = payload_profile(build, 0x41, hbank=1)
    second = payload_profile(build, 0x42, hbank=2)
    await registers.commit(first, regs.COMMIT_RX)
    traffic = HeaderPlan(bench, coder, first, code, cyclic)
    for number in range(8):
        traffic.wait_free()
        traffic.header(levels[number], "cyclic")
    await traffic.run(registers)
    await bench.rx_drain()
    await ClockCycles(dut.clk, traffic.free - traffic.plan.index + 8)
    await registers.commit(second, regs.COMMIT_RX)
    traffic = HeaderPlan(bench, coder, second, code, squaring)
    for number in range(8, 16):
        traffic.wait_free()
        traffic.header(levels[number], "squaring")
    await traffic.run(registers)
    await bench.rx_drain()
    await ClockCycles(dut.clk, traffic.free - traffic.plan.index + 8)

    # bank 0 becomes hybrid with a rule that no path passes: every context spends its limit
    await registers.commit(payload_profile(build, 0x43, hbank=0), regs.COMMIT_RX)
    await ClockCycles(dut.clk, 4)
    await expect_write(registers, HBANK_BASE[0] + CTRL, 0, False, "valid clear on an unused bank")
    assert not (await program_bank(registers, 0, code, EXHAUST, rows=False)).slverr
    third = payload_profile(build, 0x44, hbank=1)
    await registers.commit(third, regs.COMMIT_RX)

    pool, pool_levels = noisy_words(code, 600, 2.0, 32)
    out = decode_batch(code, pool_levels, EXHAUST)
    full = (out["extensions"] == 256).all(axis=1) & (out["flag"] == LOW_CONFIDENCE)
    longest = int(np.argmax(np.where(full, out["cycles"], -1)))
    ties = []
    for number in np.flatnonzero(out["flag"] == LOW_CONFIDENCE)[:200]:
        paths = sequence_paths(code, pool_levels[number], EXHAUST)
        best = max(b for f, b, _ in paths if f)
        tied = [y for y, (f, b, _) in enumerate(paths) if f and b == best]
        words = {paths[y][2].tobytes() for y in tied}
        if len(tied) > 1 and len(words) > 1:
            ties.append(int(number))
        if len(ties) == 3:
            break
    assert ties, "no word with tied best metrics on different paths"
    bench.log.info(f"full-budget word: {out['cycles'][longest]} search cycles, "
                   f"{int(out['extensions'][longest].sum())} extensions; tied words {ties}")

    traffic = HeaderPlan(bench, coder, third, code, EXHAUST)
    chosen = [traffic.header(pool_levels[longest], "full budget")]
    for number in ties:
        traffic.wait_free()
        chosen.append(traffic.header(pool_levels[number], "tied metrics"))
    for number in range(16, 24):
        traffic.wait_free()
        chosen.append(traffic.header(levels[number], "hybrid"))
    traffic.wait_free()
    await traffic.run(registers)

    board, failure = await check(bench, registers, coder, "search corners")
    problems = []
    for model_record in board.rx.headers.records():
        found = header_problems(bench, model_record)
        if model_record["outcome"] in ("busy", "overrun"):
            found.append(f"model outcome {model_record['outcome']}")
        if found:
            problems.append(f"header at edge {model_record['start_edge']}: {'; '.join(found)}")
    for text in problems:
        bench.log.error(text)
    assert not problems, problems[0]
    if failure:
        raise failure


@cocotb.test()
async def bank_rules(dut):
    """In-use refusals, presetn with a search in flight, and the bank check at its edges."""
    bench, registers, coder = await setup(dut, seed_for(1104), 40000)
    build = bench.build
    code = header_code(15, 9)
    base = HBANK_BASE[0]
    assert not (await program_bank(registers, 0, code, TARGET)).slverr

    # valid bank: rows and descriptor refused, CTRL clears it while unused
    await expect_write(registers, base + 0x40, 0, True, "row write on a valid bank")
    await expect_write(registers, base + SEARCH, 0, True, "descriptor write on a valid bank")
    await expect_write(registers, base + CTRL, 0, False, "valid clear on an unused bank")
    await expect_write(registers, base + CTRL, 1, False, "valid again")

    # named by the committed profile: every write refused, bank 1 free
    profile = payload_profile(build, 0x51, hbank=1)
    await registers.commit(profile, regs.COMMIT_RX)
    for offset in (CTRL, 0x40, SEARCH, LIMIT):
        await expect_write(registers, base + offset, 0, True, f"write 0x{offset:03x} to a bank in use")
    await expect_write(registers, HBANK_BASE[1] + 0x80, 0x5A5A, False, "row write to the other bank")
    await registers.read(HBANK_BASE[1] + 0x80)

    # presetn during a header search: the search survives and keeps the bank in use
    sent, levels = header_words(code)
    search = [n for n in range(3000, 3400) if decode(code, levels[n], TARGET).cycles > 500][:2]
    traffic = HeaderPlan(bench, coder, profile, code, TARGET)
    header = traffic.header(levels[search[0]], "search across presetn")
    traffic.plan.filler()
    start = await traffic.run(registers)
    await bench.edge_at(start + header["end"] + 60)
    record = await bench.reset_assert("presetn")
    registers.queue([(True, base + CTRL, 1, 0xF), (True, base + 0x44, 0, 0xF),
                     (False, base + CTRL, 0, 0xF), (False, STATUS, 0, 0xF)])
    await ClockCycles(dut.clk, 3)
    await bench.reset_release(record)
    after = bench.apb_issued
    first_access = await bench.apb_done(after - 3)
    assert first_access.slverr, "write in the first cycle after presetn reached a bank in use"
    await bench.apb_done(after)
    status = bench.apb_log[-1].data
    assert status >> 18 & 3 == 0, f"bank valid bits {status >> 18 & 3} after presetn"

    # after the search and the release the contents are back with valid alone
    await ClockCycles(dut.clk, LATENCY + 100)
    await expect_write(registers, base + CTRL, 1, False, "valid alone after presetn")
    record = await registers.read(base + SEARCH)
    assert record.data == dict(bank_writes(code, TARGET))[SEARCH]
    await registers.commit(profile, regs.COMMIT_RX)
    traffic = HeaderPlan(bench, coder, profile, code, TARGET)
    traffic.header(levels[search[0]], "same word after presetn")
    traffic.wait_free()
    traffic.header(levels[search[1]], "another word")
    traffic.wait_free()
    await traffic.run(registers)
    await bench.rx_drain()
    await ClockCycles(dut.clk, traffic.free - traffic.plan.index + 8)

    # bank check at P and P + 1, and at a limit sum of 4,096 and 4,097
    await registers.commit(payload_profile(build, 0x52, hbank=0), regs.COMMIT_RX)
    await ClockCycles(dut.clk, 4)
    await expect_write(registers, base + CTRL, 0, False, "valid clear")
    budget = BankDescriptor.from_settings(code, TARGET).extension_budget()
    cases = [
        ("L0 = P with 15 sequences", 15, [budget] + [256] * 14, False),
        ("L0 = P + 1", 15, [budget + 1] + [256] * 14, True),
        ("limit sum 4,096", 16, [256] * 16, False),
        ("limit sum 4,097", 16, [257] + [256] * 15, True),
        ("L15 = 0", 16, [256] * 15 + [0], True),
    ]
    search_word = dict(bank_writes(code, TARGET))[SEARCH]
    for what, sequences, limits, refused in cases:
        accesses = [(base + SEARCH, search_word & ~0x1F | sequences)]
        accesses += [(base + LIMIT + 4 * y, value) for y, value in enumerate(limits)]
        await write_words(registers, accesses)
        await expect_write(registers, base + CTRL, 1, refused, f"bank check, {what}")
        if not refused:
            await expect_write(registers, base + CTRL, 0, False, "valid clear")
    descriptor_cases = [
        ("delta-T 3", SEARCH, search_word & ~0x7F00 | 3 << 8),
        ("squaring with a polynomial basis", CODE, 4 | 15 << 8 | 9 << 16 | 1 << 24 | 1 << 28),
        ("mode 3", CODE, 4 | 15 << 8 | 9 << 16 | 3 << 24),
        ("S = 761", STEPS, 761 & 0x3FF),
        ("agree below disagree", METRIC0, 0x0000_0100),
    ]
    await write_words(registers, [(base + LIMIT + 4 * y, 256) for y in range(16)])
    for what, offset, value in descriptor_cases:
        good = dict(bank_writes(code, TARGET))[offset]
        await write_words(registers, [(base + offset, value)])
        await expect_write(registers, base + CTRL, 1, True, f"bank check, {what}")
        await write_words(registers, [(base + offset, good)])
    await expect_write(registers, base + CTRL, 1, False, "bank check, target settings")

    board, failure = await check(bench, registers, coder, "bank rules")
    if failure:
        raise failure


@cocotb.test()
async def bank_words_presetn(dut):
    """presetn alone after rows and descriptor words are written to both banks: row words and
    every descriptor word read back as last written, a write refused before the reset changes
    nothing, both valid bits clear, and CTRL alone makes bank 0 valid again."""
    bench, registers, coder = await setup(dut, seed_for(1108), 20000, galois_checks=False)
    rng = bench.rng
    code = header_code(15, 9)
    rows = (0x000, 0x040, 0x5EC)
    assert not (await program_bank(registers, 0, code, TARGET)).slverr, "bank 0 refused"
    written = [dict(bank_writes(code, TARGET)), {}]

    # bank 1 left invalid: random words, one written twice and one a half at a time
    for offset in rows + DESCRIPTOR:
        written[1][offset] = rng.getrandbits(32)
    await write_words(registers, [(HBANK_BASE[1] + o, v) for o, v in written[1].items()])
    written[1][0x5EC] = rng.getrandbits(32)
    await expect_write(registers, HBANK_BASE[1] + 0x5EC, written[1][0x5EC], False, "row word written again")
    written[1][0x040] = rng.getrandbits(32)
    for strobes in (0x3, 0xC):
        record = await registers.write(HBANK_BASE[1] + 0x040, written[1][0x040], strobes)
        assert not record.slverr, f"row write with strobes 0x{strobes:x} refused"
    await expect_write(registers, HBANK_BASE[0] + 0x040, ~written[0][0x040] & 0xFFFF_FFFF, True,
                       "row write to a valid bank")

    async def read_back(when):
        problems = []
        for index, base in enumerate(HBANK_BASE):
            for offset in rows + DESCRIPTOR:
                expected = written[index][offset] & offset_mask(offset)
                record = await registers.read(base + offset)
                if record.slverr or record.data != expected:
                    problems.append(f"bank {index} word 0x{offset:03x} {when}: 0x{record.data:08x}"
                                    f"{' with pslverr' if record.slverr else ''}, expected 0x{expected:08x}")
        return problems

    # bank 1 read before the reset as well, so that a word read wrongly after it is told apart
    problems = await read_back("before presetn")
    record = await bench.reset_assert("presetn")
    await ClockCycles(dut.clk, 3)
    await bench.reset_release(record)
    status = await registers.read(STATUS)
    if status.data >> 18 & 3:
        problems.append(f"bank valid bits {status.data >> 18 & 3} after presetn")
    for index, base in enumerate(HBANK_BASE):
        record = await registers.read(base + CTRL)
        if record.slverr or record.data:
            problems.append(f"bank {index} CTRL 0x{record.data:x} after presetn")
    problems += await read_back("after presetn")
    await expect_write(registers, HBANK_BASE[0] + CTRL, 1, False, "bank 0 valid with CTRL alone")
    bench.log.info(f"{2 * len(rows + DESCRIPTOR)} bank words read back before and after presetn")
    for problem in problems:
        bench.log.error(problem)
    assert not problems, f"{len(problems)} bank reads differ, first: {problems[0]}"
    await finish(bench, registers, coder, settle=20, check_tx=False)


@cocotb.test()
async def reset_in_search(dut):
    """rst_n in the middle of a header search; the next headers decode normally."""
    bench, registers, coder = await setup(dut, seed_for(1105), 30000)
    build = bench.build
    code = header_code(15, 9)
    assert not (await program_bank(registers, 0, code, TARGET)).slverr
    profile = payload_profile(build, 0x61)
    await registers.commit(profile, regs.COMMIT_RX)
    sent, levels = header_words(code)
    long = [n for n in range(4000, 4400) if decode(code, levels[n], TARGET).cycles > 450]

    traffic = HeaderPlan(bench, coder, profile, code, TARGET)
    header = traffic.header(levels[long[0]], "cut by rst_n")
    traffic.payload()
    start = await traffic.run(registers)
    await bench.edge_at(start + header["end"] + 150)

    # the next headers wait on the bus for tready, inside the cut search's old window
    after = HeaderPlan(bench, coder, profile, code, TARGET, lead=0)
    after.header(levels[long[1]], "first after rst_n")
    after.wait_free()
    after.header(levels[long[2]], "second after rst_n")
    after.wait_free()
    after.plan.filler()
    record = await bench.reset_assert("rst_n")
    bench.rx_replace(after.plan.stream.cycles())
    await ClockCycles(dut.clk, 5)
    await bench.reset_release(record)

    board, failure = await check(bench, registers, coder, "reset in search")
    headers = board.rx.headers.records()
    problems = []
    for model_record in headers[1:]:
        found = header_problems(bench, model_record)
        if model_record["outcome"] in ("busy", "overrun"):
            found.append(f"model outcome {model_record['outcome']}")
        if found:
            problems.append(f"header at edge {model_record['start_edge']}: {'; '.join(found)}")
    for text in problems:
        bench.log.error(text)
    assert len(headers) == 3 and not problems, problems[0] if problems else f"{len(headers)} headers"
    if failure:
        raise failure


@cocotb.test()
async def worst_case_words(dut):
    """Words with many errors: every header leaves at its fixed latency with one defined status."""
    bench, registers, coder = await setup(dut, seed_for(1106), 60000)
    build = bench.build
    code = header_code(15, 9)
    assert not (await program_bank(registers, 0, code, TARGET)).slverr
    profile = payload_profile(build, 0x71)
    await registers.commit(profile, regs.COMMIT_RX)

    rng = np.random.default_rng(61)
    _, confident = noisy_words(code, 40, None, 62, errors=9)
    random_words = join_levels(rng.integers(0, 2, (40, code.bits)), rng.integers(0, 4, (40, code.bits)))
    faint = join_levels(rng.integers(0, 2, (10, code.bits)), np.zeros((10, code.bits), np.int64))
    pool = list(confident) + list(random_words) + list(faint)

    # spaced, each with its own search, then bursts that meet busy and overrun
    traffic = HeaderPlan(bench, coder, profile, code, TARGET)
    for levels in pool[:30]:
        traffic.wait_free()
        traffic.header(levels, "worst case")
    for number, levels in enumerate(pool[30:]):
        gap = (10, 11, 12, 40, 200)[number % 5]
        traffic.plan.filler()
        traffic.plan.idle(gap - traffic.beats())
        traffic.header(levels, "burst")
    await traffic.run(registers)
    await bench.rx_drain()
    await ClockCycles(dut.clk, 1000)

    # RS(63, 59) spans three beats on the small build; no context reaches its depth K
    wide = header_code(63, 59)
    assert not (await program_bank(registers, 1, wide, TARGET)).slverr
    second = payload_profile(build, 0x72, hbank=2)
    await registers.commit(second, regs.COMMIT_RX)
    traffic.plan.check_edges()
    traffic = HeaderPlan(bench, coder, second, wide, TARGET)
    sent, levels = noisy_words(wide, 6, 4.0, 63)
    traffic.header(join_levels(sent[0], np.full(wide.bits, 2)), "wide clean")
    for row in levels[1:]:
        traffic.wait_free()
        traffic.header(row, "wide", gaps={1: 3} if traffic.beats() > 1 else None)
    await traffic.run(registers)

    board, failure = await check(bench, registers, coder, "worst case")
    traffic.plan.check_edges()
    flags = [r["outcome"] for r in board.rx.headers.records()[-6:]]
    assert flags == ["received"] + ["failure"] * 5, f"wide headers decoded as {flags}"
    undefined = []
    late = []
    cycles = []
    for model_record in board.rx.headers.records():
        end = model_record["end_edge"] + LATENCY
        user = rx_out_user(bench.rx_out[end][1]) if end in bench.rx_out else None
        if user is None or not user["eop"]:
            late.append(model_record["start_edge"])
        elif outcome(user) is None:
            undefined.append(model_record["start_edge"])
        if model_record.get("result") is not None:
            cycles.append(model_record["result"].cycles)
    bench.log.info(f"worst case: {len(board.rx.headers.records())} headers, model search cycles up to "
                   f"{max(cycles)} against a step limit of {TARGET.step_limit}")
    assert not late, f"headers not released at their fixed latency: {late[:5]}"
    assert not undefined, f"headers with an undefined status: {undefined[:5]}"
    if failure:
        raise failure


@cocotb.test()
async def presetn_at_strobe(dut):
    """presetn first seen at the edge of a header strobe, and the traffic around it."""
    bench, registers, coder = await setup(dut, seed_for(1107), 20000)
    build, rng = bench.build, bench.rng
    code = header_code(15, 9)
    base = HBANK_BASE[0]
    reset = build.reset_profile
    assert not (await program_bank(registers, 0, code, TARGET)).slverr
    profile = payload_profile(build, 0x81, n=700, t=8)
    await registers.commit(profile, regs.COMMIT_RX)
    sent, levels = header_words(code)

    # a decoded header, then one at presetn with the decoder free and a payload behind it that
    # is still open when STATUS is read
    traffic = HeaderPlan(bench, coder, profile, code, TARGET)
    traffic.payload()
    decoded = traffic.header(levels[5000], "before presetn")
    traffic.wait_free()
    traffic.payload()
    cut = traffic.header(levels[5001], "at presetn")
    open_payload = traffic.payload()
    traffic.plan.assume(reset, open_payload["index"] + (profile.n - 1) // build.w - 1)
    later = [traffic.payload() for _ in range(2)]
    unbanked = traffic.header(levels[5002], "under the reset profile")
    later.append(traffic.payload())

    running = cocotb.start_soon(traffic.run(registers))
    while traffic.plan.start is None:
        await ClockCycles(dut.clk, 1)
    start = traffic.plan.start
    await bench.edge_at(start + cut["index"] - 1)
    record = await bench.reset_assert("presetn")
    assert record.first == start + cut["index"], f"presetn first seen at edge {record.first}"
    status_count = registers.queue([(False, STATUS, 0, 0xF)])[0]
    await ClockCycles(dut.clk, rng.randint(3, 5))
    await bench.reset_release(record)
    status = await bench.apb_done(status_count)
    await running
    await bench.rx_drain()
    await ClockCycles(dut.clk, 16)

    # the contents survive, so valid alone brings the bank back, and the same word decodes
    await expect_write(registers, base + CTRL, 1, False, "valid alone after presetn")
    search = await registers.read(base + SEARCH)
    assert search.data == dict(bank_writes(code, TARGET))[SEARCH], "bank contents lost at presetn"
    await registers.commit(profile, regs.COMMIT_RX)
    again = HeaderPlan(bench, coder, profile, code, TARGET)
    again.payload()
    retried = again.header(levels[5001], "same word after presetn")
    again.wait_free()
    again.payload()
    await again.run(registers)

    board, failure = await check(bench, registers, coder, "presetn at a header strobe")
    traffic.plan.check_edges()
    again.plan.check_edges()
    assert status.edge == max(e for e in bench.pready_low if e >= record.first) + 1
    assert status.data >> 18 & 3 == 0, f"STATUS 0x{status.data:x}: a bank is still valid after presetn"
    assert status.data & 0xFF == profile.tag and status.data >> 16 & 1, \
        f"STATUS 0x{status.data:x}: expected tag 0x{profile.tag:x} with the reset profile pending"

    # rejected strobes: the one at presetn under the old profile, the later one under the reset profile
    for header, tag in ((cut, profile.tag), (unbanked, reset.tag)):
        edge = start + header["index"] + LATENCY
        user = rx_out_user(bench.rx_out[edge][1]) if edge in bench.rx_out else None
        assert user is not None, f"header beat at input edge {edge - LATENCY} not released"
        assert user["rej"] and not user["sop"] and not user["eop"] and user["sop_kind"] == 1 \
            and user["sop_idx"] == 0 and user["sop_tag"] == tag, \
            f"header strobe at input edge {edge - LATENCY}: {user}"
        word = [unpack_symbols(bench.rx_out[edge][0], build.m, build.w)[j] for j in range(len(header["sent"]))]
        assert word == header["sent"], f"rejected header at input edge {edge - LATENCY} was changed"
    for payload, tag in [(open_payload, profile.tag)] + [(p, reset.tag) for p in later]:
        word, user = traffic.plan.released(payload)
        assert user is not None and user["eop_tag"] == tag and not user["uncorr"] and word == payload["word"], \
            f"payload at index {payload['index']}: {user}"

    headers = board.rx.headers.records()
    assert [r["start_edge"] for r in headers] == [start + decoded["index"], again.plan.start + retried["index"]], \
        f"headers opened at {[r['start_edge'] for r in headers]}"
    problems = []
    for model_record in headers:
        found = header_problems(bench, model_record)
        if model_record["outcome"] in ("busy", "overrun"):
            found.append(f"model outcome {model_record['outcome']}")
        if found:
            problems.append(f"header at edge {model_record['start_edge']}: {'; '.join(found)}")
    for text in problems:
        bench.log.error(text)
    assert not problems, problems[0]
    if failure:
        raise failure


@cocotb.test()
async def busy_edge(dut):
    """Pairs of headers, the second ending from three edges before to two edges after the end of
    the first one's decode, then the same with a three-beat header whose strobe comes well before
    that end on the small build."""
    bench, registers, coder = await setup(dut, seed_for(1108), 60000)
    build = bench.build
    code = header_code(15, 9)
    assert not (await program_bank(registers, 0, code, TARGET)).slverr
    profile = payload_profile(build, 0x91)
    await registers.commit(profile, regs.COMMIT_RX)
    _, levels = header_words(code)
    searched = [row for row in levels[6000:6400] if decode(code, row, TARGET).flag != RECEIVED]
    pairs = [(offset, searched[2 * n], searched[2 * n + 1]) for n, offset in enumerate(BUSY_OFFSETS)]
    traffic, placed = busy_pairs(bench, coder, profile, code, TARGET, pairs)
    await traffic.run(registers)
    await bench.rx_drain()
    await ClockCycles(dut.clk, 1000)

    # RS(63, 59) spans three beats on the small build and one on the large
    wide = header_code(63, 59)
    assert not (await program_bank(registers, 1, wide, TARGET)).slverr
    second = payload_profile(build, 0x92, hbank=2)
    await registers.commit(second, regs.COMMIT_RX)
    _, wide_levels = noisy_words(wide, 16, 4.0, 64)
    wide_levels = [row for row in wide_levels if decode(wide, row, TARGET).flag != RECEIVED]
    pairs = [(offset, wide_levels[2 * n], wide_levels[2 * n + 1]) for n, offset in enumerate((-1, 0, -2, 1))]
    wide_traffic, wide_placed = busy_pairs(bench, coder, second, wide, TARGET, pairs, gaps={1: 3})
    await wide_traffic.run(registers)

    board, failure = await check(bench, registers, coder, "busy edge")
    traffic.plan.check_edges()
    wide_traffic.plan.check_edges()
    records = {r["start_edge"]: r for r in board.rx.headers.records()}
    problems = []
    for plan, pair_list in ((traffic, placed), (wide_traffic, wide_placed)):
        for offset, first, later in pair_list:
            for header, decoded in ((first, True), (later, offset >= 0)):
                model_record = records.get(plan.plan.start + header["index"])
                if model_record is None:
                    problems.append(f"header at index {header['index']} opened no codeword")
                    continue
                found = header_problems(bench, model_record)
                if (model_record["outcome"] not in ("busy", "overrun")) != decoded:
                    found.append(f"model outcome {model_record['outcome']}")
                if found:
                    problems.append(f"{header['label']}, edge {model_record['start_edge']}: {'; '.join(found)}")
    for text in problems:
        bench.log.error(text)
    assert not problems, problems[0]
    if failure:
        raise failure


@cocotb.test()
async def step_limit_rebank(dut):
    """A search of about 600 cycles on bank 0, then the bank cleared, given S = 20 and L_0 = 5,
    made valid again and named once more for one more searched header."""
    bench, registers, coder = await setup(dut, seed_for(1110), 20000)
    build = bench.build
    code = header_code(7, 3)
    base = HBANK_BASE[0]
    long = HeaderSettings(limits=(273,), delta_t=4, bias=100, table=CORRELATION)
    short = replace(long, limits=(5,), step_limit=20)
    assert not (await program_bank(registers, 0, code, long)).slverr
    profile = payload_profile(build, 0xA1)
    await registers.commit(profile, regs.COMMIT_RX)

    # three confident wrong bits, the longest search of the set
    _, levels = noisy_words(code, 40, None, 81, errors=3)
    results = [decode(code, row, long) for row in levels]
    first = max(range(len(levels)),
                key=lambda n: results[n].cycles if results[n].flag == LOW_CONFIDENCE else -1)
    second = next(n for n in range(len(levels)) if n != first and results[n].flag != RECEIVED)
    assert results[first].cycles > 500, f"longest search {results[first].cycles} cycles"
    bench.log.info(f"first search {results[first].cycles} cycles, second under S = 20: "
                   f"{decode(code, levels[second], short).cycles} cycles")

    traffic = HeaderPlan(bench, coder, profile, code, long)
    traffic.header(levels[first], "long search")
    traffic.wait_free()
    await traffic.run(registers)
    await bench.rx_drain()

    # bank 0 released, then given the short step limit
    await registers.commit(payload_profile(build, 0xA2, hbank=0), regs.COMMIT_RX)
    await ClockCycles(dut.clk, 4)
    await expect_write(registers, base + CTRL, 0, False, "valid clear on an unused bank")
    await write_words(registers, [(base + STEPS, short.step_limit), (base + LIMIT, short.limits[0])])
    await expect_write(registers, base + CTRL, 1, False, "valid with S = 20")
    await registers.commit(profile, regs.COMMIT_RX)

    again = HeaderPlan(bench, coder, profile, code, short)
    again.header(levels[second], "short step limit")
    again.wait_free()
    await again.run(registers)

    board, failure = await check(bench, registers, coder, "step limit of a new bank")
    problems = []
    for model_record in board.rx.headers.records():
        found = header_problems(bench, model_record)
        if model_record["outcome"] in ("busy", "overrun"):
            found.append(f"model outcome {model_record['outcome']}")
        if found:
            problems.append(f"header at edge {model_record['start_edge']}: {'; '.join(found)}")
    for text in problems:
        bench.log.error(text)
    assert len(board.rx.headers.records()) == 2 and not problems, \
        problems[0] if problems else f"{len(board.rx.headers.records())} headers"
    if failure:
        raise failure


@cocotb.test()
async def unused_rows(dut):
    """Clean RS(7,3) headers on a bank whose rows 12 to 23 hold nonzero words, each ending twelve
    cycles after the end of the decode of the one before."""
    bench, registers, coder = await setup(dut, seed_for(1109), 20000)
    build = bench.build
    code = header_code(7, 3)
    settings = HeaderSettings.uniform(4, 60, delta_t=4, bias=-3, table=CORRELATION)
    rows = filled_rows(code, bench.rng)
    assert not (await program_bank(registers, 0, code, settings, values=rows)).slverr
    profile = payload_profile(build, 0xB1)
    await registers.commit(profile, regs.COMMIT_RX)

    # codewords that some spare row would reject
    rng = np.random.default_rng(91)
    sent = code.encode(rng.integers(0, 2, (64, code.info_bits)))
    sent = [bits for bits in sent if caught_by_spare_rows(code, rows, bits)][:16]
    assert len(sent) == 16, f"only {len(sent)} codewords fail a spare row"
    words = [join_levels(bits, rng.integers(1, 4, code.bits)) for bits in sent]

    traffic = HeaderPlan(bench, coder, profile, code, settings)
    descriptor = BankDescriptor.from_settings(code, settings)
    for levels in words:
        record = traffic.header(levels, "clean")
        assert record["result"].flag == RECEIVED and record["decoded"]
        decode_end = record["end"] + descriptor.decode_time(record["result"]) - 1
        traffic.plan.filler()
        traffic.plan.idle(decode_end + 12 - traffic.plan.index)
    await traffic.run(registers)

    board, failure = await check(bench, registers, coder, "unused rows")
    traffic.plan.check_edges()
    headers = board.rx.headers.records()
    problems = []
    for model_record in headers:
        found = header_problems(bench, model_record)
        if model_record["outcome"] != "received":
            found.append(f"model outcome {model_record['outcome']}")
        if found:
            problems.append(f"header at edge {model_record['start_edge']}: {'; '.join(found)}")
    for text in problems:
        bench.log.error(text)
    assert len(headers) == len(words) and not problems, \
        problems[0] if problems else f"{len(headers)} headers"
    if failure:
        raise failure


@cocotb.test()
async def unused_rows_random(dut):
    """Random codes and settings on both banks, random words in the rows and columns that the
    codes do not use, and clean and noisy headers."""
    bench, registers, coder = await setup(dut, seed_for(1112), 60000)
    build, rng = bench.build, bench.rng
    codes = rng.sample([(7, 3), (7, 5), (15, 11), (31, 27)], 2)
    plans = []
    for index, (n, k) in enumerate(codes):
        code = header_code(n, k)
        mode = rng.choice(("cyclic", "squaring", "hybrid"))
        count = {"cyclic": code.n, "squaring": code.m, "hybrid": code.m * code.n}[mode]
        sequences = rng.randint(1, min(16, count))
        budget = BankDescriptor.from_settings(code, HeaderSettings.uniform(
            1, 1, delta_t=4, bias=-3, table=CORRELATION)).extension_budget()
        longest = min(budget, 4096 // sequences, code.info_bits + 100)
        limits = tuple(rng.randint(code.info_bits + 8, longest) for _ in range(sequences))
        settings = HeaderSettings(limits=limits, delta_t=rng.choice((2, 4, 8)),
                                  bias=rng.choice((-6, -3, 0)), table=CORRELATION, mode=mode)
        rows = filled_rows(code, rng, columns=True)
        assert not (await program_bank(registers, index, code, settings, values=rows)).slverr, \
            f"bank {index} refused RS({n},{k}) {settings}"
        bench.log.info(f"bank {index}: RS({n},{k}) {mode}, Y {sequences}, limits {limits}, "
                       f"delta-T {settings.delta_t}, B {settings.bias}")
        plans.append((code, settings))

    # clean words, then one to three confident wrong bits
    seeds = np.random.default_rng(rng.getrandbits(32))
    for index, (code, settings) in enumerate(plans):
        profile = payload_profile(build, 0xC1 + index, hbank=index + 1)
        await registers.commit(profile, regs.COMMIT_RX)
        traffic = HeaderPlan(bench, coder, profile, code, settings)
        for number in range(12):
            sent = code.encode(seeds.integers(0, 2, code.info_bits))
            confidence = seeds.integers(0, 4, code.bits)
            hard = sent.copy()
            if number % 3:
                flips = seeds.choice(code.bits, number % 3 + (number > 6), replace=False)
                hard[flips] ^= 1
                confidence[flips] = seeds.integers(0, 3, len(flips))
            traffic.wait_free()
            traffic.header(join_levels(hard, confidence), "random")
        traffic.wait_free()
        await traffic.run(registers)
        await bench.rx_drain()
        traffic.plan.check_edges()

    board, failure = await check(bench, registers, coder, "unused rows, random")
    problems = []
    for model_record in board.rx.headers.records():
        found = header_problems(bench, model_record)
        if model_record["outcome"] in ("busy", "overrun"):
            found.append(f"model outcome {model_record['outcome']}")
        if found:
            problems.append(f"header at edge {model_record['start_edge']}: {'; '.join(found)}")
    for text in problems:
        bench.log.error(text)
    assert not problems, problems[0]
    if failure:
        raise failure
