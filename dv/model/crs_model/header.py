from dataclasses import dataclass, field
from fractions import Fraction

import numba
import numpy as np

from .header_codes import MODES, split_levels

RECEIVED, VALID, LOW_CONFIDENCE, FAILURE = range(4)
FLAGS = ("received", "valid", "low_confidence", "failure")

MAX_SEQUENCES = 16
MAX_STATE_BITS = 24
MAX_WORD_BITS = 384
GLOBAL_LIMIT = 4096

# 20 cycles of the large-build search window go to the start, the stop decision and the
# selection and return of the winning path, the rest to search steps
SEARCH_CYCLES = 780
SEARCH_OVERHEAD = 20
STEP_LIMIT = SEARCH_CYCLES - SEARCH_OVERHEAD
TABLE_MIN, TABLE_MAX = -128, 127
DELTA_T_MAX = 64


@dataclass(frozen=True)
class HeaderSettings:
    """One bank of header search settings.

    table holds the bit metric at index 2*confidence + disagree.
    """

    limits: tuple
    delta_t: int
    bias: int
    table: tuple
    step_limit: int = STEP_LIMIT
    mode: str = "hybrid"
    global_limit: int = GLOBAL_LIMIT

    @property
    def sequences(self):
        return len(self.limits)

    @classmethod
    def uniform(cls, sequences, limit, **kwargs):
        return cls(limits=(int(limit),) * sequences, **kwargs)

    def agree(self, confidence):
        return self.table[2 * confidence]

    def disagree(self, confidence):
        return self.table[2 * confidence + 1]


def zero_agree(settings):
    return all(settings.agree(c) == 0 for c in range(4))


def steps_per_extension(settings, info_bits):
    """Worst-case search steps charged to one extension."""
    if zero_agree(settings):
        return Fraction(8, 3) + Fraction(1, info_bits)
    leaf = 1 if max(settings.agree(c) for c in range(4)) > 0 else 0
    return Fraction(4 + leaf)


