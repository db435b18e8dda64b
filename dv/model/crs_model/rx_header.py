import functools
from dataclasses import dataclass

import numpy as np

from .build import CW_MIN_CYCLES
from .header_codes import MODES, HeaderCode, join_levels, split_levels

BANKS = 2
ROWS = 24
ROW_WORDS = 12
ROW_STRIDE = 0x40
SEQUENCES = 16

# offsets inside a bank window
CTRL = 0x800
CODE = 0x804
SEARCH = 0x808
STEPS = 0x80C
METRIC0 = 0x810
METRIC1 = 0x814
LIMIT = 0x840
WINDOW = 0x1000

DESCRIPTOR_MASKS = {CTRL: 0x1, CODE: 0x13FF_FF0F, SEARCH: 0xFFFF_7F1F, STEPS: 0x3FF,
                    METRIC0: 0xFFFF_FFFF, METRIC1: 0xFFFF_FFFF}
DESCRIPTOR_MASKS.update({LIMIT + 4 * y: 0x1FFF for y in range(SEQUENCES)})

# bank check limits
M_RANGE = (2, 6)
STATE_BITS_MAX = 24
WORD_BITS_MAX = 384
DELTA_T_MAX = 64
STEP_LIMIT_MAX = 760
LIMIT_SUM_MAX = 4096

# decoder timing in cycles from the header's end row
CHECK_CYCLES = 2
RECEIVED_CYCLES = 3
RESULT_CYCLES = 6
DEADLINE = 990
ABANDON = DEADLINE - 8

# bank holds, in edges seen by a write (two before it completes): after the end of a decode,
# after the last beat of a header released with timeout or overrun, and after an abort
HOLD_AFTER_DECODE = 3
HOLD_AFTER_BUSY = 4
HOLD_AFTER_OVERRUN = 3
HOLD_AFTER_ABORT = 3

RECEIVED, VALID, LOW_CONFIDENCE, FAILURE = range(4)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def offset_in_map(offset, rows=ROWS, row_words=ROW_WORDS):
    """Whether a bank offset is mapped, on a build whose banks hold `rows` rows of `row_words` words."""
    if offset & 3:
        return False
    if offset < ROWS * ROW_STRIDE:
        return offset // ROW_STRIDE < rows and offset % ROW_STRIDE < row_words * 4
    return offset in DESCRIPTOR_MASKS


def offset_mask(offset):
    return DESCRIPTOR_MASKS.get(offset, 0xFFFF_FFFF)


