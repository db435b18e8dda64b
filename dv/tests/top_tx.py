import random

import cocotb
import numpy as np
import reedsolo
from cocotb.triggers import ClockCycles, RisingEdge
from crs_model import Profile, channel

from tb import apb as regs
from tb.fields import tx_out_user, unpack_symbols
from tb.plan import Plan
from tb.traffic import awgn_sigma, finish, random_profile, seed_for, setup


async def tx_quiet(bench, rounds=3, cycles=40):
    """Wait until the transmit input is empty and the output has stopped growing."""
    await bench.tx_source.wait()
    count, still = len(bench.tx_out), 0
    while still < rounds:
        await ClockCycles(bench.dut.clk, cycles)
        still = still + 1 if len(bench.tx_out) == count else 0
        count = len(bench.tx_out)


def tx_codewords(bench, profiles):
    """Complete codewords on m_axis_tx as (tag, symbols), in order."""
    w, m = bench.w, bench.m
    stream, starts = [], []
    for _, data, raw in bench.tx_out:
        user = tx_out_user(raw)
        if user["sop"]:
            starts.append((len(stream) + user["sop_idx"], user["tag"]))
        stream.extend(unpack_symbols(data, m, w))
    words = []
    for start, tag in starts:
        n = profiles[tag].n
        if start + n <= len(stream):
            words.append((tag, stream[start:start + n]))
    return words


@cocotb.test()
async def transmit(dut):
    bench, registers, coder = await setup(dut, seed_for(901), 40000)
    build, rng = bench.build, bench.rng
    w = build.w
    beats = 360 if build.m == 10 else 300

    # random gaps and backpressure, profiles switched mid-stream
    bench.tx_pause(0.25, 0.3)
    sent = 0
    while sent < beats:
        count = rng.randint(1, 24)
        bench.tx_send([rng.randrange(1 << build.m) for _ in range(count * w)])
        sent += count
    for number in range(8):
        await ClockCycles(dut.clk, rng.randint(10, 80))
        await registers.commit(random_profile(build, rng, 150 + number), regs.COMMIT_TX)
    await tx_quiet(bench)

    # full rate with the output always ready
    bench.tx_pause(0.0, 0.0)
    first = len(bench.tx_out)
    bench.tx_send([rng.randrange(1 << build.m) for _ in range(200 * w)])
    await registers.commit(random_profile(build, rng, 160), regs.COMMIT_TX)
    await tx_quiet(bench)
    edges = [edge for edge, _, _ in bench.tx_out[first + 4:-4]]
    gaps = sum(1 for a, b in zip(edges, edges[1:]) if b != a + 1)
    bench.log.info(f"transmit rate: {len(edges)} output beats over {edges[-1] - edges[0] + 1} cycles, "
                   f"{gaps} gaps, {len(bench.tx_in)} input beats in all")
    await finish(bench, registers, coder, settle=10)
    assert gaps == 0, f"m_axis_tx left {gaps} gaps at full rate"


@cocotb.test()
async def loopback(dut):
    bench, registers, coder = await setup(dut, seed_for(902), 40000)
    build, rng = bench.build, bench.rng
    w = build.w
    profile = random_profile(build, rng, 170, t=rng.randint(6, 16), soft_en=0)
    await registers.commit(profile)
    await ClockCycles(dut.clk, 4)

    # encode a run of messages, the output slowed by backpressure
    count = 10
    bench.tx_pause(0.1, 0.2)
    symbols = (count + 1) * profile.k
    symbols += -symbols % w
    bench.tx_send([rng.randrange(1 << build.m) for _ in range(symbols)])
    await tx_quiet(bench)
    words = tx_codewords(bench, {profile.tag: profile})[:count]
    assert len(words) == count, f"{len(words)} codewords out of the encoder"

    # back through the receive side: symbol errors, then Gaussian noise
    plan = Plan(bench, coder, profile)
    sigma = awgn_sigma(build.m, profile.n, profile.t / 2)
    expected = []
    noise = np.random.default_rng(rng.randrange(1 << 30))
    m = build.m
    for number, (tag, word) in enumerate(words):
        if number % 2:
            noisy, positions = channel.add_symbol_errors(word, rng.randint(0, profile.t), noise,
                                                         build.field, return_positions=True)
            confidence = [0 if j in positions else 3 for j in range(len(word))]
            flat = channel.levels_for(noisy, m, confidence, noise)
        else:
            noisy, flat = channel.awgn_symbols(word, m, rng=noise, sigma=sigma)
        levels = [flat[j * m:(j + 1) * m] for j in range(len(word))]
        errors = sum(1 for a, b in zip(word, noisy) if a != b)
        expected.append((plan.codeword(word=noisy, levels=levels, clean=word), errors))
    plan.filler()
    await plan.run(registers)
    await finish(bench, registers, coder, settle=1100)
    plan.check_edges()
    decoded = 0
    for record, errors in expected:
        word, user = plan.released(record)
        if errors <= profile.t:
            assert not user["uncorr"] and word == record["word"], \
                f"loopback codeword with {errors} errors not restored"
            decoded += 1
    bench.log.info(f"loopback: {decoded} of {len(expected)} codewords restored, "
                   f"errors {[e for _, e in expected]}, t {profile.t}")


