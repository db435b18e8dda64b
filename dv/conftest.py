import os
from pathlib import Path

TESTS = Path(__file__).resolve().parent / "tests"

# CPU seconds of the longest items in make test, so that they start first
SECONDS = {
    "test_top.py::test_build[large]": 650,
    "test_top.py::test_build[small]": 430,
    "test_chase_engine.py::test_chase[large]": 320,
    "test_chase_engine.py::test_chase[small]": 150,
    "test_chase_engine.py::test_chase[small_alt]": 90,
    "test_encoder.py::test_encoder[large]": 110,
    "test_encoder.py::test_encoder[small]": 95,
    "test_syndrome_large.py::test_syndrome_large": 85,
    "test_chien_forney_large.py::test_chien_forney_large": 110,
    "test_encoder.py::test_encoder[other_poly]": 80,
    "test_syndrome_other_poly.py::test_syndrome_other_poly": 80,
    "test_hdr_dec.py::test_hdr_dec[large]": 75,
    "test_syndrome_small.py::test_syndrome_small": 70,
    "test_lrs_select.py::test_lrs_select[large]": 60,
    "test_chien_forney_small_alt.py::test_chien_forney_small_alt": 75,
    "test_hdr_dec.py::test_hdr_dec[small]": 60,
    "test_lrs_select.py::test_lrs_select[small]": 55,
    "test_chien_forney_small.py::test_chien_forney_small": 70,
    "test_top_header.py::test_large_target_words": 50,
    "test_top_limits.py::test_build[reduced]": 70,
    "test_hdr_dec.py::test_hdr_dec[deadline]": 50,
    "test_bm_large.py::test_bm_large": 40,
    "test_key_equation.py::test_key_equation[large]": 50,
    "test_key_equation.py::test_key_equation[small]": 45,
    "test_key_equation.py::test_key_equation[reduced]": 25,
    "test_erasure_unit.py::test_erasure_unit[large]": 30,
    "test_erasure_unit.py::test_erasure_unit[small]": 30,
    "test_erasure_unit.py::test_erasure_unit[reduced]": 25,
    "test_ers_queue.py::test_ers_queue[large]": 10,
    "test_ers_queue.py::test_ers_queue[reduced]": 8,
    "test_rx_marks.py::test_rx_marks[large]": 15,
    "test_rx_marks.py::test_rx_marks[small]": 14,
    "test_rx_marks.py::test_rx_marks[reduced]": 14,
    "test_rx_runs.py::test_rx_runs[large]": 75,
    "test_rx_runs.py::test_rx_runs[small]": 45,
    "test_rx_runs.py::test_rx_runs[reduced]": 15,
    "test_rx_front.py::test_rx_front[large]": 60,
    "test_rx_front.py::test_rx_front[small]": 45,
    "test_rx_front.py::test_rx_front[reduced]": 22,
    "test_chien_errata.py::test_chien_errata[large]": 60,
    "test_chien_errata.py::test_chien_errata[small]": 55,
    "test_chien_errata.py::test_chien_errata[alt]": 45,
    "test_bm_other_poly.py::test_bm_other_poly": 35,
    "test_bm_small.py::test_bm_small": 35,
    "test_bm_one_stage.py::test_bm_one_stage": 35,
    "test_top_chase.py::test_large_target_1023": 30,
    "test_top_chase.py::test_large_corners": 30,
    "test_top_erasure.py::test_large_target2_erasures": 20,
    "test_top_erasure.py::test_large_block_lock_erasures": 20,
    "test_top_erasure.py::test_large_target1_erasures": 10,
    "test_top_erasure.py::test_small_target2_erasures": 15,
    "test_top_erasure.py::test_small_target1_erasures": 8,
    "test_chase_win_ers.py::test_chase_win_ers[large-errors_only]": 60,
    "test_chase_win_ers.py::test_chase_win_ers[large-with_erasures]": 60,
    "test_chase_win_ers.py::test_chase_win_ers[small-errors_only]": 20,
    "test_chase_win_ers.py::test_chase_win_ers[small-with_erasures]": 20,
    "test_chase_win_ers.py::test_chase_win_ers[small_alt-errors_only]": 20,
    "test_chase_win_ers.py::test_chase_win_ers[small_alt-with_erasures]": 20,
    "test_chase_win_ers.py::test_chase_win_ers[reduced-errors_only]": 10,
    "test_chase_win_ers.py::test_chase_win_ers[reduced-with_erasures]": 10,
    "test_top.py::test_small_bank_in_use_abort": 15,
    "test_top_limits.py::test_reduced_limit_above_contexts": 10,
}


def seconds(item):
    # an unlisted unit bench builds its own bench, so it is placed ahead of the short items
    if "units" in item.path.parts:
        default = 15
    elif item.path.parent == TESTS:
        default = 8
    else:
        default = 0
    return SECONDS.get(f"{item.path.name}::{item.name}", default)


def pytest_collection_modifyitems(items):
    # xdist hands each worker two items at the start and one more whenever an item ends, so
    # the order is planned by playing that out. The top-level builds start first, and every
    # later slot takes the longest item whose top-level build is done by then, so that no
    # worker waits on the lock of a build that another worker holds.
    workers = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "1"))
    builds = {}
    for item in items:
        if item.path.parent == TESTS and item.name.startswith("test_build["):
            builds[item.name[len("test_build["):-1]] = item

    def build_of(item):
        words = item.name.split("_")
        if item.path.parent != TESTS or item in builds.values() or len(words) < 2:
            return None
        return builds.get(words[1])

    def ready(item):
        # a build not yet placed counts as never done
        return finish.get(build_of(item), float("inf")) if build_of(item) is not None else 0

    pending = sorted((item for item in items if item not in builds.values()), key=seconds,
                     reverse=True)
    waiting = sorted(builds.values(), key=seconds, reverse=True)
    queues = [[] for _ in range(workers)]
    finish = {}
    first = [[] for _ in range(workers)]
    order = []

    def place(worker, item):
        start = queues[worker][-1] if queues[worker] else 0
        if build_of(item) is not None and build_of(item) in finish:
            start = max(start, finish[build_of(item)])
        finish[item] = start + seconds(item)
        queues[worker].append(finish[item])
        if len(first[worker]) < 2:
            first[worker].append(item)
        else:
            order.append(item)

    def choose(start):
        for item in pending:
            if ready(item) <= start:
                return item
        return min(pending, key=ready)

    def take(worker, builds_first=True):
        start = queues[worker][-1] if queues[worker] else 0
        if waiting and builds_first:
            item = waiting.pop(0)
        else:
            item = choose(start)
            pending.remove(item)
        place(worker, item)

    # Each worker starts with a build while any is left and with one other item, which waits
    # for the first. The longest of these go to the workers whose first item ends soonest.
    for worker in range(workers):
        if waiting or pending:
            take(worker, builds_first=True)
    for worker in sorted(range(workers), key=lambda index: queues[index][-1] if queues[index] else 0):
        if waiting or pending:
            take(worker, builds_first=workers == 1 or not pending)

    # a worker asks for its next item when the one before its last ends
    while waiting or pending:
        worker = min(range(workers),
                     key=lambda index: queues[index][-2] if len(queues[index]) > 1 else 0)
        take(worker)
    items[:] = [item for pair in first for item in pair] + order
