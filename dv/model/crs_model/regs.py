from dataclasses import replace

from .erasure import BUILD_ERS_RUNS_LSB, ERS_RUNS
from .profile import HBANK_NONE, Profile
from .rx_header import BANKS, CTRL, WINDOW, BankRegisters, offset_in_map
from .tuser import SLOTS, slot_field

ID = 0x000
BUILD = 0x004
LIMITS = 0x008
PROF_NK = 0x010
PROF_CTL = 0x014
COMMIT = 0x018
STATUS = 0x01C
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
CNT_CW = 0x030
CNT_CORR = 0x034
CNT_RESCUE = 0x038
CNT_TIMEOUT = 0x03C
CNT_FAIL = 0x040
CNT_FRAMING = 0x044
CNT_OVERRUN = 0x048
CNT_CLEAR = 0x04C
CNT_ERS = 0x050
CNT_ERS_DROP = 0x054

COUNTERS = (CNT_CW, CNT_CORR, CNT_RESCUE, CNT_TIMEOUT, CNT_FAIL, CNT_FRAMING, CNT_OVERRUN, CNT_ERS,
            CNT_ERS_DROP)
COUNTER_NAMES = dict(zip(COUNTERS, ("cw", "corr", "rescue", "timeout", "fail", "framing", "overrun",
                                    "ers", "ers_drop")))
REGISTERS = (ID, BUILD, LIMITS, PROF_NK, PROF_CTL, COMMIT, STATUS, IRQ_STATUS, IRQ_ENABLE) + COUNTERS + (CNT_CLEAR,)

PROF_NK_MASK = 0xFFFF_03FF
PROF_CTL_MASK = 0xFF33_171F
IRQ_MASK = 0x1F
COUNT_MAX = (1 << 32) - 1

IRQ_UNCORR = 1 << 0
IRQ_TIMEOUT = 1 << 1
IRQ_FRAMING = 1 << 2
IRQ_OVERRUN = 1 << 3
IRQ_MARKER = 1 << 4

HBANK_BASE = (0x1000, 0x2000)
STATUS_BANK_VALID = 18
STATUS_LAG = 2

# reset release and the reset-profile commit after presetn, in edges
RELEASE_SAMPLES = 2
HANDOVER_AFTER_RELEASE = 2

DIRECTIONS = ("rx", "tx")


def release_edge(first_high):
    """Edge at which a reset is released inside the block, from the first edge that samples its port high."""
    return first_high + RELEASE_SAMPLES - 1


def handover_edge(first_high):
    """Edge at which the commit of the reset profile completes after presetn."""
    return release_edge(first_high) + HANDOVER_AFTER_RELEASE


def limits_word(build):
    return ((build.ilv_limit & 0x7) | (build.hdr_contexts & 0x1F) << 8 | (build.hdr_rows & 0x1F) << 16
            | (build.hdr_bits & 0x1FF) << 23)


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


