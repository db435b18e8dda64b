"""Reference Chase decoding of payload codewords, written from the interface specification."""

import sys
from pathlib import Path

import galois
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from crs_model import Build, Profile, RsCode  # noqa: E402


class Field:
    """GF(2^m) with alpha = x, as integer tables taken from galois."""

    def __init__(self, m, poly, fcr):
        self.m = m
        self.fcr = fcr
        self.order = (1 << m) - 1
        self.GF = galois.GF(2**m, irreducible_poly=galois.Poly.Int(poly, field=galois.GF(2)))
        self.alpha = self.GF(2)
        powers = self.alpha ** np.arange(self.order)
        self.exp = np.array([int(v) for v in powers], dtype=np.int64)
        assert len(set(self.exp.tolist())) == self.order, "x is not primitive"
        self.log = np.zeros(self.order + 1, dtype=np.int64)
        self.log[self.exp] = np.arange(self.order)
        self.codes = {}

    def mul(self, a, b):
        if a == 0 or b == 0:
            return 0
        return int(self.exp[(self.log[a] + self.log[b]) % self.order])

    def div(self, a, b):
        assert b != 0
        if a == 0:
            return 0
        return int(self.exp[(self.log[a] - self.log[b]) % self.order])

    def pow(self, exponent):
        return int(self.exp[exponent % self.order])

    def scale_pow(self, value, exponents):
        """value * alpha^e for an array of exponents."""
        if value == 0:
            return np.zeros(len(exponents), dtype=np.int64)
        return self.exp[(self.log[value] + exponents) % self.order]

    def eval_at(self, coeffs, exponents):
        """Polynomial (lowest coefficient first) at the points alpha^e."""
        acc = np.zeros(len(exponents), dtype=np.int64)
        for k, c in enumerate(coeffs):
            if c:
                acc ^= self.scale_pow(c, k * exponents)
        return acc

    # code of a profile
    def generator(self, t):
        """Generator polynomial, highest coefficient first."""
        if t not in self.codes:
            gen = [1]
            for i in range(2 * t):
                root = self.pow(self.fcr + i)
                nxt = gen + [0]
                for j in range(1, len(nxt)):
                    nxt[j] ^= self.mul(root, gen[j - 1])
                gen = nxt
            self.codes[t] = gen
        return self.codes[t]

    def encode(self, message, n, t):
        """Systematic shortened codeword, c_0 first: the message, then the remainder."""
        gen = np.array(self.generator(t)[1:], dtype=np.int64)
        logs = self.log[gen]
        rem = np.zeros(2 * t, dtype=np.int64)
        for symbol in message:
            feedback = int(symbol) ^ int(rem[0])
            rem = np.roll(rem, -1)
            rem[-1] = 0
            if feedback:
                rem ^= np.where(gen != 0, self.exp[(self.log[feedback] + logs) % self.order], 0)
        word = [int(v) for v in message] + [int(v) for v in rem]
        assert len(word) == n and not any(self.syndromes(word, n)[:2 * t]), "encoder"
        return word

    def syndromes(self, word, n, count=32):
        """S_i = r(alpha^(FCR + i)), with r_j the coefficient of x^(n-1-j)."""
        values = np.array(word, dtype=np.int64)
        degrees = np.arange(n - 1, -1, -1, dtype=np.int64)
        keep = values != 0
        logs = self.log[values[keep]]
        degrees = degrees[keep]
        syn = []
        for i in range(count):
            terms = self.exp[(logs + (self.fcr + i) * degrees) % self.order]
            syn.append(int(np.bitwise_xor.reduce(terms)) if len(terms) else 0)
        return syn

    def change_syndromes(self, offset, value, n, count=32):
        """Syndromes of a single change at an offset."""
        exponents = (self.fcr + np.arange(count, dtype=np.int64)) * (n - 1 - offset)
        return self.scale_pow(value, exponents)

    # hard decoding with the rules of the hard decoder
    def berlekamp_massey(self, syn):
        conn = [1]
        prev = [1]
        length = 0
        shift = 1
        prev_disc = 1
        for r in range(len(syn)):
            disc = syn[r]
            for i in range(1, min(length, len(conn) - 1) + 1):
                disc ^= self.mul(conn[i], syn[r - i])
            if disc == 0:
                shift += 1
                continue
            scale = self.div(disc, prev_disc)
            new = conn + [0] * max(0, len(prev) + shift - len(conn))
            for i, c in enumerate(prev):
                new[i + shift] ^= self.mul(scale, c)
            if 2 * length <= r:
                prev = conn
                prev_disc = disc
                length = r + 1 - length
                shift = 1
            else:
                shift += 1
            conn = new
        return conn, length

    def hard_decode(self, syn, n, t):
        """Corrections [(offset, value)] of the unique codeword within t errors, or None."""
        syn = [int(s) for s in syn[:2 * t]]
        if not any(syn):
            return []
        lam, length = self.berlekamp_massey(syn)
        nonzero = [k for k, c in enumerate(lam) if c]
        if length > t or not nonzero or nonzero[-1] != length:
            return None
        offsets = np.arange(n, dtype=np.int64)
        # location of offset j is alpha^(n-1-j), evaluated at its inverse
        at = self.eval_at(lam, offsets - (n - 1))
        roots = [int(j) for j in np.nonzero(at == 0)[0]]
        if len(roots) != length:
            return None
        omega = []
        for k in range(2 * t):
            acc = 0
            for i in range(min(k, len(lam) - 1) + 1):
                acc ^= self.mul(lam[i], syn[k - i])
            omega.append(acc)
        deriv = [lam[k] if k % 2 else 0 for k in range(1, len(lam))]
        result = []
        for j in roots:
            inv_exp = np.array([j - (n - 1)], dtype=np.int64)
            num = int(self.eval_at(omega, inv_exp)[0])
            den = int(self.eval_at(deriv, inv_exp)[0])
            if den == 0:
                return None
            value = self.mul(self.pow((n - 1 - j) * (1 - self.fcr)), self.div(num, den))
            if value == 0:
                return None
            result.append((j, value))
        return sorted(result)


