from dataclasses import dataclass, field

from .channel import symbols_to_bits
from .chase import chase_erasures
from .profile import deinterleave
from .tuser import (RX_IN_MARK_FIELDS, RX_IN_TUSER_W, RX_OUT_ERS_FIELDS, RX_OUT_TUSER_W,  # noqa: F401
                    RX_TUSER_W)

ERS_RUNS = 4

# tuser fields
RX_IN_TUSER_ERS_W = RX_IN_TUSER_W
ERS_SLOT_BASE = RX_TUSER_W
RX_OUT_TUSER_ERS_W = RX_OUT_TUSER_W

# registers
PROF_NK_ERS_MAX_LSB = 26
PROF_NK_ERS_MAX_W = 6
IRQ_MARKER = 1 << 4
CNT_ERS = 0x050
CNT_ERS_DROP = 0x054
CNT_CLEAR_ERS = 1 << 8
CNT_CLEAR_ERS_DROP = 1 << 9
BUILD_ERS_RUNS_LSB = 24


def ers_max_of(nk_word):
    return nk_word >> PROF_NK_ERS_MAX_LSB & ((1 << PROF_NK_ERS_MAX_W) - 1)


def ers_max_word(ers_max):
    return (ers_max & ((1 << PROF_NK_ERS_MAX_W) - 1)) << PROF_NK_ERS_MAX_LSB


def ers_max_allowed(profile, ers_max):
    """The commit rule that the field adds."""
    return 0 <= ers_max <= 2 * profile.t


def unpack_marks(word):
    return {name: int(word) >> low & ((1 << width) - 1) for name, low, width in RX_IN_MARK_FIELDS}


def pack_marks(burst_start=0, burst_start_idx=0, burst_end=0, burst_end_idx=0):
    values = dict(burst_start=burst_start, burst_start_idx=burst_start_idx, burst_end=burst_end,
                  burst_end_idx=burst_end_idx)
    word = 0
    for name, low, width in RX_IN_MARK_FIELDS:
        if values[name] >> width:
            raise ValueError(f"{name}={values[name]} does not fit in {width} bits")
        word |= values[name] << low
    return word


class BurstTracker:
    """Burst state of the receive front end, one call per accepted beat."""

    def __init__(self, w):
        self.w = w
        self.open = False

    def reset(self):
        self.open = False

    def beat(self, burst_start=0, burst_start_idx=0, burst_end=0, burst_end_idx=0):
        """Mark bits of the beat's W symbols, and whether a mark of the beat was ignored."""
        w = self.w
        start = bool(burst_start) and burst_start_idx < w
        end = bool(burst_end) and burst_end_idx < w

        # an index past the beat is ignored and is a marker error
        error = bool(burst_start) and not start or bool(burst_end) and not end
        bits = [int(self.open)] * w

        if self.open:
            if end:
                bits[burst_end_idx + 1:] = [0] * (w - burst_end_idx - 1)
                self.open = False
                if start and burst_start_idx > burst_end_idx:
                    bits[burst_start_idx:] = [1] * (w - burst_start_idx)
                    self.open = True
                elif start:
                    error = True
            elif start:
                error = True
        elif start:
            bits[burst_start_idx:] = [1] * (w - burst_start_idx)
            self.open = True
            if end and burst_end_idx >= burst_start_idx:
                bits[burst_end_idx + 1:] = [0] * (w - burst_end_idx - 1)
                self.open = False
            elif end:
                error = True
        elif end:
            error = True
        return bits, error


def runs(marks):
    """Runs of consecutive marked symbols as (first symbol, length)."""
    spans = []
    for j, bit in enumerate(marks):
        if bit and (j == 0 or not marks[j - 1]):
            spans.append([j, 0])
        if bit:
            spans[-1][1] += 1
    return [tuple(span) for span in spans]


def codeword_marks(line_marks, depth):
    """Mark bits of each codeword of a block, in its own symbol order."""
    return deinterleave(line_marks, depth)


@dataclass
class ErasurePlan:
    rho: int
    runs: list
    used: bool
    erasures: list = field(default_factory=list)

    @property
    def dropped(self):
        return self.rho > 0 and not self.used


def erasure_plan(marks, ers_max, ers_runs=ERS_RUNS):
    """Use or drop the erasures of one payload codeword at its end."""
    if not ers_max:
        marks = [0] * len(marks)
    spans = runs(marks)
    rho = sum(1 for bit in marks if bit)
    used = 1 <= rho <= ers_max and len(spans) <= ers_runs
    erasures = [j for j, bit in enumerate(marks) if bit] if used else []
    return ErasurePlan(rho, spans, used, erasures)


def header_levels(hard, levels, marks, m, ers_max):
    """Levels of a header codeword's symbols, with every bit of a marked symbol at confidence 0."""
    levels = [int(v) for v in levels]
    if not ers_max:
        return levels
    bits = symbols_to_bits(hard, m).tolist()
    for j, bit in enumerate(marks):
        if bit:
            for i in range(j * m, (j + 1) * m):
                levels[i] = 4 if bits[i] else 3
    return levels


def decode_codeword(code, profile, received, levels, marks, ers_max, ers_runs=ERS_RUNS):
    """Hard and Chase decode of one payload codeword with its mark bits, in its own symbol order."""
    plan = erasure_plan(marks, ers_max, ers_runs)
    result = code.decode_errata(received, plan.erasures)
    status = dict(corr_cnt=result.changed, uncorr=int(not result.ok), rescued=0, timeout=0,
                  lowconf=0, ers_used=int(plan.used), ers_drop=int(plan.dropped))
    member = dict(received=list(received), levels=list(levels), status=status, plan=plan,
                  hard=result, positions=list(result.positions), chase=None,
                  released=list(result.word) if result.ok else list(received))

    member["soft_due"] = bool(profile.soft_en) and not result.ok
    if member["soft_due"] and profile.eta:
        used_marks = marks if ers_max else [0] * len(marks)
        chase = chase_erasures(code, received, levels, profile.eta, used_marks, plan.used)
        member["chase"] = chase
        if chase.ok:
            status.update(corr_cnt=chase.changed, uncorr=0, rescued=1)
            member["positions"] = chase.positions
            member["released"] = chase.word
    return member
