import math
from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles
from crs_model import Profile
from crs_model.header import RECEIVED, VALID, HeaderSettings, decode
from crs_model.header_bench import CORRELATION, header_words
from crs_model.header_codes import header_code
from crs_model.regs import HBANK_BASE, RegModel
from crs_model.rx_header import (ABANDON, CODE, CTRL, LIMIT, ROW_STRIDE, SEARCH, BankDescriptor,
                                 bank_writes, offset_in_map, offset_mask, pack_header)

from tb import apb as regs
from tb.plan import Plan
from tb.scoreboard import Scoreboard
from tb.traffic import finish, seed_for, settle_and_read, setup
from top_gates import rescue_word
from top_header import HeaderPlan, header_problems, payload_profile, write_words
from top_interleave import check_blocks

SEQUENCES_MAX = 16
ROWS_MAX = 24
ROW_WORDS_MAX = 12
BLOCK_BEATS_MAX = 64

# search settings of the limit banks, the header tests' correlation table
DELTA_T = 4
BIAS = -3
STEP_LIMIT = 760
LIMIT_SUM_MAX = 4096

# a header search that outlasts presetn, its handover and the LIMIT_y writes after it
SEARCH_AFTER_PRESETN = 250

# close pairs of Chase failures, and the hard successes that drain the engine after each
CLOSE_PAIRS_RANDOM = 3
CLOSE_DRAIN = 124


def full_codes():
    """(m, n, k) of every full-length header code a bank can describe."""
    return [(m, (1 << m) - 1, k) for m in range(2, 7) for k in range(1, (1 << m) - 1)]


def rows_of(code):
    m, n, k = code
    return m * (n - k)


def bits_of(code):
    m, n, _ = code
    return m * n


