from dataclasses import dataclass, field

import numpy as np

from .channel import bit_confidence, levels_for


@dataclass
class Candidate:
    pattern: int
    score: int
    word: list
    flipped: list
    corrected: list


@dataclass
class ChaseResult:
    ok: bool
    word: list
    changed: int
    positions: list = field(default_factory=list)
    pattern: int = 0
    score: int = 0
    lrs: list = field(default_factory=list)
    second: list = field(default_factory=list)
    decodes: int = 0
    candidates: list = field(default_factory=list)


def symbol_confidences(levels, m):
    return bit_confidence(levels).reshape(-1, m).min(axis=1)


def second_best(hard, levels, m):
    """Each hard symbol with its least-confident bit inverted, the lowest bit on a tie."""
    weakest = bit_confidence(levels).reshape(-1, m).argmin(axis=1)
    return (np.asarray(hard, dtype=np.int64) ^ (1 << weakest)).tolist()


def least_reliable(confidences, eta):
    return np.argsort(np.asarray(confidences), kind="stable")[:eta].tolist()


def chase_decode(code, received, levels, eta, exhaustive=False):
    """Chase decode of a word whose hard decode failed.

    With exhaustive set, every pattern is decoded and every candidate is listed. Otherwise a
    pattern is skipped once its flipped symbols alone cost at least the best score so far, as it
    can no longer win.
    """
    m = code.build.m
    received = [int(s) for s in received]
    levels = np.asarray(levels, dtype=np.int64)
    if len(received) != code.n or levels.size != code.n * m:
        raise ValueError(f"a codeword holds {code.n} symbols and {code.n * m} levels")
    eta = min(eta, code.n)
    confidence = symbol_confidences(levels, m).tolist()
    lrs = least_reliable(confidence, eta)
    second = second_best([received[j] for j in lrs], levels.reshape(-1, m)[lrs], m) if lrs else []

    best = None
    decodes = 0
    candidates = []
    for pattern in range(1, 1 << eta):
        bits = [i for i in range(eta) if pattern >> i & 1]
        floor = sum(confidence[lrs[i]] for i in bits)
        if best is not None and not exhaustive and floor >= best.score:
            continue

        test = list(received)
        for i in bits:
            test[lrs[i]] = second[i]
        result = code.decode(test)
        decodes += 1
        if not result.ok:
            continue

        # flipped and corrected positions count once each
        flipped = [lrs[i] for i in bits]
        corrected = list(result.positions)
        score = sum(confidence[j] for j in set(flipped) | set(corrected))
        candidate = Candidate(pattern, score, result.word, flipped, corrected)
        if exhaustive:
            candidates.append(candidate)
        if best is None or score < best.score:
            best = candidate

    if best is None:
        return ChaseResult(False, received, 0, lrs=lrs, second=second, decodes=decodes,
                           candidates=candidates)
    positions = [j for j in range(code.n) if best.word[j] != received[j]]
    return ChaseResult(True, list(best.word), len(positions), positions, best.pattern, best.score,
                       lrs, second, decodes, candidates)


@dataclass
class ErasureChaseResult(ChaseResult):
    erasures: list = field(default_factory=list)
    used: bool = False


def lrs_lists(confidence, marks, eta):
    """The eta least reliable unmarked symbols and the eta least reliable marked ones."""
    order = sorted(range(len(confidence)), key=lambda j: (confidence[j], j))
    unmarked = [j for j in order if not marks[j]][:eta]
    marked = [j for j in order if marks[j]][:eta]
    return unmarked, marked


def lrs_choice(confidence, marks, eta, used):
    """The list a codeword's Chase decode takes at its end."""
    unmarked, marked = lrs_lists(confidence, marks, eta)
    if used:
        return unmarked
    return sorted(unmarked + marked, key=lambda j: (confidence[j], j))[:eta]



