import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from crs_model import Profile
from crs_model.chase import chase_decode
from crs_model.header import RECEIVED, decode
from crs_model.header_bench import TARGET
from crs_model.header_codes import header_code
from crs_model.profile import deinterleave
from crs_model.regs import handover_edge
from crs_model.rx_header import BankDescriptor, pack_header

from tb import apb as regs
from tb.fields import rx_out_user, slot_status, tx_out_user, unpack_symbols
from tb.plan import Plan
from tb.scoreboard import Scoreboard
from tb.traffic import finish, seed_for, settle_and_read, setup
from top_header import HeaderPlan, header_problems, noisy_words, program_bank

COUNTER_READS = regs.COUNTERS + [regs.IRQ_STATUS]

LATENCY = 1024
BLOCK_BEATS_MAX = 64
CW_GAP_MAX = 8


def large(bench):
    return bench.build.m == 10


def block_profile(build, rng, tag, ilv=None, n=None, t=None, eta=None, soft_en=None):
    ilv = rng.choice((0, 1, 2)) if ilv is None else ilv
    top = min(build.n_max, BLOCK_BEATS_MAX * build.w >> ilv)
    n = rng.randint(11 * build.w, top) if n is None else n
    t = rng.randint(1, 16) if t is None else t
    eta = rng.randint(0, build.eta_max) if eta is None else eta
    soft_en = rng.randint(0, 1) if soft_en is None else soft_en
    profile = Profile(n, n - 2 * t, t, eta, soft_en, 0, tag, ilv)
    assert profile.check(build), f"{profile} breaks the commit rules"
    return profile


