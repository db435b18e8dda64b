import pytest

from erasure_cfg import CONFIGS, elaborate, run_erasure


@pytest.mark.parametrize("name", ["large", "small", "reduced"])
def test_erasure_unit(name):
    run_erasure(name)


# parameters that break one rule each, from the reduced configuration
REFUSED = {
    "odd_parity": dict(PAR=7),
    "parity_above_t_max": dict(PAR=34, STAGES=4),
    "slots_below_parity": dict(ITER_PER_STAGE=8),
    "iterations_below_latency": dict(PAR=2, ITER_PER_STAGE=2, STAGES=2),
}


@pytest.mark.parametrize("rule", sorted(REFUSED))
def test_erasure_refused(rule):
    params = dict(CONFIGS["reduced"], CTX_W=1, **REFUSED[rule])
    params.pop("FCR")
    code, output = elaborate(params)
    assert code != 0, f"{rule}: {params} elaborates"
    assert "crs_erasure: unsupported PAR, STAGES or ITER_PER_STAGE" in output, output
