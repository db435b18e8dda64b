import cocotb
from crs_model import Profile

from tb.fields import rx_out_user
from tb.plan import Plan
from tb.scoreboard import Scoreboard
from tb.traffic import finish, random_profile, seed_for, settle_and_read, setup

LATENCY = 1024


def large(bench):
    return bench.build.m == 10


@cocotb.test()
async def line_rate(dut):
    bench, registers, coder = await setup(dut, seed_for(101), 30000)
    build, rng = bench.build, bench.rng
    count = 80 if large(bench) else 90

    # commits at random cycles, adopted at the next strobe
    plan = Plan(bench, coder, build.reset_profile)
    span = count * (build.n_max + 11 * build.w) // (2 * build.w)
    index = plan.index + rng.randint(0, 20)
    tag = 1
    while index < span:
        plan.commit(random_profile(build, rng, tag), index)
        tag += 1
        index += rng.randint(9, 60)

    while len(plan.codewords) < count:
        profile = plan.adopted(plan.index) or plan.profile
        plan.codeword(errors=rng.randint(0, profile.t))
    plan.filler()
    await plan.run(registers)
    await settle_and_read(bench, registers)
    plan.check_edges()

    # measured figures
    accepted = [edge for edge, _ in bench.rx_in if edge >= plan.start]
    released = sorted(edge for edge, (_, user) in bench.rx_out.items()
                      if edge >= plan.start and not rx_out_user(user)["nodata"])
    latency = [out - inp for inp, out in zip(accepted, released)]
    ends = {edge - LATENCY for edge, (_, user) in bench.rx_out.items() if rx_out_user(user)["eop"]}
    end_latency = [out - inp for inp, out in zip(accepted, released) if inp in ends]
    low = [edge for edge in bench.rx_ready_low if accepted[0] <= edge <= accepted[-1]]
    bench.log.info(
        f"line rate: {len(accepted)} beats of {build.w} symbols accepted over "
        f"{accepted[-1] - accepted[0] + 1} cycles, {len(low)} cycles without tready, "
        f"{len(plan.codewords)} codewords and {len(plan.commits)} commits, latency min "
        f"{min(latency, default=None)} max {max(latency, default=None)} cycles, {len(end_latency)} "
        f"codeword ends at {min(end_latency, default=None)}..{max(end_latency, default=None)} cycles")
    Scoreboard(bench, check_tx=False, galois_code=coder.galois).check()
    assert not low, f"tready low in {len(low)} cycles of traffic"
    assert len(released) == len(accepted), f"{len(accepted)} beats in, {len(released)} out"
    assert min(latency) == max(latency) == LATENCY, f"latency {min(latency)}..{max(latency)}"


@cocotb.test()
async def random_errors(dut):
    bench, registers, coder = await setup(dut, seed_for(202), 30000)
    build, rng = bench.build, bench.rng
    plan = Plan(bench, coder, build.reset_profile)
    batches = 6
    for number in range(batches):
        profile = random_profile(build, rng, 10 + number, soft_en=number % 2)
        plan.filler()
        plan.commit(profile, plan.index + 1)
        plan.idle(12)
        counts = [0, profile.t, profile.t + 1, profile.t + 2] + \
            [rng.randint(0, profile.t + 2) for _ in range(4)]
        rng.shuffle(counts)
        for errors in counts:
            plan.codeword(errors=errors)
    plan.filler()
    await plan.run(registers)
    await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()

    # spec rule for every payload codeword, independent of the model
    for record in plan.codewords:
        word, user = plan.released(record)
        if user["uncorr"]:
            assert word == record["sent"], f"codeword at {record['index']}: uncorr but changed"
            assert record["errors"] > record["profile"].t, \
                f"codeword at {record['index']} with {record['errors']} errors flagged uncorr"
        else:
            assert coder.galois.is_codeword(word, record["profile"].t), \
                f"codeword at {record['index']}: released word is not a codeword"
            if record["errors"] <= record["profile"].t:
                assert word == record["word"], f"codeword at {record['index']}: wrong correction"


