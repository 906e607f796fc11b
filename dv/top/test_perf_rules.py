"""The latency rules of test_perf against the worked examples of the interface specification."""

import pytest

from lmb_ddr5 import TIMING_RESET
from test_perf import bursts, covered, dram_time, held_spans, link_cycles

CL = 36


def command(tck, name, rank=0, first=0):
    return (tck, name, rank, first, 0)


@pytest.mark.parametrize("size,unit,expected", [
    (32, 3, 76),
    (64, 2, 80),
    (128, 4, 92),
    (256, 0, 116),
    (96, 0, 88),
])
def test_dram_time_reset_set(size, unit, expected):
    assert dram_time(TIMING_RESET, CL, bursts(unit, size)) == expected


def test_dram_time_worked_example():
    assert round(link_cycles(dram_time(TIMING_RESET, CL, bursts(0, 256))), 1) == 30.3


def test_dram_time_slots_and_floor():
    # an odd T_RCD waits for the next slot, and a T_CCD_L below one burst counts as 8
    timing = dict(TIMING_RESET, T_RCD=37, T_CCD_L=6)
    assert dram_time(timing, CL, bursts(0, 256)) == 38 + 3 * 8 + CL + 8


def test_held_behind_refresh():
    spans = held_spans([command(1000, "REFab")], TIMING_RESET, 0, 0, False)
    assert spans == [(1000, 1000 + TIMING_RESET["T_RFC1"])]
    assert covered(spans, 1100, 2000) == TIMING_RESET["T_RFC1"] - 100
    assert covered(spans, 900, 2000) == TIMING_RESET["T_RFC1"]
    assert held_spans([command(1000, "REFab")], TIMING_RESET, 0, 0, True) == [(1000, 1000 + TIMING_RESET["T_RFC2"])]


def test_held_only_by_own_rank_and_bank_index():
    commands = [command(1000, "REFab", rank=1), command(1200, "REFsb", first=2 << 6),
                command(1300, "REFsb", first=1 << 6)]
    assert held_spans(commands, TIMING_RESET, 0, 1, True) == [(1300, 1300 + TIMING_RESET["T_RFCSB"])]


def test_precharge_held_only_before_refresh():
    commands = [command(100, "PREab"), command(140, "REFab"), command(5000, "PREab"), command(5040, "ACT")]
    assert held_spans(commands, TIMING_RESET, 0, 0, False) == [
        (100, 100 + TIMING_RESET["T_RP"]), (140, 140 + TIMING_RESET["T_RFC1"])]


def test_held_by_wake_ups():
    power_down = [command(100, "PDE"), command(500, "NOP")]
    assert held_spans(power_down, TIMING_RESET, 0, 0, False) == [(100, 500 + TIMING_RESET["T_XP"])]
    self_refresh = [command(100, "SRE"), command(2000, "NOP"), command(2672, "MRW", first=4 << 5),
                    command(2704, "REFab")]
    assert held_spans(self_refresh, TIMING_RESET, 0, 0, False) == [
        (100, 2000 + TIMING_RESET["T_XS"]), (2672, 2672 + TIMING_RESET["T_MRD"]),
        (2704, 2704 + TIMING_RESET["T_RFC1"])]


def test_overlapping_spans_counted_once():
    assert covered([(0, 100), (50, 150), (300, 400)], 20, 350) == 130 + 50
