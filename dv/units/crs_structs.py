"""Packed structs of crs_pkg as Python dictionaries, first field in the top bits."""

CORR_MAX = 37
QUEUE_DEPTH = 256
DESC_W = 1024

PROFILE = [("ers_max", 6), ("ilv", 2), ("tag", 8), ("hbank", 2), ("soft_en", 1), ("eta", 3), ("t", 5), ("k", 10), ("n", 10)]

MARKS = [
    ("mark_err", 1), ("row", 10), ("valid", 1), ("sop", 1), ("rej", 1), ("sop_idx", 6), ("sop_kind", 1),
    ("sop_prof", PROFILE), ("eop", 1), ("eop_idx", 6), ("eop_kind", 1), ("eop_overrun", 1),
    ("eop_entry", 8), ("eop_start_row", 10), ("eop_prof", PROFILE), ("abort", 1),
    ("abort_kind", 1), ("abort_tag", 8),
]

ROW_SIDE = [
    ("mark_err", 1), ("valid", 1), ("sop", 1), ("rej", 1), ("sop_idx", 6), ("sop_kind", 1), ("sop_tag", 8),
    ("sop_ilv", 2), ("eop", 1), ("eop_idx", 6), ("eop_overrun", 1), ("abort", 1),
]

CORR = [("offset", 10), ("value", 10)]

ERS_FLAGS = [("drop", 1), ("used", 1)]
ERS_RUN = [("start", 10), ("len", 6)]
ERS = [("rho", 6), ("runs", (ERS_RUN, 4))]
HARD_CTX = [("prof", PROFILE), ("slot", 2), ("entry", 8), ("start_row", 10)]
ERS_CTX = [("hard", HARD_CTX), ("flags", ERS_FLAGS), ("ers", ERS)]
ERS_COUNT = [("entry", 8), ("run_cnt", 3), ("ers", ERS)]

DESC = [
    ("prof", PROFILE), ("fail", 1), ("rescued", 1), ("lowconf", 1), ("ers", ERS_FLAGS),
    ("ncorr", 6),
    ("corr", (CORR, CORR_MAX)),
]

MERGE = [("entry", 8), ("desc", DESC)]


def width(layout):
    if isinstance(layout, int):
        return layout
    if isinstance(layout, tuple):
        element, count = layout
        return width(element) * count
    return sum(width(sub) for _, sub in layout)


def pack(layout, value):
    """Pack a dict (nested dicts, lists for arrays, element 0 lowest); missing fields are zero."""
    if isinstance(layout, int):
        return int(value or 0) & ((1 << layout) - 1)
    if isinstance(layout, tuple):
        element, count = layout
        items = list(value or [])
        word = 0
        for index in range(count):
            item = items[index] if index < len(items) else None
            word |= pack(element, item) << (index * width(element))
        return word
    word = 0
    value = value or {}
    for name, sub in layout:
        word = (word << width(sub)) | pack(sub, value.get(name))
    return word


def unpack(layout, word):
    if isinstance(layout, int):
        return word & ((1 << layout) - 1)
    if isinstance(layout, tuple):
        element, count = layout
        step = width(element)
        return [unpack(element, word >> (index * step)) for index in range(count)]
    result = {}
    shift = width(layout)
    for name, sub in layout:
        shift -= width(sub)
        result[name] = unpack(sub, word >> shift)
    return result


def row_side(marks):
    """Delay-buffer sideband of a row from its front-end marks."""
    return {
        "mark_err": marks.get("mark_err", 0), "valid": marks.get("valid", 0), "sop": marks.get("sop", 0), "rej": marks.get("rej", 0),
        "sop_idx": marks.get("sop_idx", 0), "sop_kind": marks.get("sop_kind", 0),
        "sop_tag": (marks.get("sop_prof") or {}).get("tag", 0),
        "sop_ilv": (marks.get("sop_prof") or {}).get("ilv", 0), "eop": marks.get("eop", 0),
        "eop_idx": marks.get("eop_idx", 0), "eop_overrun": marks.get("eop_overrun", 0),
        "abort": marks.get("abort", 0),
    }


assert width(MARKS) == 152
assert width(ROW_SIDE) == 30
assert width(DESC) == 798
assert width(MERGE) == 806