def extension_budget(settings, info_bits, step_limit=None):
    """Extensions a context always completes within the step limit (P)."""
    if step_limit is None:
        step_limit = settings.step_limit
    spare = 0 if zero_agree(settings) else 1
    return int((step_limit - spare) // steps_per_extension(settings, info_bits))


def check_settings(settings, code):
    """Bank check rules. Returns the list of violations, empty when the bank is legal."""
    errors = []
    count = settings.sequences
    if not 1 <= count <= MAX_SEQUENCES:
        errors.append(f"{count} sequences, 1 to {MAX_SEQUENCES} allowed")
    if settings.mode not in MODES:
        errors.append(f"unknown permutation mode {settings.mode!r}")
    delta_t = settings.delta_t
    if not 1 <= delta_t <= DELTA_T_MAX or delta_t & (delta_t - 1):
        errors.append(f"delta-T {delta_t} is not a power of two from 1 to {DELTA_T_MAX}")
    if len(settings.table) != 8:
        errors.append("metric table needs 8 entries")
    elif any(not TABLE_MIN <= value <= TABLE_MAX for value in settings.table):
        errors.append("metric table entry outside 8-bit signed range")
    else:
        for c in range(4):
            if settings.agree(c) < settings.disagree(c):
                errors.append(f"confidence {c} prefers the flipped bit")
            if settings.agree(c) < -delta_t:
                errors.append(f"confidence {c} agree metric below -delta-T")
    if not 1 <= settings.step_limit <= STEP_LIMIT:
        errors.append(f"step limit {settings.step_limit} outside 1 to {STEP_LIMIT}")
    if settings.global_limit != GLOBAL_LIMIT:
        errors.append(f"global limit is fixed at {GLOBAL_LIMIT}")
    if not errors:
        budget = extension_budget(settings, code.info_bits)
        for y, limit in enumerate(settings.limits):
            if not 1 <= limit <= budget:
                errors.append(f"L{y} = {limit} outside 1 to P = {budget}")
        if sum(settings.limits) > GLOBAL_LIMIT:
            errors.append(f"sum of limits {sum(settings.limits)} above {GLOBAL_LIMIT}")
    if code.parity_bits > MAX_STATE_BITS or code.bits > MAX_WORD_BITS:
        errors.append(f"RS({code.n}, {code.k}) exceeds the trellis or word size")
    if settings.mode in MODES and count > len(code.mode_indices(settings.mode)):
        errors.append(f"{count} sequences but only {len(code.mode_indices(settings.mode))} "
                      "permutations")
    return errors


@dataclass
class HeaderResult:
    word: np.ndarray
    mask: np.ndarray
    flag: int
    sequence: int
    permutation: int
    metric: int
    ranking: np.ndarray
    extensions: np.ndarray
    steps: np.ndarray
    cycles: int
    flag_name: str = field(init=False)

    def __post_init__(self):
        self.flag_name = FLAGS[self.flag]


def rank_permutations(code, confidence, mode, count):
    """Best count permutations by information-block confidence, lower index first on ties."""
    indices = code.mode_indices(mode)
    info = code.permutations[indices][:, :code.info_bits]
    confidence = np.asarray(confidence, dtype=np.int64)
    totals = confidence[..., info].sum(axis=-1)
    order = np.argsort(-totals, axis=-1, kind="stable")[..., :count]
    return indices[order], np.take_along_axis(totals, order, axis=-1)


@numba.njit(cache=True)
def _search(hard, conf, active, columns, info_bits, table, delta_t, bias, limits, step_limit,
            global_limit, flag, winner, metric, word, extensions, steps, cycles, found, best_metric,
            passed):
    words, sequences, bits = hard.shape
    parity_bits = bits - info_bits
    depth = np.zeros(sequences, np.int64)
    lam = np.zeros((sequences, info_bits + 1), np.int64)
    threshold = np.zeros(sequences, np.int64)
    pending = np.zeros(sequences, np.int64)
    taken = np.zeros((sequences, info_bits), np.int64)
    state = np.zeros(sequences, np.int64)
    done = np.zeros(sequences, np.bool_)
    valid = np.zeros(sequences, np.bool_)
    has_best = np.zeros(sequences, np.bool_)
    best = np.zeros(sequences, np.int64)
    best_path = np.zeros((sequences, bits), np.uint8)

    for w in range(words):
        if not active[w]:
            flag[w] = 0
            winner[w] = -1
            continue

        # context reset
        for y in range(sequences):
            depth[y] = 0
            lam[y, 0] = 0
            threshold[y] = 0
            pending[y] = 0
            state[y] = 0
            done[y] = False
            valid[y] = False
            has_best[y] = False
            best[y] = 0
            extensions[w, y] = 0
            steps[w, y] = 0
        granted = 0
        spent = False
        cycle = 0
        chosen = -1

        while True:
            for y in range(sequences):
                if done[y]:
                    continue
                l = depth[y]
                t = threshold[y]

                # path update and decision rule
                if l == info_bits and pending[y] == 0:
                    full = lam[y, l]
                    s = state[y]
                    for j in range(parity_bits):
                        b = info_bits + j
                        differs = ((s >> j) & 1) != hard[w, y, b]
                        full += table[2 * conf[w, y, b] + differs]
                    if not has_best[y] or full > best[y]:
                        has_best[y] = True
                        best[y] = full
                        for b in range(info_bits):
                            best_path[y, b] = hard[w, y, b] ^ taken[y, b]
                        for j in range(parity_bits):
                            best_path[y, info_bits + j] = (s >> j) & 1
                    if full >= bias:
                        valid[y] = True
                        done[y] = True
                    pending[y] = 2
                    steps[w, y] += 1

                # forward move, better branch first
                elif (l < info_bits and pending[y] < 2
                      and lam[y, l] + table[2 * conf[w, y, l] + pending[y]] >= t):
                    if extensions[w, y] >= limits[y]:
                        done[y] = True
                        continue
                    if granted >= global_limit:
                        done[y] = True
                        spent = True
                        continue
                    granted += 1
                    extensions[w, y] += 1
                    branch = pending[y]
                    step_metric = lam[y, l] + table[2 * conf[w, y, l] + branch]
                    lam[y, l + 1] = step_metric
                    taken[y, l] = branch
                    if hard[w, y, l] ^ branch:
                        state[y] ^= columns[l]
                    if lam[y, l] < t + delta_t:
                        threshold[y] = (step_metric // delta_t) * delta_t
                    depth[y] = l + 1
                    pending[y] = 0
                    steps[w, y] += 1

                # backward move
                elif l > 0 and lam[y, l - 1] >= t:
                    l -= 1
                    if hard[w, y, l] ^ taken[y, l]:
                        state[y] ^= columns[l]
                    depth[y] = l
                    pending[y] = taken[y, l] + 1
                    steps[w, y] += 1

                # threshold change, in one step from a rejected leaf to the parent's band
                else:
                    if l == info_bits:
                        threshold[y] = (lam[y, l - 1] // delta_t) * delta_t
                    else:
                        threshold[y] = t - delta_t
                        pending[y] = 0
                    steps[w, y] += 1

                if steps[w, y] >= step_limit:
                    done[y] = True

            cycle += 1
            if spent:
                for y in range(sequences):
                    done[y] = True

            finished = True
            for y in range(sequences):
                if valid[y]:
                    chosen = y
                    break
                if not done[y]:
                    finished = False
                    break
            if chosen >= 0 or finished:
                break

        cycles[w] = cycle
        for y in range(sequences):
            found[w, y] = has_best[y]
            best_metric[w, y] = best[y]
            passed[w, y] = valid[y]
        if chosen >= 0:
            flag[w] = 1
        else:
            for y in range(sequences):
                if has_best[y] and (chosen < 0 or best[y] > best[chosen]):
                    chosen = y
            flag[w] = 2 if chosen >= 0 else 3
        winner[w] = chosen
        if chosen >= 0:
            metric[w] = best[chosen]
            for b in range(bits):
                word[w, b] = best_path[chosen, b]


def decode_batch(code, levels, settings):
    """Decode every row of quantizer levels. Returns a dict of arrays, one entry per word."""
    levels = np.asarray(levels)
    if levels.ndim == 1:
        levels = levels[None, :]
    hard, confidence = split_levels(levels)
    count = len(hard)
    sequences = settings.sequences

    received = code.is_codeword(hard)
    ranking, totals = rank_permutations(code, confidence, settings.mode, sequences)
    rows = np.arange(count)[:, None, None]
    gather = code.permutations[ranking]
    hard_perm = np.ascontiguousarray(hard[rows, gather])
    conf_perm = np.ascontiguousarray(confidence[rows, gather])

    flag = np.zeros(count, np.int64)
    winner = np.full(count, -1, np.int64)
    metric = np.zeros(count, np.int64)
    word_perm = np.zeros((count, code.bits), np.uint8)
    extensions = np.zeros((count, sequences), np.int64)
    steps = np.zeros((count, sequences), np.int64)
    cycles = np.zeros(count, np.int64)
    found = np.zeros((count, sequences), np.bool_)
    best_metric = np.zeros((count, sequences), np.int64)
    passed = np.zeros((count, sequences), np.bool_)
    _search(hard_perm, conf_perm, ~received, code.columns.astype(np.int64), code.info_bits,
            np.asarray(settings.table, np.int64), settings.delta_t, settings.bias,
            np.asarray(settings.limits, np.int64), settings.step_limit, settings.global_limit,
            flag, winner, metric, word_perm, extensions, steps, cycles, found, best_metric, passed)

    # back through the winner's inverse permutation
    word = hard.copy()
    solved = winner >= 0
    permutation = np.full(count, -1, np.int64)
    permutation[solved] = ranking[solved, winner[solved]]
    if solved.any():
        inverse = code.inverse[permutation[solved]]
        word[solved] = np.take_along_axis(word_perm[solved], inverse, axis=1)
    return {
        "word": word, "mask": word ^ hard, "flag": flag, "sequence": winner,
        "permutation": permutation, "metric": metric, "ranking": ranking,
        "ibc": totals, "extensions": extensions, "steps": steps, "cycles": cycles,
        "found": found, "best": best_metric, "passed": passed,
    }


def decode(code, levels, settings):
    out = decode_batch(code, np.asarray(levels)[None, :], settings)
    return HeaderResult(
        word=out["word"][0], mask=out["mask"][0], flag=int(out["flag"][0]),
        sequence=int(out["sequence"][0]), permutation=int(out["permutation"][0]),
        metric=int(out["metric"][0]), ranking=out["ranking"][0],
        extensions=out["extensions"][0], steps=out["steps"][0], cycles=int(out["cycles"][0]))