def least_reliable(conf, count):
    """Offsets of the count lowest confidences, the earlier symbol first among equals."""
    return sorted(range(len(conf)), key=lambda j: (conf[j], j))[:count]


def chase(field, recv, second, conf, n, t, eta):
    """Winning candidate as (pattern, score, net changes), or None when no pattern decodes."""
    syn = field.syndromes(recv, n)
    lrs = least_reliable(conf, eta)
    delta = {j: recv[j] ^ second[j] for j in lrs}
    change = {j: field.change_syndromes(j, delta[j], n) for j in lrs}
    best = None
    for pattern in range(1, 1 << eta):
        flips = [lrs[i] for i in range(eta) if (pattern >> i) & 1]
        test = np.array(syn, dtype=np.int64)
        for j in flips:
            test ^= change[j]
        corrections = field.hard_decode(test, n, t)
        if corrections is None:
            continue
        union = set(flips) | {j for j, _ in corrections}
        score = sum(conf[j] for j in union)
        if best is None or score < best[1]:
            best = (pattern, score, flips, corrections)
    if best is None:
        return None
    pattern, score, flips, corrections = best
    final = list(recv)
    for j in flips:
        final[j] = second[j]
    for j, value in corrections:
        final[j] ^= value
    assert not any(field.syndromes(final, n)[:2 * t]), "winner is not a codeword"
    net = [(j, recv[j] ^ final[j]) for j in range(n) if recv[j] != final[j]]
    return pattern, score, net


class ErasureCodes:
    """Codes of the transaction-level model, for decodes that use erasures."""

    def __init__(self, m, poly, fcr, width, n_max, eta_max):
        self.build = Build(m, width, n_max, eta_max, poly, fcr)
        self.codes = {}

    def code(self, n, t):
        if (n, t) not in self.codes:
            self.codes[n, t] = RsCode(self.build, Profile(n, n - 2 * t, t))
        return self.codes[n, t]


def chase_marked(code, recv, second, conf, lrs, erasures):
    """Chase decode with the codeword's erasures, on a given least-reliable list.

    Every pattern is solved by the model's errata decoder from the Forney syndromes shifted by
    the flips, and erasures cost nothing in the score. Returns the winner as for chase().
    """
    gamma = code.erasure_locator(erasures)
    forney = code.forney_syndromes(code.syndromes(recv), gamma)
    steps = [code.forney_syndromes(code.flip_syndromes(j, recv[j] ^ second[j]), gamma)
             for j in lrs]
    best = None
    for pattern in range(1, 1 << len(lrs)):
        bits = [i for i in range(len(lrs)) if pattern >> i & 1]
        test = list(recv)
        shifted = list(forney)
        for i in bits:
            test[lrs[i]] = second[lrs[i]]
            shifted = [a ^ b for a, b in zip(shifted, steps[i])]
        result = code.solve(test, shifted, gamma, erasures)
        if not result.ok:
            continue
        flips = [lrs[i] for i in bits]
        score = sum(conf[j] for j in set(flips) | set(result.errors))
        if best is None or score < best[1]:
            best = (pattern, score, result.word)
    if best is None:
        return None
    pattern, score, final = best
    net = [(j, recv[j] ^ final[j]) for j in range(len(recv)) if recv[j] != final[j]]
    return pattern, score, net


def erased_root_patterns(code, recv, second, lrs, erasures):
    """Patterns whose locator has a root on an erased symbol and breaks no earlier rule."""
    gamma = code.erasure_locator(erasures)
    forney = code.forney_syndromes(code.syndromes(recv), gamma)
    steps = [code.forney_syndromes(code.flip_syndromes(j, recv[j] ^ second[j]), gamma)
             for j in lrs]
    found = []
    for pattern in range(1, 1 << len(lrs)):
        shifted = list(forney)
        for i in range(len(lrs)):
            if pattern >> i & 1:
                shifted = [a ^ b for a, b in zip(shifted, steps[i])]
        if code.locate(shifted, erasures)[3] == "erased root":
            found.append(pattern)
    return found