def block_cycles(profile, w):
    """Cycles of a block on the line at full rate, the codeword time of an interleaved profile."""
    return -(-profile.span // w)


def line_stream(bench, records):
    """Line symbols and (position, tag) of every start seen in m_axis_tx records."""
    stream, starts = [], []
    for _, data, raw in records:
        user = tx_out_user(raw)
        if user["sop"]:
            starts.append((len(stream) + user["sop_idx"], user["tag"]))
        stream.extend(unpack_symbols(data, bench.m, bench.w))
    return stream, starts


def tx_blocks(bench, profiles):
    """Complete blocks on m_axis_tx as (profile, line symbols), in order."""
    stream, starts = line_stream(bench, bench.tx_out)
    blocks = []
    for start, tag in starts:
        profile = profiles[tag]
        if start + profile.span <= len(stream):
            blocks.append((profile, stream[start:start + profile.span]))
    return blocks


def check_blocks(plan, records, where):
    """Every codeword with at most t errors is corrected and carries the block's tag and I."""
    for record in records:
        words, status, user = plan.released_block(record)
        profile = record["profile"]
        name = f"{where}: block at index {record['index']} (tag {profile.tag}, I = {profile.depth})"
        assert user is not None, f"{name} not released"
        assert user["eop"] and user["eop_tag"] == profile.tag and user["eop_ilv"] == profile.ilv, \
            f"{name} ends with eop {user['eop']} tag {user['eop_tag']} ilv {user['eop_ilv']}"
        for slot in range(profile.depth, 4):
            assert not any(slot_status(user, slot).values()), f"{name}: slot {slot} is not zero"
        for slot, (word, flags) in enumerate(zip(words, status)):
            if record["errors"][slot] <= profile.t:
                assert not flags["uncorr"] and word == record["words"][slot], \
                    f"{name}: codeword {slot} with {record['errors'][slot]} errors not corrected ({flags})"
                assert flags["corr_cnt"] == record["errors"][slot], \
                    f"{name}: codeword {slot} corr_cnt {flags['corr_cnt']}, {record['errors'][slot]} errors"


def watch(bench, condition):
    """Edges at which condition(dut) holds, from now on."""
    edges = set()

    async def sample():
        while True:
            await RisingEdge(bench.dut.clk)
            if condition(bench.dut):
                edges.add(bench.now())

    cocotb.start_soon(sample())
    return edges


def output_held(dut):
    return int(dut.m_axis_tx_tvalid.value) and not int(dut.m_axis_tx_tready.value)


def depth_splits(records, w):
    """Block starts that share their beat with the end of a block of another I."""
    count = 0
    for before, after in zip(records, records[1:]):
        joined = after["index"] == before["index"] + (before["sop_idx"] + before["profile"].span - 1) // w
        if joined and after["sop_idx"] and before["profile"].depth != after["profile"].depth:
            count += 1
    return count


def latency_figures(bench, plan):
    accepted = [edge for edge, _ in bench.rx_in if edge >= plan.start]
    released = sorted(edge for edge, (_, user) in bench.rx_out.items()
                      if edge >= plan.start and not rx_out_user(user)["nodata"])
    latency = [out - inp for inp, out in zip(accepted, released)]
    low = [edge for edge in bench.rx_ready_low if accepted[0] <= edge <= accepted[-1]]
    return accepted, released, latency, low


@cocotb.test()
async def target1_switches(dut):
    bench, registers, coder = await setup(dut, seed_for(1101), 80000)
    build, rng = bench.build, bench.rng
    count = 40

    # random commits among I = 1, 2 and 4, each adopted at the next block start
    plan = Plan(bench, coder, build.reset_profile)
    depths = [0, 1, 2] * 8
    rng.shuffle(depths)
    index = plan.index + rng.randint(0, 20)
    for tag, ilv in enumerate(depths, start=1):
        plan.commit(block_profile(build, rng, tag, ilv), index)
        index += rng.randint(9, 80)

    # blocks back to back, so every block end shares its beat with the next start
    # Long blocks can pass over a depth's commits, so blocks go on until every depth was adopted.
    while len(plan.codewords) < count or (
            len({record["profile"].depth for record in plan.codewords}) < 3 and len(plan.codewords) < 2 * count):
        profile = plan.adopted(plan.index) or plan.profile
        plan.block(errors=[rng.randint(0, profile.t) for _ in range(profile.depth)])
    plan.filler()
    await plan.run(registers)
    await settle_and_read(bench, registers)
    plan.check_edges()

    accepted, released, latency, low = latency_figures(bench, plan)
    ends = {edge - LATENCY for edge, (_, user) in bench.rx_out.items() if rx_out_user(user)["eop"]}
    end_latency = [out - inp for inp, out in zip(accepted, released) if inp in ends]
    seen = sorted({record["profile"].depth for record in plan.codewords})
    splits = depth_splits(plan.codewords, build.w)
    bench.log.info(
        f"target 1 with interleaving: {len(accepted)} beats over {accepted[-1] - accepted[0] + 1} cycles, "
        f"{len(plan.codewords)} blocks of depths {seen}, {splits} split beats between depths, "
        f"{len(plan.commits)} commits, latency {min(latency)}..{max(latency)}, {len(end_latency)} block "
        f"ends at {min(end_latency, default=None)}..{max(end_latency, default=None)} cycles")
    Scoreboard(bench, check_tx=False, galois_code=coder.galois).check()
    assert not low, f"tready low in {len(low)} cycles of traffic"
    assert len(released) == len(accepted), f"{len(accepted)} beats in, {len(released)} out"
    assert min(latency) == max(latency) == LATENCY, f"latency {min(latency)}..{max(latency)}"
    assert seen == [1, 2, 4], f"depths {seen} in the traffic"
    assert splits >= 4, f"only {splits} split beats join blocks of different I"
    assert len(end_latency) == len(plan.codewords), f"{len(end_latency)} block ends for {len(plan.codewords)} blocks"
    check_blocks(plan, plan.codewords, "target 1")


@cocotb.test()
async def commit_checks(dut):
    bench, registers, coder = await setup(dut, seed_for(1102), 10000)
    build = bench.build
    w = build.w
    shortest = 11 * w
    longest = min(build.n_max, BLOCK_BEATS_MAX * w // 4)
    accepted = [Profile(longest, longest - 32, 16, 0, 0, 0, 1, 2),
                Profile(build.n_max, build.n_max - 2, 1, 0, 0, 0, 2, 1),
                Profile(shortest, shortest - 2, 1, 0, 0, 0, 6, 2),
                Profile(shortest, shortest - 32, 16, 0, 0, 0, 7, 1)]
    refused = [Profile(shortest, shortest - 2, 1, 0, 0, 0, 3, 3),
               Profile(build.n_max, build.n_max - 2, 1, 0, 0, 0, 4, 3),
               Profile(shortest - 1, shortest - 3, 1, 0, 0, 0, 8, 1),
               Profile(shortest - 1, shortest - 33, 16, 0, 0, 0, 9, 2)]
    if BLOCK_BEATS_MAX * w // 4 < build.n_max:
        # the smallest block above 64 W that a 4-way profile can name
        refused.append(Profile(longest + 1, longest - 31, 16, 0, 0, 0, 5, 2))
    for profile in accepted:
        assert profile.check(build), f"model refuses {profile}"
    for profile in refused:
        assert not profile.check(build), f"model accepts {profile}"
        record = await registers.commit(profile)
        assert record.slverr, f"commit of {profile} accepted"
    status = await registers.read(regs.STATUS)
    assert status.data & 0x3FFFF == 0, f"STATUS 0x{status.data:x} after refusals"
    for profile in accepted:
        record = await registers.commit(profile)
        assert not record.slverr, f"commit of {profile} refused"
        await ClockCycles(dut.clk, 4)
        status = await registers.read(regs.STATUS)
        assert status.data & 0x3FFFF == profile.tag * 0x101, f"STATUS 0x{status.data:x} after {profile}"

    # a refusal leaves the adopted profile alone
    for profile in refused:
        record = await registers.commit(profile)
        assert record.slverr, f"commit of {profile} accepted after {accepted[-1]}"
    status = await registers.read(regs.STATUS)
    assert status.data & 0x3FFFF == accepted[-1].tag * 0x101, f"STATUS 0x{status.data:x} after late refusals"
    control = await registers.read(regs.PROF_CTL)
    assert control.data == refused[-1].ctl_word(), f"PROF_CTL 0x{control.data:x} after {refused[-1]}"
    await registers.write(regs.PROF_CTL, 0xFFFF_FFFF)
    control = await registers.read(regs.PROF_CTL)
    assert control.data == 0xFF33_171F, f"PROF_CTL 0x{control.data:x} after writing ones"
    await finish(bench, registers, coder, settle=10, check_tx=False)


async def tx_quiet(bench, rounds=3, cycles=40):
    await bench.tx_source.wait()
    count, still = len(bench.tx_out), 0
    while still < rounds:
        await ClockCycles(bench.dut.clk, cycles)
        still = still + 1 if len(bench.tx_out) == count else 0
        count = len(bench.tx_out)


async def tx_start_seen(bench, tag, limit=4000):
    """Wait for a block start with the tag on m_axis_tx."""
    checked = 0
    for _ in range(limit):
        for _, _, raw in bench.tx_out[checked:]:
            user = tx_out_user(raw)
            if user["sop"] and user["tag"] == tag:
                return
        checked = len(bench.tx_out)
        await RisingEdge(bench.dut.clk)
    raise AssertionError(f"no block with tag {tag} left m_axis_tx within {limit} cycles")


def random_symbols(bench, beats):
    return [bench.rng.randrange(1 << bench.m) for _ in range(beats * bench.w)]


async def tx_switches(bench, registers, profiles, spacing, sent, queued=64):
    """Transmit commits, each once the block that took the one before it has left, so that none is
    replaced unadopted. The input gets `queued` more beats whenever fewer are waiting."""
    symbols = random.Random(bench.rng.randrange(1 << 30))

    async def feed(sent):
        while True:
            if sent - len(bench.tx_in) < queued:
                bench.tx_send([symbols.randrange(1 << bench.m) for _ in range(queued * bench.w)])
                sent += queued
            await RisingEdge(bench.dut.clk)

    feeder = cocotb.start_soon(feed(sent))
    for profile in profiles:
        await ClockCycles(bench.dut.clk, bench.rng.randint(*spacing))
        await registers.commit(profile, regs.COMMIT_TX)
        await tx_start_seen(bench, profile.tag)
    feeder.cancel()


@cocotb.test()
async def transmit_blocks(dut):
    bench, registers, coder = await setup(dut, seed_for(1103), 60000)
    build, rng = bench.build, bench.rng
    beats = 500 if large(bench) else 400

    # gaps and backpressure, the depth switched mid-stream
    held = watch(bench, output_held)
    bench.tx_pause(0.2, 0.3)
    bench.tx_send(random_symbols(bench, beats))
    profiles = [block_profile(build, rng, 150 + number, ilv) for number, ilv in enumerate((2, 1, 0, 2, 1, 2))]
    await tx_switches(bench, registers, profiles, (30, 120), beats)
    await tx_quiet(bench)

    # full rate with the output always ready
    held_cycles = len(held)
    bench.tx_pause(0.0, 0.0)
    first = len(bench.tx_out)
    boundary = bench.now()
    starved = watch(bench, lambda dut: not int(dut.s_axis_tx_tvalid.value))
    bench.tx_send(random_symbols(bench, 300))
    profiles = [block_profile(build, rng, 160 + number, ilv) for number, ilv in enumerate((1, 2, 0, 2))]
    await tx_switches(bench, registers, profiles, (20, 60), len(bench.tx_in) + 300)
    await tx_quiet(bench)
    edges = [edge for edge, _, _ in bench.tx_out[first + 4:-4]]
    gaps = sum(1 for a, b in zip(edges, edges[1:]) if b != a + 1)
    last_in = max(edge for edge, _ in bench.tx_in)
    starved = sorted(edge for edge in starved if boundary + 4 < edge < last_in)
    assert not starved, f"s_axis_tx_tvalid low at edges {starved[:8]} of the full-rate stream"
    board = await finish(bench, registers, coder, settle=10)
    blocks = [message for message in board.tx.messages() if message["codeword"]]
    phases = [sorted({m["profile"].depth for m in blocks if (m["start_edge"] >= boundary) == late})
              for late in (False, True)]
    bench.log.info(f"interleaved transmit: depths {phases[0]} with {held_cycles} held cycles, then "
                   f"{len(edges)} output beats at full rate with {gaps} gaps, depths {phases[1]}")
    assert gaps == 0, f"m_axis_tx left {gaps} gaps at full rate"
    assert held_cycles, "m_axis_tx_tready never held the output"
    assert phases == [[1, 2, 4], [1, 2, 4]], f"depths {phases} on m_axis_tx under backpressure and at full rate"


def odd_chain(bench):
    """Profiles whose blocks, one each and back to back from lane 0, start an I = 2 block on an
    odd lane after an odd-length I = 1 codeword, and I = 4 blocks off a multiple of four after
    odd lengths at I = 1 and I = 2."""
    if large(bench):
        shapes = [(545, 8, 0), (545, 5, 1), (561, 6, 2), (544, 12, 2), (547, 7, 0), (561, 6, 2)]
    else:
        shapes = [(177, 8, 0), (181, 5, 1), (179, 6, 2), (254, 12, 2), (179, 7, 0), (179, 6, 2)]
    tags = {}
    chain = []
    for n, t, ilv in shapes:
        tags.setdefault((n, t, ilv), len(tags) + 1)
        chain.append(Profile(n, n - 2 * t, t, 0, 0, 0, tags[(n, t, ilv)], ilv))
    return chain


@cocotb.test()
async def odd_switch_loopback(dut):
    bench, registers, coder = await setup(dut, seed_for(1104), 60000)
    build, rng = bench.build, bench.rng
    w = build.w
    chain = odd_chain(bench)
    profiles = {profile.tag: profile for profile in chain}
    lanes, position = [], 0
    for profile in chain:
        lanes.append((profile.tag, position % w))
        position += profile.span

    # the encoder at full rate, each profile committed once the block before it has started
    await registers.commit(chain[0], regs.COMMIT_TX)
    await ClockCycles(dut.clk, 4)
    offsets = [0]
    for profile in chain:
        offsets.append(offsets[-1] + profile.depth * profile.k)
    bench.tx_send(random_symbols(bench, (offsets[-1] + 2 * chain[-1].span) // w + 2))
    for number, following in enumerate(chain[1:]):
        while len(bench.tx_in) * w <= offsets[number]:
            await ClockCycles(dut.clk, 1)
        await registers.commit(following, regs.COMMIT_TX)
    await tx_quiet(bench)
    blocks = tx_blocks(bench, profiles)
    starts = line_stream(bench, bench.tx_out)[1]
    seen = [(tag, start % w) for start, tag in starts][:len(chain)]
    assert seen == lanes, f"encoder blocks start at (tag, lane) {seen}, expected {lanes}"
    chain_beats = -(-position // w)
    edges = [edge for edge, _, _ in bench.tx_out[:chain_beats]]
    gaps = sum(1 for a, b in zip(edges, edges[1:]) if b != a + 1)
    assert len(edges) == chain_beats and gaps == 0, \
        f"m_axis_tx took {edges[-1] - edges[0] + 1} cycles for the {chain_beats} beats of the switches"

    # the encoder's blocks back into the receiver, errors in every codeword
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(blocks[0][0], 8, regs.COMMIT_RX)
    plan.idle(4)
    records = []
    for profile, line in blocks:
        if (plan.adopted(plan.index) or plan.profile) != profile:
            plan.commit(profile, plan.index - 3, regs.COMMIT_RX)
        words = deinterleave(line, profile.depth)
        records.append(plan.block(words=words, errors=[rng.randint(1, profile.t) for _ in words]))
    plan.filler()
    await plan.run(registers)
    await finish(bench, registers, coder)
    plan.check_edges()
    bench.log.info(f"odd-lane switches: {len(blocks)} encoder blocks looped back, first starts "
                   f"(tag, lane) {seen}")
    check_blocks(plan, records, "loopback")


def burst_plan(bench, coder):
    """Blocks with line bursts of I·t and I·t + 1 symbols, each failure followed by 31 codewords
    that decode."""
    build, rng = bench.build, bench.rng
    if large(bench):
        cases = [Profile(1023, 999, 12, 0, 0, 0, 21, 1), Profile(768, 736, 16, build.eta_max, 1, 0, 22, 2),
                 Profile(545, 525, 10, 3, 1, 0, 23, 1)]
    else:
        cases = [Profile(255, 231, 12, 0, 0, 0, 21, 1), Profile(255, 223, 16, build.eta_max, 1, 0, 22, 2),
                 Profile(177, 157, 10, 3, 1, 0, 23, 2)]
    plan = Plan(bench, coder, build.reset_profile)
    bursts = []
    for profile in cases:
        plan.filler()
        plan.commit(profile, plan.index + 1)
        plan.idle(12)
        depth, t = profile.depth, profile.t
        for number, length in enumerate((depth * t, depth * t + 1, depth * t, depth * t + 1)):
            start = rng.randrange(profile.span - length + 1)

            # the I·t bursts take the first and the last line symbols of their blocks
            if number == 0:
                start = 0
            elif number == 2:
                start = profile.span - length
            weak = profile.soft_en and length % depth and len(bursts) % 2
            bursts.append((plan.block(burst=(start, length, weak)), length))
            for _ in range(-(-31 // depth) if length % depth else 1):
                plan.block(errors=[rng.randint(0, t // 2) for _ in range(depth)])
    plan.filler()
    return plan, bursts


def check_bursts(plan, bursts, reports):
    """Codewords of a burst with at most t errors are corrected, the one with t + 1 is released
    as the model decodes it. Returns the count of each outcome of the t + 1 codewords."""
    outcomes = {}
    for record, length in bursts:
        profile = record["profile"]
        words, status, user = plan.released_block(record)
        assert user is not None, f"burst block at index {record['index']} not released"
        heavy = [slot for slot, count in enumerate(record["errors"]) if count > profile.t]
        assert len(heavy) == length - profile.depth * profile.t, f"burst of {length} gives {record['errors']}"
        for slot, (word, flags) in enumerate(zip(words, status)):
            if slot not in heavy:
                assert not flags["uncorr"] and word == record["words"][slot], \
                    f"tag {profile.tag}: codeword {slot} of a {length}-symbol burst not corrected"
                assert not flags["rescued"] and flags["corr_cnt"] == record["errors"][slot], \
                    f"tag {profile.tag}: codeword {slot} of a {length}-symbol burst not hard decoded ({flags})"
                continue
            report = reports[(plan.start + record["index"], slot)]
            outcome = "rescued" if report["rescued"] else "flagged" if report["uncorr"] else "miscorrected"
            outcomes[outcome] = outcomes.get(outcome, 0) + 1
            expected = {name: report[name] for name in flags}
            assert flags == expected and word == report["released"], \
                f"tag {profile.tag}: codeword {slot} with t + 1 errors released as {flags}, model {expected}"
    return outcomes


@cocotb.test()
async def line_bursts(dut):
    bench, registers, coder = await setup(dut, seed_for(1105), 80000)
    plan, bursts = burst_plan(bench, coder)
    await registers.write(regs.IRQ_ENABLE, 0xF)
    await plan.run(registers)
    board = await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()
    reports = {(r["start_edge"], r["slot"]): r for r in board.rx.codewords() if r["state"] == "decoded"}
    outcomes = check_bursts(plan, bursts, reports)
    bench.log.info(f"line bursts: {len(bursts)} bursts, t + 1 codewords {outcomes}")
    assert outcomes.get("rescued") and outcomes.get("flagged"), f"t + 1 codewords {outcomes}, not both outcomes"


def rescuable(coder, profile, word, rng):
    """t + 1 symbol errors, one of them a single bit at confidence 0, so the first flip decodes."""
    m = coder.build.m
    positions = rng.sample(range(profile.n), profile.t + 1)
    sent = list(word)
    levels = [coder.levels(s, 3) for s in word]
    for number, position in enumerate(positions):
        if number == 0:
            bit = rng.randrange(m)
            sent[position] ^= 1 << bit
            levels[position] = coder.levels(sent[position], 3)
            levels[position][bit] = 3 if (sent[position] >> bit) & 1 == 0 else 4
        else:
            sent[position] ^= rng.randrange(1, 1 << m)
            levels[position] = coder.levels(sent[position], 2)
    return sent, levels


def failing_block(plan, coder, profile, gaps=None):
    """A block whose every codeword fails the hard decode and is rescued by the model."""
    words = [coder.codeword(profile) for _ in range(profile.depth)]
    sent, levels = [], []
    for word in words:
        received, level = rescuable(coder, profile, word, plan.bench.rng)
        flat = [v for per in level for v in per]
        assert chase_decode(coder.code(profile), received, flat, profile.eta).word == word, \
            "stimulus not rescued by the model"
        sent.append(received)
        levels.append(level)
    return plan.block(words=words, sent=sent, levels=levels, gaps=gaps)


def chase_plan(bench, coder):
    """Four failing codewords in one 4-way block and 124 that decode, then two failing codewords
    in each of two 2-way blocks."""
    build, rng = bench.build, bench.rng
    n = 768 if large(bench) else 255
    four = Profile(n, n - 32, 16, build.eta_max, 1, 0, 31, 2)
    two = Profile(n, n - 32, 16, build.eta_max, 1, 0, 32, 1)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(four, 8)
    plan.idle(4)

    failing = [failing_block(plan, coder, four)]
    for _ in range(31):
        plan.block(errors=[rng.randint(0, 4) for _ in range(4)])
    plan.filler()
    plan.commit(two, plan.index + 1)
    plan.idle(12)
    failing += [failing_block(plan, coder, two), failing_block(plan, coder, two)]
    for _ in range(16):
        plan.block(errors=[rng.randint(0, 4) for _ in range(2)])
    plan.filler()
    return plan, failing


def check_rescues(plan, failing):
    for record in failing:
        words, status, user = plan.released_block(record)
        assert user is not None, f"block at index {record['index']} not released"
        for slot, flags in enumerate(status):
            assert flags["rescued"] and not flags["uncorr"] and not flags["timeout"], \
                f"codeword {slot} of the block at index {record['index']} (I = {record['depth']}): {flags}"
            assert words[slot] == record["words"][slot], f"codeword {slot} rescued to another word"


@cocotb.test()
async def chase_blocks(dut):
    bench, registers, coder = await setup(dut, seed_for(1106), 120000)
    plan, failing = chase_plan(bench, coder)
    await plan.run(registers)
    await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()
    check_rescues(plan, failing)


def spread_gaps(rng, beats, count):
    """Idle cycles after random closed beats of a block of the given beats, count in all."""
    gaps = {}
    for _ in range(count):
        closed = rng.randint(1, beats - 1)
        gaps[closed] = gaps.get(closed, 0) + 1
    return gaps


def longest_plan(bench, coder):
    """4-way blocks of the longest span, 65 beats from past lane 0 with eight idle cycles inside:
    one that decodes, a second in its last beat whose four codewords need the Chase engine, and a
    third with its idle cycles together."""
    build, rng = bench.build, bench.rng
    w = build.w
    n = min(build.n_max, BLOCK_BEATS_MAX * w // 4)
    four = Profile(n, n - 32, 16, build.eta_max, 1, 0, 47, 2)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(four, 8)
    plan.idle(4)

    # 1,020 symbols move the next start back four lanes on the small build, so that every
    # block still ends in its 65th beat
    plan.filler(rng.randrange(13, w))
    decoded = [plan.block(errors=[rng.randint(0, four.t) for _ in range(4)],
                          gaps=spread_gaps(rng, 65, CW_GAP_MAX))]
    failing = [failing_block(plan, coder, four, gaps=spread_gaps(rng, 65, CW_GAP_MAX))]
    decoded.append(plan.block(errors=[rng.randint(0, four.t) for _ in range(4)],
                              gaps={rng.randint(1, 64): CW_GAP_MAX}))
    for _ in range(8):
        plan.block(errors=[rng.randint(0, 4) for _ in range(4)])
    plan.filler()
    assert all(record["sop_idx"] + four.span > 64 * w for record in decoded + failing), \
        "a longest block starts too early in its beat"
    return plan, decoded, failing


@cocotb.test()
async def longest_blocks(dut):
    bench, registers, coder = await setup(dut, seed_for(1110), 60000)
    plan, decoded, failing = longest_plan(bench, coder)
    await plan.run(registers)
    await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()
    check_blocks(plan, decoded, "longest span")
    check_rescues(plan, failing)


def framing_plan(bench, coder):
    """Blocks of I = 2 and 4 closed by a strobe, nine idle cycles in a row or spread over the block,
    a strobe with an index of W or more and a header strobe, each followed at once by a block of
    another I and tag."""
    build, rng = bench.build, bench.rng
    w = build.w
    n = 11 * w + 3
    two = [Profile(n, n - 8, 4, 0, 0, 0, 41, 1), Profile(n + 4, n - 2, 3, 0, 0, 0, 42, 1)]
    four = [Profile(n + 2, n - 8, 5, 0, 0, 0, 43, 2), Profile(n + 5, n - 7, 6, 0, 0, 0, 44, 2)]
    single = Profile(n + 1, n - 5, 3, 0, 0, 0, 45, 0)
    cases = [("strobe", two[0], four[0]), ("strobe", four[0], single), ("gap", two[0], four[1]),
             ("gap", four[1], two[1]), ("rejected", two[1], single), ("rejected", four[0], two[0]),
             ("header", four[1], two[1]), ("header", two[0], four[0]), ("spread", four[0], two[1]),
             ("spread", two[1], four[1])]
    plan = Plan(bench, coder, build.reset_profile)
    stream = plan.stream
    aborted, following = [], []

    def partial(profile, count, offset, gaps=None):
        plan.filler((offset - stream.position) % w)
        words = [coder.codeword(profile) for _ in range(profile.depth)]
        stream.strobe()
        stream.put([words[q % profile.depth][q // profile.depth] for q in range(count)], gaps=gaps)
        aborted.append(profile)

    for kind, closing, opening in cases:
        plan.filler()
        plan.commit(closing, plan.index + 1)
        plan.idle(12)
        beats = rng.randint(2, closing.span // w - 4)
        offset = rng.randrange(w)
        if kind == "strobe":
            # the next block's strobe lands inside this one, with a pending profile
            partial(closing, beats * w + rng.randrange(w), offset)
            plan.commit(opening, plan.index - 1)
        elif kind == "gap":
            partial(closing, beats * w - offset, offset)
            plan.commit(opening, plan.index - 1)
            plan.idle(CW_GAP_MAX + 1)
        elif kind == "spread":
            # idle cycles inside the block and after its last beat, nine in all
            inside = rng.randint(1, CW_GAP_MAX)
            partial(closing, beats * w - offset, offset, gaps={rng.randint(1, beats - 1): inside})
            plan.commit(opening, plan.index - 1)
            plan.idle(CW_GAP_MAX + 1 - inside)
        else:
            # a strobe with an index of W or more acts after its beat, a header strobe at symbol 0
            partial(closing, beats * w + rng.randrange(w), offset)
            plan.commit(opening, plan.index - 1)
            plan.filler()
            stream.strobe(*((0, w + 3) if kind == "rejected" else (1, 0)))
            plan.filler()
        following.append(plan.block(errors=[rng.randint(0, opening.t) for _ in range(opening.depth)]))
    plan.filler()
    return plan, aborted, following


def check_aborts(bench, plan, aborted, following):
    """Every aborted block reports its own tag and I, and the block after it decodes whole."""
    aborts = [rx_out_user(user) for _, (_, user) in sorted(bench.rx_out.items()) if rx_out_user(user)["abort"]]
    seen = [(a["abort_tag"], a["abort_ilv"]) for a in aborts]
    assert seen == [(p.tag, p.ilv) for p in aborted], f"aborts (tag, ilv) {seen}"
    check_blocks(plan, following, "after an abort")


@cocotb.test()
async def block_framing(dut):
    bench, registers, coder = await setup(dut, seed_for(1107), 60000)
    plan, aborted, following = framing_plan(bench, coder)
    await registers.write(regs.IRQ_ENABLE, 0xF)
    await plan.run(registers)
    await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()
    check_aborts(bench, plan, aborted, following)


@cocotb.test()
async def commit_latency_blocks(dut):
    bench, registers, coder = await setup(dut, seed_for(1108), 80000)
    build, rng = bench.build, bench.rng
    w = build.w

    # idle: both directions show the commit within two cycles
    for number, ilv in enumerate((2, 1, 0, 2)):
        profile = block_profile(build, rng, 60 + number, ilv)
        await FallingEdge(dut.clk)
        edge = bench.now() + 12
        await registers.commit_at(profile, edge)
        status = await registers.read_at(regs.STATUS, edge + 4)
        assert status.data & 0xFFFF == profile.tag * 0x101 and not status.data >> 16 & 3, \
            f"STATUS 0x{status.data:x} four cycles after an idle commit of I = {profile.depth}"

    # receive busy with the transmit output held, so that the transmit side keeps its commits
    # pending, and commits at random times among the depths
    bench.tx_pause(0.0, 1.0)
    bench.tx_send(random_symbols(bench, 60))
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(block_profile(build, rng, 70, 2), 8)
    plan.idle(4)
    tag, index = 71, 40
    while len(plan.codewords) < 30:
        if plan.index > index and len(plan.commits) < 12:
            at = max(plan.index + rng.randint(1, 40), plan.commits[-1][0] + 9)
            plan.commit(block_profile(build, rng, tag, rng.choice((0, 1, 2))), at)
            tag += 1
            # a block spans at most 65 beats, so every commit is adopted before the next one
            index = at + rng.randint(70, 120)
        profile = plan.adopted(plan.index) or plan.profile
        plan.block(errors=[rng.randint(0, profile.t) for _ in range(profile.depth)])
    plan.filler()
    await plan.run(registers)
    await bench.rx_drain()

    # transmit busy at full rate, then under backpressure, with commits among the depths. Each
    # commit waits until the block that took the one before it has left, so none is replaced.
    held = watch(bench, output_held)
    bench.tx_pause(0.0, 0.0)
    bench.tx_send(random_symbols(bench, 600))
    sent = 660
    tx_commits = []
    for number in range(8):
        if number == 4:
            bench.tx_pause(0.0, 0.4)
        if sent - len(bench.tx_in) < 300:
            bench.tx_send(random_symbols(bench, 200))
            sent += 200
        await ClockCycles(dut.clk, rng.randint(40, 140))
        profile = block_profile(build, rng, 90 + number, rng.choice((0, 1, 2)))
        record = await registers.commit(profile, regs.COMMIT_TX)
        tx_commits.append((record.edge, profile, number >= 4))
        await tx_start_seen(bench, profile.tag)
    await tx_quiet(bench)
    board = await finish(bench, registers, coder)
    plan.check_edges()

    # receive: commit to the strobe that adopts it, against the block then open
    starts = [(edge - LATENCY, rx_out_user(user)["sop_tag"]) for edge, (_, user) in sorted(bench.rx_out.items())
              if rx_out_user(user)["sop"]]
    worst = 0.0
    for index, profile, _ in plan.commits[1:]:
        edge = plan.start + index
        if not any(record["index"] > index for record in plan.codewords):
            continue
        open_block = max((r for r in plan.codewords if plan.start + r["index"] <= edge), key=lambda r: r["index"])
        span = block_cycles(open_block["profile"], w)
        adopt = next((s for s, t in starts if t == profile.tag), None)
        assert adopt is not None, f"receive commit of tag {profile.tag} never adopted"
        assert next(t for s, t in starts if s > edge) == profile.tag, \
            f"receive commit at edge {edge} not taken by the next block start"
        worst = max(worst, (adopt - edge) / span)
        assert adopt - edge <= 2 * span, f"receive commit at edge {edge} took {adopt - edge} cycles, block time {span}"

    # transmit: commit to the next block start, against the block then open, without the cycles in
    # which m_axis_tx_tready holds the output under backpressure
    messages = board.tx.messages()
    tx_worst = {False: 0.0, True: 0.0}
    tx_raw = 0.0
    for edge, profile, backpressure in tx_commits:
        opened = [m for m in messages if m["start_edge"] <= edge]
        later = [m for m in messages if m["start_edge"] > edge]
        assert later and later[0]["tag"] == profile.tag, \
            f"transmit commit at edge {edge} not taken by the next block start"
        adopt = later[0]["start_edge"]
        net = adopt - edge - sum(1 for cycle in held if edge < cycle <= adopt)
        span = block_cycles(opened[-1]["profile"], w)
        tx_worst[backpressure] = max(tx_worst[backpressure], net / span)
        tx_raw = max(tx_raw, (adopt - edge) / span)
        assert net <= 2 * span, f"transmit commit at edge {edge} took {adopt - edge} cycles " \
                                f"({net} without held output), block time {span}"
    bench.log.info(f"commit latency with interleaving: worst {worst:.2f} block times receive, "
                   f"{tx_worst[False]:.2f} transmit at full rate, {tx_worst[True]:.2f} transmit under "
                   f"backpressure without held cycles ({tx_raw:.2f} with them)")


@cocotb.test()
async def resets_in_block(dut):
    bench, registers, coder = await setup(dut, seed_for(1109), 60000)
    build, rng = bench.build, bench.rng
    w = build.w
    symbols = random.Random(1109)
    tx_low = watch(bench, lambda dut: not int(dut.s_axis_tx_tready.value))
    four = block_profile(build, rng, 51, 2, soft_en=0)
    other = block_profile(build, rng, 52, 1, soft_en=0)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(four, 8)
    plan.idle(4)
    for _ in range(3):
        plan.block(errors=[rng.randint(0, four.t) for _ in range(4)])
    plan.filler()
    await plan.run(registers)

    # rst_n alone inside the last 4-way block, with a 2-way profile committed after its start;
    # a strobe of a 2-way block waits on the bus, and the encoder is inside a 4-way block with
    # the next message waiting
    last = plan.start + plan.codewords[-1]["index"]
    await bench.edge_at(last + 1)
    bench.tx_send([symbols.randrange(1 << build.m) for _ in range(300 * w)])
    await registers.commit(other, regs.COMMIT_RX)
    span = block_cycles(four, w)
    await bench.edge_at(last + max(14, rng.randint(span // 3, span - 4)))
    after = Plan(bench, coder, other, lead=0)
    blocks = [after.block(errors=[rng.randint(0, other.t) for _ in range(2)]) for _ in range(3)]
    after.filler()
    record = await bench.reset_assert("rst_n")
    bench.rx_replace(after.stream.cycles())
    await ClockCycles(dut.clk, rng.randint(2, 12))
    await bench.reset_release(record)
    await bench.rx_drain()
    low = [e for e in bench.rx_ready_low if e >= record.first]
    ready = max(low) + 1
    after.start = ready
    accepted = [(e, beat) for e, beat in bench.rx_in if e >= record.first]
    assert accepted[0][0] == ready and accepted[0][1]["sop"], "the waiting strobe was not taken at tready"
    taken = sum(w for e, _ in bench.tx_in if e < record.first)
    assert taken % (4 * four.k), f"rst_n came at the end of a transmit block ({taken} symbols taken)"
    tx_ready = min(e for e in range(record.first, bench.now() + 1) if e not in tx_low)
    tx_first = min(e for e, _ in bench.tx_in if e >= record.first)
    assert tx_first == tx_ready, f"transmit message taken at edge {tx_first}, s_axis_tx_tready rose at {tx_ready}"
    bench.log.info(f"rst_n at edge {record.first}, {taken % (4 * four.k)} of {4 * four.k} symbols into a transmit "
                   f"block; receive strobe and transmit message taken at edges {ready} and {tx_first}")
    await ClockCycles(dut.clk, 1200)
    check_blocks(after, blocks, "after rst_n")

    # counters before presetn clears them
    for address in COUNTER_READS:
        await registers.read(address)

    # presetn alone inside a 4-way block on both sides, a PROF_CTL and a STATUS read queued at once
    await registers.commit(four, regs.COMMIT_RX)
    plan = Plan(bench, coder, four)
    for _ in range(3):
        plan.block(errors=[rng.randint(0, four.t) for _ in range(4)])
    plan.filler()
    traffic = cocotb.start_soon(plan.run(registers))
    while plan.start is None:
        await ClockCycles(dut.clk, 1)
    middle = plan.start + plan.codewords[1]["index"] + rng.randint(3, block_cycles(four, w) - 3)
    await bench.edge_at(middle - 20)
    bench.tx_send([symbols.randrange(1 << build.m) for _ in range(150 * w)])
    await bench.edge_at(middle)
    record = await bench.reset_assert("presetn")
    counts = registers.queue([(False, regs.PROF_CTL, 0, 0xF), (False, regs.STATUS, 0, 0xF)])
    await ClockCycles(dut.clk, rng.randint(2, 8))
    await bench.reset_release(record)
    access = await bench.apb_done(counts[0])
    await bench.apb_done(counts[1])
    await traffic
    low = [e for e in bench.pready_low if e >= record.first]
    assert access.edge == max(low) + 1, f"access at {access.edge}, pready rose at {max(low) + 1}"
    assert access.data >> 20 & 3 == 0, "shadow ilv survived presetn"
    board = await finish(bench, registers, coder)
    check_blocks(plan, plan.codewords[:2], "across presetn")

    # the transmit block open at presetn keeps its profile, and the first one to start after the
    # reset profile's commit takes it
    messages = board.tx.messages()
    handover = handover_edge(record.release)
    assert any(m["start_edge"] < record.first and (m["end_edge"] is None or m["end_edge"] >= record.first)
               for m in messages), "presetn came between transmit blocks"
    before = [m["profile"] for m in messages if record.first <= m["start_edge"] <= handover]
    following = next(m["profile"] for m in messages if m["start_edge"] > handover)
    assert all(profile == four for profile in before) and following == build.reset_profile, \
        f"transmit blocks started by the commit of edge {handover} under {before}, then {following}"


def header_levels(code, count, seed):
    """Header words at 5 dB by the model's outcome, each list longest search first, so that pop()
    gives the word whose decode a few blocks cover."""
    _, levels = noisy_words(code, count, 5.0, seed)
    words = {}
    for number, row in enumerate(levels):
        result = decode(code, row, TARGET)
        words.setdefault(result.flag_name, []).append((result.cycles, number, row))
    return {flag: [row for _, _, row in sorted(rows, key=lambda item: item[:2], reverse=True)]
            for flag, rows in words.items()}


def use_bank(traffic, code):
    traffic.code = code
    traffic.outside = BankDescriptor.from_settings(code, traffic.settings).outside_search()


def header_mix_plan(bench, coder, narrow, wide):
    """4-way blocks under bank 0 with narrow headers between them, then 2-way blocks under bank 1
    with wide headers, which span two beats on the small build. Each part opens with blocks whose
    codewords all need the Chase engine."""
    build, rng = bench.build, bench.rng
    w, m = build.w, build.m
    n = 11 * w
    four = Profile(n, n - 32, 16, build.eta_max, 1, 1, 0xA1, 2)
    two = Profile(n + 2 * w + 5, n + 2 * w - 27, 16, build.eta_max, 1, 2, 0xA2, 1)
    narrow_words = header_levels(narrow, 200, 71)
    wide_words = header_levels(wide, 100, 72)
    traffic = HeaderPlan(bench, coder, build.reset_profile, narrow, TARGET)
    plan, stream = traffic.plan, traffic.plan.stream
    headers, aborted, good = [], [], []

    def header(levels, label, **options):
        headers.append(traffic.header(levels, label, **options))

    def block(profile, gaps=None):
        good.append(plan.block(errors=[rng.randint(0, profile.t) for _ in range(profile.depth)], gaps=gaps))

    plan.commit(four, 8)
    plan.idle(4)

    # narrow headers among 4-way blocks, the first one in the beat after a Chase block
    failing = [failing_block(plan, coder, four)]
    header(narrow_words["valid"].pop(), "after the 4-way Chase block")
    for number in range(31):
        if number == 30:
            traffic.wait_free()
        block(four, spread_gaps(rng, 44, rng.randint(1, CW_GAP_MAX)) if number % 6 == 2 else None)
        if number == 1:
            traffic.wait_free()
            header(narrow_words["valid"].pop(), "searched")
        elif number == 6:
            traffic.wait_free()
            header(narrow_words["valid"].pop(), "searched, a busy header one block later")
        elif number == 7:
            header(narrow_words["valid"].pop(), "decoder busy")
        elif number == 11:
            # the next two headers end fewer than 11 cycles after this one
            traffic.wait_free()
            header(narrow_words["received"].pop(), "ahead of two overruns")
            plan.idle(rng.randint(1, 4))
            header(narrow_words["valid"].pop(), "overrun")
            header(narrow_words["valid"].pop(), "overrun")
        elif number == 14:
            # a header strobe inside a 4-way block aborts it
            traffic.wait_free()
            words = [coder.codeword(four) for _ in range(4)]
            stream.strobe()
            stream.put([words[q % 4][q // 4] for q in range(rng.randint(3, 30) * w)])
            aborted.append((0, four.tag, four.ilv))
            header(narrow_words["valid"].pop(), "aborts a 4-way block")
        elif number == 17:
            traffic.wait_free()
            header(narrow_words["low_confidence"].pop(), "low confidence, a long search")
        elif number == 20:
            plan.idle(rng.randint(1, 5))
            header(narrow_words["received"].pop(), "between idle cycles, decoder busy")
            plan.idle(rng.randint(1, 5))
        elif number == 24:
            header(narrow_words["valid"].pop(), "decoder busy")

    # the header in the beat after the last 4-way block adopts the 2-way profile, committed at
    # that block's last beat
    plan.filler()
    plan.commit(two, plan.index - 1)
    use_bank(traffic, wide)
    header(wide_words["received"].pop(), "adopts the 2-way profile", fill=False)

    # two failing 2-way blocks with a header between them, then wide headers among 2-way blocks
    failing.append(failing_block(plan, coder, two))
    header(wide_words["valid"].pop(), "between 2-way Chase blocks")
    failing.append(failing_block(plan, coder, two))
    for number in range(12):
        block(two, spread_gaps(rng, 26, rng.randint(1, CW_GAP_MAX)) if number == 5 else None)
        if number == 0:
            header(wide_words["valid"].pop(), "decoder busy", fill=False)
        elif number == 3 and traffic.beats() > 1:
            # a 2-way strobe in the second beat of a header aborts it
            levels = wide_words["valid"].pop()
            symbols, flat = pack_header(levels, m)
            cut = rng.randint(1, len(symbols) - w - 1)
            plan.filler()
            stream.strobe(1)
            stream.put(symbols[:w + cut], [flat[j * m:(j + 1) * m] for j in range(w + cut)])
            aborted.append((1, two.tag, 0))
        elif number == 8:
            traffic.wait_free()
            header(wide_words["received"].pop(), "idle cycles inside", gaps={1: 3} if traffic.beats() > 1 else None)
        elif number in (9, 11):
            header(wide_words["received"].pop(), "received", fill=False)
    plan.filler()
    return plan, headers, aborted, failing, good, (four, two)


def check_headers(bench, board, plan, headers):
    """Every planned header leaves as the model decodes it, as one codeword under the block
    profile's tag. Returns the count of each model outcome."""
    records = {record["start_edge"]: record for record in board.rx.headers.records()}
    outcomes = {}
    for header in headers:
        profile = header["profile"]
        name = f"header '{header['label']}' at index {header['index']} (tag {profile.tag}, I = {profile.depth})"
        record = records.get(plan.start + header["index"])
        assert record is not None, f"{name} opened no codeword"
        problems = header_problems(bench, record)
        first = bench.rx_out.get(plan.start + header["index"] + LATENCY)
        start = rx_out_user(first[1]) if first else None
        if start is None or not start["sop"] or start["sop_kind"] != 1 or start["sop_tag"] != profile.tag:
            problems.append(f"start mark {start}")
        end = bench.rx_out.get(record["end_edge"] + LATENCY)
        if end is not None:
            user = rx_out_user(end[1])
            if user["eop_ilv"] or user["eop_tag"] != profile.tag:
                problems.append(f"end with eop_ilv {user['eop_ilv']} tag {user['eop_tag']}")
            if any(any(slot_status(user, slot).values()) for slot in range(1, 4)):
                problems.append("eop_slot not zero")
        assert not problems, f"{name}: {'; '.join(problems)}"
        outcomes[record["outcome"]] = outcomes.get(record["outcome"], 0) + 1
    return outcomes


@cocotb.test()
async def headers_in_blocks(dut):
    bench, registers, coder = await setup(dut, seed_for(1111), 30000)
    build, rng = bench.build, bench.rng
    narrow, wide = header_code(15, 9), header_code(31, 27)
    assert not (await program_bank(registers, 0, narrow, TARGET)).slverr, "bank 0 refused"
    assert not (await program_bank(registers, 1, wide, TARGET)).slverr, "bank 1 refused"
    await registers.write(regs.IRQ_ENABLE, 0xF)
    plan, headers, aborted, failing, good, (four, two) = header_mix_plan(bench, coder, narrow, wide)

    # the transmit side runs beside it, with input gaps and output backpressure
    bench.tx_pause(0.2, 0.3)
    feeding = True

    async def feed():
        while feeding:
            if bench.tx_source.count() < 2:
                bench.tx_send(random_symbols(bench, 8))
            await RisingEdge(dut.clk)

    feeder = cocotb.start_soon(feed())
    await plan.run(registers)
    await bench.rx_drain()
    feeding = False
    await feeder
    await tx_quiet(bench)
    board = await finish(bench, registers, coder)
    plan.check_edges()

    check_rescues(plan, failing)
    check_blocks(plan, good, "among headers")
    outcomes = check_headers(bench, board, plan, headers)
    seen = [(user["abort_kind"], user["abort_tag"], user["abort_ilv"])
            for user in (rx_out_user(raw) for _, (_, raw) in sorted(bench.rx_out.items())) if user["abort"]]
    tx_tags = {tx_out_user(raw)["tag"] for _, _, raw in bench.tx_out if tx_out_user(raw)["sop"]}
    bench.log.info(f"headers in blocks: {len(headers)} headers {outcomes}, aborts {seen}, "
                   f"{len(good)} blocks decoded, {len(failing)} Chase blocks, "
                   f"{len(bench.tx_out)} transmit beats with tags {sorted(tx_tags)}")
    assert seen == aborted, f"aborts (kind, tag, ilv) {seen}, planned {aborted}"
    searched = sum(outcomes.get(name, 0) for name in ("valid", "low_confidence", "failure"))
    assert searched >= 4 and outcomes.get("received", 0) >= 3, f"header outcomes {outcomes}"
    assert outcomes.get("busy", 0) >= 2 and outcomes.get("overrun", 0) >= 2, f"header outcomes {outcomes}"
    assert {four.tag, two.tag} <= tx_tags, f"transmit blocks carried tags {sorted(tx_tags)}"
