"""Collect only the pytest wrappers of the testbenches, longest first."""

import inspect
import os
import resource
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent / "common"))

from lmb_run_times import expected_seconds  # noqa: E402

# Models with the longest builds, which the build pass starts first, in the order of their
# CPU seconds in a make ci on two cores (lmb_top about 1,300, the scheduler's two models
# 600 to 1,100, the timing unit's two 400 each, every other model under 200). The top-level
# tests run on the one lmb_top model of run_top, so one of them builds it for all, and a file
# that names another lmb_top in TOP_MODEL builds that one.
BUILD_FIRST = ["dv/top/", "dv/unit/sched/test_sched.py::test_sched_rtl_timing", "dv/unit/sched",
               "dv/unit/timing", "dv/unit/admit", "dv/unit/queues", "dv/unit/rdret",
               "dv/unit/formal_twins/test_cfg_twins", "dv/unit/refresh", "dv/unit/cfg"]


# Seeds that CI runs, per test and leading parameters: the first this many of the test's cases
# with those parameters, in the order of its seed file. The later seeds carry the regress mark
# and run only when LMB_REGRESS is set (make regress), so every test keeps its first seed in CI.
CI_SEEDS = [
    ("dv/top/test_stress.py::test_stress", (), 2),
    ("dv/top/test_ecc_random.py::test_ecc_random", ("ecc_random_host",), 2),
    ("dv/top/test_ecc_random.py::test_ecc_random", ("ecc_random_scrub",), 1),
    ("dv/top/test_ecc_count_resets.py::test_ecc_count_resets", ("ecc_counts_written",), 1),
    ("dv/top/test_ecc_count_resets.py::test_ecc_count_resets", ("ecc_counts_register_reset",), 1),
    ("dv/top/test_ecc_count_resets.py::test_ecc_count_resets", ("ecc_counts_mem_reset",), 1),
    ("dv/top/test_ecc_count_resets.py::test_ecc_count_resets", ("ecc_counts_link_reset",), 1),
]
REGRESS = bool(os.environ.get("LMB_REGRESS"))


def pytest_configure(config):
    config.addinivalue_line("markers", "regress: a seed that only make regress runs (dv/conftest.py, CI_SEEDS)")


def pytest_pycollect_makeitem(collector, name, obj):
    # cocotb tests run inside the simulator, never as pytest items
    if inspect.iscoroutinefunction(obj) or type(obj).__module__.startswith("cocotb"):
        return []
    return None


def builds_a_model(item):
    source = Path(str(item.fspath)).read_text()
    return "run_sim(" in source or "run_top(" in source


def build_key(item):
    """One key per model: the top level shares one, a test file of the top level that names a
    model of its own in TOP_MODEL has that one, and the parametrized cases of a unit test
    function share their function's."""
    if item.nodeid.startswith("dv/top/"):
        return "dv/top/" + getattr(item.module, "TOP_MODEL", "")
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


# Exceptions of lmb_runner for a run that a bound ended
STOPS = ("CpuBoundExceeded", "SimBoundExceeded")


# Outermost, so that it sees the report after the xfail plugin has made it
@pytest.hookimpl(hookwrapper=True, tryfirst=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    report = outcome.get_result()
    if call.when == "call":
        report.lmb_cpu = getattr(item, "lmb_cpu", 0.0)

    # A simulation stopped at its CPU bound or a cocotb test at its simulated-time bound
    # (lmb_runner) proves nothing about the design, so it fails an expected failure too
    stopped = call.excinfo is not None and call.excinfo.typename in STOPS
    if stopped and hasattr(report, "wasxfail"):
        del report.wasxfail
        report.outcome = "failed"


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
        # Written under a name of this process and then renamed, because the planted-fault
        # runs read the file while make test runs, and under xdist the worker and the
        # controller both write it
        final = folder / result_name(report.nodeid)
        partial = folder / f".{final.name}.{os.getpid()}.part"
        partial.write_text(f"{outcome} {report.duration:.1f} {cpu:.1f}\n")
        os.replace(partial, final)


def result_name(nodeid):
    return "".join(char if char.isalnum() or char in "._-[]" else "_" for char in nodeid) + ".txt"