class RegModel:
    """APB register block: shadow and commits, STATUS, counters and interrupt."""

    def __init__(self, build):
        self.build = build
        self._models = {}
        self.banks = [BankRegisters(build.hdr_contexts) for _ in range(BANKS)]
        self.reset()

    def reset(self, datapath=True, edge=None):
        """Both resets by default, as at power-on. With datapath cleared, presetn alone, seen at
        `edge`: the datapath takes the reset profile at its next boundary, so both directions show
        it pending. The committed profiles are reset in either case, so attached datapath models
        take the reset profile at their next release from rst_n."""
        reset_profile = self.build.reset_profile
        self.prof_nk = reset_profile.nk_word()
        self.prof_ctl = reset_profile.ctl_word()
        self.irq_status = 0
        self.irq_enable = 0
        self.counters = {address: 0 for address in COUNTERS}
        self._events = []
        self._committed = {d: reset_profile for d in DIRECTIONS}
        if datapath:
            self._current = {d: reset_profile for d in DIRECTIONS}
            self._pending = {d: None for d in DIRECTIONS}
        else:
            self._pending = {d: reset_profile for d in DIRECTIONS}
        self.last_commit = None
        for model in self._models.values():
            model.registers_reset(edge, reset_profile)

        # bank contents survive presetn, the valid bits do not
        for index, bank in enumerate(self.banks):
            if bank.valid:
                bank.valid = False
                self._announce(index)

    # datapath view
    def attach(self, direction, model):
        """Take STATUS current tag and pending bit from a datapath model (RxModel or TxModel)."""
        self._models[direction] = model
        if direction == "rx":
            for index in range(BANKS):
                self._announce(index)

    def adopt(self, direction):
        if self._pending[direction] is not None:
            self._current[direction] = self._pending[direction]
            self._pending[direction] = None

    def datapath_reset(self):
        for direction in DIRECTIONS:
            self._current[direction] = self._committed[direction]
            self._pending[direction] = None

    def status(self, direction, edge=None):
        """Current and pending profile that STATUS shows in a read completing at `edge`: the
        adoptions of edge - 2 and earlier, the receive commits of edge - 2 and earlier and the
        transmit commits of edge - 3 and earlier. Without an edge, the latest state."""
        model = self._models.get(direction)
        if model is None:
            return self._current[direction], self._pending[direction]
        if edge is None:
            return model.current_profile, model.pending
        return model.status(edge - STATUS_LAG)

    def current(self, direction):
        model = self._models.get(direction)
        return model.current_profile if model else self._current[direction]

    def pending(self, direction):
        model = self._models.get(direction)
        return model.pending if model else self._pending[direction]

    def committed(self, direction):
        return self._committed[direction]

    def shadow(self):
        return Profile.from_words(self.prof_nk, self.prof_ctl)

    # apb access, where unaligned addresses are taken as outside the map
    def read(self, addr, edge=None):
        """Returns (data, pslverr). Releases at `edge` itself are not yet seen. The data of a bank
        row or descriptor word that was never written is None, because it has no reset value."""
        self.flush(edge)
        addr &= 0x3FFF
        bank = self._bank_of(addr)
        if bank is not None:
            offset = addr - HBANK_BASE[bank]
            mapped = offset_in_map(offset, self.build.hdr_rows, self.build.hdr_bits // 32)
            return (self.banks[bank].read(offset), False) if mapped else (0, True)
        if addr not in REGISTERS:
            return 0, True
        build = self.build
        if addr == ID:
            return 0xC5EC << 16 | (build.m & 0xFF) << 8 | (build.w & 0xFF), False
        if addr == BUILD:
            return ((build.n_max & 0x3FF) | (build.eta_max & 0x7) << 12 | (build.par_max & 0x3F) << 16
                    | (ERS_RUNS & 0x7) << BUILD_ERS_RUNS_LSB), False
        if addr == LIMITS:
            return limits_word(build), False
        if addr == PROF_NK:
            return self.prof_nk, False
        if addr == PROF_CTL:
            return self.prof_ctl, False
        if addr == STATUS:
            rx_current, rx_pending = self.status("rx", edge)
            tx_current, tx_pending = self.status("tx", edge)
            value = rx_current.tag & 0xFF | (tx_current.tag & 0xFF) << 8
            value |= int(rx_pending is not None) << 16
            value |= int(tx_pending is not None) << 17
            for index, bank in enumerate(self.banks):
                value |= int(bank.valid) << (STATUS_BANK_VALID + index)
            return value, False
        if addr == IRQ_STATUS:
            return self.irq_status, False
        if addr == IRQ_ENABLE:
            return self.irq_enable, False
        if addr in COUNTERS:
            return self.counters[addr], False
        return 0, False

    def write(self, addr, data, strb=0xF, edge=None):
        """Returns pslverr. A clear at `edge` acts before releases at the same edge."""
        self.flush(edge)
        addr &= 0x3FFF
        bank = self._bank_of(addr)
        if bank is not None:
            offset = addr - HBANK_BASE[bank]
            return self._bank_write(bank, offset, data & 0xFFFF_FFFF, strobe_mask(strb), edge)
        if addr not in REGISTERS:
            return True
        mask = strobe_mask(strb)
        data &= 0xFFFF_FFFF
        if addr == PROF_NK:
            self.prof_nk = (self.prof_nk & ~mask | data & mask) & PROF_NK_MASK
        elif addr == PROF_CTL:
            self.prof_ctl = (self.prof_ctl & ~mask | data & mask) & PROF_CTL_MASK
        elif addr == IRQ_ENABLE:
            self.irq_enable = (self.irq_enable & ~mask | data & mask) & IRQ_MASK
        elif addr == IRQ_STATUS:
            self.irq_status &= ~(data & mask)
        elif addr == CNT_CLEAR:
            # bit i clears the counter at CNT_CW + 4i
            clear = data & mask
            for counter in COUNTERS:
                if clear >> ((counter - CNT_CW) // 4) & 1:
                    self.counters[counter] = 0
        elif addr == COMMIT:
            return self._commit(data & mask & 0x3)
        return False

    def _commit(self, directions):
        # assumption: a write naming no direction is no commit, so it is never refused
        if not directions:
            return False
        profile = self.shadow()
        if not replace(profile, hbank=HBANK_NONE).check(self.build):
            return True
        if profile.hbank != HBANK_NONE and not self.bank_valid(profile.hbank - 1):
            return True
        for bit, direction in enumerate(DIRECTIONS):
            if directions >> bit & 1:
                self._committed[direction] = profile
                self._pending[direction] = profile
        self.last_commit = (directions, profile)
        return False

    # h banks
    @staticmethod
    def _bank_of(addr):
        for index, base in enumerate(HBANK_BASE):
            if base <= addr < base + WINDOW:
                return index
        return None

    def bank_valid(self, index):
        return 0 <= index < BANKS and self.banks[index].valid

    def bank_in_use(self, index, edge=None):
        """The receive side's committed, current or pending profile names the bank, or a header
        that names it holds it. A write completing at
        `edge` sees the committed profile at once and the receive side as a STATUS read does, as
        of edge - 2. Without an edge, the latest state."""
        model = self._models.get("rx")
        named = index + 1
        if model is not None and edge is not None:
            current, pending = model.status(edge - STATUS_LAG)
        else:
            current, pending = self.current("rx"), self.pending("rx")
        profiles = (self._committed["rx"], current, pending)
        if any(profile is not None and profile.hbank == named for profile in profiles):
            return True
        headers = getattr(model, "headers", None)
        if headers is None:
            return False
        if edge is None:
            return headers.in_use(index, model._time if model._time is not None else 0)
        return headers.in_use(index, edge - STATUS_LAG)

    def _bank_write(self, index, offset, data, mask, edge):
        bank = self.banks[index]
        build = self.build
        if not offset_in_map(offset, build.hdr_rows, build.hdr_bits // 32):
            return True
        if self.bank_in_use(index, edge):
            return True
        if offset != CTRL:
            if bank.valid:
                return True
            bank.store(offset, data, mask)
            return False
        if not mask & 1:
            return False
        if not data & 1:
            if bank.valid:
                bank.valid = False
                self._announce(index, edge)
            return False
        if bank.descriptor().check(build.hdr_rows, build.hdr_bits, build.hdr_contexts):
            return True
        if not bank.valid:
            bank.valid = True
            self._announce(index, edge)
        return False

    def _announce(self, index, edge=None):
        model = self._models.get("rx")
        if model is None or not hasattr(model, "set_bank"):
            return
        bank = self.banks[index]
        if bank.valid:
            model.set_bank(index, bank.descriptor(), bank.row_values(), True, edge)
        else:
            model.set_bank(index, None, None, False, edge)

    # release side
    def release(self, out):
        """Count one m_axis_rx beat. Queued until an access at a later edge, or applied at once."""
        self._events.append(out)

    def irq(self, edge=None):
        self.flush(edge, inclusive=True)
        return bool(self.irq_status & self.irq_enable)

    def counter(self, name):
        self.flush()
        address = {v: k for k, v in COUNTER_NAMES.items()}[name]
        return self.counters[address]

    def flush(self, edge=None, inclusive=False):
        """Apply queued releases before `edge` (through it when inclusive), or all of them."""
        keep = []
        for out in self._events:
            due = edge is None or out.edge < edge or (inclusive and out.edge == edge)
            if due:
                self._count(out.tuser)
            else:
                keep.append(out)
        self._events = keep

    def _count(self, tuser):
        # a block's end carries one status for each of its I codewords
        payload_eop = tuser.get("eop", 0) and not tuser.get("eop_kind", 0)
        ending = (1 << tuser.get("eop_ilv", 0)) if tuser.get("eop", 0) else 0
        slots = range(min(ending, SLOTS))

        def total(name):
            return sum(tuser.get(slot_field(slot, name), 0) for slot in slots)

        def flagged(name):
            return sum(1 for slot in slots if tuser.get(slot_field(slot, name), 0))

        aborted = (1 << tuser.get("abort_ilv", 0)) if tuser.get("abort", 0) else 0
        steps = {
            CNT_CW: ending,
            CNT_CORR: total("corr_cnt") if payload_eop else 0,
            CNT_RESCUE: flagged("rescued"),
            CNT_TIMEOUT: flagged("timeout"),
            CNT_FAIL: flagged("uncorr"),
            # assumption: a rejected strobe that aborts a codeword is two framing errors
            CNT_FRAMING: aborted + tuser.get("rej", 0),
            CNT_OVERRUN: tuser.get("overrun", 0),
            CNT_ERS: flagged("ers_used"),
            CNT_ERS_DROP: flagged("ers_drop"),
        }
        for address, step in steps.items():
            if step:
                self.counters[address] = min(COUNT_MAX, self.counters[address] + step)

        # assumption: uncorr of any codeword of a block sets the bit, as timeout does
        if steps[CNT_FAIL]:
            self.irq_status |= IRQ_UNCORR
        if steps[CNT_TIMEOUT]:
            self.irq_status |= IRQ_TIMEOUT
        if tuser.get("abort", 0) or tuser.get("rej", 0):
            self.irq_status |= IRQ_FRAMING
        if tuser.get("overrun", 0):
            self.irq_status |= IRQ_OVERRUN
        if tuser.get("mark_err", 0):
            self.irq_status |= IRQ_MARKER
