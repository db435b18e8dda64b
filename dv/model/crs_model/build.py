import functools

import galois
import numpy as np

from .profile import Profile

PAR_MAX = 32
T_MAX = PAR_MAX // 2
ILV_DEPTH_MAX = 4
CW_GAP_MAX = 8
CW_MIN_CYCLES = 11
LATENCY = 1024


class Build:
    """Elaboration parameters of one build, with the field tables the model works from."""

    def __init__(self, gf_m, beat_syms, n_max, eta_max, gf_poly, fcr, reset_n=None, reset_k=None,
                 reset_tag=0, t_limit=T_MAX, ilv_limit=ILV_DEPTH_MAX, hdr_contexts=16, hdr_rows=24,
                 hdr_bits=384):
        self.m = gf_m
        self.w = beat_syms
        self.n_max = n_max
        self.eta_max = eta_max
        self.poly = gf_poly
        self.fcr = fcr
        # size limits, whose defaults are those of the shipped builds
        self.t_limit = t_limit
        self.ilv_limit = ilv_limit
        self.hdr_contexts = hdr_contexts
        self.hdr_rows = hdr_rows
        self.hdr_bits = hdr_bits
        self.par_max = 2 * t_limit
        self.order = 1 << gf_m

        # top-level defaults are 544/514, which do not fit a small field
        if reset_n is None:
            reset_n, reset_k = (544, 514) if n_max >= 544 else (n_max, n_max - self.par_max)
        self.reset_profile = Profile(reset_n, reset_k, (reset_n - reset_k) // 2, tag=reset_tag)
        if self.reset_profile.t > t_limit:
            raise ValueError(f"reset profile t = {self.reset_profile.t} is above T_LIMIT {t_limit}")

        # log and antilog tables, antilog doubled to skip a modulo
        period = self.order - 1
        exp = np.zeros(2 * period, dtype=np.int64)
        log = np.zeros(self.order, dtype=np.int64)
        value = 1
        for power in range(period):
            exp[power] = value
            log[value] = power
            value <<= 1
            if value & self.order:
                value ^= gf_poly
        if value != 1 or len(set(exp[:period].tolist())) != period:
            raise ValueError(f"0x{gf_poly:x} is not primitive over GF(2^{gf_m})")
        exp[period:] = exp[:period]
        self.period = period
        self.exp = exp
        self.log = log
        self.exp_list = exp.tolist()
        self.log_list = log.tolist()
        self._remainders = {}

    @functools.cached_property
    def field(self):
        # built on first use, because galois compiles its kernels when the class is created
        return galois.GF(self.order, irreducible_poly=self.poly, primitive_element=2)

    @classmethod
    def large(cls):
        return cls(10, 48, 1023, 5, 0x409, 1, 544, 514, 0)

    @classmethod
    def small(cls):
        return cls(8, 16, 255, 4, 0x11D, 1, 255, 223, 0)

    @classmethod
    def from_parameters(cls, parameters):
        """A build from the parameters of crs_rsfec_top, missing ones at their defaults."""
        names = dict(GF_M="gf_m", BEAT_SYMS="beat_syms", N_MAX="n_max", ETA_MAX="eta_max",
                     GF_POLY="gf_poly", FCR="fcr", RESET_N="reset_n", RESET_K="reset_k",
                     RESET_TAG="reset_tag", T_LIMIT="t_limit", ILV_LIMIT="ilv_limit",
                     HDR_CONTEXTS="hdr_contexts", HDR_ROWS="hdr_rows", HDR_BITS="hdr_bits")
        defaults = dict(GF_M=10, BEAT_SYMS=48, N_MAX=1023, ETA_MAX=5, GF_POLY=0x409, FCR=1,
                        RESET_N=544, RESET_K=514)
        values = dict(defaults, **parameters)
        return cls(**{names[name]: value for name, value in values.items() if name in names})

    def __repr__(self):
        return (f"Build(m={self.m}, w={self.w}, n_max={self.n_max}, eta_max={self.eta_max}, "
                f"poly=0x{self.poly:x}, fcr={self.fcr})")

    # scalar arithmetic
    def mul(self, a, b):
        if a == 0 or b == 0:
            return 0
        return self.exp_list[self.log_list[a] + self.log_list[b]]

    def div(self, a, b):
        if b == 0:
            raise ZeroDivisionError("division by zero in GF(2^m)")
        if a == 0:
            return 0
        return self.exp_list[(self.log_list[a] - self.log_list[b]) % self.period]

    def power(self, exponent):
        return self.exp_list[exponent % self.period]

    def generator(self, t):
        """Coefficients of g(x) for 2t parity symbols, highest degree first."""
        poly = [1]
        for i in range(2 * t):
            root = self.power(self.fcr + i)
            poly = [a ^ self.mul(root, b) for a, b in zip(poly + [0], [0] + poly)]
        return poly

    def remainders(self, t):
        """Row e holds x^e mod g(x) for e below the field period, highest degree first."""
        if t not in self._remainders:
            nsym = 2 * t
            gen = self.generator(t)
            rows = np.zeros((self.period, nsym), dtype=np.int64)
            row = [0] * nsym
            row[-1] = 1
            for e in range(self.period):
                rows[e] = row
                carry = row[0]
                row = row[1:] + [0]
                if carry:
                    row = [a ^ self.mul(carry, g) for a, g in zip(row, gen[1:])]
            self._remainders[t] = rows
        return self._remainders[t]
