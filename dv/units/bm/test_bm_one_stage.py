from bm_cfg import run_bm


def test_bm_one_stage():
    run_bm("one_stage")
