import bisect
from dataclasses import dataclass

from .build import CW_GAP_MAX, LATENCY
from .chase import chase_decode
from .erasure import BurstTracker, decode_codeword, erasure_plan, header_levels
from .profile import deinterleave, interleave, line_levels
from .rs import RsCode
from .rx_header import HeaderSide
from .tuser import ERS_STATUS, SLOT_STATUS, rx_tuser_zero, slot_field

KIND_PAYLOAD = 0
KIND_HEADER = 1


@dataclass
class RxOut:
    edge: int
    nodata: int
    data: list
    tuser: dict
    marks: list = None


class _Codeword:
    def __init__(self, profile, kind, sop_idx, edge):
        self.profile = profile
        self.kind = kind
        self.sop_idx = sop_idx
        self.start_edge = edge
        self.end_edge = None
        self.eop_idx = None
        self.received = []
        self.levels = []
        self.marks = []
        self.segments = []
        self.gaps = 0
        self.state = "open"
        self.abort = None
        self.status = dict(corr_cnt=0, uncorr=0, rescued=0, timeout=0, lowconf=0, overrun=0,
                           ers_used=0, ers_drop=0)
        self.released = None
        self.positions = []
        self.soft_due = False
        self.depth = profile.depth if kind == KIND_PAYLOAD else 1
        self.length = profile.n * self.depth
        self.chase = None
        self.members = None

    def report(self, slot=0):
        """One codeword of the block, in its own symbol order. Codeword 0 of a single codeword is
        the codeword itself."""
        common = dict(tag=self.profile.tag, kind=self.kind, profile=self.profile,
                      start_edge=self.start_edge, end_edge=self.end_edge, sop_idx=self.sop_idx,
                      eop_idx=self.eop_idx, state=self.state, abort=self.abort, gaps=self.gaps,
                      release_edge=None if self.end_edge is None else self.end_edge + LATENCY,
                      slot=slot, depth=self.depth)
        if self.depth == 1:
            return dict(common, received=list(self.received), levels=list(self.levels),
                        marks=list(self.marks),
                        plan=self.members[0]["plan"] if self.members else None,
                        released=list(self.released if self.released is not None else self.received),
                        positions=list(self.positions), soft_due=self.soft_due, chase=self.chase,
                        **self.status)
        if self.members is not None:
            member = self.members[slot]
            return dict(common, received=list(member["received"]), levels=list(member["levels"]),
                        marks=list(member["marks"]), plan=member["plan"],
                        released=list(member["released"]), positions=list(member["positions"]),
                        soft_due=member["soft_due"], chase=member["chase"], **member["status"])

        # open, aborted or discarded: the codeword's share of the symbols so far
        m = len(self.levels) // max(len(self.received), 1)
        received = self.received[slot::self.depth]
        levels = [] if not received else line_levels(self.levels, self.depth, m)[slot]
        return dict(common, received=list(received), levels=levels, released=list(received),
                    marks=list(self.marks[slot::self.depth]),
                    positions=[], soft_due=False, chase=None,
                    **dict(self.status, overrun=0))

    def reports(self):
        return [self.report(slot) for slot in range(self.depth)]


