import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from crs_model import Profile

from tb import apb as regs
from tb.fields import rx_out_user
from tb.plan import Plan
from tb.traffic import finish, random_profile, seed_for, setup

LATENCY = 1024


def sop_tags(bench):
    """Start edge and tag of every started codeword seen on m_axis_rx."""
    starts = []
    for edge in sorted(bench.rx_out):
        user = rx_out_user(bench.rx_out[edge][1])
        if user["sop"]:
            starts.append((edge - LATENCY, user["sop_tag"]))
    return starts


@cocotb.test()
async def resets_rst_n(dut):
    bench, registers, coder = await setup(dut, seed_for(701), 30000)
    build, rng = bench.build, bench.rng
    first = random_profile(build, rng, 90, soft_en=0)
    second = random_profile(build, rng, 91, soft_en=0)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(first, 8)
    plan.idle(4)
    for _ in range(8):
        plan.codeword(errors=rng.randint(0, first.t))
    plan.filler()
    await plan.run(registers)

    # rst_n alone in mid-codeword; a strobe waits on the bus for tready
    for number, profile in enumerate((first, second)):
        await bench.edge_at(plan.start + len(plan.stream.entries) - rng.randint(12, 20))
        if number:
            await registers.commit(second, regs.COMMIT_RX)
        after = Plan(bench, coder, profile, lead=0)
        for _ in range(6):
            after.codeword(errors=rng.randint(0, profile.t))
        after.filler()
        record = await bench.reset_assert("rst_n")
        bench.rx_replace(after.stream.cycles())
        await ClockCycles(dut.clk, rng.randint(2, 12))
        await bench.reset_release(record)
        await bench.rx_drain()
        low = [e for e in bench.rx_ready_low if e >= record.first]
        assert low, "s_axis_rx_tready stayed high through rst_n"
        ready = max(low) + 1
        after.start = ready
        accepted = [(e, beat) for e, beat in bench.rx_in if e >= record.first]
        assert accepted[0][0] == ready, \
            f"first beat after rst_n accepted at edge {accepted[0][0]}, tready rose at {ready}"
        assert accepted[0][1]["sop"], "first beat after rst_n is not the waiting strobe"
        assert ready - record.release <= 5, f"tready rose {ready - record.release} cycles after the release"
        plan = after
        await ClockCycles(dut.clk, 1200)
        for cw in after.codewords:
            word, user = after.released(cw)
            assert user is not None, f"codeword after rst_n at edge {ready + cw['index']} not released"
            assert user["eop_tag"] == profile.tag, \
                f"codeword after rst_n decoded under tag {user['eop_tag']}, expected {profile.tag}"
            assert not user["uncorr"] and word == cw["word"], "codeword after rst_n not corrected"
    await finish(bench, registers, coder, check_tx=False)


