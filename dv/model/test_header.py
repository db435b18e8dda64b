import functools
import itertools
import os
from pathlib import Path

# compiled kernels are cached in the build folder
os.environ.setdefault("NUMBA_CACHE_DIR",
                      str(Path(__file__).resolve().parents[2] / "build" / "header" / "numba"))

import galois
import numpy as np
import pytest

from crs_model import channel
from crs_model.header import (FAILURE, GLOBAL_LIMIT, LOW_CONFIDENCE, RECEIVED, STEP_LIMIT, VALID,
                              HeaderSettings, _search, check_settings, decode, decode_batch,
                              extension_budget, rank_permutations, steps_per_extension)
from crs_model.header_codes import (CODES, CONFIDENCE, HeaderCode, header_code, join_levels,
                                    split_levels, symbol_confidence)
from crs_model.header_ml import brute_force, codewords, cost, ml_decode, reliability

CORRELATION = (0, -1, 0, -3, 0, -5, 0, -7)
BIASED = (0, -3, 1, -9, 1, -16, 1, -24)
NONPOSITIVE = (0, -2, -1, -4, 0, -6, -2, -9)


def settings_for(code, sequences=4, table=CORRELATION, **kwargs):
    kwargs.setdefault("delta_t", 2)
    kwargs.setdefault("bias", -3)
    probe = HeaderSettings(limits=(1,), table=table, **kwargs)
    return HeaderSettings.uniform(sequences, extension_budget(probe, code.info_bits),
                                  table=table, **kwargs)


def noisy(code, count, ebno, seed):
    rng = np.random.default_rng(seed)
    sent = code.encode(rng.integers(0, 2, (count, code.info_bits)))
    _, levels = channel.awgn_levels(sent, ebno, rng, rate=code.k / code.n)
    return sent, levels


@pytest.fixture(scope="module", params=CODES, ids=lambda nk: f"rs{nk[0]}_{nk[1]}")
def code(request):
    return header_code(*request.param)


# code construction

def test_levels_and_confidence():
    levels = np.arange(8)
    hard, confidence = split_levels(levels)
    assert hard.tolist() == [0, 0, 0, 0, 1, 1, 1, 1]
    assert confidence.tolist() == [3, 2, 1, 0, 0, 1, 2, 3]
    assert np.array_equal(confidence, channel.bit_confidence(levels))
    assert np.array_equal(join_levels(hard, confidence), levels)
    assert symbol_confidence(CONFIDENCE[[7, 6, 4, 0, 1, 7]], 3).tolist() == [0, 2]


def test_binary_image(code):
    n, k, m = code.n, code.k, code.m
    assert code.G.shape == (m * k, m * n) and code.H.shape == (m * (n - k), m * n)
    assert not (code.G.astype(int) @ code.H.T % 2).any()
    assert np.linalg.matrix_rank(galois.GF2(code.H)) == m * (n - k)
    assert np.array_equal(code.H[:, m * k:], np.eye(m * (n - k), dtype=np.uint8))
    assert code.field.irreducible_poly == galois.GF(2 ** m).irreducible_poly

    rng = np.random.default_rng(n)
    messages = code.field(rng.integers(0, n + 1, (20, k)))
    symbols = code.rs.encode(messages)
    bits = code.symbols_to_bits(symbols)
    assert code.is_codeword(bits).all()
    assert np.array_equal(code.bits_to_symbols(bits), np.asarray(symbols, dtype=np.int64))
    assert np.array_equal(code.encode(bits[:, :m * k]), bits)


def test_normal_basis(code):
    field, m = code.field, code.m
    conjugates = code.beta ** (2 ** np.arange(m))
    assert np.linalg.matrix_rank(galois.GF2(conjugates.vector())) == m
    values = field.elements
    coords = code.to_coords[np.asarray(values, dtype=np.int64)]
    squared = code.to_coords[np.asarray(values ** 2, dtype=np.int64)]
    assert np.array_equal(squared, np.roll(coords, 1, axis=1))


