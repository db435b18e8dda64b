from .channel import levels_for
from .erasure import BurstTracker
from .profile import interleave, interleave_levels


class PcsStream:
    """Receive input schedule: codewords placed on a symbol stream, W symbols a beat, with idle cycles.

    Positions are counted over beats only. Symbols that no call placed are random filler, and
    their owner is None.
    """

    def __init__(self, build, rng):
        self.build = build
        self.rng = rng
        self._beats = []
        self._idles = {}
        self._pos = 0
        self.items = []

    @property
    def position(self):
        return self._pos

    def _beat(self, index):
        w, m = self.build.w, self.build.m
        while len(self._beats) <= index:
            self._beats.append(dict(hard=[None] * w, levels=[None] * (w * m), sop=0, sop_idx=0,
                                    kind=0, owner=[None] * w))
        return self._beats[index]

    def add(self, symbols, levels=None, kind=0, start_idx=None, idle_after_beats=None, sop_idx=None,
            skip_beats=0, strobe=True, confidence=3):
        """Place a codeword (or any run of symbols) and its strobe.

        start_idx None puts the first symbol right after the previous one placed. Otherwise the
        first symbol goes to that index of the current beat when it is still free, else of the
        next beat. skip_beats adds whole filler beats first. A beat that already has a strobe is
        skipped. sop_idx overrides the strobe's index (for example W or more to have it
        rejected). idle_after_beats maps a beat offset from the strobe's beat to the number of
        idle cycles inserted after that beat. Returns the item's placement.
        """
        w, m = self.build.w, self.build.m
        symbols = [int(s) for s in symbols]
        if levels is None:
            levels = levels_for(symbols, m, confidence, self.rng) if symbols else []
        levels = [int(v) for v in levels]
        if len(levels) != len(symbols) * m:
            raise ValueError("levels must hold m values a symbol")

        # start position
        pos = self._pos
        if start_idx is not None:
            if not 0 <= start_idx < w:
                raise ValueError("start_idx must lie inside a beat")
            beat, idx = divmod(pos, w)
            if idx > start_idx:
                beat += 1
            pos = beat * w + start_idx
        pos += skip_beats * w
        if strobe:
            while self._beat(pos // w)["sop"]:
                pos = (pos // w + 1) * w + (start_idx or 0)

        # symbols
        number = len(self.items)
        for offset, symbol in enumerate(symbols):
            beat, idx = divmod(pos + offset, w)
            record = self._beat(beat)
            record["hard"][idx] = symbol
            record["levels"][idx * m:(idx + 1) * m] = levels[offset * m:(offset + 1) * m]
            record["owner"][idx] = number

        # strobe
        first_beat = pos // w
        head = self._beat(first_beat)
        if strobe:
            head["sop"] = 1
            head["sop_idx"] = pos % w if sop_idx is None else sop_idx
            head["kind"] = kind
        for offset, count in (idle_after_beats or {}).items():
            self._idles[first_beat + offset] = self._idles.get(first_beat + offset, 0) + count

        end = pos + max(len(symbols), 1) - 1
        item = dict(number=number, first_beat=first_beat, start_idx=pos % w,
                    sop_idx=head["sop_idx"] if strobe else None, kind=kind,
                    last_beat=end // w, last_idx=end % w, length=len(symbols))
        self.items.append(item)
        self._pos = pos + len(symbols)
        return item

    def add_block(self, words, levels=None, confidence=3, **placement):
        """Place the I codewords of a block in line order under one strobe. `levels` holds each
        codeword's own per-bit levels."""
        m = self.build.m
        if levels is None:
            levels = [levels_for(word, m, confidence, self.rng) for word in words]
        return self.add(interleave(words), interleave_levels(levels, m), **placement)

    def strobe(self, sop_idx, kind=0, beat=None):
        """A strobe that carries no symbols of its own, on the beat of the next free symbol by default."""
        index = self._pos // self.build.w if beat is None else beat
        while self._beat(index)["sop"]:
            index += 1
        record = self._beat(index)
        record["sop"] = 1
        record["sop_idx"] = sop_idx
        record["kind"] = kind
        return index

    def fill(self, count):
        """Leave count filler symbols before the next item."""
        self._pos += count

    def idle(self, count, after_beat=None):
        """Idle cycles after a beat, by default the beat of the last symbol placed."""
        if after_beat is None:
            after_beat = max(self._pos - 1, 0) // self.build.w
        self._beat(after_beat)
        self._idles[after_beat] = self._idles.get(after_beat, 0) + count

    def cycles(self):
        """One entry a cycle: None for an idle cycle, else dict(hard, levels, sop, sop_idx, kind, owner)."""
        order, m = self.build.order, self.build.m
        rng = self.rng
        schedule = []
        for index, record in enumerate(self._beats):
            hard = list(record["hard"])
            levels = list(record["levels"])
            for idx, symbol in enumerate(hard):
                if symbol is None:
                    hard[idx] = int(rng.integers(0, order))
                    levels[idx * m:(idx + 1) * m] = levels_for([hard[idx]], m, None, rng)
            schedule.append(dict(hard=hard, levels=levels, sop=record["sop"],
                                 sop_idx=record["sop_idx"], kind=record["kind"],
                                 owner=list(record["owner"])))
            schedule.extend([None] * self._idles.get(index, 0))
        return schedule


def feed(model, schedule, first_edge=0, finish_idles=0):
    """Drive a schedule into an RxModel, one edge a cycle. Returns the edge after the last cycle."""
    edge = first_edge
    for item in schedule:
        if item is not None:
            model.beat(edge, item["hard"], item["levels"], sop=item["sop"], sop_idx=item["sop_idx"],
                       kind=item["kind"])
        edge += 1
    if finish_idles:
        model.finish(edge + finish_idles - 1)
        edge += finish_idles
    return edge


class MarkedPcsStream(PcsStream):
    """A schedule that also carries the burst marks of s_axis_rx_tuser.

    Each beat of cycles() gains its mark fields, the mark bits of its symbols by the order
    rules, and whether one of its marks is a marker error. The burst state starts closed, as
    after rst_n.
    """

    def __init__(self, build, rng):
        super().__init__(build, rng)
        self._marks = {}

    def _set_mark(self, which, beat, index):
        self._beat(beat)
        record = self._marks.setdefault(beat, {})
        if which in record:
            raise ValueError(f"beat {beat} already has a burst {which} mark")
        record[which] = index

    def start_mark(self, position=None, beat=None, index=None):
        """A start mark at a stream position, or at any index of a beat (W or more to have it
        ignored)."""
        if position is not None:
            beat, index = divmod(position, self.build.w)
        self._set_mark("start", beat, index)

    def end_mark(self, position=None, beat=None, index=None):
        if position is not None:
            beat, index = divmod(position, self.build.w)
        self._set_mark("end", beat, index)

    def mark(self, first, last):
        """A burst over stream positions first to last."""
        if last < first:
            raise ValueError("a burst ends at or after its start")
        self.start_mark(first)
        self.end_mark(last)

    def item_position(self, item):
        return item["first_beat"] * self.build.w + item["start_idx"]

    def mark_line(self, item, first, last):
        """A burst over line symbols first to last of a placed item."""
        origin = self.item_position(item)
        self.mark(origin + first, origin + last)

    def cycles(self):
        tracker = BurstTracker(self.build.w)
        schedule = super().cycles()
        beat = 0
        for entry in schedule:
            if entry is None:
                continue
            record = self._marks.get(beat, {})
            fields = dict(burst_start=int("start" in record),
                          burst_start_idx=record.get("start", 0),
                          burst_end=int("end" in record), burst_end_idx=record.get("end", 0))
            entry.update(fields)
            entry["marked"], entry["mark_err"] = tracker.beat(**fields)
            beat += 1
        return schedule


def item_marks(schedule, number):
    """Mark bits of the symbols of one placed item, in line order."""
    bits = []
    for entry in schedule:
        if entry is not None:
            bits.extend(bit for bit, owner in zip(entry["marked"], entry["owner"]) if owner == number)
    return bits


def burst_line(line, start, length, rng, order, wrong=None, errors=()):
    """Line symbols with a marked burst and unmarked errors beside it.

    `wrong` of the burst's symbols (all by default) take random errors and the others stay
    correct. `errors` lists the line symbols of unmarked errors. Returns the line and its mark
    bits.
    """
    if start < 0 or start + length > len(line):
        raise ValueError("the burst must lie inside the line symbols")
    corrupted = [int(s) for s in line]
    marks = [0] * len(line)
    inside = list(range(start, start + length))
    wrong = length if wrong is None else wrong
    for position in inside:
        marks[position] = 1
    for position in rng.choice(inside, wrong, replace=False).tolist() if wrong else []:
        corrupted[position] ^= int(rng.integers(1, order))
    for position in errors:
        if marks[position]:
            raise ValueError(f"line symbol {position} is inside the burst")
        corrupted[position] ^= int(rng.integers(1, order))
    return corrupted, marks
