import subprocess
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent.parent
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from common import runner  # noqa: E402

RELATIONS = {
    "replay": "crs_rsfec_top: CHIEN_REPLAY must cover the span of a block of ILV_LIMIT codewords of "
              "N_MAX symbols plus the solver latency",
    "tags": "crs_rsfec_top: CHIEN_TAGS must cover the codewords in flight from a block start to its "
            "last queue write",
    "picks": "crs_chien_forney: PICKS roots a cycle must take the T_LIMIT roots of a codeword within "
             "CW_MIN_CYCLES",
    "chase_queue": "crs_rsfec_top: CHASE_QUEUE_DEPTH must hold the codewords that wait from their "
                   "syndromes to their hard result",
    "chase_contexts": "crs_rsfec_top: CHASE_CONTEXTS must hold the four failing codewords of the "
                      "Chase guarantee",
}

# the reduced build with the replay that the erasure units need, as the Makefile gives it
REDUCED = dict(runner.REDUCED, CHIEN_REPLAY=80)
# the reduced build opened to 4-way blocks, with the replay, tags and queue that they need
REDUCED_4WAY = dict(REDUCED, ILV_LIMIT=4, CHIEN_REPLAY=168, CHIEN_TAGS=16, CHASE_QUEUE_DEPTH=32)
# t up to 12, with the replay that its solver, erasure unit and evaluator need
REDUCED_T12 = dict(REDUCED, T_LIMIT=12, CHIEN_REPLAY=120, CHIEN_PICKS=2)

# a build that elaborates, and the one parameter that breaks the relation
CASES = {
    "replay": (REDUCED, dict(ILV_LIMIT=2)),
    "tags": (REDUCED_4WAY, dict(CHIEN_TAGS=8)),
    "picks": (REDUCED_T12, dict(CHIEN_PICKS=1)),
    "chase_queue": (REDUCED, dict(CHASE_QUEUE_DEPTH=4)),
    "chase_contexts": (REDUCED, dict(CHASE_CONTEXTS=2)),
}


def elaborate(parameters):
    command = ["slang", "--quiet", "--top", "crs_rsfec_top", "-f", str(runner.rtl("rtl/crs_rsfec.f"))]
    command += [f"-G{name}={value}" for name, value in parameters.items()]
    return subprocess.run(command, cwd=runner.RTL_ROOT, capture_output=True, text=True, timeout=300)


def test_reduced_elaborates():
    result = elaborate(REDUCED)
    assert result.returncode == 0, f"the reduced build stops: {result.stdout}{result.stderr}"


@pytest.mark.parametrize("relation", list(CASES))
def test_relation_stops(relation):
    base, broken = CASES[relation]
    result = elaborate(base)
    assert result.returncode == 0, f"the build before the change stops: {result.stdout}{result.stderr}"

    result = elaborate(dict(base, **broken))
    output = result.stdout + result.stderr
    assert result.returncode != 0, f"{broken} elaborates"
    assert RELATIONS[relation] in output, f"{broken} stops without naming its relation: {output}"
    for other, message in RELATIONS.items():
        if other != relation:
            assert message not in output, f"{broken} also breaks the {other} relation"
