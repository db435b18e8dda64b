import pytest

from ers_queue_cfg import CONFIGS, run_ers_queue


@pytest.mark.parametrize("name", list(CONFIGS))
def test_ers_queue(name):
    run_ers_queue(name)