def test_trellis_columns(code):
    rng = np.random.default_rng(1)
    word = rng.integers(0, 2, code.bits)
    state = 0
    for b in np.flatnonzero(word):
        state ^= int(code.columns[b])
    bits = (state >> np.arange(code.parity_bits)) & 1
    assert np.array_equal(bits, code.syndrome(word))


# permutations

@pytest.mark.parametrize("first_root", [0, 1, 2])
def test_permutations_are_automorphisms(first_root):
    for n, k in CODES[:2]:
        assert HeaderCode(n, k, first_root).check_automorphisms()
    assert header_code(31, 27).check_automorphisms()


def test_permutation_is_shift_of_squared_word(code):
    n, m = code.n, code.m
    field = code.field
    rng = np.random.default_rng(2)
    symbols = code.rs.encode(field(rng.integers(0, n + 1, code.k)))
    cyclic = galois.Poly.Degrees([n, 0], [1, 1], field=field)
    for j, i in [(0, 1), (1, 0), (m - 1, n - 1), (1, 3)]:
        poly = galois.Poly(symbols)
        squared = galois.Poly.Degrees(2 ** j * poly.nonzero_degrees % n,
                                      poly.nonzero_coeffs ** (2 ** j), field=field)
        shifted = (squared * galois.Poly.Degrees([i], [1], field=field)) % cyclic
        expected = np.zeros(n, dtype=np.int64)
        expected[n - 1 - shifted.nonzero_degrees] = np.asarray(shifted.nonzero_coeffs)
        moved = code.permute(code.symbols_to_bits(symbols), code.permutation_index(j, i))
        assert np.array_equal(code.bits_to_symbols(moved), expected)
        assert np.array_equal(code.unpermute(moved, code.permutation_index(j, i)),
                              code.symbols_to_bits(symbols))


def test_mode_sizes_and_keepers(code):
    assert len(code.mode_indices("cyclic")) == code.n
    assert len(code.mode_indices("squaring")) == code.m
    assert len(code.mode_indices("hybrid")) == code.n * code.m
    assert code.systematic_keepers[0] == 0


def test_ranking_ties_take_lower_index(code):
    flat = np.ones(code.bits, dtype=np.int64)
    ranking, totals = rank_permutations(code, flat, "hybrid", 5)
    assert ranking.tolist() == [0, 1, 2, 3, 4]
    rng = np.random.default_rng(3)
    confidence = rng.integers(0, 4, code.bits)
    ranking, totals = rank_permutations(code, confidence, "cyclic", code.n)
    assert (np.diff(totals) <= 0).all()
    for a, b in zip(range(code.n - 1), range(1, code.n)):
        if totals[a] == totals[b]:
            assert ranking[a] < ranking[b]


# exact ML

def test_ml_matches_brute_force_rs7_3():
    code = header_code(7, 3)
    book = codewords(code)
    assert len(book) == 512 and code.is_codeword(book).all()
    rng = np.random.default_rng(4)
    levels = np.concatenate([rng.integers(0, 8, (150, code.bits)),
                             noisy(code, 150, 2.0, 5)[1],
                             rng.integers(3, 5, (50, code.bits))])
    out = ml_decode(code, levels)
    ties = 0
    for row, level in enumerate(levels):
        ref = brute_force(code, level, book)
        assert out["cost"][row] == ref["cost"]
        assert out["ties"][row] == ref["ties"]
        assert np.array_equal(out["word"][row], ref["word"])
        ties += ref["ties"] > 1
    assert ties > 10


def pack(bits):
    bits = np.asarray(bits, dtype=np.uint64)
    return (bits << np.arange(bits.shape[-1], dtype=np.uint64)).sum(axis=-1, dtype=np.uint64)


