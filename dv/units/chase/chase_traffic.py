"""Payload codewords with soft information, their rows, and what the Chase engine must merge."""

from dataclasses import dataclass, field as dc_field

from chase_model import chase, chase_marked, least_reliable
from crs_model.erasure import erasure_plan

# Forney syndromes leave the erasure unit about 40 cycles after the block's end
SYN_DELAY = 42
LRS_DELAY = 6
# solver input spacing, one syndrome set every CW_MIN_CYCLES
SYN_GAP = 11
HARD_DELAY = (100, 122)
# hard results of interleaved blocks, at most about 220 cycles after the block's end
HARD_DELAY_BLOCK = (150, 217)
HARD_LIMIT = 220
# last cycle in which a merge may leave the engine, counted from the start row, for I = 1;
# the output stage fetches a block's I entries one a cycle and locks codeword 0 first
LOCK_AFTER_START = 1010


@dataclass
class Codeword:
    n: int
    t: int
    eta: int
    soft_en: int
    tag: int
    recv: list
    second: list
    conf: list
    note: str = ""
    ilv: int = 0
    slot: int = 0
    start: int = 0
    end: int = 0
    entry: int = 0
    syn_at: int = 0
    lrs_at: int = 0
    hard_at: int = 0
    fail: bool = False
    eligible: bool = False
    dropped: bool = False
    result: object = None
    lrs: list = dc_field(default_factory=list)
    clean: list = dc_field(default_factory=list)
    syn: list = dc_field(default_factory=list)
    gamma: list = dc_field(default_factory=lambda: [1])
    marks: list = None
    ers_max: int = 0
    plan: object = None

    def profile(self):
        return dict(ers_max=self.ers_max, ilv=self.ilv, tag=self.tag, hbank=0,
                    soft_en=self.soft_en, eta=self.eta, t=self.t, k=self.n - 2 * self.t, n=self.n)

    def flags(self):
        return dict(drop=int(self.plan.dropped), used=int(self.plan.used))

    def ers(self):
        """Erasures as the erasure unit hands them on, zero unless used."""
        if not self.plan.used:
            return dict(rho=0, runs=[])
        return dict(rho=self.plan.rho,
                    runs=[dict(start=start, len=length) for start, length in self.plan.runs])


