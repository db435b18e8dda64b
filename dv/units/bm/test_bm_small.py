from bm_cfg import run_bm


def test_bm_small():
    run_bm("small")
