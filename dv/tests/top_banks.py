import functools
from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles
from crs_model.header import RECEIVED, decode
from crs_model.header_bench import TARGET
from crs_model.header_codes import header_code
from crs_model.regs import HBANK_BASE
from crs_model.rx_header import (ABANDON, CTRL, HOLD_AFTER_BUSY, HOLD_AFTER_DECODE, HOLD_AFTER_OVERRUN,
                                 BankDescriptor, pack_header)

from tb import apb as regs
from tb.plan import LEAD, Plan
from tb.scoreboard import Scoreboard
from tb.traffic import seed_for, settle_and_read, setup
from top_header import noisy_words, payload_profile, program_bank

BASE = HBANK_BASE[0]
OFFSETS = range(-1, 4)

# edges seen by a write, from the end of the decode, around the last one that the hold covers
END_OFFSETS = (-4, 0, 2, 3, 4, 5, 8)

# writes from the first edge of an rst_n pulse inside a search
RESET_OFFSETS = (-1, 0, 1, 2)

# writes from the last beat of a header released with timeout (overrun one edge earlier)
RELEASED_OFFSETS = (5, 6, 7)

# row 23, word 11 lies past the 60 columns of the (15,9) code, so it is stored but never searched
SPARE_ROW = 23 * 0x40 + 11 * 4

# searches long enough that presetn and its handover are over well before they end
SEARCH_CYCLES = (150, 700)

# writes from the edge A of an abort, around A + 5, the last one that the hold covers
ABORT_OFFSETS = (4, 5, 6, 7)
ABORT_HOLD = 5

# idle cycles after the first beat of a header that abort it in the last of them
ABORT_GAP = 9


