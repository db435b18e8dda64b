from bm_cfg import run_bm


def test_bm_other_poly():
    run_bm("other_poly")
