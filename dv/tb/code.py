import functools

import galois
import numpy as np


class GaloisCode:
    def __init__(self, m, poly, fcr):
        self.m = m
        self.fcr = fcr
        self.period = (1 << m) - 1
        self.field = galois.GF(1 << m, irreducible_poly=poly, primitive_element=2)
        self.alpha = self.field.primitive_element
        self.exp = (self.alpha ** np.arange(self.period)).view(np.ndarray).astype(np.int64)
        self.log = np.zeros(1 << m, dtype=np.int64)
        self.log[self.exp] = np.arange(self.period)

    @functools.lru_cache(maxsize=None)
    def _rs(self, t):
        return galois.ReedSolomon(self.period, self.period - 2 * t, c=self.fcr, field=self.field)

    @functools.lru_cache(maxsize=None)
    def _root_exponents(self, n, t):
        exponents = np.arange(n - 1, -1, -1)
        roots = np.arange(self.fcr, self.fcr + 2 * t)
        return (roots[:, None] * exponents[None, :]) % self.period

    def encode(self, message, n, k):
        """Systematic codeword of the shortened code, c_0 first."""
        if len(message) != k:
            raise ValueError("message length differs from k")
        return [int(s) for s in self._rs((n - k) // 2).encode(self.field(list(message)))]

    def syndromes(self, word, t):
        # sums of powers from the log tables, far quicker than a product of field matrices
        received = np.asarray(word, dtype=np.int64)
        live = received != 0
        exponents = self._root_exponents(len(received), t)[:, live] + self.log[received[live]]
        return np.bitwise_xor.reduce(self.exp[exponents % self.period], axis=1).tolist()

    def is_codeword(self, word, t):
        return not any(self.syndromes(word, t))

    def add_errors(self, word, positions, rng):
        out = list(word)
        for position in positions:
            out[position] ^= rng.randrange(1, 1 << self.m)
        return out

    def virtual_error_word(self, n, k, rng, virtual, real=0):
        """A received word of length n within t of a full-length codeword that is
        nonzero at `virtual` positions past n; no shortened codeword lies within t."""
        t = (n - k) // 2
        if virtual + real > t or virtual < 1:
            raise ValueError("virtual plus real errors must be 1 to t")
        full_k = self.period - 2 * t
        pad = self.period - n
        message = [rng.randrange(1 << self.m) for _ in range(full_k)]
        for index in range(pad):
            message[index] = 0
        for index in rng.sample(range(pad), virtual):
            message[index] = rng.randrange(1, 1 << self.m)
        full = [int(s) for s in self._rs(t).encode(self.field(message))]
        word = full[pad:]
        return self.add_errors(word, rng.sample(range(n), real), rng)
