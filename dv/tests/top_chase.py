import math

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles
from crs_model import Profile, chase_decode
from crs_model.chase import rival, soft_word, split_word

from tb import apb as regs
from tb.fields import rx_out_user, unpack_symbols
from tb.plan import Plan
from tb.scoreboard import Scoreboard
from tb.traffic import load_build, seed_for, settle_and_read, setup

LATENCY = 1024
FAIL_MIX = {"rescue": 0.7, "decoy": 0.1, "twisted": 0.08, "beyond": 0.12}


def cycles_for(n, codewords, margin=4000):
    """Watchdog limit for a run of codewords of n symbols."""
    return codewords * math.ceil(n / load_build().w) + margin


def per_symbol(levels, m):
    return [levels[j:j + m] for j in range(0, len(levels), m)]


class Traffic:
    """Plan helpers for soft-decoding traffic under one profile at a time."""

    def __init__(self, bench, coder, plan, seed):
        self.bench = bench
        self.coder = coder
        self.plan = plan
        self.rng = np.random.default_rng(seed)

    def profile(self):
        return self.plan.adopted(self.plan.index) or self.plan.profile

    def good(self, count):
        for _ in range(count):
            self.plan.codeword(errors=self.bench.rng.randint(0, self.profile().t))

    def send(self, received, levels, clean, kind):
        record = self.plan.codeword(word=received, levels=per_symbol(levels, self.bench.m), clean=clean)
        record["stimulus"] = kind
        return record

    def failing(self, kind=None):
        """A codeword whose hard decode fails, of a kind drawn at random by default."""
        profile = self.profile()
        code = self.coder.code(profile)
        rng = self.rng
        kind = kind or str(rng.choice(list(FAIL_MIX), p=list(FAIL_MIX.values())))
        eta = max(profile.eta, 1)
        while True:
            clean = self.coder.codeword(profile)
            extra = int(rng.integers(1, eta + 1))
            if kind == "rescue":
                received, levels = soft_word(code, clean, rng, hard=profile.t, extra=extra)
            elif kind == "decoy":
                received, levels = soft_word(code, clean, rng, hard=profile.t, extra=extra,
                                             decoys=int(rng.integers(1, eta + 1)))
            elif kind == "twisted":
                received, levels = soft_word(code, clean, rng, hard=profile.t, extra=extra - 1,
                                             twisted=1)
            else:
                received, levels = soft_word(code, clean, rng, hard=profile.t + 1, extra=eta)
            if not code.decode(received).ok:
                return self.send(received, levels, clean, kind)

    def rivals(self, confidence, winner, overlap=False):
        """A word between two codewords at distance t + 1 from both (see split_word). Checks that
        the model picks the intended one, and with overlap that a losing candidate has a flipped
        symbol that its decode corrects."""
        profile = self.profile()
        code = self.coder.code(profile)
        while True:
            first = self.coder.codeword(profile)
            second, difference, a, b = rival(code, first, self.rng)
            if self.rng.integers(2):
                first, second = second, first
            received, levels, towards, _ = split_word(code, first, second, difference, a, b,
                                                      self.rng, confidence)
            if code.decode(received).ok:
                continue
            result = chase_decode(code, received, levels, profile.eta, exhaustive=True)
            if overlap and towards[0] not in result.lrs:
                continue
            intended = first if winner == "first" else second
            assert result.ok and result.word == intended, "construction does not pick the intended codeword"
            if overlap:
                assert any(set(c.flipped) & set(c.corrected) for c in result.candidates)
            if winner == "first":
                assert any(c.score == result.score and c.word != intended for c in result.candidates), \
                    "construction has no rival at the winning score"
            else:
                assert min(c.pattern for c in result.candidates) < result.pattern
            return self.send(received, levels, intended, "rival")


# checks
def released(bench, report, index):
    """Symbols of a codeword as seen on m_axis_rx and the tuser of its end beat."""
    w, m = bench.w, bench.m
    position = index[report["start_edge"]]
    slot = report["sop_idx"]
    word, edge = [], None
    while len(word) < report["profile"].n:
        if position >= len(bench.rx_in):
            return None, None
        edge = bench.rx_in[position][0] + LATENCY
        if edge not in bench.rx_out:
            return None, None
        word.append(unpack_symbols(bench.rx_out[edge][0], m, w)[slot])
        slot += 1
        if slot == w:
            slot, position = 0, position + 1
    return word, rx_out_user(bench.rx_out[edge][1])


