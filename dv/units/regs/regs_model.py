"""Register block reference: map, profile rules and a cycle model of crs_regs."""

from dataclasses import dataclass

# register map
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

# pready rises this many edges after the first one out of reset
READY_WAIT = 3

COUNTERS = [CNT_CW, CNT_CORR, CNT_RESCUE, CNT_TIMEOUT, CNT_FAIL, CNT_FRAMING, CNT_OVERRUN,
            CNT_ERS, CNT_ERS_DROP]
MAPPED = ([ID, BUILD, LIMITS, PROF_NK, PROF_CTL, COMMIT, STATUS, IRQ_STATUS, IRQ_ENABLE] + COUNTERS
          + [CNT_CLEAR])
RO = [ID, BUILD, LIMITS, STATUS] + COUNTERS
WO = [COMMIT, CNT_CLEAR]


def clear_bit(addr):
    """CNT_CLEAR bit of the counter at addr."""
    return (addr - CNT_CW) >> 2


CNT_CLEAR_ALL = sum(1 << clear_bit(addr) for addr in COUNTERS)


def hbank_mapped(addr):
    """Registers of the H-bank windows: rows, descriptor words and extension limits."""
    if (addr >> 12) not in (1, 2) or addr & 3:
        return False
    offset = addr & 0xFFF
    if offset < 0x800:
        return (offset >> 6) < 24 and ((offset >> 2) & 0xF) < 12
    return offset in (0x800, 0x804, 0x808, 0x80C, 0x810, 0x814) or 0x840 <= offset < 0x880


# writable bits of the RW registers
RW_MASK = {
    PROF_NK: 0xFFFF03FF,
    PROF_CTL: 0xFF33171F,
    IRQ_ENABLE: 0x0000001F,
}

IRQ_UNCORR = 0
IRQ_TIMEOUT = 1
IRQ_FRAMING = 2
IRQ_OVERRUN = 3
IRQ_MARKER = 4
IRQ_ALL = 0x1F

COUNT_MAX = (1 << 32) - 1
ID_MAGIC = 0xC5EC
T_MAX = 16
CW_MIN_CYCLES = 11
BLOCK_MAX_BEATS = 64
ILV_MAX = 4
ERS_RUNS = 4

LARGE = dict(GF_M=10, BEAT_SYMS=48, N_MAX=1023, ETA_MAX=5)
SMALL = dict(GF_M=8, BEAT_SYMS=16, N_MAX=255, ETA_MAX=4)
# the register block of the reduced top-level build
REDUCED = dict(GF_M=8, BEAT_SYMS=4, N_MAX=63, ETA_MAX=1, HDR_ROWS=24, HDR_BITS=64, HDR_SEQS=1,
               T_LIMIT=4, ILV_LIMIT=1)
BUILDS = {"large": LARGE, "small": SMALL, "reduced": REDUCED}

# size limits that a build leaves at their defaults
LIMIT_DEFAULTS = dict(HDR_ROWS=24, HDR_BITS=384, HDR_SEQS=16, T_LIMIT=T_MAX, ILV_LIMIT=ILV_MAX)


def limit(build, name):
    return build.get(name, LIMIT_DEFAULTS[name])


def limits_word(build):
    """LIMITS as the interface specification lays it out."""
    return (limit(build, "ILV_LIMIT") | (limit(build, "HDR_SEQS") << 8)
            | (limit(build, "HDR_ROWS") << 16) | (limit(build, "HDR_BITS") << 23))


