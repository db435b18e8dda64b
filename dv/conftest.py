from pathlib import Path

TESTS = Path(__file__).resolve().parent / "tests"


def pytest_collection_modifyitems(items):
    # The top-level builds go first and the top-level cases last, so that with one test
    # handed out at a time no worker waits for a build that another worker holds.
    def rank(item):
        if item.path.parent == TESTS:
            return 0 if item.name.startswith("test_build") else 2
        return 1

    items.sort(key=rank)