class TxTraffic:
    """Transmit input kept topped up, random input gaps and output backpressure that can be
    switched off, and the transmit handshake levels seen at every edge."""

    def __init__(self, bench, gaps=0.1, backpressure=0.3):
        self.bench = bench
        self.rng = random.Random(bench.rng.randrange(1 << 30))
        self.gaps = gaps
        self.backpressure = backpressure
        self.steady = False
        self.hold = False
        self.feeding = True
        self.levels = {name: set() for name in ("in_valid", "in_ready", "out_valid", "out_ready")}
        bench.tx_source.set_pause_generator(self._input_gaps())
        bench.tx_sink.set_pause_generator(self._output_pauses())
        cocotb.start_soon(self._feed())
        cocotb.start_soon(self._watch())

    def _input_gaps(self):
        while True:
            yield not self.steady and self.rng.random() < self.gaps

    def _output_pauses(self):
        while True:
            yield self.hold or self.rng.random() < self.backpressure

    async def _feed(self):
        bench = self.bench
        while self.feeding:
            if bench.tx_source.count() < 2:
                bench.tx_send([self.rng.randrange(1 << bench.m) for _ in range(8 * bench.w)])
            await RisingEdge(bench.dut.clk)

    async def _watch(self):
        dut = self.bench.dut
        signals = dict(in_valid=dut.s_axis_tx_tvalid, in_ready=dut.s_axis_tx_tready,
                       out_valid=dut.m_axis_tx_tvalid, out_ready=dut.m_axis_tx_tready)
        while True:
            await RisingEdge(dut.clk)
            edge = self.bench.now()
            for name, signal in signals.items():
                if int(signal.value):
                    self.levels[name].add(edge)

    def held(self, edge):
        return edge in self.levels["out_valid"] and edge not in self.levels["out_ready"]

    def accepted(self, since):
        return self.bench.w * sum(1 for edge, _ in self.bench.tx_in if edge >= since)

    def sent(self, since):
        return self.bench.w * sum(1 for edge, _, _ in self.bench.tx_out if edge >= since)


class Encoder:
    """Systematic codewords from galois, each cross-checked against reedsolo."""

    def __init__(self, code, build):
        self.code = code
        self.fcr = build.fcr
        reedsolo.init_tables(prim=build.poly, generator=2, c_exp=build.m)
        self._generators = {}

    def encode(self, message, profile):
        parity = profile.n - profile.k
        if parity not in self._generators:
            self._generators[parity] = reedsolo.rs_generator_poly(parity, fcr=self.fcr, generator=2)
        word = self.code.encode(message, profile.n, profile.k)
        other = reedsolo.rs_encode_msg(message, parity, fcr=self.fcr, generator=2, gen=self._generators[parity])
        assert word == list(other), f"galois and reedsolo disagree on a codeword of {profile}"
        return word


