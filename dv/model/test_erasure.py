import functools

import galois
import numpy as np
import pytest
import reedsolo

from crs_model import Build, Profile, RegModel, RsCode, RxModel, chase_decode
from crs_model import regs as regmap
from crs_model import pcs
from crs_model.channel import levels_for
from crs_model.chase import chase_erasures, lrs_lists, soft_word
from crs_model.erasure import (BurstTracker, codeword_marks, decode_codeword, erasure_plan,
                               header_levels, pack_marks, runs, unpack_marks)
from crs_model.profile import deinterleave, interleave

BUILDS = {"large": Build.large(), "small": Build.small()}
CONFIDENCE = (3, 2, 1, 0, 0, 1, 2, 3)


@functools.lru_cache(maxsize=None)
def reference_field(m, poly):
    # the same compile mode as the other model tests, because galois shares one class per field
    return galois.GF(2 ** m, irreducible_poly=poly, primitive_element=2, compile="python-calculate")


class ReferenceField:
    """Log and antilog tables of GF(2^m) taken from galois, with NumPy arithmetic on them."""

    def __init__(self, m, poly):
        field = reference_field(m, poly)
        self.period = 2 ** m - 1
        self.exp = np.array(field.primitive_element ** np.arange(self.period), dtype=np.int64)
        self.log = np.zeros(2 ** m, dtype=np.int64)
        self.log[self.exp] = np.arange(self.period)

    def mul(self, a, b):
        a, b = np.asarray(a, dtype=np.int64), np.asarray(b, dtype=np.int64)
        product = self.exp[(self.log[a] + self.log[b]) % self.period]
        return np.where((a == 0) | (b == 0), 0, product)

    def inv(self, a):
        return self.exp[(-self.log[a]) % self.period]

    def power(self, exponent):
        return self.exp[np.asarray(exponent, dtype=np.int64) % self.period]

    def solve(self, matrix, rhs):
        """Gauss-Jordan elimination, None when the matrix is singular."""
        work = np.concatenate((np.array(matrix, dtype=np.int64),
                               np.array(rhs, dtype=np.int64)[:, None]), axis=1)
        size = len(work)
        for column in range(size):
            pivots = np.flatnonzero(work[column:, column])
            if not pivots.size:
                return None
            row = column + pivots[0]
            work[[column, row]] = work[[row, column]]
            work[column] = self.mul(work[column], self.inv(work[column, column]))
            for other in range(size):
                if other != column and work[other, column]:
                    work[other] ^= self.mul(work[column], work[other, column])
        return work[:, -1]


@functools.lru_cache(maxsize=None)
def reference_tables(m, poly):
    return ReferenceField(m, poly)


