import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from cf_stream import (MARKS_FIELDS, T_MAX, WRITE_DELAY_MAX, Cases, Codeword, Stream, check_writes, pack,
                       pack_ctx, random_prof, width)
from common.reset import assert_before_clock
from rs_model import RsField

GF_M = int(os.environ["CF_GF_M"])
BEAT_SYMS = int(os.environ["CF_BEAT_SYMS"])
N_MAX = int(os.environ["CF_N_MAX"])
GF_POLY = int(os.environ["CF_GF_POLY"])
FCR = int(os.environ["CF_FCR"])
SEED = int(os.environ.get("CF_SEED", "1"))

# key-equation result after the end row: SYN_LATENCY, the erasure unit, the largest BM latency
# or a fast BM, and the key-equation stage, and CW_MIN_CYCLES more for each later codeword of a
# block
RESULT_LATENCY_MAX = 6 + 36 + 44 + 12
RESULT_LATENCY_MIN = 6 + 36 + 11 + 12
RESULT_SPACING = 11
BLOCK_SYMS_MAX = 64 * BEAT_SYMS
# a block spans at most 65 beats and 8 idle cycles
SPAN_ROWS_MAX = 73

FIELD = RsField(GF_M, GF_POLY, FCR)


def n_min():
    return 11 * BEAT_SYMS


async def reset(dut):
    dut.rst_n.value = 0
    dut.front_chien_marks_q.value = 0
    dut.keq_chien_valid_q.value = 0
    dut.keq_chien_lambda_q.value = 0
    dut.keq_chien_omega_q.value = 0
    dut.keq_chien_gamma_q.value = 0
    dut.keq_chien_len_q.value = 0
    dut.keq_chien_ctx_q.value = 0
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1


def pack_poly(coeffs):
    word = 0
    for c in reversed(coeffs):
        word = (word << GF_M) | c
    return word


