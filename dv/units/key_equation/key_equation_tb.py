import json
import os
import random
import sys
from pathlib import Path

import cocotb
import galois
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from common.reset import assert_before_clock  # noqa: E402
from crs_model import Build, Profile, RsCode  # noqa: E402

CFG = json.loads(os.environ["CRS_KEY_EQUATION_CFG"])
M = CFG["GF_M"]
POLY = CFG["GF_POLY"]
FCR = CFG["FCR"]
PAR = CFG["PAR"]
FOLD = CFG["FOLD_CYCLES"]
CTX_W = CFG["CTX_W"]
SEED = CFG["SEED"]

T_MAX = 16
T_W = 5
T_CAP = PAR // 2
LATENCY = FOLD + 1
GF = galois.GF(1 << M, irreducible_poly=POLY)
MASK = (1 << M) - 1
BUILD = Build(M, 16, (1 << M) - 1, 1, POLY, FCR)


def pack(values):
    return sum(int(v) << (i * M) for i, v in enumerate(values))


def unpack(word, count):
    return [(word >> (i * M)) & MASK for i in range(count)]


def evaluator(lam, forney, t):
    """Lambda(x) T(x) mod x^2t, PAR coefficients."""
    product = galois.Poly(GF(lam[::-1]), field=GF) * galois.Poly(GF(forney[::-1]), field=GF)
    coeffs = [int(c) for c in product.coeffs[::-1]]
    return [coeffs[k] if k < min(2 * t, len(coeffs)) else 0 for k in range(PAR)]


def value_at(poly, x):
    result = GF(0)
    for coef in reversed(poly):
        result = result * x + GF(int(coef))
    return result


def derivative(poly):
    return [c if i % 2 else 0 for i, c in enumerate(poly)][1:] or [0]


class Case:
    def __init__(self, rng, lam, forney, t, label, length=None, decode=None):
        self.lam = list(lam) + [0] * (T_MAX + 1 - len(lam))
        self.forney = list(forney)
        self.t = t
        self.label = label
        self.length = rng.randrange(1 << T_W) if length is None else min(length, (1 << T_W) - 1)
        self.ctx = rng.randrange(1 << CTX_W)
        self.decode = decode
        self.omega = evaluator(self.lam, self.forney, t)


def random_case(rng, t, degree, label):
    lam = [rng.randrange(1 << M) for _ in range(degree + 1)]
    lam[degree] = rng.randrange(1, 1 << M)
    forney = [rng.randrange(1 << M) for _ in range(PAR)]
    return Case(rng, lam, forney, t, f"t={t} {label} deg={degree}")


def decode_case(rng, t, rho, errors, n=None):
    """Lambda and T of a received word with rho erasures and some errors, through the model."""
    n = n or rng.randint(2 * t + 1 + rho, BUILD.period)
    code = RsCode(BUILD, Profile(n, n - 2 * t, t))
    sent = code.encode([rng.randrange(1 << M) for _ in range(code.k)])
    positions = rng.sample(range(n), rho + errors)
    erasures = sorted(positions[:rho])
    received = list(sent)
    for position in erasures:
        received[position] = rng.randrange(1 << M)
    for position in positions[rho:]:
        received[position] ^= rng.randrange(1, 1 << M)
    result = code.decode_errata(received, erasures)
    gamma = code.erasure_locator(erasures)
    forney = code.forney_syndromes(code.syndromes(received), gamma)
    forney = forney + [rng.randrange(1 << M) for _ in range(PAR - len(forney))]
    # the solver returns Lambda scaled by a nonzero constant, and cuts it to T_CAP + 1 terms
    scale = GF(rng.randrange(1, 1 << M))
    lam = [int(GF(c) * scale) for c in result.locator[:T_CAP + 1]]
    label = f"t={t} n={n} erasures={rho} errors={errors} {'ok' if result.ok else result.reason}"
    decode = None
    if result.ok and 2 * errors + rho <= 2 * t:
        decode = dict(code=code, sent=sent, received=received, erasures=erasures, gamma=gamma,
                      errors=result.errors)
    return Case(rng, lam, forney, t, label, length=result.length, decode=decode)


