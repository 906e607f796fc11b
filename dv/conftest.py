"""Collect only the pytest wrappers of the testbenches, longest first."""

import inspect
import os
import resource
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent / "common"))

# Run seconds of the slow tests, per node prefix (the first matching row counts), from the
# pytest durations of earlier full runs on a loaded machine. The commit time-out and stress
# rows are those of a run on the lmb_top model with every signal public, scaled by the
# 0.64 that the model with its ports alone takes. make test builds every model before the
# runs, so the order follows the runs alone. Under --dist load with --maxschedchunk 1 the
# longest tests start first and the short ones fill in at the end.
SECONDS = [
    ("dv/top/test_scrub.py::test_scrub[scrub_pending_write", 623),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_timeout_rate]", 420),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_timeout_retire]", 420),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_timeout_register_reset]", 420),
    ("dv/top/test_stress.py", 180),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_read_bandwidth_admission_rate]", 85),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_read_bandwidth_admission_rate]", 85),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_mix_bandwidth]", 80),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_mix_bandwidth]", 80),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_read_bandwidth]", 78),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_read_bandwidth]", 78),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_random_mix_closed]", 55),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_random_mix_open]", 55),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_random_mix_idle]", 55),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_random_mix_other_timing]", 55),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_random_mix_closed]", 55),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_random_mix_open]", 55),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_random_mix_idle]", 55),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_random_mix_other_timing]", 55),
    ("dv/unit/sched/test_sched.py", 20),
    ("dv/top/test_scrub.py::test_scrub[scrub_walk", 279),
    ("dv/top/test_scrub.py::test_scrub[scrub_correct", 230),
    ("dv/top/test_maint.py::test_maint[self_refresh", 229),
    ("dv/top/test_scrub.py::test_scrub[scrub_uncorrectable", 214),
    ("dv/unit/timing/test_timing.py::test_timing", 172),
    ("dv/top/test_reconfig.py::test_reconfig[4-refresh_rate_load]", 140),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_register_reset]", 140),
    ("dv/unit/refresh/test_refresh.py::test_refresh[sleep]", 127),
    ("dv/top/test_reconfig.py::test_reconfig[4-power_settings_load]", 127),
    ("dv/top/test_ecc_random.py::test_ecc_random[ecc_random_scrub", 120),
    ("dv/top/test_reconfig.py::test_reconfig[4-swap_read_load]", 95),
    ("dv/top/test_reconfig.py::test_reconfig[4-swap_mix_load]", 94),
    ("dv/unit/queues/test_queues.py::test_queues", 95),
    ("dv/top/test_review.py::test_review[3-review_commit_register_reset]", 78),
    ("dv/top/test_apb.py", 75),
    ("dv/unit/refresh/test_refresh.py::test_refresh[modes]", 74),
    ("dv/unit/refresh/test_refresh.py::test_refresh[refresh]", 74),
    ("dv/unit/rdret/test_rdret.py::test_rdret", 68),
    ("dv/top/test_maint.py::test_maint[power_down", 65),
    ("dv/top/test_reconfig.py", 60),
    ("dv/unit/formal_twins/test_cfg_twins.py", 50),
    ("dv/top/test_ecc_random.py::test_ecc_random[ecc_random_host", 47),
    ("dv/top/test_scrub.py", 46),
    ("dv/top/test_data.py::test_random_data_backpressure", 47),
    ("dv/top/test_maint.py", 45),
    ("dv/top/test_top_sched.py", 43),
    ("dv/unit/cfg/test_cfg.py", 42),
    ("dv/top/test_ecc_random.py", 42),
    ("dv/top/test_review.py", 40),
    ("dv/top/test_perf.py", 36),
    ("dv/top/test_reset.py", 34),
    ("dv/top/test_order.py", 27),
    ("dv/unit/formal_twins/test_link_twins.py", 26),
    ("dv/top/test_top_link.py", 26),
    ("dv/unit/timing/test_timing.py::test_timing_illegal_stream", 25),
    ("dv/top/test_data.py", 23),
    ("dv/unit/wdata", 20),
    ("dv/top/test_format.py", 20),
    ("dv/top/test_ecc.py", 18),
]
# A node in no row: a testbench run is assumed to be short, a plain Python test shorter
DEFAULT_SECONDS = 10

# Models with the longest builds, which the build pass starts first. Every top-level test
# runs on the one lmb_top model of run_top, so one of them builds it for all.
BUILD_FIRST = ["dv/top/", "dv/unit/timing", "dv/unit/sched", "dv/unit/queues", "dv/unit/rdret",
               "dv/unit/admit", "dv/unit/refresh", "dv/unit/cfg", "dv/unit/wdata"]


# Seeds that CI runs, per test and leading parameters: the first this many of the test's cases
# with those parameters, in the order of its seed file. The later seeds carry the regress mark
# and run only when LMB_REGRESS is set (make regress), so every test keeps its first seed in CI.
CI_SEEDS = [
    ("dv/top/test_stress.py::test_stress", (), 2),
    ("dv/top/test_ecc_random.py::test_ecc_random", ("ecc_random_host",), 2),
    ("dv/top/test_ecc_random.py::test_ecc_random", ("ecc_random_scrub",), 1),
]
REGRESS = bool(os.environ.get("LMB_REGRESS"))


