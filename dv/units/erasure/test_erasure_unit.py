import pytest

from erasure_cfg import run_erasure


@pytest.mark.parametrize("name", ["large", "small", "reduced"])
def test_erasure_unit(name):
    run_erasure(name)
