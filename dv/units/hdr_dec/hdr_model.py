"""Model helpers shared by the header decoder benches."""

import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
os.environ.setdefault("NUMBA_CACHE_DIR",
                      str(Path(__file__).resolve().parents[3] / "build" / "hdr" / "numba"))

import numpy as np

from crs_model import channel
from crs_model.header import GLOBAL_LIMIT, HeaderSettings, _search, extension_budget
from crs_model.header_codes import header_code, split_levels

CORRELATION = (0, -1, 0, -3, 0, -5, 0, -7)
FANO_2 = (0, -3, 1, -9, 1, -16, 1, -24)
NONPOSITIVE = (0, -2, -1, -4, 0, -6, -2, -9)


def pack(values, width):
    """Pack a sequence of unsigned fields, element 0 in the low bits."""
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def h_rows(code, width=384):
    """H rows as one integer, row j at bits [j*width +: width], column b at bit b of its row."""
    rows = []
    for row in code.H:
        rows.append(pack(row, 1))
    return pack(rows, width)


def noisy_levels(code, count, ebno, rng):
    sent = code.encode(rng.integers(0, 2, (count, code.info_bits)))
    _, levels = channel.awgn_levels(sent, ebno, rng, rate=code.k / code.n)
    return sent, levels


def single_search(code, hard, conf, limit, step_limit, table, delta_t, bias,
                  global_limit=GLOBAL_LIMIT):
    """The model's search for one context on an already permuted word."""
    bits = code.bits
    hard = np.ascontiguousarray(np.asarray(hard, np.uint8).reshape(1, 1, bits))
    conf = np.ascontiguousarray(np.asarray(conf, np.uint8).reshape(1, 1, bits))
    flag = np.zeros(1, np.int64)
    winner = np.full(1, -1, np.int64)
    metric = np.zeros(1, np.int64)
    word = np.zeros((1, bits), np.uint8)
    extensions = np.zeros((1, 1), np.int64)
    steps = np.zeros((1, 1), np.int64)
    cycles = np.zeros(1, np.int64)
    found = np.zeros((1, 1), np.bool_)
    best = np.zeros((1, 1), np.int64)
    passed = np.zeros((1, 1), np.bool_)
    _search(hard, conf, np.ones(1, np.bool_), code.columns.astype(np.int64), code.info_bits,
            np.asarray(table, np.int64), delta_t, bias, np.asarray([limit], np.int64),
            step_limit, global_limit, flag, winner, metric, word, extensions, steps, cycles,
            found, best, passed)
    return dict(found=bool(found[0, 0]), best=int(best[0, 0]), passed=bool(passed[0, 0]),
                extensions=int(extensions[0, 0]), steps=int(steps[0, 0]), cycles=int(cycles[0]),
                word=word[0].copy())


__all__ = ["CORRELATION", "FANO_2", "NONPOSITIVE", "GLOBAL_LIMIT", "HeaderSettings",
           "extension_budget", "header_code", "split_levels", "pack", "h_rows", "noisy_levels",
           "single_search"]


sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import crs_structs as cs  # noqa: E402

HBANK_DESC = [
    ("limit", (9, 16)), ("metric", (8, 8)), ("step_limit", 10), ("bias", 16), ("delta_t", 7),
    ("seqs", 5), ("mode", 2), ("k", 6), ("n", 6), ("m", 3), ("info_bits", 9),
    ("parity_bits", 5), ("word_bits", 9), ("syms", 6),
]
HDR_DESC_PAD = cs.width(cs.DESC) - cs.width(cs.PROFILE) - 5 - 9 - 384
HDR_DESC = [
    ("prof", cs.PROFILE), ("fail", 1), ("rescued", 1), ("lowconf", 1), ("ers", cs.ERS_FLAGS),
    ("pad", HDR_DESC_PAD), ("corr_cnt", 9), ("mask", 384),
]
MODE_CODES = {"cyclic": 0, "squaring": 1, "hybrid": 2}


def bank_desc(code, settings, gf_m):
    """Descriptor of a valid bank as the register block derives it."""
    return cs.pack(HBANK_DESC, dict(
        limit=list(settings.limits), metric=[v & 0xFF for v in settings.table],
        step_limit=settings.step_limit, bias=settings.bias & 0xFFFF, delta_t=settings.delta_t,
        seqs=settings.sequences, mode=MODE_CODES[settings.mode], k=code.k, n=code.n, m=code.m,
        info_bits=code.info_bits, parity_bits=code.parity_bits, word_bits=code.bits,
        syms=-(-code.bits // gf_m)))
