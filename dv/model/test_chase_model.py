import functools
import time

import galois
import numpy as np
import pytest

from crs_model import Build, LATENCY, Profile, RsCode, RxModel, chase_decode, pcs
from crs_model.chase import rival, soft_word, split_word

BUILDS = {"large": Build.large(), "small": Build.small()}
CONFIDENCE = (3, 2, 1, 0, 0, 1, 2, 3)


@functools.lru_cache(maxsize=None)
def reference_code(m, poly, fcr, t):
    # the same compile mode as test_model.py, because galois shares one class per field
    field = galois.GF(2 ** m, irreducible_poly=poly, primitive_element=2, compile="python-calculate")
    period = 2 ** m - 1
    return galois.ReedSolomon(period, period - 2 * t, c=fcr, field=field)


def reference_decode(build, t, word):
    """Bounded-distance decode of the shortened code with galois, None on a failure."""
    reference = reference_code(build.m, build.poly, build.fcr, t)
    pad = build.period - len(word)
    padded = reference.field([0] * pad + list(word))
    decoded, found = reference.decode(padded, output="codeword", errors=True)
    if found < 0:
        return None
    decoded = [int(s) for s in decoded]
    if any(decoded[:pad]) or reference.detect(reference.field(decoded)):
        return None
    decoded = decoded[pad:]
    if sum(a != b for a, b in zip(decoded, word)) > t:
        return None
    return decoded


def reference_chase(build, t, received, levels, eta):
    """Every pattern decoded by galois; returns the candidates as (pattern, score, word)."""
    m = build.m
    confidence = [min(CONFIDENCE[levels[j * m + i]] for i in range(m)) for j in range(len(received))]
    lrs = sorted(range(len(received)), key=lambda j: (confidence[j], j))[:eta]
    second = []
    for j in lrs:
        bits = [CONFIDENCE[levels[j * m + i]] for i in range(m)]
        second.append(received[j] ^ (1 << bits.index(min(bits))))
    candidates = []
    for pattern in range(1, 1 << eta):
        test = list(received)
        flipped = set()
        for i in range(eta):
            if pattern >> i & 1:
                test[lrs[i]] = second[i]
                flipped.add(lrs[i])
        decoded = reference_decode(build, t, test)
        if decoded is None:
            continue
        touched = flipped | {j for j in range(len(test)) if decoded[j] != test[j]}
        candidates.append((pattern, sum(confidence[j] for j in touched), decoded))
    return lrs, second, candidates


def winner(candidates):
    return min(candidates, key=lambda c: (c[1], c[0])) if candidates else None


def codeword(code, rng):
    return code.encode(rng.integers(0, code.build.order, code.k).tolist())


def check_against_reference(build, code, eta, received, levels):
    lrs, second, candidates = reference_chase(build, code.t, received, levels, eta)
    pruned = chase_decode(code, received, levels, eta)
    full = chase_decode(code, received, levels, eta, exhaustive=True)
    assert pruned.lrs == full.lrs == lrs
    assert pruned.second == full.second == second
    assert [(c.pattern, c.score, c.word) for c in full.candidates] == candidates
    best = winner(candidates)
    for result in (pruned, full):
        if best is None:
            assert not result.ok and result.word == received and result.changed == 0
        else:
            assert result.ok and (result.pattern, result.score, result.word) == best
            assert result.changed == sum(a != b for a, b in zip(best[2], received))
    return candidates


# decoder against a brute-force reference
@pytest.mark.parametrize("name, n, t, eta, cases", [
    ("small", 176, 1, 4, 12), ("small", 255, 3, 4, 8), ("large", 528, 1, 3, 3),
    ("large", 1023, 2, 3, 2)])
def test_brute_force(name, n, t, eta, cases):
    build = BUILDS[name]
    code = RsCode(build, Profile(n, n - 2 * t, t))
    rng = np.random.default_rng(31 + n + t)
    seen = dict(cases=0, candidates=0, ties=0, empty=0)
    while seen["cases"] < cases:
        extra = int(rng.integers(1, eta + 1))
        received, levels = soft_word(code, codeword(code, rng), rng, hard=t, extra=extra,
                                     twisted=int(rng.integers(0, 2)), decoys=int(rng.integers(0, 3)))
        if code.decode(received).ok:
            continue
        candidates = check_against_reference(build, code, eta, received, levels)
        seen["cases"] += 1
        seen["candidates"] += len(candidates)
        scores = [c[1] for c in candidates]
        seen["ties"] += len(set(scores)) < len(scores)
        seen["empty"] += not candidates
    assert seen["candidates"] > seen["cases"]


