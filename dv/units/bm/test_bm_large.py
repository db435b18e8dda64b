from bm_cfg import run_bm


def test_bm_large():
    run_bm("large")
