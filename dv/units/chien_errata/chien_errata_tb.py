import json
import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from common.reset import assert_before_clock  # noqa: E402
from crs_model import Build, Profile, RsCode  # noqa: E402
from crs_model.rs import derivative, poly_product, poly_value  # noqa: E402
from units.crs_structs import pack  # noqa: E402

CFG = json.loads(os.environ["CRS_CHIEN_ERRATA_CFG"])
M = CFG["GF_M"]
POLY = CFG["GF_POLY"]
FCR = CFG["FCR"]
PAR = CFG["PAR"]
POINTS = CFG["POINTS"]
ROOTS = CFG["ROOTS"]
CTX_W = CFG["CTX_W"]
SEED = CFG["SEED"]

T_MAX = 16
N_W = 10
T_W = 5
ERS_RUNS = 4
ERS_CNT_W = 6
CW_CYCLES = 11
T_CAP = PAR // 2
MASK = (1 << M) - 1
BUILD = Build(M, 16, (1 << M) - 1, 1, POLY, FCR)
PERIOD = BUILD.period

RUN = [("start", N_W), ("len", ERS_CNT_W)]
ERS = [("rho", ERS_CNT_W), ("runs", (RUN, ERS_RUNS))]
ERS_IN = [("n", N_W), ("t", T_W), ("used", 1), ("ers", ERS)]
FLAGS = ("excess", "root_erased", "root_zero", "slope_zero")


def mul(a, b):
    return BUILD.mul(a, b)


def locator(n, position):
    return BUILD.power(n - 1 - position)


def roots_of(lam, n):
    """Offsets j below n with Lambda(X_j^-1) = 0, by evaluation at every offset."""
    lam = list(lam)
    while len(lam) > 1 and lam[-1] == 0:
        lam.pop()
    if len(lam) == 1:
        return []
    exponents = n - 1 - np.arange(n)
    total = np.zeros(n, dtype=np.int64)
    for degree, coef in enumerate(lam):
        if coef:
            power = (BUILD.log[coef] - degree * exponents) % PERIOD
            total ^= BUILD.exp[power]
    return np.flatnonzero(total == 0).tolist()


def product_of(positions, n, extra=()):
    """Product of (1 + X_j x) over the positions, lowest degree first."""
    poly = [1]
    for position in list(positions) + list(extra):
        x = locator(n, position)
        poly = [a ^ mul(x, b) for a, b in zip(poly + [0], [0] + poly)]
    return poly


def place_runs(rng, n, rho, count, at_start=False, at_end=False):
    """Disjoint runs of rho symbols in [0, n), at least one symbol apart, in codeword order."""
    if not rho:
        return []
    count = max(1, min(count, rho, n - rho + 1))
    lengths = [1] * count
    for _ in range(rho - count):
        lengths[rng.randrange(count)] += 1
    gaps = [0] * (count + 1)
    slots = list(range(1, count)) + ([] if at_start else [0]) + ([] if at_end else [count])
    for _ in range(n - rho - (count - 1)):
        gaps[rng.choice(slots or [count])] += 1
    runs = []
    offset = gaps[0]
    for index, length in enumerate(lengths):
        runs.append((offset, length))
        offset += length + 1 + gaps[index + 1]
    return runs