def tx_expected(bench, encoder, since, until, profile_at):
    """Transmit stream of the symbols accepted in [since, until), cut into messages that take
    profile_at(edge of their first symbol): the codeword of every whole message, then the
    symbols of an open one. Returns the stream, its codeword starts and the messages."""
    accepted = [(edge, symbol) for edge, beat in bench.tx_in if since <= edge < until for symbol in beat]
    stream, starts, messages = [], {}, []
    position = 0
    while position < len(accepted):
        profile = profile_at(accepted[position][0])
        part = accepted[position:position + profile.k]
        symbols = [symbol for _, symbol in part]
        whole = len(part) == profile.k
        messages.append(dict(profile=profile, start_edge=part[0][0], end_edge=part[-1][0] if whole else None,
                             first=len(stream), last=len(stream) + profile.n - 1))
        starts[len(stream)] = profile.tag
        stream.extend(encoder.encode(symbols, profile) if whole else symbols)
        position += profile.k
    return stream, starts, messages


def tx_compare(bench, stream, starts, since, until):
    """m_axis_tx transfers in [since, until) against the expected stream, beat by beat from its
    first symbol. Returns the number of symbols that left."""
    w, m = bench.w, bench.m
    seen = [(edge, data, raw) for edge, data, raw in bench.tx_out if since <= edge < until]
    for index, (edge, data, raw) in enumerate(seen):
        base = index * w
        symbols = stream[base:base + w]
        assert len(symbols) == w, f"m_axis_tx edge {edge}: beat {index} of the stream since edge {since} " \
                                  f"was never sent in, {len(stream)} symbols expected"
        user = dict(sop=0, sop_idx=0, tag=0)
        for offset in range(w):
            if base + offset in starts:
                user = dict(sop=1, sop_idx=offset, tag=starts[base + offset])
        got, got_user = unpack_symbols(data, m, w), tx_out_user(raw)
        wrong = [j for j in range(w) if got[j] != symbols[j]]
        assert not wrong, f"m_axis_tx edge {edge}: beat {index} of the stream since edge {since} differs " \
                          f"in {len(wrong)} symbols, first at {wrong[0]}"
        assert got_user == user, f"m_axis_tx edge {edge}: tuser {got_user}, expected {user}"
    return len(seen) * w


async def until(bench, condition, limit, what):
    for _ in range(limit):
        if condition():
            return bench.now()
        await RisingEdge(bench.dut.clk)
    raise AssertionError(f"{what}: not reached within {limit} cycles")


