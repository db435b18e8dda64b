import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from crs_model import Profile
from crs_model.regs import handover_edge, release_edge

from tb import apb as regs
from tb.fields import rx_out_user
from tb.plan import Plan
from tb.traffic import finish, random_profile, release_and_read, seed_for, setup
from top_tx import TxTraffic, tx_codewords, tx_quiet, until

LATENCY = 1024
BOTH = regs.COMMIT_RX | regs.COMMIT_TX

# beats the transmit input takes per cycle at full rate, with margin for parity stalls
TX_RATE = 0.85


def ceil_div(a, b):
    return -(-a // b)


def tx_starts(build, beat_edges, commits, extra_beats=0):
    """(first symbol, edge, profile) of every transmit message over the accepted beats, then over
    extra_beats later beats with no further commit. A commit applies to beats after its edge."""
    w = build.w
    commits = sorted(commits, key=lambda item: item[0])
    current, pending, left = build.reset_profile, None, 0
    starts, symbol, index = [], 0, 0
    for edge in list(beat_edges) + [None] * extra_beats:
        while index < len(commits) and (edge is None or commits[index][0] < edge):
            pending = commits[index][1]
            index += 1
            if not left:
                current, pending = pending, None
        for _ in range(w):
            if not left:
                if pending is not None:
                    current, pending = pending, None
                starts.append((symbol, edge, current))
                left = current.k
            left -= 1
            symbol += 1
    return starts


class Lane:
    """Transmit traffic, commit programs at exact edges and a record of m_axis_tx_tready."""

    def __init__(self, bench, registers):
        self.bench = bench
        self.registers = registers
        self.build = bench.build
        self.tx_commits = []
        self.rx_commits = []
        self.held = set()
        self.hold = False
        self.targets = []
        bench.tx_sink.set_pause_generator(self._holding())
        cocotb.start_soon(self._watch())

    def _holding(self):
        while True:
            yield self.hold

    async def _watch(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.m_axis_tx_tready.value):
                self.held.add(self.bench.now())

    # transmit input
    def feed(self, beats):
        rng = self.bench.rng
        if beats > 0:
            self.bench.tx_send([rng.randrange(1 << self.build.m) for _ in range(beats * self.build.w)])

    def accepted(self):
        return [edge for edge, _ in self.bench.tx_in]

    def starts(self, extra_beats=0):
        return tx_starts(self.build, self.accepted(), self.tx_commits, extra_beats)

    async def start_at(self, edge, then=0):
        """Feed the transmit input so that the next message's first symbol is transferred at the
        edge, and then more beats at full rate. The open message is finished as late as possible,
        so it stays open for commits made meanwhile."""
        bench, w = self.bench, self.build.w
        await bench.tx_source.wait()
        done = len(bench.tx_in)
        room = edge - 5 - bench.now()
        ahead = [symbol // w for symbol, at, _ in self.starts(room + 64) if at is None and symbol // w >= done]
        if not ahead or (ahead[0] - done) / TX_RATE + 2 > room:
            raise AssertionError(f"no transmit message start fits before edge {edge}")
        beat = ahead[0]
        if beat > done:
            await bench.falling_after(max(bench.now(), edge - 5 - int((beat - done) / TX_RATE)))
            self.feed(beat - done)
            await bench.tx_source.wait()
        if bench.now() > edge - 3:
            raise AssertionError(f"transmit beats ahead of edge {edge} were late")
        await bench.falling_after(edge - 2)
        self.feed(1 + then)
        self.targets.append((edge, beat))

    def check_targets(self):
        accepted = self.accepted()
        for edge, beat in self.targets:
            seen = accepted[beat] if beat < len(accepted) else None
            assert seen == edge, f"transmit beat {beat} planned at edge {edge} went at {seen}"

    # register programs
    async def program(self, accesses, anchor, edge):
        """Queue accesses back to back so that access `anchor` completes at the edge."""
        bench = self.bench
        queued = edge - regs.QUEUE_TO_DONE - regs.ACCESS_CYCLES * anchor
        if bench.now() >= queued or bench.apb.queue_tx:
            raise AssertionError(f"access at edge {edge} must be planned before edge {queued}")
        await bench.falling_after(queued)
        counts = self.registers.queue(accesses)
        records = [await bench.apb_done(count) for count in counts]
        if records[anchor].edge != edge:
            raise AssertionError(f"access planned at edge {edge} completed at edge {records[anchor].edge}")
        return records

    def _note(self, edge, profile, directions):
        if directions & regs.COMMIT_RX:
            self.rx_commits.append((edge, profile))
        if directions & regs.COMMIT_TX:
            self.tx_commits.append((edge, profile))

    async def commit(self, profile, edge, directions=BOTH):
        records = await self.program([(True, regs.PROF_NK, regs.nk_word(profile), 0xF),
                                      (True, regs.PROF_CTL, regs.ctl_word(profile), 0xF),
                                      (True, regs.COMMIT, directions, 0xF)], 2, edge)
        assert not records[-1].slverr, f"commit of {profile} refused"
        self._note(edge, profile, directions)
        return records[-1]

    async def commit_pair(self, first, second, edge, directions=BOTH):
        """Two commits four cycles apart; the second differs from the first in PROF_CTL only."""
        assert (first.n, first.k) == (second.n, second.k)
        records = await self.program([(True, regs.PROF_NK, regs.nk_word(first), 0xF),
                                      (True, regs.PROF_CTL, regs.ctl_word(first), 0xF),
                                      (True, regs.COMMIT, directions, 0xF),
                                      (True, regs.PROF_CTL, regs.ctl_word(second), 0xF),
                                      (True, regs.COMMIT, directions, 0xF)], 2, edge)
        assert not records[2].slverr and not records[4].slverr, "a back-to-back commit was refused"
        self._note(edge, first, directions)
        self._note(records[4].edge, second, directions)
        return records[4]

    async def read_after(self, address, edge):
        """A read completing at the edge, queued in the cycle after edge - 3."""
        bench = self.bench
        if bench.now() > edge - 3 or bench.apb.queue_tx:
            raise AssertionError(f"read at edge {edge} queued too late")
        await bench.falling_after(edge - 3)
        record = await bench.apb_done(self.registers.queue([(False, address, 0, 0xF)])[0])
        assert record.edge == edge, f"read planned at edge {edge} completed at edge {record.edge}"
        return record


def rx_starts(bench):
    """Input edge and tag of every codeword start seen on m_axis_rx."""
    starts = []
    for edge in sorted(bench.rx_out):
        user = rx_out_user(bench.rx_out[edge][1])
        if user["sop"]:
            starts.append((edge - LATENCY, user["sop_tag"]))
    return starts


def rx_latency(bench, plan, lane, since=None, until=None):
    """(cycles, codeword times) from every receive commit made while a codeword was open to the next
    strobe, which adopts it unless a later commit replaced it."""
    w = bench.w
    starts = rx_starts(bench)
    figures = []
    for edge, profile in lane.rx_commits:
        if since is not None and edge < since or until is not None and edge >= until:
            continue
        opened = [cw for cw in plan.codewords if plan.start + cw["index"] <= edge]
        if not opened or plan.slots(opened[-1])[-1][0] - LATENCY < edge:
            continue
        adopt = next((s for s, _ in starts if s > edge), None)
        if adopt is None:
            continue
        codeword_time = ceil_div(opened[-1]["profile"].n, w)
        figures.append((adopt - edge, (adopt - edge) / codeword_time))
    return figures


def tx_latency(board, lane, since=None, until=None):
    """(cycles, cycles net of held output, codeword times net, codeword times) from every transmit
    commit made while a message was open to the next message start. Cycles with m_axis_tx_tready
    low are not counted against the target, because no symbol moves in them."""
    w = board.build.w
    messages = board.tx.messages()
    figures = []
    for edge, profile in lane.tx_commits:
        if since is not None and edge < since or until is not None and edge >= until:
            continue
        before = [m for m in messages if m["start_edge"] <= edge]
        if not before or before[-1]["end_edge"] is not None and before[-1]["end_edge"] <= edge:
            continue
        adopt = next((m["start_edge"] for m in messages if m["start_edge"] > edge), None)
        if adopt is None:
            continue
        net = adopt - edge - sum(1 for held in lane.held if edge < held <= adopt)
        codeword_time = ceil_div(before[-1]["profile"].n, w)
        figures.append((adopt - edge, net, net / codeword_time, (adopt - edge) / codeword_time))
    return figures


def counter_reads(bench):
    """Last value read of each counter."""
    values = {}
    for record in bench.apb_log:
        if not record.write and record.addr in regs.COUNTERS:
            values[record.addr] = record.data
    missing = [hex(a) for a in (regs.CNT_CORR, regs.CNT_RESCUE, regs.CNT_TIMEOUT, regs.CNT_FAIL)
               if a not in values]
    assert not missing, f"counters {missing} were never read"
    bench.log.info("counters: corrected %d, rescued %d, timeouts %d, failures %d, codewords %d" % (
        values[regs.CNT_CORR], values[regs.CNT_RESCUE], values[regs.CNT_TIMEOUT], values[regs.CNT_FAIL],
        values.get(regs.CNT_CW, -1)))
    return values


def rescue_word(coder, profile):
    """t + 1 symbol errors, one of them a single weak bit, so a Chase pattern of one flip corrects it."""
    rng, m = coder.rng, coder.build.m
    word = coder.codeword(profile)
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
    return sent, levels, word


async def run_plan(bench, plan, actions):
    """Start the receive schedule and run each action at its edge; actions are (index, coroutine
    function of the edge), in index order."""
    cycles = plan.stream.cycles()
    await bench.rx_drain()
    await bench.falling_after(bench.now())
    plan.start = bench.now() + 2
    bench.rx_send(cycles)
    for index, action in actions:
        await action(plan.start + index)


def check_rx_tags(plan):
    for record in plan.codewords:
        word, user = plan.released(record)
        assert user is not None, f"codeword at index {record['index']} was not released"
        assert user["eop_tag"] == record["profile"].tag, \
            f"codeword at index {record['index']} decoded under tag {user['eop_tag']}, " \
            f"planned {record['profile'].tag}"


def check_tx_words(board, lane):
    """Every completed message left as one codeword with the tag the spec gives it."""
    expected = [(at, p.tag) for _, at, p in lane.starts() if at is not None]
    messages = [(m["start_edge"], m["tag"]) for m in board.tx.messages()]
    assert messages == expected, "transmit messages differ from the independent count"
    words = tx_codewords(board.bench, board.profiles)
    complete = [m for m in board.tx.messages() if m["codeword"]]
    tags = [tag for tag, _ in words]
    assert tags == [m["tag"] for m in complete][:len(tags)], "transmit codeword tags out of order"
    assert len(complete) - len(tags) <= 1, f"{len(complete)} messages encoded, {len(tags)} codewords seen"
    for (tag, word), message in zip(words, complete):
        assert word == message["codeword"], f"transmit codeword with tag {tag} differs from the model"
    return len(tags)


def report(bench, case, rx, tx):
    worst_rx = max(rx, key=lambda f: f[1], default=(0, 0.0))
    worst_tx = max(tx, key=lambda f: f[2], default=(0, 0, 0.0, 0.0))
    raw_tx = max((f[3] for f in tx), default=0.0)
    text = f"commit latency, transmit {case}: receive worst {worst_rx[0]} cycles, " \
           f"{worst_rx[1]:.2f} codeword times over {len(rx)}"
    if tx:
        text += f"; transmit worst {worst_tx[0]} cycles, {worst_tx[1]} net of held output, " \
                f"{worst_tx[2]:.2f} codeword times over {len(tx)}, {raw_tx:.2f} counting held cycles"
    bench.log.info(text)
    for figure in rx:
        assert figure[1] <= 2, f"receive commit took {figure[0]} cycles, {figure[1]:.2f} codeword times"
    for figure in tx:
        assert figure[2] <= 2, f"transmit commit took {figure[1]} cycles net, {figure[2]:.2f} codeword times"


@cocotb.test()
async def switch_traffic(dut):
    bench, registers, coder = await setup(dut, seed_for(1101), 30000)
    build, rng = bench.build, bench.rng
    lane = Lane(bench, registers)
    plan = Plan(bench, coder, build.reset_profile)
    actions = []
    tag = 1

    def commit(profile, index):
        plan.commits.append((index, profile, BOTH))
        actions.append((index, lambda edge, p=profile: lane.commit(p, edge)))

    def pair(first, second, index):
        plan.commits.append((index, first, BOTH))
        plan.commits.append((index + 4, second, BOTH))
        actions.append((index, lambda edge, a=first, b=second: lane.commit_pair(a, b, edge)))

    first = random_profile(build, rng, tag, soft_en=0)
    commit(first, 8)
    plan.idle(4)
    last = 8
    replaced = []
    while len(plan.codewords) < 64:
        profile = plan.adopted(plan.index) or plan.profile
        number = len(plan.codewords)

        # a soft segment: rescues, then five failures in a row, the last of them too many for the engine
        if number == 24:
            tag += 1
            soft = random_profile(build, rng, tag, t=rng.randint(3, 8), eta=build.eta_max, soft_en=1)
            index = max(plan.index + 2, last + 10)
            commit(soft, index)
            last = index
            plan.filler()
            while plan.index <= index:
                plan.idle(1)
            profile = plan.adopted(plan.index)
        if 25 <= number < 36:
            profile = plan.adopted(plan.index)
            if number in (25, 27):
                sent, levels, clean = rescue_word(coder, profile)
                plan.codeword(word=sent, levels=levels, clean=clean)
            elif 29 <= number < 34:
                plan.codeword(errors=profile.t + 2)
            else:
                plan.codeword(errors=rng.randint(0, profile.t))
            continue

        # random switches, some of them two commits four cycles apart
        if plan.index > last + 12 and not 20 <= number < 36:
            index = max(plan.index + rng.randint(1, 20), last + 14)
            tag += 1
            # a pair lies inside the codeword that starts here, so no strobe falls between its commits
            if rng.random() < 0.3 and last + 14 <= plan.index + 5:
                index = max(plan.index + 1, last + 14)
                a = random_profile(build, rng, tag)
                tag += 1
                b = Profile(a.n, a.k, a.t, rng.randint(0, build.eta_max), rng.randint(0, 1), 0, tag)
                pair(a, b, index)
                replaced.append(a.tag)
            else:
                commit(random_profile(build, rng, tag), index)
            last = index
        errors = rng.randint(0, profile.t + 2) if rng.random() < 0.2 else rng.randint(0, profile.t)
        plan.codeword(errors=errors)
    plan.filler()

    # transmit at full rate over the whole schedule
    span = len(plan.stream.entries) + 40
    lane.feed(span)
    await run_plan(bench, plan, actions)
    await bench.rx_drain()
    board = await finish(bench, registers, coder)
    plan.check_edges()

    check_rx_tags(plan)
    words = check_tx_words(board, lane)
    rx_tags = {tag for _, tag in rx_starts(bench)}
    tx_tags = {m["tag"] for m in board.tx.messages()}
    # a replaced profile is adopted only by a transmit message that starts between the two commits
    for tag in replaced:
        assert tag not in rx_tags, f"replaced profile {tag} was adopted on the receive side"
        first, second = [edge for edge, p in lane.tx_commits if p.tag in (tag, tag + 1)]
        taken = [m["start_edge"] for m in board.tx.messages() if m["tag"] == tag]
        assert all(first < edge <= second for edge in taken), f"replaced profile {tag} adopted after its replacement"
    clean = sum(1 for tag in replaced if tag not in tx_tags)
    assert replaced and clean, f"{len(replaced)} back-to-back pairs, {clean} replaced on the transmit side"
    values = counter_reads(bench)
    assert values[regs.CNT_CORR] and values[regs.CNT_FAIL] and values[regs.CNT_RESCUE], \
        "traffic gave no corrections, failures or rescues to count"

    rx = rx_latency(bench, plan, lane)
    tx = tx_latency(board, lane)
    accepted = [e for e in lane.accepted() if plan.start <= e < plan.start + len(plan.stream.entries)]
    bench.log.info(f"switches: {len(lane.rx_commits)} commits, {len(replaced)} replaced back to back "
                   f"({clean} of them before a transmit start), "
                   f"{len(plan.codewords)} receive codewords, {words} transmit codewords, "
                   f"{len(accepted)} transmit beats in {len(plan.stream.entries)} cycles")
    report(bench, "busy", rx, tx)


@cocotb.test()
async def commit_at_start(dut):
    bench, registers, coder = await setup(dut, seed_for(1102), 30000)
    build, rng = bench.build, bench.rng
    lane = Lane(bench, registers)
    plan = Plan(bench, coder, build.reset_profile)
    actions = []
    first = random_profile(build, rng, 1, soft_en=0)
    plan.commits.append((8, first, BOTH))
    actions.append((8, lambda edge: lane.commit(first, edge)))
    plan.idle(4)
    tag = 2
    at_start = []
    last = 8
    while len(at_start) < 10:
        profile = plan.adopted(plan.index) or plan.profile
        if plan.index > last + 60:
            # half of them meet a pending profile, committed inside the codeword before, that the
            # strobe itself adopts
            early, early_at = None, None
            if rng.random() < 0.5:
                carrier = plan.codeword(errors=rng.randint(0, profile.t))
                early = random_profile(build, rng, tag)
                tag += 1
                early_at = carrier["index"] + 2
                plan.commits.append((early_at, early, BOTH))
            plan.filler(rng.randint(0, 4))
            index = plan.index
            late = random_profile(build, rng, tag)
            tag += 1
            plan.commits.append((index, late, BOTH))

            async def both(edge, early=early, early_at=early_at, late=late, target=index):
                aligned = cocotb.start_soon(lane.start_at(plan.start + target, then=rng.randint(0, 6)))
                if early is not None:
                    await lane.commit(early, plan.start + early_at)
                await lane.commit(late, plan.start + target)
                await aligned

            actions.append((last + 20, both))
            record = plan.codeword(errors=rng.randint(0, plan.adopted(index).t))
            at_start.append((index, late, record))
            last = index
            continue
        plan.codeword(errors=rng.randint(0, profile.t))
    plan.codeword(errors=rng.randint(0, (plan.adopted(plan.index) or plan.profile).t))

    # a rejected strobe cuts a codeword while a profile is pending, and adopts it
    plan.filler()
    cut = plan.index
    plan.stream.strobe()
    plan.stream.put(coder.codeword(plan.adopted(cut))[:4 * build.w])
    pending = random_profile(build, rng, tag)
    plan.commits.append((cut + 2, pending, BOTH))
    actions.append((cut + 2, lambda edge: lane.commit(pending, edge)))
    rejected = plan.index
    plan.stream.strobe(0, build.w + 3)
    plan.filler()
    for _ in range(2):
        plan.codeword(errors=rng.randint(0, pending.t))
    plan.filler()

    await run_plan(bench, plan, actions)
    await bench.tx_source.wait()
    lane.feed(40)

    # a COMMIT write naming no direction is no commit, whatever the shadow holds
    await registers.write(regs.PROF_NK, regs.nk_word(Profile(10, 2, 4)))
    empty = await registers.write(regs.COMMIT, 0)
    assert not empty.slverr, "a COMMIT write naming no direction was refused"
    board = await finish(bench, registers, coder)
    plan.check_edges()
    lane.check_targets()
    check_rx_tags(plan)
    check_tx_words(board, lane)
    counter_reads(bench)

    # the start in the commit's cycle keeps the old profile, the next start takes the new one
    messages = board.tx.messages()
    starts = rx_starts(bench)
    for index, profile, record in at_start:
        edge = plan.start + index
        assert record["profile"] != profile
        after = [tag for s, tag in starts if s > edge]
        assert after and after[0] == profile.tag, f"receive strobe after edge {edge} did not adopt tag {profile.tag}"
        opened = [m for m in messages if m["start_edge"] == edge]
        later = [m for m in messages if m["start_edge"] > edge]
        assert opened and opened[0]["tag"] != profile.tag, f"transmit message at edge {edge} took the new commit"
        latest = [p for e, p in lane.tx_commits if later and e < later[0]["start_edge"]]
        assert later and later[0]["tag"] == latest[-1].tag, f"transmit message after edge {edge} kept an old profile"
    user = rx_out_user(bench.rx_out[plan.start + rejected + LATENCY][1])
    assert user["rej"] and user["sop_tag"] == pending.tag, \
        f"rejected strobe with a pending profile: {user}"
    bench.log.info(f"commit at start: {len(at_start)} commits in the cycle of a receive strobe and a "
                   f"transmit message start")


@cocotb.test()
async def presetn_traffic(dut):
    bench, registers, coder = await setup(dut, seed_for(1103), 30000)
    build, rng = bench.build, bench.rng
    lane = Lane(bench, registers)
    plan = Plan(bench, coder, build.reset_profile)
    actions = []
    # the codeword and the message that start at presetn must stay open past the first accesses
    # after it, so a build with short codewords takes the longest and a shorter presetn
    roomy = build.n_max >= 20 * build.w
    n = rng.randint(build.n_max - 60, build.n_max) if roomy else build.n_max
    long = random_profile(build, rng, 21, n=n, soft_en=0)
    plan.commits.append((8, long, BOTH))

    async def begin(edge):
        await lane.commit(long, edge)
        lane.feed(30)

    actions.append((8, begin))
    plan.idle(4)
    for _ in range(4):
        plan.codeword(errors=rng.randint(0, long.t))
    after = Profile(long.n, long.k, long.t, 0, 0, 0, 22)
    early = Profile(long.n, long.k, long.t, 1, 0, 0, 23)
    strobes, accesses = [], []

    # presetn seen at the edge of a receive strobe and a transmit message start, the first time
    # with a profile pending; the first access after it is a shadow read, then a PROF_CTL write
    # that starts a commit
    for number in range(2):
        index = plan.index
        if not number:
            plan.commits.append((index - 6, early, BOTH))
        held = plan.codeword(errors=rng.randint(0, long.t))
        held_end = index + (held["sop_idx"] + long.n - 1) // build.w
        strobes.append((index, held, long if number else early, held_end))
        if number:
            plan.commits.append((held_end - 1, after, BOTH))
        else:
            plan.assume(build.reset_profile, held_end - 1)

        async def preset(edge, number=number):
            aligned = cocotb.start_soon(lane.start_at(edge, then=24))
            if not number:
                await lane.commit(early, edge - 6)
            await bench.edge_at(edge - 1)
            record = await bench.reset_assert("presetn")
            assert record.first == edge, f"presetn first seen at edge {record.first}, planned {edge}"
            if number:
                counts = registers.queue([(True, regs.PROF_CTL, regs.ctl_word(after), 0xF),
                                          (True, regs.PROF_NK, regs.nk_word(after), 0xF),
                                          (True, regs.COMMIT, BOTH, 0xF)])
            else:
                counts = registers.queue([(False, regs.PROF_NK, 0, 0xF), (False, regs.ID, 0, 0xF),
                                          (False, regs.STATUS, 0, 0xF)])
            await ClockCycles(dut.clk, rng.randint(4, 8) if roomy else rng.randint(2, 4))
            await bench.reset_release(record)
            records = [await bench.apb_done(count) for count in counts]
            low = [e for e in bench.pready_low if e >= record.first]
            ready = max(low) + 1
            lane.tx_commits.append((handover_edge(record.release), build.reset_profile))
            if number:
                lane.tx_commits.append((records[-1].edge, after))
            accesses.append((record, ready, records))
            await aligned

        actions.append((index, preset))

        for count in range(7):
            if count == 5 and not number:
                again = plan.index + 2
                plan.commits.append((again, long, BOTH))
                actions.append((again, lambda edge: lane.commit(long, edge)))
            plan.codeword(errors=rng.randint(0, (plan.adopted(plan.index) or long).t))
    plan.filler()

    await run_plan(bench, plan, actions)
    await bench.tx_source.wait()
    lane.feed(30)
    board = await finish(bench, registers, coder)
    plan.check_edges()
    lane.check_targets()
    check_rx_tags(plan)
    check_tx_words(board, lane)
    counter_reads(bench)

    messages = board.tx.messages()
    for (index, held, expected, held_end), (record, ready, records) in zip(strobes, accesses):
        edge = plan.start + index
        assert handover_edge(record.release) < plan.start + held_end and records[-1].edge < plan.start + held_end, \
            f"codeword at the presetn edge {edge} ended before the reset profile or the commit after it"
        low = [e for e in bench.pready_low if record.first <= e <= ready]
        assert low == list(range(record.first, ready)), f"apb_pready not low over the whole presetn at {edge}"
        assert records[0].edge == ready, f"first access after presetn at edge {records[0].edge}, pready rose at {ready}"
        assert held["profile"] == expected, "codeword at the presetn edge was planned under another profile"
        opened = [m for m in messages if m["start_edge"] == edge]
        assert opened and opened[0]["tag"] == expected.tag, \
            f"transmit message at the presetn edge {edge} has tag {opened[0]['tag'] if opened else None}"
    shadow, _, status = accesses[0][2]
    assert shadow.data == regs.nk_word(build.reset_profile), "shadow did not return to the reset profile"
    assert status.data >> 16 & 3 == 3, f"STATUS 0x{status.data:x} after presetn shows no pending profile"
    tags = {tag for _, tag in rx_starts(bench)} | {m["tag"] for m in messages}
    assert tags <= {long.tag, early.tag, after.tag, build.reset_profile.tag}, f"tags {sorted(tags)} after presetn"


def aligned_profile(build, rng, tag):
    """A profile whose k is a whole number of beats, so messages end on a beat boundary."""
    t = rng.randint(1, 16)
    k = build.w * rng.randint(11, (build.n_max - 2 * t) // build.w)
    profile = Profile(k + 2 * t, k, t, rng.randint(0, build.eta_max), rng.randint(0, 1), 0, tag)
    assert profile.check(build)
    return profile


@cocotb.test()
async def commit_latency_phases(dut):
    bench, registers, coder = await setup(dut, seed_for(1104), 30000)
    build, rng = bench.build, bench.rng
    w = build.w
    lane = Lane(bench, registers)
    plan = Plan(bench, coder, build.reset_profile)
    actions = []
    phases = {}
    idle_reads = []
    plan.idle(4)
    tag = 1

    def codewords(until):
        while plan.index < until:
            profile = plan.adopted(plan.index) or plan.profile
            plan.codeword(errors=rng.randint(0, profile.t))

    # transmit idle: every message ends on a beat boundary, and each commit meets an empty encoder
    index = 8
    start = index
    for number in range(5):
        profile = aligned_profile(build, rng, tag)
        tag += 1
        plan.commits.append((index, profile, BOTH))

        async def idle(edge, p=profile, number=number):
            if number:
                current = lane.tx_commits[-1][1]
                room = edge - 10 - bench.now()
                count = max(1, int(room * TX_RATE) // (current.k // w))
                lane.feed(count * current.k // w)
                await bench.tx_source.wait()
                assert bench.now() < edge - 8, f"transmit messages ahead of edge {edge} were late"
            await lane.commit(p, edge)
            idle_reads.append((edge, p, await lane.read_after(regs.STATUS, edge + 3)))

        actions.append((index, idle))
        codewords(index + 1)
        index += rng.randint(50, 70)
    codewords(index)
    phases["idle"] = (start, index)

    # transmit busy at full rate, then held by backpressure around each commit
    async def feed_busy(edge):
        lane.feed(len(plan.stream.entries) - (edge - plan.start) + 60)

    actions.append((index - 20, feed_busy))
    for case in ("busy", "held"):
        start = index
        for number in range(8):
            profile = random_profile(build, rng, tag)
            tag += 1
            plan.commits.append((index, profile, BOTH))
            if case == "busy":
                actions.append((index, lambda edge, p=profile: lane.commit(p, edge)))
            else:
                before, length = rng.randint(2, 8), rng.randint(6, 24)

                async def held(edge, p=profile, before=before, length=length):
                    async def hold():
                        # the sink lowers m_axis_tx_tready three edges after it is asked to
                        await bench.falling_after(edge - before - 2)
                        lane.hold = True
                        await bench.falling_after(edge + length)
                        lane.hold = False

                    holding = cocotb.start_soon(hold())
                    await lane.commit(p, edge)
                    await holding

                actions.append((index, held))
            codewords(index + 1)
            index += rng.randint(30, 60)
        codewords(index)
        phases[case] = (start, index)
    plan.filler()

    await run_plan(bench, plan, actions)
    lane.hold = False
    board = await finish(bench, registers, coder)
    plan.check_edges()
    check_rx_tags(plan)
    check_tx_words(board, lane)
    counter_reads(bench)

    # idle: STATUS three cycles after the commit shows the new transmit tag and nothing pending
    for edge, profile, read in idle_reads:
        assert read.data >> 8 & 0xFF == profile.tag and not read.data >> 17 & 1, \
            f"STATUS 0x{read.data:x} three cycles after the idle commit at edge {edge}"
    shortest = min(ceil_div(p.n, w) for _, p, _ in idle_reads)
    bench.log.info(f"commit latency, transmit idle: {len(idle_reads)} commits taken within 2 cycles "
                   f"(STATUS at c + 3), at most {2 / shortest:.2f} codeword times")
    for case, (first, last) in phases.items():
        since, until = plan.start + first, plan.start + last
        rx = rx_latency(bench, plan, lane, since, until)
        tx = tx_latency(board, lane, since, until)
        if case != "idle":
            assert len(tx) >= 6, f"only {len(tx)} transmit commits measured with the encoder {case}"
        if case == "held":
            covered = sum(1 for edge, _ in lane.tx_commits if since <= edge < until and edge in lane.held)
            assert covered >= 6, f"only {covered} commits met a held m_axis_tx_tready"
        report(bench, case, rx, tx)


@cocotb.test()
async def status_after_presetn(dut):
    bench, registers, coder = await setup(dut, seed_for(1105), 20000)
    build, rng = bench.build, bench.rng
    lane = Lane(bench, registers)
    long = random_profile(build, rng, 31, n=build.n_max, soft_en=0)
    await lane.commit(long, bench.now() + 10)
    plan = Plan(bench, coder, long, lead=0)
    plan.codeword(errors=rng.randint(0, long.t))
    held = plan.codeword(errors=rng.randint(0, long.t))
    held_end = held["index"] + (held["sop_idx"] + long.n - 1) // build.w
    plan.assume(build.reset_profile, held_end - 1)
    for _ in range(4):
        plan.codeword(errors=rng.randint(0, build.reset_profile.t))
    plan.filler()
    lane.feed(60)
    traffic = cocotb.start_soon(run_plan(bench, plan, []))

    # presetn in the middle of the second codeword, with a transmit message open; STATUS is the
    # first access after it
    while plan.start is None:
        await ClockCycles(dut.clk, 1)
    await bench.edge_at(plan.start + plan.codewords[1]["index"] + 4)
    record = await bench.reset_assert("presetn")
    status = cocotb.start_soon(registers.read(regs.STATUS))
    await ClockCycles(dut.clk, 5)
    await bench.reset_release(record)
    read = await status
    await traffic
    board = await finish(bench, registers, coder)
    assert read.edge - 2 < plan.start + held_end, "codeword at presetn ended before the first access after it"
    check_rx_tags(plan)
    counter_reads(bench)
    assert read.data >> 16 & 3 == 3, f"STATUS 0x{read.data:x} in the first cycle after presetn shows no pending profile"
    assert board.tx.messages(), "no transmit traffic"


def status_problems(resets):
    """STATUS reads after each rst_n that differ from the last committed profiles with nothing
    pending, with their edges counted from the release E inside the block. A profile taken before
    tready rises shows from the edge after the first cycle of tready, so reads from the later of
    those edges on are fixed without the proposed text."""
    problems = []
    for record, reads, rx_ready, tx_ready, rx_profile, tx_profile in resets:
        release = release_edge(record.release)
        expected = rx_profile.tag | tx_profile.tag << 8
        wrong = [f"0x{read.data & 0x3FFFF:05x} at E {read.edge - release:+d}" for read in reads
                 if read.addr == regs.STATUS and read.data & 0x3FFFF != expected]
        if wrong:
            problems.append(f"rst_n from edge {record.first} to E = {release} (receive tready at E "
                            f"{rx_ready - release:+d}, transmit at E {tx_ready - release:+d}, reads "
                            f"fixed from E {max(rx_ready, tx_ready) + 1 - release:+d}): STATUS "
                            f"{', '.join(wrong)}, expected 0x{expected:05x}")
    return problems


@cocotb.test()
async def status_after_rst_n(dut):
    bench, registers, coder = await setup(dut, seed_for(1109), 30000)
    build, rng = bench.build, bench.rng
    first = random_profile(build, rng, 0x61, n=build.n_max, soft_en=0)
    await registers.commit(first)
    await ClockCycles(dut.clk, 4)
    traffic = TxTraffic(bench)
    rx_profile = first
    resets = []
    for number in range(2):
        plan = Plan(bench, coder, rx_profile)
        for _ in range(10):
            plan.codeword(errors=rng.randint(0, rx_profile.t))
        plan.filler()
        await plan.run(registers)

        # a transmit commit while m_axis_tx_tready holds an open message, then a receive commit
        # at the start of a codeword, both still pending at rst_n
        await bench.edge_at(plan.start + plan.codewords[2]["index"])
        traffic.hold = True
        await until(bench, lambda: all(traffic.held(bench.now() - j) for j in range(1, 4)), 64, "held output")
        tx_profile = random_profile(build, rng, 0x62 + 2 * number, soft_en=0)
        await registers.commit(tx_profile, regs.COMMIT_TX)
        starts = [plan.start + record["index"] for record in plan.codewords]
        await bench.edge_at(next(edge for edge in starts if edge > bench.now() + 2) + 1)
        rx_profile = random_profile(build, rng, 0x63 + 2 * number, n=build.n_max, soft_en=0)
        await registers.commit(rx_profile, regs.COMMIT_RX)
        pending = await registers.read(regs.STATUS)
        assert pending.data >> 16 & 3 == 3, f"STATUS 0x{pending.data:x} before rst_n shows no pending commit"

        # rst_n alone, STATUS read in it and at every second edge from the first after it ends,
        # two codewords waiting on the bus for tready
        after = Plan(bench, coder, rx_profile, lead=0)
        for _ in range(2):
            after.codeword(errors=rng.randint(0, rx_profile.t))
        after.filler()
        record = await bench.reset_assert("rst_n")
        bench.rx_replace(after.stream.cycles())
        (inside,) = registers.queue([(False, regs.STATUS, 0, 0xF)])
        await ClockCycles(dut.clk, 2)
        traffic.hold = False
        await ClockCycles(dut.clk, rng.randint(1, 6))
        reads = await release_and_read(bench, registers, record, [regs.STATUS] * 5 + [regs.CNT_CW],
                                       delay=number)
        reads = [await bench.apb_done(inside)] + await reads
        await bench.rx_drain()
        rx_ready = max(e for e in bench.rx_ready_low if e >= record.first) + 1
        tx_ready = min(e for e in traffic.levels["in_ready"] if e >= record.first)
        assert reads[0].edge == record.first + 2, f"STATUS read in rst_n completed at edge {reads[0].edge}"
        resets.append((record, reads, rx_ready, tx_ready, rx_profile, tx_profile))
        await ClockCycles(dut.clk, 200)

    traffic.feeding = False
    await tx_quiet(bench)
    failure = None
    try:
        await finish(bench, registers, coder)
    except AssertionError as error:
        failure = error
    problems = status_problems(resets)
    for text in problems:
        bench.log.error(text)
    assert not problems, problems[0]
    if failure:
        raise failure


async def start_plan_at(bench, plan, edge):
    """Send a receive schedule so that its index 0 is accepted at the edge."""
    await bench.rx_drain()
    if bench.now() > edge - 3:
        raise AssertionError(f"receive schedule for edge {edge} started too late")
    await bench.falling_after(edge - 2)
    plan.start = edge
    bench.rx_send(plan.stream.cycles())


@cocotb.test()
async def presetn_handover_edge(dut):
    bench, registers, coder = await setup(dut, seed_for(1106), 40000)
    build, rng = bench.build, bench.rng
    reset = build.reset_profile
    lane = Lane(bench, registers)
    handover_after = handover_edge(0)
    placements = []

    # one presetn pulse for each offset of the receive strobe and the transmit message start from
    # the first edge that samples presetn high
    for offset in range(handover_after + 5):
        profile = random_profile(build, rng, 40 + offset, n=rng.randint(build.n_max - 120, build.n_max),
                                 soft_en=0)
        await bench.rx_drain()
        await bench.tx_source.wait()
        base = bench.now()
        commit_edge = base + 10
        first_start = base + 45

        plan = Plan(bench, coder, profile)
        while plan.index < 75:
            plan.codeword(errors=rng.randint(0, profile.t))
        strobe_index = plan.index
        plan.assume(reset, strobe_index - offset + handover_after)
        held = plan.codeword(errors=rng.randint(0, profile.t))
        expected = profile if offset <= handover_after else reset
        assert held["profile"] == expected
        for _ in range(2):
            plan.codeword(errors=rng.randint(0, reset.t))
        plan.filler()
        start = base + 12
        strobe = start + strobe_index
        release = strobe - offset
        hold = rng.randint(3, 6)

        async def transmit(strobe=strobe, first_start=first_start):
            await lane.start_at(first_start)
            await lane.start_at(strobe, then=24)

        async def pulse(release=release, hold=hold):
            await bench.edge_at(release - hold - 1)
            record = await bench.reset_assert("presetn")
            assert record.first == release - hold, f"presetn first seen at {record.first}, planned {release - hold}"
            counts = registers.queue([(False, regs.STATUS, 0, 0xF)] * 3)
            await bench.edge_at(release - 1)
            await bench.reset_release(record)
            assert record.release == release, f"presetn first seen high at {record.release}, planned {release}"
            lane.tx_commits.append((handover_edge(record.release), reset))
            return record, [await bench.apb_done(count) for count in counts]

        tasks = [cocotb.start_soon(lane.commit(profile, commit_edge)),
                 cocotb.start_soon(transmit()),
                 cocotb.start_soon(start_plan_at(bench, plan, start))]
        pulsing = cocotb.start_soon(pulse())
        for task in tasks:
            await task
        record, reads = await pulsing
        placements.append(dict(expected=expected, plan=plan, held=held, strobe=strobe, record=record,
                               reads=reads))
    await bench.rx_drain()
    await bench.tx_source.wait()
    lane.feed(30)
    for placement in placements:
        record, plan = placement["record"], placement["plan"]
        bench.log.info(f"presetn low at edges {record.first} to {record.release - 1}, strobe and message start at "
                       f"{placement['strobe']} under tag {placement['expected'].tag}, receive schedule from "
                       f"{plan.start}, STATUS " + ", ".join(f"0x{r.data:05x} at {r.edge}" for r in placement["reads"]))
    board = await finish(bench, registers, coder)
    lane.check_targets()
    check_tx_words(board, lane)

    messages = {m["start_edge"]: m for m in board.tx.messages()}
    for placement in placements:
        plan, held, record = placement["plan"], placement["held"], placement["record"]
        expected, strobe = placement["expected"], placement["strobe"]
        handover = handover_edge(record.release)
        plan.check_edges()
        check_rx_tags(plan)
        word, user = plan.released(held)
        assert user["eop"] and user["eop_idx"] == plan.slots(held)[-1][1], \
            f"receive codeword at edge {strobe} did not end where n = {expected.n} puts it"
        assert user["eop_tag"] == expected.tag and word == held["word"], \
            f"receive codeword at edge {strobe}, handover at {handover}: tag {user['eop_tag']}, expected {expected.tag}"
        message = messages.get(strobe)
        assert message is not None, f"no transmit message starts at edge {strobe}"
        assert message["profile"] == expected, \
            f"transmit message at edge {strobe}, handover at {handover}: tag {message['tag']}, expected {expected.tag}"
        for read in placement["reads"]:
            for shift, pending_bit, direction in ((0, 16, "receive"), (8, 17, "transmit")):
                tag, pending = read.data >> shift & 0xFF, read.data >> pending_bit & 1
                assert pending or tag == reset.tag, \
                    f"STATUS 0x{read.data:x} at edge {read.edge} shows the {direction} side neither pending nor reset"


async def message_end_cases(dut, seed, timings):
    """Messages that end on a beat boundary at edge e with a transmit commit pending and no input
    after them, then a whole message under the committed profile. Each timing gives the commit edge
    and the first of three STATUS reads, two edges apart, relative to e."""
    bench, registers, coder = await setup(dut, seed, 20000)
    build, rng = bench.build, bench.rng
    w = build.w
    lane = Lane(bench, registers)
    cases = []
    for number, (commit_at, read_at) in enumerate(timings):
        first = aligned_profile(build, rng, 60 + 2 * number)
        second = aligned_profile(build, rng, 61 + 2 * number)
        await bench.tx_source.wait()
        await ClockCycles(dut.clk, 8)
        await lane.commit(first, bench.now() + 10, regs.COMMIT_TX)
        lane.feed(first.k // w - 1)
        await bench.tx_source.wait()
        await ClockCycles(dut.clk, 4)
        end = bench.now() + 16
        commit_edge = end + commit_at

        async def last_beat(end=end):
            await bench.falling_after(end - 2)
            lane.targets.append((end, len(bench.tx_in)))
            lane.feed(1)

        feeding = cocotb.start_soon(last_beat())
        commit = [(True, regs.PROF_NK, regs.nk_word(second), 0xF),
                  (True, regs.PROF_CTL, regs.ctl_word(second), 0xF),
                  (True, regs.COMMIT, regs.COMMIT_TX, 0xF)]
        reads = [(False, regs.STATUS, 0, 0xF)] * 3
        if read_at == commit_at + regs.ACCESS_CYCLES:
            records = await lane.program(commit + reads, 2, commit_edge)
        else:
            reading = cocotb.start_soon(lane.program(reads, 0, end + read_at))
            records = await lane.program(commit, 2, commit_edge) + await reading
        await feeding
        assert not records[2].slverr, f"commit of {second} refused"
        lane.tx_commits.append((commit_edge, second))

        # the next message after a gap, whole, so the encoder is empty again
        await ClockCycles(dut.clk, rng.randint(10, 40))
        lane.feed(second.k // w)
        cases.append(dict(first=first, second=second, end=end, commit_edge=commit_edge, reads=records[3:]))
    await bench.tx_source.wait()
    for case in cases:
        bench.log.info(f"message under tag {case['first'].tag} ends at edge {case['end']}, commit of tag "
                       f"{case['second'].tag} at {case['commit_edge']}, STATUS "
                       + ", ".join(f"0x{r.data:05x} at {r.edge}" for r in case["reads"]))
    board = await finish(bench, registers, coder)
    lane.check_targets()
    check_tx_words(board, lane)

    # a message is open through the edge of its last symbol, so the pending profile is adopted at
    # the next edge. A read at r shows that adoption from r - 2 and the transmit commit from r - 3.
    messages = board.tx.messages()
    for case in cases:
        first, second, end, commit_edge = case["first"], case["second"], case["end"], case["commit_edge"]
        ended = [m for m in messages if m["end_edge"] == end]
        assert ended and ended[0]["tag"] == first.tag, f"no message under tag {first.tag} ends at edge {end}"
        following = [m for m in messages if m["start_edge"] > end][0]
        assert following["profile"] == second, \
            f"message after the end at edge {end} has tag {following['tag']}, expected {second.tag}"
        for read in case["reads"]:
            if read.edge - 3 < commit_edge:
                expected = first.tag << 8
            elif read.edge - 2 <= end:
                expected = first.tag << 8 | 1 << 17
            else:
                expected = second.tag << 8
            assert read.data & 0x2FF00 == expected, \
                f"STATUS 0x{read.data:x} at edge {read.edge}, message end {end}, commit {commit_edge}: " \
                f"expected transmit bits 0x{expected:x}"


@cocotb.test()
async def tx_adopt_at_message_end(dut):
    # the reads start two edges after the commit
    await message_end_cases(dut, seed_for(1107), [(-4, -2), (-2, 0), (-1, 1), (-4, -2)])


@cocotb.test()
async def tx_status_after_message_end(dut):
    await message_end_cases(dut, seed_for(1108), [(-6, 0), (-6, 1), (-8, 0), (-5, 1)])
