import json
import os
import random

import cocotb
import galois
import numpy as np
from cocotb.triggers import Timer

CFG = json.loads(os.environ["CRS_GF_MUL_CFG"])
M = CFG["GF_M"]
GF = galois.GF(1 << M, irreducible_poly=CFG["GF_POLY"])


@cocotb.test()
async def products(dut):
    """Every pair for GF(2^8), every a against random b for larger fields, against galois."""
    rng = random.Random(CFG["SEED"])
    size = 1 << M
    if M <= 8:
        a = np.repeat(np.arange(size), size)
        b = np.tile(np.arange(size), size)
    else:
        a = np.repeat(np.arange(size), 48)
        b = np.array([rng.randrange(size) for _ in range(len(a))])
    want = GF(a) * GF(b)
    errors = []
    for x, y, z in zip(a.tolist(), b.tolist(), want.tolist()):
        dut.in_a.value = x
        dut.in_b.value = y
        await Timer(1, unit="ns")
        got = int(dut.out_product.value)
        if got != z:
            errors.append(f"{x:#x} * {y:#x} = {got:#x}, expected {z:#x}")
    for line in errors[:5]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} wrong products of {len(a)}"
    dut._log.info(f"{len(a)} products checked")