class Trials:
    """Writes to bank 0 at each edge around the point where the receive side stops naming it."""

    def __init__(self, bench, registers, coder, seed, code=(15, 9)):
        self.bench = bench
        self.registers = registers
        self.coder = coder
        self.build = bench.build
        self.seed = seed
        self.code = header_code(*code)
        self.named = payload_profile(self.build, 1, hbank=1, n=11 * self.build.w + 4, t=4)
        self.other = replace(self.named, hbank=0, tag=2)
        self.second_bank = replace(self.named, hbank=2, tag=3)
        bits = self.code.encode([bench.rng.getrandbits(1) for _ in range(self.code.info_bits)])
        self.clean = [7 if bit else 0 for bit in bits]
        self.outside = BankDescriptor.from_settings(self.code, TARGET).outside_search()
        self.row_value = 0x5A00
        self.results = []

    @functools.cached_property
    def words(self):
        _, levels = noisy_words(self.code, 64, 3.5, self.seed)
        words = []
        descriptor = BankDescriptor.from_settings(self.code, TARGET)
        for row in levels:
            result = decode(self.code, row, TARGET)
            busy = descriptor.decode_time(result)
            if result.flag != RECEIVED and SEARCH_CYCLES[0] <= busy <= min(SEARCH_CYCLES[1], ABANDON):
                words.append((row, busy))
        assert len(words) >= 10, f"only {len(words)} header words with a search of the wanted length"
        return words

    # helpers
    async def plan_started(self, plan):
        """The schedule queued, with its start edge known; the plan holds no commits of its own."""
        task = cocotb.start_soon(plan.run(self.registers))
        while plan.start is None:
            await ClockCycles(self.bench.dut.clk, 1)
        return task

    async def presetn(self, first):
        bench = self.bench
        await bench.edge_at(first - 1)
        record = await bench.reset_assert("presetn")
        assert record.first == first, f"presetn first seen at edge {record.first}, planned {first}"
        await ClockCycles(bench.dut.clk, 2)
        await bench.reset_release(record)

    async def timed(self, accesses):
        """Writes (edge, address, data) completing at their edges, which are at least two apart. Each is
        queued in the cycle after its edge - 3, so one two edges after the last is already waiting
        when the master frees."""
        bench = self.bench
        accesses = sorted(accesses)
        if bench.now() >= accesses[0][0] - 3 or self.registers.master.queue_tx:
            raise AssertionError(f"access at edge {accesses[0][0]} must be planned earlier")
        counts = []
        for edge, address, data in accesses:
            await bench.falling_after(edge - 3)
            counts += self.registers.queue([(True, address, data, 0xF)])
        records = [await bench.apb_done(count) for count in counts]
        for (edge, address, _), record in zip(accesses, records):
            assert record.edge == edge, f"write to 0x{address:04x} planned at edge {edge} done at {record.edge}"
        return records

    async def probe(self, scenario, offset, edge, row, refused, commit=None):
        """A CTRL write clearing valid, or with row a write to the spare row word, completing at
        `edge`, then read back with STATUS so that the effect is compared with the model too. The
        write must be refused or taken as `refused` says. The commit of the shadow to
        the receive side, when given, completes at its own edge."""
        if row:
            self.row_value += 1
            address, data = BASE + SPARE_ROW, self.row_value
        else:
            address, data = BASE + CTRL, 0
        accesses = [(edge, address, data)]
        if commit is not None:
            accesses.append((commit, regs.COMMIT, regs.COMMIT_RX))
        records = await self.timed(accesses)
        record = next(r for r in records if r.addr == address)
        if commit is not None:
            assert not next(r for r in records if r.addr == regs.COMMIT).slverr, "commit refused"
        await self.registers.read(address)
        await self.registers.read(regs.STATUS)
        self.results.append((scenario, offset, bool(record.slverr), refused))

    async def restore(self):
        """Bank 0 valid again, the named profile current on the receive side and the other one in the
        shadow, so that a trial commits with one write."""
        ctrl = await self.registers.read(BASE + CTRL)
        if not ctrl.data & 1:
            record = await self.registers.write(BASE + CTRL, 1)
            assert not record.slverr, "bank 0 refused valid again"
        await self.registers.commit(self.named, regs.COMMIT_RX)
        await self.registers.write(regs.PROF_CTL, regs.ctl_word(self.other))
        await ClockCycles(self.bench.dut.clk, 8)

    # scenarios
    async def codeword_end(self, offset, follow="idle", presetn=False):
        """A commit of a profile without the bank inside a codeword, adopted at its end e, with the
        next strobe in the same beat or none; with presetn the reset profile is the one adopted and
        the bank is left invalid, so a row write shows the mark."""
        plan = Plan(self.bench, self.coder, self.named)
        plan.codeword(errors=1, gaps={3: 4, 6: 4} if presetn else None)
        end = plan.index - (plan.stream.beat is None)
        if follow == "strobe":
            plan.codeword(errors=1)
        plan.filler()
        plan.idle(8)
        task = await self.plan_started(plan)
        if presetn:
            await self.presetn(plan.start + LEAD + 1)
        name = "end, presetn" if presetn else f"end, {follow}"
        commit = None if presetn else plan.start + LEAD + 2

        # an end adopts at e + 1 and a strobe in its beat at e, seen by writes two edges later
        refused = offset <= (1 if follow == "strobe" else 2)
        await self.probe(name, offset, plan.start + end + offset, row=presetn, refused=refused, commit=commit)
        await task
        await self.bench.rx_drain()
        await self.restore()

    async def status_at_end(self, offset):
        """A STATUS read instead of the write, around a codeword end with idle cycles after it."""
        plan = Plan(self.bench, self.coder, self.named)
        plan.codeword(errors=1)
        end = plan.index - (plan.stream.beat is None)
        plan.filler()
        plan.idle(8)
        task = await self.plan_started(plan)
        await self.timed([(plan.start + LEAD + 2, regs.COMMIT, regs.COMMIT_RX)])
        record = await self.registers.read_at(regs.STATUS, plan.start + end + offset)
        self.bench.log.info(f"STATUS read at e{offset:+d} of an end with idle cycles after it: 0x{record.data:05x}")
        await task
        await self.bench.rx_drain()
        await self.restore()

    async def header(self, offset, number, where, presetn=False):
        """A header at edge s on bank 0 with a commit of a profile without the bank at s, which the
        header does not adopt, probed around s or around the end of its decode. Around s an access
        completing at s - 1 to s + 1 leaves no room for the commit at s, which then follows the
        probe by two edges. Around the end the offset is that of the edge the write sees, from
        the end of the decode. With presetn instead of the commit, the bank is invalid at the
        end."""
        levels, busy = self.words[number % len(self.words)]
        symbols, flat = pack_header(levels, self.build.m)
        m = self.build.m
        plan = Plan(self.bench, self.coder, self.named)
        plan.filler()
        strobe = plan.index
        plan.codeword(word=symbols, levels=[flat[j * m:(j + 1) * m] for j in range(len(symbols))], kind=1)
        plan.filler()
        plan.idle(8)
        task = await self.plan_started(plan)
        start = plan.start + strobe
        commit = None if presetn else start
        if where == "start" and offset < 2:
            commit = start + offset + 2
        if presetn:
            await self.presetn(start + 4)

        # a write at r sees the hold of edge r - 2
        end = start + busy - 1
        if where == "start":
            edge, refused = start + offset, True
        else:
            edge = end + offset + 2
            refused = offset <= HOLD_AFTER_DECODE
        name = f"header {where}" + (", presetn" if presetn else "")
        await self.probe(name, offset, edge, row=presetn, refused=refused, commit=commit)
        await task
        await self.bench.edge_at(end + 20)
        await self.restore()

    async def search_reset(self, offset, number):
        """rst_n first seen at edge R inside a header search on bank 0, with the commit at the
        header's strobe and a CTRL write completing at R + offset. The reset ends the hold, so
        the write is refused through R and taken after it."""
        levels, busy = self.words[number % len(self.words)]
        symbols, flat = pack_header(levels, self.build.m)
        m = self.build.m
        plan = Plan(self.bench, self.coder, self.named)
        plan.filler()
        strobe = plan.index
        plan.codeword(word=symbols, levels=[flat[j * m:(j + 1) * m] for j in range(len(symbols))], kind=1)
        plan.filler()
        plan.idle(8)
        task = await self.plan_started(plan)
        start = plan.start + strobe
        first = start + SEARCH_CYCLES[0] // 2
        writes = cocotb.start_soon(self.timed([(start, regs.COMMIT, regs.COMMIT_RX),
                                               (first + offset, BASE + CTRL, 0)]))
        await self.bench.edge_at(first - 1)
        reset = await self.bench.reset_assert("rst_n")
        assert reset.first == first, f"rst_n first seen at edge {reset.first}, planned {first}"
        await ClockCycles(self.bench.dut.clk, 2)
        await self.bench.reset_release(reset)
        records = await writes
        assert not records[0].slverr, "commit refused"

        # STATUS has no defined value during rst_n, so the read-back waits for the release
        await ClockCycles(self.bench.dut.clk, 8)
        await self.registers.read(BASE + CTRL)
        await self.registers.read(regs.STATUS)
        self.results.append(("search, rst_n", offset, bool(records[1].slverr), offset <= 0))
        await task
        await self.bench.edge_at(start + busy + 20)
        await self.restore()


    async def released_header(self, offset, number, outcome):
        """A header on bank 0 at edge s2 that gets no decode, with a commit of a profile without
        the bank at s2 and a CTRL write completing at s2 + offset. With outcome busy it ends 20
        cycles after a header that is being searched on bank 1, and with overrun 10 cycles after
        a header on bank 0 whose word is a codeword."""
        plan = Plan(self.bench, self.coder, self.named)
        plan.filler()
        plan.idle(24)
        busy = outcome == "busy"
        levels, search = self.words[number % len(self.words)]
        first = self._place_header(plan, levels if busy else self.clean)
        plan.idle(first + (20 if busy else 10) - plan.index)
        second = self._place_header(plan, self.words[(number + 1) % len(self.words)][0])
        plan.idle(8)
        task = await self.plan_started(plan)
        start, strobe = plan.start + first, plan.start + second

        # the first header adopts the profile of bank 1 and the second the one of bank 0
        accesses = [(strobe, regs.COMMIT, regs.COMMIT_RX), (strobe + offset, BASE + CTRL, 0)]
        if busy:
            accesses += [(start - 8, regs.PROF_CTL, regs.ctl_word(self.second_bank)),
                         (start - 6, regs.COMMIT, regs.COMMIT_RX),
                         (start + 2, regs.PROF_CTL, regs.ctl_word(self.named)),
                         (start + 4, regs.COMMIT, regs.COMMIT_RX),
                         (strobe - 4, regs.PROF_CTL, regs.ctl_word(self.other))]
        records = await self.timed(accesses)
        assert not any(r.slverr for r in records if r.addr == regs.COMMIT), "commit refused"
        record = next(r for r in records if r.addr == BASE + CTRL)
        await self.registers.read(BASE + CTRL)
        await self.registers.read(regs.STATUS)
        refused = offset <= (HOLD_AFTER_BUSY if busy else HOLD_AFTER_OVERRUN) + 2
        self.results.append((f"header {outcome}", offset, bool(record.slverr), refused))
        await task
        await self.bench.edge_at(start + (search if busy else 0) + 20)
        await self.restore()

    async def aborted_header(self, offset, how):
        """A header on bank 0 that spans two beats, its strobe at edge s with a commit of a profile
        without the bank at s, aborted at edge A by a payload strobe at symbol 0 of its second
        beat or by the last of nine idle cycles after its first beat. The abort adopts the
        commit, so only the header's hold refuses the CTRL write that completes at A + offset."""
        w, m = self.build.w, self.build.m
        bits = self.code.encode([self.bench.rng.getrandbits(1) for _ in range(self.code.info_bits)])
        symbols, flat = pack_header([7 if bit else 0 for bit in bits], m)
        assert len(symbols) > w, f"a header of {len(symbols)} symbols fits one beat"
        per_symbol = [flat[j * m:(j + 1) * m] for j in range(len(symbols))]
        plan = Plan(self.bench, self.coder, self.named)
        plan.filler()
        strobe = plan.index
        if how == "strobe":
            plan.strobe(kind=1)
            plan.stream.put(symbols[:w], per_symbol[:w])
            plan.codeword(errors=1)
            abort = strobe + 1
        else:
            plan.codeword(word=symbols, levels=per_symbol, kind=1, gaps={1: ABORT_GAP})
            abort = strobe + ABORT_GAP
        plan.filler()
        plan.idle(8)
        task = await self.plan_started(plan)
        start = plan.start + strobe
        await self.probe(f"header aborted by {how}", offset, plan.start + abort + offset, row=False,
                         refused=offset <= ABORT_HOLD, commit=start)
        await task
        await self.bench.rx_drain()
        await self.restore()

    def _place_header(self, plan, levels):
        symbols, flat = pack_header(levels, self.build.m)
        m = self.build.m
        plan.filler()
        index = plan.index
        plan.codeword(word=symbols, levels=[flat[j * m:(j + 1) * m] for j in range(len(symbols))], kind=1)
        plan.filler()
        return index


