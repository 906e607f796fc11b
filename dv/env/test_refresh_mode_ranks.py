"""Device model checks of a refresh-mode change in which the two ranks of a sub-channel are in different modes."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from lmb_ddr5 import ACT, MRW, PRE, REFAB, REFSB, TIMING_RESET, MaintSubChannel, encode_command  # noqa: E402

T_RFC1 = TIMING_RESET["T_RFC1"]
T_RFC2 = TIMING_RESET["T_RFC2"]
BANK = {"bank_group": 0, "bank": 0}

# T_RFC2 and T_RFC1 rounded up to whole memory cycles, the REFab spacings of the block
EVERY_T_RFC2 = 356
EVERY_T_RFC1 = 652


def mode_write(tck, rank, two_x):
    return (tck, rank, MRW, {"address": 4, "operand": 0x10 if two_x else 0x00})


def run(sequence, cycles, changes=(), **options):
    """sequence holds (tck, rank, name, fields) and changes (tck, mode_change_to); the debt is
    checked every memory cycle, as the testbench does."""
    options.setdefault("refresh_tolerance", 0)
    options.setdefault("ref_offsets", (0, 0))
    device = MaintSubChannel(0, TIMING_RESET, **options)
    device.set_dram_reset(1, 0)
    by_cycle = {}
    for tck, rank, name, fields in sequence:
        for offset, word in enumerate(encode_command(name, **fields)):
            slot = by_cycle.setdefault((tck + offset) // 4, ([0] * 4, [3] * 4))
            assert slot[1][(tck + offset) % 4] == 3 and slot[0][(tck + offset) % 4] == 0, f"tCK {tck} taken twice"
            slot[0][(tck + offset) % 4] = word
            if offset == 0:
                slot[1][(tck + offset) % 4] = 3 & ~(1 << rank)
    changes = dict((tck // 4, value) for tck, value in changes)
    for cycle in range(cycles):
        if cycle in changes:
            device.mode_change_to = changes[cycle]
        ca, cs = by_cycle.get(cycle, ([0] * 4, [3] * 4))
        device.cycle(cycle, ca, cs)
        device.check_refresh_debt(cycle * 4)
    return device


def of_rank(device, rank):
    return [text for text in device.violations if f"r{rank} " in text]


# T_RFC and REFsb per rank

def different_modes(rank_0_command, rank_1_command, rank_0_write=460 + EVERY_T_RFC2):
    """Both ranks in 2x mode, rank 0 leaves it and rank 1 stays. Each rank then gets a REFab
    and the given command after it (tCK offset, name, fields)."""
    sequence = [(100, 0, REFAB, {}), (460, 0, REFAB, {}), mode_write(rank_0_write, 0, False),
                (1200, 0, REFAB, {}), (1220, 1, REFAB, {})]
    for rank, (offset, name, fields) in ((0, rank_0_command), (1, rank_1_command)):
        sequence.append((1200 + 20 * rank + offset, rank, name, fields))
    return run(sequence, 900, changes=[(0, False)], ref_mode_2x=True, ref_trefi=8580)


def test_each_rank_has_the_t_rfc_of_its_own_mode():
    # rank 1 in 2x mode needs T_RFC2, rank 0 in 1x mode T_RFC1
    device = different_modes((EVERY_T_RFC1, ACT, BANK), (EVERY_T_RFC2, ACT, BANK))
    assert device.violations == [], device.violations
    device = different_modes((EVERY_T_RFC2, ACT, BANK), (EVERY_T_RFC2, ACT, BANK))
    assert of_rank(device, 1) == [], device.violations
    assert any("ACT r0" in text and "tRFC" in text for text in of_rank(device, 0)), device.violations
    device = different_modes((EVERY_T_RFC1, ACT, BANK), (T_RFC2 - 5, ACT, BANK))
    assert of_rank(device, 0) == [], device.violations
    assert any("ACT r1" in text and "tRFC" in text for text in of_rank(device, 1)), device.violations


def test_mode_write_out_of_2x_times_the_last_refab_by_its_mode():
    # The MRW after the 2x REFab at 460 needs T_RFC2 from it, as in DDR5. The block may hold
    # it to T_RFC1, which is accepted as well.
    for write in (460 + EVERY_T_RFC2, 460 + EVERY_T_RFC1):
        device = different_modes((EVERY_T_RFC1, ACT, BANK), (EVERY_T_RFC2, ACT, BANK), rank_0_write=write)
        assert device.violations == [], (write, device.violations)
    device = different_modes((EVERY_T_RFC1, ACT, BANK), (EVERY_T_RFC2, ACT, BANK), rank_0_write=460 + T_RFC2 - 5)
    assert any("MRW r0" in text and "tRFC" in text for text in device.violations), device.violations


def test_same_bank_refresh_only_to_the_rank_in_2x_mode():
    # after rank 0 has left 2x mode, rank 1 still takes REFsb and rank 0 no longer does
    device = different_modes((EVERY_T_RFC1, ACT, BANK), (EVERY_T_RFC2, REFSB, {"bank": 2}))
    assert device.violations == [], device.violations
    device = different_modes((EVERY_T_RFC1, REFSB, {"bank": 2}), (EVERY_T_RFC2, REFSB, {"bank": 2}))
    assert of_rank(device, 1) == [], device.violations
    assert any("REFsb r0 in 1x refresh mode" in text for text in device.violations), device.violations


# A loaded rank leaving 2x mode with REF_TREFI 1,096 and POSTPONE 3

SHORT_TREFI = 1096
# with the start tolerance of the testbench's device model
LOADED_LIMITS = {"ref_trefi": SHORT_TREFI, "postpone": 3, "pullin": 1, "refresh_tolerance": None}
# Both ranks enter 2x mode at tCK 100 and 140. Rank 0 then gets no refresh until its debt is
# 3, at the due point of tCK 1744, the commit of 1x mode comes at tCK 1750, and step 2 starts
# with a REFab at tCK 1784.
LOADED_ENTRY = (100, 140)
LOADED_FIRST_REFAB = 1784
LOADED_COMMIT = 1750
LOADED_CYCLES = 2600


def due_points(origin, interval, until):
    return list(range(origin + interval, until + 1, interval))


def rank_1_paid(until):
    """Rank 1 refreshes 20 tCK after each 2x due point up to tCK 4000, then gets the extra
    REFab that evens its count, its MRW of 1x mode and a REFab after each 1x due point."""
    refreshes = [due + 20 for due in due_points(LOADED_ENTRY[1], SHORT_TREFI // 2, 4000)]
    tck = refreshes[-1] + EVERY_T_RFC2
    if len(refreshes) % 2:
        refreshes.append(tck)
        tck += EVERY_T_RFC2
    refreshes += [due + 20 for due in due_points(tck // 4 * 4, SHORT_TREFI, until - 40)]
    return [(refresh, 1, REFAB, {}) for refresh in refreshes] + [mode_write(tck, 1, False)]


def loaded_stream(spacing, until):
    """Rank 0 in step 2 with REFab every spacing tCK from tCK 1784 while it owes, then its
    extra REFab and MRW of 1x mode and a REFab after each 1x due point. Returns the commands,
    the REFab of step 2 and the 2x due points."""
    sequence = [mode_write(0, 0, False), mode_write(40, 1, False), mode_write(LOADED_ENTRY[0], 0, True),
                mode_write(LOADED_ENTRY[1], 1, True)]
    dues = due_points(LOADED_ENTRY[0], SHORT_TREFI // 2, until)

    def owed(refreshes):
        return sum(1 for due in dues if due <= refreshes[-1]) - len(refreshes)

    refreshes = [LOADED_FIRST_REFAB]
    while owed(refreshes) > 0 and refreshes[-1] + spacing < until:
        refreshes.append(refreshes[-1] + spacing)
    sequence += [(tck, 0, REFAB, {}) for tck in refreshes]
    if owed(refreshes) > 0:
        return sequence, refreshes, dues

    tck = refreshes[-1] + spacing
    if len(refreshes) % 2:
        sequence.append((tck, 0, REFAB, {}))
        tck += spacing
    sequence.append(mode_write(tck, 0, False))
    sequence += [(due + 20, 0, REFAB, {}) for due in due_points(tck // 4 * 4, SHORT_TREFI, until - 40)]
    return sequence, refreshes, dues


def run_loaded(spacing):
    until = LOADED_CYCLES * 4
    sequence, refreshes, dues = loaded_stream(spacing, until)
    sequence = sorted(sequence + rank_1_paid(until))
    device = run(sequence, LOADED_CYCLES, changes=[(LOADED_COMMIT, False)], **LOADED_LIMITS)
    return device, sequence, refreshes, dues


def test_loaded_rank_leaving_2x_paid_every_t_rfc2():
    device, _, refreshes, _ = run_loaded(EVERY_T_RFC2)
    assert device.violations == [], device.violations
    # five REFab of step 2, the extra REFab and the MRW, then the 1x count from its cycle
    assert refreshes == [LOADED_FIRST_REFAB + EVERY_T_RFC2 * count for count in range(5)]
    assert [state.mode_2x for state in device.ranks] == [False, False]
    assert device.mode_origin[0] == LOADED_FIRST_REFAB + EVERY_T_RFC2 * 6
    # the loaded rank reached POSTPONE before the commit and never passed it
    assert device.max_debt[0] == LOADED_LIMITS["postpone"]


def test_loaded_rank_leaving_2x_paid_every_t_rfc1_flagged():
    device, _, refreshes, dues = run_loaded(EVERY_T_RFC1)
    # the debt by the rule, due points up to the end of a memory cycle against the refreshes
    # issued up to then
    broken = None
    for due in dues:
        end = due | 3
        debt = sum(1 for point in dues if point <= end) - sum(1 for tck in refreshes if tck <= end)
        if debt > LOADED_LIMITS["postpone"] + 1:
            broken = due
            break
    assert broken is not None and broken < LOADED_CYCLES * 4
    late = of_rank(device, 0)
    assert late, device.violations
    assert late[0].startswith(f"sc0: tCK {broken // 4 * 4}: r0 bank index 0 refresh debt 5 above") \
        and late[0].endswith(f"since its due point at tCK {broken}"), (broken, late)
    assert of_rank(device, 1) == [], device.violations


# Entering 2x mode with REF_TREFI 1,000

ENTER_LIMITS = {"ref_trefi": 1000, "postpone": 1, "pullin": 1}
ENTER_CYCLES = 1400


def entering(rank_0=None, rank_1=None):
    """Rank 0 pays up and gets its MRW into 2x mode at tCK 2672, 652 tCK after its 1x REFab.
    Rank 1 has been loaded to a debt of 2, POSTPONE + 1, and still pays in 1x mode, REFab every T_RFC1, until
    its MRW at tCK 3986. Meanwhile rank 0 takes REFab after its 2x due points of tCK 3172 and
    3672, an ACT and PRE, and a REFsb. rank_0 and rank_1 replace a rank's commands."""
    mine = {
        0: [(1020, 0, REFAB, {}), (2020, 0, REFAB, {}), mode_write(2672, 0, True), (3192, 0, REFAB, {}),
            (3548, 0, ACT, BANK), (3620, 0, PRE, BANK), (3692, 0, REFAB, {}), (4048, 0, REFSB, {"bank": 1}),
            (4304, 0, REFAB, {}), (4692, 0, REFAB, {}), (5192, 0, REFAB, {})],
        1: [(2030, 1, REFAB, {}), (2682, 1, REFAB, {}), (3334, 1, REFAB, {}), mode_write(3986, 1, True),
            (4504, 1, REFAB, {}), (5004, 1, REFAB, {})],
    }
    sequence = (rank_0 if rank_0 is not None else mine[0]) + (rank_1 if rank_1 is not None else mine[1])
    sequence = [mode_write(0, 0, False), mode_write(40, 1, False)] + sorted(sequence)
    return run(sequence, ENTER_CYCLES, changes=[(2010, True), (4000, None)], **ENTER_LIMITS), mine


