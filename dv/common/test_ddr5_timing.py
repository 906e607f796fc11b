"""Tests of the DDR5 command-stream checker, each constraint at its limit and one tCK short."""

import pytest

from ddr5_timing import MR4, MR4_REFRESH_2X, RESET_LIMITS, Ddr5TimingChecker, TimingViolation

# Opens bank (0, bg, ba) of rank 0 at tCK 0 and waits T_RCD
OPEN = [(0, "ACT", {})]


# MRW operands of MR4 for the two refresh modes
MR4_1X = MR4 << 8
MR4_2X = MR4 << 8 | MR4_REFRESH_2X


def run(steps, limits=None, refresh=None, **options):
    checker = Ddr5TimingChecker(limits, refresh, **options)
    for tck, cmd, fields in steps:
        checker.command(tck, fields.get("sc", 0), fields.get("rank", 0), cmd,
                        fields.get("bg", 0), fields.get("ba", 0), ap=fields.get("ap", False),
                        op=fields.get("op", 0))
    return checker


# name: (setup steps, tCK of the event the limit runs from, checked command, limits)
CASES = {
    "T_RCD_RD": ([(0, "ACT", {})], 0, ("RD", {}), "T_RCD", {}),
    "T_RCD_WR": ([(0, "ACT", {})], 0, ("WR", {}), "T_RCD", {}),
    "T_RAS": ([(0, "ACT", {})], 0, ("PRE", {}), "T_RAS", {}),
    "T_RP": ([(0, "ACT", {}), (71, "PRE", {})], 71, ("ACT", {}), "T_RP", {}),
    "T_RC": ([(0, "ACT", {}), (71, "PRE", {})], 0, ("ACT", {}), "T_RC", {"T_RC": 150}),
    "T_RRD_S": ([(0, "ACT", {})], 0, ("ACT", {"bg": 1}), "T_RRD_S", {}),
    "T_RRD_L": ([(0, "ACT", {})], 0, ("ACT", {"ba": 1}), "T_RRD_L", {}),
    "T_FAW": ([(0, "ACT", {}), (8, "ACT", {"bg": 1}), (16, "ACT", {"bg": 2}),
               (24, "ACT", {"bg": 3})], 0, ("ACT", {"bg": 4}), "T_FAW", {"T_FAW": 40}),
    "T_CCD_S_RD": ([(0, "ACT", {}), (8, "ACT", {"bg": 1}), (60, "RD", {})], 60,
                   ("RD", {"bg": 1}), "T_CCD_S", {}),
    "T_CCD_S_WR": ([(0, "ACT", {}), (8, "ACT", {"bg": 1}), (60, "WR", {})], 60,
                   ("WR", {"bg": 1}), "T_CCD_S", {}),
    "T_CCD_L": ([(0, "ACT", {}), (12, "ACT", {"ba": 1}), (60, "RD", {})], 60,
                ("RD", {"ba": 1}), "T_CCD_L", {}),
    "T_CCD_L_WR": ([(0, "ACT", {}), (12, "ACT", {"ba": 1}), (60, "WR", {})], 60,
                   ("WR", {"ba": 1}), "T_CCD_L_WR", {}),
    "T_WTR_S": ([(0, "ACT", {}), (8, "ACT", {"bg": 1}), (60, "WR", {})], 60,
                ("RD", {"bg": 1}), "T_WTR_S", {}),
    "T_WTR_L": ([(0, "ACT", {}), (60, "WR", {})], 60, ("RD", {}), "T_WTR_L", {}),
    "T_RTP": ([(0, "ACT", {}), (60, "RD", {})], 60, ("PRE", {}), "T_RTP", {}),
    "T_WR": ([(0, "ACT", {}), (60, "WR", {})], 60, ("PRE", {}), "T_WR", {}),
    "T_RTW": ([(0, "ACT", {}), (8, "ACT", {"bg": 1}), (60, "RD", {})], 60,
              ("WR", {"bg": 1}), "T_RTW", {}),
    "T_RTW_RANK": ([(0, "ACT", {}), (2, "ACT", {"rank": 1}), (60, "RD", {})], 60,
                   ("WR", {"rank": 1}), "T_RTW", {}),
    "T_RTR_RANK": ([(0, "ACT", {}), (2, "ACT", {"rank": 1}), (60, "RD", {})], 60,
                   ("RD", {"rank": 1}), "T_RTR_RANK", {}),
    "T_WTW_RANK": ([(0, "ACT", {}), (2, "ACT", {"rank": 1}), (60, "WR", {})], 60,
                   ("WR", {"rank": 1}), "T_WTW_RANK", {}),
    "T_WTR_RANK": ([(0, "ACT", {}), (2, "ACT", {"rank": 1}), (60, "WR", {})], 60,
                   ("RD", {"rank": 1}), "T_WTR_RANK", {}),
    "T_PPD": ([(0, "ACT", {}), (8, "ACT", {"bg": 1}), (100, "PRE", {})], 100,
              ("PRE", {"bg": 1}), "T_PPD", {}),
    "T_RFC1": ([(0, "REFAB", {})], 0, ("ACT", {}), "T_RFC1", {}),
    "T_RFCSB": ([(0, "REFSB", {})], 0, ("ACT", {}), "T_RFCSB", {}),
    "T_RFCSB_REFSB": ([(0, "REFSB", {"ba": 2})], 0, ("REFSB", {"ba": 2}), "T_RFCSB", {}),
    "T_RRD_SB": ([(0, "REFSB", {})], 0, ("ACT", {"ba": 1}), "T_RRD_SB", {}),
    "T_XP": ([(0, "PDE", {}), (20, "PDX", {})], 20, ("ACT", {}), "T_XP", {}),
    "T_CPDED": ([(0, "PDE", {})], 0, ("PDX", {}), "T_CPDED", {}),
    "T_XS": ([(0, "SRE", {}), (20, "SRX", {})], 20, ("ACT", {}), "T_XS", {}),
    "T_MRD": ([(0, "MRW", {})], 0, ("ACT", {}), "T_MRD", {}),
}
TWO_X = {"T_RFCSB", "T_RFCSB_REFSB", "T_RRD_SB"}
# Message of the violation, where it is not the limit's name
MATCH = {"T_RFC1": "T_RFC", "T_RFCSB": "REFsb of index 0", "T_RRD_SB": "REFsb of index 0",
         "T_RRD_S": "T_RRD", "T_RRD_L": "T_RRD", "T_CCD_S_RD": "T_CCD", "T_CCD_S_WR": "T_CCD",
         "T_CCD_L": "T_CCD", "T_CCD_L_WR": "T_CCD", "T_WTR_S": "T_WTR", "T_WTR_L": "T_WTR",
         "T_RTW_RANK": "T_RTW", "T_RCD_RD": "T_RCD", "T_RCD_WR": "T_RCD",
         "T_RFCSB_REFSB": "T_RFCSB"}


