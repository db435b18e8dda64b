import json
import os
import random

import cocotb
import galois
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.reset import assert_before_clock
from units.crs_structs import pack, unpack

CFG = json.loads(os.environ["CRS_ERS_CFG"])
M = CFG["GF_M"]
PAR = CFG["PAR"]
FCR = CFG["FCR"]
ITER = CFG["ITER_PER_STAGE"]
CTX_W = CFG["CTX_W"]
SEED = CFG["SEED"]

N_W = 10
T_W = 5
ERS_RUNS = 4
ERS_CNT_W = 6
# most cycles from a codeword's input to its result
LATENCY_BUDGET = 36
N_FULL = (1 << M) - 1
GF = galois.GF(1 << M, irreducible_poly=CFG["GF_POLY"])
ALPHA = GF(2)
MASK = (1 << M) - 1
T_TOP = PAR // 2

RUN = [("start", N_W), ("len", ERS_CNT_W)]
ERS = [("rho", ERS_CNT_W), ("runs", (RUN, ERS_RUNS))]
ERS_IN = [("n", N_W), ("t", T_W), ("used", 1), ("ers", ERS)]


def syndromes(rng, n, t):
    """S_i = r(alpha^(FCR+i)) of a random word of n symbols for i below 2t, random above."""
    word = galois.Poly(GF([rng.randrange(1 << M) for _ in range(n)]), field=GF)
    points = ALPHA ** (FCR + np.arange(2 * t))
    syn = [int(v) for v in word(points)]
    return syn + [rng.randrange(1 << M) for _ in range(PAR - 2 * t)]


def place_runs(rng, n, rho, count, at_start=False, at_end=False):
    """Disjoint runs of rho symbols in [0, n), at least one symbol apart, in codeword order."""
    if not rho:
        return []
    count = max(1, min(count, rho, n - rho + 1))
    lengths = [1] * count
    for _ in range(rho - count):
        lengths[rng.randrange(count)] += 1
    # gaps[0] before the first run, gaps[count] after the last, the others on top of one symbol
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
    def __init__(self, rng, t, n, runs, used, label, shuffle=False):
        self.t = t
        self.n = n
        self.used = used
        self.label = label
        self.rho = sum(length for _, length in runs)
        self.runs = list(runs)
        # empty runs in any slot, with any start
        if shuffle:
            slots = self.runs + [(rng.randrange(1 << N_W), 0)] * (ERS_RUNS - len(self.runs))
            rng.shuffle(slots)
            self.runs = slots
        self.syn = syndromes(rng, n, t)
        self.ctx = rng.randrange(1 << CTX_W)
        self.expect()

    def expect(self):
        offsets = [start + k for start, length in self.runs for k in range(length)]
        gamma = galois.Poly.One(field=GF)
        if self.used:
            for offset in offsets:
                gamma = gamma * galois.Poly([ALPHA ** (self.n - 1 - offset), 1], field=GF)
        syn = galois.Poly(GF(self.syn[:2 * self.t][::-1]), field=GF)
        forney = (gamma * syn) % galois.Poly.Degrees([2 * self.t], field=GF)
        low = [int(c) for c in forney.coeffs[::-1]]
        self.forney = (low + [0] * PAR)[:PAR]
        low = [int(c) for c in gamma.coeffs[::-1]]
        self.gamma = (low + [0] * (PAR + 1))[:PAR + 1]
        if self.used:
            self.ers_out = {"rho": self.rho, "runs": [
                {"start": start, "len": length} for start, length in self.runs]}
        else:
            self.ers_out = {"rho": 0, "runs": []}

    def ers_word(self):
        runs = [{"start": start, "len": length} for start, length in self.runs]
        return pack(ERS_IN, {"n": self.n, "t": self.t, "used": int(self.used),
                             "ers": {"rho": self.rho & ((1 << ERS_CNT_W) - 1), "runs": runs}})

    def syn_word(self):
        return sum(s << (i * M) for i, s in enumerate(self.syn))


def random_case(rng, t, label="random"):
    n = rng.randint(2 * t + 1, N_FULL)
    rho = rng.randint(0, 2 * t)
    runs = place_runs(rng, n, rho, rng.randint(1, ERS_RUNS))
    return Case(rng, t, n, runs, True, f"t={t} n={n} rho={rho} {label}", shuffle=rng.random() < 0.3)


