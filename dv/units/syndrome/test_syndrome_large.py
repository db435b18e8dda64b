from syndrome_cfg import run_syndrome


def test_syndrome_large():
    run_syndrome("large")
