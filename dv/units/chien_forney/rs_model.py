import galois
import numpy as np


class RsField:
    """GF(2^m) with alpha = x, and the syndromes and key equation of one profile."""

    def __init__(self, m, poly, fcr):
        self.m = m
        self.poly = poly
        self.fcr = fcr
        self.order = (1 << m) - 1
        self.GF = galois.GF(2**m, irreducible_poly=galois.Poly.Int(poly, field=galois.GF(2)))
        self.alpha = self.GF(2)
        exponents = np.arange(self.order)
        self.powers = self.alpha ** exponents

    def pow(self, exponent):
        return self.powers[exponent % self.order]

    def syndromes(self, errors, n, t):
        """S_i = e(alpha^(fcr + i)) of an error pattern {offset: value}, i below 2t."""
        syn = self.GF.Zeros(2 * t)
        for offset, value in errors.items():
            degree = n - 1 - offset
            syn = syn + self.GF(value) * self.pow((self.fcr + np.arange(2 * t)) * degree)
        return syn

    def berlekamp_massey(self, syn):
        """Connection polynomial (lowest coefficient first) and register length."""
        GF = self.GF
        syn = GF(np.asarray(syn, dtype=int))
        conn = GF([1])
        prev = GF([1])
        length = 0
        shift = 1
        prev_disc = GF(1)
        for r in range(len(syn)):
            taps = min(length, len(conn) - 1)
            disc = syn[r]
            if taps:
                disc = disc + np.sum(conn[1:taps + 1] * syn[r - taps:r][::-1])
            if disc == 0:
                shift += 1
                continue
            new = GF.Zeros(max(len(conn), len(prev) + shift))
            new[:len(conn)] += conn
            new[shift:shift + len(prev)] += (disc / prev_disc) * prev
            if 2 * length <= r:
                prev = conn
                prev_disc = disc
                length = r + 1 - length
                shift = 1
            else:
                shift += 1
            conn = new
        return conn, length

    def key_equation(self, syn, t):
        """Lambda, Omega = S Lambda mod x^(2t) and L, as integer lists, lowest first."""
        conn, length = self.berlekamp_massey(syn)
        omega = np.convolve(self.GF(np.asarray(syn, dtype=int)), conn)[:2 * t]
        omega = list(omega) + [0] * (2 * t - len(omega))
        return [int(c) for c in conn], [int(c) for c in omega], length

    def _eval(self, coeffs, points):
        """Polynomial (lowest coefficient first) at an array of points."""
        acc = self.GF.Zeros(len(points))
        for c in reversed(coeffs):
            acc = acc * points + self.GF(int(c))
        return acc

    def decode(self, lam, omega, length, t, n):
        """Outcome from (Lambda, Omega, L): None for a failure, else [(offset, value)]."""
        nonzero = [k for k, c in enumerate(lam) if c]
        if length > t or not nonzero or nonzero[-1] != length:
            return None
        deg = nonzero[-1]
        inside = [d for d in self.full_roots(lam) if d < n]
        if len(inside) != deg:
            return None
        if not inside:
            return []
        degrees = np.array(inside)
        x_inv = self.pow(-degrees)
        deriv = [lam[k] if k % 2 else 0 for k in range(1, len(lam))]
        num = self._eval(omega, x_inv)
        den = self._eval(deriv, x_inv)
        if np.any(den == 0):
            return None
        values = self.pow(degrees * (1 - self.fcr)) * num / den
        if np.any(values == 0):
            return None
        return sorted((n - 1 - int(d), int(v)) for d, v in zip(degrees, values))

    def locator(self, offset, n):
        return self.pow(n - 1 - offset)

    def errata_key_equation(self, syn, erasures, n, t):
        """Gamma, T = Gamma S mod x^(2t), BM over T_rho .. T_(2t-1) and Omega = Lambda T mod x^(2t).

        Returns Lambda, Omega, Gamma and L as integer lists, lowest coefficient first.
        """
        GF = self.GF
        gamma = GF([1])
        for offset in erasures:
            gamma = np.convolve(gamma, GF([1, int(self.locator(offset, n))]))
        syn = GF(np.asarray(syn, dtype=int))
        forney = np.convolve(gamma, syn)[:2 * t]
        conn, length = self.berlekamp_massey(forney[len(erasures):])
        omega = np.convolve(forney, conn)[:2 * t]
        omega = [int(c) for c in omega] + [0] * (2 * t - len(omega))
        return [int(c) for c in conn], omega, [int(c) for c in gamma], length

    def decode_errata(self, lam, omega, gamma, length, t, n, erasures):
        """Outcome by the failure rules of hard decoding with erasures: None or [(offset, value)]."""
        rho = len(erasures)
        nonzero = [k for k, c in enumerate(lam) if c]
        if not nonzero or nonzero[-1] != length or 2 * length > 2 * t - rho:
            return None
        roots = [n - 1 - d for d in self.full_roots(lam) if d < n]
        if len(roots) != length or set(roots) & set(erasures):
            return None
        deriv_lam = [lam[k] if k % 2 else 0 for k in range(1, len(lam))] or [0]
        deriv_gamma = [gamma[k] if k % 2 else 0 for k in range(1, len(gamma))] or [0]
        values = []
        for offset, erased in [(j, False) for j in roots] + [(j, True) for j in erasures]:
            x = self.locator(offset, n)
            x_inv = self.GF(1) / x
            point = self.GF([int(x_inv)])
            if erased:
                slope = self._eval(deriv_gamma, point) * self._eval(lam, point)
            else:
                slope = self._eval(gamma, point) * self._eval(deriv_lam, point)
            if slope[0] == 0:
                return None
            value = x ** (1 - self.fcr) * self._eval(omega, point)[0] / slope[0]
            if value == 0 and not erased:
                return None
            if value != 0:
                values.append((offset, int(value)))
        return sorted(values)

    def full_roots(self, lam):
        """Degrees d with Lambda(alpha^-d) = 0 over the whole field."""
        lam_at = self._eval(lam, self.pow(-np.arange(self.order)))
        return [int(d) for d in np.nonzero(lam_at == 0)[0]]

    def generator(self, t):
        g = galois.Poly([1], field=self.GF)
        for i in range(2 * t):
            g *= galois.Poly([1, int(self.pow(self.fcr + i))], field=self.GF)
        return g

    def is_codeword(self, word, n, t):
        """A word {offset: value} of length n lies in the code with 2t parity symbols."""
        return not np.any(self.syndromes(word, n, t))

    def rs_code(self, t):
        """Full-length code; galois takes shortened words of it directly."""
        return galois.ReedSolomon(self.order, self.order - 2 * t, c=self.fcr, field=self.GF,
                                  alpha=self.alpha)
