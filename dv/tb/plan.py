from cocotb.triggers import FallingEdge
from crs_model.build import LATENCY
from crs_model.profile import deinterleave, interleave

from .apb import COMMIT_RX, COMMIT_TX
from .fields import rx_out_user, slot_status, unpack_symbols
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
                      sent=sent, errors=errors, kind=kind, symbol=self.stream.symbol)
        self.codewords.append(record)
        self.stream.codeword(sent, levels, kind, gaps)
        return record

    def block(self, errors=0, words=None, sent=None, levels=None, gaps=None, burst=None):
        """A block of I codewords under the adopted profile, in line order. `errors` is a count
        for each codeword or one count for all, `sent` and `levels` give each codeword's received
        symbols and per-symbol levels, and `burst` = (first line symbol, length) adds a run of
        line symbol errors with low confidence, the last of them a weak single-bit error when a
        third item of `burst` is true."""
        index = self.index
        profile = self.adopted(index) or self.profile
        depth = profile.depth
        clean = [self.coder.codeword(profile) for _ in range(depth)] if words is None else words
        counts = list(errors) if isinstance(errors, (list, tuple)) else [errors] * depth
        if sent is None:
            sent, levels = [], []
            for word, count in zip(clean, counts):
                received, level = self.coder.corrupt(word, count)
                sent.append(received)
                levels.append(level)
        else:
            counts = [sum(1 for a, b in zip(word, received) if a != b)
                      for word, received in zip(clean, sent)]
            if levels is None:
                levels = [[self.coder.levels(s, 3) for s in word] for word in sent]
        line = interleave(sent)
        line_levels = interleave(levels) if depth > 1 else list(levels[0])
        if burst is not None:
            start, length = burst[:2]
            weak = len(burst) > 2 and burst[2]
            rng = self.coder.rng
            for q in range(start, start + length):
                line[q] ^= rng.randrange(1, 1 << self.bench.m)
                line_levels[q] = self.coder.levels(line[q], rng.choice((1, 2) if weak else (0, 1)))

            # a weak burst ends in one flipped bit, alone at confidence 0
            if weak:
                q = start + length - 1
                bit = rng.randrange(self.bench.m)
                line[q] = interleave(clean)[q] ^ 1 << bit
                line_levels[q] = self.coder.levels(line[q], 3)
                line_levels[q][bit] = 3 if (line[q] >> bit) & 1 == 0 else 4
            sent = deinterleave(line, depth)
            counts = [sum(1 for a, b in zip(word, received) if a != b)
                      for word, received in zip(clean, sent)]
        record = dict(index=index, profile=profile, sop_idx=self.stream.position,
                      symbol=self.stream.symbol, word=clean[0], words=[list(word) for word in clean], sent=line,
                      codewords=sent, errors=counts, kind=0, depth=depth)
        self.codewords.append(record)
        self.stream.codeword(line, line_levels, 0, gaps)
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

    def released_block(self, record):
        """Each codeword of a planned block as seen on m_axis_rx, with its status, and the tuser
        of the block's last beat; Nones when the block has not left."""
        line, user = self.released(record)
        if line is None:
            return None, None, None
        depth = record.get("depth", 1)
        return deinterleave(line, depth), [slot_status(user, c) for c in range(depth)], user
