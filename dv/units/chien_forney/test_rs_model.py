import random
import sys
from pathlib import Path

import galois
import pytest
import reedsolo

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from rs_model import RsField  # noqa: E402


@pytest.mark.parametrize("m,poly_index,fcr", [(10, 0, 1), (8, 0, 1), (8, 1, 0)])
def test_decode_matches_reedsolo(m, poly_index, fcr):
    poly = int(list(galois.primitive_polys(2, m))[poly_index])
    field = RsField(m, poly, fcr)
    rng = random.Random(m * 10 + poly_index)
    for t in (1, 7, 16):
        codec = reedsolo.RSCodec(nsym=2 * t, nsize=field.order, fcr=fcr, prim=poly, generator=2,
                                 c_exp=m)
        for _ in range(6):
            n = rng.randint(11 * 16, field.order)
            message = [rng.randrange(field.order + 1) for _ in range(n - 2 * t)]
            codeword = list(codec.encode(message))
            assert field.is_codeword(dict(enumerate(codeword)), n, t)
            errors = {o: rng.randrange(1, field.order + 1)
                      for o in rng.sample(range(n), rng.randint(0, t))}
            received = list(codeword)
            for offset, value in errors.items():
                received[offset] ^= value
            assert list(codec.decode(received)[1]) == codeword
            lam, omega, length = field.key_equation(field.syndromes(errors, n, t), t)
            assert field.decode(lam, omega, length, t, n) == sorted(errors.items())