@cocotb.test()
async def resets(dut):
    bench, registers, coder = await setup(dut, seed_for(903), 40000)
    build, rng = bench.build, bench.rng
    w = build.w
    reset = build.reset_profile
    encoder = Encoder(coder.galois, build)
    first = random_profile(build, rng, 180, soft_en=0)
    second = random_profile(build, rng, 181, n=rng.randint(build.n_max - 40, build.n_max), soft_en=0)
    await registers.commit(first, regs.COMMIT_TX)
    await ClockCycles(dut.clk, 4)
    traffic = TxTraffic(bench)

    def inside(since, profile, done, margin):
        count = traffic.accepted(since)
        return count // profile.k >= done and 2 * w <= count % profile.k <= profile.k - margin * w

    async def released(record):
        await until(bench, lambda: any(edge >= record.first for edge, _ in bench.tx_in), 64,
                    "first transfer after rst_n")
        traffic.steady = False

    # rst_n in mid-message, the input held valid from before the assertion
    await until(bench, lambda: traffic.sent(0) >= 2 * first.n, 3000, "two codewords out before rst_n")
    traffic.steady = True
    await until(bench, lambda: inside(0, first, 2, 4), 200, "mid-message before rst_n")
    first_reset = await bench.reset_assert("rst_n")
    await ClockCycles(dut.clk, rng.randint(2, 12))
    await bench.reset_release(first_reset)
    await released(first_reset)

    # rst_n while m_axis_tx_tready holds the output, with a commit still pending on the open message
    since = first_reset.first
    await until(bench, lambda: traffic.sent(since) >= 2 * first.n, 3000, "two codewords out after rst_n")
    traffic.steady = True
    await until(bench, lambda: inside(since, first, 2, 8), 200, "mid-message before the hold")
    traffic.hold = True
    await until(bench, lambda: all(traffic.held(bench.now() - j) for j in range(1, 4)), 64, "held output")
    commit = await registers.commit(second, regs.COMMIT_TX)
    second_reset = await bench.reset_assert("rst_n")
    await ClockCycles(dut.clk, 2)
    traffic.hold = False
    await ClockCycles(dut.clk, rng.randint(1, 10))
    await bench.reset_release(second_reset)
    await released(second_reset)

    # presetn in mid-message, an access queued at once
    since = second_reset.first
    await until(bench, lambda: traffic.sent(since) >= 2 * second.n, 3000, "two codewords out before presetn")
    await until(bench, lambda: inside(since, second, 2, 16), 400, "mid-message before presetn")
    preset = await bench.reset_assert("presetn")
    (count,) = registers.queue([(False, regs.PROF_NK, 0, 0xF)])
    await ClockCycles(dut.clk, rng.randint(2, 6))
    await bench.reset_release(preset)
    access = await bench.apb_done(count)
    await until(bench, lambda: traffic.accepted(preset.first) >= second.k + 3 * reset.k + w, 3000,
                "three messages after presetn")
    traffic.feeding = False
    await tx_quiet(bench)
    await finish(bench, registers, coder)

    # resets and the first transfer after each rst_n
    # The specification bounds the rise of tready after rst_n for the receive input only. The
    # transmit input is held to the same four cycles, since an empty encoder has nothing to wait for.
    for record, held in ((first_reset, False), (second_reset, True)):
        where = f"rst_n from edge {record.first} to {record.release - 1}"
        rise = min(edge for edge in traffic.levels["in_ready"] if edge >= record.first)
        assert rise >= record.release, f"{where}: s_axis_tx_tready high at edge {rise}"
        assert rise - record.release <= 4, f"{where}: s_axis_tx_tready rose {rise - record.release} cycles after"
        assert all(edge in traffic.levels["in_valid"] for edge in range(record.release, rise + 1)), \
            f"{where}: s_axis_tx_tvalid was not held high from the release to the first ready cycle"
        after = [edge for edge, _ in bench.tx_in if edge >= record.first]
        assert after[0] == rise, f"{where}: first transfer at edge {after[0]}, tready rose at {rise}"
        assert not [edge for edge, _, _ in bench.tx_out if record.first <= edge <= rise], \
            f"{where}: m_axis_tx transfer between the assertion and the first input after it"
        if held:
            assert traffic.held(record.first - 1) and record.first not in traffic.levels["out_ready"], \
                f"{where}: the output was not held by m_axis_tx_tready at the assertion"
        bench.log.info(f"{where}: s_axis_tx_tready rose at {rise}, {rise - record.release} cycles after the release"
                       + (", output held at the assertion" if held else ""))
    low = set(bench.pready_low)
    ready = next(edge for edge in range(preset.first, bench.edge + 1) if edge not in low)
    assert ready >= preset.release, f"apb_pready high at edge {ready}, inside presetn"
    assert access.edge == ready, f"access queued in presetn completed at edge {access.edge}, pready rose at {ready}"
    assert access.data == regs.nk_word(reset), f"shadow 0x{access.data:x} after presetn"
    moving = [edge for edge, _ in bench.tx_in if preset.first <= edge < ready]
    moving += [edge for edge, _, _ in bench.tx_out if preset.first <= edge < ready]
    assert moving, "no transmit transfer while the register block was in reset"
    bench.log.info(f"presetn from edge {preset.first} to {preset.release - 1}: first access at {ready}, "
                   f"{len(moving)} transmit transfers meanwhile")

    # streams between the resets, against galois and reedsolo
    epochs = [(0, first_reset.first, lambda edge: first, None),
              (first_reset.first, second_reset.first, lambda edge: first, first),
              (second_reset.first, bench.edge + 1, lambda edge: second if edge < preset.first else reset, second)]
    for number, (since, until_edge, profile_at, expected) in enumerate(epochs):
        stream, starts, messages = tx_expected(bench, encoder, since, until_edge, profile_at)
        left = tx_compare(bench, stream, starts, since, until_edge)
        out = [message for message in messages if message["end_edge"] is not None and message["last"] < left]
        assert out, f"no whole codeword left m_axis_tx from edge {since}"
        if number < 2:
            assert messages[-1]["end_edge"] is None, f"rst_n at edge {until_edge} met no open message"
        if expected is not None:
            assert messages[0]["profile"] == expected and starts[0] == expected.tag, \
                f"first message after the rst_n at edge {since} not under tag {expected.tag}"
            assert out[0] is messages[0], f"first codeword after the rst_n at edge {since} did not leave whole"
        bench.log.info(f"transmit from edge {since}: {len(messages)} messages, {len(out)} codewords out "
                       f"and checked, tags {[message['profile'].tag for message in messages]}")
        if number == 1:
            broken = messages[-1]
            assert broken["start_edge"] < commit.edge, "the commit before the second rst_n met no open message"
    flight = [message for message in messages if message["start_edge"] < preset.first][-1]
    assert flight["end_edge"] is not None and flight["end_edge"] > ready + 2, \
        f"message open at presetn ended at edge {flight['end_edge']}, too close to the release at {ready}"
    following = messages[messages.index(flight) + 1]
    assert following["profile"] == reset and following["last"] < left, \
        "message after presetn not under the reset profile or not sent out"


