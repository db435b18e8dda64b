from dataclasses import replace

import cocotb
import numpy as np
import reedsolo
from cocotb.triggers import ClockCycles
from crs_model.erasure import decode_codeword
from crs_model.header_bench import TARGET, header_words
from crs_model.header_codes import header_code, join_levels
from crs_model.profile import interleave
from crs_model.regs import IRQ_MARKER

from tb import apb as regs
from tb.fields import slot_ers
from tb.plan import Plan
from tb.traffic import finish, seed_for, settle_and_read, setup
from top_header import HeaderPlan, program_bank
from top_interleave import block_cycles, block_profile, latency_figures

LATENCY = 1024
CW_GAP_MAX = 8


def ers_profile(build, rng, tag, ers_max=None, **fields):
    profile = block_profile(build, rng, tag, **fields)
    if ers_max is None:
        ers_max = rng.choice((0, rng.randint(1, 2 * profile.t), 2 * profile.t))
    return replace(profile, ers_max=ers_max)


def weak_levels(coder, symbol, bit):
    """Levels of a symbol whose bit `bit` alone has confidence 0."""
    levels = coder.levels(symbol, 3)
    levels[bit] = 4 if symbol >> bit & 1 else 3
    return levels


def line_runs(positions):
    runs = []
    for q in sorted(positions):
        if runs and q == runs[-1][1] + 1:
            runs[-1][1] = q
        else:
            runs.append([q, q])
    return runs


