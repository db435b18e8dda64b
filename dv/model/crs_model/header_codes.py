import functools

import galois
import numpy as np

CODES = ((7, 3), (15, 9), (31, 27))
MODES = ("cyclic", "squaring", "hybrid")
CONFIDENCE = np.array([3, 2, 1, 0, 0, 1, 2, 3], dtype=np.uint8)


def split_levels(levels):
    levels = np.asarray(levels, dtype=np.int64)
    return (levels >= 4).astype(np.uint8), CONFIDENCE[levels]


def join_levels(hard, confidence):
    hard = np.asarray(hard, dtype=np.int64)
    confidence = np.asarray(confidence, dtype=np.int64)
    return np.where(hard == 1, 4 + confidence, 3 - confidence)


def symbol_confidence(confidence, m):
    confidence = np.asarray(confidence)
    return confidence.reshape(confidence.shape[:-1] + (-1, m)).min(axis=-1)


class HeaderCode:
    """Full-length RS(n, k) header code and its binary image on a normal basis.

    Symbol t of a word is the coefficient of x^(n-1-t), so the k message symbols lead and the
    code is systematic on bits 0 to m*k-1. Bit q of symbol t sits at t*m + q and is the
    coordinate on beta^(2^q).
    """

    def __init__(self, n, k, first_root=1):
        # pure-python arithmetic, as compiling the JIT kernels costs seconds for a few dozen
        # encodes. galois shares the class, so other users of these small fields run in this
        # mode too.
        field = galois.GF(n + 1, compile="python-calculate")
        m = field.degree
        if n != field.order - 1 or not 0 < k < n:
            raise ValueError(f"no full-length RS({n}, {k}) code")
        self.n, self.k, self.m = n, k, m
        self.first_root = first_root
        self.field = field
        self.rs = galois.ReedSolomon(n, k, c=first_root, field=field)
        self.info_bits = m * k
        self.parity_bits = m * (n - k)
        self.bits = m * n

        # normal basis and coordinate tables
        self.beta = field.normal_element
        conjugates = self.beta ** (2 ** np.arange(m))
        basis = conjugates.vector().view(np.ndarray).astype(np.int64)
        if np.linalg.matrix_rank(galois.GF2(basis)) != m:
            raise ValueError("galois returned a non-normal element")
        self.basis = conjugates
        coords = (np.arange(n + 1)[:, None] >> np.arange(m)) & 1
        self.to_value = np.asarray(field.Vector(galois.GF2(coords) @ galois.GF2(basis)),
                                   dtype=np.int64)
        self.to_coords = np.zeros((n + 1, m), dtype=np.uint8)
        self.to_coords[self.to_value] = coords

        # binary generator, one row per message coordinate
        messages = field.Zeros((k * m, k))
        for t in range(k):
            messages[t * m:(t + 1) * m, t] = conjugates
        self.G = self.symbols_to_bits(self.rs.encode(messages)).astype(np.uint8)
        if not np.array_equal(self.G[:, :self.info_bits], np.eye(self.info_bits, dtype=np.uint8)):
            raise ValueError("binary image is not systematic")
        parity = self.G[:, self.info_bits:]
        self.H = np.concatenate([parity.T, np.eye(self.parity_bits, dtype=np.uint8)], axis=1)
        if (self.G.astype(np.int64) @ self.H.T.astype(np.int64) % 2).any():
            raise ValueError("H is not orthogonal to G")

        # trellis columns, row j of H in bit j
        weights = (1 << np.arange(self.parity_bits, dtype=np.int64))
        self.columns = (self.H.astype(np.int64) * weights[:, None]).sum(axis=0).astype(np.uint32)

        self.permutations = self._permutations()
        self.inverse = np.argsort(self.permutations, axis=1)
        info = set(range(self.info_bits))
        self.systematic_keepers = [index for index, perm in enumerate(self.permutations)
                                   if set(perm[:self.info_bits].tolist()) == info]

    def symbols_to_bits(self, symbols):
        values = np.asarray(symbols, dtype=np.int64)
        return self.to_coords[values].reshape(values.shape[:-1] + (-1,))

    def bits_to_symbols(self, bits):
        bits = np.asarray(bits, dtype=np.int64)
        coords = bits.reshape(bits.shape[:-1] + (self.n, self.m))
        packed = (coords << np.arange(self.m)).sum(axis=-1)
        return self.to_value[packed]

    def encode(self, message_bits):
        message_bits = np.asarray(message_bits, dtype=np.int64)
        return (message_bits @ self.G.astype(np.int64) % 2).astype(np.uint8)

    def syndrome(self, bits):
        bits = np.asarray(bits, dtype=np.int64)
        return (bits @ self.H.T.astype(np.int64) % 2).astype(np.uint8)

    def is_codeword(self, bits):
        return ~self.syndrome(bits).any(axis=-1)

    def permutation_index(self, squarings, shift):
        return squarings * self.n + shift

    def mode_indices(self, mode):
        if mode == "cyclic":
            return np.arange(self.n)
        if mode == "squaring":
            return np.arange(self.m) * self.n
        if mode == "hybrid":
            return np.arange(self.m * self.n)
        raise ValueError(f"unknown permutation mode {mode!r}")

    def _permutations(self):
        # a symbol of degree e moves to degree 2^j*e + i and its coordinates rotate by j, as
        # squaring on a normal basis is a cyclic shift of the coordinates
        n, m = self.n, self.m
        degree = n - 1 - np.arange(n)
        perms = np.zeros((m * n, self.bits), dtype=np.int64)
        for j in range(m):
            for i in range(n):
                target = n - 1 - (degree * 2 ** j + i) % n
                perm = perms[self.permutation_index(j, i)]
                for t in range(n):
                    for q in range(m):
                        perm[target[t] * m + (q + j) % m] = t * m + q
        return perms

    def permute(self, bits, index):
        return np.asarray(bits)[..., self.permutations[index]]

    def unpermute(self, bits, index):
        return np.asarray(bits)[..., self.inverse[index]]

    def check_automorphisms(self):
        """Every permuted generator row must remain a codeword, and every map a bijection."""
        for index, perm in enumerate(self.permutations):
            if not np.array_equal(np.sort(perm), np.arange(self.bits)):
                return False
            if not self.is_codeword(self.G[:, perm]).all():
                return False
        return True


@functools.lru_cache(maxsize=None)
def header_code(n, k, first_root=1):
    return HeaderCode(n, k, first_root)
