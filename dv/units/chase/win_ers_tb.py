"""Winner pass on its own: winning patterns of the model in, merged descriptors out."""

import json
import os
import random
import sys
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from common.reset import assert_before_clock  # noqa: E402
from crs_model import Build, Profile, RsCode  # noqa: E402
from crs_model.chase import chase_erasures, soft_word  # noqa: E402
from crs_model.erasure import runs  # noqa: E402
from crs_structs import ERS_CTX, MERGE, PROFILE, pack, unpack, width  # noqa: E402

CFG = json.loads(os.environ["CRS_WIN_ERS_CFG"])
M = CFG["GF_M"]
W = CFG["BEAT_SYMS"]
ETA = CFG["ETA_MAX"]
PAR = CFG["PAR"]
N_MAX = CFG["N_MAX"]
BUILD = Build(M, W, N_MAX, ETA, CFG["GF_POLY"], CFG["FCR"], t_limit=PAR // 2)
CTXS = 4
BASE_W = 11
ERS_RUNS = 4


@dataclass
class Case:
    kind: str
    n: int
    t: int
    ok: bool
    pattern: int
    flags: dict
    ers: dict
    syn: list
    gamma: list
    contrib: list
    pos: list
    delta: list
    prof: dict
    corr: list


def scaled(values, n, first):
    """values[i] times beta^(first + i), beta = alpha^-(n - 1)."""
    return [BUILD.mul(v, BUILD.power(-(n - 1) * (first + i))) for i, v in enumerate(values)]


def padded(values, size):
    return list(values) + [0] * (size - len(values))


def random_runs(rng, n, rho, count):
    """Erased symbols of `count` separate runs, rho in all."""
    while True:
        cuts = sorted(rng.sample(range(1, rho), count - 1)) if count > 1 else []
        lengths = [b - a for a, b in zip([0] + cuts, cuts + [rho])]
        gaps = rng.sample(range(n - rho + 1), count)
        gaps.sort()
        marks = [0] * n
        start = 0
        previous = -1
        good = True
        for gap, length in zip(gaps, lengths):
            start = gap + (start if previous >= 0 else 0)
            start = max(start, previous + 2)
            if start + length > n:
                good = False
                break
            for j in range(start, start + length):
                marks[j] = 1
            previous = start + length - 1
            start = previous + 1
        if good and len(runs(marks)) == count:
            return marks


def make_case(rng, kind):
    """One context whose search is over, with the model's winner and merged descriptor."""
    nprng = np.random.default_rng(rng.randrange(1 << 30))
    while True:
        t = rng.randint(1, PAR // 2)
        n = rng.randint(max(2 * t + 2, min(N_MAX, 4 * W)), N_MAX)
        code = RsCode(BUILD, Profile(n, n - 2 * t, t))
        word = code.encode([rng.randrange(BUILD.order) for _ in range(code.k)])
        eta = rng.randint(1, ETA)

        marks = [0] * n
        if kind in ("used", "dropped"):
            rho = rng.randint(1, 2 * t)
            marks = random_runs(rng, n, rho, rng.randint(1, min(ERS_RUNS, rho)))
        rho = sum(marks)
        used = kind == "used"
        budget = 2 * t - (rho if used else 0)
        extra = rng.randint(1, eta)
        hard = max(0, budget // 2 - rng.choice([0, 0, 1]))
        if kind == "nocand":
            extra, hard = 0, t + rng.randint(1, 3)
        received, levels = soft_word(code, word, nprng, hard=hard, extra=extra,
                                     decoys=rng.randint(0, 2))
        if used:
            for j in range(n):
                if marks[j] and rng.random() < 0.7:
                    received[j] = rng.randrange(BUILD.order)
        result = chase_erasures(code, received, levels, eta, marks, used)
        if kind == "nocand" and result.ok:
            continue
        if kind != "nocand" and not result.ok:
            continue
        break

    gamma = code.erasure_locator(result.erasures)
    forney = code.forney_syndromes(code.syndromes(received), gamma)
    contrib = []
    for j, second in zip(result.lrs, result.second):
        step = code.forney_syndromes(code.flip_syndromes(j, received[j] ^ second), gamma)
        contrib.append(padded(scaled(step, n, BUILD.fcr), PAR))
    spans = runs(marks) if used else []
    flags = dict(used=int(used), drop=int(rho > 0 and not used))
    ers = dict(rho=rho if used else 0, runs=[dict(start=s, len=l) for s, l in spans])
    prof = dict(n=n, k=n - 2 * t, t=t, eta=eta, soft_en=1, ers_max=min(2 * t, 63))
    corr = []
    if result.ok:
        corr = [(j, received[j] ^ result.word[j]) for j in result.positions]
    return Case(kind=kind, n=n, t=t, ok=result.ok, pattern=result.pattern, flags=flags, ers=ers,
                syn=padded(scaled(forney, n, BUILD.fcr), PAR),
                gamma=padded(scaled(gamma, n, 0), PAR + 1),
                contrib=contrib + [[0] * PAR] * (ETA - len(contrib)),
                pos=padded(result.lrs, ETA),
                delta=padded([received[j] ^ s for j, s in zip(result.lrs, result.second)], ETA),
                prof=prof, corr=corr)


def syms(values, bits=M):
    word = 0
    for value in reversed(values):
        word = (word << bits) | (value & ((1 << bits) - 1))
    return word


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.slots = [None] * CTXS
        self.entries = [0] * CTXS

    async def reset(self):
        dut = self.dut
        await assert_before_clock(dut.rst_n)
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("in_lane_cnt", "in_ok", "in_pattern", "in_syn", "in_contrib", "in_t",
                     "in_last_lane", "in_rows", "in_pos", "in_delta", "in_gamma", "in_ers",
                     "in_ctx_syn", "in_ctx_gamma", "in_ctx_ers", "in_ctx_t", "in_ctx_prof",
                     "in_ctx_entry", "in_merge_ack", "in_merge_drop"):
            getattr(self.dut, name).value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def load_contexts(self):
        dut = self.dut
        live = [case or Case("", 0, 0, False, 0, {}, {}, [0] * PAR, [0] * (PAR + 1), [], [], [],
                             {}, []) for case in self.slots]
        dut.in_ctx_syn.value = syms([s for case in live for s in case.syn])
        dut.in_ctx_gamma.value = syms([s for case in live for s in case.gamma])
        words = [pack(ERS_CTX, dict(flags=case.flags, ers=case.ers)) for case in live]
        dut.in_ctx_ers.value = syms(words, width(ERS_CTX))
        dut.in_ctx_t.value = syms([case.t for case in live], 5)
        dut.in_ctx_prof.value = syms([pack(PROFILE, case.prof) for case in live], width(PROFILE))
        dut.in_ctx_entry.value = syms(self.entries, 8)

    def drive_front(self, slot):
        dut = self.dut
        case = self.slots[slot]
        if case is None:
            return
        dut.in_ok.value = int(case.ok)
        dut.in_pattern.value = case.pattern
        dut.in_syn.value = syms(case.syn)
        dut.in_contrib.value = syms([s for row in case.contrib for s in row])
        dut.in_t.value = case.t
        dut.in_last_lane.value = (case.n - 1) % W
        dut.in_rows.value = -(-case.n // W)
        dut.in_pos.value = syms(case.pos, BASE_W)
        dut.in_delta.value = syms(case.delta)
        dut.in_gamma.value = syms(case.gamma)
        dut.in_ers.value = pack(ERS_CTX, dict(flags=case.flags, ers=case.ers))

    async def run(self, cases, limit=400_000):
        dut = self.dut
        await self.reset()
        pending = deque(cases)
        allocated = done = 0
        lane_cnt = 0
        merges = []
        ack_wait = None
        cycle = 0
        while len(merges) < len(cases):
            await FallingEdge(dut.clk)
            assert cycle < limit, f"only {len(merges)} of {len(cases)} merges after {limit} cycles"
            cycle += 1
            # a slot answered in this cycle is free from the next one
            answer = ack_wait == 0
            dut.in_merge_ack.value = int(answer)
            if answer:
                ack_wait = None
            elif ack_wait is not None:
                ack_wait -= 1
            if dut.out_merge_valid_q.value == 1:
                merges.append(unpack(MERGE, dut.out_merge_q.value.to_unsigned()))
                ack_wait = self.rng.choice([0, 0, 1, 4])
            if pending and allocated - done < CTXS and self.rng.random() < 0.3:
                slot = allocated % CTXS
                self.slots[slot] = pending.popleft()
                self.entries[slot] = allocated % 256
                allocated += 1
                lane_cnt = (lane_cnt + 1) % (2 * CTXS)
                self.load_contexts()
                dut.in_lane_cnt.value = lane_cnt
            self.drive_front(dut.out_front_slot.value.to_unsigned())
            done += int(answer)
        return merges

    def check(self, cases, merges):
        kinds = {}
        for index, (case, got) in enumerate(zip(cases, merges)):
            name = f"case {index} ({case.kind}, t = {case.t}, n = {case.n})"
            desc = got["desc"]
            assert got["entry"] == index % 256, f"{name}: entry {got['entry']}"
            assert desc["prof"] == unpack(PROFILE, pack(PROFILE, case.prof)), f"{name}: profile"
            assert desc["ers"] == case.flags, f"{name}: flags {desc['ers']}, expected {case.flags}"
            assert desc["lowconf"] == 0
            assert (desc["fail"], desc["rescued"]) == (int(not case.ok), int(case.ok)), \
                f"{name}: fail {desc['fail']} rescued {desc['rescued']}, expected ok {case.ok}"
            corr = [(c["offset"], c["value"]) for c in desc["corr"][:desc["ncorr"]]]
            assert desc["ncorr"] == len(case.corr), \
                f"{name}: {desc['ncorr']} corrections, expected {len(case.corr)}"
            assert corr == case.corr, f"{name}: corrections {corr}, expected {case.corr}"
            assert all(c == dict(offset=0, value=0) for c in desc["corr"][desc["ncorr"]:]), \
                f"{name}: corrections past ncorr"
            kinds[case.kind] = kinds.get(case.kind, 0) + 1
        self.dut._log.info("cases per kind: %s", kinds)


async def run_kinds(dut, kinds, count):
    rng = random.Random(CFG["SEED"] + sum(map(ord, "".join(kinds))))
    cases = [make_case(rng, rng.choice(kinds)) for _ in range(count)]
    bench = Bench(dut, rng)
    merges = await bench.run(cases)
    bench.check(cases, merges)


@cocotb.test()
async def errors_only(dut):
    """Words without marks and words whose erasures were dropped, rescued or not."""
    await run_kinds(dut, ["plain", "dropped", "nocand"], CFG["COUNT"])


@cocotb.test()
async def with_erasures(dut):
    """Words that use their erasures: errata values at roots, flips and erased symbols."""
    await run_kinds(dut, ["used", "used", "used", "nocand"], CFG["COUNT"])
