"""Expected run seconds of the tests, which order make test and bound the planted-fault runs."""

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
    ("dv/top/test_perf.py::test_perf[1-latency]", 105),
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


def expected_seconds(nodeid):
    for prefix, seconds in SECONDS:
        # a whole name only: test_timing is not a prefix of test_timing_column_pair
        if nodeid.startswith(prefix) and nodeid[len(prefix):len(prefix) + 1] in ("", "/", ":", "[", "-"):
            return seconds
    return DEFAULT_SECONDS if nodeid.startswith(("dv/top/", "dv/unit/")) else 1
