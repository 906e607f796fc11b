"""Meeting water marks on the reduced lmb_top of make synth-gate."""

import cocotb
import pytest

from lmb_runner import make_defines
from lmb_top_common import run_top, seeds
from test_mend_sched import meeting_marks

SEED_FILE = "reduced_marks_seeds.txt"

# The reduced lmb_top is a second model build of several hundred CPU seconds, so every case
# runs in make regress only
pytestmark = pytest.mark.regress

# 8 write slots and 16 read tags, a model of its own beside the full-size one
TOP_MODEL = "top_lmb_gate"
GATE_DEFINES = make_defines("GATE_SIZES")

# At 8 slots these marks and the reset marks 8 and 24 all act as 8 and 8
MARKS_ABOVE_SLOTS = 11 | 16 << 8


@cocotb.test()
async def marks_above_slots_closed(dut):
    await meeting_marks(dut, "closed", MARKS_ABOVE_SLOTS)


@cocotb.test()
async def marks_above_slots_open(dut):
    await meeting_marks(dut, "open", MARKS_ABOVE_SLOTS)


@cocotb.test()
async def marks_above_slots_idle(dut):
    await meeting_marks(dut, "idle", MARKS_ABOVE_SLOTS)


@cocotb.test()
async def marks_at_reset_closed(dut):
    await meeting_marks(dut, "closed", None)


@cocotb.test()
async def marks_at_reset_open(dut):
    await meeting_marks(dut, "open", None)


@cocotb.test()
async def marks_at_reset_idle(dut):
    await meeting_marks(dut, "idle", None)


CASES = [f"marks_{marks}_{policy}" for marks in ("above_slots", "at_reset") for policy in ("closed", "open", "idle")]


@pytest.mark.parametrize("testcase,seed", [(name, seed) for name in CASES for seed in seeds(name, SEED_FILE)])
def test_reduced_marks(testcase, seed):
    run_top("reduced_marks", testcase, seed, model=TOP_MODEL, defines=GATE_DEFINES)