@cocotb.test()
async def resets_presetn(dut):
    bench, registers, coder = await setup(dut, seed_for(702), 30000)
    build, rng = bench.build, bench.rng
    w = build.w
    t = 6
    long = Profile(build.n_max, build.n_max - 2 * t, t, 0, 0, 0, 95)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(long, 8)
    plan.idle(4)

    # an uncorrectable codeword ends at E, and the strobe at E + 1021 meets presetn, so the
    # release of that codeword falls three cycles into the reset
    plan.codeword(errors=0)
    marked = plan.codeword(errors=t + 3)
    plan.codeword(errors=1)
    marked_end = marked["index"] + (marked["sop_idx"] + long.n - 1) // w
    strobe = marked_end + LATENCY - 3
    while plan.index + 3 * long.n // w < strobe:
        plan.codeword(errors=rng.randint(0, t))
    plan.filler()
    plan.idle(strobe - plan.index)
    assert plan.index == strobe
    held = plan.codeword(errors=2)
    plan.assume(build.reset_profile, strobe + 14)
    later = [plan.codeword(errors=rng.randint(0, 4)) for _ in range(3)]
    plan.filler()

    # presetn in the cycle of the strobe, and an APB access queued at once
    traffic = cocotb.start_soon(plan.run(registers))
    while plan.start is None:
        await ClockCycles(dut.clk, 1)
    await bench.edge_at(plan.start + strobe - 1)
    record = await bench.reset_assert("presetn")
    assert record.first == plan.start + strobe
    reading = cocotb.start_soon(registers.read(regs.PROF_NK))
    await ClockCycles(dut.clk, 6)
    await bench.reset_release(record)
    access = await reading
    await traffic
    await finish(bench, registers, coder, check_tx=False)

    low = [e for e in bench.pready_low if e >= record.first]
    assert low, "apb_pready stayed high through presetn"
    window = list(range(record.first, max(low) + 1))
    assert low == window, f"apb_pready not low over the whole reset (low at {low})"
    assert access.edge == max(low) + 1, f"access completed at {access.edge}, pready rose at {max(low) + 1}"
    assert access.data == regs.nk_word(build.reset_profile), "shadow did not return to the reset profile"

    word, user = plan.released(held)
    assert user["eop_tag"] == long.tag, "codeword started under presetn changed profile"
    for cw in later:
        word, user = plan.released(cw)
        assert user["eop_tag"] == build.reset_profile.tag, "codeword after presetn did not take the reset profile"


@cocotb.test()
async def presetn_ready_count(dut):
    bench, registers, coder = await setup(dut, seed_for(706), 4000)
    rng = bench.rng
    waits = []
    for _ in range(4):
        record = await bench.reset_assert("presetn")
        (count,) = registers.queue([(False, regs.ID, 0, 0xF)])
        await ClockCycles(dut.clk, rng.randint(2, 8))
        await bench.reset_release(record)
        access = await bench.apb_done(count)
        low = [e for e in bench.pready_low if e >= record.first]
        assert low == list(range(record.first, access.edge)), f"apb_pready low at {low}, access at {access.edge}"
        waits.append(access.edge - record.release)
        await ClockCycles(dut.clk, rng.randint(3, 9))
    bench.log.info(f"first access after presetn at {waits} edges, counted from the first edge after the release")

    # The block releases its reset at the second edge that samples presetn high, edge release + 1. apb_pready
    # stays low through the fourth edge after that, release + 5, so a queued access completes at release + 6.
    assert waits == [6] * len(waits), f"first access after presetn {waits} edges after the release, expected 6"
    await finish(bench, registers, coder, settle=10, check_tx=False)