def build_cases(rng):
    cases = []
    for t in range(1, T_TOP + 1):
        for _ in range(6):
            cases.append(random_case(rng, t))
        # rho = 2t in one to four runs
        for count in range(1, ERS_RUNS + 1):
            n = rng.choice([2 * t + 1, N_FULL, rng.randint(2 * t + 1, N_FULL)])
            runs = place_runs(rng, n, 2 * t, count)
            cases.append(Case(rng, t, n, runs, True, f"t={t} n={n} rho=2t runs={count}"))
        # runs at the codeword's first and last symbols
        n = rng.randint(2 * t + 1, N_FULL)
        rho = rng.randint(1, 2 * t)
        for first, last in ((True, False), (False, True), (True, True)):
            runs = place_runs(rng, n, rho, rng.randint(2, ERS_RUNS), first, last)
            cases.append(Case(rng, t, n, runs, True,
                              f"t={t} n={n} rho={rho} first={first} last={last}"))
        # no erasures, and erasures dropped with their runs still given
        n = rng.randint(2 * t + 1, N_FULL)
        cases.append(Case(rng, t, n, [], True, f"t={t} n={n} rho=0"))
        rho = rng.randint(1, max(1, min(n - 4, 60)))
        runs = place_runs(rng, n, rho, ERS_RUNS)
        cases.append(Case(rng, t, n, runs, False, f"t={t} n={n} rho={rho} dropped"))
    # codewords of the longest length
    n = N_FULL
    cases.append(Case(rng, T_TOP, n, [(0, 2 * T_TOP)], True, "one run at 0, rho=2t"))
    cases.append(Case(rng, T_TOP, n, [(n - 2 * T_TOP, 2 * T_TOP)], True, "one run to n-1, rho=2t"))
    length = T_TOP // 2
    cases.append(Case(rng, T_TOP, n, [(0, length), (n - length, length), (n // 3, length),
                                      (2 * n // 3, length)], True, "four runs out of order, rho=2t"))
    cases.append(Case(rng, 1, 3, [(0, 1), (2, 1)], True, "n=3, rho=2"))
    rng.shuffle(cases)
    return cases


def check(case, forney_word, gamma_word, ers_word, ctx):
    problems = []
    forney = [(forney_word >> (i * M)) & MASK for i in range(PAR)]
    gamma = [(gamma_word >> (i * M)) & MASK for i in range(PAR + 1)]
    if forney != case.forney:
        problems.append(f"T {forney}, expected {case.forney}")
    if gamma != case.gamma:
        problems.append(f"Gamma {gamma}, expected {case.gamma}")
    if unpack(ERS, ers_word) != unpack(ERS, pack(ERS, case.ers_out)):
        problems.append(f"erasures {unpack(ERS, ers_word)}, expected {case.ers_out}")
    if ctx != case.ctx:
        problems.append("ctx")
    return problems


def drive_idle(dut):
    """Random values on every data input while in_valid is low."""
    dut.in_valid.value = 0
    dut.in_syn.value = random.getrandbits(PAR * M)
    dut.in_ers.value = random.getrandbits(len(dut.in_ers))
    dut.in_ctx.value = random.getrandbits(CTX_W)


async def start(dut):
    await assert_before_clock(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    drive_idle(dut)
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_cases(dut, cases, gaps, resets=()):
    """Feed the cases at the given spacing, with reset held over the given cycle ranges, and check
    every result, the results lost to a reset and a fixed latency."""
    await start(dut)
    schedule = {}
    cycle = 2
    for case, gap in zip(cases, gaps):
        schedule[cycle] = case
        cycle += gap
    last = cycle + LATENCY_BUDGET + 8
    in_reset = set()
    for first, length in resets:
        in_reset.update(range(first, first + length))

    sent = []
    latencies = set()
    failures = []
    received = 0
    lost = 0
    for cycle in range(last):
        await FallingEdge(dut.clk)
        if cycle in in_reset:
            lost += len(sent)
            sent.clear()
            dut.rst_n.value = 0
        else:
            dut.rst_n.value = 1
            if int(dut.out_valid_q.value):
                if not sent:
                    failures.append(f"cycle {cycle}: result without input")
                else:
                    begin, case = sent.pop(0)
                    latencies.add(cycle - begin)
                    problems = check(case, int(dut.out_forney_q.value), int(dut.out_gamma_q.value),
                                     int(dut.out_ers_q.value), int(dut.out_ctx_q.value))
                    received += 1
                    if problems:
                        failures.append(f"{case.label}: " + "; ".join(problems))
        case = schedule.get(cycle)
        if case is not None and cycle not in in_reset:
            dut.in_valid.value = 1
            dut.in_syn.value = case.syn_word()
            dut.in_ers.value = case.ers_word()
            dut.in_ctx.value = case.ctx
            sent.append((cycle, case))
        else:
            drive_idle(dut)
    for line in failures[:8]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} failing results"
    assert not sent, f"{len(sent)} results missing"
    assert len(latencies) == 1, f"latency varies: {sorted(latencies)}"
    latency = latencies.pop()
    dut._log.info(f"{received} results checked, {lost} lost to resets, latency {latency} cycles")
    assert latency <= LATENCY_BUDGET
    return received


@cocotb.test()
async def full_rate(dut):
    """Every t with random and full erasure counts, one codeword every ITER_PER_STAGE cycles."""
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
    await run_cases(dut, cases, [ITER + rng.choice([0, 0, 1, 2, 5, 13, 40]) for _ in cases])


@cocotb.test()
async def resets_in_traffic(dut):
    """Full-rate traffic with reset asserted at random points, codewords in flight lost."""
    rng = random.Random(SEED + 2)
    random.seed(SEED + 2)
    cases = [random_case(rng, rng.randint(1, T_TOP)) for _ in range(120)]
    span = 2 + ITER * len(cases)
    resets = sorted((rng.randrange(20, span), rng.randint(1, 4)) for _ in range(6))
    received = await run_cases(dut, cases, [ITER] * len(cases), resets)
    assert received > len(cases) // 2
