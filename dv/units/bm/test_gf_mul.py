import pytest

from bm_cfg import run_gf_mul


@pytest.mark.parametrize("name", ["large", "small"])
def test_gf_mul(name):
    run_gf_mul(name)
