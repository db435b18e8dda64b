from dataclasses import dataclass

HBANK_NONE = 0
ILV_MAX = 2
BLOCK_BEATS_MAX = 64


@dataclass(frozen=True)
class Profile:
    n: int
    k: int
    t: int
    eta: int = 0
    soft_en: int = 0
    hbank: int = 0
    tag: int = 0
    ilv: int = 0
    ers_max: int = 0

    @property
    def depth(self):
        """Interleave depth I, the number of codewords in a block."""
        return 1 << self.ilv

    @property
    def span(self):
        """Line symbols of one block (n when I is 1)."""
        return self.depth * self.n

    def check(self, build):
        """Commit rules. No H bank is valid in this release, so any bank is refused."""
        return (1 <= self.t <= build.t_limit
                and self.n - self.k == 2 * self.t
                and 11 * build.w <= self.n <= build.n_max
                and self.eta <= build.eta_max
                and self.ilv <= ILV_MAX
                and self.depth <= build.ilv_limit
                and self.span <= BLOCK_BEATS_MAX * build.w
                and self.hbank == HBANK_NONE
                and 0 <= self.ers_max <= 2 * self.t)

    # register images
    def nk_word(self):
        return (self.n & 0x3FF) | (self.k & 0x3FF) << 16 | (self.ers_max & 0x3F) << 26

    def ctl_word(self):
        return ((self.t & 0x1F) | (self.eta & 0x7) << 8 | (self.soft_en & 1) << 12
                | (self.hbank & 0x3) << 16 | (self.ilv & 0x3) << 20 | (self.tag & 0xFF) << 24)

    @classmethod
    def from_words(cls, nk, ctl):
        return cls(n=nk & 0x3FF, k=(nk >> 16) & 0x3FF, t=ctl & 0x1F, eta=(ctl >> 8) & 0x7,
                   soft_en=(ctl >> 12) & 1, hbank=(ctl >> 16) & 0x3, tag=(ctl >> 24) & 0xFF,
                   ilv=(ctl >> 20) & 0x3, ers_max=(nk >> 26) & 0x3F)


# line order of a block: line symbol q is symbol q // I of codeword q % I
def interleave(words):
    depth = len(words)
    length = len(words[0])
    if any(len(word) != length for word in words):
        raise ValueError("the codewords of a block have one length")
    return [words[q % depth][q // depth] for q in range(depth * length)]


def deinterleave(line, depth):
    if len(line) % depth:
        raise ValueError(f"{len(line)} line symbols do not split into {depth} codewords")
    return [[int(s) for s in line[c::depth]] for c in range(depth)]


def line_levels(levels, depth, m):
    """Per-bit levels of a block's line symbols, split into the codewords' own level lists."""
    symbols = [levels[q * m:(q + 1) * m] for q in range(len(levels) // m)]
    return [[int(v) for per in symbols[c::depth] for v in per] for c in range(depth)]


def interleave_levels(levels, m):
    """Per-bit levels of I codewords, in line order."""
    depth = len(levels)
    count = len(levels[0]) // m
    return [int(v) for q in range(depth * count)
            for v in levels[q % depth][(q // depth) * m:(q // depth + 1) * m]]