# latency of a beat into an empty encoder (Transmit encoder, Parity)
EMPTY_LATENCY = {10: 63, 8: 59}


def depth_profile(build, rng, tag):
    ilv = rng.choice((0, 1, 2))
    n = rng.randint(11 * build.w, min(build.n_max, 64 * build.w >> ilv))
    t = rng.randint(1, build.t_limit)
    profile = Profile(n, n - 2 * t, t, tag=tag, ilv=ilv)
    assert profile.check(build), f"{profile} breaks the commit rules"
    return profile


def pause_runs(rng, cycles, run, pause):
    levels = []
    paused = rng.random() < 0.5
    while len(levels) < cycles:
        levels += [paused] * rng.randint(*(pause if paused else run))
        paused = not paused
    return levels[:cycles]


def rate_trial(rng, latency):
    """Input and output pause levels of one trial, a pair for every cycle: a prelude of random
    gaps and stalls whose last pause ends in its last cycle, then a stretch without pauses."""
    cycles = rng.randint(16, 96)
    inputs = pause_runs(rng, cycles, (1, 24), (1, 8))
    outputs = pause_runs(rng, cycles, (1, 24), (1, 12))
    ending = rng.choice(("input", "output", "both"))
    if ending != "output":
        gap = rng.choice(((1, 8), (1, 8), (9, latency), (latency, latency + 24)))
        gap = rng.randint(*gap)
        inputs = inputs[:max(0, cycles - gap)] + [True] * gap
        outputs = [False] * (len(inputs) - len(outputs)) + outputs
    if ending != "input":
        stall = rng.randint(1, 16)
        outputs[-stall:] = [True] * stall
    stretch = latency + rng.randint(16, 64)
    return inputs + [False] * stretch, outputs + [False] * stretch


def full_rate_runs(levels, base, latency):
    """(T, E, gaps) of every run of edges from T to E with s_axis_tx_tvalid and m_axis_tx_tready
    high at each and E at least T + latency, with the edges of the run that had no transfer out."""
    runs, start = [], None
    for offset, (in_valid, _, _, out_ready, _) in enumerate(levels + [(0, 0, 0, 0, 0)]):
        edge = base + offset
        if in_valid and out_ready:
            start = edge if start is None else start
            continue
        if start is not None and edge - 1 >= start + latency:
            gaps = [e for e in range(start, edge) if not levels[e - base][4]]
            runs.append((start, edge - 1, gaps))
        start = None
    return runs


def spans(edges):
    """Sorted edges as (first, last) spans of consecutive edges."""
    result = []
    for edge in edges:
        if result and result[-1][1] == edge - 1:
            result[-1][1] = edge
        else:
            result.append([edge, edge])
    return [tuple(span) for span in result]


