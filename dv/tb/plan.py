from cocotb.triggers import FallingEdge
from crs_model.build import LATENCY

from .apb import COMMIT_RX, COMMIT_TX
from .fields import rx_out_user, unpack_symbols
from .stream import RxStream

LEAD = 10
COMMIT_SPACING = 9


class Plan:
    """Cycle indices count from the first scheduled entry; with tready high, index i is accepted
    at edge start + i. A strobe at index s adopts the latest commit at an index below s."""

    def __init__(self, bench, coder, profile, lead=LEAD):
        self.bench = bench
        self.coder = coder
        self.stream = RxStream(bench.w, bench.m, bench.rng)
        self.profile = profile
        self.commits = []
        self.assumed = []
        self.codewords = []
        self.start = None
        self.stream.idle(lead)

    @property
    def index(self):
        """Cycle index of the beat being filled, or of the next entry."""
        return len(self.stream.entries)

    def commit(self, profile, index=None, directions=COMMIT_RX | COMMIT_TX):
        index = self.index if index is None else index
        if self.commits and index - self.commits[-1][0] < COMMIT_SPACING:
            raise ValueError("commits in one plan must be at least 9 cycles apart")
        if index < LEAD - 2:
            raise ValueError("a commit needs a few cycles of lead")
        self.commits.append((index, profile, directions))

    def assume(self, profile, index):
        """A profile taken without a commit of this plan, as after presetn."""
        self.assumed.append((index, profile, COMMIT_RX))

    def adopted(self, index):
        chosen = None
        for commit_index, profile, directions in sorted(self.commits + self.assumed, key=lambda c: c[0]):
            if commit_index < index and directions & COMMIT_RX:
                chosen = profile
        return chosen

    def codeword(self, errors=0, word=None, levels=None, kind=0, gaps=None, positions=None, clean=None):
        index = self.index
        profile = self.adopted(index) or self.profile
        sent = word
        if sent is None:
            sent = self.coder.codeword(profile)
        clean = list(sent if clean is None else clean)
        if errors or positions:
            sent, levels = self.coder.corrupt(sent, errors, positions)
        record = dict(index=index, profile=profile, sop_idx=self.stream.position, word=clean,
                      sent=sent, errors=errors, kind=kind)
        self.codewords.append(record)
        self.stream.codeword(sent, levels, kind, gaps)
        return record

    def filler(self, count=None):
        self.stream.fill(count)

    def idle(self, count):
        self.stream.idle(count)

    def strobe(self, kind=0, sop_idx=None):
        self.stream.strobe(kind, sop_idx)

    async def run(self, registers):
        """Queue the schedule and carry out the commits at their edges; returns the start edge."""
        bench = self.bench
        cycles = self.stream.cycles()
        await bench.rx_drain()
        await FallingEdge(bench.dut.clk)
        self.start = bench.now() + 2
        bench.rx_send(cycles)
        for index, profile, directions in self.commits:
            await registers.commit_at(profile, self.start + index, directions)
        return self.start

    def check_edges(self):
        """Every scheduled beat was accepted at its planned edge."""
        planned = [self.start + i for i, entry in enumerate(self.stream.entries) if entry is not None]
        accepted = [edge for edge, _ in self.bench.rx_in if edge >= self.start][:len(planned)]
        if accepted != planned:
            first = next(i for i, (a, b) in enumerate(zip(accepted, planned)) if a != b) \
                if len(accepted) == len(planned) else min(len(accepted), len(planned))
            raise AssertionError(f"receive beats left the plan at beat {first}")

    def slots(self, record):
        """(output edge, symbol index) of every symbol of a planned codeword."""
        slots = []
        index = record["index"]
        slot = record["sop_idx"]
        entries = self.stream.entries
        while len(slots) < len(record["sent"]) and index < len(entries):
            if entries[index] is None:
                index += 1
                continue
            slots.append((self.start + index + LATENCY, slot))
            slot += 1
            if slot == self.bench.w:
                slot = 0
                index += 1
        return slots

    def released(self, record):
        """Symbols of a planned codeword as seen on m_axis_rx, and the tuser of its last beat."""
        seen = self.bench.rx_out
        word = []
        for edge, slot in self.slots(record):
            if edge not in seen:
                return None, None
            word.append(unpack_symbols(seen[edge][0], self.bench.m, self.bench.w)[slot])
        last = self.slots(record)[-1][0]
        return word, rx_out_user(seen[last][1])
