from . import channel, chase, erasure, pcs
from .build import CW_GAP_MAX, CW_MIN_CYCLES, LATENCY, PAR_MAX, Build
from .chase import Candidate, ChaseResult, chase_decode
from .profile import Profile
from .regs import RegModel
from .rs import DecodeResult, RsCode
from .rx import RxModel, RxOut
from .tuser import (pack_rx_in_tuser, pack_rx_tdata, pack_rx_tuser, pack_symbols, pack_tx_tuser,
                    unpack_rx_in_tuser, unpack_rx_tdata, unpack_rx_tuser, unpack_symbols,
                    unpack_tx_tuser)
from .tx import TxModel

__all__ = [
    "Build", "Profile", "RsCode", "DecodeResult", "RxModel", "RxOut", "TxModel", "RegModel",
    "pack_rx_tuser", "unpack_rx_tuser", "pack_tx_tuser", "unpack_tx_tuser", "pack_rx_in_tuser",
    "unpack_rx_in_tuser", "pack_rx_tdata", "unpack_rx_tdata", "pack_symbols", "unpack_symbols",
    "channel", "erasure", "pcs", "CW_GAP_MAX", "CW_MIN_CYCLES", "LATENCY", "PAR_MAX",
    "chase", "chase_decode", "ChaseResult", "Candidate",
]