def chase_erasures(code, received, levels, eta, marks, used, exhaustive=False):
    """Chase decode of a word with mark bits whose errors-and-erasures hard decode failed.

    With the erasures used, the flips come from the unmarked symbols, each flip enters the
    Forney syndromes as its own syndromes times Gamma, and erasures cost nothing in the score.
    Otherwise the word is decoded as if it carried no marks, on its stored confidences.
    """
    m = code.build.m
    received = [int(s) for s in received]
    levels = np.asarray(levels, dtype=np.int64)
    if len(received) != code.n or levels.size != code.n * m or len(marks) != code.n:
        raise ValueError(f"a codeword holds {code.n} symbols, {code.n * m} levels and {code.n} marks")
    eta = min(eta, code.n)
    confidence = symbol_confidences(levels, m).tolist()
    erasures = [j for j, bit in enumerate(marks) if bit] if used else []
    lrs = lrs_choice(confidence, marks, eta, used)
    second = second_best([received[j] for j in lrs], levels.reshape(-1, m)[lrs], m) if lrs else []

    # context of the codeword
    gamma = code.erasure_locator(erasures)
    forney = code.forney_syndromes(code.syndromes(received), gamma)
    steps = [code.forney_syndromes(code.flip_syndromes(j, received[j] ^ s), gamma)
             for j, s in zip(lrs, second)]

    best = None
    decodes = 0
    candidates = []
    for pattern in range(1, 1 << len(lrs)):
        bits = [i for i in range(len(lrs)) if pattern >> i & 1]
        floor = sum(confidence[lrs[i]] for i in bits)
        if best is not None and not exhaustive and floor >= best.score:
            continue

        test = list(received)
        shifted = list(forney)
        for i in bits:
            test[lrs[i]] = second[i]
            shifted = [a ^ b for a, b in zip(shifted, steps[i])]
        result = code.solve(test, shifted, gamma, erasures)
        decodes += 1
        if not result.ok:
            continue

        flipped = [lrs[i] for i in bits]
        score = sum(confidence[j] for j in set(flipped) | set(result.errors))
        candidate = Candidate(pattern, score, result.word, flipped, list(result.errors))
        if exhaustive:
            candidates.append(candidate)
        if best is None or score < best.score:
            best = candidate

    context = dict(lrs=lrs, second=second, decodes=decodes, candidates=candidates,
                   erasures=erasures, used=used)
    if best is None:
        return ErasureChaseResult(False, received, 0, **context)
    positions = [j for j in range(code.n) if best.word[j] != received[j]]
    return ErasureChaseResult(True, list(best.word), len(positions), positions, best.pattern,
                              best.score, **context)


# stimulus
def confidence_rows(count, m, rng=None, low=1):
    """Per-bit confidences, random from low to 3 with a generator, else all 3."""
    if rng is None:
        return np.full((count, m), 3, dtype=np.int64)
    return rng.integers(low, 4, (count, m))


def soft_word(code, word, rng, hard=0, extra=0, twisted=0, decoys=0):
    """Received word and levels around a codeword.

    Hard errors take random values on bits of confidence 1 to 3. An extra error inverts one bit
    that alone has confidence 0, so its second-best symbol is the sent one. A twisted error
    inverts two bits and only one of them has confidence 0. Decoys are correct symbols with one
    bit at confidence 0. Every other bit has a random confidence from 1 to 3.
    """
    m, order = code.build.m, code.build.order
    counts = (hard, extra, twisted, decoys)
    chosen = rng.choice(code.n, sum(counts), replace=False).tolist()
    groups, start = [], 0
    for count in counts:
        groups.append(chosen[start:start + count])
        start += count
    received = [int(s) for s in word]
    confidence = confidence_rows(code.n, m, rng)
    for j in groups[0]:
        received[j] ^= int(rng.integers(1, order))
    for j in groups[1]:
        bit = int(rng.integers(m))
        received[j] ^= 1 << bit
        confidence[j, bit] = 0
    for j in groups[2]:
        first, second = rng.choice(m, 2, replace=False).tolist()
        received[j] ^= 1 << first | 1 << second
        confidence[j, first] = 0
    for j in groups[3]:
        confidence[j, int(rng.integers(m))] = 0
    return received, levels_for(received, m, confidence.reshape(-1))


def rival(code, word, rng):
    """A second codeword at distance 2t + 2, differing by one in two message symbols (a < b)."""
    while True:
        a, b = sorted(rng.choice(code.k, 2, replace=False).tolist())
        message = [0] * code.k
        message[a] = message[b] = 1
        difference = code.encode(message)
        if all(difference[code.k:]):
            return [x ^ d for x, d in zip(word, difference)], difference, a, b


def split_word(code, first, second, difference, a, b, rng, confidence):
    """Received word at distance t + 1 from both codewords, equal to `second` on a and on half of
    the parity symbols and to `first` elsewhere. Bit 0 of a and of b carries confidence 0, so
    flipping a leads towards `first` and flipping b towards `second`. `confidence` gives the
    symbol confidence of the parity symbols that follow `second` and then of those that follow
    `first`, in ascending position order. Returns the word, levels and the two parity groups."""
    m, t = code.build.m, code.t
    parity = list(range(code.k, code.n))
    towards_second = sorted(rng.choice(parity, t, replace=False).tolist())
    towards_first = [j for j in parity if j not in towards_second]
    received = list(first)
    for j in [a] + towards_second:
        received[j] = second[j]
    rows = confidence_rows(code.n, m)
    rows[a, 0] = rows[b, 0] = 0
    for j, value in zip(towards_second + towards_first, confidence):
        # the weak bit is never the one that turns the symbol into either codeword
        bits = [i for i in range(m) if difference[j] != 1 << i]
        rows[j, bits[int(rng.integers(len(bits)))]] = value
    return received, levels_for(received, m, rows.reshape(-1)), towards_second, towards_first
