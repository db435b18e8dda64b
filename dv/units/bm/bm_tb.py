import json
import os
import random

import cocotb
import galois
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.reset import assert_before_clock

CFG = json.loads(os.environ["CRS_BM_CFG"])
M = CFG["GF_M"]
PAR = CFG["PAR"]
FCR = CFG["FCR"]
ITER = CFG["ITER_PER_STAGE"]
CTX_W = CFG["CTX_W"]
SEED = CFG["SEED"]

T_MAX = 16
T_W = 5
BM_LATENCY_MAX = 44
N_FULL = (1 << M) - 1
GF = galois.GF(1 << M, irreducible_poly=CFG["GF_POLY"])
ALPHA = GF(2)
MASK = (1 << M) - 1


def berlekamp_massey(syn):
    """Massey's algorithm with field inverses: connection polynomial (C_0 = 1) and length."""
    conn = [GF(1)]
    prev = [GF(1)]
    length = 0
    shift = 1
    scale = GF(1)
    for r in range(len(syn)):
        disc = syn[r]
        for i in range(1, min(length, len(conn) - 1) + 1):
            disc = disc + conn[i] * syn[r - i]
        if disc == 0:
            shift += 1
            continue
        factor = disc / scale
        update = list(conn) + [GF(0)] * max(0, len(prev) + shift - len(conn))
        for i, coef in enumerate(prev):
            update[i + shift] = update[i + shift] - factor * coef
        if 2 * length <= r:
            prev, conn = conn, update
            length = r + 1 - length
            scale = disc
            shift = 1
        else:
            conn = update
            shift += 1
    while len(conn) > 1 and conn[-1] == 0:
        conn.pop()
    return conn, length


def error_syndromes(rng, errors):
    """S_i for i < PAR of a random pattern of `errors` symbol errors in a random shortened code."""
    n = rng.randint(2 * T_MAX + 1, N_FULL)
    syn = GF.Zeros(PAR)
    powers = np.arange(FCR, FCR + PAR)
    for position in rng.sample(range(n), errors):
        value = GF(rng.randrange(1, 1 << M))
        syn = syn + value * (ALPHA ** (n - 1 - position)) ** powers
    return list(syn)


def erasure_syndromes(rng, errors, erasures, value_fn=None):
    """Forney syndromes T = Gamma * S mod x^PAR of errors and erasures, with the error offsets."""
    n = rng.randint(2 * T_MAX + 1, N_FULL)
    offsets = rng.sample(range(n), errors + erasures)
    error_at, erased_at = offsets[:errors], offsets[errors:]
    powers = np.arange(FCR, FCR + PAR)
    gamma = galois.Poly([1], field=GF)
    for offset in erased_at:
        gamma = gamma * galois.Poly([ALPHA ** (n - 1 - offset), 1], field=GF)

    def forney(offset, value):
        syn = value * (ALPHA ** (n - 1 - offset)) ** powers
        product = gamma * galois.Poly(syn[::-1], field=GF)
        coeffs = list(product.coeffs[::-1]) + [GF(0)] * PAR
        return GF(coeffs[:PAR])

    values = value_fn(forney, error_at) if value_fn else [
        GF(rng.randrange(1, 1 << M)) for _ in error_at]
    total = GF.Zeros(PAR)
    for offset, value in zip(error_at, values):
        total = total + forney(offset, value)
    # erasure values drop out of T whatever they are
    for offset in erased_at:
        total = total + forney(offset, GF(rng.randrange(1 << M)))
    return list(total)


def expected(syn, t, rho=0):
    conn, length = berlekamp_massey(syn[rho:2 * t])
    lam = [int(c) for c in conn]
    product = (galois.Poly(conn[::-1], field=GF) * galois.Poly(syn[:2 * t][::-1], field=GF))
    coeffs = [int(c) for c in product.coeffs[::-1]]
    omega = [coeffs[i] if i < min(2 * t, len(coeffs)) else 0 for i in range(T_MAX)]
    return lam, length, omega


class Case:
    def __init__(self, rng, syn, t, label, rho=0):
        self.syn = syn
        self.t = t
        self.rho = rho
        self.label = label
        self.ctx = rng.randrange(1 << CTX_W)
        self.lam, self.length, self.omega = expected(syn, t, rho)

    def word(self):
        return sum(int(s) << (i * M) for i, s in enumerate(self.syn))