def descriptor(code, sequences, mode=2):
    """A bank descriptor that passes every rule of the bank check but the size limits."""
    m, n, k = code
    sequences = min(sequences, (n, m, m * n)[mode])
    base = BankDescriptor(m=m, n=n, k=k, mode=mode, basis=0, sequences=sequences, delta_t=DELTA_T,
                          bias=BIAS, step_limit=STEP_LIMIT, table=CORRELATION,
                          limits=(1,) * SEQUENCES_MAX)
    limit = min(256, base.extension_budget(), LIMIT_SUM_MAX // sequences)
    limits = (limit,) * sequences + (0,) * (SEQUENCES_MAX - sequences)
    return replace(base, sequences=sequences, limits=limits)


def limit_codes(build):
    """Header codes at and just above HDR_ROWS and HDR_BITS, each breaking no other limit."""
    codes = full_codes()
    rows, bits = build.hdr_rows, build.hdr_bits
    fit = [c for c in codes if rows_of(c) <= rows and bits_of(c) <= bits]
    cases = [("rows at HDR_ROWS", max(fit, key=lambda c: (rows_of(c), bits_of(c))), False)]
    widest = max(fit, key=lambda c: (bits_of(c), rows_of(c)))
    if widest != cases[0][1]:
        cases.append(("bits at HDR_BITS", widest, False))
    over_rows = [c for c in codes if rows_of(c) > rows and bits_of(c) <= bits]
    if over_rows:
        cases.append(("rows above HDR_ROWS", min(over_rows, key=lambda c: (rows_of(c), -bits_of(c))), True))
    over_bits = [c for c in codes if bits_of(c) > bits and rows_of(c) <= rows]
    if over_bits:
        cases.append(("bits above HDR_BITS", min(over_bits, key=lambda c: (bits_of(c), -rows_of(c))), True))
    return cases


def mapped_writes(build, code, settings):
    """Row and descriptor writes of a bank that lie inside the build's map, CTRL excluded."""
    return [(offset, value) for offset, value in bank_writes(code, settings)
            if offset_in_map(offset, build.hdr_rows, build.hdr_bits // 32)]


def bank_check(build, bank):
    return bank.check(build.hdr_rows, build.hdr_bits, build.hdr_contexts)


async def expect(registers, write, addr, data, slverr, what, value=None):
    record = await (registers.write(addr, data) if write else registers.read(addr))
    assert record.slverr == slverr, f"{what}: pslverr {int(record.slverr)}, expected {int(slverr)}"
    if value is not None:
        assert record.data == value, f"{what}: read 0x{record.data:08x}, expected 0x{value:08x}"
    return record


async def status(registers):
    return (await registers.read(regs.STATUS)).data


@cocotb.test()
async def build_register(dut):
    """BUILD gives N_MAX, ETA_MAX and PAR_MAX = 2·T_LIMIT, LIMITS gives ILV_LIMIT, HDR_CONTEXTS,
    HDR_ROWS and HDR_BITS, and both ignore writes."""
    bench, registers, _ = await setup(dut, seed_for(1701), 2000, galois_checks=False)
    build = bench.build
    model = RegModel(build)
    expected = build.n_max | build.eta_max << 12 | 2 * build.t_limit << 16 | 4 << 24
    limits = build.ilv_limit | build.hdr_contexts << 8 | build.hdr_rows << 16 | build.hdr_bits << 23
    assert model.read(regs.BUILD) == (expected, False), "model disagrees on BUILD"
    assert model.read(regs.LIMITS) == (limits, False), "model disagrees on LIMITS"
    for address, name, value in ((regs.BUILD, "BUILD", expected), (regs.LIMITS, "LIMITS", limits)):
        await expect(registers, False, address, 0, False, name, value)
        await expect(registers, True, address, 0xFFFF_FFFF, False, f"write to {name}")
        await expect(registers, False, address, 0, False, f"{name} after a write", value)
    await expect(registers, False, regs.ID, 0, False, "ID", 0xC5EC << 16 | build.m << 8 | build.w)
    bench.log.info(f"BUILD 0x{expected:08x}, PAR_MAX {2 * build.t_limit}, LIMITS 0x{limits:08x}: "
                   f"ILV_LIMIT {build.ilv_limit}, HDR_CONTEXTS {build.hdr_contexts}, "
                   f"HDR_ROWS {build.hdr_rows}, HDR_BITS {build.hdr_bits}")


@cocotb.test()
async def profile_limits(dut):
    """Commits just above T_LIMIT and ILV_LIMIT are refused and change nothing, those at them are
    taken."""
    bench, registers, coder = await setup(dut, seed_for(1702), 20000)
    build = bench.build
    w, t_limit, depth = build.w, build.t_limit, build.ilv_limit
    ilv = depth.bit_length() - 1
    n = 11 * w
    longest = min(build.n_max, BLOCK_BEATS_MAX * w // depth)
    info = await registers.read(regs.BUILD)

    at_limits = Profile(longest, longest - 2 * t_limit, t_limit, build.eta_max, 1, 0, 0x21, ilv)
    at_t = Profile(n, n - 2 * t_limit, t_limit, 0, 0, 0, 0x22)
    at_depth = Profile(n + 3, n + 1, 1, 0, 0, 0, 0x23, ilv)
    refused = []
    if t_limit < 16:
        refused += [Profile(n, n - 2 * (t_limit + 1), t_limit + 1, 0, 0, 0, 0x31),
                    Profile(longest, longest - 2 * (t_limit + 1), t_limit + 1, build.eta_max, 1, 0, 0x32,
                            ilv),
                    Profile(n + 32, n, 16, 0, 0, 0, 0x33)]
    if depth < 4:
        refused += [Profile(n, n - 2 * t_limit, t_limit, 0, 0, 0, 0x34, ilv + 1),
                    Profile(n, n - 2, 1, 0, 0, 0, 0x35, ilv + 1)]
    refused += [Profile(n + 34, n, 17, 0, 0, 0, 0x36), Profile(n, n - 2, 1, 0, 0, 0, 0x37, 3)]
    for profile in refused + [at_limits, at_t, at_depth]:
        assert profile.check(build) == (profile not in refused), f"model disagrees on {profile}"

    async def refuse_all(current):
        for profile in refused:
            await expect(registers, True, regs.PROF_NK, profile.nk_word(), False, "PROF_NK")
            await expect(registers, True, regs.PROF_CTL, profile.ctl_word(), False, "PROF_CTL")
            await expect(registers, False, regs.PROF_NK, 0, False, "PROF_NK read back", profile.nk_word())
            await expect(registers, False, regs.PROF_CTL, 0, False, "PROF_CTL read back", profile.ctl_word())
            for directions in (regs.COMMIT_RX | regs.COMMIT_TX, regs.COMMIT_RX, regs.COMMIT_TX):
                await expect(registers, True, regs.COMMIT, directions, True,
                             f"COMMIT {directions} of t = {profile.t}, I = {profile.depth}")
            await expect(registers, True, regs.COMMIT, 0, False, f"COMMIT 0 with t = {profile.t}")
            value = await status(registers)
            assert value & 0x3_FFFF == current.tag | current.tag << 8, \
                f"STATUS 0x{value:05x} after refusing t = {profile.t}, I = {profile.depth}"
            await expect(registers, False, regs.BUILD, 0, False, "BUILD after a refusal", info.data)

    # refusals from the reset profile, then each profile at the limits taken on both sides
    await refuse_all(build.reset_profile)
    for profile in (at_t, at_depth, at_limits):
        await expect(registers, True, regs.PROF_NK, profile.nk_word(), False, "PROF_NK")
        await expect(registers, True, regs.PROF_CTL, profile.ctl_word(), False, "PROF_CTL")
        await expect(registers, True, regs.COMMIT, regs.COMMIT_RX | regs.COMMIT_TX, False,
                     f"COMMIT of t = {profile.t}, I = {profile.depth}")
        await ClockCycles(dut.clk, 4)
        value = await status(registers)
        assert value & 0x3_FFFF == profile.tag | profile.tag << 8, \
            f"STATUS 0x{value:05x} after committing t = {profile.t}, I = {profile.depth}"
        await refuse_all(profile)

    # a shadow that breaks a limit is checked as it stands at COMMIT, so fixing it first is enough
    await expect(registers, True, regs.PROF_NK, refused[0].nk_word(), False, "PROF_NK")
    await expect(registers, True, regs.PROF_CTL, refused[0].ctl_word(), False, "PROF_CTL")
    await registers.commit(at_t, regs.COMMIT_RX)
    await ClockCycles(dut.clk, 4)
    value = await status(registers)
    assert value & 0x3_FFFF == at_t.tag | at_limits.tag << 8, f"STATUS 0x{value:05x} after a receive commit"
    await finish(bench, registers, coder, settle=10, check_tx=False)


@cocotb.test()
async def bank_limits(dut):
    """H_ROW words beyond HDR_ROWS and HDR_BITS, LIMIT_y beyond HDR_CONTEXTS, and the bank check
    at and just above each size limit."""
    bench, registers, coder = await setup(dut, seed_for(1703), 20000, galois_checks=False)
    build = bench.build
    rows, words, contexts = build.hdr_rows, build.hdr_bits // 32, build.hdr_contexts
    rng = bench.rng

    # row words inside the limits hold data, those beyond are outside the map
    for index, base in enumerate(HBANK_BASE):
        inside = [(0, 0), (0, words - 1), (rows - 1, 0), (rows - 1, words - 1)]
        outside = [(0, words), (rows - 1, words)]
        if words < ROW_WORDS_MAX:
            outside += [(0, ROW_WORDS_MAX - 1), (rows // 2, ROW_WORDS_MAX - 1)]
        if rows < ROWS_MAX:
            outside += [(rows, 0), (ROWS_MAX - 1, words - 1)]
        values = {}
        for row, word in inside:
            values[(row, word)] = rng.getrandbits(32)
            await expect(registers, True, base + row * ROW_STRIDE + 4 * word, values[(row, word)], False,
                         f"bank {index} H_ROW {row} word {word}")
        for row, word in outside:
            address = base + row * ROW_STRIDE + 4 * word
            await expect(registers, True, address, 0xFFFF_FFFF, True, f"bank {index} H_ROW {row} word {word}")
            await expect(registers, False, address, 0, True, f"bank {index} H_ROW {row} word {word}", 0)
        for (row, word), value in values.items():
            await expect(registers, False, base + row * ROW_STRIDE + 4 * word, 0, False,
                         f"bank {index} H_ROW {row} word {word} after writes beyond the limits", value)

        # LIMIT_y from HDR_CONTEXTS on reads zero and keeps nothing, without an error
        for y in range(SEQUENCES_MAX):
            await expect(registers, True, base + LIMIT + 4 * y, 0x100 + y, False, f"bank {index} LIMIT_{y}")
        for y in range(SEQUENCES_MAX):
            await expect(registers, False, base + LIMIT + 4 * y, 0, False, f"bank {index} LIMIT_{y}",
                         0x100 + y if y < contexts else 0)

    # bank check: each case written whole, CTRL refused or taken, and read back
    fit = limit_codes(build)[0][1]
    cases = [(what, descriptor(code, contexts), refused) for what, code, refused in limit_codes(build)]
    cases.append(("Y = HDR_CONTEXTS", descriptor(fit, contexts), False))
    if contexts < SEQUENCES_MAX:
        # L_y for y from HDR_CONTEXTS on reads zero, so the check also finds those limits out of range
        cases.append(("Y = HDR_CONTEXTS + 1", descriptor(fit, contexts + 1), True))
    else:
        cases.append(("Y = 17", replace(descriptor(fit, 16), sequences=17), True))
    for index, base in enumerate(HBANK_BASE):
        for what, bank, refused in cases:
            broken = bank_check(build, bank)
            assert bool(broken) == refused, f"model disagrees on {what}: {broken}"
            await write_words(registers, [(base + o, v) for o, v in sorted(bank.words().items())])
            await expect(registers, True, base + CTRL, 1, refused, f"bank {index} valid, {what}")
            await expect(registers, False, base + CTRL, 0, False, f"bank {index} CTRL, {what}",
                         int(not refused))
            value = await status(registers)
            assert value >> (18 + index) & 1 == int(not refused), \
                f"STATUS 0x{value:05x}, bank {index}, {what}"
            for offset in (CODE, SEARCH):
                await expect(registers, False, base + offset, 0, False, f"bank {index} 0x{offset:03x}, {what}",
                             bank.words()[offset])
            if not refused:
                await expect(registers, True, base + CTRL, 0, False, f"bank {index} valid clear, {what}")
    bench.log.info("bank check cases: " + ", ".join(
        f"{what} RS({bank.n}, {bank.k}) Y = {bank.sequences}" for what, bank, _ in cases))
    await finish(bench, registers, coder, settle=10, check_tx=False)


def traffic_bank(build):
    """The largest of the traffic codes that fits the banks, with HDR_CONTEXTS sequences."""
    fit = [nk for nk in ((15, 9), (15, 11), (7, 3), (7, 5)) if
           rows_of((int(math.log2(nk[0] + 1)), *nk)) <= build.hdr_rows and
           bits_of((int(math.log2(nk[0] + 1)), *nk)) <= build.hdr_bits]
    settings = HeaderSettings.uniform(build.hdr_contexts, 256, delta_t=DELTA_T, bias=BIAS, table=CORRELATION)
    return header_code(*fit[0]), settings


def limit_profile(build, tag, hbank=0):
    """The longest profile with t = T_LIMIT and I = ILV_LIMIT, Chase at ETA_MAX."""
    depth = build.ilv_limit
    n = min(build.n_max, BLOCK_BEATS_MAX * build.w // depth)
    t = build.t_limit
    profile = Profile(n, n - 2 * t, t, build.eta_max, int(build.eta_max > 0), hbank, tag,
                      depth.bit_length() - 1)
    assert replace(profile, hbank=0).check(build), f"model refuses {profile}"
    return profile


@cocotb.test()
async def limit_traffic(dut):
    """Blocks of t = T_LIMIT and I = ILV_LIMIT with up to t errors a codeword, headers from a bank
    with HDR_CONTEXTS sequences, and transmit blocks at the limits, against the model."""
    bench, registers, coder = await setup(dut, seed_for(1704), 60000)
    build, rng = bench.build, bench.rng
    profile = limit_profile(build, 0x41, hbank=1)
    n, t, depth = profile.n, profile.t, profile.depth

    # bank 0 with the largest code that fits and HDR_CONTEXTS sequences
    code, settings = traffic_bank(build)
    accesses = [(HBANK_BASE[0] + o, v) for o, v in mapped_writes(build, code, settings)]
    accesses.append((HBANK_BASE[0] + CTRL, 1))
    records = await write_words(registers, accesses)
    assert not any(r.slverr for r in records), "bank writes refused"

    # header words: searched and corrected, and already codewords
    _, levels = header_words(code, words=400)
    results = [decode(code, levels[i], settings) for i in range(len(levels))]
    searched = [i for i, r in enumerate(results) if r.flag == VALID and r.cycles > 0][:3]
    clean = [i for i, r in enumerate(results) if r.flag == RECEIVED][:1]
    assert len(searched) == 3 and clean, "no header words of each kind"

    traffic = HeaderPlan(bench, coder, build.reset_profile, code, settings)
    plan = traffic.plan
    plan.commit(profile, plan.index)
    plan.idle(4)
    blocks = []

    def block(**kwargs):
        blocks.append(plan.block(**kwargs))

    # blocks with t errors in every codeword, random counts up to t, and a burst of I·t line symbols
    for _ in range(3):
        block(errors=t)
    for _ in range(4):
        block(errors=[rng.randint(0, t) for _ in range(depth)])
    block(burst=(rng.randrange(n * depth - depth * t), depth * t))

    # headers between blocks, each placed once the decode before it is over
    headers = []
    for number in searched + clean + searched[:1]:
        headers.append(traffic.header(levels[number], f"header word {number}"))
        while plan.index < traffic.free:
            block(errors=[rng.randint(0, t) for _ in range(depth)])
    block(errors=t)
    start = await traffic.run(registers)

    # transmit blocks at the limits on the committed profile
    count = build.w // math.gcd(depth * profile.k, build.w)
    messages = [rng.randrange(1 << build.m) for _ in range(2 * count * depth * profile.k)]
    bench.tx_send(messages)
    await bench.tx_wait()

    await settle_and_read(bench, registers)
    board = Scoreboard(bench, check_tx=True, galois_code=coder.galois)
    board.check()
    plan.check_edges()
    check_blocks(plan, blocks, "blocks at the limits")
    model_records = board.rx.headers.records()
    assert len(model_records) == len(headers), \
        f"{len(model_records)} headers in the model, {len(headers)} sent"
    for header, record in zip(headers, model_records):
        assert header["decoded"], f"{header['label']} planned inside a busy window"
        problems = header_problems(bench, record)
        assert not problems, f"{header['label']}: {'; '.join(problems)}"
    corrected = sum(e for record in blocks for e in record["errors"])
    bench.log.info(f"limit traffic from edge {start}: {len(blocks)} blocks of I = {depth}, t = {t}, "
                   f"n = {n} with {corrected} symbol errors, {len(headers)} headers with "
                   f"{build.hdr_contexts} sequences, {len(messages)} transmit symbols")


@cocotb.test()
async def limit_rescue(dut):
    """A Chase rescue and a failure at t = T_LIMIT and I = ILV_LIMIT, against the model."""
    bench, registers, coder = await setup(dut, seed_for(1705), 30000)
    build, rng = bench.build, bench.rng
    assert build.eta_max > 0, "no Chase engine on this build"
    profile = limit_profile(build, 0x42)
    t, depth = profile.t, profile.depth
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, plan.index)
    plan.idle(4)

    def successes():
        # enough hard successes after a failure to finish its soft decode in time
        for _ in range(-(-32 // depth)):
            plan.block(errors=[rng.randint(0, t) for _ in range(depth)])

    # codeword 0 of a block rescued by one flipped weak bit, then one with t + 2 strong errors
    successes()
    sent, symbol_levels, clean_word = rescue_word(bench, coder, profile)
    words = [clean_word] + [coder.codeword(profile) for _ in range(depth - 1)]
    per_symbol = [symbol_levels] + [[coder.levels(s, 3) for s in word] for word in words[1:]]
    rescue = plan.block(words=words, sent=[sent] + words[1:], levels=per_symbol)
    successes()
    failing = plan.block(errors=[t + 2] + [0] * (depth - 1))
    successes()
    await plan.run(registers)

    await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()
    words, flags, _ = plan.released_block(rescue)
    assert flags[0]["rescued"] and not flags[0]["uncorr"], f"rescue flags {flags[0]}"
    assert words[0] == rescue["words"][0], "rescued to another word"
    _, flags, _ = plan.released_block(failing)
    bench.log.info(f"limit rescue: t = {t}, I = {depth}, eta = {profile.eta}, codeword with t + 2 errors "
                   f"released with {flags[0]}")


async def limit_writes(registers, index, what, refused, words, sequences):
    """LIMIT_y writes for each y of `sequences`, each read back as zero, then every other mapped
    word of the bank read back as written. Returns the record of the last write."""
    base = HBANK_BASE[index]
    last = None
    for y in sequences:
        last = await expect(registers, True, base + LIMIT + 4 * y, 0x1000 | y, refused, f"{what}: LIMIT_{y}")
        await expect(registers, False, base + LIMIT + 4 * y, 0, False, f"{what}: LIMIT_{y} read back", 0)
    for offset, value in words.items():
        await expect(registers, False, base + offset, 0, False, f"{what}: word 0x{offset:03x}", value)
    return last


@cocotb.test()
async def limit_above_contexts(dut):
    """LIMIT_y writes with y from HDR_CONTEXTS on to a free bank, a valid bank, a bank named by the
    receive side's profile and a bank held only by a header search across presetn: PSLVERR exactly
    when the bank is valid or in use, zero read back, and every other word of the bank unchanged."""
    bench, registers, coder = await setup(dut, seed_for(1706), 30000)
    build, m = bench.build, bench.build.m
    contexts = build.hdr_contexts
    assert contexts < SEQUENCES_MAX, "this build keeps every LIMIT_y"
    above = range(contexts, SEQUENCES_MAX)
    code, settings = traffic_bank(build)
    descriptor = BankDescriptor.from_settings(code, settings)
    writes = mapped_writes(build, code, settings)
    words = {offset: value & offset_mask(offset) for offset, value in writes}

    # both banks written whole, bank 0 valid
    for base in HBANK_BASE:
        records = await write_words(registers, [(base + offset, value) for offset, value in writes])
        assert not any(r.slverr for r in records), "bank writes refused"
    await expect(registers, True, HBANK_BASE[0] + CTRL, 1, False, "bank 0 valid")

    await limit_writes(registers, 1, "free bank 1", False, words, above)
    await limit_writes(registers, 0, "valid bank 0", True, words, above)

    named = payload_profile(build, 0x51, hbank=1, t=min(4, build.t_limit))
    assert not (await registers.commit(named, regs.COMMIT_RX)).slverr, "commit refused"
    await ClockCycles(dut.clk, 4)
    await limit_writes(registers, 0, "bank 0 named by the receive side", True, words, above)

    # a header search on bank 0 that outlasts presetn and the LIMIT_y writes after it
    _, levels = header_words(code, words=200)
    long = [(row, descriptor.decode_time(decode(code, row, settings))) for row in levels]
    long = [(row, busy) for row, busy in long if SEARCH_AFTER_PRESETN <= busy <= ABANDON]
    assert long, "no header word with a search long enough"
    row, busy = long[0]
    symbols, flat = pack_header(row, m)
    plan = Plan(bench, coder, named)
    plan.filler()
    strobe = plan.index
    plan.codeword(word=symbols, levels=[flat[j * m:(j + 1) * m] for j in range(len(symbols))], kind=1)
    last_beat = plan.index - (plan.stream.beat is None)
    plan.filler()
    plan.idle(8)
    task = cocotb.start_soon(plan.run(registers))
    while plan.start is None:
        await ClockCycles(dut.clk, 1)
    start = plan.start + strobe
    hold_end = plan.start + last_beat + busy - 1 + 5
    await bench.edge_at(start + 3)
    reset = await bench.reset_assert("presetn")
    assert reset.first == start + 4, f"presetn first seen at edge {reset.first}, planned {start + 4}"
    await ClockCycles(dut.clk, 2)
    await bench.reset_release(reset)
    last = await limit_writes(registers, 0, "bank 0 held by a search after presetn", True, {}, above)
    assert last.edge <= hold_end, f"last LIMIT_y write at edge {last.edge}, after the hold ending at {hold_end}"
    await task

    # the search over, the bank is free, and its kept words pass the bank check again
    await bench.edge_at(hold_end + 4)
    await limit_writes(registers, 0, "bank 0 after the search", False, words, above)
    await expect(registers, True, HBANK_BASE[0] + CTRL, 1, False, "bank 0 valid again")
    bench.log.info(f"LIMIT_y for y = {contexts} to {SEQUENCES_MAX - 1} on free, valid, named and held banks, "
                   f"search of {busy} cycles from edge {start}, presetn at {reset.first}")
    await finish(bench, registers, coder, settle=1100, check_tx=False)


@cocotb.test()
async def limit_close_failures(dut):
    """Pairs of Chase rescues with 0, 1 or 2 hard successes between them, each pair followed by
    successes at full rate, against the model. Every rescue of the model must be released."""
    bench, registers, coder = await setup(dut, seed_for(1707), 20000)
    build, rng = bench.build, bench.rng
    assert build.eta_max > 0, "no Chase engine on this build"
    t, n = build.t_limit, build.n_max
    profile = Profile(n, n - 2 * t, t, build.eta_max, 1, 0, 0x43)
    assert profile.check(build), f"model refuses {profile}"
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, plan.index)
    plan.idle(4)

    def successes(count):
        for _ in range(count):
            plan.codeword(errors=rng.randint(0, t))

    def rescue():
        sent, levels, clean = rescue_word(bench, coder, profile)
        return plan.codeword(word=sent, levels=levels, clean=clean)

    # The scoreboard takes the second failure of a pair with successes between as a run of its
    # own and accepts a timeout there, so every rescue is also checked below. The successes after
    # each pair free every context before the next one.
    gaps = [0, 1, 2] + [rng.randint(0, 2) for _ in range(CLOSE_PAIRS_RANDOM)]
    pairs = []
    successes(CLOSE_DRAIN)
    for gap in gaps:
        first = rescue()
        successes(gap)
        pairs.append((gap, first, rescue()))
        successes(CLOSE_DRAIN)
    await plan.run(registers)

    board = await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()
    reports = {report["start_edge"]: report for report in board.rx.codewords()}
    for number, (gap, *records) in enumerate(pairs):
        for which, record in zip(("first", "second"), records):
            where = f"pair {number} ({gap} between), {which} failure"
            report = reports[plan.start + record["index"]]
            assert report["rescued"] and report["released"] == record["word"], \
                f"{where}: the model does not rescue the stimulus"
            word, user = plan.released(record)
            assert user["rescued"] and not user["uncorr"] and not user["timeout"], f"{where}: status {user}"
            assert word == report["released"], f"{where}: released word differs from the model's"
    bench.log.info(f"close failures: {len(pairs)} pairs with {', '.join(str(g) for g, *_ in pairs)} "
                   f"successes between, t = {t}, n = {n}, eta = {profile.eta}")
