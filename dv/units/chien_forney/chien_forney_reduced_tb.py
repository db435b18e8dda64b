import os
import random

import cocotb

from cf_stream import Cases, Stream
from chien_forney_tb import (BEAT_SYMS, FIELD, RESULT_SPACING, errata_codeword, fill_errors, finish,
                             n_min, new_block)

T_LIMIT = int(os.environ["CF_T_LIMIT"])
REPLAY_LATENCY = int(os.environ["CF_REPLAY_LATENCY"])
# the unit's layout build replays early, so its results come after the syndromes and a fast BM
RESULT_LATENCY_MIN = 6 + 11

# The last result of a block must come 8 cycles before its start row is replayed, when the
# start values of the block have reached the head. One row more is kept as a margin.
RESULT_ROW_MAX = REPLAY_LATENCY - 9


def n_limit(depth):
    """Longest codeword of a block of this depth whose last result comes in time from any lane."""
    rows = RESULT_ROW_MAX - RESULT_LATENCY_MIN - RESULT_SPACING * (depth - 1)
    return (rows * BEAT_SYMS - (BEAT_SYMS - 1)) // depth


def check_schedule(stream):
    """Result times as run_stream sets them, each block's last one against its start row."""
    when = None
    for cw in stream.normal:
        when = cw.end + RESULT_LATENCY_MIN if when is None else max(cw.end + RESULT_LATENCY_MIN,
                                                                    when + RESULT_SPACING)
        if cw.slot == cw.depth - 1:
            assert when - cw.start <= RESULT_ROW_MAX, f"block at row {cw.start} ends too late"


@cocotb.test()
async def reduced_traffic(dut):
    """Blocks that fit the replay latency, t up to T_LIMIT, some with erasures, back to back."""
    rng = random.Random(11)
    cases = Cases(FIELD, rng)
    stream = Stream(BEAT_SYMS, rng)
    depths = [depth for depth in (1, 2, 4) if n_limit(depth) >= n_min()]
    dut._log.info("block depths %s, t up to %d", depths, T_LIMIT)
    for index in range(48):
        depth = rng.choice(depths)
        n = rng.choice([n_min(), rng.randint(n_min(), n_limit(depth))])
        cws = new_block(rng, depth, n=n, t=rng.randint(1, T_LIMIT))
        for cw in cws:
            if rng.random() < 0.3:
                rho = rng.randint(1, 2 * cw.t)
                nu = (2 * cw.t - rho) // 2 + (rng.random() < 0.2)
                errata_codeword(cases, rng, cw, rho, nu, "errata", marked_correct=rng.randint(0, 1))
            else:
                fill_errors(cases, rng, cw)
        stream.block(cws, "split" if index % 4 else "row", lane=rng.randrange(BEAT_SYMS))
        if rng.random() < 0.15:
            stream.idle(rng.randint(1, 12))
    check_schedule(stream)
    dut._log.info("%d codewords", len(stream.normal))
    await finish(dut, stream, RESULT_LATENCY_MIN)