def test_entering_2x_with_one_rank_set_and_the_other_paying():
    device, _ = entering()
    assert device.violations == [], device.violations
    assert device.ref_interval(0) == 500 and device.ref_interval(1) == 500
    assert device.debts(0, 5200) == [0, -1, 0, 0]


def test_entering_2x_the_paying_rank_keeps_t_rfc1_and_no_refsb():
    _, mine = entering()
    # REFab of rank 1 at T_RFC2 while rank 0 is already in 2x mode
    early = [command if command[0] != 2682 else (2030 + EVERY_T_RFC2, 1, REFAB, {}) for command in mine[1]]
    device, _ = entering(rank_1=early)
    assert any("REFab r1 after REFab, tRFC" in text for text in device.violations), device.violations
    # REFsb to rank 1, still in 1x mode, in place of its REFab of tCK 3334
    same_bank = [command if command[0] != 3334 else (3334, 1, REFSB, {"bank": 0}) for command in mine[1]]
    device, _ = entering(rank_1=same_bank)
    assert any("REFsb r1 in 1x refresh mode" in text for text in device.violations), device.violations
    assert of_rank(device, 0) == [], device.violations
    # and rank 0, set to 2x mode, times its REFab by T_RFC2 meanwhile
    device, _ = entering(rank_0=[command if command[0] != 3548 else (3192 + T_RFC2 - 5, 0, ACT, BANK)
                                 for command in mine[0]])
    assert any("ACT r0 after REFab, tRFC" in text for text in device.violations), device.violations