@functools.lru_cache(maxsize=None)
def information_set_maps(n, k):
    # rows of G_S^-1 G for every set S of k symbols, by batched Gauss-Jordan on packed rows
    code = header_code(n, k)
    m, rows = code.m, code.info_bits
    subsets = np.array(list(itertools.combinations(range(n), k)))
    picks = (subsets[:, :, None] * m + np.arange(m)).reshape(len(subsets), rows)
    left = pack(code.G[:, picks].transpose(1, 0, 2))
    right = np.broadcast_to(pack(code.G), left.shape).copy()
    batch = np.arange(len(subsets))
    one = np.uint64(1)
    for c in range(rows):
        bit = np.uint64(c)
        pivot = c + np.argmax((left[:, c:] >> bit) & one, axis=1)
        for part in (left, right):
            top, chosen = part[batch, c].copy(), part[batch, pivot].copy()
            part[batch, c], part[batch, pivot] = chosen, top
        hit = ((left >> bit) & one).astype(bool)
        hit[:, c] = False
        left ^= np.where(hit, left[:, c:c + 1], np.uint64(0))
        right ^= np.where(hit, right[:, c:c + 1], np.uint64(0))
    assert (left == (one << np.arange(rows, dtype=np.uint64))).all()
    return picks, right


def test_ml_matches_bounded_brute_force_rs15_9():
    # every codeword within n-k symbols of the hard word agrees with it on some k symbols, and
    # a codeword further away costs at least the n-k+1 cheapest symbol flips
    code = header_code(15, 9)
    picks, maps = information_set_maps(15, 9)
    checked = 0
    for ebno, seed in [(4.0, 6), (5.0, 7), (3.0, 8)]:
        _, levels = noisy(code, 25, ebno, seed)
        out = ml_decode(code, levels)
        for row, level in enumerate(levels):
            hard, confidence = split_levels(level)
            weights = reliability(confidence)
            packed = np.bitwise_xor.reduce(np.where(hard[picks] == 1, maps, np.uint64(0)), axis=1)
            packed = np.unique(packed)
            ball = ((packed[:, None] >> np.arange(code.bits, dtype=np.uint64)) & np.uint64(1))
            costs = cost(ball, hard, weights)
            best = costs.min()
            flips = np.sort(weights.reshape(code.n, code.m).min(axis=1))
            if flips[:code.n - code.k + 1].sum() <= best:
                continue
            checked += 1
            assert out["cost"][row] == best
            assert out["ties"][row] == (costs == best).sum()
            assert code.is_codeword(out["word"][row])
    assert checked >= 30


# sequential search

def test_noiseless_words_are_released(code):
    rng = np.random.default_rng(9)
    sent = code.encode(rng.integers(0, 2, (5, code.info_bits)))
    levels = join_levels(sent, rng.integers(0, 4, sent.shape))
    out = decode_batch(code, levels, settings_for(code))
    assert (out["flag"] == RECEIVED).all()
    assert not out["mask"].any() and not out["extensions"].any()


@pytest.mark.parametrize("errors", [1, 2, 3])
def test_few_errors_are_corrected(code, errors):
    # errors inside n-k neighbouring symbols, so one cyclic shift clears the information block
    rng = np.random.default_rng(10 + errors)
    count = 30
    sent = code.encode(rng.integers(0, 2, (count, code.info_bits)))
    confidence = np.full(sent.shape, 3)
    received = sent.copy()
    span = (code.n - code.k) * code.m
    for row in range(count):
        start = rng.integers(code.n) * code.m
        flips = (start + rng.choice(span, errors, replace=False)) % code.bits
        received[row, flips] ^= 1
        confidence[row, flips] = 0
    out = decode_batch(code, join_levels(received, confidence), settings_for(code))
    assert np.array_equal(out["word"], sent)
    assert (out["flag"] == VALID).all() and (out["sequence"] == 0).all()
    assert np.array_equal(out["mask"], sent ^ received)


