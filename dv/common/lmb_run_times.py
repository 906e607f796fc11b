"""Expected run seconds of the tests, which order make test and bound the simulations of every
test and of the planted-fault runs."""

# CPU seconds of the tests, from the outcome files of a make ci on two cores: every test
# that took 20 s or more, then the median of each test file for the rest. The first row
# whose node id prefix matches counts. Under --dist load with --maxschedchunk 1 the longest
# tests start first and the short ones fill in at the end. The planted-fault runs take a
# test's row as its run time until make test has measured it. The three open-page cases of
# test_scrub were timed in a run of the whole file on eight cores, and are scaled by the ratio
# of scrub_walk, scrub_correct, scrub_uncorrectable and scrub_pending_write to their rows
# (3.05). The row of test_latency_range is the median of its first seeds in a run of that
# file alone on eight cores, and the row of scrub_rate_raised comes from a run of its file with
# two workers on eight shared cores. The row of test_mend_refresh is the longest of its make
# test seeds in a run of that file with three workers, without coverage.
SECONDS = [
    ("dv/top/test_scrub.py::test_scrub[scrub_pending_write-41]", 253),
    ("dv/unit/timing/test_timing.py::test_timing", 176),
    ("dv/unit/refresh/test_refresh.py::test_refresh[sleep]", 123),
    ("dv/top/test_scrub.py::test_scrub[scrub_walk-29]", 109),
    ("dv/top/test_mend_sched.py::test_mend_sched[scrub_rate_raised-1]", 109),
    ("dv/top/test_scrub.py::test_scrub[scrub_correct-31]", 103),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_read_bandwidth_admission_rate]", 102),
    ("dv/unit/refresh/test_refresh.py::test_refresh[modes]", 96),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_read_bandwidth_admission_rate]", 94),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_read_bandwidth]", 90),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_column_waits_for_offer]", 91),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_column_waits_for_offer]", 90),
    ("dv/unit/refresh/test_refresh.py::test_refresh[refresh]", 82),
    ("dv/top/test_stress.py::test_stress[202]", 82),
    ("dv/top/test_scrub.py::test_scrub[scrub_uncorrectable-39]", 78),
    ("dv/top/test_stress.py::test_stress[201]", 78),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_mix_bandwidth]", 76),
    ("dv/top/test_maint.py::test_maint[self_refresh-19]", 74),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_mix_bandwidth]", 74),
    ("dv/unit/rdret/test_rdret.py::test_rdret", 73),
    ("dv/unit/queues/test_queues.py::test_queues", 71),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_timeout_rate]", 68),
    ("dv/top/test_reconfig.py::test_reconfig[4-refresh_rate_load]", 63),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_random_mix_other_timing]", 62),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_random_mix_other_timing]", 62),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_read_bandwidth]", 61),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_timeout_retire]", 58),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_register_reset]", 55),
    ("dv/top/test_reconfig.py::test_reconfig[4-power_settings_load]", 54),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_random_mix_idle]", 54),
    ("dv/top/test_scrub.py::test_scrub[scrub_open_walk-59]", 50),
    ("dv/top/test_reconfig.py::test_reconfig[4-retire_during_drain]", 50),
    ("dv/unit/rdret/test_rdret.py::test_rdret_layout", 49),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_random_mix_closed]", 49),
    ("dv/top/test_reconfig.py::test_reconfig[4-swap_mix_load]", 48),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_random_mix_closed]", 47),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_random_mix_idle]", 46),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_timeout_register_reset]", 45),
    ("dv/top/test_reconfig.py::test_reconfig[4-refresh_bank_mode_load]", 44),
    ("dv/top/test_reconfig.py::test_reconfig[4-retire_writes_below_low_mark]", 44),
    ("dv/top/test_ecc_random.py::test_ecc_random[ecc_random_scrub-101]", 40),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_random_mix_open]", 40),
    ("dv/top/test_reconfig.py::test_reconfig[4-swap_read_load]", 37),
    ("dv/top/test_review.py::test_review[3-review_commit_register_reset]", 37),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_random_mix_open]", 37),
    ("dv/top/test_reconfig.py::test_reconfig[4-scheduling_changes]", 35),
    ("dv/top/test_reconfig.py::test_reconfig[4-retire_and_return]", 34),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_latency]", 34),
    ("dv/top/test_scrub.py::test_scrub[scrub_open_host-61]", 33),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_refresh_postponed]", 32),
    ("dv/top/test_perf.py::test_perf[1-latency]", 80),
    ("dv/top/test_maint.py::test_maint[power_down-17]", 28),
    ("dv/top/test_reconfig.py::test_reconfig[4-mem_reset_after_commits]", 28),
    ("dv/top/test_reconfig.py::test_reconfig[4-link_reset_after_commits]", 27),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_retire_during_drain]", 26),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_every_group]", 26),
    ("dv/unit/formal_twins/test_cfg_twins.py::test_cfg_twins", 26),
    ("dv/unit/refresh/test_refresh.py::test_refresh[returns]", 25),
    ("dv/top/test_apb.py::test_apb[1-counters_after_reset]", 25),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_link_reset]", 22),
    ("dv/unit/sched/test_sched.py::test_sched_model_timing[test_retire_during_drain]", 20),
    ("dv/top/test_reconfig.py::test_reconfig[4-commit_no_group]", 20),
    ("dv/unit/sched/test_sched.py::test_sched_rtl_timing[test_refresh_at_limit_row_hits]", 20),
    ("dv/top/test_scrub.py::test_scrub[scrub_open_rate-67]", 18),
    ("dv/top/test_scrub.py", 91),
    ("dv/unit/refresh/test_refresh.py", 82),
    ("dv/top/test_stress.py", 80),
    ("dv/unit/queues/test_queues.py", 71),
    ("dv/top/test_reconfig.py", 32),
    ("dv/unit/rdret/test_rdret.py", 26),
    ("dv/unit/formal_twins/test_cfg_twins.py", 26),
    ("dv/unit/sched/test_sched.py", 20),
    ("dv/top/test_mend_refresh.py", 20),
    ("dv/unit/wdata/test_wdata.py", 19),
    ("dv/top/test_apb.py", 18),
    ("dv/unit/cfg/test_cfg.py", 18),
    ("dv/unit/timing/test_timing.py", 17),
    ("dv/unit/formal_twins/test_link_twins.py", 17),
    ("dv/top/test_top_sched.py", 15),
    ("dv/top/test_perf.py", 14),
    ("dv/unit/queues/test_queues_select.py", 13),
    ("dv/top/test_ecc_random.py", 12),
    ("dv/top/test_latency_range.py", 11),
    ("dv/top/test_review.py", 11),
    ("dv/unit/secded/test_secded.py", 11),
    ("dv/top/test_data.py", 9),
    ("dv/top/test_maint.py", 9),
    ("dv/top/test_reset.py", 8),
    ("dv/top/test_ecc.py", 8),
    ("dv/top/test_order.py", 8),
    ("dv/top/test_top_link.py", 7),
    ("dv/unit/queues/test_queues_order.py", 5),
]
# A node in no row: a testbench run is assumed to be short, a plain Python test shorter
DEFAULT_SECONDS = 10


def expected_seconds(nodeid):
    for prefix, seconds in SECONDS:
        # a whole name only: test_timing is not a prefix of test_timing_column_pair
        if nodeid.startswith(prefix) and nodeid[len(prefix):len(prefix) + 1] in ("", "/", ":", "[", "-"):
            return seconds
    return DEFAULT_SECONDS if nodeid.startswith(("dv/top/", "dv/unit/")) else 1


def longest_seconds(nodeid):
    """Most seconds of any row of the node's test file, or the node's own expected seconds
    when the file has no row. A node without a row of its own, such as a regression seed,
    may run as long as the longest node of its file."""
    path = nodeid.split("::")[0]
    rows = [seconds for prefix, seconds in SECONDS if prefix.split("::")[0] == path]
    return max(rows, default=expected_seconds(nodeid))