def build_cases(rng):
    cases = []
    for t in (1, 2, 8, 15, 16):
        for errors in range(t + 3):
            for _ in range(2):
                cases.append(Case(rng, error_syndromes(rng, errors), t, f"t={t} errors={errors}"))
        cases.append(Case(rng, [GF(rng.randrange(1 << M)) for _ in range(PAR)], t, f"t={t} random"))
        top = [GF(0)] * PAR
        top[2 * t - 1] = GF(rng.randrange(1, 1 << M))
        cases.append(Case(rng, top, t, f"t={t} length 2t"))
        cases.append(Case(rng, [GF(0)] * PAR, t, f"t={t} zero"))
    for t in (2, 8, 16):
        for rho in sorted({1, 2, t, 2 * t - 3, 2 * t - 1, 2 * t}):
            if rho < 1 or rho > 2 * t:
                continue
            for errors in sorted({0, (2 * t - rho) // 2, (2 * t - rho) // 2 + 1}):
                syn = erasure_syndromes(rng, errors, rho)
                case = Case(rng, syn, t, f"t={t} rho={rho} errors={errors}", rho)
                # within the bound the model's L is the error count
                assert 2 * errors + rho > 2 * t or case.length == errors, case.label
                cases.append(case)
    for t in (2, 16):
        cases.append(Case(rng, [GF(rng.randrange(1 << M)) for _ in range(PAR)], t,
                          f"t={t} rho=1 random", 1))
        # two errors at rho = 2t - 2 with the last Forney syndrome zero, so that the solver ends
        # with L = 1 over a constant Lambda
        for _ in range(2):
            syn = erasure_syndromes(rng, 2, 2 * t - 2, last_zero(rng, t))
            cases.append(Case(rng, syn, t, f"t={t} rho=2t-2 last T zero", 2 * t - 2))
    for _ in range(3):
        lone = [GF(0)] * PAR
        lone[0] = GF(rng.randrange(1, 1 << M))
        for i in range(2, PAR):
            lone[i] = GF(rng.randrange(1 << M))
        cases.append(Case(rng, lone, 1, "t=1 a,0"))
    rng.shuffle(cases)
    return cases


def last_zero(rng, t):
    """Error values of two errors that make T_(2t-1) zero."""
    def values(forney, error_at):
        first = GF(rng.randrange(1, 1 << M))
        lead = [forney(offset, GF(1))[2 * t - 1] for offset in error_at]
        if lead[1] == 0:
            return [first, GF(rng.randrange(1, 1 << M))]
        return [first, first * lead[0] / lead[1]]
    return values


def normalize(values, scale):
    inverse = GF(scale) ** -1
    return [int(GF(v) * inverse) for v in values]


def unpack(word, count):
    return [(word >> (i * M)) & MASK for i in range(count)]


def check(case, lam_word, omega_word, length, ctx):
    """Return a list of problems with one result."""
    problems = []
    lam = unpack(lam_word, T_MAX + 1)
    omega = unpack(omega_word, T_MAX)
    if length != min(case.length, (1 << T_W) - 1):
        problems.append(f"len {length}, expected {case.length}")
    if ctx != case.ctx:
        problems.append("ctx")
    if lam[0] == 0:
        return problems + ["Lambda_0 is zero"]
    lam_norm = normalize(lam, lam[0])
    omega_norm = normalize(omega, lam[0])
    if "last T zero" in case.label and case.syn[2 * case.t - 1] == 0:
        degree = max([i for i, v in enumerate(lam) if v] or [0])
        if length == degree:
            problems.append(f"L {length} equals deg Lambda")
    if len(case.lam) <= T_MAX + 1:
        want = case.lam + [0] * (T_MAX + 1 - len(case.lam))
        if lam_norm != want:
            problems.append(f"Lambda {lam_norm}, expected {want}")
        if omega_norm != case.omega:
            problems.append(f"Omega {omega_norm}, expected {case.omega}")
    # Omega must match the returned Lambda in every case
    product = galois.Poly(GF(lam[::-1]), field=GF) * galois.Poly(case.syn[:2 * case.t][::-1], field=GF)
    coeffs = [int(c) for c in product.coeffs[::-1]]
    own = [coeffs[i] if i < min(2 * case.t, len(coeffs)) else 0 for i in range(T_MAX)]
    if omega != own:
        problems.append("Omega differs from S * Lambda of the returned Lambda")
    return problems


async def run_cases(dut, cases, gaps):
    """Feed the cases with the given input spacing, check every result and a fixed latency."""
    await assert_before_clock(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_syn.value = 0
    dut.in_t.value = 0
    dut.in_rho.value = 0
    dut.in_ctx.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    schedule = {}
    cycle = 2
    for case, gap in zip(cases, gaps):
        schedule[cycle] = case
        cycle += gap
    last = cycle + BM_LATENCY_MAX + 4

    sent = []
    latencies = set()
    failures = []
    received = 0
    for cycle in range(last):
        await FallingEdge(dut.clk)
        if int(dut.out_valid_q.value):
            if not sent:
                failures.append(f"cycle {cycle}: result without input")
            else:
                start, case = sent.pop(0)
                latencies.add(cycle - start)
                problems = check(case, int(dut.out_lambda_q.value), int(dut.out_omega_q.value),
                                 int(dut.out_len_q.value), int(dut.out_ctx_q.value))
                received += 1
                if problems:
                    failures.append(f"{case.label}: " + "; ".join(problems))
        case = schedule.get(cycle)
        dut.in_valid.value = int(case is not None)
        if case is not None:
            dut.in_syn.value = case.word()
            dut.in_t.value = case.t
            dut.in_rho.value = case.rho
            dut.in_ctx.value = case.ctx
            sent.append((cycle, case))
        else:
            dut.in_syn.value = random.getrandbits(PAR * M)
            dut.in_t.value = random.randrange(1 << T_W)
            dut.in_rho.value = random.randrange(64)
    for line in failures[:8]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} failing results"
    assert not sent, f"{len(sent)} results missing"
    assert len(latencies) == 1, f"latency varies: {sorted(latencies)}"
    latency = latencies.pop()
    dut._log.info(f"{received} results checked, latency {latency} cycles")
    assert latency <= BM_LATENCY_MAX


@cocotb.test()
async def full_rate(dut):
    """Error patterns of 0 to t+2 errors, one codeword every ITER_PER_STAGE cycles."""
    rng = random.Random(SEED)
    random.seed(SEED)
    cases = build_cases(rng)
    await run_cases(dut, cases, [ITER] * len(cases))


@cocotb.test()
async def random_spacing(dut):
    """The same mix with random gaps at or above ITER_PER_STAGE."""
    rng = random.Random(SEED + 1)
    random.seed(SEED + 1)
    cases = build_cases(rng)
    await run_cases(dut, cases, [ITER + rng.choice([0, 0, 1, 2, 7, 30]) for _ in cases])