@pytest.mark.parametrize("name", sorted(CASES))
def test_constraint_at_limit(name):
    setup, base, (cmd, fields), limit_name, limits = CASES[name]
    refresh = {"MODE_2X": 1} if name in TWO_X else None
    limit = dict(RESET_LIMITS, **limits)[limit_name]
    run(setup + [(base + limit, cmd, fields)], limits, refresh)
    with pytest.raises(TimingViolation, match=MATCH.get(name, name)):
        run(setup + [(base + limit - 1, cmd, fields)], limits, refresh)


def test_rfc2_in_2x_mode():
    run([(0, "REFAB", {}), (353, "ACT", {})], refresh={"MODE_2X": 1})
    with pytest.raises(TimingViolation, match="T_RFC"):
        run([(0, "REFAB", {}), (352, "ACT", {})], refresh={"MODE_2X": 1})


def test_auto_precharge_point():
    # RD with auto-precharge at 40: precharge at max(T_RAS, 10 + T_RTP) = 71, ACT from 107
    run([(0, "ACT", {}), (40, "RD", {"ap": True}), (107, "ACT", {})])
    with pytest.raises(TimingViolation, match="T_RP"):
        run([(0, "ACT", {}), (40, "RD", {"ap": True}), (106, "ACT", {})])
    # WR with auto-precharge at 40: precharge at 40 + T_WR = 148, ACT from 184
    run([(0, "ACT", {}), (40, "WR", {"ap": True}), (184, "ACT", {})])
    with pytest.raises(TimingViolation, match="T_RP"):
        run([(0, "ACT", {}), (40, "WR", {"ap": True}), (182, "ACT", {})])
    with pytest.raises(TimingViolation, match="bank closed"):
        run([(0, "ACT", {}), (40, "RD", {"ap": True}), (60, "RD", {})])


