"""Simulated-time bound of every cocotb test of the unit testbenches."""

import os
import warnings
from fnmatch import fnmatchcase
from importlib import import_module

from cocotb.regression import Test, TestGenerator

# Bound of each cocotb test in microseconds of simulated time, by module.test pattern, the
# first matching row counts. A bound is about three times the simulated time of the longest
# test it covers on the unchanged design, and at least 10 us. A test's own shorter timeout
# stays. A new test module gets a row here.
BOUNDS_US = [
    ("test_admit.*", 30),
    ("test_cfg.*_times_out", 400),
    ("test_cfg.slow_rank_within_bound", 400),
    ("test_cfg.register_reset_sweep", 100),
    ("test_cfg.held_answer_behind_copy", 70),
    ("test_cfg.second_reset_early_in_table", 25),
    ("test_cfg.*", 10),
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
    ("test_refresh.*", 50),
    ("test_sched.*", 120),
    ("test_secded.*", 30),
    ("test_timing.*", 10),
    ("test_wdata.*", 70),
]

UNITS_NS = {"fs": 1e-6, "ps": 1e-3, "ns": 1.0, "us": 1e3, "ms": 1e6, "sec": 1e9, "s": 1e9}


def bound_ns(fullname):
    for pattern, bound in BOUNDS_US:
        if fnmatchcase(fullname, pattern):
            return bound * 1000.0
    return None


def apply(test):
    bound = bound_ns(f"{test.module}.{test.name}")
    if bound is None:
        return
    own = test.timeout
    if own is None or own[0] * UNITS_NS.get(own[1], 0.0) > bound:
        test.timeout = (bound, "ns")


def bound_tests(module_names):
    for module_name in module_names:
        if module_name == __name__:
            continue
        for item in vars(import_module(module_name)).values():
            if isinstance(item, (Test, TestGenerator)):
                apply(item)


# cocotb imports this module first, so the bounds are in place when it collects the tests
# of the modules after it. It warns about a module without tests, and this one has none.
warnings.filterwarnings("ignore", message=f"No tests were discovered in module: {__name__}")
bound_tests([name.strip() for name in os.environ.get("COCOTB_TEST_MODULES", "").split(",") if name.strip()])