@dataclass(frozen=True)
class Profile:
    n: int
    k: int
    t: int
    eta: int = 0
    soft_en: int = 0
    hbank: int = 0
    tag: int = 0
    ilv: int = 0
    ers_max: int = 0

    @property
    def depth(self):
        return 1 << self.ilv

    def nk_word(self):
        return (self.n & 0x3FF) | ((self.k & 0x3FF) << 16) | ((self.ers_max & 0x3F) << 26)

    def ctl_word(self):
        return ((self.t & 0x1F) | ((self.eta & 0x7) << 8) | ((self.soft_en & 1) << 12)
                | ((self.hbank & 3) << 16) | ((self.ilv & 3) << 20) | ((self.tag & 0xFF) << 24))

    def packed(self):
        """Value of the crs_profile_t struct, n in the low bits."""
        return (self.n | (self.k << 10) | (self.t << 20) | (self.eta << 25)
                | (self.soft_en << 28) | (self.hbank << 29) | (self.tag << 31)
                | (self.ilv << 39) | (self.ers_max << 41))

    @staticmethod
    def from_words(nk, ctl):
        return Profile(n=nk & 0x3FF, k=(nk >> 16) & 0x3FF, t=ctl & 0x1F, eta=(ctl >> 8) & 7,
                       soft_en=(ctl >> 12) & 1, hbank=(ctl >> 16) & 3, tag=(ctl >> 24) & 0xFF,
                       ilv=(ctl >> 20) & 3, ers_max=(nk >> 26) & 0x3F)

    @staticmethod
    def from_packed(value):
        return Profile(n=value & 0x3FF, k=(value >> 10) & 0x3FF, t=(value >> 20) & 0x1F,
                       eta=(value >> 25) & 7, soft_en=(value >> 28) & 1,
                       hbank=(value >> 29) & 3, tag=(value >> 31) & 0xFF,
                       ilv=(value >> 39) & 3, ers_max=(value >> 41) & 0x3F)


# width of the crs_profile_t parameter
PROFILE_W = 47

RESET_PROFILES = {
    "large": Profile(n=544, k=514, t=15, tag=0xA5),
    "small": Profile(n=255, k=223, t=16, tag=0x3C),
    "reduced": Profile(n=63, k=55, t=4, tag=0x5D),
}


def profile_ok(prof, build):
    """Commit rules of the interface specification. No H bank is valid in this release."""
    return (1 <= prof.t <= limit(build, "T_LIMIT") and prof.n - prof.k == 2 * prof.t
            and CW_MIN_CYCLES * build["BEAT_SYMS"] <= prof.n <= build["N_MAX"]
            and prof.eta <= build["ETA_MAX"] and prof.hbank == 0
            and prof.ilv != 3 and prof.depth <= limit(build, "ILV_LIMIT")
            and prof.n << prof.ilv <= BLOCK_MAX_BEATS * build["BEAT_SYMS"]
            and prof.ers_max <= 2 * prof.t)


def strobe_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1)


# receive output tuser fields: name, low bit, width
TUSER_FIELDS = [
    ("nodata", 0, 1), ("sop", 1, 1), ("rej", 2, 1), ("sop_idx", 3, 6), ("sop_kind", 9, 1),
    ("sop_tag", 10, 8), ("abort", 18, 1), ("abort_kind", 19, 1), ("abort_tag", 20, 8),
    ("eop", 28, 1), ("eop_idx", 29, 6), ("eop_kind", 35, 1), ("eop_tag", 36, 8),
    ("corr_cnt", 44, 9), ("uncorr", 53, 1), ("rescued", 54, 1), ("timeout", 55, 1),
    ("lowconf", 56, 1), ("overrun", 57, 1), ("eop_ilv", 58, 2), ("abort_ilv", 60, 2),
]

# status of codewords 1 to 3 of a block, 13 bits each from bit 62
SLOT_FIELDS = [("corr_cnt", 0, 9), ("uncorr", 9, 1), ("rescued", 10, 1), ("timeout", 11, 1),
               ("lowconf", 12, 1)]
SLOT_LOW = 62
SLOT_W = 13
# erasure flags of codewords 0 to 3, {drop, used} each, and the marker error above them
ERS_LOW = SLOT_LOW + (ILV_MAX - 1) * SLOT_W
MARK_ERR = ERS_LOW + 2 * ILV_MAX
TUSER_W = MARK_ERR + 1


def tuser_pack(fields):
    """Tuser word from a dict, with codewords 1 to 3 as dicts in the list under "slots"."""
    value = 0
    for name, low, width in TUSER_FIELDS:
        field = fields.get(name, 0)
        assert 0 <= field < (1 << width), name
        value |= field << low
    for index, slot in enumerate(fields.get("slots", [])):
        for name, low, width in SLOT_FIELDS:
            field = slot.get(name, 0)
            assert 0 <= field < (1 << width), name
            value |= field << (SLOT_LOW + SLOT_W * index + low)
    for index, (used, drop) in enumerate(fields.get("ers", [])):
        value |= (used | drop << 1) << (ERS_LOW + 2 * index)
    value |= fields.get("mark_err", 0) << MARK_ERR
    return value


