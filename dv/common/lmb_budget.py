"""Simulated-time bound of every cocotb test of the unit and top-level testbenches."""

import os
import warnings
from fnmatch import fnmatchcase
from importlib import import_module
from typing import NamedTuple

from cocotb.regression import Test, TestGenerator
from lmb_sim_times import SIM_US

# Bound of each cocotb test of a unit testbench in microseconds of simulated time, by
# module.test pattern, the first matching row counts. A bound is about three times the
# simulated time of the longest test it covers on the unchanged design, and at least 10 us.
# A test's own shorter timeout stays. A new test module gets a row here.
BOUNDS_US = [
    ("test_admit.*", 30),
    ("test_cfg.*_times_out", 400),
    ("test_cfg.ecc_count*", 500),
    ("test_cfg.slow_rank_within_bound", 400),
    ("test_cfg.register_reset_sweep", 100),
    ("test_cfg.held_answer_behind_copy", 70),
    ("test_cfg.second_reset_early_in_table", 25),
    ("test_cfg.commit_beside_datapath_reset", 30),
    ("test_cfg.*", 10),
    ("test_cfg_evt.*", 10),
    ("test_cfg_resets.*", 100),
    ("test_cfg_regs.*", 10),
    ("test_cfg_twins.*", 250),
    ("test_link.*", 20),
    ("test_link_twins.random_host", 150),
    ("test_link_twins.*", 40),
    ("test_phyif.fastest_writes_every_cwl", 50),
    ("test_phyif.*", 10),
    ("test_pktdec.*", 20),
    ("test_pktdec_abort.*", 10),
    ("test_queues.*", 100),
    ("test_queues_order.*", 20),
    ("test_queues_select.*", 10),
    ("test_rdret.*", 50),
    ("test_rdret_ecc_limit.*", 60),
    ("test_refresh.leave_2x*", 110),
    ("test_refresh.*", 50),
    ("test_sched.*", 120),
    ("test_maint_delay.*", 60),
    ("test_secded.*", 30),
    ("test_timing.*", 10),
    ("test_wdata.*", 70),
    ("lmb_bound_probe.*", 1),
]

# A test of lmb_top may run LMB_SIM_FACTOR times its simulated time in
# dv/common/lmb_sim_times.py, and at least LMB_SIM_FLOOR microseconds. A test without a row
# takes the longest row of its module, and a module without rows the longest row of all.
# LMB_SIM_FACTOR=0 turns the bound of the top-level tests off.
TOP = "lmb_top"
SIM_FACTOR = float(os.environ.get("LMB_SIM_FACTOR", "2"))
SIM_FLOOR_US = float(os.environ.get("LMB_SIM_FLOOR", "20"))

UNITS_NS = {"fs": 1e-6, "ps": 1e-3, "ns": 1.0, "us": 1e3, "ms": 1e6, "sec": 1e9, "s": 1e9}


class Bound(NamedTuple):
    ns: float
    origin: str

    def __str__(self):
        return f"{self.ns / 1000:g} us ({self.origin})"


def top_bound(module, name):
    if SIM_FACTOR <= 0:
        return None
    rows = SIM_US.get(module, {})
    if name in rows:
        measured, of = rows[name], f"{module}.{name}"
    elif rows:
        measured, of = max(rows.values()), f"the longest test of {module}, which has no row for {name}"
    else:
        measured, of = max(max(tests.values()) for tests in SIM_US.values()), \
            f"the longest top-level test, {module} having no row"
    us = max(SIM_FLOOR_US, SIM_FACTOR * measured)
    return Bound(us * 1000.0, f"LMB_SIM_FACTOR {SIM_FACTOR:g} times {measured:g} us of {of} in "
                              f"dv/common/lmb_sim_times.py, at least LMB_SIM_FLOOR {SIM_FLOOR_US:g} us")


def bound(fullname, toplevel=None):
    """Bound of one cocotb test, named module.test, on the given top level, or None."""
    for pattern, us in BOUNDS_US:
        if fnmatchcase(fullname, pattern):
            return Bound(us * 1000.0, f"row {pattern} of dv/common/lmb_budget.py")
    if toplevel == TOP:
        return top_bound(*fullname.split(".", 1))
    return None


def bound_ns(fullname, toplevel=None):
    found = bound(fullname, toplevel)
    return None if found is None else found.ns


def apply(test, toplevel=None):
    limit = bound_ns(f"{test.module}.{test.name}", toplevel)
    if limit is None:
        return
    own = test.timeout
    if own is None or own[0] * UNITS_NS.get(own[1], 0.0) > limit:
        # whole nanoseconds, because cocotb refuses a time that the simulator's step cannot
        # hold, and twice a row such as 32.7 us is 65,400.00000000001 ns in floating point
        test.timeout = (round(limit), "ns")


def bound_tests(module_names, toplevel=None):
    for module_name in module_names:
        if module_name == __name__:
            continue
        for item in vars(import_module(module_name)).values():
            if isinstance(item, (Test, TestGenerator)):
                apply(item, toplevel)


# cocotb imports this module first, so the bounds are in place when it collects the tests
# of the modules after it. It warns about a module without tests, and this one has none.
warnings.filterwarnings("ignore", message=f"No tests were discovered in module: {__name__}")
bound_tests([name.strip() for name in os.environ.get("COCOTB_TEST_MODULES", "").split(",") if name.strip()],
            os.environ.get("COCOTB_TOPLEVEL"))