async def start(dut, seed):
    bench, registers, coder = await setup(dut, seed, 40000)
    trials = Trials(bench, registers, coder, seed)
    record = await program_bank(registers, 0, trials.code, TARGET)
    assert not record.slverr, "bank 0 refused"
    await trials.restore()
    return bench, registers, coder, trials


async def finish(bench, registers, coder, trials):
    """Every write and read-back against the model, then the outcome at each offset against the
    rule of its trial."""
    await settle_and_read(bench, registers)
    board = Scoreboard(bench, check_tx=False, galois_code=coder.galois)
    table = {}
    for name, offset, slverr, _ in trials.results:
        table.setdefault(name, []).append(f"{offset:+d}:{'refused' if slverr else 'taken'}")
    for name, outcomes in table.items():
        bench.log.info(f"bank writes by offset, {name}: {' '.join(outcomes)}")
    board.check()
    for name, offset, slverr, refused in trials.results:
        assert slverr == refused, \
            f"{name}, write at offset {offset:+d}: pslverr {int(slverr)}, expected {int(refused)}"


@cocotb.test()
async def bank_in_use_strobe(dut):
    """Bank writes around a codeword end whose next strobe, in the same beat, adopts a profile
    without the bank, and around the start of a header search on the bank."""
    bench, registers, coder, trials = await start(dut, seed_for(1501))
    for number, offset in enumerate(OFFSETS):
        await trials.codeword_end(offset, "strobe")
        await trials.header(offset, number, "start")
    await finish(bench, registers, coder, trials)


