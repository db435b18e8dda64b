from crs_model.build import LATENCY
from crs_model.profile import deinterleave
from crs_model.regs import COUNTERS, IRQ_STATUS, RegModel, handover_edge, release_edge
from crs_model.rx import RxModel
from crs_model.tx import TxModel

from . import apb as regs
from .fields import SLOT_FIELDS, entry_marks, flat_levels, rx_out_user, slot_name, tx_out_user, unpack_symbols

READ_LATE = set(COUNTERS) | {IRQ_STATUS}
MAX_REPORTS = 25


class Mismatches(list):
    def add(self, text):
        self.append(text)


class Scoreboard:
    def __init__(self, bench, check_tx=True, galois_code=None):
        self.bench = bench
        self.build = bench.build
        self.check_tx = check_tx
        self.galois = galois_code
        self.errors = Mismatches()
        self.notes = []
        self.profiles = {self.build.reset_profile.tag: self.build.reset_profile}
        self.committed_tags = {self.build.reset_profile.tag}
        self.rx = None
        self.tx = None
        self.outputs = []

    # pass one: datapath models and the register shadow
    def _datapath_pass(self):
        bench, build = self.bench, self.build
        rx = RxModel(build, build.reset_profile)
        tx = TxModel(build, build.reset_profile)
        reg = RegModel(build)
        reg.attach("rx", rx)
        reg.attach("tx", tx)
        events = []
        for edge, beat in bench.rx_in:
            events.append((edge, 0, "rx", beat))
        for edge, symbols in bench.tx_in:
            events.append((edge, 0, "tx", symbols))
        for record in bench.resets[1:]:
            events.append((record.first, -1, record.name, record))
            if record.name == "presetn":
                events.append((handover_edge(record.release), 2, "preset_handover", record))
            elif record.release is not None:
                events.append((release_edge(record.release), -1, "rst_n_release", record))
        for record in bench.apb_log:
            events.append((record.edge, 1, "apb", record))
        events.sort(key=lambda item: (item[0], item[1]))

        for edge, _, kind, item in events:
            if kind == "rx":
                rx.beat(edge, item["hard"], flat_levels(item.get("levels"), item["hard"], build.m),
                        bool(item.get("sop")), item.get("sop_idx", 0), item.get("kind", 0),
                        entry_marks(item))
            elif kind == "tx":
                tx.beat(edge, item)
            elif kind == "rst_n":
                rx.reset(edge)
                tx.reset(edge)
                reg.datapath_reset()
            elif kind == "rst_n_release":
                rx.release(edge)
                tx.release(edge)
            elif kind == "presetn":
                reg.reset(datapath=False, edge=edge)
            elif kind == "preset_handover":
                rx.commit(edge, build.reset_profile)
                tx.commit(edge, build.reset_profile)
            elif kind == "apb":
                self._apb_first(reg, rx, tx, item)
        rx.finish(bench.edge - LATENCY)
        tx.finish(bench.edge)
        self.rx, self.tx = rx, tx

    def _apb_first(self, reg, rx, tx, record):
        edge = record.edge
        if record.write:
            expected = reg.write(record.addr, record.data, record.strb, edge=edge)
            if expected != record.slverr:
                self.errors.add(f"edge {edge}: write 0x{record.addr:04x} <= 0x{record.data:08x} "
                                f"pslverr {int(record.slverr)}, expected {int(expected)}")
            if record.addr == regs.COMMIT and not expected and record.data & 3:
                profile = reg.committed("rx" if record.data & 1 else "tx")
                known = self.profiles.get(profile.tag)
                if known is not None and known != profile:
                    raise AssertionError(f"test reuses tag {profile.tag} for two profiles")
                self.profiles[profile.tag] = profile
                self.committed_tags.add(profile.tag)
                if record.data & 1:
                    rx.commit(edge, profile)
                if record.data & 2:
                    tx.commit(edge, profile)
            return
        data, slverr = reg.read(record.addr, edge=edge)
        if slverr != record.slverr:
            self.errors.add(f"edge {edge}: read 0x{record.addr:04x} pslverr {int(record.slverr)}, "
                            f"expected {int(slverr)}")
        # a bank word never written has no defined value
        if data is None:
            self.notes.append(f"edge {edge}: read 0x{record.addr:04x} of a bank word never written")
        elif (record.addr & 0x3FFC) not in READ_LATE and data != record.data:
            self.errors.add(f"edge {edge}: read 0x{record.addr:04x} = 0x{record.data:08x}, "
                            f"expected 0x{data:08x}")

    # receive output
    def _codeword_slots(self, report):
        """(output edge, symbol index) of every symbol of a codeword, in its own order. Codeword c
        of a block of I holds line symbols c, c + I, c + 2I and so on."""
        if not hasattr(self, "_in_index"):
            self._in_index = {edge: i for i, (edge, _) in enumerate(self.bench.rx_in)}
        depth = report.get("depth", 1)
        member = report.get("slot", 0)
        position = self._in_index[report["start_edge"]]
        slot = report["sop_idx"]
        line = 0
        slots = []
        while line < depth * report["profile"].n and position < len(self.bench.rx_in):
            if line % depth == member:
                slots.append((self.bench.rx_in[position][0] + LATENCY, slot))
            line += 1
            slot += 1
            if slot == self.build.w:
                slot = 0
                position += 1
        return slots

    @staticmethod
    def _key(report):
        """A codeword's name in the guaranteed set: its start edge, with its slot in a block."""
        if report.get("depth", 1) == 1:
            return report["start_edge"]
        return report["start_edge"], report["slot"]

    @staticmethod
    def _engine(report):
        """The codeword was given to the Chase engine."""
        if "chase" in report:
            return report["chase"] is not None
        return bool(report["soft_due"] and report["profile"].eta)

    def _guaranteed(self, reports):
        """Engine codewords whose soft decode must finish in time: runs of at most four hard
        failures, each after at least 31 successes per failure of the run before, or after 124
        successes, which drain the four slots of the engine. Codewords of a block count in slot
        order."""
        payload = [r for r in reports if r["state"] == "decoded" and r["kind"] == 0]
        runs, successes, current = [], 0, None
        for report in payload:
            failed = report["uncorr"] or report.get("rescued") or self._engine(report)
            if failed:
                if current is None:
                    current = []
                    runs.append((successes, current))
                current.append(report)
                successes = 0
            else:
                current = None
                successes += 1
        sure = set()
        previous_ok, previous_len = True, 0
        for before, run in runs:
            ok = len(run) <= 4 and (before >= 124 or (previous_ok and before >= 31 * previous_len))
            if ok:
                sure.update(self._key(r) for r in run)
            previous_ok, previous_len = ok, len(run)
        return sure

    def _soft_alternatives(self, seen):
        """Engine codewords released as timeouts where the spec allows it: their expected symbols
        and status become the received word with uncorr and timeout."""
        w, m = self.build.w, self.build.m
        reports = self.rx.codewords()
        sure = self._guaranteed(reports)
        data, status = {}, {}
        for report in reports:
            if report["state"] != "decoded" or not self._engine(report):
                continue
            end = report["end_edge"] + LATENCY
            if end not in seen:
                continue
            member = report.get("slot", 0)
            user = rx_out_user(seen[end][1])
            flags = {name: user[slot_name(member, name)] for name, _ in SLOT_FIELDS}
            profile = report["profile"]
            where = f"codeword at edge {report['start_edge']} (tag {profile.tag}, Chase engine)"
            if report.get("depth", 1) > 1:
                where = f"codeword {member} of the block at edge {report['start_edge']} " \
                        f"(tag {profile.tag}, Chase engine)"
            if flags["rescued"] and self.galois:
                word = [unpack_symbols(seen[e][0], m, w)[s] if e in seen else None
                        for e, s in self._codeword_slots(report)]
                if None in word or not self.galois.is_codeword(word, profile.t):
                    self.errors.add(f"{where}: rescued word is not a codeword of the profile")
            if not flags["timeout"]:
                continue
            if self._key(report) in sure:
                self.errors.add(f"{where}: timeout inside the window where soft decoding must finish")
                continue
            self.notes.append(f"{where}: soft decode timed out outside the guaranteed window")
            for (edge, slot), symbol in zip(self._codeword_slots(report), report["received"]):
                data.setdefault(edge, {})[slot] = symbol
            timed_out = dict(corr_cnt=0, uncorr=1, rescued=0, timeout=1)
            if member == 0:
                status[end] = dict(status.get(end, {}), **timed_out)
            else:
                status.setdefault(end, {}).update(
                    {slot_name(member, name): value for name, value in timed_out.items()})
        return data, status

    def _compare_rx(self):
        bench, build = self.bench, self.build
        w, m = build.w, build.m
        first = bench.check_from
        last = bench.edge
        expected = {out.edge: out for out in self.rx.outputs() if first <= out.edge <= last}
        seen = {e: v for e, v in bench.rx_out.items() if first <= e <= last}

        # soft decodes that timed out where the spec allows it
        alt_data, alt_status = self._soft_alternatives(seen)
        for edge, slots in alt_data.items():
            if edge in expected:
                for slot, symbol in slots.items():
                    expected[edge].data[slot] = symbol
        for edge, status in alt_status.items():
            if edge in expected:
                expected[edge].tuser.update(status)

        reported = 0
        for edge in sorted(set(expected) | set(seen)):
            problems = []
            if edge not in seen:
                problems.append(f"expected {self._describe(expected[edge].tuser)} but tvalid is low")
            elif edge not in expected:
                problems.append(f"unexpected beat {self._describe(rx_out_user(seen[edge][1]))}")
            else:
                out = expected[edge]
                data = unpack_symbols(seen[edge][0], m, w)
                user = rx_out_user(seen[edge][1])
                wrong = [j for j in range(w) if data[j] != out.data[j]]
                if wrong:
                    j = wrong[0]
                    problems.append(f"{len(wrong)} symbols differ, first at {j}: 0x{data[j]:x}, "
                                    f"expected 0x{out.data[j]:x}")
                fields = [f"{name} {user[name]} (expected {out.tuser.get(name, 0)})"
                          for name in user if user[name] != out.tuser.get(name, 0)]
                if fields:
                    problems.append(", ".join(fields))
            if problems:
                reported += 1
                if reported <= MAX_REPORTS:
                    self.errors.add(f"m_axis_rx edge {edge} (input edge {edge - LATENCY}): "
                                    + "; ".join(problems))
        if reported > MAX_REPORTS:
            self.errors.add(f"m_axis_rx: {reported - MAX_REPORTS} more beats differ")

        # no codeword may carry a profile that was never committed
        for edge, (_, raw) in seen.items():
            user = rx_out_user(raw)
            for mark, tag in (("sop", "sop_tag"), ("eop", "eop_tag"), ("abort", "abort_tag"), ("rej", "sop_tag")):
                if user[mark] and user[tag] not in self.committed_tags:
                    self.errors.add(f"m_axis_rx edge {edge}: {tag} {user[tag]} was never committed")

        self.outputs = [expected[edge] for edge in sorted(expected)]

    @staticmethod
    def _describe(user):
        marks = [name for name in ("nodata", "sop", "rej", "abort", "eop") if user.get(name)]
        return "(" + " ".join(marks) + ")" if marks else "(data)"

    # pass two: counters and interrupt status
    def _register_pass(self):
        bench, build = self.bench, self.build
        reg = RegModel(build)
        # events up to the release of presetn inside the block are not counted
        windows = []
        for record in bench.resets[1:]:
            if record.name == "presetn":
                windows.append((record.first, release_edge(record.release) + 1))
        events = [(record.edge, 0, record) for record in bench.apb_log]
        events += [(out.edge, 1, out) for out in self.outputs]
        events += [(first, -1, None) for first, _ in windows]
        events.sort(key=lambda item: (item[0], item[1]))
        for edge, kind, item in events:
            if kind == -1:
                reg.reset(datapath=False)
            elif kind == 1:
                if not any(a <= edge < b for a, b in windows):
                    reg.release(item)
            elif item.write:
                reg.write(item.addr, item.data, item.strb, edge=edge)
            else:
                data, _ = reg.read(item.addr, edge=edge)
                if (item.addr & 0x3FFC) in READ_LATE and data != item.data:
                    self.errors.add(f"edge {edge}: read 0x{item.addr:04x} = {item.data}, expected {data}")
        expected_irq = reg.irq()
        if expected_irq != bool(bench.irq_level):
            self.errors.add(f"irq is {bench.irq_level} at the end, expected {int(expected_irq)}")

    # transmit
    def _compare_tx(self):
        bench, build = self.bench, self.build
        w, m = build.w, build.m
        resets = [r.first for r in bench.resets[1:] if r.name == "rst_n"]
        since = resets[-1] if resets else 0
        seen = [(e, d, u) for e, d, u in bench.tx_out if e >= since]
        expected = self.tx.out_beats()
        for index, (edge, data, raw) in enumerate(seen):
            if index >= len(expected):
                self.errors.add(f"m_axis_tx edge {edge}: beat {index} beyond the {len(expected)} expected")
                break
            symbols, user = expected[index]
            got = unpack_symbols(data, m, w)
            got_user = tx_out_user(raw)
            if got != symbols or got_user != user:
                self.errors.add(f"m_axis_tx edge {edge}: beat {index} differs "
                                f"(tuser {got_user}, expected {user})")
                break
        if len(seen) < len(expected):
            self.errors.add(f"m_axis_tx: {len(seen)} beats seen, {len(expected)} expected")

        # codewords checked against the input and the code itself
        stream, starts = [], []
        for _, data, raw in seen:
            user = tx_out_user(raw)
            if user["sop"]:
                starts.append((len(stream) + user["sop_idx"], user["tag"]))
            stream.extend(unpack_symbols(data, m, w))
        message = [s for e, symbols in bench.tx_in if e >= since for s in symbols]
        offset = 0
        checked = 0
        for number, (start, tag) in enumerate(starts):
            if tag not in self.committed_tags:
                self.errors.add(f"m_axis_tx: codeword {number} carries tag {tag}, never committed")
                return
            profile = self.profiles[tag]
            depth = profile.depth
            end = starts[number + 1][0] if number + 1 < len(starts) else len(stream)
            line = stream[start:end]
            if number + 1 == len(starts) and len(line) < profile.span:
                break
            if len(line) != profile.span:
                self.errors.add(f"m_axis_tx: codeword {number} (tag {tag}) has {len(line)} symbols, "
                                f"I·n is {profile.span}")
                return

            # a block's codewords each carry every I-th message symbol
            block = message[offset:offset + depth * profile.k]
            offset += depth * profile.k
            for member, word in enumerate(deinterleave(line, depth)):
                name = f"codeword {number}" if depth == 1 else f"codeword {member} of block {number}"
                if word[:profile.k] != block[member::depth]:
                    self.errors.add(f"m_axis_tx: {name} (tag {tag}) message differs from the input")
                    return
                if self.galois and not self.galois.is_codeword(word, profile.t):
                    self.errors.add(f"m_axis_tx: {name} (tag {tag}) has nonzero syndromes")
                    return
                checked += 1
        self.notes.append(f"transmit: {checked} codewords checked against galois, {len(seen)} beats compared")

    def _compare_monitors(self):
        """The cocotbext-axi monitor and sink saw the same beats as the per-cycle records."""
        bench = self.bench
        for name, source, mine in (
                ("m_axis_rx", bench.rx_monitor, [bench.rx_out[e] for e in sorted(bench.rx_out)]),
                ("m_axis_tx", bench.tx_sink, [(d, u) for _, d, u in bench.tx_out])):
            frames = []
            while not source.empty():
                frame = source.recv_nowait(compact=False)
                user = frame.tuser if frame.tuser else [0] * len(frame.tdata)
                frames.extend(zip(frame.tdata, user))
            if not mine:
                continue
            if frames[-len(mine):] != mine:
                self.errors.add(f"{name}: cocotbext-axi saw {len(frames)} beats that differ from "
                                f"the {len(mine)} per-cycle records")

    def check(self):
        self._datapath_pass()
        self._compare_monitors()
        self._compare_rx()
        self._register_pass()
        if self.check_tx:
            self._compare_tx()
        for note in self.notes:
            self.bench.log.info(note)
        if self.errors:
            for text in self.errors:
                self.bench.log.error(text)
            raise AssertionError(f"scoreboard: {len(self.errors)} mismatches, first: {self.errors[0]}")
