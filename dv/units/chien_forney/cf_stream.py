from dataclasses import dataclass, field

import galois
import reedsolo

from units.crs_structs import CORR_MAX, DESC, ERS_CTX, unpack
from units.crs_structs import pack as pack_struct

# crs_pkg structs, first field in the most significant bits
PROFILE_FIELDS = [("ers_max", 6), ("ilv", 2), ("tag", 8), ("hbank", 2), ("soft_en", 1), ("eta", 3), ("t", 5), ("k", 10),
                  ("n", 10)]
PROFILE_W = sum(w for _, w in PROFILE_FIELDS)
MARKS_FIELDS = [("mark_err", 1), ("row", 10), ("valid", 1), ("sop", 1), ("rej", 1), ("sop_idx", 6),
                ("sop_kind", 1), ("sop_prof", PROFILE_W), ("eop", 1), ("eop_idx", 6),
                ("eop_kind", 1), ("eop_overrun", 1), ("eop_entry", 8), ("eop_start_row", 10),
                ("eop_prof", PROFILE_W), ("abort", 1), ("abort_kind", 1), ("abort_tag", 8)]
T_MAX = 16
PAR_MAX = 2 * T_MAX
ERS_RUNS = 4
ROWS = 1024
# queue write of a codeword after its block's end row
WRITE_DELAY_MAX = 300


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def width(fields):
    return sum(w for _, w in fields)


def pack_profile(prof):
    return pack(PROFILE_FIELDS, prof)


def unpack_desc(word):
    """crs_desc_t with the profile as a word and corrections as (offset, value) pairs."""
    desc = unpack(DESC, word)
    desc["prof"] = pack(PROFILE_FIELDS, desc["prof"])
    desc["corr"] = [(c["offset"], c["value"]) for c in desc["corr"]]
    return desc


def erasure_runs(erasures):
    """Runs of consecutive erased offsets as crs_ers_run_t values."""
    spans = []
    for offset in sorted(erasures):
        if spans and spans[-1]["start"] + spans[-1]["len"] == offset:
            spans[-1]["len"] += 1
        else:
            spans.append(dict(start=offset, len=1))
    return spans


def pack_ctx(cw):
    """crs_ers_ctx_t of a codeword: the hard context, the use rule's flags and its erasures."""
    used = bool(cw.erasures)
    ers = dict(rho=len(cw.erasures), runs=erasure_runs(cw.erasures)) if used else None
    assert not used or len(ers["runs"]) <= ERS_RUNS
    hard = dict(prof=cw.prof, slot=cw.slot, entry=cw.entry, start_row=cw.start % ROWS)
    return pack_struct(ERS_CTX, dict(hard=hard, flags=dict(used=int(used), drop=int(cw.drop)),
                                     ers=ers))


@dataclass
class Codeword:
    n: int
    t: int
    tag: int
    start: int = 0
    end: int = 0
    entry: int = -1
    kind: str = "random"
    errors: dict = field(default_factory=dict)
    lam: list = field(default_factory=list)
    omega: list = field(default_factory=list)
    gamma: list = field(default_factory=lambda: [1])
    erasures: list = field(default_factory=list)
    drop: bool = False
    ers_max: int = 0
    length: int = 0
    expect: object = None
    depth: int = 1
    slot: int = 0

    @property
    def prof(self):
        return dict(ers_max=self.ers_max, ilv=self.depth.bit_length() - 1, tag=self.tag, t=self.t, k=self.n - 2 * self.t,
                    n=self.n)