@cocotb.test()
async def bank_in_use_idle_end(dut):
    """Bank writes around a codeword end that adopts a profile without the bank with no strobe
    after it, the profile committed or, after presetn, the reset profile, and STATUS reads around
    the same end."""
    bench, registers, coder, trials = await start(dut, seed_for(1502))
    for offset in OFFSETS:
        await trials.codeword_end(offset, "idle")
        await trials.codeword_end(offset, presetn=True)
        await trials.status_at_end(offset)
    await finish(bench, registers, coder, trials)


@cocotb.test()
async def bank_in_use_search_end(dut):
    """Bank writes around the last edge of a header's hold, the profile without the bank committed
    at the header's strobe or, after presetn, the reset profile, and around an rst_n pulse that
    cuts the search."""
    bench, registers, coder, trials = await start(dut, seed_for(1503))
    for number, offset in enumerate(END_OFFSETS):
        await trials.header(offset, 2 * number, "end")
        await trials.header(offset, 2 * number + 1, "end", presetn=True)
    for number, offset in enumerate(RESET_OFFSETS):
        await trials.search_reset(offset, number)
    assert not (await program_bank(registers, 1, trials.code, TARGET)).slverr, "bank 1 refused"
    for number, offset in enumerate(RELEASED_OFFSETS):
        await trials.released_header(offset, number, "busy")
        await trials.released_header(offset - 1, number, "overrun")
    await finish(bench, registers, coder, trials)


@cocotb.test()
async def bank_in_use_abort(dut):
    """CTRL writes around the end of the hold of a header aborted by a strobe or by idle cycles,
    with the receive side moved off the bank by the abort."""
    bench, registers, coder = await setup(dut, seed_for(1504), 40000)
    trials = Trials(bench, registers, coder, seed_for(1504), code=(31, 27))
    record = await program_bank(registers, 0, trials.code, TARGET)
    assert not record.slverr, "bank 0 refused"
    await trials.restore()
    for offset in ABORT_OFFSETS:
        await trials.aborted_header(offset, "strobe")
        await trials.aborted_header(offset, "idle")
    await finish(bench, registers, coder, trials)
