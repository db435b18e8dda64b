import cocotb
import numpy as np
from cocotb.triggers import ClockCycles
from crs_model import channel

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