class Stream:
    """Rows in the order the front end presents them, one a cycle from reset release."""

    def __init__(self, beat_syms, rng):
        self.w = beat_syms
        self.rng = rng
        self.rows = []
        self.cursor = beat_syms
        self.entry = 0
        self.normal = []
        self.aborted = 0
        self.pending_abort = None

    def _row(self, valid=True):
        self.rows.append(dict(valid=int(valid), row=len(self.rows) % ROWS))
        self.cursor = 0 if valid else self.w
        return self.rows[-1]

    def idle(self, count):
        for _ in range(count):
            self._row(valid=False)

    def passthrough(self, count):
        for _ in range(count):
            self._row()
            self.cursor = self.w

    def codeword(self, cw, placement="split", lane=None, idles=0, stop=None, abort_idle=False):
        """Places cw; placement 'split' continues the current row when it has room.

        idles spreads that many idle rows inside the codeword, stop ends it after that many
        symbols: by the next start (an abort mark there) or, with abort_idle, by nine idle rows.
        """
        self.block([cw], placement, lane, idles, stop, abort_idle)

    def block(self, cws, placement="split", lane=None, idles=0, stop=None, abort_idle=False):
        """Places the I codewords of a block as I*n line symbols, as codeword() places one."""
        w = self.w
        depth = len(cws)
        cw = cws[0]
        for slot, member in enumerate(cws):
            assert member.n == cw.n and member.t == cw.t and member.tag == cw.tag
            member.depth = depth
            member.slot = slot
        if placement != "split" or self.cursor >= w:
            if lane is None:
                lane = self.rng.randrange(w)
            self._row()
            self.cursor = lane
        start_row = self.rows[-1]
        if self.pending_abort is not None:
            start_row.update(abort=1, abort_tag=self.pending_abort)
            self.pending_abort = None
        start_row.update(sop=1, sop_idx=self.cursor, sop_prof=pack_profile(cw.prof))
        for member in cws:
            member.start = len(self.rows) - 1
        symbols = depth * cw.n if stop is None else stop
        rows_needed = (self.cursor + symbols - 1) // w
        idle_after = sorted(self.rng.randrange(max(rows_needed, 1)) for _ in range(idles))
        remaining = symbols - min(symbols, w - self.cursor)
        last_lane = self.cursor + min(symbols, w - self.cursor) - 1
        row_count = 0
        while remaining > 0:
            while idle_after and idle_after[0] == row_count:
                idle_after.pop(0)
                self.idle(1)
            self._row()
            row_count += 1
            take = min(remaining, w)
            remaining -= take
            last_lane = take - 1
        self.cursor = last_lane + 1
        if stop is None:
            end_row = self.rows[-1]
            end_row.update(eop=1, eop_idx=last_lane, eop_entry=self.entry,
                           eop_start_row=cw.start % ROWS, eop_prof=pack_profile(cw.prof))
            for slot, member in enumerate(cws):
                member.end = len(self.rows) - 1
                member.entry = (self.entry + slot) % 256
                self.normal.append(member)
            self.entry = (self.entry + depth) % 256
        else:
            self.aborted += 1
            if abort_idle:
                self.idle(9)
                self.rows[-1].update(abort=1, abort_tag=cw.tag)
            else:
                self.pending_abort = cw.tag


class Cases:
    """Error patterns and the solver result each one produces."""

    def __init__(self, field_model, rng):
        self.f = field_model
        self.rng = rng

    def _result(self, cw, syn):
        lam, omega, gamma, length = self.f.errata_key_equation(syn, cw.erasures, cw.n, cw.t)
        self._set(cw, lam, omega, length, gamma)

    def _set(self, cw, lam, omega, length, gamma=(1,)):
        f = self.f
        assert len(lam) <= T_MAX + 1 or all(c == 0 for c in lam[T_MAX + 1:])
        lam = (list(lam) + [0] * (T_MAX + 1))[:T_MAX + 1]
        omega = (list(omega) + [0] * PAR_MAX)[:PAR_MAX]
        scale = f.GF(self.rng.randrange(1, f.order + 1))
        cw.lam = [int(scale * f.GF(c)) for c in lam]
        cw.omega = [int(scale * f.GF(c)) for c in omega]
        cw.gamma = (list(gamma) + [0] * (PAR_MAX + 1))[:PAR_MAX + 1]
        cw.length = length
        cw.expect = f.decode_errata(cw.lam, cw.omega, cw.gamma, cw.length, cw.t, cw.n,
                                    cw.erasures)

    def errata(self, cw, errors, erased, kind, marked_correct=0):
        """Errors on `errors` offsets and erasures on `erased`, of which marked_correct are right."""
        f = self.f
        cw.erasures = sorted(erased)
        cw.ers_max = max(cw.ers_max, len(erased))
        correct = set(self.rng.sample(cw.erasures, marked_correct))
        pattern = {o: self.rng.randrange(1, f.order + 1) for o in errors}
        for o in cw.erasures:
            if o not in correct:
                pattern[o] = self.rng.randrange(1, f.order + 1)
        cw.errors = pattern
        cw.kind = kind
        self._result(cw, f.syndromes(pattern, cw.n, cw.t))
        if 2 * len(set(errors) - set(erased)) + len(erased) <= 2 * cw.t:
            assert cw.expect == sorted(pattern.items()), "model disagrees with the pattern"

    def errors(self, cw, count, where="random"):
        n = cw.n
        if where == "start":
            offsets = list(range(count))
        elif where == "end":
            offsets = list(range(n - count, n))
        else:
            offsets = self.rng.sample(range(n), count)
        cw.errors = {o: self.rng.randrange(1, self.f.order + 1) for o in offsets}
        cw.kind = f"errors_{where}_{count}"
        self._result(cw, self.f.syndromes(cw.errors, n, cw.t))
        if count <= cw.t:
            assert cw.expect == sorted(cw.errors.items()), "model disagrees with the pattern"

    def past_end(self, cw, extra):
        """Received word within t of a full-length codeword that is nonzero at degree >= n."""
        f = self.f
        degree = self.rng.randrange(cw.n, f.order)
        value = self.rng.randrange(1, f.order + 1)
        gen = f.generator(cw.t)
        low = pow(galois.Poly([1, 0], field=f.GF), degree, gen) * f.GF(value)
        pattern = {}
        for d, c in zip(low.nonzero_degrees, low.nonzero_coeffs):
            pattern[cw.n - 1 - int(d)] = int(c)
        for offset in self.rng.sample(range(cw.n), extra):
            pattern[offset] = pattern.get(offset, 0) ^ self.rng.randrange(1, f.order + 1)
        pattern = {o: v for o, v in pattern.items() if v}
        cw.errors = pattern
        cw.kind = "past_end"
        self._result(cw, f.syndromes(pattern, cw.n, cw.t))
        assert degree in f.full_roots(cw.lam), "constructed root not found"
        assert cw.expect is None

    def miscorrection(self, cw):
        """t + 1 errors on a codeword x^s g(x) of weight 2t + 1, so t errors reach another one."""
        f = self.f
        gen = f.generator(cw.t)
        shift = self.rng.randrange(cw.n - 2 * cw.t)
        word = {cw.n - 1 - shift - int(d): int(c)
                for d, c in zip(gen.nonzero_degrees, gen.nonzero_coeffs)}
        chosen = self.rng.sample(sorted(word), cw.t + 1)
        cw.errors = {o: word[o] for o in chosen}
        cw.kind = "miscorrection"
        self._result(cw, f.syndromes(cw.errors, cw.n, cw.t))
        assert cw.expect == sorted((o, v) for o, v in word.items() if o not in cw.errors)

    def direct(self, cw, lam, omega, length, kind):
        cw.errors = {}
        cw.kind = kind
        self._set(cw, lam, omega, length)

    def lambda_of(self, degrees):
        """Lambda = product of (1 + alpha^d x), lowest coefficient first."""
        f = self.f
        poly = [f.GF(1)]
        for d in degrees:
            x = f.pow(d)
            poly = [a + b for a, b in zip(poly + [f.GF(0)], [f.GF(0)] + [x * c for c in poly])]
        return [int(c) for c in poly]