def pytest_configure(config):
    config.addinivalue_line("markers", "regress: a seed that only make regress runs (dv/conftest.py, CI_SEEDS)")


def pytest_pycollect_makeitem(collector, name, obj):
    # cocotb tests run inside the simulator, never as pytest items
    if inspect.iscoroutinefunction(obj) or type(obj).__module__.startswith("cocotb"):
        return []
    return None


def expected_seconds(nodeid):
    for prefix, seconds in SECONDS:
        # a whole name only: test_timing is not a prefix of test_timing_column_pair
        if nodeid.startswith(prefix) and nodeid[len(prefix):len(prefix) + 1] in ("", "/", ":", "[", "-"):
            return seconds
    return DEFAULT_SECONDS if nodeid.startswith(("dv/top/", "dv/unit/")) else 1


def builds_a_model(item):
    source = Path(str(item.fspath)).read_text()
    return "run_sim(" in source or "run_top(" in source


def build_key(item):
    """One key per model: the top level shares one, and the parametrized cases of a unit
    test function share their function's."""
    if item.nodeid.startswith("dv/top/"):
        return "dv/top/"
    return item.nodeid.split("::")[0] + "::" + getattr(item, "originalname", item.name)


def build_rank(item):
    for position, prefix in enumerate(BUILD_FIRST):
        if item.nodeid.startswith(prefix):
            return position
    return len(BUILD_FIRST)


def case_values(value):
    return tuple(value.values) if hasattr(value, "values") else value if isinstance(value, tuple) else (value,)


def seed_position(item, leading):
    """Position of the item among the cases of its parametrized seed list that begin with the
    leading values, or None if it has no such list. It counts over the whole list, so a run
    of a few selected nodes marks them as a full run would."""
    callspec = getattr(item, "callspec", None)
    for mark in item.iter_markers("parametrize") if callspec else ():
        names = mark.args[0].split(",") if isinstance(mark.args[0], str) else list(mark.args[0])
        names = [name.strip() for name in names]
        if "seed" not in names:
            continue
        cases = [case_values(value) for value in mark.args[1]]
        own = cases[callspec.indices[names[0]]]
        if own[:len(leading)] != leading:
            return None
        return sum(1 for case in cases[:callspec.indices[names[0]]] if case[:len(leading)] == leading)
    return None


def mark_regress(config, items):
    """Mark the seeds past each test's CI share, and leave them out unless LMB_REGRESS is set."""
    for item in items:
        for function, leading, kept in CI_SEEDS:
            if item.nodeid.split("[")[0] != function:
                continue
            position = seed_position(item, leading)
            if position is not None and position >= kept:
                item.add_marker(pytest.mark.regress)
    if REGRESS:
        return
    dropped = [item for item in items if item.get_closest_marker("regress")]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = [item for item in items if not item.get_closest_marker("regress")]


def pytest_collection_modifyitems(session, config, items):
    mark_regress(config, items)

    # Every xdist worker must collect the same order, and sort is stable
    if not os.environ.get("LMB_BUILD_ONLY"):
        items.sort(key=lambda item: -expected_seconds(item.nodeid))
        return

    # Build pass: one test per model, the longest builds first
    kept, dropped, keys = [], [], set()
    for item in items:
        key = build_key(item)
        if key in keys or not builds_a_model(item):
            dropped.append(item)
        else:
            keys.add(key)
            kept.append(item)
    if dropped:
        config.hook.pytest_deselected(items=dropped)
    items[:] = sorted(kept, key=build_rank)


def cpu_seconds():
    """User and system seconds of this process and of every child it has waited for, which
    takes in the simulator and the compilers that a test runs."""
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_call(item):
    start = cpu_seconds()
    yield
    item.lmb_cpu = cpu_seconds() - start


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    if call.when == "call":
        outcome.get_result().lmb_cpu = getattr(item, "lmb_cpu", 0.0)


def pytest_runtest_logreport(report):
    # One outcome file per node with its run seconds and CPU seconds, so that the
    # planted-fault runs beside make test can take their unchanged-tree result and time from
    # it instead of running the test again
    results = os.environ.get("LMB_RESULTS")
    if not results or os.environ.get("LMB_BUILD_ONLY"):
        return
    if report.when == "call" or (report.when == "setup" and not report.passed):
        if hasattr(report, "wasxfail"):
            outcome = "xfailed" if report.skipped else "xpassed"
        else:
            outcome = report.outcome
        folder = Path(results)
        folder.mkdir(parents=True, exist_ok=True)
        cpu = getattr(report, "lmb_cpu", 0.0)
        (folder / result_name(report.nodeid)).write_text(f"{outcome} {report.duration:.1f} {cpu:.1f}\n")


def result_name(nodeid):
    return "".join(char if char.isalnum() or char in "._-[]" else "_" for char in nodeid) + ".txt"
