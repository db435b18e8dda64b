class RxStream:
    """Beats are dicts of hard symbols, per-bit levels, the start strobe and burst marks; None is
    an idle cycle. Symbols are numbered from 0 over every beat of the stream."""

    def __init__(self, w, m, rng):
        self.w = w
        self.m = m
        self.rng = rng
        self.entries = []
        self.beat = None
        self.pos = 0
        self.closed = []
        self.pending = {}

    def _open(self):
        if self.beat is None:
            self.beat = dict(hard=[0] * self.w, levels=[None] * self.w, sop=0, sop_idx=0, kind=0)
            self.beat.update(self.pending.pop(len(self.closed), {}))
            self.pos = 0
        return self.beat

    def _close(self):
        levels = self.beat["levels"]
        if all(lv is None for lv in levels):
            self.beat["levels"] = None
        else:
            self.beat["levels"] = [lv if lv is not None else _confident(s, self.m)
                                   for s, lv in zip(self.beat["hard"], levels)]
        self.closed.append(len(self.entries))
        self.entries.append(self.beat)
        self.beat = None
        self.pos = 0

    @property
    def position(self):
        """Symbol index in the beat being filled."""
        return self.pos if self.beat is not None else 0

    @property
    def symbol(self):
        """Stream number of the next symbol."""
        return len(self.closed) * self.w + self.position

    # burst marks
    def _marks_of(self, number):
        if number < len(self.closed):
            return self.entries[self.closed[number]]
        if number == len(self.closed) and self.beat is not None:
            return self.beat
        return self.pending.get(number, {})

    def free(self, symbol, mark):
        """Beat of stream symbol `symbol` holds no `mark` ("burst_start" or "burst_end") yet."""
        return not self._marks_of(symbol // self.w).get(mark)

    def beat_marks(self, number, **fields):
        """Raw mark fields of beat `number`, which need not be open yet. A beat holds one start
        and one end mark, so a second one is refused."""
        held = self._marks_of(number)
        for mark in ("burst_start", "burst_end"):
            if fields.get(mark) and held.get(mark):
                raise ValueError(f"beat {number} already holds a {mark} mark")
        if number < len(self.closed):
            self.entries[self.closed[number]].update(fields)
        elif number == len(self.closed) and self.beat is not None:
            self.beat.update(fields)
        else:
            self.pending.setdefault(number, {}).update(fields)

    def start_mark(self, symbol):
        self.beat_marks(symbol // self.w, burst_start=1, burst_start_idx=symbol % self.w)

    def end_mark(self, symbol):
        self.beat_marks(symbol // self.w, burst_end=1, burst_end_idx=symbol % self.w)

    def burst(self, first, last):
        """A burst over stream symbols first to last, both included."""
        self.start_mark(first)
        self.end_mark(last)

    def strobe(self, kind=0, sop_idx=None):
        """Mark a start strobe at the current symbol, or a raw index for rejected strobes."""
        beat = self._open()
        beat["sop"] = 1
        beat["sop_idx"] = self.pos if sop_idx is None else sop_idx
        beat["kind"] = kind

    def put(self, symbols, levels=None, gaps=None):
        """Append symbols; gaps maps a count of closed beats to idle cycles inserted there."""
        closed = 0
        for index, symbol in enumerate(symbols):
            beat = self._open()
            beat["hard"][self.pos] = int(symbol)
            beat["levels"][self.pos] = None if levels is None else levels[index]
            self.pos += 1
            if self.pos == self.w:
                self._close()
                closed += 1
                if gaps and index + 1 < len(symbols) and gaps.get(closed):
                    self.entries.extend([None] * gaps[closed])

    def fill(self, count=None):
        """Filler symbols outside every codeword, to the end of the beat by default."""
        if count is None:
            if self.beat is None:
                return
            count = self.w - self.pos
        self.put([self.rng.randrange(1 << self.m) for _ in range(count)])

    def codeword(self, symbols, levels=None, kind=0, gaps=None):
        self.strobe(kind)
        self.put(symbols, levels, gaps)

    def idle(self, count):
        if self.beat is not None:
            raise ValueError("idle cycles must fall between beats")
        self.entries.extend([None] * count)

    def cycles(self):
        if self.beat is not None:
            self.fill()
        return list(self.entries)

    def beats_so_far(self):
        """Entries so far plus the open beat, for planning strobe edges."""
        return len(self.entries)


def _confident(symbol, m):
    return [7 if (symbol >> i) & 1 else 0 for i in range(m)]