def random_prof(rng, beat_syms, n_max, n=None, t=None):
    if n is None:
        n = rng.randint(11 * beat_syms, n_max)
    if t is None:
        t = rng.randint(1, T_MAX)
    return n, t


def check_writes(log, stream, writes, field_model):
    """Compares queue writes with the codewords that ended normally; returns the worst delay."""
    expected = stream.normal
    assert len(writes) == len(expected), f"{len(writes)} writes for {len(expected)} codewords"
    worst = 0
    failures = 0
    miscorrections = 0
    for (cycle, entry, word), cw in zip(writes, expected):
        desc = unpack_desc(word)
        delay = cycle - cw.end
        worst = max(worst, delay)
        where = (f"codeword {cw.slot} of {cw.depth} at row {cw.start} ({cw.kind}, n={cw.n}, "
                 f"t={cw.t})")
        assert entry == cw.entry, f"{where}: entry {entry}, expected {cw.entry}"
        assert delay <= WRITE_DELAY_MAX, f"{where}: written {delay} cycles after its end row"
        assert desc["prof"] == pack_profile(cw.prof), f"{where}: profile"
        assert desc["rescued"] == 0 and desc["lowconf"] == 0, f"{where}: soft flags"
        assert desc["ers"] == dict(drop=int(cw.drop), used=int(bool(cw.erasures))), \
            f"{where}: erasure flags {desc['ers']}"
        if cw.expect is None:
            failures += 1
            assert desc["fail"] == 1, f"{where}: expected a failure, got {desc}"
            assert desc["ncorr"] == 0, f"{where}: corrections on a failure"
            assert all(c == (0, 0) for c in desc["corr"]), f"{where}: slots on a failure"
        else:
            got = sorted(desc["corr"][:desc["ncorr"]])
            assert desc["fail"] == 0, f"{where}: unexpected failure, expected {cw.expect}"
            assert got == cw.expect, f"{where}: corrections {got}, expected {cw.expect}"
            assert all(c == (0, 0) for c in desc["corr"][desc["ncorr"]:]), f"{where}: slots {desc}"
            unmarked = [o for o in cw.errors if o not in cw.erasures]
            if 2 * len(unmarked) + len(cw.erasures) > 2 * cw.t:
                miscorrections += 1
                check_miscorrection(cw, field_model)
    log.info("%d writes checked (%d failures, %d decodes past t), worst delay %d cycles after "
             "the end row", len(writes), failures, miscorrections, worst)
    return worst


def check_miscorrection(cw, field_model):
    """A decode past t must land on a codeword of the shortened code within t."""
    f = field_model
    rho = len(cw.erasures)
    assert len([o for o, _ in cw.expect if o not in cw.erasures]) <= (2 * cw.t - rho) // 2
    combined = dict(cw.errors)
    for offset, value in cw.expect:
        combined[offset] = combined.get(offset, 0) ^ value
    combined = {o: v for o, v in combined.items() if v}
    assert f.is_codeword(combined, cw.n, cw.t)
    codec = reedsolo.RSCodec(nsym=2 * cw.t, nsize=f.order, fcr=f.fcr, prim=f.poly, generator=2,
                             c_exp=f.m)
    received = list(codec.encode([(7 * i + cw.start) % (f.order + 1)
                                  for i in range(cw.n - 2 * cw.t)]))
    for offset, value in combined.items():
        received[offset] ^= value
    assert codec.check(received)[0]