@pytest.mark.parametrize("size", [(7, 3), (15, 9)], ids=["rs7_3", "rs15_9"])
@pytest.mark.parametrize("errors", [1, 2, 3])
def test_spread_errors_are_searched(size, errors):
    code = header_code(*size)
    rng = np.random.default_rng(30 + errors)
    count = 30
    sent = code.encode(rng.integers(0, 2, (count, code.info_bits)))
    confidence = rng.integers(1, 4, sent.shape)
    received = sent.copy()
    for row in range(count):
        flips = rng.choice(code.bits, errors, replace=False)
        received[row, flips] ^= 1
        confidence[row, flips] = rng.integers(0, 2, errors)
    levels = join_levels(received, confidence)
    out = decode_batch(code, levels, settings_for(code, sequences=min(16, code.n)))
    ml = ml_decode(code, levels)
    assert np.array_equal(out["word"], ml["word"])


@pytest.mark.parametrize("size", [(7, 3), (15, 9)], ids=["rs7_3", "rs15_9"])
def test_noisy_words_mostly_agree_with_ml(size):
    code = header_code(*size)
    _, levels = noisy(code, 300, 4.0, 20)
    out = decode_batch(code, levels, settings_for(code, sequences=min(16, code.n), bias=-3))
    ml = ml_decode(code, levels)
    hard, confidence = split_levels(levels)
    same = code.is_codeword(out["word"]) & (
        cost(out["word"], hard, reliability(confidence)) == ml["cost"])
    assert same.mean() >= 0.95
    valid = out["flag"] == VALID
    assert same[valid].all()


def test_single_word_matches_batch():
    code = header_code(15, 9)
    _, levels = noisy(code, 6, 3.0, 12)
    settings = settings_for(code, sequences=3)
    batch = decode_batch(code, levels, settings)
    for row in range(len(levels)):
        result = decode(code, levels[row], settings)
        assert result.flag == batch["flag"][row]
        assert np.array_equal(result.word, batch["word"][row])
        assert np.array_equal(result.steps, batch["steps"][row])


def test_compiled_search_matches_python():
    code = header_code(7, 3)
    _, levels = noisy(code, 8, 1.0, 13)
    hard, confidence = split_levels(levels)
    settings = HeaderSettings(limits=(40, 25, 60), delta_t=4, bias=2, table=BIASED,
                              step_limit=120)
    ranking, _ = rank_permutations(code, confidence, "hybrid", 3)
    rows = np.arange(len(levels))[:, None, None]
    gather = code.permutations[ranking]
    args = [np.ascontiguousarray(hard[rows, gather]),
            np.ascontiguousarray(confidence[rows, gather]), ~code.is_codeword(hard),
            code.columns.astype(np.int64), code.info_bits, np.array(BIASED, np.int64), 4, 2,
            np.array(settings.limits, np.int64), 120, GLOBAL_LIMIT]
    results = []
    for function in (_search, _search.py_func):
        count = len(levels)
        outputs = [np.zeros(count, np.int64), np.zeros(count, np.int64),
                   np.zeros(count, np.int64), np.zeros((count, code.bits), np.uint8),
                   np.zeros((count, 3), np.int64), np.zeros((count, 3), np.int64),
                   np.zeros(count, np.int64), np.zeros((count, 3), np.bool_),
                   np.zeros((count, 3), np.int64), np.zeros((count, 3), np.bool_)]
        function(*args, *outputs)
        results.append(outputs)
    for compiled, python in zip(*results):
        assert np.array_equal(compiled, python)


@pytest.mark.parametrize("table", [CORRELATION, NONPOSITIVE, BIASED],
                         ids=["zero_agree", "nonpositive", "biased"])
def test_limits_hold(code, table):
    _, levels = noisy(code, 40, 0.0, 14)
    rng = np.random.default_rng(15)
    limits = tuple(int(x) for x in rng.integers(20, 400, 16))
    settings = HeaderSettings(limits=limits, delta_t=4, bias=40, table=table)
    out = decode_batch(code, levels, settings)
    assert (out["flag"] != RECEIVED).all()
    assert (out["extensions"] <= np.array(limits)).all()
    assert (out["steps"] <= STEP_LIMIT).all() and (out["cycles"] <= STEP_LIMIT).all()
    assert (out["cycles"] >= out["steps"].max(axis=1)).all()
    assert (out["cycles"] <= out["steps"].max(axis=1) + 1).all()

    # the budget P is never cut short by the step limit
    bound = steps_per_extension(settings, code.info_bits)
    spare = 0 if table == CORRELATION else 1
    assert (out["steps"] <= out["extensions"] * float(bound) + spare).all()


