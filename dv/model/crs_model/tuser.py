RX_TUSER_FIELDS = (
    ("nodata", 0, 1),
    ("sop", 1, 1),
    ("rej", 2, 1),
    ("sop_idx", 3, 6),
    ("sop_kind", 9, 1),
    ("sop_tag", 10, 8),
    ("abort", 18, 1),
    ("abort_kind", 19, 1),
    ("abort_tag", 20, 8),
    ("eop", 28, 1),
    ("eop_idx", 29, 6),
    ("eop_kind", 35, 1),
    ("eop_tag", 36, 8),
    ("corr_cnt", 44, 9),
    ("uncorr", 53, 1),
    ("rescued", 54, 1),
    ("timeout", 55, 1),
    ("lowconf", 56, 1),
    ("overrun", 57, 1),
    ("eop_ilv", 58, 2),
    ("abort_ilv", 60, 2),
)

# status of codewords 1 to 3 of a block, codeword 0 in the base fields
SLOT_STATUS = (("corr_cnt", 9), ("uncorr", 1), ("rescued", 1), ("timeout", 1), ("lowconf", 1))
SLOT_BASE = 62
SLOT_W = 13
SLOTS = 4


def slot_field(slot, name):
    """Tuser field of one status bit of codeword `slot` of a block."""
    return name if slot == 0 else f"slot{slot}_{name}"


def _slot_fields():
    fields = []
    for slot in range(1, SLOTS):
        low = SLOT_BASE + SLOT_W * (slot - 1)
        for name, width in SLOT_STATUS:
            fields.append((slot_field(slot, name), low, width))
            low += width
    return tuple(fields)


RX_TUSER_FIELDS += _slot_fields()
RX_TUSER_W = SLOT_BASE + SLOT_W * (SLOTS - 1)

# erasure flags of codewords 0 to 3 and the marker error, above the slots
ERS_STATUS = ("ers_used", "ers_drop")
ERS_SLOT_BASE = RX_TUSER_W
RX_OUT_ERS_FIELDS = tuple(
    (slot_field(slot, name), ERS_SLOT_BASE + 2 * slot + bit, 1)
    for slot in range(SLOTS) for bit, name in enumerate(ERS_STATUS)
) + (("mark_err", ERS_SLOT_BASE + 2 * SLOTS, 1),)
RX_TUSER_FIELDS += RX_OUT_ERS_FIELDS
RX_OUT_TUSER_W = ERS_SLOT_BASE + 2 * SLOTS + 1

RX_IN_MARK_FIELDS = (
    ("burst_start", 8, 1),
    ("burst_start_idx", 9, 6),
    ("burst_end", 15, 1),
    ("burst_end_idx", 16, 6),
)
RX_IN_TUSER_FIELDS = (
    ("sop", 0, 1),
    ("sop_idx", 1, 6),
    ("kind", 7, 1),
) + RX_IN_MARK_FIELDS
RX_IN_TUSER_W = 22

TX_TUSER_FIELDS = (
    ("sop", 0, 1),
    ("sop_idx", 1, 6),
    ("tag", 7, 8),
)
TX_TUSER_W = 15


def _pack(fields, values):
    word = 0
    for name, low, width in fields:
        value = int(values.get(name, 0))
        if value >> width:
            raise ValueError(f"{name}={value} does not fit in {width} bits")
        word |= value << low
    return word


def _unpack(fields, word):
    return {name: (int(word) >> low) & ((1 << width) - 1) for name, low, width in fields}


def slot_status(tuser, slot):
    """Status of codeword `slot` of the block that ends in a beat."""
    return {name: int(tuser.get(slot_field(slot, name), 0)) for name, _ in SLOT_STATUS}


def rx_tuser_zero():
    return {name: 0 for name, _, _ in RX_TUSER_FIELDS}


def pack_rx_tuser(values):
    return _pack(RX_TUSER_FIELDS, values)


def unpack_rx_tuser(word):
    return _unpack(RX_TUSER_FIELDS, word)


def pack_rx_in_tuser(sop=0, sop_idx=0, kind=0, **marks):
    return _pack(RX_IN_TUSER_FIELDS, dict(marks, sop=sop, sop_idx=sop_idx, kind=kind))


def unpack_rx_in_tuser(word):
    return _unpack(RX_IN_TUSER_FIELDS, word)


def pack_tx_tuser(values):
    return _pack(TX_TUSER_FIELDS, values)


def unpack_tx_tuser(word):
    return _unpack(TX_TUSER_FIELDS, word)


# data buses
def pack_symbols(symbols, m):
    word = 0
    for j, symbol in enumerate(symbols):
        word |= int(symbol) << (j * m)
    return word


def unpack_symbols(word, m, count):
    mask = (1 << m) - 1
    word = int(word)
    return [(word >> (j * m)) & mask for j in range(count)]


def pack_rx_tdata(hard, levels, m):
    """Receive input bus: W hard symbols, then a 3-bit level for bit i of symbol j at index j*m + i."""
    word = pack_symbols(hard, m)
    base = len(hard) * m
    for index, level in enumerate(levels):
        word |= (int(level) & 7) << (base + 3 * index)
    return word


def unpack_rx_tdata(word, m, count):
    word = int(word)
    hard = unpack_symbols(word, m, count)
    base = count * m
    levels = [(word >> (base + 3 * index)) & 7 for index in range(count * m)]
    return hard, levels