def test_bank_state():
    with pytest.raises(TimingViolation, match="bank closed"):
        run([(0, "RD", {})])
    with pytest.raises(TimingViolation, match="bank open"):
        run([(0, "ACT", {}), (200, "ACT", {})])
    with pytest.raises(TimingViolation, match="bank open"):
        run([(0, "ACT", {"bg": 5}), (200, "REFAB", {})])
    with pytest.raises(TimingViolation, match="PRE: bank closed"):
        run([(0, "PRE", {})])
    # PREab closes every bank, and REFab needs T_RP after it
    run([(0, "ACT", {}), (8, "ACT", {"bg": 3}), (80, "PREAB", {}), (116, "REFAB", {})])
    with pytest.raises(TimingViolation, match="T_RP"):
        run([(0, "ACT", {}), (8, "ACT", {"bg": 3}), (80, "PREAB", {}), (114, "REFAB", {})])


def test_power_states():
    with pytest.raises(TimingViolation, match="power state pd"):
        run([(0, "PDE", {}), (40, "ACT", {})])
    with pytest.raises(TimingViolation, match="power state sr"):
        run([(0, "SRE", {}), (40, "PDE", {})])
    with pytest.raises(TimingViolation, match="power state active"):
        run([(0, "SRX", {})])
    # Other ranks are not affected
    run([(0, "PDE", {}), (2, "ACT", {"rank": 1})])


def test_refsb_only_in_2x():
    with pytest.raises(TimingViolation, match="1x mode"):
        run([(0, "REFSB", {})])


def test_ranks_in_different_modes():
    # Rank 1 goes to 2x mode with its MRW, rank 0 stays in 1x mode
    setup = [(0, "MRW", {"rank": 1, "op": MR4_2X}), (40, "REFAB", {}), (42, "REFAB", {"rank": 1})]
    checker = run(setup + [(42 + 353, "ACT", {"rank": 1}), (40 + 650, "ACT", {})])
    assert (checker.rank_mode(0, 0), checker.rank_mode(0, 1)) == (False, True)
    with pytest.raises(TimingViolation, match="T_RFC"):
        run(setup + [(42 + 352, "ACT", {"rank": 1})])
    with pytest.raises(TimingViolation, match="T_RFC"):
        run(setup + [(40 + 649, "ACT", {})])
    # REFsb goes to the 2x rank only
    run(setup + [(42 + 353, "REFSB", {"rank": 1, "ba": 2})])
    with pytest.raises(TimingViolation, match="1x mode"):
        run(setup + [(40 + 650, "REFSB", {"ba": 2})])
    # The other sub-channel keeps its own modes
    with pytest.raises(TimingViolation, match="1x mode"):
        run(setup + [(100, "REFSB", {"sc": 1, "rank": 1})])


def test_rfc_of_the_refab_mode():
    # T_RFC2 after a REFab in 2x mode, T_RFC1 after one in 1x mode
    refresh = {"MODE_2X": 1}
    run([(0, "REFAB", {}), (353, "ACT", {})], refresh=refresh)
    run([(0, "MRW", {"op": MR4_1X}), (31, "REFAB", {}), (31 + 650, "ACT", {})], refresh=refresh)
    with pytest.raises(TimingViolation, match="T_RFC"):
        run([(0, "MRW", {"op": MR4_1X}), (31, "REFAB", {}), (31 + 649, "ACT", {})],
            refresh=refresh)
    # A write of another mode register keeps the mode
    run([(0, "MRW", {"op": 2 << 8}), (31, "REFAB", {}), (31 + 353, "ACT", {})], refresh=refresh)
    with pytest.raises(TimingViolation, match="1x mode"):
        run([(0, "MRW", {"op": MR4_1X}), (31, "REFSB", {})], refresh=refresh)


def test_rfc_after_leaving_2x():
    # The MRW out of 2x mode leaves T_RFC2 from the REFab issued in 2x mode
    steps = [(0, "REFAB", {}), (353, "MRW", {"op": MR4_1X})]
    checker = run(steps + [(384, "ACT", {})], refresh={"MODE_2X": 1})
    assert not checker.rank_mode(0, 0)
    with pytest.raises(TimingViolation, match="T_MRD"):
        run(steps + [(383, "ACT", {})], refresh={"MODE_2X": 1})
    # The rule of the timing unit takes T_RFC1 of the rank's new mode instead
    run(steps + [(650, "ACT", {})], refresh={"MODE_2X": 1}, rfc_current_mode=True)
    with pytest.raises(TimingViolation, match="T_RFC"):
        run(steps + [(649, "ACT", {})], refresh={"MODE_2X": 1}, rfc_current_mode=True)


