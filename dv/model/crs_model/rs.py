from dataclasses import dataclass, field

import numpy as np


@dataclass
class DecodeResult:
    ok: bool
    word: list
    changed: int
    positions: list = field(default_factory=list)


@dataclass
class ErrataResult(DecodeResult):
    errors: list = field(default_factory=list)
    erasures: list = field(default_factory=list)
    values: dict = field(default_factory=dict)
    reason: str = ""
    locator: list = field(default_factory=lambda: [1])
    length: int = 0


def poly_product(build, a, b, size=None):
    """Product of two polynomials given lowest degree first, cut to `size` coefficients."""
    size = len(a) + len(b) - 1 if size is None else size
    product = [0] * size
    for i, x in enumerate(a):
        if x and i < size:
            for j, y in enumerate(b[:size - i]):
                product[i + j] ^= build.mul(x, y)
    return product


def poly_value(build, poly, x):
    result = 0
    for c in reversed(poly):
        result = build.mul(result, x) ^ c
    return result


def derivative(poly):
    return [c if i % 2 else 0 for i, c in enumerate(poly)][1:] or [0]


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

    # errors and erasures
    def locator(self, position):
        return self.build.power(self.n - 1 - position)

    def erasure_locator(self, erasures):
        """Gamma(x), the product of (1 + X x) over the erasures, lowest degree first."""
        gamma = [1]
        for position in erasures:
            x = self.locator(position)
            gamma = [a ^ self.build.mul(x, b) for a, b in zip(gamma + [0], [0] + gamma)]
        return gamma

    def forney_syndromes(self, syndromes, gamma):
        """T(x) = Gamma(x) S(x) mod x^2t."""
        return poly_product(self.build, gamma, syndromes, 2 * self.t)

    def flip_syndromes(self, position, difference):
        """Syndromes of a word that is zero except `difference` at `position`."""
        x = self.locator(position)
        return [self.build.mul(difference, self.build.power(
            self.build.log_list[x] * (self.build.fcr + i))) for i in range(2 * self.t)]

    def decode_errata(self, word, erasures=()):
        received = [int(s) for s in word]
        erasures = self.check_erasures(erasures)
        gamma = self.erasure_locator(erasures)
        forney = self.forney_syndromes(self.syndromes(received), gamma)
        return self.solve(received, forney, gamma, erasures)

    def check_erasures(self, erasures):
        erasures = sorted(int(j) for j in erasures)
        if len(set(erasures)) != len(erasures) or any(not 0 <= j < self.n for j in erasures):
            raise ValueError("erasures are distinct symbols of the codeword")
        if len(erasures) > 2 * self.t:
            raise ValueError(f"at most {2 * self.t} erasures")
        return erasures

    def locate(self, forney, erasures):
        """Error locator from T_rho to T_2t-1 and its roots, or the failure rule that it breaks."""
        rho = len(erasures)
        locator, length = self._berlekamp_massey(forney[rho:])
        degree = len(locator) - 1
        if degree != length:
            return locator, length, None, "length"
        if 2 * degree > 2 * self.t - rho:
            return locator, length, None, "degree"
        roots = self.roots(locator)
        if len(roots) != length:
            return locator, length, None, "roots"
        if set(roots) & set(erasures):
            return locator, length, None, "erased root"
        return locator, length, roots, ""

    def roots(self, locator):
        """Positions inside the codeword whose X^-1 is a root."""
        build = self.build
        degree = len(locator) - 1
        logs = build.log[np.asarray(locator, dtype=np.int64)]
        terms = build.exp[self._chien_exp[:degree + 1] + logs[:, None]]
        terms *= (np.asarray(locator) != 0)[:, None]
        return np.flatnonzero(np.bitwise_xor.reduce(terms, axis=0) == 0).tolist()

    def solve(self, received, forney, gamma, erasures):
        """Errata decode of a word from its Forney syndromes and erasure locator."""
        build = self.build
        locator, length, roots, reason = self.locate(forney, erasures)
        if reason:
            return ErrataResult(False, received, 0, erasures=list(erasures), reason=reason,
                                locator=locator, length=length)

        # values at error roots and erasures
        omega = poly_product(build, locator, forney, 2 * self.t)
        values = {}
        for position, erased in [(j, False) for j in roots] + [(j, True) for j in erasures]:
            x = self.locator(position)
            inverse = build.div(1, x)
            if erased:
                slope = build.mul(poly_value(build, derivative(gamma), inverse),
                                  poly_value(build, locator, inverse))
            else:
                slope = build.mul(poly_value(build, gamma, inverse),
                                  poly_value(build, derivative(locator), inverse))
            if slope == 0:
                return ErrataResult(False, received, 0, errors=roots, erasures=list(erasures),
                                    reason="derivative", locator=locator, length=length)
            scale = build.power(build.log_list[x] * (1 - build.fcr))
            value = build.mul(scale, build.div(poly_value(build, omega, inverse), slope))
            if value == 0 and not erased:
                return ErrataResult(False, received, 0, errors=roots, erasures=list(erasures),
                                    reason="zero value", locator=locator, length=length)
            values[position] = value

        corrected = list(received)
        for position, value in values.items():
            corrected[position] ^= value
        # never reached when the rules above hold, kept as the model's own guard
        if any(self.syndromes(corrected)):
            return ErrataResult(False, received, 0, errors=roots, erasures=list(erasures),
                                reason="syndrome", locator=locator, length=length)
        positions = sorted(j for j, value in values.items() if value)
        return ErrataResult(True, corrected, len(positions), positions, errors=roots,
                            erasures=list(erasures), values=values, locator=locator,
                            length=length)