# constructed cases
def tie_case(build, rng, t, eta, confidence):
    n = 11 * build.w + 3
    code = RsCode(build, Profile(n, n - 2 * t, t))
    first = codeword(code, rng)
    second, difference, a, b = rival(code, first, rng)
    received, levels, towards_second, towards_first = split_word(
        code, first, second, difference, a, b, rng, confidence)
    assert not code.decode(received).ok
    return code, first, second, received, levels, a, b, towards_second


@pytest.mark.parametrize("name", ["large", "small"])
def test_equal_scores(name):
    build = BUILDS[name]
    t, eta = 4, build.eta_max
    rng = np.random.default_rng(41)
    code, first, second, received, levels, a, b, _ = tie_case(build, rng, t, eta, [2] * (2 * t))
    result = chase_decode(code, received, levels, eta, exhaustive=True)
    assert result.lrs[:2] == [a, b]
    scores = {c.pattern: (c.score, c.word) for c in result.candidates}
    assert scores[1] == (2 * t, first) and scores[2] == (2 * t, second)
    assert result.ok and result.pattern == 1 and result.word == first
    assert chase_decode(code, received, levels, eta).word == first

    # one lower confidence behind b, and the higher pattern wins
    confidence = [2] * (2 * t)
    confidence[-1] = 1
    code, first, second, received, levels, a, b, _ = tie_case(build, rng, t, eta, confidence)
    result = chase_decode(code, received, levels, eta)
    assert result.ok and result.pattern == 2 and result.word == second and result.score == 2 * t - 1


@pytest.mark.parametrize("name", ["large", "small"])
def test_correction_on_flipped_symbol(name):
    build = BUILDS[name]
    t, eta = 5, build.eta_max
    rng = np.random.default_rng(43)

    # x, the first symbol towards the rival, is flipped to a wrong value and corrected back
    confidence = [2] + [3] * (t - 1) + [3] * (t - 2) + [2, 2]
    while True:
        code, first, second, received, levels, a, b, towards = tie_case(build, rng, t, eta, confidence)
        result = chase_decode(code, received, levels, eta, exhaustive=True)
        x = towards[0]
        if x in result.lrs:
            break
    bit_x = 1 << result.lrs.index(x)
    found = {c.pattern: c for c in result.candidates}
    overlap = found[1 | bit_x]
    assert x in overlap.flipped and x in overlap.corrected and overlap.word == first
    assert overlap.score == found[1].score == 3 * t - 1
    assert found[2].score == 3 * t - 2 and found[2].word == second
    assert result.pattern == 2 and result.word == second

    # dropping x from the score would have let the overlapping pattern win
    assert overlap.score - 2 < found[2].score
    check_against_reference(build, code, eta, received, levels)


@pytest.mark.parametrize("name", ["large", "small"])
def test_no_candidate(name):
    build = BUILDS[name]
    eta = build.eta_max
    rng = np.random.default_rng(45)
    n, t = 11 * build.w, 8
    code = RsCode(build, Profile(n, n - 2 * t, t))
    received, levels = soft_word(code, codeword(code, rng), rng, hard=t, extra=eta + 1)
    result = chase_decode(code, received, levels, eta)
    assert not result.ok and result.word == received and result.changed == 0
    assert result.decodes == (1 << eta) - 1
    if name == "small":
        check_against_reference(build, code, eta, received, levels)


@pytest.mark.parametrize("name", ["large", "small"])
def test_speed(name):
    """Worst case of a large codeword: every pattern decoded, and no candidate."""
    build = BUILDS[name]
    n, t = build.n_max, 16
    code = RsCode(build, Profile(n, n - 2 * t, t))
    rng = np.random.default_rng(47)
    received, levels = soft_word(code, codeword(code, rng), rng, hard=t, extra=build.eta_max + 1)
    begin = time.perf_counter()
    result = chase_decode(code, received, levels, build.eta_max)
    elapsed = time.perf_counter() - begin
    assert result.decodes == (1 << build.eta_max) - 1 and not result.ok
    assert elapsed < 2.0, f"{elapsed:.2f} s for one codeword"


