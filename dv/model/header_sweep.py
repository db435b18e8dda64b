import argparse
import os
import sys
import time
from pathlib import Path

BUILD = Path(__file__).resolve().parents[2] / "build" / "header"
os.environ.setdefault("NUMBA_CACHE_DIR", str(BUILD / "numba"))

import numpy as np

from crs_model.header import (FLAGS, STEP_LIMIT, HeaderSettings, check_settings, decode_batch,
                              extension_budget)
from crs_model.header_bench import (CODE, CORRELATION, EBNO_DB, SEED, TARGET, WORDS,
                                    agreement, header_words, reference)
from crs_model.header_codes import header_code

# metric table and its decision rule B
TABLES = {
    "correlation": (CORRELATION, -3),
    "correlation x2": ((0, -2, 0, -6, 0, -10, 0, -14), -6),
    "confidence": ((0, 0, 0, -1, 0, -2, 0, -3), -3),
    "fano x1": ((0, -2, 0, -5, 0, -8, 0, -12), -3),
    "fano x2": ((0, -3, 1, -9, 1, -16, 1, -24), 16),
    "fano x4": ((0, -7, 1, -19, 2, -32, 2, -48), 32),
}


def bank(code, sequences, table, delta_t, bias, mode="hybrid", limit=None,
         step_limit=STEP_LIMIT):
    probe = HeaderSettings(limits=(1,), delta_t=delta_t, bias=bias, table=table,
                           step_limit=step_limit, mode=mode)
    budget = extension_budget(probe, code.info_bits)
    if limit is None:
        limit = min(budget, 4096 // sequences)
    return HeaderSettings.uniform(sequences, limit, delta_t=delta_t, bias=bias, table=table,
                                  step_limit=step_limit, mode=mode)


def plan(code):
    rows = []
    for name, (table, bias) in TABLES.items():
        for delta_t in (1, 2, 4, 8, 16):
            rows.append(("table", name, bank(code, 16, table, delta_t, bias)))
    for bias in (-12, -8, -6, -5, -4, -3, -2, -1, 0):
        rows.append(("bias", "correlation", bank(code, 16, CORRELATION, 4, bias)))
    for bias in (0, 8, 24, 32, 48):
        rows.append(("bias", "fano x2", bank(code, 16, TABLES["fano x2"][0], 8, bias)))
    for sequences in (1, 2, 4, 8, 12, 16):
        for limit in (64, 128, None):
            rows.append(("sequences", "correlation",
                         bank(code, sequences, CORRELATION, 4, -3, limit=limit)))
    rows.append(("sequences", "correlation",
                 HeaderSettings(limits=(282,) * 8 + (230,) * 8, delta_t=4, bias=-3,
                                table=CORRELATION)))
    rows.append(("mode", "correlation", bank(code, 15, CORRELATION, 4, -3, mode="cyclic")))
    rows.append(("mode", "correlation", bank(code, 4, CORRELATION, 4, -3, mode="squaring")))
    rows.append(("mode", "correlation", bank(code, 4, CORRELATION, 4, -3, mode="cyclic")))
    rows.append(("mode", "correlation", bank(code, 4, CORRELATION, 4, -3, mode="hybrid")))
    for step_limit in (190, 380, 570):
        rows.append(("step limit", "correlation",
                     bank(code, 16, CORRELATION, 4, -3, step_limit=step_limit)))
    return rows


def describe(settings):
    limits = sorted(set(settings.limits))
    limit = str(limits[0]) if len(limits) == 1 else "/".join(str(x) for x in limits[::-1])
    return (f"Y={settings.sequences:2d} L={limit:7s} dT={settings.delta_t:2d} "
            f"B={settings.bias:3d} S={settings.step_limit} {settings.mode}")


def main():
    parser = argparse.ArgumentParser(description="header search settings sweep")
    parser.add_argument("--words", type=int, default=WORDS)
    parser.add_argument("--out", type=Path, default=BUILD / "sweep.txt")
    args = parser.parse_args()

    code = header_code(*CODE)
    sent, levels = header_words(code, args.words)
    start = time.time()
    ml = reference(code, levels)
    lines = [
        f"RS{CODE} at {EBNO_DB} dB, {args.words} words, seed {SEED}",
        f"ML: {time.time() - start:.1f} s, ML word differs from the sent word in "
        f"{int((ml['word'] != sent).any(axis=1).sum())}, ties in {int((ml['ties'] > 1).sum())}",
        "",
        f"{'group':10s} {'table':15s} {'settings':48s} {'agree %':>7s} {'valid':>6s} "
        f"{'low':>6s} {'fail':>5s} {'cyc avg':>7s} {'cyc max':>7s} {'ext avg':>7s}",
    ]
    print("\n".join(lines), flush=True)
    for group, name, settings in plan(code) + [("target", "correlation", TARGET)]:
        errors = check_settings(settings, code)
        if errors:
            line = f"{group:10s} {name:15s} {describe(settings):48s} illegal: {errors[0]}"
        else:
            out = decode_batch(code, levels, settings)
            agree, _ = agreement(code, out["word"], ml)
            flags = np.bincount(out["flag"], minlength=len(FLAGS)) / len(levels) * 100
            searched = out["flag"] != 0
            line = (f"{group:10s} {name:15s} {describe(settings):48s} {agree.mean() * 100:7.2f} "
                    f"{flags[1]:6.2f} {flags[2]:6.2f} {flags[3]:5.2f} "
                    f"{out['cycles'][searched].mean():7.1f} {out['cycles'].max():7d} "
                    f"{out['extensions'].sum(axis=1)[searched].mean():7.0f}")
        lines.append(line)
        print(line, flush=True)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
