import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cf_runner import run_build  # noqa: E402


def test_chien_forney_small_alt():
    run_build("small_alt")
