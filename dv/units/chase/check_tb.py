"""Re-syndrome check on its own: changed positions of candidates in, verdicts and corrections out.

Positions come as error roots, erased symbols, flips or a mix, with their errata values.
"""

import json
import os
import random
import sys
from collections import deque
from dataclasses import dataclass, field as dc_field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.reset import assert_before_clock

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from chase_model import Field  # noqa: E402
from crs_structs import CORR, CORR_MAX, unpack  # noqa: E402

CFG = json.loads(os.environ["CRS_CHECK_CFG"])
GF_M = CFG["GF_M"]
W = CFG["BEAT_SYMS"]
N_MAX = CFG["N_MAX"]
FIELD = Field(GF_M, CFG["GF_POLY"], CFG["FCR"])
CTXS = 4
PAR = 32
T_MAX = 16


@dataclass
class Candidate:
    kind: str
    slot: int
    n: int
    t: int
    sop_idx: int
    syn: list
    events: list = dc_field(default_factory=list)
    nocand: bool = False
    ok: bool = False
    corr: list = dc_field(default_factory=list)
    overflow: bool = False


class Source:
    """Received words with known errors, and candidate change lists that do or do not reach a codeword."""

    def __init__(self, rng):
        self.rng = rng
        self.slot = 0

    def _nonzero(self):
        return self.rng.randrange(1, FIELD.order + 1)

    def _scaled(self, recv, n, sop_idx):
        syn = FIELD.syndromes(recv, n, PAR)
        return [FIELD.mul(value, FIELD.pow(-(FIELD.fcr + i) * (n - 1 + sop_idx)))
                for i, value in enumerate(syn)]

    def make(self, kind, t=None):
        rng = self.rng
        t = t if t is not None else rng.randint(1, T_MAX)
        n = rng.randint(max(2 * t + 1, 2 * t + CORR_MAX + 2), N_MAX)
        # positions are counted in the codeword's own symbols
        sop_idx = 0
        message = [rng.randrange(FIELD.order + 1) for _ in range(n - 2 * t)]
        word = FIELD.encode(message, n, t)
        errors = CORR_MAX + 2 if kind == "overflow" else rng.randint(1, CORR_MAX)
        places = rng.sample(range(n), errors)
        recv = list(word)
        for j in places:
            recv[j] ^= self._nonzero()
        changes = {j: recv[j] ^ word[j] for j in places}

        # the candidate's change list
        if kind == "wrong_value":
            j = rng.choice(places)
            changes[j] ^= self._nonzero()
            if changes[j] == 0:
                changes[j] = recv[j] ^ word[j] ^ 1
        elif kind == "missing" and len(places) > 1:
            del changes[rng.choice(places)]
        elif kind in ("extra", "missing"):
            free = [j for j in range(n) if j not in changes]
            changes[rng.choice(free)] = self._nonzero()
        elif kind == "nocand":
            changes = {}

        slot = self.slot
        self.slot = (self.slot + 1) % CTXS
        cand = Candidate(kind=kind, slot=slot, n=n, t=t, sop_idx=sop_idx,
                         syn=self._scaled(recv, n, sop_idx), nocand=kind == "nocand")

        # positions carried as roots, flips or both; a cancelled flip adds no change
        cancel = None
        if kind == "cancel":
            cancel = rng.choice([j for j in range(n) if j not in changes])
        zero_root = rng.choice(sorted(changes)) if kind == "zero_root" else None
        for j in sorted(set(changes) | ({cancel} if cancel is not None else set())):
            net = changes.get(j, 0)
            pos = j + sop_idx
            if j == cancel:
                same = self._nonzero()
                cand.events.append(dict(pos=pos, root=1, flip=1, delta=same, value=same))
            elif j == zero_root:
                cand.events.append(dict(pos=pos, root=1, flip=1, delta=net, value=0))
            else:
                hows = ["root", "flip", "both"]
                if kind in ("erasures", "erased_root", "zero_slope"):
                    hows += ["erased", "erased"]
                how = rng.choice(hows)
                if how == "erased":
                    cand.events.append(dict(pos=pos, erased=1, flip=0, delta=self._nonzero(),
                                            value=net))
                elif how == "root":
                    cand.events.append(dict(pos=pos, root=1, flip=0, delta=self._nonzero(), value=net))
                elif how == "flip":
                    cand.events.append(dict(pos=pos, root=0, flip=1, delta=net, value=self._nonzero()))
                else:
                    value = self._nonzero()
                    while value == net:
                        value = self._nonzero()
                    cand.events.append(dict(pos=pos, root=1, flip=1, delta=net ^ value, value=value))

        # erasures whose value is zero change nothing and are not listed
        if kind in ("erasures", "erased_root", "zero_slope"):
            free = [j for j in range(n) if j not in changes and j != cancel]
            for j in rng.sample(free, rng.randint(1, 4)):
                cand.events.append(dict(pos=j + sop_idx, erased=1, flip=0, delta=self._nonzero(),
                                        value=0))
            cand.events.sort(key=lambda event: event["pos"])
        # the net change of a broken position stays as it was
        broken = False
        errata = [e for e in cand.events if e.get("root") or e.get("erased")]
        if kind == "erased_root" and errata:
            rng.choice(errata).update(root=1, erased=1)
            broken = True
        elif kind == "zero_slope" and errata:
            rng.choice(errata)["zero"] = 1
            broken = True

        # expected verdict from the final word's syndromes
        final = list(recv)
        for j, net in changes.items():
            final[j] ^= net
        codeword = not any(FIELD.syndromes(final, n, 2 * t))
        listed = [(j, net) for j, net in sorted(changes.items()) if net]
        cand.overflow = len(listed) > CORR_MAX
        cand.ok = (codeword and not cand.nocand and zero_root is None and not cand.overflow
                   and not broken)
        cand.corr = listed
        return cand


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.ctx_syn = [[0] * PAR for _ in range(CTXS)]
        self.ctx_t = [0] * CTXS

    async def reset(self):
        dut = self.dut
        await assert_before_clock(dut.rst_n)
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("in_ctx_syn", "in_ctx_t", "in_valid", "in_marker",
                     "in_slot", "in_nocand", "in_pos", "in_root", "in_erased", "in_flip",
                     "in_delta", "in_value", "in_zero", "in_pop"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def load_context(self, cand):
        self.ctx_syn[cand.slot] = cand.syn
        self.ctx_t[cand.slot] = cand.t
        syn = 0
        for slot in reversed(range(CTXS)):
            for i in reversed(range(PAR)):
                syn = (syn << GF_M) | self.ctx_syn[slot][i]
        self.dut.in_ctx_syn.value = syn
        self.dut.in_ctx_t.value = sum(t << (5 * slot) for slot, t in enumerate(self.ctx_t))

    def cycles(self, cand):
        """Input of every cycle of a candidate: events with random gaps, then the marker."""
        steps = []
        for event in cand.events:
            steps += [None] * self.rng.choice([0, 0, 0, 1, 2])
            steps.append(dict(event, valid=1, marker=0))
        steps += [None] * self.rng.choice([0, 1])
        steps.append(dict(valid=0, marker=1, nocand=int(cand.nocand)))
        return steps

    def drive(self, step, slot):
        dut = self.dut
        step = step or dict(valid=0, marker=0)
        dut.in_valid.value = step["valid"]
        dut.in_marker.value = step["marker"]
        dut.in_slot.value = slot
        dut.in_nocand.value = step.get("nocand", 0)
        dut.in_pos.value = step.get("pos", self.rng.randrange(1 << 11))
        dut.in_root.value = step.get("root", self.rng.randrange(2) if not step["valid"] else 0)
        dut.in_erased.value = step.get("erased", self.rng.randrange(2) if not step["valid"] else 0)
        dut.in_zero.value = step.get("zero", self.rng.randrange(2) if not step["valid"] else 0)
        dut.in_flip.value = step.get("flip", self.rng.randrange(2))
        dut.in_delta.value = step.get("delta", self.rng.randrange(1 << GF_M))
        dut.in_value.value = step.get("value", self.rng.randrange(1 << GF_M))

    async def run(self, cands, limit=200_000):
        dut = self.dut
        await self.reset()
        pending = deque(cands)
        steps = deque()
        slot = 0
        sent = popped = 0
        results = []
        pop_wait = None
        cycle = 0
        while len(results) < len(cands):
            assert cycle < limit, f"only {len(results)} of {len(cands)} verdicts after {limit} cycles"
            if not steps and pending and sent - popped < 2:
                cand = pending.popleft()
                self.load_context(cand)
                slot = cand.slot
                steps.extend(self.cycles(cand))
                sent += 1
            self.drive(steps.popleft() if steps else None, slot)
            popping = pop_wait == 0
            dut.in_pop.value = int(popping)
            if popping:
                popped += 1
                pop_wait = None
            elif pop_wait is not None:
                pop_wait -= 1
            await ReadOnly()
            if dut.out_ready.value == 1 and pop_wait is None and not popping:
                words = dut.out_corr.value.to_unsigned()
                ncorr = dut.out_ncorr.value.to_unsigned()
                corr = [unpack(CORR, words >> (20 * k)) for k in range(CORR_MAX)]
                results.append(dict(ok=int(dut.out_ok.value), slot=dut.out_slot.value.to_unsigned(),
                                    ncorr=ncorr, corr=[(c["offset"], c["value"]) for c in corr[:ncorr]]))
                pop_wait = self.rng.choice([0, 0, 1, 3])
            await RisingEdge(dut.clk)
            cycle += 1
        return results

    def check(self, cands, results):
        kinds = {}
        for index, (cand, got) in enumerate(zip(cands, results)):
            name = f"candidate {index} ({cand.kind}, t = {cand.t}, n = {cand.n})"
            assert got["slot"] == cand.slot, f"{name}: slot {got['slot']}, expected {cand.slot}"
            assert got["ok"] == int(cand.ok), f"{name}: verdict {got['ok']}, expected {int(cand.ok)}"
            if not cand.overflow:
                assert got["ncorr"] == len(cand.corr), \
                    f"{name}: {got['ncorr']} corrections, expected {len(cand.corr)}"
                assert got["corr"] == cand.corr, f"{name}: corrections {got['corr']}, expected {cand.corr}"
            kinds.setdefault(cand.kind, [0, 0])[cand.ok] += 1
        self.dut._log.info("verdicts per kind (failed, passed): %s", kinds)


@cocotb.test()
async def codewords_and_others(dut):
    """Candidates that reach a codeword and ones that do not, at every strength."""
    rng = random.Random(CFG["SEED"])
    source = Source(rng)
    kinds = ["codeword", "wrong_value", "missing", "extra", "cancel", "zero_root",
             "nocand", "overflow", "erasures", "erased_root", "zero_slope"]
    cands = []
    for t in (1, 2, 8, 15, 16):
        for kind in kinds[:4]:
            cands.append(source.make(kind, t))
    for t in (1, 8, 16):
        cands.append(source.make("erasures", t))
    for _ in range(30):
        cands.append(source.make(rng.choice(kinds)))
    rng.shuffle(cands)
    for slot, cand in enumerate(cands):
        cand.slot = slot % CTXS
    bench = Bench(dut, rng)
    results = await bench.run(cands)
    bench.check(cands, results)
    assert any(c.ok for c in cands) and any(not c.ok and c.kind != "nocand" for c in cands)
