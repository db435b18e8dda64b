import itertools

import numba
import numpy as np

from .header_codes import split_levels


def reliability(confidence):
    """Correlation weight of a quantizer level, |level - 3.5| in half steps."""
    return 2 * np.asarray(confidence, dtype=np.int64) + 1


def cost(words, hard, weights):
    """Correlation discrepancy, the summed weights of the bits that differ from the hard word."""
    return ((np.asarray(words) != np.asarray(hard)) * np.asarray(weights)).sum(axis=-1)


def _pack(bits):
    bits = np.asarray(bits, dtype=np.uint64)
    return (bits << np.arange(bits.shape[-1], dtype=np.uint64)).sum(axis=-1, dtype=np.uint64)


@numba.njit(cache=True)
def _popcount(x):
    x = x - ((x >> np.uint64(1)) & np.uint64(0x5555555555555555))
    x = (x & np.uint64(0x3333333333333333)) + ((x >> np.uint64(2)) & np.uint64(0x3333333333333333))
    x = (x + (x >> np.uint64(4))) & np.uint64(0x0F0F0F0F0F0F0F0F)
    return (x * np.uint64(0x0101010101010101)) >> np.uint64(56)


@numba.njit(cache=True)
def _cost(word, hard, masks, classes):
    diff = word ^ hard
    total = 0
    for c in range(4):
        total += classes[c] * np.int64(_popcount(diff & masks[c]))
    return total


@numba.njit(cache=True)
def _search(generator, hard, conf, classes, ml_word, ml_cost, ties, visited):
    words, bits = hard.shape
    rows = generator.shape[0]
    one = np.uint64(1)
    basis = np.zeros(rows, np.uint64)
    pivot = np.zeros(rows, np.int64)
    order_key = np.zeros(bits, np.int64)
    weight = np.zeros(rows, np.int64)
    masks = np.zeros(4, np.uint64)
    index = np.zeros(rows + 1, np.int64)
    stack_word = np.zeros(rows + 1, np.uint64)
    stack_cost = np.zeros(rows + 1, np.int64)

    for w in range(words):
        received = np.uint64(0)
        for c in range(4):
            masks[c] = np.uint64(0)
        for b in range(bits):
            bit = np.uint64(hard[w, b])
            received |= bit << np.uint64(b)
            masks[conf[w, b]] |= one << np.uint64(b)
            # most reliable first, lower position on ties
            order_key[b] = -np.int64(conf[w, b]) * 1024 + b

        # most reliable basis by elimination in reliability order
        for r in range(rows):
            basis[r] = generator[r]
        order = np.argsort(order_key)
        rank = 0
        for position in order:
            if rank == rows:
                break
            bit = one << np.uint64(position)
            found = -1
            for r in range(rank, rows):
                if basis[r] & bit:
                    found = r
                    break
            if found < 0:
                continue
            basis[rank], basis[found] = basis[found], basis[rank]
            for r in range(rows):
                if r != rank and basis[r] & bit:
                    basis[r] ^= basis[rank]
            pivot[rank] = position
            rank += 1

        # cheapest flips first
        for r in range(rows):
            weight[r] = classes[conf[w, pivot[r]]]
        flip_order = np.argsort(weight * 1024 + pivot)
        sorted_basis = basis[flip_order]
        sorted_weight = weight[flip_order]

        start = np.uint64(0)
        for r in range(rows):
            if (received >> np.uint64(pivot[r])) & one:
                start ^= basis[r]
        best = _cost(start, received, masks, classes)
        best_word = start
        count = 1
        seen = 1

        # every flip set on the basis whose own cost can still reach the best
        depth = 0
        index[0] = 0
        stack_word[0] = start
        stack_cost[0] = 0
        while depth >= 0:
            i = index[depth]
            if i >= rows or stack_cost[depth] + sorted_weight[i] > best:
                depth -= 1
                continue
            index[depth] = i + 1
            candidate = stack_word[depth] ^ sorted_basis[i]
            flips = stack_cost[depth] + sorted_weight[i]
            total = _cost(candidate, received, masks, classes)
            seen += 1
            if total < best:
                best = total
                best_word = candidate
                count = 1
            elif total == best:
                count += 1
                if candidate < best_word:
                    best_word = candidate
            depth += 1
            index[depth] = i + 1
            stack_word[depth] = candidate
            stack_cost[depth] = flips

        for b in range(bits):
            ml_word[w, b] = (best_word >> np.uint64(b)) & one
        ml_cost[w] = best
        ties[w] = count
        visited[w] = seen


def ml_decode(code, levels):
    """Exact ML codeword of the binary image under the correlation discrepancy.

    Among equal-cost codewords the one with the smallest packed value (bit b weighs 2^b) is
    returned, with the number of codewords sharing the optimum in ties.
    """
    if code.bits > 64:
        raise ValueError("the exact search packs a word into 64 bits")
    levels = np.asarray(levels)
    if levels.ndim == 1:
        levels = levels[None, :]
    hard, confidence = split_levels(levels)
    count = len(hard)
    word = np.zeros((count, code.bits), np.uint8)
    best = np.zeros(count, np.int64)
    ties = np.zeros(count, np.int64)
    visited = np.zeros(count, np.int64)
    _search(_pack(code.G), np.ascontiguousarray(hard), np.ascontiguousarray(confidence),
            reliability(np.arange(4)), word, best, ties, visited)
    return {"word": word, "cost": best, "ties": ties, "visited": visited}


def codewords(code):
    """Every codeword of the binary image, for codes with few message bits."""
    messages = np.array(list(itertools.product((0, 1), repeat=code.info_bits)), dtype=np.int64)
    return code.encode(messages)


def brute_force(code, levels, book=None):
    """Reference ML by scoring every codeword, with the same tie rule as ml_decode."""
    if book is None:
        book = codewords(code)
    hard, confidence = split_levels(levels)
    costs = cost(book, hard, reliability(confidence))
    best = costs.min()
    winners = book[costs == best]
    packed = _pack(winners)
    return {"word": winners[np.argmin(packed)], "cost": int(best), "ties": len(winners)}