def reference_errata(build, n, t, word, erasures):
    """Bounded-distance errors-and-erasures decode by Peterson-Gorenstein-Zierler on the Forney
    syndromes, then a Vandermonde solve for every errata value. None on a failure."""
    gf = reference_tables(build.m, build.poly)
    b = build.fcr
    exponents = n - 1 - np.arange(n)
    received = np.asarray(word, dtype=np.int64)
    rows = gf.power(exponents[None, :] * (b + np.arange(2 * t))[:, None])
    syndromes = np.bitwise_xor.reduce(gf.mul(rows, received[None, :]), axis=1)

    # forney syndromes T = Gamma S mod x^2t
    rho = len(erasures)
    gamma = np.array([1], dtype=np.int64)
    for j in erasures:
        shifted = np.concatenate(([0], gf.mul(gamma, gf.power(exponents[j]))))
        gamma = np.concatenate((gamma, [0])) ^ shifted
    forney = np.zeros(2 * t, dtype=np.int64)
    for l, g in enumerate(gamma):
        forney[l:] ^= gf.mul(g, syndromes[:2 * t - l])

    # largest nonsingular Hankel system of T_rho and above
    locator = np.array([1], dtype=np.int64)
    for nu in range((2 * t - rho) // 2, 0, -1):
        matrix = [[forney[rho + nu + i - l] for l in range(1, nu + 1)] for i in range(nu)]
        solution = gf.solve(matrix, [forney[rho + nu + i] for i in range(nu)])
        if solution is not None:
            locator = np.concatenate(([1], solution))
            break
    while len(locator) > 1 and locator[-1] == 0:
        locator = locator[:-1]
    values = np.zeros(n, dtype=np.int64)
    for i, c in enumerate(locator):
        values ^= gf.mul(c, gf.power(-exponents * i))
    roots = np.flatnonzero(values == 0).tolist()
    if len(roots) != len(locator) - 1 or set(roots) & set(erasures):
        return None

    # every errata value from the first syndromes, then all of them checked
    errata = list(erasures) + roots
    if not errata:
        return None if syndromes.any() else [int(s) for s in word]
    vandermonde = rows[:len(errata)][:, errata]
    magnitudes = gf.solve(vandermonde, syndromes[:len(errata)])
    if np.any(np.bitwise_xor.reduce(gf.mul(rows[:, errata], magnitudes[None, :]), axis=1)
              != syndromes):
        return None
    if np.any(magnitudes[len(erasures):] == 0):
        return None
    decoded = [int(s) for s in word]
    for j, value in zip(errata, magnitudes):
        decoded[j] ^= int(value)
    return decoded


def reedsolo_errata(t, word, erasures):
    codec = reedsolo.RSCodec(2 * t, nsize=255, fcr=1, prim=0x11D, c_exp=8)
    try:
        _, decoded, _ = codec.decode(bytearray(word), erase_pos=list(erasures))
    except reedsolo.ReedSolomonError:
        return None
    return list(decoded)


def codeword(code, rng):
    return code.encode(rng.integers(0, code.build.order, code.k).tolist())


def errata_word(code, rng, erasures, errors, wrong=0.7):
    """A codeword, a received word with random errors at `errors`, and the erased symbols wrong
    with probability `wrong`."""
    sent = codeword(code, rng)
    received = list(sent)
    for j in errors:
        received[j] ^= int(rng.integers(1, code.build.order))
    for j in erasures:
        if rng.random() < wrong:
            received[j] ^= int(rng.integers(1, code.build.order))
    return sent, received


def spread(code, rng, rho, nu, fixed=()):
    chosen = [j for j in rng.permutation(code.n).tolist() if j not in fixed][:rho + nu - len(fixed)]
    positions = list(fixed) + chosen
    return sorted(positions[:rho]), sorted(positions[rho:])


def check_hard(build, code, received, erasures, sent=None):
    result = code.decode_errata(received, erasures)
    expected = reference_errata(build, code.n, code.t, received, erasures)
    if build.m == 8:
        assert reedsolo_errata(code.t, received, erasures) == expected or expected is None
    if expected is None:
        assert not result.ok, result
        assert result.word == received and result.changed == 0
    else:
        assert result.ok, result.reason
        assert result.word == expected
        changed = [j for j in range(code.n) if expected[j] != received[j]]
        assert result.positions == changed and result.changed == len(changed)
    if sent is not None and expected is not None:
        assert expected == sent
    return result


# hard decoding
@pytest.mark.parametrize("name", ["large", "small"])
def test_bound_splits(name):
    build = BUILDS[name]
    rng = np.random.default_rng(61)
    for n, t in ((build.n_max, 16), (11 * build.w, 16), (11 * build.w + 5, 7), (build.n_max, 1)):
        code = RsCode(build, Profile(n, n - 2 * t, t))
        splits = {(2 * t, 0), (2 * t - 2, 1), (max(2 * t - 6, 0), min(3, t)), (0, t), (t, t // 2)}
        for rho, nu in sorted(splits):
            erasures, errors = spread(code, rng, rho, nu)
            sent, received = errata_word(code, rng, erasures, errors)
            result = check_hard(build, code, received, erasures, sent)
            assert sorted(result.errors) == errors


@pytest.mark.parametrize("name", ["large", "small"])
def test_random_within_bound(name):
    build = BUILDS[name]
    rng = np.random.default_rng(62)
    for _ in range(40):
        t = int(rng.integers(1, 17))
        n = int(rng.integers(11 * build.w, build.n_max + 1))
        code = RsCode(build, Profile(n, n - 2 * t, t))
        rho = int(rng.integers(0, 2 * t + 1))
        nu = int(rng.integers(0, (2 * t - rho) // 2 + 1))
        erasures, errors = spread(code, rng, rho, nu)
        sent, received = errata_word(code, rng, erasures, errors)
        check_hard(build, code, received, erasures, sent)


@pytest.mark.parametrize("name", ["large", "small"])
def test_one_past_bound(name):
    """2 nu + rho = 2t + 1, and 2t + 2 with rho of 2t - 2 and 2t. Every result is the reference's.
    With two Forney syndromes left, another codeword lies within one error of about n in 2^m
    words, and with 2t erasures every word decodes to a codeword."""
    build = BUILDS[name]
    rng = np.random.default_rng(63)
    n, t = 11 * build.w, 16
    code = RsCode(build, Profile(n, n - 2 * t, t))
    for rho, nu in ((31, 1), (29, 2), (25, 4), (1, 16), (30, 2), (2 * t, 1)):
        for _ in range(3):
            erasures, errors = spread(code, rng, rho, nu)
            sent, received = errata_word(code, rng, erasures, errors, wrong=1.0)
            result = check_hard(build, code, received, erasures)
            if rho == 2 * t:
                assert result.ok and result.word != sent and not result.errors
            elif rho < 2 * t - 2:
                assert not result.ok and result.reason == "degree"


@pytest.mark.parametrize("name", ["large", "small"])
def test_last_forney_syndrome_zero(name):
    """rho = 2t - 2 and two errors whose T_2t-1 is zero: Lambda ends as a constant with L = 1."""
    build = BUILDS[name]
    rng = np.random.default_rng(64)
    n, t = 11 * build.w + 3, 16
    code = RsCode(build, Profile(n, n - 2 * t, t))
    for _ in range(4):
        erasures, errors = spread(code, rng, 2 * t - 2, 2)
        sent = codeword(code, rng)
        received = list(sent)
        for j in erasures:
            received[j] ^= int(rng.integers(1, build.order))
        gamma = code.erasure_locator(erasures)

        # second error value chosen so that both terms of T_2t-1 cancel
        first, second = errors
        weights = []
        for j in errors:
            x = code.locator(j)
            inverse = build.div(1, x)
            value = 0
            for c in reversed(gamma):
                value = build.mul(value, inverse) ^ c
            weights.append(build.mul(value, build.power(build.log_list[x] * (build.fcr + 2 * t - 1))))
        error = int(rng.integers(1, build.order))
        received[first] ^= error
        received[second] ^= build.div(build.mul(error, weights[0]), weights[1])

        forney = code.forney_syndromes(code.syndromes(received), gamma)
        assert forney[2 * t - 1] == 0 and forney[2 * t - 2] != 0
        result = check_hard(build, code, received, erasures)
        assert not result.ok and result.reason == "length"
        assert result.locator == [1] and result.length == 1


@pytest.mark.parametrize("name", ["large", "small"])
def test_edge_and_parity_erasures(name):
    build = BUILDS[name]
    rng = np.random.default_rng(65)
    n, t = build.n_max, 16
    code = RsCode(build, Profile(n, n - 2 * t, t))
    parity = list(range(code.k, n))
    cases = [([0, n - 1], 15), ([0], 15), ([n - 1], 15), (parity, 0), (parity[:20] + [0], 5),
             (list(range(n - 12, n)), 10)]
    for erasures, nu in cases:
        errors = sorted([j for j in rng.permutation(n).tolist() if j not in erasures][:nu])
        sent, received = errata_word(code, rng, erasures, errors, wrong=1.0)
        result = check_hard(build, code, received, sent=sent, erasures=sorted(erasures))
        assert set(erasures) <= set(result.positions)


@pytest.mark.parametrize("name", ["large", "small"])
def test_correct_marked_symbols(name):
    """Erasures whose symbols are right get the value zero, which is no failure and no change."""
    build = BUILDS[name]
    rng = np.random.default_rng(66)
    n, t = 11 * build.w, 16
    code = RsCode(build, Profile(n, n - 2 * t, t))
    for rho, nu, wrong in ((32, 0, 0.0), (20, 6, 0.0), (20, 6, 0.5), (10, 11, 0.3)):
        erasures, errors = spread(code, rng, rho, nu)
        sent, received = errata_word(code, rng, erasures, errors, wrong=wrong)
        result = check_hard(build, code, received, erasures, sent)
        right = [j for j in erasures if received[j] == sent[j]]
        assert all(result.values[j] == 0 for j in right)
        assert result.changed == sum(a != b for a, b in zip(received, sent))


@pytest.mark.parametrize("name", ["large", "small"])
def test_forney_syndromes_against_galois(name):
    build = BUILDS[name]
    field = reference_field(build.m, build.poly)
    rng = np.random.default_rng(67)
    n, t = build.n_max, 16
    code = RsCode(build, Profile(n, n - 2 * t, t))
    for rho in (0, 1, 17, 32):
        erasures, errors = spread(code, rng, rho, (2 * t - rho) // 2)
        _, received = errata_word(code, rng, erasures, errors)
        syndromes = code.syndromes(received)
        gamma = galois.Poly([1], field=field)
        for j in erasures:
            gamma *= galois.Poly([field(code.locator(j)), 1], field=field)
        product = gamma * galois.Poly(syndromes[::-1], field=field)
        low = [int(c) for c in product.coeffs[::-1]] + [0] * (2 * t)
        assert code.erasure_locator(erasures) == [int(c) for c in gamma.coeffs[::-1]]
        assert code.forney_syndromes(syndromes, code.erasure_locator(erasures)) == low[:2 * t]


@pytest.mark.parametrize("name", ["large", "small"])
def test_no_marks_as_errors_only(name):
    """Without erasures the errata decoder gives the errors-only decoder's result."""
    build = BUILDS[name]
    rng = np.random.default_rng(68)
    for count in range(300):
        t = int(rng.integers(1, 17))
        n = int(rng.integers(11 * build.w, build.n_max + 1))
        code = RsCode(build, Profile(n, n - 2 * t, t))
        sent = codeword(code, rng)
        received = list(sent)
        for j in rng.choice(n, int(rng.integers(0, t + 3)), replace=False).tolist():
            received[j] ^= int(rng.integers(1, build.order))
        old = code.decode(received)
        new = code.decode_errata(received, [])
        assert (new.ok, new.word, new.changed, new.positions) == (old.ok, old.word, old.changed,
                                                                  old.positions)


# use or drop
def test_runs_and_plan():
    marks = [0] * 40
    for first, last in ((0, 2), (5, 5), (9, 12), (30, 39)):
        marks[first:last + 1] = [1] * (last - first + 1)
    assert runs(marks) == [(0, 3), (5, 1), (9, 4), (30, 10)]
    assert erasure_plan(marks, 18).used and erasure_plan(marks, 18).rho == 18
    assert erasure_plan(marks, 17).dropped and not erasure_plan(marks, 17).erasures
    marks[20] = 1
    assert len(runs(marks)) == 5 and erasure_plan(marks, 32).dropped
    assert erasure_plan(marks, 0).rho == 0 and not erasure_plan(marks, 0).dropped
    assert not erasure_plan([0] * 40, 8).dropped and not erasure_plan([0] * 40, 8).used
    assert codeword_marks([1, 0, 0, 1, 1, 0, 1, 1], 4) == [[1, 1], [0, 0], [0, 1], [1, 1]]


def marked_word(code, rng, marked, hard_marked, extra=(), errors=()):
    """Received word, levels and mark bits. Marked symbols have confidence 1 or 2 and the others
    2 or 3. Hard errors take random values, and an extra error inverts one bit that alone has
    confidence 0."""
    build = code.build
    m = build.m
    sent = codeword(code, rng)
    received = list(sent)
    rows = rng.integers(2, 4, (code.n, m))
    for j in marked:
        rows[j] = rng.integers(1, 3, m)
    for j in list(hard_marked) + list(errors):
        received[j] ^= int(rng.integers(1, build.order))
    for j in extra:
        bit = int(rng.integers(m))
        received[j] ^= 1 << bit
        rows[j, bit] = 0
    marks = [int(j in set(marked)) for j in range(code.n)]
    return sent, received, levels_for(received, m, rows.reshape(-1)), marks


@pytest.mark.parametrize("name", ["large", "small"])
def test_dropped_by_count_and_runs(name):
    build = BUILDS[name]
    rng = np.random.default_rng(69)
    n, t = 11 * build.w, 16
    code = RsCode(build, Profile(n, n - 2 * t, t, eta=build.eta_max, soft_en=1))
    profile = Profile(n, n - 2 * t, t, eta=build.eta_max, soft_en=1)

    # rho = ers_max + 1, one run, errors-only decodable
    marked = list(range(100, 109))
    sent, received, levels, marks = marked_word(code, rng, marked, marked[:4], errors=[3, 50])
    member = decode_codeword(code, profile, received, levels, marks, ers_max=8)
    assert member["status"]["ers_drop"] == 1 and member["status"]["ers_used"] == 0
    assert member["released"] == sent and member["status"]["corr_cnt"] == 6
    assert member["hard"].erasures == []
    used = decode_codeword(code, profile, received, levels, marks, ers_max=9)
    assert used["status"]["ers_used"] == 1 and used["released"] == sent

    # five runs of two
    marked = [10, 11, 30, 31, 50, 51, 70, 71, 90, 91]
    sent, received, levels, marks = marked_word(code, rng, marked, marked[::2])
    member = decode_codeword(code, profile, received, levels, marks, ers_max=32)
    assert member["status"]["ers_drop"] == 1 and member["released"] == sent
    assert member["status"]["corr_cnt"] == 5
    four = decode_codeword(code, profile, received, levels, marks, ers_max=32, ers_runs=5)
    assert four["status"]["ers_used"] == 1


@pytest.mark.parametrize("name", ["large", "small"])
def test_dropped_rescued_with_marked_lrs(name):
    """Twenty marked symbols with eighteen errors under ers_max 8: dropped, errors-only fails, and
    Chase flips the two weakest marked symbols."""
    build = BUILDS[name]
    rng = np.random.default_rng(70)
    n, t = 11 * build.w if name == "small" else 544, 16
    profile = Profile(n, n - 2 * t, t, eta=build.eta_max, soft_en=1)
    code = RsCode(build, profile)
    # dropped by count (rho 20 above ers_max 8) and by runs (five runs of four)
    for marked, ers_max in ((list(range(100, 120)), 8),
                            ([j for first in range(20, 120, 20) for j in range(first, first + 4)], 32)):
        sent, received, levels, marks = marked_word(code, rng, marked, marked[2:18],
                                                    extra=marked[18:])
        member = decode_codeword(code, profile, received, levels, marks, ers_max=ers_max)
        status = member["status"]
        assert member["hard"].ok is False and status["ers_drop"] == 1
        assert status["rescued"] == 1 and status["uncorr"] == 0 and member["released"] == sent
        assert status["corr_cnt"] == 18
        assert set(marked[18:]) <= set(member["chase"].lrs)

    # the same word with its erasures used needs no Chase
    used = decode_codeword(code, profile, received, levels, marks, ers_max=32, ers_runs=5)
    assert used["hard"].ok and used["status"]["ers_used"] == 1 and used["released"] == sent


def reference_chase(build, code, received, levels, eta, marks, used):
    m = build.m
    confidence = [min(CONFIDENCE[levels[j * m + i]] for i in range(m)) for j in range(code.n)]
    erasures = [j for j in range(code.n) if marks[j]] if used else []
    pool = [j for j in range(code.n) if not (used and marks[j])]
    lrs = sorted(pool, key=lambda j: (confidence[j], j))[:eta]
    second = []
    for j in lrs:
        bits = [CONFIDENCE[levels[j * m + i]] for i in range(m)]
        second.append(received[j] ^ (1 << bits.index(min(bits))))
    candidates = []
    for pattern in range(1, 1 << eta):
        test = list(received)
        flipped = {lrs[i] for i in range(eta) if pattern >> i & 1}
        for i in range(eta):
            if pattern >> i & 1:
                test[lrs[i]] = second[i]
        decoded = reference_errata(build, code.n, code.t, test, erasures)
        if decoded is None:
            continue
        roots = {j for j in range(code.n) if decoded[j] != test[j] and j not in erasures}
        candidates.append((pattern, sum(confidence[j] for j in flipped | roots), decoded))
    return lrs, second, candidates


@pytest.mark.parametrize("name", ["large", "small"])
def test_chase_with_erasures(name):
    build = BUILDS[name]
    rng = np.random.default_rng(71)
    n, t = 11 * build.w + 9, 16
    eta = build.eta_max
    profile = Profile(n, n - 2 * t, t, eta=eta, soft_en=1)
    code = RsCode(build, profile)
    cases = [(20, 6, 1), (20, 7, 1), (30, 1, 1), (12, 9, 2), (32, 0, 0)]
    rescued = failed = 0
    for rho, hard, extra in cases:
        marked = sorted(rng.choice(n, rho, replace=False).tolist())
        rest = [j for j in rng.permutation(n).tolist() if j not in marked]
        sent, received, levels, marks = marked_word(code, rng, marked, marked[::2],
                                                    extra=rest[hard:hard + extra],
                                                    errors=rest[:hard])
        # past the bound with rho = 2t - 2 the hard decode may find another codeword
        first = check_hard(build, code, received, marked)
        assert first.ok or 2 * (hard + extra) + rho > 2 * t
        failed += not first.ok

        result = chase_erasures(code, received, levels, eta, marks, True, exhaustive=True)
        pruned = chase_erasures(code, received, levels, eta, marks, True)
        lrs, second, candidates = reference_chase(build, code, received, levels, eta, marks, True)
        assert result.lrs == pruned.lrs == lrs and not set(lrs) & set(marked)
        assert result.second == second
        assert [(c.pattern, c.score, c.word) for c in result.candidates] == candidates
        best = min(candidates, key=lambda c: (c[1], c[0])) if candidates else None
        assert pruned.ok == (best is not None)
        if best is not None:
            assert (pruned.pattern, pruned.score, pruned.word) == best
            rescued += pruned.word == sent
    assert failed >= 3 and rescued >= 2


@pytest.mark.parametrize("name", ["large", "small"])
def test_chase_dropped_as_without_marks(name):
    """Dropped or absent erasures: the same result as the Chase decode of an unmarked word."""
    build = BUILDS[name]
    rng = np.random.default_rng(72)
    n, t = 11 * build.w, 16
    code = RsCode(build, Profile(n, n - 2 * t, t))
    for hard, extra, decoys in ((16, 2, 1), (16, 1, 3), (17, 2, 0), (15, 0, 2)):
        received, levels = soft_word(code, codeword(code, rng), rng, hard=hard, extra=extra,
                                     decoys=decoys)
        marks = [0] * n
        for j in rng.choice(n, 12, replace=False).tolist():
            marks[j] = 1
        for given in (marks, [0] * n):
            new = chase_erasures(code, received, levels, build.eta_max, given, False,
                                 exhaustive=True)
            old = chase_decode(code, received, levels, build.eta_max, exhaustive=True)
            assert (new.ok, new.word, new.pattern, new.score, new.lrs, new.second) == (
                old.ok, old.word, old.pattern, old.score, old.lrs, old.second)
            assert [(c.pattern, c.score) for c in new.candidates] == [
                (c.pattern, c.score) for c in old.candidates]


def test_lrs_lists():
    confidence = [3, 0, 1, 0, 2, 1, 0, 3, 1, 0]
    marks = [0, 1, 1, 0, 0, 0, 1, 0, 0, 1]
    unmarked, marked = lrs_lists(confidence, marks, 3)
    assert unmarked == [3, 5, 8] and marked == [1, 6, 9]


def test_ers_max_zero():
    build = BUILDS["small"]
    rng = np.random.default_rng(73)
    n, t = 11 * build.w, 16
    profile = Profile(n, n - 2 * t, t, eta=build.eta_max, soft_en=1)
    code = RsCode(build, profile)
    marked = list(range(40, 60))
    sent, received, levels, marks = marked_word(code, rng, marked, marked[:17])
    member = decode_codeword(code, profile, received, levels, marks, ers_max=0)
    plain = code.decode(received)
    chase = chase_decode(code, received, levels, profile.eta)
    assert member["status"]["ers_used"] == member["status"]["ers_drop"] == 0
    assert member["released"] == (chase.word if not plain.ok and chase.ok else plain.word)
    assert header_levels(received, levels, marks, build.m, 0) == list(levels)

    # headers take a zero confidence on every bit of a marked symbol
    zeroed = header_levels(received, levels, marks, build.m, 4)
    m = build.m
    for j in range(n):
        for i in range(m):
            level = zeroed[j * m + i]
            if marks[j]:
                assert CONFIDENCE[level] == 0 and (level >= 4) == bool(received[j] >> i & 1)
            else:
                assert level == levels[j * m + i]


# marks and their order rules
def track(w, beats, open_first=False):
    tracker = BurstTracker(w)
    if open_first:
        tracker.beat(1, 0)
    return [tracker.beat(**marks) for marks in beats], tracker


def span_bits(w, *spans):
    bits = [0] * w
    for first, last in spans:
        bits[first:last + 1] = [1] * (last - first + 1)
    return bits


def test_same_beat_orders():
    w = 16
    # open: an end, then a later start
    (result,), tracker = track(w, [dict(burst_end=1, burst_end_idx=4, burst_start=1,
                                        burst_start_idx=9)], open_first=True)
    assert result == (span_bits(w, (0, 4), (9, 15)), False) and tracker.open

    # open: a start at or before the end is ignored
    for start in (4, 2):
        (result,), tracker = track(w, [dict(burst_end=1, burst_end_idx=4, burst_start=1,
                                            burst_start_idx=start)], open_first=True)
        assert result == (span_bits(w, (0, 4)), True) and not tracker.open

    # none open: a start, then an end at or after it
    for end in (7, 12):
        (result,), tracker = track(w, [dict(burst_start=1, burst_start_idx=7, burst_end=1,
                                            burst_end_idx=end)])
        assert result == (span_bits(w, (7, end)), False) and not tracker.open

    # none open: an end before the start is ignored
    (result,), tracker = track(w, [dict(burst_start=1, burst_start_idx=10, burst_end=1,
                                        burst_end_idx=3)])
    assert result == (span_bits(w, (10, 15)), True) and tracker.open


def test_stray_marks():
    w = 16
    results, tracker = track(w, [dict(burst_start=1, burst_start_idx=3), dict(burst_start=1,
                                 burst_start_idx=5), dict(), dict(burst_end=1, burst_end_idx=2),
                                 dict(burst_end=1, burst_end_idx=8)])
    assert [error for _, error in results] == [False, True, False, False, True]
    assert results[1][0] == results[2][0] == [1] * w
    assert results[3][0] == span_bits(w, (0, 2)) and results[4][0] == [0] * w

    # an index past the beat is ignored
    results, tracker = track(w, [dict(burst_start=1, burst_start_idx=w), dict(burst_start=1,
                                 burst_start_idx=1, burst_end=1, burst_end_idx=w + 3)])
    assert results[0] == ([0] * w, True)
    assert results[1] == (span_bits(w, (1, w - 1)), True) and tracker.open

    # rst_n closes the burst
    tracker.reset()
    assert tracker.beat(burst_end=1, burst_end_idx=0) == ([0] * w, True)


def test_register_fields():
    from crs_model import erasure, tuser

    assert erasure.ers_max_of(0x03FF_03FF | erasure.ers_max_word(32)) == 32
    assert erasure.ers_max_word(63) & 0x03FF_03FF == 0
    assert erasure.ers_max_allowed(Profile(544, 514, 15), 30)
    assert not erasure.ers_max_allowed(Profile(544, 514, 15), 31)
    used = [low for _, low, _ in erasure.RX_OUT_ERS_FIELDS]
    assert sorted(used) == list(range(tuser.RX_TUSER_W, erasure.RX_OUT_TUSER_ERS_W))
    assert erasure.CNT_ERS == 0x030 + 4 * 8 and erasure.CNT_ERS_DROP == 0x030 + 4 * 9


def test_mark_fields():
    word = pack_marks(burst_start=1, burst_start_idx=47, burst_end=1, burst_end_idx=5)
    assert word & 0xFF == 0 and word >> 22 == 0
    assert unpack_marks(word | 0x5B) == dict(burst_start=1, burst_start_idx=47, burst_end=1,
                                             burst_end_idx=5)


@pytest.mark.parametrize("name", ["large", "small"])
def test_stream_burst_across_blocks(name):
    """A line burst over the tail of a 4-way block, idle cycles and the head of a 2-way block,
    with unmarked errors beside it, decoded from the mark bits that the schedule gives."""
    build = BUILDS[name]
    rng = np.random.default_rng(74)
    w, t = build.w, 16
    n = 11 * w
    stream = pcs.MarkedPcsStream(build, rng)
    blocks = []
    for depth, errors in ((4, (5, 9, 22)), (2, (25, 40))):
        profile = Profile(n, n - 2 * t, t, eta=build.eta_max, soft_en=1, ilv={4: 2, 2: 1}[depth])
        code = RsCode(build, profile)
        words = [codeword(code, rng) for _ in range(depth)]
        blocks.append(dict(profile=profile, code=code, words=words, depth=depth, errors=errors))

    first, second = blocks
    head = 4 * n - 4 * 24
    line, marks = pcs.burst_line(interleave(first["words"]), head, 4 * 24, rng, build.order,
                             wrong=4 * 20, errors=first["errors"])
    item = stream.add(line, idle_after_beats={(4 * n) // w - 2: 3})
    first["item"], first["marks"] = item, marks
    stream.fill(5)
    line, marks = pcs.burst_line(interleave(second["words"]), 0, 2 * 10, rng, build.order, wrong=15,
                             errors=second["errors"])
    second["item"], second["marks"] = stream.add(line, idle_after_beats={0: 2}), marks
    begin = stream.item_position(first["item"]) + head
    stream.mark(begin, stream.item_position(second["item"]) + 2 * 10 - 1)
    schedule = stream.cycles()

    assert not any(entry["mark_err"] for entry in schedule if entry is not None)
    assert schedule.count(None) == 5
    for block in blocks:
        line_bits = pcs.item_marks(schedule, block["item"]["number"])
        assert line_bits == block["marks"]
        received = deinterleave(block_line(schedule, block["item"]["number"]), block["depth"])
        for c, bits in enumerate(codeword_marks(line_bits, block["depth"])):
            levels = levels_for(received[c], build.m, 3)
            member = decode_codeword(block["code"], block["profile"], received[c], levels, bits,
                                     ers_max=2 * t)
            assert member["status"]["ers_used"] == int(any(bits))
            assert member["released"] == block["words"][c]


def block_line(schedule, number):
    symbols = []
    for entry in schedule:
        if entry is not None:
            symbols.extend(s for s, owner in zip(entry["hard"], entry["owner"]) if owner == number)
    return symbols


@pytest.mark.parametrize("name", ["small"])
def test_stream_marks_in_header_tail(name):
    """A burst that opens in a codeword and ends in the unused tail of a header's beat leaves the
    next codeword unmarked."""
    build = BUILDS[name]
    rng = np.random.default_rng(75)
    w = build.w
    stream = pcs.MarkedPcsStream(build, rng)
    first = stream.add([0] * 30)
    header = stream.add([1] * 5, kind=1, start_idx=0, skip_beats=1)
    after = stream.add([2] * 40, start_idx=3, skip_beats=1)
    stream.start_mark(stream.item_position(first) + 25)
    stream.end_mark(stream.item_position(header) + 9)
    stream.end_mark(stream.item_position(after) + w)
    schedule = stream.cycles()
    assert pcs.item_marks(schedule, first["number"]) == [0] * 25 + [1] * 5
    assert pcs.item_marks(schedule, header["number"]) == [1] * 5
    assert pcs.item_marks(schedule, after["number"]) == [0] * 40
    errors = [entry["mark_err"] for entry in schedule]
    assert errors.count(True) == 1


def test_stream_same_beat_marks():
    build = BUILDS["small"]
    rng = np.random.default_rng(76)
    w = build.w
    stream = pcs.MarkedPcsStream(build, rng)
    item = stream.add([0] * (8 * w))
    origin = stream.item_position(item)

    # none open: an end before the start, then a start while open
    stream.start_mark(origin + 10)
    stream.end_mark(origin + 3)
    stream.start_mark(origin + w + 2)
    # open: an end, then a later start, closed two beats on
    stream.end_mark(origin + 2 * w + 5)
    stream.start_mark(origin + 2 * w + 9)
    stream.end_mark(origin + 4 * w + 1)
    # none open: a start and an end at one index
    stream.mark(origin + 6 * w + 7, origin + 6 * w + 7)
    schedule = stream.cycles()
    assert [entry["mark_err"] for entry in schedule] == [True, True, False, False, False, False,
                                                         False, False]
    expected = [0] * (8 * w)
    for first, last in ((10, 2 * w + 5), (2 * w + 9, 4 * w + 1), (6 * w + 7, 6 * w + 7)):
        expected[first:last + 1] = [1] * (last - first + 1)
    assert pcs.item_marks(schedule, item["number"]) == expected
    assert schedule[2]["burst_end_idx"] == 5 and schedule[2]["burst_start_idx"] == 9


# the receive and register models
def feed_line(model, build, line, levels, profile_marks, first_edge=10, kind=0):
    """One codeword or block from symbol 0 of a beat, a beat an edge, with burst marks given as
    {beat: fields}. Returns the edge after the last beat."""
    w, m = build.w, build.m
    beats = -(-len(line) // w)
    for number in range(beats):
        hard = list(line[number * w:(number + 1) * w])
        level = list(levels[number * w * m:(number + 1) * w * m])
        level += [7] * (w * m - len(level))
        hard += [0] * (w - len(hard))
        model.beat(first_edge + number, hard, level, sop=number == 0, kind=kind,
                   marks=profile_marks.get(number))
    return first_edge + beats


@pytest.mark.parametrize("name", ["large", "small"])
def test_rx_model_block_with_burst(name):
    """A 2-way block with a line burst of 2·2t symbols is corrected with its erasures and
    reports ers_used for both codewords, and a second block with a burst of one symbol too many
    drops them."""
    build = BUILDS[name]
    rng = np.random.default_rng(81)
    w, t = build.w, 16
    n = 11 * w
    profile = Profile(n, n - 2 * t, t, ilv=1, ers_max=2 * t, tag=3)
    code = RsCode(build, profile)
    model = RxModel(build, profile)
    edge = 10
    for length, used in ((4 * t, True), (4 * t + 2, False)):
        words = [codeword(code, rng) for _ in range(2)]
        line = interleave(words)
        first = 3 * w + 5
        received = list(line)
        for q in range(first, first + length):
            received[q] ^= int(rng.integers(1, build.order))
        last = first + length - 1
        marks = {first // w: dict(burst_start=1, burst_start_idx=first % w)}
        marks.setdefault(last // w, {}).update(burst_end=1, burst_end_idx=last % w)
        edge = feed_line(model, build, received, [7] * (2 * n * build.m), marks, edge) + 2
    model.finish(edge)
    outs = [out for out in model.outputs() if out.tuser["eop"]]
    assert len(outs) == 2
    for out, used in zip(outs, (True, False)):
        tuser = out.tuser
        assert tuser["ers_used"] == tuser["slot1_ers_used"] == int(used)
        assert tuser["ers_drop"] == tuser["slot1_ers_drop"] == int(not used)
        assert tuser["uncorr"] == tuser["slot1_uncorr"] == int(not used)
        assert not tuser["slot2_ers_used"] and not tuser["slot3_ers_drop"] and not tuser["mark_err"]
    reports = model.codewords()
    assert reports[0]["released"] == deinterleave(reports[0]["received"], 1)[0] or reports[0]["corr_cnt"]
    assert all(r["plan"].rho == 2 * t for r in reports[:2])

    # the register model counts both flags and clears them with bits 8 and 9
    reg = RegModel(build)
    for out in model.outputs():
        reg.release(out)
    assert reg.counter("ers") == 2 and reg.counter("ers_drop") == 2
    reg.write(regmap.CNT_CLEAR, 1 << 8)
    assert reg.counter("ers") == 0 and reg.counter("ers_drop") == 2
    reg.write(regmap.CNT_CLEAR, 1 << 9)
    assert reg.counter("ers_drop") == 0 and reg.read(regmap.IRQ_STATUS)[0] == regmap.IRQ_UNCORR


def test_rx_model_marks_without_ers_max():
    """Under ers_max 0 the marks change nothing but the marker errors, and rst_n closes a burst."""
    build = BUILDS["small"]
    rng = np.random.default_rng(82)
    w, t = build.w, 8
    n = 11 * w
    profile = Profile(n, n - 2 * t, t, tag=1)
    code = RsCode(build, profile)
    word = codeword(code, rng)
    received = list(word)
    for j in range(20, 26):
        received[j] ^= 1
    levels = [7] * (n * build.m)
    marks = {1: dict(burst_start=1, burst_start_idx=4), 2: dict(burst_end=1, burst_end_idx=2),
             3: dict(burst_end=1, burst_end_idx=9)}
    model = RxModel(build, profile)
    edge = feed_line(model, build, received, levels, marks)
    plain = RxModel(build, profile)
    feed_line(plain, build, received, levels, {})
    model.finish(edge + 2)
    plain.finish(edge + 2)
    for mine, other in zip(model.outputs(), plain.outputs()):
        assert mine.data == other.data
        assert dict(mine.tuser, mark_err=0) == other.tuser
    assert [out.tuser["mark_err"] for out in model.outputs()][:4] == [0, 0, 0, 1]

    # a burst open at rst_n is closed, so an end mark after it is a marker error
    model.beat(edge + 5, [0] * w, [7] * (w * build.m), marks=dict(burst_start=1, burst_start_idx=3))
    model.reset(edge + 7)
    model.release(edge + 12)
    model.beat(edge + 13, [0] * w, [7] * (w * build.m), marks=dict(burst_end=1, burst_end_idx=3))
    assert model.outputs()[-1].tuser["mark_err"] == 1

    reg = RegModel(build)
    reg.write(regmap.IRQ_ENABLE, 0x1F)
    for out in model.outputs():
        reg.release(out)
    assert reg.read(regmap.IRQ_STATUS)[0] == regmap.IRQ_MARKER and reg.irq()
    assert reg.counter("ers") == reg.counter("ers_drop") == 0


def test_rx_model_header_marks():
    build = BUILDS["small"]
    profile = Profile(11 * build.w, 11 * build.w - 8, 4, tag=1, ers_max=4)
    model = RxModel(build, profile)
    hard = list(range(build.w))
    levels = [6] * (build.w * build.m)
    out = model._beats
    model.beat(10, hard, levels, marks=dict(burst_start=1, burst_start_idx=2, burst_end=1,
                                             burst_end_idx=3))
    assert out[-1].marks == [0, 0, 1, 1] + [0] * (build.w - 4)
    zeroed = header_levels(hard, levels, out[-1].marks, build.m, 4)
    assert [CONFIDENCE[v] for v in zeroed[2 * build.m:4 * build.m]] == [0] * (2 * build.m)
    assert zeroed[:2 * build.m] == levels[:2 * build.m]


def test_register_model_erasure_fields():
    build = BUILDS["large"]
    reg = RegModel(build)
    assert reg.read(regmap.BUILD)[0] >> 24 & 7 == 4
    assert reg.read(regmap.CNT_ERS) == (0, False) and reg.read(regmap.CNT_ERS_DROP) == (0, False)
    profile = Profile(544, 514, 15, ers_max=30, tag=9)
    reg.write(regmap.PROF_NK, profile.nk_word())
    reg.write(regmap.PROF_CTL, profile.ctl_word())
    assert reg.read(regmap.PROF_NK)[0] >> 26 == 30
    assert reg.write(regmap.COMMIT, 1) is False and reg.committed("rx").ers_max == 30
    reg.write(regmap.PROF_NK, Profile(544, 514, 15, ers_max=31).nk_word())
    assert reg.write(regmap.COMMIT, 3) is True and reg.committed("rx").ers_max == 30
    reg.write(regmap.IRQ_ENABLE, 0xFFFF_FFFF)
    assert reg.read(regmap.IRQ_ENABLE)[0] == 0x1F