def build_cases(rng):
    cases = []
    for t in range(1, T_CAP + 1):
        for degree in sorted({0, 1, t // 2, t, T_CAP}):
            cases.append(random_case(rng, t, degree, "random"))
        for rho in sorted({0, 1, t, 2 * t - 1, 2 * t}):
            cases.append(decode_case(rng, t, rho, (2 * t - rho) // 2))
        cases.append(decode_case(rng, t, rng.randrange(2 * t + 1), t + 1))
        zero = Case(rng, [0] * (T_CAP + 1), [rng.randrange(1 << M) for _ in range(PAR)], t,
                    f"t={t} zero Lambda")
        full = Case(rng, [MASK] * (T_CAP + 1), [MASK] * PAR, t, f"t={t} all ones")
        cases += [zero, full]
    if T_CAP == 16:
        # erasures and errors at t = 16, most at the bound
        lengths = (min(544, BUILD.period), BUILD.period)
        for rho, errors in ((32, 0), (20, 6), (20, 3), (30, 1), (16, 8), (0, 16), (0, 8)):
            cases.append(decode_case(rng, 16, rho, errors, n=rng.choice(lengths)))
    rng.shuffle(cases)
    return cases


def errata_problems(case, lam, omega):
    """Forney values from the returned Lambda and Omega must restore the sent codeword."""
    decode = case.decode
    code = decode["code"]
    gamma = decode["gamma"]
    corrected = list(decode["received"])
    for position, erased in ([(j, False) for j in decode["errors"]]
                             + [(j, True) for j in decode["erasures"]]):
        x = GF(2) ** (code.n - 1 - position)
        inverse = x ** -1
        if erased:
            slope = value_at(derivative(gamma), inverse) * value_at(lam, inverse)
        else:
            slope = value_at(gamma, inverse) * value_at(derivative(lam), inverse)
        if slope == 0:
            return ["zero slope at an errata position"]
        value = x ** (1 - FCR) * value_at(omega, inverse) / slope
        corrected[position] ^= int(value)
    return [] if corrected == decode["sent"] else ["errata values do not restore the codeword"]


def check(case, omega_word, lam_word, length, ctx):
    problems = []
    omega = unpack(omega_word, PAR)
    lam = unpack(lam_word, T_MAX + 1)
    if omega != case.omega:
        problems.append(f"Omega {omega}, expected {case.omega}")
    if lam != case.lam:
        problems.append(f"Lambda {lam}, expected {case.lam}")
    if length != case.length:
        problems.append(f"len {length}, expected {case.length}")
    if ctx != case.ctx:
        problems.append("ctx")
    if case.decode is not None and not problems:
        problems += errata_problems(case, lam, omega)
    return problems


def drive(dut, case):
    dut.in_valid.value = 1
    dut.in_lambda.value = pack(case.lam)
    dut.in_len.value = case.length
    dut.in_forney.value = pack(case.forney)
    dut.in_t.value = case.t
    dut.in_ctx.value = case.ctx


def drive_idle(dut):
    dut.in_valid.value = 0
    dut.in_lambda.value = random.getrandbits((T_MAX + 1) * M)
    dut.in_len.value = random.getrandbits(T_W)
    dut.in_forney.value = random.getrandbits(PAR * M)
    dut.in_t.value = random.getrandbits(T_W)
    dut.in_ctx.value = random.getrandbits(CTX_W)


async def run_cases(dut, cases, gaps, resets=()):
    """Feed the cases at the given spacing, with rst_n low in the given cycle ranges."""
    await assert_before_clock(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    drive_idle(dut)
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    schedule = {}
    cycle = 2
    for case, gap in zip(cases, gaps):
        schedule[cycle] = case
        cycle += gap
    last = cycle + LATENCY + 4
    in_reset = set()
    for first, length in resets:
        in_reset |= set(range(first, first + length))

    sent = []
    latencies = set()
    failures = []
    checked = 0
    restored = 0
    lost = 0
    for cycle in range(last):
        await FallingEdge(dut.clk)
        if cycle in in_reset:
            if int(dut.out_valid_q.value):
                failures.append(f"cycle {cycle}: result during reset")
            lost += len(sent)
            sent.clear()
        elif int(dut.out_valid_q.value):
            if not sent:
                failures.append(f"cycle {cycle}: result without input")
            else:
                start, case = sent.pop(0)
                latencies.add(cycle - start)
                problems = check(case, int(dut.out_omega_q.value), int(dut.out_lambda_q.value),
                                 int(dut.out_len_q.value), int(dut.out_ctx_q.value))
                checked += 1
                restored += case.decode is not None and not problems
                if problems:
                    failures.append(f"{case.label}: " + "; ".join(problems))

        dut.rst_n.value = int(cycle + 1 not in in_reset)
        case = schedule.get(cycle)
        if case is None:
            drive_idle(dut)
        else:
            drive(dut, case)
            # an input taken while rst_n is low is dropped
            if cycle + 1 in in_reset:
                lost += 1
            else:
                sent.append((cycle, case))

    for line in failures[:8]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} failing results"
    assert not sent, f"{len(sent)} results missing"
    assert latencies == {LATENCY}, f"latency {sorted(latencies)}, expected {LATENCY}"
    dut._log.info(f"{checked} results checked ({restored} decodes restored from them), {lost} "
                  f"dropped by reset, latency {LATENCY}")
    return checked


@cocotb.test()
async def back_to_back(dut):
    """Random and decoded Lambda and T for every t, one codeword every FOLD_CYCLES cycles."""
    rng = random.Random(SEED)
    random.seed(SEED)
    cases = build_cases(rng)
    await run_cases(dut, cases, [FOLD] * len(cases))


@cocotb.test()
async def gaps(dut):
    """The same mix with random gaps between codewords."""
    rng = random.Random(SEED + 1)
    random.seed(SEED + 1)
    cases = build_cases(rng)
    await run_cases(dut, cases, [FOLD + rng.choice([0, 0, 1, 2, 5, 13, 40]) for _ in cases])


@cocotb.test()
async def reset_in_traffic(dut):
    """rst_n pulled low at random points of back-to-back traffic, results after it still right."""
    rng = random.Random(SEED + 2)
    random.seed(SEED + 2)
    cases = build_cases(rng)
    gaps = [FOLD + rng.choice([0, 0, 0, 3]) for _ in cases]
    span = sum(gaps)
    resets = [(rng.randrange(20, span), rng.randint(1, 4)) for _ in range(8)]
    checked = await run_cases(dut, cases, gaps, resets)
    assert checked > len(cases) // 2