def test_entering_2x_the_set_rank_counts_the_2x_interval():
    _, mine = entering()
    # Without the REFab of tCK 3692 and 4304 and the REFsb, the 2x due points of tCK 3672,
    # 4172 and 4672 raise rank 0 to 3, above POSTPONE 1 + 1, while rank 1 is still at the 1x
    # interval
    skipping = [command for command in mine[0] if command[0] not in (3548, 3620, 3692, 4048, 4304)]
    device, _ = entering(rank_0=skipping)
    late = of_rank(device, 0)
    assert late and late[0].startswith("sc0: tCK 4672: r0 bank index 0 refresh debt 3 above") \
        and late[0].endswith("since its due point at tCK 4672"), device.violations
    assert of_rank(device, 1) == [], device.violations


def test_entering_2x_with_a_due_point_unpaid_flagged():
    _, mine = entering()
    # rank 1 writes its MRW without the REFab of tCK 3334 that pays the due point of tCK 3000
    unpaid = [command for command in mine[1] if command[0] != 3334]
    device, _ = entering(rank_1=unpaid)
    assert any("refresh mode of r1 changed with" in text for text in device.violations), device.violations


# A commit that restores 2x mode before the rank's MRW

def restored(sequence):
    device = run(sequence, 700, changes=[(600, False), (700, True), (1000, None)], ref_mode_2x=True,
                 ref_trefi=1000, postpone=2, pullin=2)
    return device, of_rank(device, 0)


def test_mode_write_that_restores_the_mode_starts_the_next_interval():
    # The MRW of 2x mode at 900 restarts the count, so the due points are 1400, 1900 and 2400
    # and the REFab at 2600 comes at a debt of 3. Counted on at the old points of 1000, 1500,
    # 2000 and 2500 the debt would be 4.
    device, late = restored([(520, 0, REFAB, {}), mode_write(900, 0, True), (2600, 0, REFAB, {})])
    assert late == [], late
    assert device.debts(0, 2604) == [2] * 4
    assert device.ranks[0].refreshes_2x == [1] * 4


def test_mode_write_that_restores_the_mode_with_a_debt_flagged():
    _, late = restored([(520, 0, REFAB, {}), mode_write(1100, 0, True)])
    assert any("refresh mode of r0 written again with bank index debts [1, 1, 1, 1]" in text for text in late), late