@dataclass(frozen=True)
class BankDescriptor:
    m: int
    n: int
    k: int
    mode: int
    basis: int
    sequences: int
    delta_t: int
    bias: int
    step_limit: int
    table: tuple
    limits: tuple

    @classmethod
    def from_words(cls, words):
        """Descriptor from the register words of a bank, keyed by offset."""
        code, search = words[CODE], words[SEARCH]
        metric = words[METRIC0] | words[METRIC1] << 32
        return cls(m=code & 0xF, n=code >> 8 & 0xFF, k=code >> 16 & 0xFF, mode=code >> 24 & 3,
                   basis=code >> 28 & 1, sequences=search & 0x1F, delta_t=search >> 8 & 0x7F,
                   bias=signed(search >> 16, 16), step_limit=words[STEPS] & 0x3FF,
                   table=tuple(signed(metric >> (8 * i), 8) for i in range(8)),
                   limits=tuple(words[LIMIT + 4 * y] & 0x1FFF for y in range(SEQUENCES)))

    @classmethod
    def from_settings(cls, code, settings, basis=0):
        limits = tuple(settings.limits) + (0,) * (SEQUENCES - settings.sequences)
        return cls(m=code.m, n=code.n, k=code.k, mode=MODES.index(settings.mode), basis=basis,
                   sequences=settings.sequences, delta_t=settings.delta_t, bias=settings.bias,
                   step_limit=settings.step_limit, table=tuple(settings.table), limits=limits)

    def words(self):
        metric = 0
        for i, value in enumerate(self.table):
            metric |= (value & 0xFF) << (8 * i)
        words = {
            CODE: (self.m & 0xF | (self.n & 0xFF) << 8 | (self.k & 0xFF) << 16
                   | (self.mode & 3) << 24 | (self.basis & 1) << 28),
            SEARCH: self.sequences & 0x1F | (self.delta_t & 0x7F) << 8 | (self.bias & 0xFFFF) << 16,
            STEPS: self.step_limit & 0x3FF,
            METRIC0: metric & 0xFFFF_FFFF,
            METRIC1: metric >> 32,
        }
        words.update({LIMIT + 4 * y: limit & 0x1FFF for y, limit in enumerate(self.limits)})
        return words

    @property
    def info_bits(self):
        return self.m * self.k

    @property
    def parity_bits(self):
        return self.m * (self.n - self.k)

    @property
    def bits(self):
        return self.m * self.n

    @property
    def mode_name(self):
        return MODES[self.mode]

    def symbols(self, gf_m):
        return -(-self.bits // gf_m)

    def outside_search(self):
        """Cycles of a searched header outside the Fano search."""
        ranking = self.n + self.sequences + 6
        loading = self.n + 3
        return CHECK_CYCLES + ranking + loading + 2 + RESULT_CYCLES

    def decode_time(self, result):
        """D of the interface specification: from the end row to the result at the queue."""
        return RECEIVED_CYCLES if result.flag == RECEIVED else self.outside_search() + result.cycles

    def permutation_count(self):
        return (self.n, self.m, self.m * self.n)[self.mode] if self.mode < 3 else 0

    def extension_budget(self):
        """P, kept in integers as the bank check compares the products."""
        agree = self.table[0::2]
        if not any(agree):
            return 3 * self.info_bits * self.step_limit // (8 * self.info_bits + 3)
        return (self.step_limit - 1) // (4 + int(max(agree) > 0))

    def settings(self):
        # the header model pulls in numba, so it is imported only once a header is decoded
        from .header import HeaderSettings
        return HeaderSettings(limits=self.limits[:self.sequences], delta_t=self.delta_t,
                              bias=self.bias, table=self.table, step_limit=self.step_limit,
                              mode=self.mode_name)

    def check(self, rows=STATE_BITS_MAX, bits=WORD_BITS_MAX, sequences=SEQUENCES):
        """Bank check on a write of one to CTRL valid, on a build whose banks hold `rows` rows of
        `bits` columns and whose decoder searches up to `sequences` sequences. Returns the rules
        broken."""
        errors = []
        m, n, k = self.m, self.n, self.k
        if not M_RANGE[0] <= m <= M_RANGE[1] or n != (1 << m) - 1 or not 0 < k < n:
            errors.append(f"RS({n}, {k}) over m = {m} is not a full-length code")
        if m * (n - k) > rows or m * n > bits:
            errors.append(f"RS({n}, {k}) exceeds the trellis or word size")
        if self.mode > 2:
            errors.append(f"permutation mode {self.mode}")
        elif self.basis and self.mode != 0:
            errors.append("polynomial basis outside the cyclic mode")
        if not 1 <= self.sequences <= sequences:
            errors.append(f"Y = {self.sequences}")
        elif self.sequences > self.permutation_count():
            errors.append(f"Y = {self.sequences} above {self.permutation_count()} permutations")
        if not 1 <= self.delta_t <= DELTA_T_MAX or self.delta_t & (self.delta_t - 1):
            errors.append(f"delta-T {self.delta_t}")
        for c in range(4):
            agree, disagree = self.table[2 * c], self.table[2 * c + 1]
            if agree < disagree or agree < -self.delta_t:
                errors.append(f"metric entries {agree}, {disagree} at confidence {c}")
        if not 1 <= self.step_limit <= STEP_LIMIT_MAX:
            errors.append(f"S = {self.step_limit}")
        used = self.limits[:self.sequences]
        if not errors:
            budget = self.extension_budget()
            errors += [f"L{y} = {limit} outside 1 to {budget}" for y, limit in enumerate(used)
                       if not 1 <= limit <= budget]
            if sum(used) > LIMIT_SUM_MAX:
                errors.append(f"limit sum {sum(used)}")
        return errors


def h_rows(code):
    """Rows of H as integers, column b in bit b."""
    weights = [1 << b for b in range(code.bits)]
    return tuple(int(sum(w for w, bit in zip(weights, row) if bit)) for row in code.H)


def bank_writes(code, settings, basis=0, rows=None):
    """(offset, value) of every row word and descriptor word of a bank, CTRL excluded."""
    rows = h_rows(code) if rows is None else rows
    writes = []
    for r in range(ROWS):
        value = rows[r] if r < len(rows) else 0
        for w in range(ROW_WORDS):
            writes.append((r * ROW_STRIDE + 4 * w, value >> (32 * w) & 0xFFFF_FFFF))
    descriptor = BankDescriptor.from_settings(code, settings, basis)
    writes += sorted(descriptor.words().items())
    return writes


class BankCode:
    """A header code as the bank gives it to the decoder model: H from the rows, and the
    permutations of HeaderCode, which depend on n and m alone."""

    permutation_index = HeaderCode.permutation_index
    mode_indices = HeaderCode.mode_indices

    def __init__(self, descriptor, rows):
        self.n, self.k, self.m = descriptor.n, descriptor.k, descriptor.m
        self.info_bits = descriptor.info_bits
        self.parity_bits = descriptor.parity_bits
        self.bits = descriptor.bits
        self.H = np.array([[(rows[r] >> b) & 1 for b in range(self.bits)]
                           for r in range(self.parity_bits)], dtype=np.uint8)
        weights = 1 << np.arange(self.parity_bits, dtype=np.int64)
        self.columns = (self.H.astype(np.int64) * weights[:, None]).sum(axis=0)
        self.permutations = HeaderCode._permutations(self)
        self.inverse = np.argsort(self.permutations, axis=1)

    def is_codeword(self, bits):
        bits = np.asarray(bits, dtype=np.int64)
        return ~(bits @ self.H.T.astype(np.int64) % 2).any(axis=-1)


@functools.lru_cache(maxsize=8)
def bank_code(descriptor, rows):
    return BankCode(descriptor, rows)


class BankRegisters:
    """Register contents of one H bank. Rows and descriptor words have no reset value and survive
    presetn. A word reads as None until each of its bits has been written, and the bank check and
    the decoder take the unwritten bits as zero."""

    def __init__(self, sequences=SEQUENCES):
        self.rows = [[0] * ROW_WORDS for _ in range(ROWS)]
        self.words = {offset: 0 for offset in DESCRIPTOR_MASKS}
        self.known = {}
        self.valid = False
        self.sequences = sequences

    def dropped(self, offset):
        """A limit of a sequence above those the build searches, which reads zero and keeps nothing."""
        return LIMIT + 4 * self.sequences <= offset < LIMIT + 4 * SEQUENCES

    def read(self, offset):
        if offset == CTRL:
            return int(self.valid)
        if self.dropped(offset):
            return 0
        if self.known.get(offset, 0) != offset_mask(offset):
            return None
        if offset < ROWS * ROW_STRIDE:
            return self.rows[offset // ROW_STRIDE][offset % ROW_STRIDE // 4]
        return self.words[offset]

    def store(self, offset, data, mask):
        if self.dropped(offset):
            return
        mask &= offset_mask(offset)
        self.known[offset] = self.known.get(offset, 0) | mask
        if offset < ROWS * ROW_STRIDE:
            row, word = offset // ROW_STRIDE, offset % ROW_STRIDE // 4
            self.rows[row][word] = self.rows[row][word] & ~mask | data & mask
        else:
            self.words[offset] = self.words[offset] & ~mask | data & mask

    def descriptor(self):
        return BankDescriptor.from_words(self.words)

    def row_values(self):
        return tuple(sum(word << (32 * w) for w, word in enumerate(row)) for row in self.rows)


class HeaderSide:
    """Header handling of the receive model: bank state seen by the front end, header framing,
    the overrun and busy rules and the decoder model's result for every header."""

    def __init__(self, build):
        self.build = build
        self._banks = {index: [(-1, None, None, False)] for index in range(BANKS)}
        self._last_taken = None
        self._decode_end = None
        self._headers = []

    # banks
    def set_bank(self, index, descriptor, rows, valid, edge):
        """Bank state for strobes after `edge`."""
        edge = -1 if edge is None else edge
        history = self._banks[index]
        while history and history[-1][0] >= edge:
            history.pop()
        history.append((edge, descriptor, rows, bool(valid)))

    def bank_at(self, index, edge):
        for since, descriptor, rows, valid in reversed(self._banks[index]):
            if since < edge:
                return (descriptor, rows) if valid else None
        return None

    def accepts(self, profile, sop_idx, edge):
        return profile.hbank in (1, 2) and sop_idx == 0 and self.bank_at(profile.hbank - 1, edge)

    def in_use(self, index, edge):
        """True when a header that names the bank holds it as seen by a write two edges later:
        from its strobe through the end of its hold."""
        for header in self._headers:
            cw = header["codeword"]
            if header["bank"] != index or edge < cw.start_edge:
                continue
            if cw.state == "open":
                return True
            if cw.state in ("decoded", "aborted") and edge <= self.hold_end(header):
                return True
        return False

    @staticmethod
    def hold_end(header):
        """Last edge at which a closed header holds its bank, as a write two edges later sees it.
        An abort at edge A holds it through A + 3, for writes through A + 5. rst_n ends the hold
        at its own edge, which the write at that edge still sees."""
        cw = header["codeword"]
        end = cw.end_edge
        if cw.state == "aborted":
            last = end + HOLD_AFTER_ABORT
        elif header["outcome"] == "overrun":
            last = end + HOLD_AFTER_OVERRUN
        elif header["outcome"] == "busy":
            last = end + HOLD_AFTER_BUSY
        else:
            last = header["decode_end"] + HOLD_AFTER_DECODE
        reset = header.get("reset")
        return last if reset is None else min(last, reset - 2)

    # framing
    def open(self, cw, edge):
        index = cw.profile.hbank - 1
        descriptor, rows = self.bank_at(index, edge)
        cw.length = descriptor.symbols(self.build.m)
        self._headers.append(dict(codeword=cw, bank=index, descriptor=descriptor, rows=rows,
                                  outcome=None))

    def close(self, cw, out, eop_idx, edge):
        header = self._headers[-1]
        descriptor = header["descriptor"]
        m, bits = self.build.m, descriptor.bits
        hard = np.array([(cw.received[b // m] >> (b % m)) & 1 for b in range(bits)], np.uint8)
        confidence = split_levels(cw.levels[:bits])[1]
        status = cw.status
        mask = np.zeros(bits, np.uint8)

        if self._last_taken is not None and edge - self._last_taken < CW_MIN_CYCLES:
            status["overrun"] = 1
            header["outcome"] = "overrun"
        elif self._decode_end is not None and edge < self._decode_end:
            status["timeout"] = 1
            header["outcome"] = "busy"
            self._last_taken = edge
        else:
            from .header import decode
            code = bank_code(descriptor, header["rows"])
            result = decode(code, join_levels(hard, confidence), descriptor.settings())
            cycles = descriptor.decode_time(result)

            # a search abandoned at the deadline takes ABANDON + 2 cycles
            header.update(result=result, cycles=cycles,
                          decode_end=edge + min(cycles, ABANDON + 2) - 1)
            self._last_taken = edge
            self._decode_end = header["decode_end"]
            if cycles > ABANDON:
                status["timeout"] = 1
                header["outcome"] = "deadline"
            elif result.flag == FAILURE:
                status["uncorr"] = 1
                header["outcome"] = "failure"
            else:
                mask = result.mask.astype(np.uint8)
                status["corr_cnt"] = int(mask.sum())
                status["lowconf"] = int(result.flag == LOW_CONFIDENCE)
                header["outcome"] = result.flag_name

        cw.state = "decoded"
        cw.end_edge = edge
        cw.eop_idx = eop_idx
        cw.released = list(cw.received)
        for b in np.flatnonzero(mask):
            cw.released[b // m] ^= 1 << (b % m)
        offset = 0
        for beat, start, take in cw.segments:
            beat.data[start:start + take] = cw.released[offset:offset + take]
            offset += take
        header["mask"] = mask
        header["hard"] = hard
        header["confidence"] = confidence

        tuser = out.tuser
        tuser.update(eop=1, eop_idx=eop_idx, eop_kind=cw.kind, eop_tag=cw.profile.tag)
        tuser.update(status)

    def reset(self, edge):
        """rst_n: the decoder drops its work, so neither rule looks back past the reset."""
        self._last_taken = None
        self._decode_end = None
        for header in self._headers:
            if header.get("reset") is None:
                header["reset"] = edge

    # results
    def records(self):
        """One dict per header strobe that opened a codeword, in order."""
        records = []
        for header in self._headers:
            cw = header["codeword"]
            records.append(dict(
                start_edge=cw.start_edge, end_edge=cw.end_edge, state=cw.state, tag=cw.profile.tag,
                bank=header["bank"], outcome=header["outcome"], cycles=header.get("cycles"),
                decode_end=header.get("decode_end"),
                received=list(cw.received), released=list(cw.released or cw.received),
                status=dict(cw.status), eop_idx=cw.eop_idx, result=header.get("result"),
                mask=header.get("mask"), hard=header.get("hard"),
                slots=[(beat.edge, start + j) for beat, start, take in cw.segments
                       for j in range(take)]))
        return records


def pack_header(levels, gf_m, spare=0):
    """Symbols and per-bit levels of a header from the quantizer levels of its bits. Bits of the
    last symbol above the header take the bits of `spare`, sent at full confidence."""
    levels = [int(v) for v in levels]
    count = -(-len(levels) // gf_m)
    flat = list(levels)
    for b in range(len(levels), count * gf_m):
        flat.append(7 if (spare >> (b - len(levels))) & 1 else 0)
    symbols = [sum(int(flat[j * gf_m + i] >= 4) << i for i in range(gf_m)) for j in range(count)]
    return symbols, flat
