import math
import os

import cocotb
from cocotb.triggers import ClockCycles
from crs_model import Build, Profile, RsCode
from crs_model.regs import release_edge

from .apb import COUNTERS, IRQ_STATUS, STATUS, Registers
from .scoreboard import Scoreboard
from .code import GaloisCode
from .env import Bench, build_kind


def load_build():
    if build_kind() == "reduced":
        from common.runner import REDUCED
        return Build.from_parameters(REDUCED)
    return {"large": Build.large}.get(build_kind(), Build.small)()


async def setup(dut, seed, max_cycles, galois_checks=True):
    build = load_build()
    bench = Bench(dut, build, seed)
    await bench.start(max_cycles)
    code = GaloisCode(build.m, build.poly, build.fcr) if galois_checks else None
    return bench, Registers(bench), Coder(build, bench.rng, code)


def seed_for(default):
    return int(os.environ.get("CRS_SEED", default))


def random_profile(build, rng, tag, n=None, t=None, eta=None, soft_en=None):
    t = rng.randint(1, build.t_limit) if t is None else t
    n = rng.randint(11 * build.w, build.n_max) if n is None else n
    eta = rng.randint(0, build.eta_max) if eta is None else eta
    soft_en = rng.randint(0, 1) if soft_en is None else soft_en
    profile = Profile(n, n - 2 * t, t, eta, soft_en, 0, tag)
    assert profile.check(build)
    return profile


class Coder:
    """Codewords from the model encoder, each confirmed with galois before use."""

    def __init__(self, build, rng, code):
        self.build = build
        self.rng = rng
        self.galois = code
        self._codes = {}

    def code(self, profile):
        key = (profile.n, profile.k)
        if key not in self._codes:
            self._codes[key] = RsCode(self.build, profile)
        return self._codes[key]

    def codeword(self, profile):
        message = [self.rng.randrange(1 << self.build.m) for _ in range(profile.k)]
        word = self.code(profile).encode(message)
        if self.galois is not None and not self.galois.is_codeword(word, profile.t):
            raise AssertionError(f"model encoder output fails the galois parity check for {profile}")
        return word

    def corrupt(self, word, count, positions=None):
        """Symbol errors at random positions, with low confidence on most of their bits."""
        m = self.build.m
        positions = self.rng.sample(range(len(word)), count) if positions is None else positions
        out = list(word)
        levels = [self.levels(s, 2 + self.rng.randint(0, 1)) for s in word]
        for position in positions:
            out[position] ^= self.rng.randrange(1, 1 << m)
            levels[position] = self.levels(out[position], self.rng.choice((0, 0, 1)))
        return out, levels

    def levels(self, symbol, confidence):
        """Quantizer levels of one symbol, every bit at the given confidence."""
        m = self.build.m
        return [4 + confidence if (symbol >> i) & 1 else 3 - confidence for i in range(m)]


async def settle_and_read(bench, registers, settle=1100, extra=()):
    """Drain, then read every counter, the interrupt status, STATUS and `extra`."""
    await bench.settle(settle)
    for address in COUNTERS + [IRQ_STATUS, STATUS] + list(extra):
        await registers.read(address)
    await ClockCycles(bench.dut.clk, 2)


async def release_and_read(bench, registers, record, addresses, delay=0):
    """Release a reset and queue reads back to back, the first one completing `delay` edges after
    the first edge that follows the release inside the block. Returns a task that gives the
    read records once the last one has completed."""
    await bench.reset_release(record)
    if delay:
        await bench.falling_after(record.release - 1 + delay)
    counts = registers.queue([(False, address, 0, 0xF) for address in addresses])
    first = release_edge(record.release) + 1 + delay

    async def collect():
        reads = [await bench.apb_done(count) for count in counts]
        if reads[0].edge != first:
            raise AssertionError(f"read after the release of {record.name} completed at edge "
                                 f"{reads[0].edge}, planned for {first}")
        return reads

    return cocotb.start_soon(collect())


async def finish(bench, registers, coder, settle=1100, check_tx=True):
    await settle_and_read(bench, registers, settle)
    board = Scoreboard(bench, check_tx=check_tx, galois_code=coder.galois)
    board.check()
    return board


def awgn_sigma(m, n, symbol_errors):
    """Noise deviation giving about symbol_errors wrong symbols in n for antipodal bits."""
    target = symbol_errors / (n * m)
    low, high = 0.05, 2.0
    for _ in range(60):
        sigma = (low + high) / 2
        if 0.5 * math.erfc(1 / (sigma * math.sqrt(2))) > target:
            high = sigma
        else:
            low = sigma
    return sigma
