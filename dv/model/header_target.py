import argparse
import os
import sys
import time
from pathlib import Path

BUILD = Path(__file__).resolve().parents[2] / "build" / "header"
os.environ.setdefault("NUMBA_CACHE_DIR", str(BUILD / "numba"))

import numpy as np

from crs_model.header import FLAGS, check_settings, decode_batch, extension_budget
from crs_model.header_bench import (CODE, EBNO_DB, SEED, TARGET, TARGET_AGREEMENT,
                                    WORDS, agreement, header_words, reference)
from crs_model.header_codes import header_code


def grouped(values, m):
    text = "".join(str(int(v)) for v in values)
    return " ".join(text[i:i + m] for i in range(0, len(text), m))


def main():
    parser = argparse.ArgumentParser(description="header decoder agreement with exact ML")
    parser.add_argument("--words", type=int, default=WORDS)
    parser.add_argument("--misses", type=Path, default=BUILD / "misses.txt")
    args = parser.parse_args()

    code = header_code(*CODE)
    errors = check_settings(TARGET, code)
    if errors:
        print("header target: illegal bank: " + "; ".join(errors))
        return 2

    start = time.time()
    sent, levels = header_words(code, args.words)
    ml = reference(code, levels)
    ml_time = time.time() - start
    start = time.time()
    out = decode_batch(code, levels, TARGET)
    search_time = time.time() - start
    agree, costs = agreement(code, out["word"], ml)
    exact = (out["word"] == ml["word"]).all(axis=1)
    misses = np.flatnonzero(~agree)

    args.misses.parent.mkdir(parents=True, exist_ok=True)
    with args.misses.open("w") as handle:
        handle.write(f"# RS{CODE} at {EBNO_DB} dB, {args.words} words, seed {SEED}\n")
        handle.write("# index flag sequence permutation metric cost ml_cost ml_ties sent_is_ml\n")
        handle.write("#   received levels / decoded / ML word, one group per symbol\n")
        for index in misses:
            handle.write(
                f"{index} {FLAGS[out['flag'][index]]} {out['sequence'][index]} "
                f"{out['permutation'][index]} {out['metric'][index]} {costs[index]} "
                f"{ml['cost'][index]} {ml['ties'][index]} "
                f"{int((ml['word'][index] == sent[index]).all())}\n"
                f"  received {grouped(levels[index], code.m)}\n"
                f"  decoded  {grouped(out['word'][index], code.m)}\n"
                f"  ml       {grouped(ml['word'][index], code.m)}\n")

    flags = np.bincount(out["flag"], minlength=len(FLAGS))
    searched = out["flag"] != 0
    print(f"bank: Y={TARGET.sequences} L={TARGET.limits[0]} dT={TARGET.delta_t} B={TARGET.bias} "
          f"S={TARGET.step_limit} P={extension_budget(TARGET, code.info_bits)} "
          f"table={TARGET.table} mode={TARGET.mode}")
    print("flags: " + ", ".join(f"{name} {count}" for name, count in zip(FLAGS, flags)))
    print(f"cycles: mean {out['cycles'][searched].mean():.1f}, max {out['cycles'].max()}; "
          f"extensions per word: mean {out['extensions'].sum(axis=1)[searched].mean():.0f}, "
          f"max {out['extensions'].sum(axis=1).max()}")
    print(f"ML: {int((ml['ties'] > 1).sum())} words with tied optima, "
          f"{int(exact.sum())} decoded words identical to the ML word")
    print(f"time: ML {ml_time:.1f} s, search {search_time:.1f} s; "
          f"{len(misses)} misses listed in {args.misses.name}")
    percent = agree.mean() * 100
    print(f"header target: agreement {percent:.2f}% on {args.words} words "
          f"(target {TARGET_AGREEMENT:g}%)")
    return 0 if percent >= TARGET_AGREEMENT else 1


if __name__ == "__main__":
    sys.exit(main())
