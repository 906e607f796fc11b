"""Device model checks of timing swaps, refresh modes and self-refresh, without a simulator."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from lmb_ddr5 import (ACT, MRW, NOP, PREAB, RD, REFAB, REFSB, SRE, TIMING_RESET,  # noqa: E402
                      Ddr5SubChannel, encode_command)

BANK = {"bank_group": 0, "bank": 0}
OTHER_BANK = {"bank_group": 1, "bank": 0}


def timing_with(**values):
    timing = dict(TIMING_RESET)
    timing.update(values)
    return timing


def run(sequence, timing=None, swaps=(), **options):
    """sequence holds (tck, rank, name, fields); swaps hold (new set, earliest, latest),
    declared before the first command."""
    device = Ddr5SubChannel(0, timing or TIMING_RESET, refresh_tolerance=0, **options)
    device.set_dram_reset(1, 0)
    for new, earliest, latest in swaps:
        device.declare_swap(new, earliest, latest)
    by_cycle = {}
    for tck, rank, name, fields in sequence:
        for offset, word in enumerate(encode_command(name, **fields)):
            slot = by_cycle.setdefault((tck + offset) // 4, ([0] * 4, [3] * 4))
            slot[0][(tck + offset) % 4] = word
            if offset == 0:
                slot[1][(tck + offset) % 4] = 3 & ~(1 << rank)
    for cycle in range(max(by_cycle) + 8):
        ca, cs = by_cycle.get(cycle, ([0] * 4, [3] * 4))
        device.cycle(cycle, ca, cs)
    return device


def rcd_pair(act, read):
    return [(act, 0, ACT, BANK), (read, 0, RD, BANK)]


# Timing swaps

def test_pair_before_and_after_a_swap():
    longer = timing_with(T_RCD=48)
    # wholly before the swap: the old 36
    assert run(rcd_pair(0, 36), swaps=[(longer, 200, 200)]).violations == []
    # wholly after: the new 48
    device = run(rcd_pair(200, 240), swaps=[(longer, 200, 200)])
    assert any("tRCD" in text for text in device.violations), device.violations
    assert run(rcd_pair(200, 248), swaps=[(longer, 200, 200)]).violations == []


def test_straddling_pair_needs_the_larger_limit():
    # the swap shortens tRCD, yet a pair across it still needs the old 48
    shorter = timing_with(T_RCD=36)
    device = run(rcd_pair(180, 220), timing=timing_with(T_RCD=48), swaps=[(shorter, 200, 200)])
    assert any("tRCD" in text for text in device.violations), device.violations
    assert run(rcd_pair(180, 228), timing=timing_with(T_RCD=48), swaps=[(shorter, 200, 200)]).violations == []
    # and a longer new value applies across it too
    device = run(rcd_pair(180, 220), swaps=[(timing_with(T_RCD=48), 200, 200)])
    assert any("tRCD" in text for text in device.violations), device.violations


def test_undecided_instant_is_narrowed():
    longer = timing_with(T_RCD=48)
    # 40 tCK is legal only if the swap comes after the RD, which is possible
    device = run(rcd_pair(120, 160), swaps=[(longer, 100, 300)])
    assert device.violations == []
    assert device.swap_window() == (161, 300)
    # a second pair of 36 tCK needs the swap after tCK 210, so both fit a swap in 211 to 300
    sequence = rcd_pair(120, 160) + [(172, 0, ACT, OTHER_BANK), (208, 0, RD, OTHER_BANK)]
    device = run(sequence, swaps=[(longer, 100, 300)])
    assert device.violations == []
    assert device.swap_window() == (209, 300)


def test_inconsistent_pairs_are_flagged():
    # a set that shortens tRCD and lengthens tRRD_L: the first pair needs the new set, so the
    # swap came before it, and the second pair then breaks the new tRRD_L
    new = timing_with(T_RCD=30, T_RRD_L=20)
    old = timing_with(T_RCD=40, T_RRD_L=11)
    sequence = [(100, 0, ACT, BANK), (130, 0, RD, BANK),
                (140, 0, ACT, {"bank_group": 0, "bank": 1}), (152, 0, ACT, {"bank_group": 0, "bank": 2})]
    device = run(sequence, timing=old, swaps=[(new, 50, 400)])
    assert any("tRRD_L" in text and "timing swap in tCK 50 to 100" in text for text in device.violations), \
        device.violations


def test_bound_after_the_fact():
    longer = timing_with(T_RCD=48)
    device = run(rcd_pair(120, 160), swaps=[(longer, 100, 1000)])
    assert device.violations == []
    device.bound_swap(150)
    assert any("later than the commit allows" in text for text in device.violations)


def test_auto_precharge_across_a_swap():
    old = timing_with(T_RTP=17, T_RP=36)
    new = timing_with(T_RTP=24, T_RP=44)
    read_ap = dict(BANK, auto_precharge=True)
    # RD with auto-precharge before the swap, ACT after it: max(17, 24) + max(36, 44) is not
    # needed, but the larger sum of either set is
    sequence = [(0, 0, ACT, BANK), (72, 0, RD, read_ap), (72 + 17 + 36 + 4, 0, ACT, BANK)]
    device = run(sequence, timing=old, swaps=[(new, 100, 100)])
    assert any("auto-precharge" in text for text in device.violations), device.violations
    sequence[-1] = (72 + 24 + 44, 0, ACT, BANK)
    assert run(sequence, timing=old, swaps=[(new, 100, 100)]).violations == []


# Refresh mode

def mode_write(tck, rank, two_x):
    return (tck, rank, MRW, {"address": 4, "operand": 0x10 if two_x else 0})


def test_same_bank_refresh_needs_the_2x_mode():
    device = run([(0, 0, REFSB, {"bank": 1})])
    assert any("1x refresh mode" in text for text in device.violations)
    device = run([mode_write(0, 0, True), (40, 0, REFSB, {"bank": 1})])
    assert device.violations == [], device.violations
    # the mode is per rank
    device = run([mode_write(0, 0, True), (40, 1, REFSB, {"bank": 1})])
    assert any("1x refresh mode" in text for text in device.violations)


def test_refresh_interval_follows_the_dram_mode():
    timing = timing_with(T_RFC1=100, T_RFC2=60)
    # REFab every 400 tCK, the 2x interval, while the DRAM stays in 1x: pulled in too far
    sequence = [(400 * k + 8, rank, REFAB, {}) for k in range(1, 12) for rank in (0, 1)]
    device = run(sorted(sequence), timing, ref_trefi=800, postpone=4, pullin=2)
    assert any("pulled in" in text for text in device.violations), device.violations
    # after the mode register write the same stream is right
    sequence = [mode_write(0, 0, True), mode_write(40, 1, True)] + sequence
    device = run(sorted(sequence), timing, ref_trefi=800, postpone=4, pullin=2)
    assert device.violations == [], device.violations


def test_tRFC_of_the_mode():
    timing = timing_with(T_RFC1=200, T_RFC2=100)
    device = run([mode_write(0, 0, True), (40, 0, REFAB, {}), (40 + 120, 0, ACT, BANK)], timing)
    assert device.violations == [], device.violations
    device = run([(40, 0, REFAB, {}), (40 + 120, 0, ACT, BANK)], timing)
    assert any("tRFC" in text for text in device.violations)


def test_mode_change_with_debt_owed():
    # one refresh, none for five intervals, then the rate changes
    device = run([(8, 0, REFAB, {}), (2000, 0, MRW, {"address": 4, "operand": 0x10})], ref_trefi=400,
                 postpone=8)
    assert any("changed with" in text for text in device.violations), device.violations


def test_refresh_debt_after_the_mode_change():
    timing = timing_with(T_RFC1=100, T_RFC2=60)
    # 1x refreshes, then the 2x mode with refreshes only at the 1x interval: too few
    sequence = [mode_write(0, 0, True), mode_write(8, 1, True)]
    sequence += [(800 * k + 16, rank, REFAB, {}) for k in range(1, 10) for rank in (0, 1)]
    device = run(sorted(sequence), timing, ref_trefi=800, postpone=2)
    for cycle in range(2000):
        device.check_refresh_debt(cycle * 4)
    assert any("refresh debt" in text for text in device.violations), device.violations


# Self-refresh

def test_self_refresh_takes_only_an_exit():
    timing = timing_with(T_XS=100)
    base = [(0, 0, PREAB, {}), (40, 0, SRE, {})]
    device = run(base + [(80, 0, ACT, BANK)], timing)
    assert any("in self-refresh" in text for text in device.violations), device.violations
    device = run(base + [(80, 0, NOP, {}), (120, 0, ACT, BANK)], timing)
    assert any("power-state exit" in text for text in device.violations), device.violations
    device = run(base + [(80, 0, NOP, {}), (180, 0, ACT, BANK)], timing)
    assert any("before the exit REFab" in text for text in device.violations), device.violations
    exit_refresh = (180 + TIMING_RESET["T_RFC1"], 0, ACT, BANK)
    device = run(base + [(80, 0, NOP, {}), (180, 0, REFAB, {}), exit_refresh], timing)
    assert device.violations == [], device.violations


def test_self_refresh_owes_no_refresh():
    timing = timing_with(T_RFC1=100)
    # rank 1 refreshes on time, rank 0 sleeps from tCK 40 on
    sequence = [(0, 0, PREAB, {}), (40, 0, SRE, {})]
    sequence += [(400 * k + 8, 1, REFAB, {}) for k in range(1, 20)]
    device = run(sorted(sequence), timing, ref_trefi=400, postpone=2)
    for cycle in range(2000):
        device.check_refresh_debt(cycle * 4)
    assert device.violations == [], device.violations


def test_no_instant_fits_both_pairs():
    new = timing_with(T_RCD=30, T_RRD_L=20)
    old = timing_with(T_RCD=40, T_RRD_L=11)
    # the ACT pair at 100 and 112 needs the old tRRD_L, so the swap comes after 112, while
    # the RD at 122 needs the new tRCD from the ACT at 92, so the swap comes at 92 or before
    sequence = [(92, 0, ACT, OTHER_BANK), (100, 0, ACT, {"bank_group": 0, "bank": 1}),
                (112, 0, ACT, {"bank_group": 0, "bank": 2}), (122, 0, RD, OTHER_BANK)]
    device = run(sequence, timing=old, swaps=[(new, 50, 400)])
    assert any("no swap instant" in text for text in device.violations), device.violations


def test_stagger_and_self_refresh_debt():
    timing = timing_with(T_RFC1=100, T_XS=100)
    # rank 1 falls due half an interval after rank 0
    device = run([(8, 0, NOP, {})], timing, ref_trefi=400, postpone=4)
    assert device.refresh_debt(0, 400) == 1 and device.refresh_debt(1, 400) == 0
    assert device.refresh_debt(1, 600) == 1
    # rank 0 owes one at its SRE, sleeps over five due points, then gets SRX and the exit
    # refresh, which pays nothing: it still owes the one from before
    sequence = [(0, 0, PREAB, {}), (420, 0, SRE, {}), (2420, 0, NOP, {}), (2524, 0, REFAB, {})]
    device = run(sequence, timing, ref_trefi=400, postpone=4)
    assert device.violations == [], device.violations
    assert device.refresh_debt(0, 2600) == 1
    # a regular REFab then pays it
    device = run(sequence + [(2640, 0, REFAB, {})], timing, ref_trefi=400, postpone=4)
    assert device.refresh_debt(0, 2760) == 0


def test_power_down_exit_needs_tcpded():
    timing = timing_with(T_CPDED=11, T_XP=17)
    device = run([(0, 0, "PDE", {}), (4, 0, NOP, {})], timing)
    assert any("tCPDED" in text for text in device.violations), device.violations
    device = run([(0, 0, "PDE", {}), (12, 0, NOP, {}), (12 + 18, 0, ACT, BANK)], timing)
    assert device.violations == [], device.violations


def test_leaving_2x_needs_an_even_refresh_count():
    timing = timing_with(T_RFC1=100, T_RFC2=60)
    odd = [mode_write(0, 0, True), (40, 0, REFAB, {}), mode_write(120, 0, False)]
    device = run(odd, timing, ref_trefi=800)
    assert any("odd number" in text for text in device.violations), device.violations
    even = [mode_write(0, 0, True), (40, 0, REFAB, {}), (120, 0, REFAB, {}), mode_write(200, 0, False)]
    assert run(even, timing, ref_trefi=800).violations == []
    # same-bank refreshes count per bank index
    mixed = [mode_write(0, 0, True), (40, 0, REFAB, {}), (120, 0, REFSB, {"bank": 2}), mode_write(400, 0, False)]
    device = run(mixed, timing, ref_trefi=800)
    assert any("odd number" in text and "[0, 1, 3]" in text for text in device.violations), device.violations


def test_mode_write_restarts_the_due_points():
    # rank 1 counts from the memory cycle of its own mode write, without the stagger
    timing = timing_with(T_RFC1=100)
    device = run([(8, 1, REFAB, {}), mode_write(1002, 1, True)], timing, ref_trefi=800)
    assert device.violations == [], device.violations
    assert device.refresh_debt(1, 1000 + 399) == 0
    assert device.refresh_debt(1, 1000 + 400) == 1
    assert device.refresh_debt(0, 800) == 1


def test_setup_mode_write_keeps_the_count():
    # a mode write before any ACT or refresh is the setup step's, and counting keeps its stagger
    device = run([mode_write(100, 0, True), mode_write(140, 1, True)], ref_trefi=800)
    assert device.violations == [], device.violations
    assert [state.mode_2x for state in device.ranks] == [True, True]
    assert device.refresh_debt(0, 140 + 399) == 0 and device.refresh_debt(0, 140 + 400) == 1
    assert device.refresh_debt(1, 140 + 599) == 0 and device.refresh_debt(1, 140 + 600) == 1


def run_leaving_2x(sequence, timing):
    """The sequence, command by command, on a device told that a change to 1x is under way."""
    device = Ddr5SubChannel(0, timing, refresh_tolerance=0, ref_trefi=800, pullin=0)
    device.set_dram_reset(1, 0)
    device.mode_change_to = False
    for tck, rank, name, fields in sequence:
        words = encode_command(name, **fields)
        device.execute(name, rank, words[0], words[1] if len(words) > 1 else 0, tck)
    return device


def test_extra_refresh_when_leaving_2x_pays_nothing():
    timing = timing_with(T_RFC1=100, T_RFC2=60)
    # 2x from the setup write, one REFab paying the first due point, then the extra REFab of
    # a change back to 1x with the debt paid, then the MRW
    sequence = [mode_write(0, 0, True), (440, 0, REFAB, {}), (520, 0, REFAB, {}), mode_write(600, 0, False)]
    device = run_leaving_2x(sequence, timing)
    assert device.violations == [], device.violations
    # without the commit in progress the second REFab is a pull-in past the limit of 0
    device = run(sequence, timing, ref_trefi=800, pullin=0)
    assert any("pulled in" in text for text in device.violations), device.violations


def test_awake_rank_leaving_2x_carries_its_debt():
    timing = timing_with(T_RFC1=100, T_RFC2=60)
    # the extra REFab at 520 finds the debt paid and pays nothing, and the due point at 800
    # is owed at the write, so the rank owes one 1x refresh after it
    sequence = [mode_write(0, 0, True), (440, 0, REFAB, {}), (520, 0, REFAB, {}), mode_write(900, 0, False)]
    device = run_leaving_2x(sequence, timing)
    assert device.violations == [], device.violations
    assert device.refresh_debt(0, 904) == 1
    assert device.refresh_debt(0, 900 + 800) == 2


def test_second_mode_write_before_traffic_is_a_change():
    # the setup write of the 1x mode, then a commit of the 2x mode before any ACT or refresh:
    # the second write restarts the due points from its memory cycle
    device = run([mode_write(100, 0, False), mode_write(1002, 0, True)], ref_trefi=800)
    assert device.violations == [], device.violations
    assert device.ranks[0].mode_2x
    assert device.refresh_debt(0, 1000 + 399) == 0 and device.refresh_debt(0, 1000 + 400) == 1
