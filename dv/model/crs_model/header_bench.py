import numpy as np

from . import channel
from .header import HeaderSettings
from .header_codes import header_code, split_levels
from .header_ml import cost, ml_decode, reliability

CODE = (15, 9)
EBNO_DB = 4.0
WORDS = 20000
SEED = 20240915
TARGET_AGREEMENT = 97.0

CORRELATION = (0, -1, 0, -3, 0, -5, 0, -7)

TARGET = HeaderSettings.uniform(16, 256, delta_t=4, bias=-3, table=CORRELATION)


def header_words(code=None, words=WORDS, ebno_db=EBNO_DB, seed=SEED):
    """Random messages, encoded, sent antipodal over AWGN and quantized to 8 levels."""
    if code is None:
        code = header_code(*CODE)
    rng = np.random.default_rng(seed)
    sent = code.encode(rng.integers(0, 2, (words, code.info_bits)))
    _, levels = channel.awgn_levels(sent, ebno_db, rng, rate=code.k / code.n)
    return sent, levels


def reference(code, levels):
    ml = ml_decode(code, levels)
    hard, confidence = split_levels(levels)
    ml["hard"] = hard
    ml["weights"] = reliability(confidence)
    return ml


def agreement(code, words, ml):
    """A decoded word agrees when it is a codeword with the ML discrepancy."""
    costs = cost(words, ml["hard"], ml["weights"])
    return code.is_codeword(words) & (costs == ml["cost"]), costs