def test_rank_mode_set_by_bench():
    checker = Ddr5TimingChecker()
    checker.set_rank_mode(1, 0, True)
    checker.command(0, 1, 0, "REFSB", ba=3)
    with pytest.raises(TimingViolation, match="1x mode"):
        checker.command(2, 1, 1, "REFSB", ba=3)
    # A REFab keeps the T_RFC of its own mode when the mode is set after it
    checker.command(10, 1, 1, "REFAB")
    checker.set_rank_mode(1, 1, True)
    assert checker.violations(10 + 353, 1, 1, "ACT") == ["T_RFC"]
    checker.command(10 + 650, 1, 1, "ACT")
    # With the rule of the timing unit the bound follows the mode set since the REFab
    checker = Ddr5TimingChecker(rfc_current_mode=True)
    checker.command(0, 0, 1, "REFAB")
    assert checker.violations(353, 0, 1, "ACT") == ["T_RFC"]
    checker.set_rank_mode(0, 1, True)
    checker.command(353, 0, 1, "ACT")


def test_command_bus_overlap():
    with pytest.raises(TimingViolation, match="overlaps"):
        run([(0, "ACT", {}), (1, "ACT", {"rank": 1})])
    run([(0, "ACT", {}), (2, "ACT", {"rank": 1})])
    run([(0, "ACT", {}), (0, "ACT", {"sc": 1})])


def test_limit_change_applies_to_past_commands():
    checker = run([(0, "ACT", {})])
    checker.set_limits({"T_RCD": 50})
    with pytest.raises(TimingViolation, match="T_RCD"):
        checker.command(40, 0, 0, "RD")
    checker.command(50, 0, 0, "RD")
    with pytest.raises(KeyError):
        checker.set_limits({"T_NONE": 1})


def test_refresh_postpone_limit():
    refresh = {"REF_TREFI": 100, "POSTPONE": 2, "PULLIN": 1}
    checker = Ddr5TimingChecker(None, refresh, num_sc=1, num_ranks=1)
    checker.refresh_start(0)
    # Debt reaches POSTPONE + 1 = 3 at tCK 300 and 4 at tCK 400
    checker.refresh_check(400)
    with pytest.raises(TimingViolation, match="above"):
        checker.refresh_check(401)
    checker = Ddr5TimingChecker(None, refresh, num_sc=1, num_ranks=1)
    checker.refresh_start(0)
    checker.command(399, 0, 0, "REFAB")
    assert checker.debt(399, 0, 0) == 2
    checker.refresh_check(500)
    with pytest.raises(TimingViolation, match="above"):
        checker.refresh_check(501)


def test_refresh_pullin_limit():
    refresh = {"REF_TREFI": 1000, "POSTPONE": 4, "PULLIN": 1}
    checker = Ddr5TimingChecker(None, refresh, num_sc=1, num_ranks=1)
    checker.refresh_start(0)
    checker.command(10, 0, 0, "REFAB")
    assert checker.debt(10, 0, 0) == -1
    with pytest.raises(TimingViolation, match="below"):
        checker.command(700, 0, 0, "REFAB")


def test_refresh_same_bank_debt():
    refresh = {"REF_TREFI": 200, "MODE_2X": 1, "SAME_BANK": 1, "POSTPONE": 1, "PULLIN": 0}
    checker = Ddr5TimingChecker(None, refresh, num_sc=1, num_ranks=1)
    checker.refresh_start(0)
    for index in range(4):
        checker.command(100 + 2 * index, 0, 0, "REFSB", ba=index)
    assert [checker.debt(100, 0, 0, ba) for ba in range(4)] == [0, 0, 0, 0]
    # Index 3 is refreshed once more after the due point at 200, the others are not
    checker.command(400, 0, 0, "REFSB", ba=3)
    with pytest.raises(TimingViolation, match="index 0"):
        checker.refresh_check(402)


def test_stream_of_tuples():
    checker = Ddr5TimingChecker()
    checker.check_stream([(0, 0, 0, "ACT", 1, 2, 77, 0, False, False),
                          (36, 0, 0, "RD", 1, 2, 77, 5, True, True),
                          (144, 0, 0, "ACT", 1, 2, 78, 0, False, False)])
    assert checker.commands == 3
    with pytest.raises(TimingViolation, match="T_RCD"):
        checker.check_stream([(150, 0, 0, "WR", 1, 2, 78, 0, False, False)])