def test_global_limit_stops_every_context():
    code = header_code(15, 9)
    _, levels = noisy(code, 40, 4.0, 21)
    settings = HeaderSettings.uniform(16, 1000, delta_t=4, bias=40, table=CORRELATION)
    out = decode_batch(code, levels, settings)
    searched = out["flag"] != RECEIVED
    totals = out["extensions"].sum(axis=1)
    assert (totals <= GLOBAL_LIMIT).all()
    assert (totals[searched] == GLOBAL_LIMIT).all()
    assert (out["steps"] < STEP_LIMIT).all()


def test_step_limit_stops_search():
    code = header_code(15, 9)
    _, levels = noisy(code, 20, 0.0, 16)
    settings = HeaderSettings(limits=(4000, 50), delta_t=2, bias=40, table=CORRELATION,
                              step_limit=90)
    out = decode_batch(code, levels, settings)
    assert (out["steps"] <= 90).all() and (out["steps"][:, 0] == 90).all()
    assert (out["extensions"][:, 1] <= 50).all()


def test_failure_without_a_path():
    code = header_code(15, 9)
    _, levels = noisy(code, 10, 0.0, 17)
    settings = HeaderSettings(limits=(10, 10), delta_t=2, bias=0, table=CORRELATION)
    out = decode_batch(code, levels, settings)
    hard, _ = split_levels(levels)
    assert (out["flag"] == FAILURE).all()
    assert np.array_equal(out["word"], hard) and not out["mask"].any()


def test_tie_goes_to_better_ranked_sequence(code):
    # a bias above every path metric forbids valid paths, so each context reports its best
    # updated path and equal metrics must resolve to the lower sequence
    sent, levels = noisy(code, 60, 3.0, 18)
    settings = settings_for(code, sequences=6, bias=1)
    out = decode_batch(code, levels, settings)
    searched = out["flag"] != RECEIVED
    assert (out["flag"][searched] == LOW_CONFIDENCE).all()
    ties = 0
    for row in np.flatnonzero(searched):
        metrics = np.where(out["found"][row], out["best"][row], np.iinfo(np.int64).min)
        assert out["sequence"][row] == np.argmax(metrics)
        ties += (metrics == metrics.max()).sum() > 1
    assert ties > 0


def test_valid_path_of_best_ranked_sequence():
    code = header_code(15, 9)
    _, levels = noisy(code, 300, 3.0, 19)
    out = decode_batch(code, levels, settings_for(code, sequences=8, bias=-6))
    for row in np.flatnonzero(out["flag"] == VALID):
        winner = out["sequence"][row]
        assert out["passed"][row, winner] and not out["passed"][row, :winner].any()
        assert out["metric"][row] >= -6


def test_bank_rules():
    code = header_code(15, 9)
    good = settings_for(code, sequences=16)
    assert check_settings(HeaderSettings.uniform(16, 256, delta_t=2, bias=-3,
                                                 table=CORRELATION), code) == []
    assert extension_budget(good, code.info_bits) == 282
    assert extension_budget(HeaderSettings((1,), 2, 0, BIASED), code.info_bits) == 151
    assert any("sum" in e for e in check_settings(good, code))
    assert any("P =" in e for e in check_settings(
        HeaderSettings.uniform(2, 283, delta_t=2, bias=0, table=CORRELATION), code))
    assert any("power" in e for e in check_settings(
        HeaderSettings.uniform(2, 10, delta_t=3, bias=0, table=CORRELATION), code))
    assert any("flipped" in e for e in check_settings(
        HeaderSettings.uniform(2, 10, delta_t=2, bias=0, table=(0, 1) * 4), code))