class RxModel:
    """Receive framing, profile adoption, hard and Chase decoding, one call per accepted beat.

    With soft_timeouts_allowed, check_release also accepts a timeout release of a codeword that
    was given to the Chase engine, for traffic outside the engine's guaranteed window.
    """

    def __init__(self, build, current_profile, last_committed=None, soft_timeouts_allowed=False):
        self.build = build
        self.soft_timeouts_allowed = soft_timeouts_allowed
        self._current = current_profile
        self._pending = None
        self.last_committed = last_committed if last_committed is not None else current_profile
        self._commits = []
        self._time = None
        self._open = None
        self._beats = []
        self._codewords = []
        self._rejected = []
        self._codes = {}
        self._held = False
        self._ended = None
        self._trail = [(None, current_profile, None)]
        self.headers = HeaderSide(build)
        self.bursts = BurstTracker(build.w)

    # profile state
    @property
    def current_profile(self):
        return self._current

    @property
    def pending(self):
        """Latest commit not yet adopted, counting commits whose edge has not been reached."""
        if self._commits:
            return self._commits[-1][1]
        return self._pending

    def status(self, edge):
        """Current and pending profile after the commits and adoptions of `edge` and earlier."""
        self.finish(edge)
        for at, current, pending in reversed(self._trail):
            if at is None or at <= edge:
                return current, pending

    @property
    def open_codeword(self):
        return self._open.report() if self._open else None

    def commit(self, edge, profile):
        if self._time is not None and edge < self._time:
            raise ValueError(f"commit at edge {edge} is behind the model at edge {self._time}")
        edges = [c for c, _ in self._commits]
        self._commits.insert(bisect.bisect_right(edges, edge), (edge, profile))

    def set_bank(self, index, descriptor, rows, valid, edge=None):
        """H bank state for header strobes after `edge`, by default after the last beat seen."""
        self.headers.set_bank(index, descriptor, rows, valid, self._time if edge is None else edge)

    # input
    def beat(self, edge, hard, levels, sop=False, sop_idx=0, kind=0, marks=None):
        """One accepted beat. `marks` holds the burst mark fields of s_axis_rx_tuser."""
        # a beat is only accepted once rst_n is released
        if self._held:
            self.release(edge)
        self._beat(edge, hard, levels, sop, sop_idx, kind, marks or {})
        self._mark(edge)

    def _beat(self, edge, hard, levels, sop, sop_idx, kind, marks):
        w, m = self.build.w, self.build.m
        if self._time is not None and edge <= self._time:
            raise ValueError(f"beat at edge {edge} is not after edge {self._time}")
        if len(hard) != w or len(levels) != w * m:
            raise ValueError("a beat holds W symbols and W*m levels")
        if not 0 <= sop_idx < 64:
            raise ValueError("sop_idx is a 6-bit field")
        self._advance(edge)
        self._time = edge

        out = RxOut(edge + LATENCY, 0, [int(s) for s in hard], rx_tuser_zero())
        self._beats.append(out)
        levels = [int(v) for v in levels]

        # the burst state follows every accepted beat, inside codewords or not
        bits, error = self.bursts.beat(**marks)
        out.tuser["mark_err"] = int(error)
        out.marks = bits

        if not sop:
            if self._open:
                self._consume(out, levels, 0, w, edge)
            return

        # symbols ahead of the strobe still belong to the open codeword
        split = min(sop_idx, w)
        if self._open:
            self._consume(out, levels, 0, split, edge)
        if self._open:
            self._abort(out.tuser, "strobe", edge)

        # assumption: a rejected strobe adopts the pending profile as a start would
        self._adopt()
        self._ended = None
        profile = self._current
        tuser = out.tuser
        tuser["sop_idx"] = sop_idx
        tuser["sop_kind"] = kind
        tuser["sop_tag"] = profile.tag

        if sop_idx >= w or (kind == KIND_HEADER and not self.headers.accepts(profile, sop_idx, edge)):
            tuser["rej"] = 1
            self._rejected.append(dict(edge=edge, sop_idx=sop_idx, kind=kind, tag=profile.tag))
            return
        tuser["sop"] = 1
        self._open = _Codeword(profile, kind, sop_idx, edge)
        if kind == KIND_HEADER:
            self.headers.open(self._open, edge)
        self._codewords.append(self._open)
        self._consume(out, levels, sop_idx, w, edge)

    def finish(self, edge):
        """Apply idle cycles and commits up to and including `edge`. Can be called again later."""
        self._advance(edge + 1)
        self._time = edge if self._time is None else max(self._time, edge)

    def reset(self, edge):
        """rst_n seen at rising edge `edge`: the output beat of that edge still completes, later
        output and the open codeword are dropped."""
        self._advance(edge)
        self._beats = [out for out in self._beats if out.edge <= edge]
        if self._open:
            self._open.state = "discarded"
            self._open.end_edge = edge
            self._open = None
        self._current = self.last_committed
        self._pending = None
        self._ended = None
        self._held = True
        self.bursts.reset()
        self.headers.reset(edge)
        self._time = edge if self._time is None else max(self._time, edge)
        self._mark(edge)

    def release(self, edge):
        """rst_n released at `edge`: the last committed profile becomes current, nothing is pending."""
        self._advance(edge)
        self._current = self.last_committed
        self._pending = None
        self._ended = None
        self._held = False
        self._mark(edge)

    def registers_reset(self, edge, profile):
        """presetn seen at `edge`: the committed profile returns to `profile`. A datapath held in
        rst_n takes it at its release, a running one keeps its current and pending profiles."""
        if edge is not None:
            self._advance(edge)
        self.last_committed = profile
        if self._held:
            self._current = profile
        self._mark(edge if edge is not None else self._time)

    # output
    def outputs(self):
        return [RxOut(out.edge, out.nodata, list(out.data), dict(out.tuser)) for out in self._beats]

    def codewords(self):
        """One report per codeword, the codewords of a block in slot order."""
        return [report for cw in self._codewords for report in cw.reports()]

    def rejected(self):
        return [dict(r) for r in self._rejected]

    def check_release(self, report, word, status):
        """Problems of a seen release of a decoded codeword, none when it is accepted."""
        fields = ("corr_cnt", "uncorr", "rescued", "timeout")
        expected = {name: report[name] for name in fields}
        seen = {name: status.get(name, 0) for name in fields}
        if self.soft_timeouts_allowed and report["chase"] is not None and seen["timeout"]:
            expected = dict(corr_cnt=0, uncorr=1, rescued=0, timeout=1)
            released = report["received"]
        else:
            released = report["released"]
        problems = [f"{name} {seen[name]}, expected {expected[name]}" for name in fields
                    if seen[name] != expected[name]]
        wrong = [j for j, (a, b) in enumerate(zip(word, released)) if a != b]
        if len(word) != len(released):
            problems.append(f"{len(word)} symbols seen, {len(released)} expected")
        elif wrong:
            problems.append(f"{len(wrong)} symbols differ, first at {wrong[0]}: 0x{word[wrong[0]]:x}, "
                            f"expected 0x{released[wrong[0]]:x}")
        return problems

    # internals
    def _code(self, profile):
        key = (profile.n, profile.k)
        if key not in self._codes:
            self._codes[key] = RsCode(self.build, profile)
        return self._codes[key]

    def _mark(self, edge):
        state = (self._current, self._pending)
        if edge is not None and self._trail[-1][1:] != state:
            self._trail.append((edge, *state))

    def _adopt(self):
        if self._pending is not None:
            self._current = self._pending
            self._pending = None

    def _settle(self, edge):
        # assumption: a codeword is open through the edge of its last symbol, so a pending profile
        # is adopted at the next edge
        if self._ended is not None and self._ended < edge:
            ended, self._ended = self._ended, None
            if self._open is None:
                self._adopt()
            self._mark(ended + 1)

    def _advance(self, edge):
        while self._commits and self._commits[0][0] < edge:
            commit_edge, profile = self._commits.pop(0)
            self._idle_until(commit_edge)
            self._settle(commit_edge)
            self._pending = profile
            self.last_committed = profile
            # assumption: with nothing open the commit is taken at once, inside the two-cycle window
            if self._open is None and self._ended is None:
                self._adopt()
            self._mark(commit_edge)
        self._idle_until(edge - 1)
        self._settle(edge)

    def _idle_until(self, edge):
        if self._time is None:
            self._time = edge
            return
        if edge <= self._time:
            return
        count = edge - self._time
        cw = self._open

        # assumption: idle cycles add up over the codeword's life, they need not be consecutive
        if cw:
            allowed = CW_GAP_MAX - cw.gaps
            if count > allowed:
                cw.gaps = CW_GAP_MAX + 1
                self._gap_abort(self._time + allowed + 1)
            else:
                cw.gaps += count
        self._time = edge

    def _gap_abort(self, edge):
        w = self.build.w
        out = RxOut(edge + LATENCY, 1, [0] * w, rx_tuser_zero())
        out.tuser["nodata"] = 1
        self._beats.append(out)
        self._abort(out.tuser, "gap", edge)
        self._mark(edge)

    def _abort(self, tuser, reason, edge):
        cw = self._open
        tuser["abort"] = 1
        tuser["abort_kind"] = cw.kind
        tuser["abort_tag"] = cw.profile.tag
        tuser["abort_ilv"] = cw.profile.ilv if cw.depth > 1 else 0
        cw.state = "aborted"
        cw.abort = reason
        cw.end_edge = edge
        cw.released = list(cw.received)
        self._open = None
        self._ended = None
        self._adopt()

    def _consume(self, out, levels, start, stop, edge):
        cw = self._open
        m = self.build.m
        take = min(stop - start, cw.length - len(cw.received))
        if take <= 0:
            return
        hard = out.data[start:start + take]
        marks = out.marks[start:start + take]
        levels = levels[start * m:(start + take) * m]
        if cw.kind == KIND_HEADER:
            levels = header_levels(hard, levels, marks, m, cw.profile.ers_max)
        cw.received.extend(hard)
        cw.levels.extend(levels)
        cw.marks.extend(marks)
        cw.segments.append((out, start, take))
        if len(cw.received) == cw.length and cw.kind == KIND_HEADER:
            self.headers.close(cw, out, start + take - 1, edge)
            self._open = None
        elif len(cw.received) == cw.length:
            self._close(out, start + take - 1, edge)

        if self._open is None:
            self._ended = edge

    def _close(self, out, eop_idx, edge):
        cw = self._open
        profile = cw.profile
        depth = cw.depth
        code = self._code(profile)
        m = self.build.m
        if depth == 1:
            words, levels, marks = [cw.received], [cw.levels], [cw.marks]
        else:
            words = deinterleave(cw.received, depth)
            levels = line_levels(cw.levels, depth, m)
            marks = deinterleave(cw.marks, depth)
        cw.members = [self._decode(code, profile, word, level, mark)
                      for word, level, mark in zip(words, levels, marks)]
        cw.state = "decoded"
        cw.end_edge = edge
        cw.eop_idx = eop_idx
        first = cw.members[0]
        cw.status = dict(first["status"], overrun=0)
        cw.positions = first["positions"]
        cw.soft_due = first["soft_due"]
        cw.chase = first["chase"]
        if depth == 1:
            cw.released = first["released"]
        else:
            cw.released = interleave([member["released"] for member in cw.members])

        # corrections go back into the beats in place
        if any(member["status"]["corr_cnt"] for member in cw.members):
            offset = 0
            for beat, start, take in cw.segments:
                beat.data[start:start + take] = cw.released[offset:offset + take]
                offset += take

        tuser = out.tuser
        tuser["eop"] = 1
        tuser["eop_idx"] = eop_idx
        tuser["eop_kind"] = cw.kind
        tuser["eop_tag"] = profile.tag
        tuser["eop_ilv"] = profile.ilv if depth > 1 else 0
        tuser.update(cw.status)
        for slot, member in enumerate(cw.members[1:], start=1):
            for name, _ in SLOT_STATUS:
                tuser[slot_field(slot, name)] = member["status"][name]
            for name in ERS_STATUS:
                tuser[slot_field(slot, name)] = member["status"][name]
        self._open = None

    def _decode(self, code, profile, received, levels, marks):
        """Hard and Chase decode of one codeword, in its own symbol order."""
        plan = erasure_plan(marks, profile.ers_max)
        if plan.used:
            member = decode_codeword(code, profile, received, levels, marks, profile.ers_max)
            member["marks"] = list(marks)
            return member

        # without erasures in use the decode is the errors-only one
        result = code.decode(received)
        status = dict(corr_cnt=result.changed, uncorr=int(not result.ok), rescued=0, timeout=0,
                      lowconf=0, ers_used=0, ers_drop=int(plan.dropped))
        member = dict(received=list(received), levels=list(levels), status=status,
                      positions=result.positions, chase=None, marks=list(marks), plan=plan,
                      released=result.word if result.ok else list(received))

        # soft_due does not look at eta, the Chase engine only runs when eta is above zero
        member["soft_due"] = bool(profile.soft_en) and not result.ok
        if member["soft_due"] and profile.eta:
            chase = chase_decode(code, received, levels, profile.eta)
            member["chase"] = chase
            if chase.ok:
                status.update(corr_cnt=chase.changed, uncorr=0, rescued=1)
                member["positions"] = chase.positions
                member["released"] = chase.word
        return member