async def run_stream(dut, stream, latency, tail=20):
    """Drives one row a cycle from reset release and the results latency cycles after each end."""
    assert width(MARKS_FIELDS) == len(dut.front_chien_marks_q)
    dut.rst_n.value = 0
    await assert_before_clock(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    # the solver takes the codewords of a block one at a time, CW_MIN_CYCLES apart
    results = {}
    when = None
    for cw in stream.normal:
        when = cw.end + latency if when is None else max(cw.end + latency, when + RESULT_SPACING)
        results[when] = cw
    total = len(stream.rows) + max(latency, WRITE_DELAY_MAX) + tail
    writes = []
    for cycle in range(total):
        # values driven now are taken at the next edge, as row `cycle`
        await RisingEdge(dut.clk)
        if cycle < len(stream.rows):
            row = stream.rows[cycle]
        else:
            row = dict(row=cycle % 1024)
        dut.front_chien_marks_q.value = pack(MARKS_FIELDS, row)
        cw = results.get(cycle)
        if cw is not None:
            dut.keq_chien_valid_q.value = 1
            dut.keq_chien_lambda_q.value = pack_poly(cw.lam)
            dut.keq_chien_omega_q.value = pack_poly(cw.omega)
            dut.keq_chien_gamma_q.value = pack_poly(cw.gamma)
            dut.keq_chien_len_q.value = cw.length
            dut.keq_chien_ctx_q.value = pack_ctx(cw)
        else:
            dut.keq_chien_valid_q.value = 0
        await ReadOnly()
        # a write seen now is sampled by the queue at the next edge, row cycle + 1
        if dut.chien_queue_wr_valid_q.value == 1:
            writes.append((cycle, dut.chien_queue_wr_entry_q.value.to_unsigned(),
                           dut.chien_queue_wr_desc_q.value.to_unsigned()))
    await RisingEdge(dut.clk)
    return writes


def pick_latency(rng):
    return rng.randint(RESULT_LATENCY_MIN, RESULT_LATENCY_MAX)


def new_codeword(rng, n=None, t=None):
    n, t = random_prof(rng, BEAT_SYMS, N_MAX, n, t)
    return Codeword(n=n, t=t, tag=rng.randrange(256))


def fill_errors(cases, rng, cw):
    roll = rng.random()
    if roll < 0.1:
        cases.errors(cw, 0)
    elif roll < 0.6:
        cases.errors(cw, rng.randint(1, cw.t))
    elif roll < 0.7:
        cases.errors(cw, cw.t, rng.choice(["start", "end"]))
    elif roll < 0.9:
        cases.errors(cw, min(cw.t + rng.randint(1, 4), cw.n))
    elif cw.n < FIELD.order:
        cases.past_end(cw, rng.randint(0, cw.t - 1))
    else:
        cases.errors(cw, rng.randint(0, cw.t))


def max_idles(cw, depth=1):
    """Idle rows a block can take and still end within the solver's contract."""
    rows = (BEAT_SYMS - 1 + depth * cw.n + BEAT_SYMS - 1) // BEAT_SYMS
    return max(0, min(8, SPAN_ROWS_MAX - rows))


def new_block(rng, depth, n=None, t=None):
    """Codewords of one block, with I*n within 64*W."""
    if n is None:
        n = rng.randint(11 * BEAT_SYMS, min(N_MAX, BLOCK_SYMS_MAX // depth))
    first = new_codeword(rng, n=n, t=t)
    return [first] + [Codeword(n=first.n, t=first.t, tag=first.tag) for _ in range(depth - 1)]


async def finish(dut, stream, latency):
    writes = await run_stream(dut, stream, latency)
    check_writes(dut._log, stream, writes, FIELD)


@cocotb.test()
async def random_traffic(dut):
    """Random lengths, strengths, placements, idle rows, aborts and error counts."""
    rng = random.Random(SEED * 101 + 1)
    cases = Cases(FIELD, rng)
    stream = Stream(BEAT_SYMS, rng)
    stream.idle(3)
    for _ in range(50):
        cw = new_codeword(rng)
        placement = rng.choice(["split", "split", "row"])
        if rng.random() < 0.12:
            stream.codeword(cw, placement, stop=rng.randrange(1, cw.n),
                            abort_idle=rng.random() < 0.5)
            continue
        fill_errors(cases, rng, cw)
        stream.codeword(cw, placement, idles=rng.randint(0, max_idles(cw)))
        if rng.random() < 0.2:
            stream.idle(rng.randint(1, 12))
        elif rng.random() < 0.1:
            stream.passthrough(rng.randint(1, 3))
    dut._log.info("%d codewords, %d aborted", len(stream.normal), stream.aborted)
    await finish(dut, stream, RESULT_LATENCY_MAX)


@cocotb.test()
async def line_rate(dut):
    """Shortest codewords back to back on split rows, bursts of t errors at both ends."""
    rng = random.Random(SEED * 101 + 2)
    cases = Cases(FIELD, rng)
    stream = Stream(BEAT_SYMS, rng)
    for index in range(40):
        cw = new_codeword(rng, n=n_min() + rng.choice([0, 0, 1, 3]), t=T_MAX)
        where = rng.choice(["start", "end", "end", "random"])
        cases.errors(cw, T_MAX if where != "random" else rng.randint(T_MAX - 2, T_MAX), where)
        stream.codeword(cw, "split" if index else "row", lane=rng.randrange(1, BEAT_SYMS))
    # early results keep the most of them waiting for their replay
    await finish(dut, stream, RESULT_LATENCY_MIN)


@cocotb.test()
async def special_cases(dut):
    """Solver results that must fail, and edge cases that must not."""
    rng = random.Random(SEED * 101 + 3)
    cases = Cases(FIELD, rng)
    stream = Stream(BEAT_SYMS, rng)
    f = FIELD

    def add(cw, idles=0):
        stream.codeword(cw, rng.choice(["split", "row"]), idles=idles)

    # t = 1 with S_0 = a and S_1 = 0: BM gives Lambda = 1 with L = 1
    for _ in range(3):
        cw = new_codeword(rng, t=1)
        syn = f.GF([rng.randrange(1, f.order + 1), 0])
        lam, omega, length = f.key_equation(syn, 1)
        assert length == 1 and lam[1:] == [0] * (len(lam) - 1)
        cases.direct(cw, lam, omega, length, "t1_syndrome_a_0")
        assert cw.expect is None
        add(cw)

    # all-zero syndromes
    for t in (1, T_MAX):
        cw = new_codeword(rng, t=t)
        cases.errors(cw, 0)
        add(cw)

    # root past the shortened length, with and without other errors
    for extra in (0, 1, 5, T_MAX - 1):
        cw = new_codeword(rng, n=rng.randint(n_min(), min(N_MAX, f.order - 1)), t=T_MAX)
        cases.past_end(cw, extra)
        add(cw)

    # shortest and longest codewords with their ends in error
    for n in (n_min(), N_MAX):
        cw = new_codeword(rng, n=n, t=T_MAX)
        cases.errors(cw, T_MAX, "end")
        add(cw)
        cw = new_codeword(rng, n=n, t=T_MAX)
        cases.errors(cw, T_MAX, "start")
        add(cw, idles=8 if n == n_min() else 0)

    # an error value of zero: Omega vanishes at one of the roots
    for _ in range(2):
        cw = new_codeword(rng, t=4)
        degrees = [cw.n - 1 - o for o in rng.sample(range(cw.n), 3)]
        lam = cases.lambda_of(degrees)
        omega = cases.lambda_of(degrees[:1])
        cases.direct(cw, lam, omega, 3, "zero_value")
        assert cw.expect is None
        add(cw)

    # a double root makes Lambda' vanish there and leaves too few roots
    cw = new_codeword(rng, t=4)
    degrees = [cw.n - 1 - o for o in rng.sample(range(cw.n), 2)]
    lam = cases.lambda_of(degrees + degrees[:1])
    cases.direct(cw, lam, cases.lambda_of(degrees[1:]), 3, "double_root")
    assert cw.expect is None
    add(cw)

    # register length above t, degree below L, and Lambda of zero
    cw = new_codeword(rng, t=2)
    degrees = [cw.n - 1 - o for o in rng.sample(range(cw.n), 3)]
    cases.direct(cw, cases.lambda_of(degrees), [1, 2, 3], 3, "length_above_t")
    add(cw)
    cw = new_codeword(rng, t=4)
    degrees = [cw.n - 1 - o for o in rng.sample(range(cw.n), 2)]
    cases.direct(cw, cases.lambda_of(degrees), [1, 2], 3, "degree_below_length")
    add(cw)
    cw = new_codeword(rng, t=4)
    cases.direct(cw, [0] * (T_MAX + 1), [0] * (2 * T_MAX), 0, "lambda_zero")
    add(cw)

    # t + 1 errors that land within t of another codeword
    for t in (1, 3, T_MAX):
        cw = new_codeword(rng, t=t)
        cases.miscorrection(cw)
        add(cw)

    # more than t errors, several strengths
    for _ in range(16):
        cw = new_codeword(rng)
        cases.errors(cw, min(cw.t + rng.randint(1, 3), cw.n))
        add(cw)

    await finish(dut, stream, pick_latency(rng))


@cocotb.test()
async def aborts_and_idles(dut):
    """Aborted codewords between, and idle rows inside, codewords with results."""
    rng = random.Random(SEED * 101 + 4)
    cases = Cases(FIELD, rng)
    stream = Stream(BEAT_SYMS, rng)
    for index in range(40):
        if index % 3 == 1:
            cw = new_codeword(rng)
            stream.codeword(cw, rng.choice(["split", "row"]), stop=rng.randrange(1, cw.n),
                            abort_idle=rng.random() < 0.4, idles=rng.randint(0, 3))
            continue
        cw = new_codeword(rng, n=rng.choice([n_min(), rng.randint(n_min(), N_MAX)]))
        cases.errors(cw, rng.randint(0, cw.t), rng.choice(["random", "start", "end"]))
        stream.codeword(cw, rng.choice(["split", "row"]), idles=max_idles(cw))
    await finish(dut, stream, pick_latency(rng))


@cocotb.test()
async def interleaved_traffic(dut):
    """Blocks of 1, 2 and 4 codewords with random placements, idle rows, aborts and errors."""
    rng = random.Random(SEED * 101 + 5)
    cases = Cases(FIELD, rng)
    stream = Stream(BEAT_SYMS, rng)
    stream.idle(3)
    for _ in range(24):
        depth = rng.choice([1, 2, 4, 4])
        cws = new_block(rng, depth)
        placement = rng.choice(["split", "split", "row"])
        if rng.random() < 0.12:
            stream.block(cws, placement, stop=rng.randrange(1, depth * cws[0].n),
                         abort_idle=rng.random() < 0.5)
            continue
        for cw in cws:
            fill_errors(cases, rng, cw)
        stream.block(cws, placement, idles=rng.randint(0, max_idles(cws[0], depth)))
        if rng.random() < 0.2:
            stream.idle(rng.randint(1, 12))
    dut._log.info("%d codewords, %d aborted blocks", len(stream.normal), stream.aborted)
    await finish(dut, stream, pick_latency(rng))


@cocotb.test()
async def interleaved_split_rows(dut):
    """Blocks of changing depth back to back, every start on the row of the previous end."""
    rng = random.Random(SEED * 101 + 6)
    cases = Cases(FIELD, rng)
    stream = Stream(BEAT_SYMS, rng)
    depths = [1, 2, 4, 1, 4, 2, 2, 4, 4, 1, 1, 2]
    for index in range(36):
        depth = depths[index % len(depths)]
        n = rng.choice([n_min(), n_min() + 1, n_min() + 3, min(N_MAX, BLOCK_SYMS_MAX // depth)])
        cws = new_block(rng, depth, n=n, t=rng.choice([1, T_MAX // 2, T_MAX]))
        for cw in cws:
            where = rng.choice(["start", "end", "random"])
            cases.errors(cw, cw.t if where != "random" else rng.randint(0, cw.t), where)
        stream.block(cws, "split" if index else "row", lane=rng.randrange(1, BEAT_SYMS))
    await finish(dut, stream, RESULT_LATENCY_MIN)


@cocotb.test()
async def interleaved_worst_latency(dut):
    """Widest 4-way blocks, started past lane 0 with eight idle rows, and the slowest results."""
    rng = random.Random(SEED * 101 + 7)
    cases = Cases(FIELD, rng)
    stream = Stream(BEAT_SYMS, rng)
    n = min(N_MAX, BLOCK_SYMS_MAX // 4)
    for index in range(6):
        cws = new_block(rng, 4, n=n, t=T_MAX)
        for slot, cw in enumerate(cws):
            if index % 3 == 0:
                cases.errors(cw, T_MAX, "end" if slot % 2 else "start")
            elif index % 3 == 1:
                cases.miscorrection(cw)
            else:
                fill_errors(cases, rng, cw)
        stream.block(cws, "row", lane=BEAT_SYMS - 1 - index % 3, idles=max_idles(cws[0], 4))
    await finish(dut, stream, RESULT_LATENCY_MAX)


@cocotb.test()
async def interleaved_failures(dut):
    """Blocks whose codewords fail on their own: a root past n, a zero value, a long register."""
    rng = random.Random(SEED * 101 + 8)
    cases = Cases(FIELD, rng)
    stream = Stream(BEAT_SYMS, rng)
    for index in range(12):
        depth = [2, 4][index % 2]
        cws = new_block(rng, depth, n=rng.randint(n_min(), min(N_MAX, BLOCK_SYMS_MAX // depth,
                                                                  FIELD.order - 1)), t=4)
        for slot, cw in enumerate(cws):
            choice = (index + slot) % 4
            if choice == 0:
                cases.past_end(cw, rng.randint(0, 3))
            elif choice == 1:
                degrees = [cw.n - 1 - o for o in rng.sample(range(cw.n), 3)]
                cases.direct(cw, cases.lambda_of(degrees), cases.lambda_of(degrees[:1]), 3,
                             "zero_value")
            elif choice == 2:
                cases.errors(cw, min(cw.t + rng.randint(1, 3), cw.n))
            else:
                cases.errors(cw, rng.randint(0, cw.t), rng.choice(["start", "end", "random"]))
        stream.block(cws, rng.choice(["split", "row"]))
    await finish(dut, stream, pick_latency(rng))


def erased_offsets(rng, n, rho, runs=None, first=None):
    """rho distinct offsets in up to four runs, the first run at `first` when given."""
    runs = min(rho, runs or rng.randint(1, 4))
    while True:
        lengths = [1] * runs
        for _ in range(rho - runs):
            lengths[rng.randrange(runs)] += 1
        starts = sorted(rng.sample(range(n), runs))
        if first is not None:
            starts[0] = first
        offsets = []
        for start, length in zip(starts, lengths):
            offsets.extend(range(start, start + length))
        spans = sorted(zip(starts, lengths))
        apart = all(a + la < b for (a, la), (b, _) in zip(spans, spans[1:]))
        if apart and max(offsets) < n and len(set(offsets)) == rho:
            return sorted(offsets)


def errata_codeword(cases, rng, cw, rho, nu, kind, marked_correct=0, erased=None):
    if erased is None:
        erased = erased_offsets(rng, cw.n, rho)
    free = [o for o in range(cw.n) if o not in erased]
    cases.errata(cw, rng.sample(free, nu), erased, kind, marked_correct)


@cocotb.test()
async def erasures(dut):
    """Errors and erasures within and past 2 nu + rho = 2t, and the failure rules of erasures."""
    rng = random.Random(SEED * 101 + 9)
    cases = Cases(FIELD, rng)
    stream = Stream(BEAT_SYMS, rng)
    f = FIELD

    def add(cw):
        stream.codeword(cw, rng.choice(["split", "row"]), idles=rng.randint(0, max_idles(cw)))

    # rho = 2t alone, some marked symbols right
    for t in (1, 3, T_MAX):
        cw = new_codeword(rng, t=t)
        errata_codeword(cases, rng, cw, 2 * t, 0, "rho_2t", marked_correct=rng.randint(0, t))
        add(cw)

    # 2 nu + rho = 2t at several splits
    for nu in (1, 2, T_MAX // 2, T_MAX - 2, T_MAX - 1):
        cw = new_codeword(rng, t=T_MAX)
        errata_codeword(cases, rng, cw, 2 * T_MAX - 2 * nu, nu, f"split_{nu}")
        add(cw)
    for _ in range(6):
        cw = new_codeword(rng)
        nu = rng.randint(0, cw.t - 1)
        rho = rng.randint(1, 2 * cw.t - 2 * nu)
        errata_codeword(cases, rng, cw, rho, nu, "within", marked_correct=rng.randint(0, rho // 2))
        add(cw)

    # every marked symbol right: no correction is listed
    for rho in (1, 5):
        cw = new_codeword(rng, t=4)
        errata_codeword(cases, rng, cw, rho, 1, "marked_correct", marked_correct=rho)
        assert all(o not in cw.erasures for o, _ in cw.expect)
        add(cw)

    # erasures on the first and last symbols and on the parity symbols
    for first in (0, None):
        cw = new_codeword(rng, t=T_MAX)
        erased = erased_offsets(rng, cw.n, 6, runs=2, first=0) if first == 0 else \
            list(range(cw.n - 2 * cw.t, cw.n))
        errata_codeword(cases, rng, cw, len(erased), (2 * cw.t - len(erased)) // 2, "ends",
                        erased=erased)
        add(cw)
    cw = new_codeword(rng, t=T_MAX)
    errata_codeword(cases, rng, cw, 3, 2, "last_symbol", erased=[0, cw.n - 2, cw.n - 1])
    add(cw)

    # a locator root on an erased symbol
    for rho in (1, 4):
        cw = new_codeword(rng, t=4)
        cw.erasures = erased_offsets(rng, cw.n, rho)
        cw.ers_max = rho
        hit = rng.choice(cw.erasures)
        others = [o for o in range(cw.n) if o not in cw.erasures]
        offsets = [hit] + rng.sample(others, (2 * cw.t - rho) // 2 - 1)
        lam = cases.lambda_of([cw.n - 1 - o for o in offsets])
        _, _, gamma, _ = f.errata_key_equation([0] * (2 * cw.t), cw.erasures, cw.n, cw.t)
        omega = [rng.randrange(1, f.order + 1) for _ in range(rho + len(offsets))]
        cases.direct(cw, lam, omega, len(offsets), "root_erased")
        cw.gamma = (gamma + [0] * 33)[:33]
        cw.expect = f.decode_errata(cw.lam, cw.omega, cw.gamma, cw.length, cw.t, cw.n,
                                    cw.erasures)
        assert cw.expect is None
        add(cw)

    # L against the degree of Lambda, with erasures and without
    for rho in (0, 2):
        cw = new_codeword(rng, t=4)
        cw.erasures = erased_offsets(rng, cw.n, rho) if rho else []
        cw.ers_max = rho
        degrees = [cw.n - 1 - o for o in rng.sample(
            [o for o in range(cw.n) if o not in cw.erasures], 2)]
        cases.direct(cw, cases.lambda_of(degrees), [1, 2, 3], 3, "length_above_degree")
        assert cw.expect is None
        add(cw)

    # past the bound: one error too many for the erasures
    for _ in range(4):
        cw = new_codeword(rng, t=rng.randint(2, T_MAX))
        rho = rng.randint(1, 2 * cw.t - 2)
        nu = (2 * cw.t - rho) // 2 + 1
        errata_codeword(cases, rng, cw, rho, nu, "past_bound")
        add(cw)

    # erasures dropped by the use rule decode on errors alone
    for _ in range(2):
        cw = new_codeword(rng)
        cw.drop = True
        cw.ers_max = rng.randint(1, 2 * cw.t)
        cases.errors(cw, rng.randint(0, cw.t))
        add(cw)

    dut._log.info("%d codewords", len(stream.normal))
    await finish(dut, stream, pick_latency(rng))


@cocotb.test()
async def interleaved_erasures(dut):
    """Blocks of 1, 2 and 4 codewords whose erasures fill the checks, back to back."""
    rng = random.Random(SEED * 101 + 10)
    cases = Cases(FIELD, rng)
    stream = Stream(BEAT_SYMS, rng)
    for index in range(16):
        depth = [1, 2, 4, 4][index % 4]
        cws = new_block(rng, depth, t=T_MAX)
        for cw in cws:
            nu = rng.randint(0, T_MAX)
            rho = 2 * T_MAX - 2 * nu
            if rho:
                errata_codeword(cases, rng, cw, rho, nu, "block_errata",
                                marked_correct=rng.randint(0, 2))
            else:
                cases.errors(cw, nu)
        stream.block(cws, "split" if index else "row", lane=rng.randrange(1, BEAT_SYMS),
                     idles=max_idles(cws[0], depth) if index % 3 == 0 else 0)
    await finish(dut, stream, RESULT_LATENCY_MIN if SEED % 2 else RESULT_LATENCY_MAX)