def describe_run(levels, base, latency, commits, messages, run):
    start, end, gaps = run
    late = [e for e in gaps if e >= start + latency]
    window = range(max(base, start - 2 * latency), start)
    lows = {name: spans([e - start for e in window if not levels[e - base][index]])
            for index, name in ((0, "s_axis_tx_tvalid"), (1, "s_axis_tx_tready"), (3, "m_axis_tx_tready"))}
    nearby = [(edge - start, profile.tag, profile.depth, profile.n, profile.k)
              for edge, profile in commits if start - 2 * latency <= edge <= end]
    flight = [(m["tag"], m["profile"].depth, m["start_edge"] - start,
               None if m["end_edge"] is None else m["end_edge"] - start)
              for m in messages if m["start_edge"] <= end and (m["end_edge"] or end) >= start - 2 * latency]
    return (f"run from T = {start} to {end}: a full beat expected at every edge from T + {latency}, "
            f"none left at T + {[e - start for e in late[:8]]} (m_axis_tx_tvalid "
            f"{[levels[e - base][2] for e in late[:8]]}); low before T over offsets {lows}; "
            f"commits (offset, tag, I, n, k) {nearby}; messages (tag, I, first, last) {flight}")


@cocotb.test()
async def output_rate(dut):
    bench, registers, coder = await setup(dut, seed_for(904), 40000)
    build, rng = bench.build, bench.rng
    latency = EMPTY_LATENCY[build.m]
    trials = 16

    # pause schedule and commits of every trial
    inputs, outputs, commit_plan = [], [], []
    for number in range(trials):
        first = len(inputs)
        trial_inputs, trial_outputs = rate_trial(rng, latency)
        inputs += trial_inputs
        outputs += trial_outputs
        if rng.random() < 0.8:
            commit_plan.append(rng.randint(first, len(inputs) - latency))
    commit_plan.sort()

    def schedule(levels):
        yield from levels
        while True:
            yield False

    # per-edge levels: input valid and ready, output valid and ready, a transfer out
    levels = []
    base = bench.now() + 1

    async def sample():
        signals = (dut.s_axis_tx_tvalid, dut.s_axis_tx_tready, dut.m_axis_tx_tvalid, dut.m_axis_tx_tready)
        while True:
            await RisingEdge(dut.clk)
            values = [int(signal.value) for signal in signals]
            levels.append((*values, values[2] & values[3]))

    async def feed():
        while True:
            if bench.tx_source.count() < 2:
                bench.tx_send([rng.getrandbits(build.m) for _ in range(8 * build.w)])
            await RisingEdge(dut.clk)

    cocotb.start_soon(sample())
    await RisingEdge(dut.clk)
    start = bench.now()
    bench.tx_source.set_pause_generator(schedule(inputs))
    bench.tx_sink.set_pause_generator(schedule(outputs))
    feeder = cocotb.start_soon(feed())

    # commits at planned cycles, each one left to complete before the next
    commits = []
    for number, cycle in enumerate(commit_plan):
        if bench.now() < start + cycle:
            await ClockCycles(dut.clk, start + cycle - bench.now())
        profile = depth_profile(build, rng, 1 + number)
        record = await registers.commit(profile, regs.COMMIT_TX)
        commits.append((record.edge, profile))
    if bench.now() < start + len(inputs):
        await ClockCycles(dut.clk, start + len(inputs) - bench.now())
    feeder.cancel()
    await tx_quiet(bench)

    # runs of full rate against the latency bound
    sent = {base + offset for offset, level in enumerate(levels) if level[4]}
    assert sent == {edge for edge, _, _ in bench.tx_out if edge >= base}, "edge numbering of the levels is off"
    runs = full_rate_runs(levels, base, latency)
    offsets = [max(gaps) - first for first, _, gaps in runs if gaps]
    late = [(first, last, gaps) for first, last, gaps in runs if gaps and max(gaps) >= first + latency]
    depths = sorted({profile.depth for _, profile in commits})
    board = await finish(bench, registers, coder, settle=10)
    messages = board.tx.messages()
    for run in late[:4]:
        bench.log.error(describe_run(levels, base, latency, commits, messages, run))
    bench.log.info(f"output rate: {len(runs)} runs of at least {latency} cycles over {len(levels)} cycles, "
                   f"{len(commits)} commits of depths {depths}, last gap at T + {max(offsets, default=None)} "
                   f"at most, T + {latency - 1} in {offsets.count(latency - 1)} runs")
    assert len(runs) >= trials, f"only {len(runs)} runs at full rate for {trials} trials"
    assert not late, f"{len(late)} runs left an edge without a full beat at or after T + {latency}, " \
                     f"first {describe_run(levels, base, latency, commits, messages, late[0])}"
