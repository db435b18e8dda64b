from dataclasses import dataclass, field

import numpy as np


@dataclass
class DecodeResult:
    ok: bool
    word: list
    changed: int
    positions: list = field(default_factory=list)


class RsCode:
    """Systematic Reed-Solomon code of one profile, shortened when n is below the field period."""

    def __init__(self, build, profile):
        n, k = profile.n, profile.k
        if (n - k) % 2 or not 0 < k < n <= build.period:
            raise ValueError(f"no Reed-Solomon code with n={n}, k={k} over GF(2^{build.m})")
        self.build = build
        self.n = n
        self.k = k
        self.t = (n - k) // 2
        nsym = n - k
        period = build.period

        # x^e mod g(x) for every message exponent
        exponents = n - 1 - np.arange(n)
        rows = build.remainders(self.t)[exponents[:k]]
        self._parity_log = build.log[rows]
        self._parity_live = (rows != 0).astype(np.int64)

        # syndrome S_i = r(alpha^(fcr + i))
        roots = build.fcr + np.arange(nsym)
        self._syndrome_exp = (roots[:, None] * exponents[None, :]) % period

        # locator evaluated at alpha^(-e) for each symbol position
        degrees = np.arange(self.t + 1)
        self._chien_exp = (-(degrees[:, None] * exponents[None, :])) % period

    def encode(self, message):
        build = self.build
        msg = np.asarray(message, dtype=np.int64)
        if msg.shape != (self.k,):
            raise ValueError(f"message must hold {self.k} symbols")
        terms = build.exp[build.log[msg][:, None] + self._parity_log]
        terms *= self._parity_live * (msg != 0)[:, None]
        parity = np.bitwise_xor.reduce(terms, axis=0)
        return msg.tolist() + parity.tolist()

    def syndromes(self, word):
        build = self.build
        received = np.asarray(word, dtype=np.int64)
        if received.shape != (self.n,):
            raise ValueError(f"word must hold {self.n} symbols")
        terms = build.exp[self._syndrome_exp + build.log[received][None, :]]
        terms *= (received != 0)[None, :]
        return np.bitwise_xor.reduce(terms, axis=1).tolist()

    def is_codeword(self, word):
        return not any(self.syndromes(word))

    def decode(self, word):
        """Bounded-distance decoding: the unique codeword within t, else a failure."""
        received = [int(s) for s in word]
        syndromes = self.syndromes(received)
        if not any(syndromes):
            return DecodeResult(True, received, 0)
        failure = DecodeResult(False, received, 0)

        locator, length = self._berlekamp_massey(syndromes)
        degree = len(locator) - 1
        if degree != length or degree > self.t:
            return failure

        # chien search over the shortened positions only
        build = self.build
        logs = build.log[np.asarray(locator, dtype=np.int64)]
        terms = build.exp[self._chien_exp[:degree + 1] + logs[:, None]]
        terms *= (np.asarray(locator) != 0)[:, None]
        values = np.bitwise_xor.reduce(terms, axis=0)
        positions = np.flatnonzero(values == 0).tolist()
        if len(positions) != degree:
            return failure

        # forney
        nsym = 2 * self.t
        omega = [0] * nsym
        for i, s in enumerate(syndromes):
            if s:
                for j, c in enumerate(locator[:nsym - i]):
                    omega[i + j] ^= build.mul(s, c)
        corrected = list(received)
        for position in positions:
            exponent = self.n - 1 - position
            inverse = build.power(-exponent)
            numerator = self._evaluate(omega, inverse)
            denominator = self._evaluate(
                [c if i % 2 else 0 for i, c in enumerate(locator)][1:], inverse)
            if denominator == 0:
                return failure
            value = build.mul(build.power(exponent * (1 - build.fcr)), build.div(numerator, denominator))
            if value == 0:
                return failure
            corrected[position] ^= value

        if any(self.syndromes(corrected)):
            return failure
        return DecodeResult(True, corrected, len(positions), positions)

    def _evaluate(self, poly, x):
        result = 0
        for c in reversed(poly):
            result = self.build.mul(result, x) ^ c
        return result

    def _berlekamp_massey(self, syndromes):
        build = self.build
        current = [1]
        previous = [1]
        length = 0
        shift = 1
        last = 1
        for step, s in enumerate(syndromes):
            delta = s
            for i in range(1, length + 1):
                if i < len(current):
                    delta ^= build.mul(current[i], syndromes[step - i])
            if delta == 0:
                shift += 1
                continue
            scale = build.div(delta, last)
            update = list(current) + [0] * max(0, len(previous) + shift - len(current))
            for i, c in enumerate(previous):
                update[i + shift] ^= build.mul(scale, c)
            if 2 * length <= step:
                previous = current
                length = step + 1 - length
                last = delta
                shift = 1
            else:
                shift += 1
            current = update
        while len(current) > 1 and current[-1] == 0:
            current.pop()
        return current, length