def tuser_unpack(value):
    fields = {name: (value >> low) & ((1 << width) - 1) for name, low, width in TUSER_FIELDS}
    fields["slots"] = [
        {name: (value >> (SLOT_LOW + SLOT_W * index + low)) & ((1 << width) - 1)
         for name, low, width in SLOT_FIELDS}
        for index in range(ILV_MAX - 1)]
    fields["ers"] = [((value >> (ERS_LOW + 2 * index)) & 1, (value >> (ERS_LOW + 2 * index + 1)) & 1)
                     for index in range(ILV_MAX)]
    fields["mark_err"] = (value >> MARK_ERR) & 1
    return fields


def event_increments(valid, evt):
    """Counter increments and interrupt sets of one receive output beat."""
    inc = [0] * len(COUNTERS)
    irq = 0
    if not valid:
        return inc, irq
    if evt["eop"]:
        # codeword 0 in the base fields, codewords 1 to I - 1 in the slots
        depth = 1 << evt["eop_ilv"]
        codewords = [evt] + evt["slots"][:depth - 1]
        inc[0] = depth
        if evt["eop_kind"] == 0:
            inc[1] = sum(cw["corr_cnt"] for cw in codewords if not cw["uncorr"])
            inc[7] = sum(used for used, _ in evt["ers"][:depth])
            inc[8] = sum(drop for _, drop in evt["ers"][:depth])
        inc[2] = sum(cw["rescued"] for cw in codewords)
        inc[3] = sum(cw["timeout"] for cw in codewords)
        inc[4] = sum(cw["uncorr"] for cw in codewords)
        inc[6] = evt["overrun"]
        irq |= int(inc[4] > 0) << IRQ_UNCORR
        irq |= int(inc[3] > 0) << IRQ_TIMEOUT
        irq |= evt["overrun"] << IRQ_OVERRUN
    inc[5] = (evt["abort"] << evt["abort_ilv"] if evt["abort"] else 0) + evt["rej"]
    if evt["abort"] or evt["rej"]:
        irq |= 1 << IRQ_FRAMING
    irq |= evt["mark_err"] << IRQ_MARKER
    return inc, irq


@dataclass
class Sample:
    """Inputs of one cycle, as the next rising edge sees them."""
    rst_n: int
    rst_edge_n: int
    dp_rst_edge_n: int
    psel: int
    penable: int
    pwrite: int
    paddr: int
    pwdata: int
    pstrb: int
    evt_valid: int
    evt: int
    front_tag: int
    front_pend: int
    enc_tag: int
    enc_pend: int


@dataclass
class Expect:
    pready: int
    access: int
    pslverr: int
    prdata: int
    front_commit: int
    enc_commit: int
    front_prof: Profile
    enc_prof: Profile
    irq: int