def soft_figures(bench, rx, timeouts_before=None):
    """Every decoded payload codeword against the model, with timeouts accepted for soft decodes
    that start before the given edge. Returns the figures and the problems, failures first."""
    index = {edge: i for i, (edge, _) in enumerate(bench.rx_in)}
    cuts = [r.first for r in bench.resets[1:] if r.name == "rst_n"]
    figures = dict(failures=0, model=0, rtl=0, timeouts=0, mismatches=0, others=0)
    problems, others = [], []
    for report in rx.codewords():
        if report["state"] != "decoded" or report["kind"]:
            continue
        if any(report["start_edge"] < cut <= report["release_edge"] for cut in cuts):
            continue
        word, user = released(bench, report, index)
        where = f"codeword at edge {report['start_edge']} (tag {report['tag']})"
        failure = report["chase"] is not None or report["uncorr"]
        if user is None:
            if report["release_edge"] <= bench.edge:
                (problems if failure else others).append(f"{where}: not released")
            continue
        figures["failures"] += bool(failure)
        figures["model"] += report["rescued"]
        figures["rtl"] += user["rescued"]
        figures["timeouts"] += user["timeout"]
        rx.soft_timeouts_allowed = timeouts_before is not None and report["start_edge"] < timeouts_before
        found = rx.check_release(report, word, user)
        if not found:
            continue
        chase = report["chase"]
        detail = f" (model pattern {chase.pattern}, score {chase.score})" if chase and chase.ok else ""
        if failure:
            figures["mismatches"] += 1
            problems.append(f"{where}, hard failure{detail}: " + "; ".join(found))
        else:
            figures["others"] += 1
            others.append(f"{where}: " + "; ".join(found))
    rx.soft_timeouts_allowed = False
    return figures, problems + others


def last_read(bench, address):
    reads = [r for r in bench.apb_log if not r.write and r.addr == address]
    return reads[-1].data if reads else None


async def check(bench, registers, coder, label, timeouts_before=None):
    """Scoreboard, then every decoded codeword exactly against the model; one line of figures."""
    await settle_and_read(bench, registers)
    board = Scoreboard(bench, check_tx=False, galois_code=coder.galois)
    failure = None
    try:
        board.check()
    except AssertionError as error:
        failure = error
    if board.rx is None:
        raise failure
    figures, problems = soft_figures(bench, board.rx, timeouts_before)
    counted = last_read(bench, regs.CNT_TIMEOUT)
    bench.log.info(f"{label}: {figures['failures']} hard failures, {figures['model']} model rescues, "
                   f"{figures['rtl']} RTL rescues, {figures['timeouts']} timeouts "
                   f"(CNT_TIMEOUT {counted}), {figures['mismatches']} mismatches on hard failures, "
                   f"{figures['others']} on other codewords")
    for text in problems[:25]:
        bench.log.error(text)
    assert not problems, f"{label}: {len(problems)} codewords differ from the model, first: {problems[0]}"
    if failure is not None:
        raise failure
    return figures


def soft_profile(build, n, t, tag, eta=None, soft_en=1):
    eta = build.eta_max if eta is None else eta
    profile = Profile(n, n - 2 * t, t, eta, soft_en, 0, tag)
    assert profile.check(build)
    return profile


# second target
BURSTS = (1, 2, 3, 4, 4, 1, 3, 2, 4)


async def target(dut, n, seed):
    count = sum(BURSTS) * 32
    bench, registers, coder = await setup(dut, seed, cycles_for(n, count))
    build = bench.build
    profile = soft_profile(build, n, 16, 60)
    bench.log.info(f"target n={n}: {count} codewords, bursts {BURSTS}")

    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, 8)
    plan.idle(4)
    traffic = Traffic(bench, coder, plan, seed)
    traffic.good(2)
    for burst in BURSTS:
        for _ in range(burst):
            traffic.failing()
        traffic.good(31 * burst)
    plan.filler()
    await plan.run(registers)
    figures = await check(bench, registers, coder, f"chase target n={n} t=16 eta={profile.eta}")
    plan.check_edges()
    assert figures["failures"] == sum(BURSTS)


@cocotb.test()
async def target_528(dut):
    await target(dut, 528, seed_for(811))


@cocotb.test()
async def target_1023(dut):
    await target(dut, 1023, seed_for(812))


@cocotb.test()
async def target_small(dut):
    await target(dut, 255, seed_for(813))


# corner cases
def shortest():
    return 11 * load_build().w


@cocotb.test()
async def equal_scores(dut):
    bench, registers, coder = await setup(dut, seed_for(821), cycles_for(shortest(), 6 * 32))
    build = bench.build
    t = 16
    profile = soft_profile(build, shortest(), t, 21)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, 8)
    plan.idle(4)
    traffic = Traffic(bench, coder, plan, seed_for(821))
    traffic.good(2)

    # a tie goes to pattern 1, a lower score to pattern 2
    lower = [2] * (2 * t)
    lower[-1] = 1
    for confidence, winner in (([2] * (2 * t), "first"), (lower, "second")) * 3:
        traffic.rivals(confidence, winner)
        traffic.good(31)
    plan.filler()
    await plan.run(registers)
    await check(bench, registers, coder, "equal scores")


