from syndrome_cfg import run_syndrome


def test_syndrome_other_poly():
    run_syndrome("other_poly")