@cocotb.test()
async def commit_rules(dut):
    bench, registers, coder = await setup(dut, seed_for(801), 30000)
    build, rng = bench.build, bench.rng
    w = build.w
    low_n = 11 * w

    # refused commits change nothing
    refused = [Profile(low_n - 1, low_n - 1 - 8, 4), Profile(low_n, low_n, 0),
               Profile(low_n + 34, low_n, 17), Profile(low_n + 10, low_n, 4),
               Profile(low_n + 8, low_n, 4, eta=build.eta_max + 1), Profile(low_n + 8, low_n, 4, hbank=1),
               Profile(low_n + 8, low_n, 4, hbank=2), Profile(low_n + 8, low_n, 4, hbank=3)]
    if build.n_max < 1023:
        refused.append(Profile(build.n_max + 1, build.n_max + 1 - 8, 4))
    for number, profile in enumerate(refused):
        profile = Profile(profile.n, profile.k, profile.t, profile.eta, 0, profile.hbank, 200 + number)
        record = await registers.commit(profile)
        assert record.slverr, f"commit of {profile} accepted"
    status = await registers.read(regs.STATUS)
    assert status.data & 0xFFFF == 0 and not status.data >> 16 & 3, f"STATUS 0x{status.data:x} after refusals"

    # n = 11 W is accepted and decoded at line rate; a commit at a strobe's edge and one edge before
    edge_profile = Profile(low_n, low_n - 2 * 5, 5, 1, 0, 0, 110)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(edge_profile, 8)
    plan.idle(4)
    for _ in range(10):
        plan.codeword(errors=rng.randint(0, 5))
    same = Profile(low_n + 4 * w + 6, low_n + 4 * w + 6 - 2 * 9, 9, 2, 0, 0, 111)
    before = Profile(low_n + 2 * w, low_n + 2 * w - 2 * 3, 3, 0, 0, 0, 112)
    strobe_same = plan.index
    plan.commit(same, strobe_same)
    kept = plan.codeword(errors=2)
    strobe_before = plan.index
    plan.commit(before, strobe_before - 1)
    adopted = plan.codeword(errors=3)

    # two commits before a strobe: the later one is taken
    skipped = Profile(low_n + 30, low_n + 30 - 2 * 12, 12, 0, 0, 0, 113)
    taken = Profile(low_n + 50, low_n + 50 - 2 * 7, 7, 3, 0, 0, 114)
    plan.commit(skipped, plan.index + 1)
    plan.commit(taken, plan.index + 10)
    plan.codeword(errors=1)
    back = plan.codeword(errors=7)

    # a transmit-only commit leaves the pending receive profile alone
    pending_rx = Profile(low_n + 100, low_n + 100 - 2 * 4, 4, 0, 0, 0, 115)
    tx_only = Profile(low_n + 200, low_n + 200 - 2 * 2, 2, 0, 0, 0, 116)
    plan.commit(pending_rx, plan.index + 1, regs.COMMIT_RX)
    plan.commit(tx_only, plan.index + 10, regs.COMMIT_TX)
    plan.codeword(errors=1)
    after_tx_only = plan.codeword(errors=2)
    plan.filler()
    await plan.run(registers)
    await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()

    for record, profile in ((kept, edge_profile), (adopted, before), (back, taken), (after_tx_only, pending_rx)):
        word, user = plan.released(record)
        assert record["profile"] == profile
        assert user["eop_tag"] == profile.tag, \
            f"codeword at index {record['index']} has tag {user['eop_tag']}, expected {profile.tag}"
    tags = {tag for _, tag in sop_tags(bench)}
    assert skipped.tag not in tags and tx_only.tag not in tags, "a replaced or transmit-only commit was carried"
    for record in plan.codewords:
        word, user = plan.released(record)
        assert not user["uncorr"] and word == record["word"], f"codeword at index {record['index']} not corrected"


@cocotb.test()
async def commit_latency(dut):
    bench, registers, coder = await setup(dut, seed_for(802), 30000)
    build, rng = bench.build, bench.rng
    w = build.w

    # commits while idle show in STATUS within two cycles
    for number in range(3):
        profile = random_profile(build, rng, 120 + number)
        await FallingEdge(dut.clk)
        edge = bench.now() + 12
        commit = await registers.commit_at(profile, edge)
        status = await registers.read_at(regs.STATUS, edge + 4)
        assert status.data & 0xFFFF == profile.tag | profile.tag << 8, f"STATUS 0x{status.data:x}"
        assert not status.data >> 16 & 3, f"STATUS 0x{status.data:x} still pending after {status.edge - commit.edge} cycles"

    # commits at random times during back-to-back codewords
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(random_profile(build, rng, 130), 8)
    plan.idle(4)
    tag = 131
    index = 20
    while len(plan.codewords) < 40:
        if plan.index > index and len(plan.commits) < 14:
            at = max(plan.index + rng.randint(1, 25), plan.commits[-1][0] + 9)
            plan.commit(random_profile(build, rng, tag), at)
            tag += 1
            index = at + rng.randint(10, 40)
        profile = plan.adopted(plan.index) or plan.profile
        plan.codeword(errors=rng.randint(0, profile.t))
    plan.filler()
    await plan.run(registers)
    await finish(bench, registers, coder, check_tx=False)
    plan.check_edges()

    # time from each commit to the strobe that adopts it, against the codeword then open
    starts = sop_tags(bench)
    worst = (0, 0.0)
    for index, profile, _ in plan.commits[1:]:
        edge = plan.start + index
        open_cw = max((cw for cw in plan.codewords if plan.start + cw["index"] <= edge),
                      key=lambda cw: cw["index"])
        codeword_time = (open_cw["profile"].n + w - 1) // w
        adopt = next((s for s, tag in starts if tag == profile.tag), None)
        if adopt is None:
            continue
        delay = adopt - edge
        worst = max(worst, (delay, delay / codeword_time))
        assert delay <= 2 * codeword_time, \
            f"commit at edge {edge} took {delay} cycles, codeword time {codeword_time}"
    bench.log.info(f"commit latency: worst {worst[0]} cycles, {worst[1]:.2f} codeword times, "
                   f"{len(plan.commits) - 1} commits during traffic")


