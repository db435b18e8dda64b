from dataclasses import dataclass

HBANK_NONE = 0


@dataclass(frozen=True)
class Profile:
    n: int
    k: int
    t: int
    eta: int = 0
    soft_en: int = 0
    hbank: int = 0
    tag: int = 0

    def check(self, build):
        """Commit rules. No H bank is valid in this release, so any bank is refused."""
        return (1 <= self.t <= 16
                and self.n - self.k == 2 * self.t
                and 11 * build.w <= self.n <= build.n_max
                and self.eta <= build.eta_max
                and self.hbank == HBANK_NONE)

    # register images
    def nk_word(self):
        return (self.n & 0x3FF) | (self.k & 0x3FF) << 16

    def ctl_word(self):
        return ((self.t & 0x1F) | (self.eta & 0x7) << 8 | (self.soft_en & 1) << 12
                | (self.hbank & 0x3) << 16 | (self.tag & 0xFF) << 24)

    @classmethod
    def from_words(cls, nk, ctl):
        return cls(n=nk & 0x3FF, k=(nk >> 16) & 0x3FF, t=ctl & 0x1F, eta=(ctl >> 8) & 0x7,
                   soft_en=(ctl >> 12) & 1, hbank=(ctl >> 16) & 0x3, tag=(ctl >> 24) & 0xFF)