class Builder:
    """Builds codewords of the kinds the tests need."""

    def __init__(self, field, rng, eta_max):
        self.f = field
        self.rng = rng
        self.eta_max = eta_max
        self.max_value = field.order

    def _value(self):
        return self.rng.randrange(1, self.max_value + 1)

    def _base(self, n, t, eta, soft_en=1, note=""):
        message = [self.rng.randrange(self.max_value + 1) for _ in range(n - 2 * t)]
        true = self.f.encode(message, n, t)
        conf = [self.rng.choice([2, 3]) for _ in range(n)]
        second = [v ^ (1 << self.rng.randrange(self.f.m)) for v in true]
        cw = Codeword(n=n, t=t, eta=eta, soft_en=soft_en, tag=self.rng.randrange(256),
                      recv=list(true), second=second, conf=conf, note=note)
        return cw, true

    def _err(self, cw, true, offset, second_true=False):
        cw.recv[offset] = true[offset] ^ self._value()
        cw.second[offset] = true[offset] if second_true else cw.recv[offset] ^ self._value()

    def _free(self, used, n, count):
        picks = []
        while len(picks) < count:
            offset = self.rng.randrange(n)
            if offset not in used:
                used.add(offset)
                picks.append(offset)
        return picks

    def good(self, n, t, eta=0, soft_en=0):
        cw, true = self._base(n, t, eta, soft_en, "good")
        used = set()
        for offset in self._free(used, n, self.rng.randint(0, t)):
            self._err(cw, true, offset)
        return cw

    def rescuable(self, n, t, eta, extra, filler_conf=1, low_conf=(0,)):
        """t hard errors plus extra errors on least-reliable symbols whose second is true."""
        cw, true = self._base(n, t, eta, 1, f"rescue{extra}")
        used = set()
        for offset in self._free(used, n, extra):
            self._err(cw, true, offset, second_true=True)
            cw.conf[offset] = self.rng.choice(low_conf)
        for offset in self._free(used, n, self.eta_max - extra):
            cw.conf[offset] = filler_conf
            cw.second[offset] = cw.recv[offset] ^ self._value()
        for offset in self._free(used, n, t):
            self._err(cw, true, offset)
        return cw

    def hopeless(self, n, t, eta):
        cw, true = self._base(n, t, eta, 1, "hopeless")
        used = set()
        for offset in self._free(used, n, min(n, t + eta + 3)):
            self._err(cw, true, offset)
            if self.rng.random() < 0.5:
                cw.conf[offset] = self.rng.choice([0, 1])
        return cw

    def tie(self, n, t, eta):
        """Two codewords with equal scores: pattern {X} reaches c2, {X, Y} reaches c1."""
        assert eta >= 2
        cw, c1 = self._base(n, t, eta, 1, "tie")
        gen = self.f.generator(t)
        span = len(gen)
        at = self.rng.randrange(0, n - span + 1)
        diff = [0] * n
        for index, value in enumerate(gen):
            diff[at + index] = value
        assert all(diff[at:at + span]), "generator has a zero coefficient"
        c2 = [a ^ b for a, b in zip(c1, diff)]
        support = list(range(at, at + span))
        self.rng.shuffle(support)
        near_c2 = support[:t + 1]
        near_c1 = support[t + 1:]
        for offset in near_c2:
            cw.recv[offset] = c2[offset]
            cw.conf[offset] = 3
        y = near_c2[0]
        cw.conf[y] = 0
        cw.second[y] = c1[y]
        for offset in near_c1:
            cw.conf[offset] = 3
        used = set(support)
        x = self._free(used, n, 1)[0]
        cw.recv[x] = c1[x] ^ self._value()
        cw.second[x] = c1[x]
        cw.conf[x] = 0
        for offset in self._free(used, n, self.eta_max - 2):
            cw.conf[offset] = 1
            cw.second[offset] = cw.recv[offset] ^ self._value()
        return cw

    def flip_root(self, n, t, eta):
        """A least-reliable symbol in error whose second is wrong too, so decodes correct it."""
        cw, true = self._base(n, t, eta, 1, "flip_root")
        used = set()
        x = self._free(used, n, 1)[0]
        self._err(cw, true, x, second_true=True)
        cw.conf[x] = 0
        z = self._free(used, n, 1)[0]
        self._err(cw, true, z, second_true=False)
        cw.conf[z] = 0
        for offset in self._free(used, n, self.eta_max - 2):
            cw.conf[offset] = 1
            cw.second[offset] = cw.recv[offset] ^ self._value()
        for offset in self._free(used, n, t - 1):
            self._err(cw, true, offset)
        return cw


def mark_runs(rng, n, rho, count):
    """Mark bits of rho symbols in count separate runs."""
    while True:
        lengths = [1] * count
        for _ in range(rho - count):
            lengths[rng.randrange(count)] += 1
        starts = sorted(rng.sample(range(n), count))
        marks = [0] * n
        ok = True
        for index, (start, length) in enumerate(zip(starts, lengths)):
            end = start + length
            limit = starts[index + 1] - 1 if index + 1 < count else n
            if end > limit:
                ok = False
                break
            marks[start:end] = [1] * length
        if ok:
            return marks