@cocotb.test()
async def flip_corrected(dut):
    bench, registers, coder = await setup(dut, seed_for(822), cycles_for(shortest(), 4 * 32))
    build = bench.build
    t = 16
    profile = soft_profile(build, shortest(), t, 22)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, 8)
    plan.idle(4)
    traffic = Traffic(bench, coder, plan, seed_for(822))
    traffic.good(2)

    # a losing pattern flips a symbol that its decode corrects; scoring that symbol zero times
    # instead of once would make it win
    confidence = [2] + [3] * (t - 1) + [3] * (t - 2) + [2, 2]
    for _ in range(4):
        traffic.rivals(confidence, "second", overlap=True)
        traffic.good(31)
    plan.filler()
    await plan.run(registers)
    await check(bench, registers, coder, "correction on a flipped symbol")


@cocotb.test()
async def soft_off(dut):
    n, t = shortest(), 16
    bench, registers, coder = await setup(dut, seed_for(823), cycles_for(n, 3 * 4 * 32))
    build = bench.build
    profiles = [soft_profile(build, n, t, 31, soft_en=0), soft_profile(build, n, t, 32, eta=0),
                soft_profile(build, n, t, 33)]
    plan = Plan(bench, coder, build.reset_profile)
    traffic = Traffic(bench, coder, plan, seed_for(823))
    records = []
    for profile in profiles:
        plan.filler()
        plan.commit(profile, plan.index + 1)
        plan.idle(12)
        for _ in range(4):
            records.append((profile, traffic.failing("rescue")))
            traffic.good(31)
    plan.filler()
    await plan.run(registers)
    await check(bench, registers, coder, "soft disabled and eta 0")

    # only the last profile may rescue, independently of the model
    for profile, record in records:
        word, user = plan.released(record)
        if profile.soft_en and profile.eta:
            continue
        assert user["uncorr"] and not user["rescued"] and not user["timeout"], \
            f"tag {profile.tag}: status {user}"
        assert word == record["sent"], f"tag {profile.tag}: released word is not the received word"


@cocotb.test()
async def busy(dut):
    rounds = 3
    bench, registers, coder = await setup(dut, seed_for(824), cycles_for(shortest(), rounds * 6 * 31))
    build = bench.build
    profile = soft_profile(build, shortest(), 16, 41)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, 8)
    plan.idle(4)
    traffic = Traffic(bench, coder, plan, seed_for(824))
    traffic.good(2)
    bursts = []
    for _ in range(rounds):
        bursts.append([traffic.failing("rescue") for _ in range(5)])
        traffic.good(31 * 5)
    plan.filler()
    await plan.run(registers)

    # five failures in a row break the traffic rule, so any of them may time out
    figures = await check(bench, registers, coder, "five failures in a row", timeouts_before=math.inf)
    for number, burst in enumerate(bursts):
        seen = []
        for record in burst:
            _, user = plan.released(record)
            seen.append("timeout" if user["timeout"] else "rescued" if user["rescued"] else "uncorr")
        bench.log.info(f"burst {number}: {', '.join(seen)}")
    assert last_read(bench, regs.CNT_TIMEOUT) == figures["timeouts"]
    if figures["timeouts"]:
        assert last_read(bench, regs.IRQ_STATUS) & 2, "soft timeout not in IRQ_STATUS"


@cocotb.test()
async def reset_queue(dut):
    bench, registers, coder = await setup(dut, seed_for(825), cycles_for(shortest(), 260, margin=8000))
    build, rng = bench.build, bench.rng
    profile = soft_profile(build, shortest(), 16, 51)

    # failing codewords back to back, then rst_n while their soft work is live
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, 8)
    plan.idle(4)
    traffic = Traffic(bench, coder, plan, seed_for(825))
    traffic.good(4)
    for _ in range(10):
        traffic.failing("rescue")
    traffic.good(6)
    plan.filler()
    await plan.run(registers)
    # A failure reaches the Chase engine about 220 cycles after its last beat, so rst_n waits
    # past the end of the stream until all four contexts hold work.
    await bench.edge_at(plan.start + len(plan.stream.entries) + rng.randint(150, 250))

    # after the release: failures straight away, then traffic inside the rule
    after = Plan(bench, coder, profile, lead=0)
    later = Traffic(bench, coder, after, seed_for(826))
    for burst in (4, 1, 2):
        for _ in range(burst):
            later.failing()
        later.good(31 * burst)
    after.filler()
    record = await bench.reset_assert("rst_n")
    bench.rx_replace(after.stream.cycles())
    await ClockCycles(dut.clk, rng.randint(2, 12))
    await bench.reset_release(record)
    await bench.rx_drain()
    await check(bench, registers, coder, "rst_n with a full soft queue", timeouts_before=record.first)
