from pathlib import Path

TESTS = Path(__file__).resolve().parent / "tests"

# seconds of the longest items on one of two workers, so that they start first
SECONDS = {
    "test_top.py::test_build[large]": 700,
    "test_top.py::test_build[small]": 550,
    "test_top_header.py::test_large_target_words": 600,
    "test_chase_engine.py::test_chase[large]": 450,
    "test_encoder.py::test_encoder[large]": 130,
}


def pytest_collection_modifyitems(items):
    # The top-level builds go first and the rest longest first. xdist hands each worker two items
    # at the start, so each build is paired with a long unit item, and the shorter build gets the
    # longer partner, so that no worker waits for a build that the other worker holds.
    def seconds(item):
        return SECONDS.get(f"{item.path.name}::{item.name}", 0)

    builds = [item for item in items if item.path.parent == TESTS and item.name.startswith("test_build")]
    builds.sort(key=seconds, reverse=True)
    rest = sorted((item for item in items if item not in builds), key=seconds, reverse=True)
    partners = [item for item in rest if item.path.parent != TESTS][:len(builds)]
    rest = [item for item in rest if item not in partners]
    items[:] = [item for pair in zip(builds, reversed(partners)) for item in pair] + rest