class ErasureBuilder(Builder):
    """Codewords with marked symbols."""

    def _marked(self, cw, true, rho, runs, wrong, erased_conf):
        cw.marks = mark_runs(self.rng, cw.n, rho, runs)
        erased = [j for j in range(cw.n) if cw.marks[j]]
        for j in self.rng.sample(erased, min(wrong, rho)):
            self._err(cw, true, j)
        for j in erased:
            cw.conf[j] = self.rng.choice(erased_conf)
        return set(erased)

    def erased(self, n, t, eta, extra, rho, runs=1, ers_max=None, erased_conf=(0,),
               low_conf=(0,)):
        """Erasures used, with as many hard errors as they leave room for and extra errors on
        unmarked least-reliable symbols whose second is true."""
        cw, true = self._base(n, t, eta, 1, f"erased{extra}/{rho}")
        cw.ers_max = 2 * t if ers_max is None else ers_max
        used = self._marked(cw, true, rho, runs, self.rng.randint(rho // 2, rho), erased_conf)
        for offset in self._free(used, n, extra):
            self._err(cw, true, offset, second_true=True)
            cw.conf[offset] = self.rng.choice(low_conf)
        for offset in self._free(used, n, self.eta_max - extra):
            cw.conf[offset] = 1
            cw.second[offset] = cw.recv[offset] ^ self._value()
        for offset in self._free(used, n, (2 * t - rho) // 2):
            self._err(cw, true, offset)
        return cw

    def crowded(self, n, t, eta, rho, errors):
        """Erasures used near 2t with more unmarked errors than they leave room for, so most
        patterns fail, some of them on a root at an erased symbol."""
        cw, true = self._base(n, t, eta, 1, f"crowded{errors}/{rho}")
        cw.ers_max = 2 * t
        used = self._marked(cw, true, rho, self.rng.randint(1, min(4, rho)), rho // 2, (0, 1))
        for offset in self._free(used, n, errors):
            self._err(cw, true, offset)
            cw.conf[offset] = self.rng.choice([0, 1, 2])
        return cw

    def dropped(self, n, t, eta, extra, rho, runs=1):
        """Erasures dropped, and extra errors on marked symbols of confidence 0 whose second
        is true, so the list of both kinds rescues the codeword."""
        cw, true = self._base(n, t, eta, 1, f"dropped{extra}/{rho}")
        cw.ers_max = min(rho - 1, 2 * t) if runs <= 4 else 2 * t
        marked = self._marked(cw, true, rho, runs, 0, (2, 3))
        picks = self.rng.sample(sorted(marked), min(extra, rho))
        for offset in picks:
            self._err(cw, true, offset, second_true=True)
            cw.conf[offset] = 0
        used = set(marked)
        for offset in self._free(used, n, t):
            self._err(cw, true, offset)
        return cw


class Stream:
    """Rows of the codewords, one a cycle, and the timing of every unit's result."""

    def __init__(self, field, rng, width, eta_max, codes=None):
        self.f = field
        self.codes = codes
        self.rng = rng
        self.w = width
        self.eta_max = eta_max
        self.rows = []
        self.lane = width
        self.codewords = []
        self.entry = 0
        self.last_hard = 0
        self.last_syn = -SYN_GAP

    def _row(self, valid=True):
        row = dict(valid=int(valid), conf=[self.rng.randrange(4) for _ in range(self.w)],
                   side=dict(valid=int(valid)))
        self.rows.append(row)
        return row

    def idle(self, count):
        for _ in range(count):
            self._row(valid=False)
        self.lane = self.w

    def add(self, cw, split=True, idles=0):
        self.add_block([cw], split, idles)

    def add_block(self, cws, split=True, idles=0, hard_delay=None, lane=None):
        """I codewords of one profile sent as a block, line symbol q from codeword q mod I."""
        w = self.w
        depth = len(cws)
        ilv = {1: 0, 2: 1, 4: 2}[depth]
        n = cws[0].n
        assert all(cw.n == n for cw in cws)
        tag = cws[0].tag
        if lane is not None:
            self._row()
            self.lane = lane
        elif not split or self.lane >= w:
            self._row()
            self.lane = self.rng.randrange(w)
        row = self.rows[-1]
        row["side"].update(sop=1, sop_idx=self.lane, sop_ilv=ilv)
        start = len(self.rows) - 1
        boundaries = list(range(1, depth * n // w))
        idle_at = sorted(self.rng.sample(boundaries, min(idles, len(boundaries))))
        for line in range(depth * n):
            if self.lane >= w:
                while idle_at and idle_at[0] * w <= line:
                    idle_at.pop(0)
                    self._row(valid=False)
                self._row()
                self.lane = 0
            row = self.rows[-1]
            row["conf"][self.lane] = cws[line % depth].conf[line // depth]
            self.lane += 1
        row["side"].update(eop=1, eop_idx=self.lane - 1)
        end = len(self.rows) - 1
        if hard_delay is None:
            hard_delay = HARD_DELAY if depth == 1 else HARD_DELAY_BLOCK
        for slot, cw in enumerate(cws):
            cw.ilv = ilv
            cw.slot = slot
            cw.tag = tag
            cw.start = start
            cw.end = end
            cw.entry = (self.entry + slot) % 256
            cw.syn_at = self.last_syn = max(end + SYN_DELAY, self.last_syn + SYN_GAP)
            cw.lrs_at = end + LRS_DELAY + slot
            hard = max(end + self.rng.randint(*hard_delay), self.last_hard + 1,
                       cw.syn_at + 1, cw.lrs_at + 1)
            assert hard - end <= HARD_LIMIT
            cw.hard_at = self.last_hard = hard
            self._expect(cw)
            self.codewords.append(cw)
        self.entry = (self.entry + depth) % 256

    def _expect(self, cw):
        f = self.f
        marks = cw.marks or [0] * cw.n
        cw.plan = erasure_plan(marks, cw.ers_max)
        syn = f.syndromes(cw.recv, cw.n)
        order = least_reliable(cw.conf, self.eta_max)
        clean = [j for j in least_reliable(cw.conf, cw.n) if not marks[j]][:self.eta_max]
        cw.lrs = [dict(offset=j, hard=cw.recv[j], second=cw.second[j], conf=cw.conf[j])
                  for j in order]
        cw.clean = [dict(offset=j, hard=cw.recv[j], second=cw.second[j], conf=cw.conf[j])
                    for j in clean]
        if cw.plan.used:
            code = self.codes.code(cw.n, cw.t)
            cw.gamma = code.erasure_locator(cw.plan.erasures)
            cw.syn = code.forney_syndromes(code.syndromes(cw.recv), cw.gamma)
            cw.fail = not code.decode_errata(cw.recv, cw.plan.erasures).ok
        else:
            cw.gamma = [1]
            cw.syn = syn[:2 * cw.t]
            cw.fail = f.hard_decode(syn, cw.n, cw.t) is None
        cw.eligible = cw.fail and cw.soft_en == 1 and cw.eta > 0
        if cw.eligible and cw.plan.used:
            cw.result = chase_marked(self.codes.code(cw.n, cw.t), cw.recv, cw.second, cw.conf,
                                     clean[:cw.eta], cw.plan.erasures)
        elif cw.eligible:
            cw.result = chase(f, cw.recv, cw.second, cw.conf, cw.n, cw.t, cw.eta)

    def desc(self, cw):
        """Descriptor the engine must merge for an eligible codeword."""
        prof = cw.profile()
        if cw.result is None:
            return dict(prof=prof, fail=1, rescued=0, lowconf=0, ers=cw.flags(), ncorr=0, corr=[])
        _, _, net = cw.result
        return dict(prof=prof, fail=0, rescued=1, lowconf=0, ers=cw.flags(), ncorr=len(net),
                    corr=[dict(offset=j, value=v) for j, v in net])

    def lock(self, cw):
        return cw.start + LOCK_AFTER_START - ((1 << cw.ilv) - 1)
