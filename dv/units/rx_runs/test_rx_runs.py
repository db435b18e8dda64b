import pytest

from rx_runs_cfg import run_rx_runs


@pytest.mark.parametrize("name", ["large", "small", "reduced"])
def test_rx_runs(name):
    run_rx_runs(name)
