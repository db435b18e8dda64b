from pathlib import Path

TESTS = Path(__file__).resolve().parent / "tests"


def pytest_collection_modifyitems(items):
    # The top-level builds go first and the top-level cases last, so that no worker waits
    # for a build that another worker holds. xdist hands each worker two tests at the start,
    # so every build leads a pair of its own to start on a worker of its own.
    def rank(item):
        if item.path.parent == TESTS:
            return 0 if item.name.startswith("test_build") else 2
        return 1

    items.sort(key=rank)
    builds = [item for item in items if rank(item) == 0]
    rest = items[len(builds):]
    paired = []
    for build in builds:
        paired.append(build)
        if rest:
            paired.append(rest.pop(0))
    items[:] = paired + rest