class RegsModel:
    """Cycle model: state is the flops after the last edge, step() moves over one edge."""

    def __init__(self, build, reset_prof):
        self.build = build
        self.reset_prof = reset_prof
        self.reset_apb_domain()
        self.reset_edge_domain()
        self.status_live = 0
        self.cover = dict(clear_evt=0, read_evt=0, w1c_set=0, irq_rise=0, irq_fall=0,
                          commit_ok=0, commit_refused=0, saturated=0)

    def reset_apb_domain(self):
        self.pready = 0
        self.ready_wait = 0
        self.shadow = self.reset_prof
        self.cnt = [0] * len(COUNTERS)
        self.irq_status = 0
        self.irq_enable = 0

    def reset_edge_domain(self):
        self.boot_done = 0
        self.front_commit = 0
        self.enc_commit = 0
        self.front_prof = self.reset_prof
        self.enc_prof = self.reset_prof
        # committed tags as STATUS shows them while the datapaths are in reset
        self.front_tag = self.reset_prof.tag
        self.enc_tags = [self.reset_prof.tag] * 2

    def read_word(self, addr, s):
        b = self.build
        if addr == ID:
            return (ID_MAGIC << 16) | (b["GF_M"] << 8) | b["BEAT_SYMS"]
        if addr == BUILD:
            return (b["N_MAX"] | (b["ETA_MAX"] << 12) | (2 * limit(b, "T_LIMIT") << 16)
                    | (ERS_RUNS << 24))
        if addr == LIMITS:
            return limits_word(b)
        if addr == PROF_NK:
            return self.shadow.nk_word()
        if addr == PROF_CTL:
            return self.shadow.ctl_word()
        if addr == STATUS:
            if not self.status_live:
                return self.front_tag | (self.enc_tags[1] << 8)
            return s.front_tag | (s.enc_tag << 8) | (s.front_pend << 16) | (s.enc_pend << 17)
        if addr == IRQ_STATUS:
            return self.irq_status
        if addr == IRQ_ENABLE:
            return self.irq_enable
        if addr in COUNTERS:
            return self.cnt[COUNTERS.index(addr)]
        return 0

    def step(self, s):
        """Apply asynchronous resets, return the expected outputs of this cycle, then clock."""
        if not s.rst_n:
            self.reset_apb_domain()
        if not s.rst_edge_n:
            self.reset_edge_domain()
        if not s.dp_rst_edge_n:
            self.status_live = 0

        access = int(bool(s.psel and s.penable and self.pready))
        mask = strobe_mask(s.pstrb)
        wdata = s.pwdata & mask
        err = 0
        front_load = enc_load = 0
        cnt_clear = 0
        irq_clear = 0
        shadow = self.shadow
        committed = self.shadow
        irq_enable = self.irq_enable
        if access:
            if s.paddr not in MAPPED and not hbank_mapped(s.paddr):
                err = 1
            elif s.pwrite:
                if s.paddr == PROF_NK:
                    word = (shadow.nk_word() & ~mask) | wdata
                    shadow = Profile.from_words(word, shadow.ctl_word())
                elif s.paddr == PROF_CTL:
                    word = (shadow.ctl_word() & ~mask) | wdata
                    shadow = Profile.from_words(shadow.nk_word(), word)
                elif s.paddr == COMMIT and wdata & 3:
                    if profile_ok(self.shadow, self.build):
                        front_load = wdata & 1
                        enc_load = (wdata >> 1) & 1
                        self.cover["commit_ok"] += 1
                    else:
                        err = 1
                        self.cover["commit_refused"] += 1
                elif s.paddr == IRQ_STATUS:
                    irq_clear = wdata & IRQ_ALL
                elif s.paddr == IRQ_ENABLE:
                    irq_enable = ((self.irq_enable & ~mask) | wdata) & IRQ_ALL
                elif s.paddr == CNT_CLEAR:
                    cnt_clear = wdata & CNT_CLEAR_ALL

        expect = Expect(
            pready=self.pready, access=access, pslverr=err,
            prdata=self.read_word(s.paddr, s) if (access and not s.pwrite) else None,
            front_commit=self.front_commit, enc_commit=self.enc_commit,
            front_prof=self.front_prof, enc_prof=self.enc_prof,
            irq=int(bool(self.irq_status & self.irq_enable)))

        evt = tuser_unpack(s.evt)
        inc, irq_set = event_increments(s.evt_valid, evt)

        # coverage of requests that meet
        for i, amount in enumerate(inc):
            if amount and (cnt_clear >> clear_bit(COUNTERS[i])) & 1:
                self.cover["clear_evt"] += 1
            if amount and access and not s.pwrite and s.paddr == COUNTERS[i]:
                self.cover["read_evt"] += 1
        if irq_set & irq_clear:
            self.cover["w1c_set"] += 1

        # apb-side flops
        if s.rst_n:
            # ready four edges after the release
            if not self.pready:
                self.pready = int(self.ready_wait == READY_WAIT)
                self.ready_wait += 1
            self.shadow = shadow
            for i, amount in enumerate(inc):
                if (cnt_clear >> clear_bit(COUNTERS[i])) & 1:
                    self.cnt[i] = amount
                else:
                    if self.cnt[i] + amount > COUNT_MAX:
                        self.cover["saturated"] += 1
                    self.cnt[i] = min(self.cnt[i] + amount, COUNT_MAX)
            irq_before = bool(self.irq_status & self.irq_enable)
            self.irq_status = (self.irq_status & ~irq_clear) | irq_set
            self.irq_enable = irq_enable
            irq_after = bool(self.irq_status & self.irq_enable)
            self.cover["irq_rise"] += int(irq_after and not irq_before)
            self.cover["irq_fall"] += int(irq_before and not irq_after)

        # datapath-side flops
        if s.dp_rst_edge_n:
            self.status_live = 1
        if s.rst_edge_n:
            self.front_tag = self.front_prof.tag
            self.enc_tags = [self.enc_prof.tag, self.enc_tags[0]]
            self.front_commit = int(bool(front_load or not self.boot_done))
            self.enc_commit = int(bool(enc_load or not self.boot_done))
            self.boot_done = 1
            if front_load:
                self.front_prof = committed
            if enc_load:
                self.enc_prof = committed
        return expect