class Case:
    """One codeword: its polynomials, runs and root stream, and the values the unit must give."""

    def __init__(self, rng, t, n, runs, omega, gamma, lam, roots, label, used=True,
                 shuffle=False, model=None):
        self.t = t
        self.n = n
        self.used = used
        self.label = label
        self.runs = list(runs)
        if shuffle:
            self.runs += [(rng.randrange(1 << N_W), 0)] * (ERS_RUNS - len(self.runs))
            rng.shuffle(self.runs)
        self.rho = sum(length for _, length in self.runs)
        self.omega = (list(omega) + [0] * PAR)[:PAR]
        self.gamma = (list(gamma) + [0] * (PAR + 1))[:PAR + 1]
        self.lam = (list(lam) + [0] * (T_MAX + 1))[:T_MAX + 1]
        self.roots = list(roots)
        self.ctx = rng.randrange(1 << CTX_W)
        self.expect()
        if model is not None:
            self.check_model(*model)

    def erasures(self):
        if not self.used:
            return []
        return [start + k for start, length in self.runs for k in range(length)]

    def expect(self):
        erasures = self.erasures()
        erased = set(erasures)
        lam = self.lam[:T_CAP + 1]
        gamma_d = derivative(self.gamma)
        lam_d = derivative(lam)
        points = [(j, True) for j in erasures] + [(j, False) for j in self.roots]
        budget = 2 * self.t
        self.flags = dict.fromkeys(FLAGS, 0)
        self.flags["excess"] = int(len(points) > budget)
        self.positions = []
        for j, is_erasure in points[:budget]:
            x = BUILD.power(-(self.n - 1 - j))
            if is_erasure:
                slope = mul(poly_value(BUILD, gamma_d, x), poly_value(BUILD, lam, x))
            else:
                slope = mul(poly_value(BUILD, self.gamma, x), poly_value(BUILD, lam_d, x))
            value = 0
            if slope:
                scale = BUILD.power((self.n - 1 - j) * (1 - FCR))
                value = mul(scale, BUILD.div(poly_value(BUILD, self.omega, x), slope))
            else:
                self.flags["slope_zero"] = 1
            if not is_erasure and slope and not value:
                self.flags["root_zero"] = 1
            if not is_erasure and j in erased:
                self.flags["root_erased"] = 1
            self.positions.append((j, int(is_erasure), value))
        self.fail = any(self.flags.values())

    def check_model(self, code, received, sent, result, bounded):
        """The expected values against the model's own errata decode."""
        if result.ok:
            assert not self.fail, f"{self.label}: model decodes, bench expects a failure"
            values = {j: value for j, _, value in self.positions}
            assert values == result.values, f"{self.label}: values differ from the model"
            corrected = list(received)
            for j, value in values.items():
                corrected[j] ^= value
            if bounded:
                assert corrected == sent, f"{self.label}: values do not restore the codeword"
        rule = {"erased root": "root_erased", "derivative": "slope_zero",
                "zero value": "root_zero"}.get(result.reason)
        if rule is not None:
            assert self.flags[rule], f"{self.label}: model fails by {result.reason}"

    def ers_word(self):
        runs = [{"start": start, "len": length} for start, length in self.runs]
        return pack(ERS_IN, {"n": self.n, "t": self.t, "used": int(self.used),
                             "ers": {"rho": self.rho & ((1 << ERS_CNT_W) - 1), "runs": runs}})


def decode_case(rng, t, n, rho, errors, label, count=None, at_start=False, at_end=False,
                keep=0.3, parity=False, used=True):
    """A received word with rho erasures and some errors, with Lambda and Omega as the solver and
    the key-equation stage give them."""
    code = RsCode(BUILD, Profile(n, n - 2 * t, t))
    sent = code.encode([rng.randrange(1 << M) for _ in range(code.k)])
    count = rng.randint(1, ERS_RUNS) if count is None else count
    if parity:
        runs = [(start + n - 2 * t, length)
                for start, length in place_runs(rng, 2 * t, rho, count, at_start, at_end)]
    else:
        runs = place_runs(rng, n, rho, count, at_start, at_end)
    erasures = [start + k for start, length in runs for k in range(length)]
    received = list(sent)
    for position in erasures:
        if rng.random() >= keep:
            received[position] = rng.randrange(1 << M)
    others = sorted(set(range(n)) - set(erasures))
    for position in rng.sample(others, min(errors, len(others))):
        received[position] ^= rng.randrange(1, 1 << M)

    marked = erasures if used else []
    gamma = code.erasure_locator(marked)
    forney = code.forney_syndromes(code.syndromes(received), gamma)
    lam, _ = code._berlekamp_massey(forney[len(marked):])
    lam = (lam + [0] * (T_CAP + 1))[:T_CAP + 1]
    omega = poly_product(BUILD, lam, forney, 2 * t)
    roots = roots_of(lam, n)
    result = code.decode_errata(received, marked)
    bounded = used and 2 * errors + len(marked) <= 2 * t
    if not used:
        runs = runs or [(rng.randrange(n), rng.randint(1, 8))]
    text = f"t={t} n={n} rho={rho} errors={errors} {label} " + (
        "ok" if result.ok else result.reason)
    return Case(rng, t, n, runs, omega, gamma, lam, roots, text, used=used,
                shuffle=rng.random() < 0.3, model=(code, received, sent, result, bounded))