@cocotb.test()
async def registers(dut):
    bench, registers, coder = await setup(dut, seed_for(803), 30000)
    build, rng = bench.build, bench.rng
    w = build.w

    # identity and map
    ident = await registers.read(regs.ID)
    assert ident.data == (0xC5EC << 16 | build.m << 8 | w), f"ID 0x{ident.data:x}"
    info = await registers.read(regs.BUILD)
    assert info.data == (build.n_max | build.eta_max << 12 | 32 << 16 | 4 << 24), f"BUILD 0x{info.data:x}"
    for address in (0x00C, 0x028, 0x058, 0x0FC, 0x100, 0xFFC, 0x1030, 0x1880, 0x1FFC, 0x2030, 0x2FFC, 0x3000, 0x3FFC):
        read = await registers.read(address)
        assert read.slverr and read.data == 0, f"read 0x{address:x}: pslverr {read.slverr} data 0x{read.data:x}"
        write = await registers.write(address, 0xFFFFFFFF)
        assert write.slverr, f"write 0x{address:x} without pslverr"
    for address in (regs.ID, regs.BUILD, regs.STATUS, regs.CNT_CW, regs.CNT_FAIL):
        before = await registers.read(address)
        write = await registers.write(address, 0x5A5A5A5A)
        after = await registers.read(address)
        assert not write.slverr and after.data == before.data, f"read-only 0x{address:x} changed"
    for address in (regs.COMMIT, regs.CNT_CLEAR):
        read = await registers.read(address)
        assert read.data == 0 and not read.slverr

    # byte strobes
    await registers.write(regs.PROF_NK, 0x0123_0345, 0x5)
    await registers.write(regs.PROF_CTL, 0xFFFF_FFFF, 0x2)
    await registers.write(regs.IRQ_ENABLE, 0xF, 0xE)
    for address in (regs.PROF_NK, regs.PROF_CTL, regs.IRQ_ENABLE):
        await registers.read(address)
    await registers.write(regs.IRQ_ENABLE, 0xF)

    # events: corrections, failures, aborts and rejected strobes
    profile = random_profile(build, rng, 140, t=rng.randint(8, 16), soft_en=0)
    plan = Plan(bench, coder, build.reset_profile)
    plan.commit(profile, 8)
    plan.idle(4)
    records = []
    for number in range(12):
        if number in (3, 7):
            plan.filler()
            plan.stream.strobe(1, 0)
            plan.filler()
        if number == 5:
            plan.filler()
            word = coder.codeword(profile)
            plan.stream.strobe()
            plan.stream.put(word[:2 * w])
        errors = profile.t + 3 if number % 3 == 1 else rng.randint(0, profile.t)
        records.append(plan.codeword(errors=errors))
    plan.filler()
    await plan.run(registers)

    # a clear, a read and an IRQ_STATUS clear at the edges of releases
    ends = [plan.slots(record)[-1][0] for record in records]
    failing = [end for end, record in zip(ends, records) if record["errors"] > profile.t]
    await registers.write_at(regs.CNT_CLEAR, 0x7F, ends[2])
    await registers.read_at(regs.CNT_CW, ends[4])
    await registers.write_at(regs.IRQ_STATUS, 0xF, failing[2])
    status = await registers.read(regs.IRQ_STATUS)
    assert status.data & 1, "an uncorrectable release in the clearing cycle was lost"
    await registers.write_at(regs.CNT_CLEAR, 0x10, failing[3])
    fail = await registers.read(regs.CNT_FAIL)
    await bench.settle()
    await registers.read(regs.IRQ_STATUS)
    irq_before = bench.irq_level
    await registers.write(regs.IRQ_STATUS, 0xF)
    await ClockCycles(dut.clk, 3)
    irq_after = bench.irq_level
    assert irq_before == 1 and irq_after == 0, f"irq {irq_before} before the clear, {irq_after} after"
    await finish(bench, registers, coder, check_tx=False)
    assert fail.data >= 1, "CNT_FAIL lost the event that met its clear"


