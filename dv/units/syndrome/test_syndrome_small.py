from syndrome_cfg import run_syndrome


def test_syndrome_small():
    run_syndrome("small")