# receive model
def run_model(build, profile, words, rng, **options):
    stream = pcs.PcsStream(build, rng)
    for received, levels in words:
        stream.add(received, levels)
    schedule = stream.cycles()
    rx = RxModel(build, profile, **options)
    pcs.feed(rx, schedule, first_edge=20)
    return rx, schedule


def released_symbols(rx):
    return [s for out in rx.outputs() for s in out.data]


@pytest.mark.parametrize("name", ["large", "small"])
def test_rx_rescue(name):
    build = BUILDS[name]
    rng = np.random.default_rng(51)
    n, t, eta = 11 * build.w + 7, 16, build.eta_max
    code = RsCode(build, Profile(n, n - 2 * t, t))
    sent = [codeword(code, rng) for _ in range(4)]
    words = [soft_word(code, sent[0], rng, hard=t, extra=eta),
             soft_word(code, sent[1], rng, hard=t - 2),
             soft_word(code, sent[2], rng, hard=t, extra=eta + 1),
             soft_word(code, sent[3], rng, hard=t, extra=1)]
    for soft_en, eta_used in ((1, eta), (0, eta), (1, 0)):
        profile = Profile(n, n - 2 * t, t, eta_used, soft_en, tag=3)
        rx, schedule = run_model(build, profile, words, rng)
        reports = rx.codewords()
        symbols = released_symbols(rx)
        received = [s for item in schedule for s in item["hard"]]
        chase_on = soft_en and eta_used
        for index, report in enumerate(reports):
            assert report["received"] == words[index][0]
            span = slice(index * n, (index + 1) * n)
            if index == 1:
                status = dict(corr_cnt=t - 2, uncorr=0, rescued=0, timeout=0)
                word = sent[1]
            elif chase_on and index != 2:
                status = dict(corr_cnt=t + (eta if index == 0 else 1), uncorr=0, rescued=1, timeout=0)
                word = sent[index]
            else:
                status = dict(corr_cnt=0, uncorr=1, rescued=0, timeout=0)
                word = words[index][0]
            assert {key: report[key] for key in status} == status, (soft_en, eta_used, index)
            assert report["released"] == word and symbols[span] == word
            assert (report["chase"] is not None) == bool(chase_on and index != 1)
            assert report["soft_due"] == bool(soft_en and index != 1)

        # status sits on the beat with the end mark
        ends = [out for out in rx.outputs() if out.tuser["eop"]]
        assert [out.tuser["rescued"] for out in ends] == [r["rescued"] for r in reports]
        assert [out.tuser["corr_cnt"] for out in ends] == [r["corr_cnt"] for r in reports]
        assert symbols[len(sent) * n:] == received[len(sent) * n:]
        assert all(out.edge == 20 + LATENCY + i for i, out in enumerate(rx.outputs()))


@pytest.mark.parametrize("name", ["large", "small"])
def test_rx_check_release(name):
    build = BUILDS[name]
    rng = np.random.default_rng(53)
    n, t, eta = 11 * build.w, 8, build.eta_max
    profile = Profile(n, n - 2 * t, t, eta, 1, tag=5)
    code = RsCode(build, profile)
    sent = [codeword(code, rng) for _ in range(3)]
    words = [soft_word(code, sent[0], rng, hard=t, extra=2), soft_word(code, sent[1], rng, hard=3),
             soft_word(code, sent[2], rng, hard=t, extra=eta + 1)]
    timeout = dict(corr_cnt=0, uncorr=1, rescued=0, timeout=1)
    for allowed in (False, True):
        rx, _ = run_model(build, profile, words, rng, soft_timeouts_allowed=allowed)
        rescued, good, failed = rx.codewords()
        assert rescued["rescued"] and not good["uncorr"] and failed["uncorr"]
        for report in (rescued, good, failed):
            assert rx.check_release(report, report["released"], report) == []
        assert bool(rx.check_release(rescued, rescued["received"], timeout)) != allowed
        assert bool(rx.check_release(failed, failed["received"], timeout)) != allowed
        assert rx.check_release(good, good["received"], timeout)
        assert rx.check_release(rescued, rescued["released"], timeout)
        assert rx.check_release(rescued, rescued["received"], dict(rescued, uncorr=1, rescued=0))
        wrong = list(rescued["released"])
        wrong[0] ^= 1
        assert rx.check_release(rescued, wrong, rescued)