async def watch_levels(bench, tx_ready, irq):
    dut = bench.dut
    while True:
        await RisingEdge(dut.clk)
        if int(dut.s_axis_tx_tready.value):
            tx_ready.append(bench.now())
        if int(dut.irq.value):
            irq.append(bench.now())


async def overlapping_resets(dut, seed, rst_n_first):
    bench, registers, coder = await setup(dut, seed_for(seed), 20000)
    build, rng = bench.build, bench.rng
    w = build.w
    reset = build.reset_profile
    before = random_profile(build, rng, 97, n=build.n_max, t=8, soft_en=0)
    tx_ready, irq_high = [], []
    cocotb.start_soon(watch_levels(bench, tx_ready, irq_high))

    # an uncorrectable codeword is released well ahead of the resets, so irq is high when they come
    await registers.write(regs.IRQ_ENABLE, 0xF)
    plan = Plan(bench, coder, reset)
    plan.commit(before, 8)
    plan.idle(4)
    plan.codeword(errors=before.t + 3)
    plan.codeword(errors=rng.randint(0, before.t))
    plan.filler()
    plan.idle(LATENCY)
    for _ in range(4):
        plan.codeword(errors=rng.randint(0, before.t))
    plan.filler()
    await plan.run(registers)

    # codewords that wait on the bus for tready, all under the reset profile; with rst_n released
    # first, the second one is open when presetn is released and the third adopts the reset
    # profile again
    after = Plan(bench, coder, reset, lead=0)
    first = after.codeword(errors=rng.randint(0, reset.t))
    held = after.codeword(errors=rng.randint(0, reset.t))
    held_end = held["index"] + (held["sop_idx"] + reset.n - 1) // w
    later = [after.codeword(errors=rng.randint(0, reset.t)) for _ in range(2)]
    after.filler()

    end = plan.start + len(plan.stream.entries)
    await bench.edge_at(end - 40)
    bench.tx_send([rng.randrange(1 << build.m) for _ in range(60 * w)])
    await bench.edge_at(end - rng.randint(12, 20))
    if rst_n_first:
        rst = await bench.reset_assert("rst_n")
        bench.rx_replace(after.stream.cycles())
        await ClockCycles(dut.clk, rng.randint(2, 4))
        pre = await bench.reset_assert("presetn")
        counts = registers.queue([(False, regs.PROF_NK, 0, 0xF), (False, regs.STATUS, 0, 0xF)])
        await ClockCycles(dut.clk, rng.randint(2, 4))
        await bench.reset_release(rst)
        ready = await bench.rx_ready()
        bench.tx_send([rng.randrange(1 << build.m) for _ in range(60 * w)])
        await bench.edge_at(ready + held["index"] + rng.randint(0, 2))
        await bench.reset_release(pre)
        shadow, status = [await bench.apb_done(count) for count in counts]
    else:
        pre = await bench.reset_assert("presetn")
        counts = registers.queue([(False, regs.PROF_NK, 0, 0xF)])
        await ClockCycles(dut.clk, rng.randint(2, 4))
        rst = await bench.reset_assert("rst_n")
        bench.rx_replace(after.stream.cycles())
        await ClockCycles(dut.clk, rng.randint(2, 4))
        await bench.reset_release(pre)
        shadow = await bench.apb_done(counts[0])
        await ClockCycles(dut.clk, rng.randint(4, 8))
        await bench.reset_release(rst)
        ready = await bench.rx_ready()
        bench.tx_send([rng.randrange(1 << build.m) for _ in range(60 * w)])
        status = await registers.read(regs.STATUS)
    after.start = ready
    bench.log.info(f"rst_n seen low from edge {rst.first} to {rst.release - 1}, presetn from {pre.first} "
                   f"to {pre.release - 1}, first beat after rst_n at {ready}")
    await bench.rx_drain()
    await bench.tx_source.wait()
    await finish(bench, registers, coder)
    after.check_edges()

    # resets, handshakes and irq
    low = [e for e in bench.pready_low if e >= pre.first]
    assert low == list(range(pre.first, max(low) + 1)), f"apb_pready not low over the whole presetn (low at {low})"
    assert shadow.edge == max(low) + 1, f"first access after presetn at edge {shadow.edge}, pready rose at {max(low) + 1}"
    assert shadow.data == regs.nk_word(reset), f"shadow 0x{shadow.data:x} after presetn"
    if rst_n_first:
        assert rst.release < pre.release, "rst_n was not released inside presetn"
        assert status.edge - 2 < ready + held_end, "held codeword ended before STATUS could show it open"
    else:
        assert shadow.edge < rst.release, "presetn window did not end inside rst_n"
    assert all(e in bench.rx_ready_low for e in range(rst.first, rst.release + 1)), \
        "s_axis_rx_tready high during rst_n"
    assert ready - rst.release <= 5, f"s_axis_rx_tready rose {ready - rst.release} cycles after the release"
    assert not [e for e in tx_ready if rst.first <= e < rst.release], "s_axis_tx_tready high during rst_n"
    # a beat presented before the assertion still completes at rst.first
    assert not [e for e in bench.rx_out if rst.first < e < ready + LATENCY], \
        "m_axis_rx valid between rst_n and the first beat after it"
    assert pre.first - 1 in irq_high, "irq was not high ahead of presetn"
    assert not [e for e in irq_high if e >= pre.first], "irq high after presetn"

    # profiles: the reset profile from the release of rst_n, as no commit survives presetn, and
    # with rst_n released first the same profile pending again until the next boundary
    for record in [first, held] + later:
        word, user = after.released(record)
        assert user is not None, f"codeword at edge {ready + record['index']} was not released"
        assert user["eop_tag"] == reset.tag, \
            f"codeword at edge {ready + record['index']} decoded under tag {user['eop_tag']}, expected {reset.tag}"
        assert not user["uncorr"] and word == record["word"], f"codeword at edge {ready + record['index']} not corrected"
    if rst_n_first:
        assert status.data & 0xFF == reset.tag and status.data >> 16 & 1, \
            f"STATUS 0x{status.data:x} after presetn, expected tag {reset.tag} with the reset profile pending"
    else:
        assert status.data & 0x3FFFF == reset.tag | reset.tag << 8, f"STATUS 0x{status.data:x} after rst_n"
    tags = {tag for edge, tag in sop_tags(bench) if edge >= ready}
    assert tags == {reset.tag}, f"tags {sorted(tags)} after the resets"


@cocotb.test()
async def rst_n_inside_presetn(dut):
    await overlapping_resets(dut, 704, rst_n_first=True)


@cocotb.test()
async def presetn_inside_rst_n(dut):
    await overlapping_resets(dut, 705, rst_n_first=False)