@cocotb.test()
async def miscorrection(dut):
    bench, registers, coder = await setup(dut, seed_for(303), 20000)
    build, rng = bench.build, bench.rng
    plan = Plan(bench, coder, build.reset_profile)
    cases = []
    for number in range(4):
        t = [16, 8, 3, 1][number]
        n = rng.randint(11 * build.w, min(build.n_max, build.period) - 20)
        profile = Profile(n, n - 2 * t, t, 0, 0, 0, 40 + number)
        plan.filler()
        plan.commit(profile, plan.index + 1)
        plan.idle(12)
        for virtual, real in ((1, 0), (t, 0), (1, t - 1), ((t + 1) // 2, t // 2)):
            word = coder.galois.virtual_error_word(n, profile.k, rng, virtual, real)
            cases.append((plan.codeword(word=word), virtual, real))
            plan.codeword(errors=rng.randint(0, t))
    plan.filler()
    await plan.run(registers)
    await finish(bench, registers, coder, check_tx=False)

    # a word within t of a full-length codeword nonzero past n is a failure
    for record, virtual, real in cases:
        word, user = plan.released(record)
        where = f"n={record['profile'].n} t={record['profile'].t} virtual {virtual} real {real}"
        assert user["eop"] and user["uncorr"], f"{where}: not flagged uncorrectable ({user})"
        assert word == record["sent"], f"{where}: released word differs from the received word"


@cocotb.test()
async def soft_rescue(dut):
    bench, registers, coder = await setup(dut, seed_for(707), 40000)
    build, rng = bench.build, bench.rng
    w, m = build.w, build.m
    t = 4
    profile = Profile(11 * w, 11 * w - 2 * t, t, build.eta_max, 1, 0, 81)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, 8)
    plan.idle(4)

    # t + 1 errors, one of them a single weak bit, so flipping the least reliable symbol
    # leaves t errors; runs of b such codewords, each followed by 31 b clean ones
    rescued = []
    for run in (1, 2, 4, 1):
        for _ in range(run):
            word = coder.codeword(profile)
            positions = rng.sample(range(profile.n), t + 1)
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
            rescued.append(plan.codeword(word=sent, levels=levels, clean=word))
        for _ in range(31 * run):
            plan.codeword(errors=rng.randint(0, t))
    plan.filler()
    await plan.run(registers)
    await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()

    for record in rescued:
        word, user = plan.released(record)
        assert user["rescued"] and not user["uncorr"] and not user["timeout"], \
            f"codeword at index {record['index']}: rescued {user['rescued']} uncorr {user['uncorr']} " \
            f"timeout {user['timeout']}"
        assert word == record["word"], f"codeword at index {record['index']} rescued to another word"


@cocotb.test()
async def split_switch(dut):
    bench, registers, coder = await setup(dut, seed_for(404), 20000)
    build, rng = bench.build, bench.rng
    w = build.w
    plan = Plan(bench, coder, build.reset_profile)
    first = Profile(600, 600 - 16, 8, 2, 0, 0, 51)
    second = Profile(705, 705 - 24, 12, 4, 1, 0, 52)
    third = Profile(11 * w + 5, 11 * w + 5 - 4, 2, 0, 0, 0, 53)
    chain = [(first, 8), (second, 12), (third, 2), (first, 8), (second, 13), (third, 3)]
    plan.commit(first, 8)
    plan.idle(4)
    plan.filler(7)

    # each codeword ends mid-beat, next to a start under a profile of other n, t and eta
    for number, (profile, errors) in enumerate(chain):
        start = plan.stream.position
        if (start + profile.n) % w == 0:
            plan.filler(1)
            start += 1
        end = (start + profile.n) % w
        if number + 1 < len(chain):
            plan.commit(chain[number + 1][0], plan.index + rng.randint(2, 5))
        edges = list(range(w - start)) if start else []
        edges += list(range(profile.n - end, profile.n))
        positions = rng.sample(edges, min(len(edges), (errors + 1) // 2))
        others = [p for p in range(profile.n) if p not in positions]
        positions += rng.sample(others, errors - len(positions))
        record = plan.codeword(errors=errors, positions=positions)
        assert record["profile"] == profile, "plan lost the profile chain"
    plan.filler()
    await plan.run(registers)
    await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()

    # every closing codeword keeps its own profile in the split beat
    for record in plan.codewords:
        word, user = plan.released(record)
        profile = record["profile"]
        assert user["eop_tag"] == profile.tag, f"codeword at {record['index']} ends with tag {user['eop_tag']}"
        if record["errors"] <= profile.t:
            assert not user["uncorr"] and word == record["word"], \
                f"codeword at {record['index']} (tag {profile.tag}) not corrected"


@cocotb.test()
async def framing(dut):
    bench, registers, coder = await setup(dut, seed_for(505), 20000)
    build, rng = bench.build, bench.rng
    w = build.w
    plan = Plan(bench, coder, build.reset_profile)
    stream = plan.stream
    profile = random_profile(build, rng, 61, soft_en=0)
    plan.commit(profile, 8)
    plan.idle(4)

    def partial(count, sop_idx=None):
        """An opened codeword cut after count symbols."""
        if sop_idx is not None:
            plan.filler(sop_idx - stream.position)
        word = coder.codeword(profile)
        stream.strobe()
        stream.put(word[:count])

    # strobe while open, at symbol 0 and mid-beat
    partial(3 * w)
    plan.codeword(errors=2)
    plan.filler()
    partial(2 * w + 20 - 7, sop_idx=7)
    plan.codeword(errors=1)

    # nine idle cycles abort, eight do not
    plan.filler()
    partial(4 * w)
    plan.idle(9)
    plan.filler(2 * w)
    plan.codeword(errors=3, gaps={2: 8})
    plan.filler()
    plan.codeword(errors=0, gaps={1: 4, 3: 4})
    plan.filler()
    plan.codeword(errors=0, gaps={1: 5, 4: 4})
    plan.filler()

    # rejected strobes: header strobes and indices of W and above, alone and on an open codeword
    for kind, sop_idx in ((1, 0), (1, 5), (0, w), (0, 63)):
        plan.filler()
        stream.strobe(kind, sop_idx)
        plan.filler()
        plan.filler(w)
        partial(2 * w)
        stream.strobe(kind, sop_idx)
        plan.filler()
        plan.codeword(errors=1)
        plan.filler()

    # a rejected strobe in the beat where the open codeword ends
    plan.filler()
    plan.filler(rng.randint(1, w - 1))
    plan.codeword(errors=1)
    if stream.position:
        stream.strobe(0, w + 1)
    plan.filler()

    # symbols outside codewords pass through
    plan.filler(3 * w)
    plan.codeword(errors=profile.t)
    plan.filler(w // 2)
    plan.filler()
    await plan.run(registers)
    await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()


@cocotb.test()
async def idle_gaps(dut):
    bench, registers, coder = await setup(dut, seed_for(606), 30000)
    build, rng = bench.build, bench.rng
    w = build.w
    plan = Plan(bench, coder, build.reset_profile)
    tag = 70
    plan.commit(random_profile(build, rng, tag), 8)
    plan.idle(4)
    for number in range(40):
        if number % 8 == 4:
            tag += 1
            plan.commit(random_profile(build, rng, tag), plan.index + rng.randint(1, 30))
        profile = plan.adopted(plan.index) or plan.profile
        beats = (plan.stream.position + profile.n - 1) // w
        total = 9 if number == 25 else rng.randint(0, 8)
        gaps = {}
        for _ in range(total):
            boundary = rng.randint(1, beats)
            gaps[boundary] = gaps.get(boundary, 0) + 1
        plan.codeword(errors=rng.randint(0, profile.t), gaps=gaps)
        if rng.random() < 0.3:
            plan.filler()
            plan.idle(rng.randint(0, 12))
    plan.filler()
    await plan.run(registers)
    await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()