def synthetic_case(rng, t, n, rho, kind):
    """Lambda and Omega built to break one rule at a chosen root."""
    runs = place_runs(rng, n, rho, rng.randint(1, ERS_RUNS))
    erasures = [start + k for start, length in runs for k in range(length)]
    others = sorted(set(range(n)) - set(erasures))
    room = max(1, min(T_CAP, (2 * t - rho) // 2))
    picks = rng.sample(others, min(room, len(others)))
    gamma = product_of(erasures, n)
    omega = [rng.randrange(1 << M) for _ in range(2 * t)]
    if kind == "root_erased":
        picks[0] = rng.choice(erasures)
        lam = product_of(picks, n)
    elif kind == "beside":
        # roots next to each end of a run, which are not erased
        start, length = runs[0]
        beside = [j for j in (start - 1, start + length) if 0 <= j < n and j not in erasures]
        picks = (beside + [j for j in picks if j not in beside])[:len(picks)]
        lam = product_of(picks, n)
    elif kind == "double":
        picks = picks[:max(1, min(len(picks), T_CAP - 1))]
        lam = product_of(picks, n, extra=[picks[0]])
    elif kind == "root_zero":
        lam = product_of(picks, n)
        rest = [rng.randrange(1 << M) for _ in range(2 * t - 1)]
        omega = poly_product(BUILD, [1, locator(n, picks[0])], rest, 2 * t)
    else:
        # more roots than 2t - rho leaves room for
        picks = rng.sample(others, min(T_CAP, 2 * t - rho + rng.randint(1, 3), len(others)))
        lam = product_of(picks, n)
    scale = rng.randrange(1, 1 << M)
    lam = [mul(scale, c) for c in lam]
    roots = roots_of(lam, n)
    return Case(rng, t, n, runs, omega, gamma, lam, roots, f"t={t} n={n} rho={rho} {kind}")


def pick_n(rng, t, rho=0):
    return rng.randint(max(2 * t + 1, rho + 2), PERIOD)


def build_cases(rng):
    cases = []
    for t in range(1, T_CAP + 1):
        # 2 nu + rho = 2t at several splits, and below the bound
        even = rng.randrange(0, 2 * t + 1, 2)
        splits = sorted({(2 * t, 0), (0, t), (2 * t - 2, 1), (2 * t - 2 * (t // 2), t // 2),
                         (even, t - even // 2)})
        for rho, errors in splits:
            cases.append(decode_case(rng, t, pick_n(rng, t, rho), rho, errors, "bound"))
        rho = rng.randint(0, 2 * t)
        cases.append(decode_case(rng, t, pick_n(rng, t, rho), rho,
                                 rng.randint(0, (2 * t - rho) // 2), "below"))
        # marked symbols received correctly
        rho = rng.randint(1, 2 * t)
        cases.append(decode_case(rng, t, pick_n(rng, t, rho), rho, (2 * t - rho) // 2,
                                 "marked correct", keep=1.0))
        # erasures on symbol 0, on n - 1, and on parity symbols
        rho = rng.randint(1, 2 * t)
        n = pick_n(rng, t, rho)
        cases.append(decode_case(rng, t, n, rho, (2 * t - rho) // 2, "first", at_start=True))
        cases.append(decode_case(rng, t, n, rho, (2 * t - rho) // 2, "last", at_end=True))
        cases.append(decode_case(rng, t, n, rho, (2 * t - rho) // 2, "parity", parity=True,
                                 count=rng.randint(1, 2)))
        # past the bound, no errors at all, and erasures dropped
        rho = rng.randint(0, 2 * t)
        cases.append(decode_case(rng, t, pick_n(rng, t, rho), rho, (2 * t - rho) // 2 + 1,
                                 "past"))
        cases.append(decode_case(rng, t, pick_n(rng, t), 0, 0, "clean"))
        cases.append(decode_case(rng, t, pick_n(rng, t), rng.randint(1, 2 * t),
                                 rng.randint(0, t), "dropped", used=False))
        # one case for each rule
        for kind in ("root_erased", "beside", "double", "root_zero", "excess"):
            if kind == "double" and t < 2:
                continue
            if kind in ("root_erased", "beside"):
                rho = rng.randint(1, max(1, 2 * t - 1))
            elif kind == "excess":
                rho = rng.randint(max(0, 2 * t - T_CAP + 1), 2 * t)
            else:
                rho = rng.randint(0, 2 * t - 2)
            cases.append(synthetic_case(rng, t, pick_n(rng, t, rho), rho, kind))
    # the longest codewords at the largest t
    n = PERIOD
    for rho, errors in ((2 * T_CAP, 0), (2 * T_CAP - 12, 6), (2 * T_CAP - 2, 1)):
        cases.append(decode_case(rng, T_CAP, n, rho, errors, "longest", count=ERS_RUNS))
    cases.append(decode_case(rng, 1, 3, 2, 0, "n=3", count=2))
    rng.shuffle(cases)
    return cases


def random_case(rng):
    t = rng.randint(1, T_CAP)
    rho = rng.randint(0, 2 * t)
    return decode_case(rng, t, pick_n(rng, t, rho), rho,
                       rng.choice([0, (2 * t - rho) // 2, (2 * t - rho) // 2 + 1]), "random")


def drive_idle_cw(dut):
    dut.in_cw_valid.value = 0
    dut.in_cw_omega.value = random.getrandbits(PAR * M)
    dut.in_cw_gamma.value = random.getrandbits((PAR + 1) * M)
    dut.in_cw_lambda.value = random.getrandbits((T_MAX + 1) * M)
    dut.in_cw_ers.value = random.getrandbits(len(dut.in_cw_ers))
    dut.in_cw_ctx.value = random.getrandbits(CTX_W)


def drive_cw(dut, case):
    dut.in_cw_valid.value = 1
    dut.in_cw_omega.value = sum(c << (i * M) for i, c in enumerate(case.omega))
    dut.in_cw_gamma.value = sum(c << (i * M) for i, c in enumerate(case.gamma))
    dut.in_cw_lambda.value = sum(c << (i * M) for i, c in enumerate(case.lam))
    dut.in_cw_ers.value = case.ers_word()
    dut.in_cw_ctx.value = case.ctx


def drive_roots(dut, offsets, end):
    valid = (1 << len(offsets)) - 1
    words = offsets + [random.getrandbits(N_W) for _ in range(ROOTS - len(offsets))]
    dut.in_root_valid.value = valid
    dut.in_root_offset.value = sum(o << (i * N_W) for i, o in enumerate(words))
    dut.in_root_end.value = int(end)


class Delivery:
    """Roots of one codeword, given in codeword order after its input."""

    def __init__(self, case, ready):
        self.case = case
        self.left = list(case.roots)
        self.ready = ready


async def run_cases(dut, rng, cases, gaps, delays, holes=0.0, resets=(), latencies=None):
    """Feed the codewords at the given spacing and their roots after the given delays, with rst_n
    low in the given cycle ranges, and check every result in codeword order."""
    await assert_before_clock(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    drive_idle_cw(dut)
    drive_roots(dut, [], False)
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    schedule = {}
    cycle = 2
    for case, gap, delay in zip(cases, gaps, delays):
        schedule[cycle] = (case, delay)
        cycle += gap
    last_input = cycle
    in_reset = set()
    for first, length in resets:
        in_reset |= set(range(first, first + length))

    expected = []
    deliveries = []
    collected = []
    failures = []
    latencies = [] if latencies is None else latencies
    checked = positions = lost = 0
    stats = dict.fromkeys(FLAGS, 0)
    cycle = 0
    while cycle < last_input or expected:
        await FallingEdge(dut.clk)
        if cycle > last_input + 2000:
            failures.append(f"{len(expected)} results missing")
            break
        if cycle in in_reset:
            lost += len(expected)
            expected.clear()
            deliveries.clear()
            collected.clear()
            dut.rst_n.value = 0
            drive_idle_cw(dut)
            drive_roots(dut, [], False)
            cycle += 1
            continue
        dut.rst_n.value = 1

        # results
        valid = int(dut.out_valid_q.value)
        if valid:
            offsets = int(dut.out_offset_q.value)
            values = int(dut.out_value_q.value)
            erased = int(dut.out_erased_q.value)
            for point in range(POINTS):
                if valid >> point & 1:
                    collected.append(((offsets >> (point * N_W)) & ((1 << N_W) - 1),
                                      erased >> point & 1, (values >> (point * M)) & MASK))
        if int(dut.out_cw_valid_q.value):
            if not expected:
                failures.append(f"cycle {cycle}: result without input")
            else:
                case, done_cycle = expected.pop(0)
                fail = int(dut.out_cw_fail_q.value)
                flags = {name: fail >> (3 - index) & 1 for index, name in enumerate(FLAGS)}
                problems = []
                if collected != case.positions:
                    problems.append(f"positions {collected}, expected {case.positions}")
                if flags != case.flags:
                    problems.append(f"flags {flags}, expected {case.flags}")
                if int(dut.out_cw_ctx_q.value) != case.ctx:
                    problems.append("ctx")
                if problems:
                    failures.append(f"{case.label}: " + "; ".join(problems))
                checked += 1
                positions += len(collected)
                latencies.append(cycle - done_cycle)
                for name in FLAGS:
                    stats[name] += case.flags[name]
            collected = []

        # codeword input
        entry = schedule.get(cycle)
        if entry is not None:
            case, delay = entry
            drive_cw(dut, case)
            delivery = Delivery(case, cycle + delay)
            deliveries.append(delivery)
            expected.append([case, None])
        else:
            drive_idle_cw(dut)

        # roots of the oldest codeword whose roots are still open
        if deliveries and cycle >= deliveries[0].ready and (
                not holes or rng.random() >= holes):
            delivery = deliveries[0]
            take = rng.randint(1, ROOTS) if holes else ROOTS
            offsets = delivery.left[:take]
            delivery.left = delivery.left[take:]
            end = not delivery.left and (not holes or rng.random() < 0.7)
            if not offsets and not end:
                drive_roots(dut, [], False)
            else:
                drive_roots(dut, offsets, end)
            if end:
                deliveries.pop(0)
                for item in expected:
                    if item[0] is delivery.case:
                        item[1] = max(cycle, delivery.ready)
        else:
            drive_roots(dut, [], False)
        cycle += 1

    for line in failures[:8]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} failing results"
    dut._log.info(f"{checked} codewords and {positions} positions checked, {lost} lost to resets, "
                  f"flags {stats}, cycles from the last input to the result "
                  f"{min(latencies)} to {max(latencies)}")
    return checked


def spacing(rng, count, extra):
    return [CW_CYCLES + rng.choice(extra) for _ in range(count)]


@cocotb.test()
async def back_to_back(dut):
    """Every case, one codeword every 11 cycles, roots at the full rate soon after."""
    rng = random.Random(SEED)
    random.seed(SEED)
    cases = build_cases(rng)
    await run_cases(dut, rng, cases, [CW_CYCLES] * len(cases),
                    [rng.randint(1, 6) for _ in cases])


@cocotb.test()
async def gaps(dut):
    """The same mix with gaps between codewords and between roots."""
    rng = random.Random(SEED + 1)
    random.seed(SEED + 1)
    cases = build_cases(rng)
    await run_cases(dut, rng, cases, spacing(rng, len(cases), [0, 0, 1, 3, 7, 20, 45]),
                    [rng.randint(0, 12) for _ in cases], holes=0.25)


@cocotb.test()
async def reset_in_traffic(dut):
    """rst_n pulled low at random points of back-to-back traffic, results after it still right."""
    rng = random.Random(SEED + 2)
    random.seed(SEED + 2)
    cases = [random_case(rng) for _ in range(150)]
    gaps = [CW_CYCLES] * len(cases)
    span = sum(gaps)
    resets = [(rng.randrange(20, span), rng.randint(1, 4)) for _ in range(8)]
    checked = await run_cases(dut, rng, cases, gaps, [rng.randint(1, 6) for _ in cases],
                              resets=resets)
    assert checked > len(cases) // 2


@cocotb.test()
async def full_load(dut):
    """Codewords at the bound with the most errata positions, every 11 cycles, and no growth of
    the time from the last input to the result."""
    rng = random.Random(SEED + 3)
    random.seed(SEED + 3)
    t = T_CAP
    splits = [(2 * t, 0), (2 * t - 2, 1), (2 * t - 12, 6), (0, t)]
    cases = []
    for index in range(48):
        rho, errors = splits[index % len(splits)] if index % 3 else splits[0]
        cases.append(decode_case(rng, t, rng.randint(PERIOD - 40, PERIOD), rho, errors, "load",
                                 count=rng.randint(1, ERS_RUNS)))
    latencies = []
    checked = await run_cases(dut, rng, cases, [CW_CYCLES] * len(cases),
                              [rng.randint(1, 4) for _ in cases], latencies=latencies)
    assert checked == len(cases)
    assert max(latencies) - min(latencies) <= CW_CYCLES, f"results fall behind: {latencies}"
