import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cf_runner import run_build  # noqa: E402


def test_chien_forney_reduced():
    run_build("reduced", test_module="chien_forney_reduced_tb")
