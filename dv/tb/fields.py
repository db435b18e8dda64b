import functools

RX_OUT_FIELDS = [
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
]

# status of codewords 1 to 3 of a block
SLOT_FIELDS = [("corr_cnt", 9), ("uncorr", 1), ("rescued", 1), ("timeout", 1), ("lowconf", 1)]
SLOT_BASE = 62
SLOT_W = 13


def slot_name(slot, name):
    return name if slot == 0 else f"slot{slot}_{name}"


for _slot in range(1, 4):
    _low = SLOT_BASE + SLOT_W * (_slot - 1)
    for _name, _width in SLOT_FIELDS:
        RX_OUT_FIELDS.append((slot_name(_slot, _name), _low, _width))
        _low += _width

# erasure flags of codewords 0 to 3, then the marker error
ERS_FIELDS = [("ers_used", 1), ("ers_drop", 1)]
ERS_BASE = SLOT_BASE + SLOT_W * 3
for _slot in range(4):
    for _bit, (_name, _width) in enumerate(ERS_FIELDS):
        RX_OUT_FIELDS.append((slot_name(_slot, _name), ERS_BASE + 2 * _slot + _bit, _width))
RX_OUT_FIELDS.append(("mark_err", ERS_BASE + 8, 1))
RX_OUT_USER_W = ERS_BASE + 9

TX_OUT_FIELDS = [
    ("sop", 0, 1),
    ("sop_idx", 1, 6),
    ("tag", 7, 8),
]

LEVEL_W = 3


def unpack_fields(value, fields):
    return {name: (value >> low) & ((1 << width) - 1) for name, low, width in fields}


def pack_fields(values, fields):
    word = 0
    for name, low, width in fields:
        word |= (int(values.get(name, 0)) & ((1 << width) - 1)) << low
    return word


def rx_out_user(value):
    return unpack_fields(value, RX_OUT_FIELDS)


def slot_status(user, slot):
    """Status of codeword `slot` of the block that ends in a beat."""
    return {name: user[slot_name(slot, name)] for name, _ in SLOT_FIELDS}


def slot_ers(user, slot):
    """Erasure flags of codeword `slot` of the block that ends in a beat."""
    return {name: user[slot_name(slot, name)] for name, _ in ERS_FIELDS}


def tx_out_user(value):
    return unpack_fields(value, TX_OUT_FIELDS)


MARK_FIELDS = (("burst_start", 8, 1), ("burst_start_idx", 9, 6), ("burst_end", 15, 1),
               ("burst_end_idx", 16, 6))
RX_IN_USER_W = 22


def rx_in_user(sop, sop_idx, kind, marks=None):
    word = (sop & 1) | (sop_idx & 0x3F) << 1 | (kind & 1) << 7
    if marks:
        word |= pack_fields(marks, MARK_FIELDS)
    return word


def entry_marks(entry):
    """Burst mark fields of a scheduled beat, empty when it has none."""
    return {name: entry[name] for name, _, _ in MARK_FIELDS if entry.get(name)}


def pack_symbols(symbols, m):
    word = 0
    for j, symbol in enumerate(symbols):
        word |= int(symbol) << (j * m)
    return word


def unpack_symbols(word, m, count):
    mask = (1 << m) - 1
    return [(word >> (j * m)) & mask for j in range(count)]


def confident_levels(symbol, m):
    """Levels 0 and 7 carry confidence 3 for a zero and a one bit."""
    return [7 if (symbol >> i) & 1 else 0 for i in range(m)]


@functools.lru_cache(maxsize=None)
def confident_table(m):
    """Levels of every symbol value, as a list and packed 3 bits a level."""
    levels = [tuple(confident_levels(symbol, m)) for symbol in range(1 << m)]
    packed = [sum(level << (LEVEL_W * i) for i, level in enumerate(bits)) for bits in levels]
    return levels, packed


def flat_levels(levels, hard, m):
    """Per-bit levels of a beat as a flat list, symbol-major."""
    if levels is None:
        table = confident_table(m)[0]
        return [lv for symbol in hard for lv in table[symbol]]
    if len(levels) == len(hard) and not isinstance(levels[0], int):
        return [int(lv) for per_symbol in levels for lv in per_symbol]
    return [int(lv) for lv in levels]


OCTAL = "01234567"


def pack_rx_data(hard, levels, m):
    """s_axis_rx_tdata: hard symbols low, then one 3-bit level per bit."""
    width = len(hard) * m
    word = pack_symbols(hard, m)
    if levels is None:
        packed = confident_table(m)[1]
        step = LEVEL_W * m
        for j, symbol in enumerate(hard):
            word |= packed[symbol] << (width + step * j)
        return word

    # one octal digit a level, the first level lowest
    digits = "".join(OCTAL[level & 7] for level in reversed(flat_levels(levels, hard, m)))
    return word | int(digits or "0", 8) << width