def mark_symbols(plan, symbols, strict=True):
    """Bursts over stream symbols, one for each run. A beat takes one start and one end, so runs
    that would need two of either in a beat are refused, by an error when strict and otherwise
    by returning False with nothing marked."""
    w = plan.bench.w
    stream = plan.stream
    starts, ends = set(), set()
    runs = line_runs(symbols)
    for first, last in runs:
        if (first // w in starts or last // w in ends or not stream.free(first, "burst_start")
                or not stream.free(last, "burst_end")):
            if strict:
                raise ValueError(f"burst {first}..{last} needs a second mark in a beat")
            return False
        starts.add(first // w)
        ends.add(last // w)
    for first, last in runs:
        stream.burst(first, last)
    return True


def marked_block(plan, marks=(), wrong=(), errors=(), weak=(), mark_confidence=0, words=None,
                 received=None, gaps=None, apply=True, strict=True):
    """A block under the adopted profile. Positions are line symbols of the block: `marks` are
    marked, `wrong` take random values, `weak` flip one bit that alone has confidence 0, and
    `errors` take random values with low confidence. Marked symbols have every bit at
    `mark_confidence`. `received` replaces the codewords as the symbols that the errors start
    from."""
    coder, rng, m = plan.coder, plan.coder.rng, plan.bench.m
    profile = plan.adopted(plan.index) or plan.profile
    depth = profile.depth
    words = [coder.codeword(profile) for _ in range(depth)] if words is None else words
    line = interleave(words if received is None else received)
    levels = [coder.levels(s, rng.choice((2, 3))) for s in line]
    for q in marks:
        levels[q] = coder.levels(line[q], mark_confidence)
    for q in errors:
        line[q] ^= rng.randrange(1, 1 << m)
        levels[q] = coder.levels(line[q], rng.choice((1, 2)))
    for q in wrong:
        line[q] ^= rng.randrange(1, 1 << m)
        levels[q] = coder.levels(line[q], 1)
    for q in weak:
        bit = rng.randrange(m)
        line[q] ^= 1 << bit
        levels[q] = weak_levels(coder, line[q], bit)
    sent = [line[c::depth] for c in range(depth)]
    record = plan.block(words=words, sent=sent, levels=[levels[c::depth] for c in range(depth)],
                        gaps=gaps)
    record["marks"] = sorted(marks)
    if apply and marks and not mark_symbols(plan, [record["symbol"] + q for q in marks], strict):
        record["marks"] = []
    return record


def own(depth, c, positions):
    """Line symbols of symbols `positions` of codeword c of a block."""
    return [j * depth + c for j in positions]


def random_burst(rng, profile, budget):
    """A line burst inside a block that gives each codeword at most `budget` marked symbols."""
    depth = profile.depth
    length = rng.randint(1, max(1, depth * budget))
    first = rng.randrange(0, profile.span - length + 1)
    return list(range(first, first + length))


async def enable_irq(registers):
    await registers.write(regs.IRQ_ENABLE, 0x1F)


def reports(board):
    """Model reports of payload codewords that ended, by (start edge, slot)."""
    return {(r["start_edge"], r.get("slot", 0)): r for r in board.rx.codewords()
            if r["state"] == "decoded" and r["kind"] == 0}


def report_of(board, plan, record, slot=0):
    return reports(board)[(plan.start + record["index"], slot)]


def describe(report):
    plan = report.get("plan")
    rho = plan.rho if plan is not None else 0
    flags = f"used {report['ers_used']} drop {report['ers_drop']}"
    return (f"codeword at edge {report['start_edge']} slot {report['slot']} (tag {report['tag']}, "
            f"rho {rho}, {flags}, corr_cnt {report['corr_cnt']}, uncorr {report['uncorr']}, "
            f"rescued {report['rescued']})")


# target 1
@cocotb.test()
async def target1_erasures(dut):
    """Marked bursts in most blocks, random switches among ers_max, t and I, back to back at
    full rate with split beats."""
    bench, registers, coder = await setup(dut, seed_for(2101), 120000)
    build, rng = bench.build, bench.rng
    await enable_irq(registers)
    count = 40 if build.m == 10 else 60

    plan = Plan(bench, coder, build.reset_profile)
    index = plan.index + rng.randint(0, 20)
    for tag in range(1, 25):
        plan.commit(ers_profile(build, rng, tag, soft_en=0), index)
        index += rng.randint(9, 80)

    blocks = []
    while len(blocks) < count:
        profile = plan.adopted(plan.index) or plan.profile
        depth, t = profile.depth, profile.t
        nu = rng.randint(0, t // 2)
        marks = []
        if rng.random() < 0.8:
            budget = min(profile.ers_max, 2 * t - 2 * nu) if profile.ers_max else t - nu
            if rng.random() < 0.1:
                budget += rng.randint(1, 3)
            marks = random_burst(rng, profile, max(budget, 1))
        wrong = [q for q in marks if rng.random() < 0.6]
        errors = []
        for c in range(depth):
            free = [q for q in range(c, profile.span, depth) if q not in marks]
            errors += rng.sample(free, nu)
        blocks.append(marked_block(plan, marks=marks, wrong=wrong, errors=errors, strict=False))
    plan.filler()
    await plan.run(registers)
    await settle_and_read(bench, registers, extra=regs.ERS_COUNTERS)
    plan.check_edges()

    accepted, released, latency, low = latency_figures(bench, plan)
    assert not low, f"s_axis_rx_tready low at edges {low[:5]}"
    assert len(released) == len(accepted) and set(latency) == {LATENCY}, \
        f"latencies {sorted(set(latency))[:5]} over {len(accepted)} beats"
    board = await finish(bench, registers, coder)

    used = dropped = corrected = 0
    for record in blocks:
        for c in range(record["depth"]):
            report = report_of(board, plan, record, c)
            used += report["ers_used"]
            dropped += report["ers_drop"]
            if not report["ers_used"]:
                continue

            # errors on the unmarked symbols
            erased = set(report["plan"].erasures)
            nu = sum(1 for j, (a, b) in enumerate(zip(report["received"], record["words"][c]))
                     if a != b and j not in erased)
            if 2 * nu + len(erased) <= 2 * report["profile"].t:
                assert not report["uncorr"] and report["released"] == record["words"][c], describe(report)
                corrected += 1
    bench.log.info(f"{len(blocks)} blocks: {used} codewords used their erasures, {dropped} dropped, "
                   f"{corrected} corrected within 2nu + rho <= 2t")
    assert used > len(blocks) // 3 and dropped


# target 2
def rescue_block(profile, rng, nu, w):
    """Line positions of a block whose codewords fail with their erasures and that Chase
    rescues: one line burst gives each codeword rho marked symbols, and each has nu - 1 hard
    errors and one weak error unmarked, so that 2nu + rho = 2t + 2."""
    depth, n = profile.depth, profile.n
    rho = 2 * profile.t + 2 - 2 * nu
    first = rng.randrange(w, n - rho - w) * depth
    marks = list(range(first, first + depth * rho))
    errors, weak = [], []
    for c in range(depth):
        free = [j for j in range(n) if not first <= j * depth + c < first + depth * rho]
        picks = own(depth, c, rng.sample(free, nu))
        errors += picks[:-1]
        weak += picks[-1:]
    return marks, errors, weak


@cocotb.test()
async def target2_erasures(dut):
    """Hard failures with erasures, at I = 1 in runs of four and at I = 4 with four in one
    block, each run followed by 124 codewords that decode, so every Chase rescue must finish."""
    bench, registers, coder = await setup(dut, seed_for(2102), 200000)
    build, rng = bench.build, bench.rng
    await enable_irq(registers)
    eta = build.eta_max
    t = 8
    single = ers_profile(build, rng, 1, ilv=0, t=t, ers_max=2 * t, eta=eta, soft_en=1)
    four = ers_profile(build, rng, 2, ilv=2, t=t, ers_max=2 * t, eta=eta, soft_en=1)

    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(single, 8)
    plan.idle(4)
    failing = []
    for run in range(3):
        for _ in range(4):
            marks, errors, weak = rescue_block(single, rng, rng.randint(3, 4), bench.w)
            failing.append(marked_block(plan, marks=marks, wrong=marks[::2], errors=errors, weak=weak))
        for _ in range(124):
            plan.block(errors=rng.randint(0, 2))
    plan.filler()
    plan.commit(four, plan.index)
    plan.idle(4)
    for run in range(3):
        marks, errors, weak = rescue_block(four, rng, rng.randint(3, 4), bench.w)
        failing.append(marked_block(plan, marks=marks, wrong=marks[1::2], errors=errors, weak=weak))
        for _ in range(31):
            plan.block(errors=[rng.randint(0, 2) for _ in range(4)])
    plan.filler()
    await plan.run(registers)
    await settle_and_read(bench, registers, extra=regs.ERS_COUNTERS)
    board = await finish(bench, registers, coder)

    rescued = total = 0
    for record in failing:
        for c in range(record["depth"]):
            report = report_of(board, plan, record, c)
            assert report["ers_used"], describe(report)
            if report["chase"] is None:
                continue
            total += 1
            rescued += report["rescued"]
            assert not set(report["chase"].lrs) & set(report["plan"].erasures), \
                f"{describe(report)}: the list holds marked symbols"
    bench.log.info(f"{rescued} of {total} codewords that failed with their erasures rescued by the model")
    assert total >= 16 and rescued >= total * 3 // 4


def lock_codeword(coder, profile, first, rho):
    """A codeword with symbols first to first + rho - 1 marked, (2t - rho) // 2 unmarked errors
    with every bit at confidence 3 and one to five weak unmarked errors. It is drawn again until
    its hard decode fails and the model's Chase rules give back the sent word."""
    build, rng, code = coder.build, coder.rng, coder.code(profile)
    marks = [int(first <= j < first + rho) for j in range(profile.n)]
    free = [j for j in range(profile.n) if not marks[j]]
    nu = (2 * profile.t - rho) // 2
    while True:
        word = coder.codeword(profile)
        received = list(word)
        levels = [coder.levels(s, rng.choice((2, 3))) for s in word]
        for j in range(first, first + rho):
            received[j] ^= rng.randrange(1, build.order)
            levels[j] = coder.levels(received[j], 0)
        picks = rng.sample(free, nu + rng.randint(1, 5))
        for j in picks[:nu]:
            received[j] ^= rng.randrange(1, build.order)
            levels[j] = coder.levels(received[j], 3)
        for j in picks[nu:]:
            bit = rng.randrange(build.m)
            received[j] ^= 1 << bit
            levels[j] = weak_levels(coder, received[j], bit)
        member = decode_codeword(code, profile, received, [v for per in levels for v in per], marks,
                                 profile.ers_max)
        if member["chase"] is not None and member["status"]["rescued"] and member["released"] == word:
            return word, received, levels


def lock_block(plan, rho):
    """A block whose codewords all fail with rho erasures from one marked line burst of I·rho
    symbols, each rescued by the model's Chase rules."""
    coder = plan.coder
    profile = plan.adopted(plan.index) or plan.profile
    depth = profile.depth
    start = coder.rng.randrange(0, profile.span - depth * rho + 1)
    burst = list(range(start, start + depth * rho))
    words, sent, levels = [], [], []
    for c in range(depth):
        first = -(-(start - c) // depth)
        word, received, level = lock_codeword(coder, profile, first, rho)
        words.append(word)
        sent.append(received)
        levels.append(level)
    record = plan.block(words=words, sent=sent, levels=levels)
    record["marks"] = burst
    mark_symbols(plan, [record["symbol"] + q for q in burst])
    return record


@cocotb.test()
async def block_lock_erasures(dut):
    """Four failures with rho of 28 or 29 in one 4-way block (n 768, t 16, eta 5), each rescued
    by the model, then 32 blocks that decode, four times. Every rescue must be released before
    the block's entries are fetched."""
    bench, registers, coder = await setup(dut, seed_for(2110), 30000)
    build, rng = bench.build, bench.rng
    await enable_irq(registers)
    t = 16
    profile = ers_profile(build, rng, 1, ilv=2, n=768, t=t, eta=5, soft_en=1, ers_max=2 * t)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, 8)
    plan.idle(4)
    failing = []
    for run in range(4):
        rho = 28 + run % 2
        failing.append((rho, lock_block(plan, rho)))
        for _ in range(32):
            plan.block(errors=[rng.randint(0, 8) for _ in range(4)])
    plan.filler()
    await plan.run(registers)
    await settle_and_read(bench, registers, extra=regs.ERS_COUNTERS)
    plan.check_edges()
    accepted, released, latency, low = latency_figures(bench, plan)
    assert not low, f"s_axis_rx_tready low at edges {low[:5]}"
    assert len(released) == len(accepted) and set(latency) == {LATENCY}, \
        f"latencies {sorted(set(latency))[:5]} over {len(accepted)} beats"

    # status of the failing codewords as released
    missed = []
    for run, (_, record) in enumerate(failing):
        _, status, _ = plan.released_block(record)
        assert status is not None, f"failing block {run} at index {record['index']} not released"
        missed += [f"block {run} codeword {c}: rescued {flags['rescued']} uncorr {flags['uncorr']} "
                   f"timeout {flags['timeout']}" for c, flags in enumerate(status)
                   if not flags["rescued"] or flags["uncorr"] or flags["timeout"]]
    assert not missed, f"{len(missed)} failing codewords not rescued: " + "; ".join(missed)
    board = await finish(bench, registers, coder)

    # rescues of the model and the words released
    rescued = 0
    for run, (rho, record) in enumerate(failing):
        words, status, _ = plan.released_block(record)
        for c in range(record["depth"]):
            report = report_of(board, plan, record, c)
            assert report["ers_used"] and report["plan"].rho == rho, describe(report)
            assert report["chase"] is not None, f"hard decode of {describe(report)} did not fail"
            flips = bin(report["chase"].pattern).count("1")
            bench.log.info(f"block {run}: {describe(report)}, {flips} flips")
            if report["rescued"] and report["released"] == record["words"][c] and status[c]["rescued"] \
                    and words[c] == report["released"]:
                rescued += 1
    assert rescued == 16, f"{rescued} of 16 failing codewords released as the model rescues them"


# hard path corners
def reedsolo_errata(build, t, word, erasures):
    codec = reedsolo.RSCodec(2 * t, nsize=(1 << build.m) - 1, fcr=build.fcr, prim=build.poly,
                             c_exp=build.m)
    try:
        _, decoded, _ = codec.decode(bytearray(word) if build.m == 8 else list(word),
                                     erase_pos=list(erasures))
    except reedsolo.ReedSolomonError:
        return None
    return list(decoded)


def forney_zero_word(coder, profile, rng, code):
    """rho = 2t - 2 and two errors whose last Forney syndrome is zero, in the codeword's order."""
    build, t, n = coder.build, profile.t, profile.n
    first = rng.randrange(0, n - 2 * t + 3)
    erasures = list(range(first, first + 2 * t - 2))
    errors = rng.sample([j for j in range(n) if j not in erasures], 2)
    sent = coder.codeword(profile)
    received = list(sent)
    for j in erasures:
        received[j] ^= rng.randrange(1, build.order)
    gamma = code.erasure_locator(erasures)
    weights = []
    for j in errors:
        x = code.locator(j)
        inverse = build.div(1, x)
        value = 0
        for c in reversed(gamma):
            value = build.mul(value, inverse) ^ c
        weights.append(build.mul(value, build.power(build.log_list[x] * (build.fcr + 2 * t - 1))))
    error = rng.randrange(1, build.order)
    received[errors[0]] ^= error
    received[errors[1]] ^= build.div(build.mul(error, weights[0]), weights[1])
    forney = code.forney_syndromes(code.syndromes(received), gamma)
    assert forney[2 * t - 1] == 0
    return sent, received, erasures


@cocotb.test()
async def hard_corners(dut):
    """Splits of 2nu + rho around 2t, line bursts of I·2t, correct marked symbols, erasures on
    parity and at both ends, dropped counts and runs, and a last Forney syndrome of zero."""
    bench, registers, coder = await setup(dut, seed_for(2103), 120000)
    build, rng = bench.build, bench.rng
    w = build.w
    await enable_irq(registers)
    n = 11 * w + 7
    p16 = replace(block_profile(build, rng, 1, ilv=0, n=n, t=16, soft_en=0), ers_max=32)
    p13 = replace(block_profile(build, rng, 2, ilv=0, n=n, t=13, soft_en=0), ers_max=26)
    p10 = replace(block_profile(build, rng, 3, ilv=0, n=n, t=16, soft_en=0), ers_max=10)
    two = replace(block_profile(build, rng, 4, ilv=1, t=16, soft_en=0), ers_max=32)
    four = replace(block_profile(build, rng, 5, ilv=2, t=16, soft_en=0), ers_max=32)
    cases = []

    # every case starts a beat, so that no two cases share a beat's marks
    def case(label, **fields):
        plan.filler()
        cases.append((label, marked_block(plan, **fields)))

    def spread(profile, rho, nu, marked=None):
        first = rng.randrange(0, profile.n - rho + 1) if marked is None else None
        marked = list(range(first, first + rho)) if marked is None else marked
        free = [j for j in range(profile.n) if j not in marked]
        return marked, rng.sample(free, nu)

    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(p16, 8)
    plan.idle(4)
    for label, rho, nu, wrong in (("rho 2t", 32, 0, 1.0), ("rho 2t half wrong", 32, 0, 0.5),
                                  ("rho 30 nu 1", 30, 1, 0.7), ("2nu + rho = 2t + 1", 31, 1, 1.0),
                                  ("2nu + rho = 2t + 1, nu 2", 29, 2, 1.0),
                                  ("correct marked symbols", 12, 5, 0.0)):
        for _ in range(2):
            marked, errors = spread(p16, rho, nu)
            chosen = [j for j in marked if rng.random() < wrong]
            case(label, marks=marked, wrong=chosen, errors=errors)
    parity = list(range(n - 32, n))
    case("parity erased", marks=parity, wrong=parity[::2])
    marked, errors = spread(p16, 3, 2, marked=[0, 1, 2])
    case("symbol 0", marks=[0, 1, 2], wrong=[0, 2], errors=errors)
    case("symbol 0 alone", marks=[0], wrong=[0], errors=errors[:1])
    case("symbol n - 1", marks=[n - 1], wrong=[n - 1], errors=errors)
    ends = [0, 1, n - 2, n - 1]
    case("both ends", marks=ends, wrong=ends)
    plan.filler()

    plan.commit(p13, plan.index)
    plan.idle(2)
    for _ in range(3):
        marked, errors = spread(p13, 20, 3)
        case("rho 20 nu 3", marks=marked, wrong=marked[::2], errors=errors)
    plan.filler()

    # ers_max 10: eleven marks, and five runs, both dropped
    plan.commit(p10, plan.index)
    plan.idle(2)
    for _ in range(2):
        marked, errors = spread(p10, 11, 4)
        case("rho ers_max + 1", marks=marked, wrong=marked[:5], errors=errors)
        runs = [j for first in range(5, n - 2 * w, 2 * w)[:5] for j in (first, first + 1)]
        case("five runs", marks=runs, wrong=runs[::2])
        case("ten marks", marks=list(range(40, 50)), wrong=list(range(40, 47)),
                                                errors=rng.sample(range(60, n), 3))
    plan.filler()

    # marked line bursts of I·2t
    for profile in (p16, two, four):
        plan.commit(profile, plan.index)
        plan.idle(2)
        for _ in range(2):
            span = profile.depth * 32
            first = rng.randrange(0, profile.span - span + 1)
            burst = list(range(first, first + span))
            case(f"line burst of {span}", marks=burst, wrong=burst)
        plan.filler()

    # rho = 2t - 2 with two errors and a last Forney syndrome of zero
    plan.commit(p16, plan.index)
    plan.idle(2)
    code = coder.code(p16)
    for _ in range(3):
        sent, received, erasures = forney_zero_word(coder, p16, rng, code)
        case("last Forney syndrome zero", marks=erasures, words=[sent],
                                                                received=[received])
    plan.filler()
    await plan.run(registers)
    await settle_and_read(bench, registers, extra=regs.ERS_COUNTERS)
    board = await finish(bench, registers, coder)

    for label, record in cases:
        for c in range(record["depth"]):
            report = report_of(board, plan, record, c)
            marks = [q // record["depth"] for q in record["marks"] if q % record["depth"] == c]
            sent = record["words"][c]
            rho = len(marks)
            nu = sum(1 for j, (a, b) in enumerate(zip(report["received"], sent)) if a != b and j not in marks)
            within = report["ers_used"] and 2 * nu + rho <= 2 * report["profile"].t
            bench.log.info(f"{label}: {describe(report)}")
            if within:
                assert not report["uncorr"] and report["released"] == sent, f"{label}: {describe(report)}"
                changed = sum(1 for a, b in zip(report["received"], sent) if a != b)
                assert report["corr_cnt"] == changed, f"{label}: {describe(report)}"
            if within:
                expected = reedsolo_errata(build, report["profile"].t, report["received"], marks)
                if expected is not None and not report["uncorr"]:
                    assert report["released"] == expected, f"{label}: reedsolo decodes otherwise"
            if label in ("rho ers_max + 1", "five runs"):
                assert report["ers_drop"] and not report["ers_used"], f"{label}: {describe(report)}"


# marks and framing
@cocotb.test()
async def marks_framing(dut):
    """Bursts across split beats, idle cycles and block boundaries, both same-beat orders, every
    kind of marker error, and a burst open across an aborted and a framing-error block."""
    bench, registers, coder = await setup(dut, seed_for(2104), 60000)
    build, rng = bench.build, bench.rng
    w = build.w
    await enable_irq(registers)
    single = replace(block_profile(build, rng, 1, ilv=0, n=11 * w + 5, t=16, soft_en=0), ers_max=32)
    two = replace(block_profile(build, rng, 2, ilv=1, t=16, soft_en=0), ers_max=32)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(single, 8)
    plan.idle(4)
    stream = plan.stream

    # across the beat that holds one end and the next start
    first = marked_block(plan, wrong=[single.n - 3], apply=False)
    second = marked_block(plan, wrong=[2, 4])
    stream.burst(first["symbol"] + single.n - 5, second["symbol"] + 5)

    # across idle cycles inside a codeword
    record = marked_block(plan, wrong=list(range(w - 3, w + 9, 2)), gaps={1: 3})
    stream.burst(record["symbol"] + w - 4, record["symbol"] + w + 9)

    # with a burst open, an end at e and a start at s > e in one beat, then none open, a start
    # and an end at or after it in one beat
    record = marked_block(plan, wrong=[3, 3 * w + 8])
    base = record["symbol"] + 2 * w - record["symbol"] % w
    stream.start_mark(base - w + 1)
    stream.beat_marks(base // w, burst_end=1, burst_end_idx=3, burst_start=1, burst_start_idx=9)
    stream.end_mark(base + w + 1)
    stream.beat_marks(base // w + 3, burst_start=1, burst_start_idx=6, burst_end=1, burst_end_idx=6)
    stream.beat_marks(base // w + 5, burst_start=1, burst_start_idx=2, burst_end=1, burst_end_idx=w - 1)

    # marker errors: an end before the start with none open, a start while open, an end while
    # none open, a start at or before the end while open, and indexes of W and above
    record = marked_block(plan, wrong=[5, 40])
    base = record["symbol"] + w - record["symbol"] % w
    beat = base // w
    stream.beat_marks(beat, burst_start=1, burst_start_idx=10, burst_end=1, burst_end_idx=3)
    stream.beat_marks(beat + 1, burst_start=1, burst_start_idx=1)
    stream.beat_marks(beat + 2, burst_end=1, burst_end_idx=4, burst_start=1, burst_start_idx=4)
    stream.beat_marks(beat + 3, burst_end=1, burst_end_idx=0)
    stream.beat_marks(beat + 4, burst_start=1, burst_start_idx=w)
    stream.beat_marks(beat + 5, burst_start=1, burst_start_idx=63)
    stream.beat_marks(beat + 6, burst_start=1, burst_start_idx=2)
    stream.beat_marks(beat + 7, burst_end=1, burst_end_idx=w + 1, burst_start=1, burst_start_idx=0)
    stream.beat_marks(beat + 8, burst_end=1, burst_end_idx=7, burst_start=1, burst_start_idx=3)
    plan.filler()

    # across the boundary of two 2-way blocks
    plan.commit(two, plan.index)
    plan.idle(2)
    first = marked_block(plan, wrong=[two.span - 1, two.span - 6], apply=False)
    second = marked_block(plan, wrong=[0, 3, 9])
    stream.burst(first["symbol"] + two.span - 8, second["symbol"] + 11)
    plan.filler()

    # a burst open across a block aborted by a strobe and one closed by idle cycles
    profile = two
    start = stream.symbol + 7
    plan.strobe()
    stream.put(coder.codeword(profile)[:3 * w])
    plan.filler(5)
    plan.strobe()
    stream.put(coder.codeword(profile)[:2 * w - stream.position])
    plan.idle(CW_GAP_MAX + 3)
    plan.filler()
    record = marked_block(plan, wrong=[1, 4, 6])
    stream.burst(start, record["symbol"] + 9)
    plan.filler()
    plan.commit(single, plan.index)
    plan.idle(2)
    for _ in range(3):
        plan.block(errors=rng.randint(0, 4))
    plan.filler()
    await plan.run(registers)
    await settle_and_read(bench, registers, extra=regs.ERS_COUNTERS)
    await registers.write(regs.IRQ_STATUS, IRQ_MARKER)
    await registers.read(regs.IRQ_STATUS)
    board = await finish(bench, registers, coder)
    errors = sum(1 for out in board.outputs if out.tuser.get("mark_err"))
    assert errors >= 8, f"{errors} beats with a marker error in the model"


@cocotb.test()
async def rst_n_burst(dut):
    """rst_n alone with a burst open, a beat with an end mark in the first cycle after it."""
    bench, registers, coder = await setup(dut, seed_for(2105), 30000)
    build, rng = bench.build, bench.rng
    w = build.w
    await enable_irq(registers)
    profile = replace(block_profile(build, rng, 1, ilv=0, t=16, soft_en=0), ers_max=32)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, 8)
    plan.idle(4)
    plan.block(errors=3)
    record = marked_block(plan, wrong=[profile.n - 2], apply=False)
    plan.stream.start_mark(record["symbol"] + profile.n - 6)
    plan.filler()
    plan.filler(w)
    await plan.run(registers)
    await bench.rx_drain()
    await ClockCycles(dut.clk, rng.randint(3, 30))

    after = Plan(bench, coder, profile, lead=0)
    first = after.codeword(errors=2)
    after.stream.end_mark(first["symbol"] + 3)
    later = marked_block(after, marks=list(range(20, 30)), wrong=list(range(20, 30, 2)))
    after.block(errors=1)
    after.filler()
    reset = await bench.reset_assert("rst_n")
    bench.rx_replace(after.stream.cycles())
    await ClockCycles(dut.clk, rng.randint(2, 8))
    await bench.reset_release(reset)
    await bench.rx_drain()
    ready = max(e for e in bench.rx_ready_low if e >= reset.first) + 1
    after.start = ready
    accepted = [edge for edge, _ in bench.rx_in if edge >= reset.first]
    assert accepted[0] == ready, f"first beat after rst_n taken at edge {accepted[0]}, tready at {ready}"
    await settle_and_read(bench, registers, extra=regs.ERS_COUNTERS)
    board = await finish(bench, registers, coder)
    out = [o for o in board.outputs if o.edge == ready + LATENCY]
    assert out and out[0].tuser["mark_err"], "the end mark after rst_n is no marker error in the model"
    report = report_of(board, after, first)
    assert not any(report["marks"]), describe(report)
    assert report_of(board, after, later)["ers_used"]


# profile switches
def tags_seen(plan, records):
    seen = []
    for record in records:
        _, user = plan.released(record)
        seen.append(None if user is None else (user["eop_tag"], slot_ers(user, 0)))
    return seen


@cocotb.test()
async def ers_commits(dut):
    """Commits that change ers_max take effect within two codeword times, busy and idle, a
    commit with ers_max above 2t is refused, and bursts across switches between ers_max 0 and
    above zero."""
    bench, registers, coder = await setup(dut, seed_for(2106), 80000)
    build, rng = bench.build, bench.rng
    w = build.w
    await enable_irq(registers)
    t = 8
    base = block_profile(build, rng, 1, ilv=0, t=t, soft_en=0)
    off = replace(base, tag=1, ers_max=0)
    on = replace(base, tag=2, ers_max=2 * t)

    # refused commits leave the committed profile as it is
    refusals = []
    for ers_max in (2 * t + 1, 63):
        await registers.write(regs.PROF_NK, regs.nk_word(replace(on, ers_max=ers_max)))
        await registers.write(regs.PROF_CTL, regs.ctl_word(on))
        refusals.append((ers_max, await registers.write(regs.COMMIT, regs.COMMIT_RX | regs.COMMIT_TX)))
    shadow = await registers.read(regs.PROF_NK)

    def heavy(plan, tail=True):
        profile = plan.adopted(plan.index) or plan.profile
        first = rng.randrange(0, profile.n - t - 3 - (0 if tail else 2 * w))
        marks = list(range(first, first + t + 3))
        return marked_block(plan, marks=marks, wrong=marks, strict=False)

    # busy: commits among codewords back to back
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(off, 8)
    plan.idle(4)
    cycles = block_cycles(base, w)
    records = []
    commits = []
    index = plan.index + 3 * cycles
    for number in range(6):
        commits.append((index, on if number % 2 == 0 else off))
        plan.commit(commits[-1][1], index)
        index += rng.randint(3 * cycles, 5 * cycles)
    while plan.index < index + 3 * cycles:
        records.append(heavy(plan))
    busy = len(records)
    plan.filler()

    # idle: each commit with nothing open, followed by a codeword two cycles on
    for profile in (on, off, on):
        plan.idle(12)
        plan.commit(profile, plan.index)
        plan.idle(2)
        records.append(heavy(plan))
        records[-1]["expected"] = profile
        plan.filler()

    # bursts across switches, each followed by a marked and an unmarked codeword
    for profile in (off, on):
        last = heavy(plan, tail=False)
        plan.commit(profile, plan.index - 1)
        first = marked_block(plan, wrong=[0, 2], apply=False)
        first["crossing"] = True
        plan.stream.burst(last["symbol"] + base.n - 4, first["symbol"] + 3)
        records += [last, first, heavy(plan), marked_block(plan, errors=[5, 9])]
    plan.filler()
    await plan.run(registers)
    await settle_and_read(bench, registers, extra=regs.ERS_COUNTERS)
    await finish(bench, registers, coder)

    # every codeword that starts two codeword times after a commit carries it
    for number, (record, seen) in enumerate(zip(records, tags_seen(plan, records))):
        assert seen is not None, f"codeword at index {record['index']} not released"
        latest = [(i, p) for i, p in commits if i < record["index"]]
        if number < busy and latest and record["index"] - latest[-1][0] >= 2 * cycles:
            profile = latest[-1][1]
            assert seen[0] == profile.tag, f"codeword at index {record['index']} has tag {seen[0]}, " \
                                           f"commit of tag {profile.tag} at index {latest[-1][0]}"
        tag, flags = seen
        if "expected" in record:
            assert tag == record["expected"].tag, \
                f"codeword two cycles after an idle commit of tag {record['expected'].tag} has tag {tag}"
        if record.get("crossing"):
            continue
        used = int(tag == on.tag and bool(record["marks"]))
        assert flags == dict(ers_used=used, ers_drop=0), \
            f"codeword at index {record['index']}: tag {tag}, flags {flags}"
    for ers_max, record in refusals:
        assert record.slverr, f"commit with ers_max {ers_max} above 2t = {2 * t} accepted"
    assert shadow.data >> 26 == 63, f"PROF_NK 0x{shadow.data:08x} after the refusals"


@cocotb.test()
async def marked_headers(dut):
    """Marked header symbols under ers_max 0 and above zero, and a burst that ends in the unused
    tail of a header's last beat."""
    bench, registers, coder = await setup(dut, seed_for(2107), 60000)
    build, rng = bench.build, bench.rng
    await enable_irq(registers)
    code = header_code(15, 9)
    record = await program_bank(registers, 0, code, TARGET)
    assert not record.slverr, "bank check refused the target bank"
    n = min(build.n_max, 11 * build.w + 9)
    on = replace(block_profile(build, rng, 1, ilv=0, n=n, t=8, eta=0, soft_en=0), hbank=1, ers_max=12)
    off = replace(on, tag=2, ers_max=0)
    await registers.commit(on, regs.COMMIT_RX)
    sent, levels = header_words(code)
    symbols = -(-code.bits // build.m)
    traffic = HeaderPlan(bench, coder, on, code, TARGET)
    stream = traffic.plan.stream
    traffic.payload()
    headers = []
    for number, profile in enumerate((on, on, off, off)):
        if number == 2:
            traffic.wait_free()
            traffic.plan.commit(off, traffic.plan.index)
            traffic.plan.idle(2)
        traffic.payload_until(traffic.free)
        traffic.wait_free()
        word = levels[1000 + number] if number % 2 else join_levels(sent[3], np.full(code.bits, 2))
        header = traffic.header(word, f"header {number}")
        if number % 2 == 0:
            stream.burst(header["symbol"] + 1, header["symbol"] + min(symbols, build.w) - 2)
        else:
            # a burst that opens inside the header and ends in the unused tail of its beat
            stream.burst(header["symbol"] + symbols - 2, header["symbol"] + build.w - 2)
        headers.append(header)
        traffic.plan.idle(40)
        marked_block(traffic.plan, errors=[3, 7])
        traffic.plan.filler()
    traffic.plan.idle(60)
    await traffic.run(registers)
    await settle_and_read(bench, registers, extra=regs.ERS_COUNTERS)
    await finish(bench, registers, coder)


@cocotb.test()
async def dropped_rescue(dut):
    """Codewords whose erasures are dropped and whose Chase decode needs their marked symbols in
    the list of least-reliable symbols."""
    bench, registers, coder = await setup(dut, seed_for(2108), 80000)
    build, rng = bench.build, bench.rng
    await enable_irq(registers)
    t = 8
    profile = replace(block_profile(build, rng, 1, ilv=0, t=t, eta=build.eta_max, soft_en=1), ers_max=4)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, 8)
    plan.idle(4)
    failing = []
    for run in range(2):
        for _ in range(2):
            first = rng.randrange(build.w, profile.n - 6 - build.w)
            marks = list(range(first, first + 6))
            free = [j for j in range(profile.n) if j not in marks]
            failing.append(marked_block(plan, marks=marks, weak=[marks[2]], errors=rng.sample(free, t),
                                        mark_confidence=2))
        for _ in range(70):
            plan.block(errors=rng.randint(0, 2))
    plan.filler()
    await plan.run(registers)
    await settle_and_read(bench, registers, extra=regs.ERS_COUNTERS)
    board = await finish(bench, registers, coder)
    rescued = 0
    for record in failing:
        report = report_of(board, plan, record)
        assert report["ers_drop"] and not report["ers_used"], describe(report)
        if report["rescued"]:
            rescued += 1
            assert set(report["chase"].lrs) & set(record["marks"]), describe(report)
    assert rescued >= 3, f"the model rescued {rescued} of {len(failing)}"


@cocotb.test()
async def ers_max_zero(dut):
    """Marks under profiles with ers_max 0 at I = 1, 2 and 4 leave every decode as without them."""
    bench, registers, coder = await setup(dut, seed_for(2109), 60000)
    build, rng = bench.build, bench.rng
    await enable_irq(registers)
    plan = Plan(bench, coder, build.reset_profile)
    index = plan.index
    for tag, ilv in enumerate((0, 1, 2, 0), start=1):
        profile = ers_profile(build, rng, tag, ilv=ilv, ers_max=0)
        plan.commit(profile, index if tag == 1 else plan.index)
        plan.idle(2)
        for _ in range(4):
            budget = profile.t + (2 if rng.random() < 0.2 else 0)
            marks = random_burst(rng, profile, budget)
            plan_marks = [q for q in marks if rng.random() < 0.7]
            marked_block(plan, marks=marks, wrong=plan_marks)
        plan.filler()
    await plan.run(registers)

    # with no marker error and no erasure flag, this case reads only the counters of the other
    # sections, so that it also runs on a build without errors-and-erasures decoding
    await settle_and_read(bench, registers)
    board = await finish(bench, registers, coder)

    # the model without marks gives the same beats apart from mark_err
    marked = bench.rx_in
    bench.rx_in = [(edge, {key: value for key, value in beat.items() if not key.startswith("burst")})
                   for edge, beat in marked]
    from tb.scoreboard import Scoreboard
    plain = Scoreboard(bench)
    plain._datapath_pass()
    bench.rx_in = marked
    for mine, other in zip(board.rx.outputs(), plain.rx.outputs()):
        assert mine.data == other.data and dict(mine.tuser, mark_err=0) == other.tuser, \
            f"output at edge {mine.edge} differs with marks under ers_max 0"
    assert any(r["ers_used"] or r["ers_drop"] for r in board.rx.codewords()) is False
