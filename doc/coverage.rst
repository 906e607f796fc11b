Coverage
========

Coverage is taken from the runs of ``make test`` itself. Every testbench model
of ``make test`` (and of ``make regress``) is built once, with Verilator's
``--coverage-line`` and ``--coverage-user``, and every simulation writes its
own data file to ``build/coverage/data``. ``make coverage`` then merges the
files with ``verilator_coverage`` into ``build/coverage/merged.dat``, sums the
points per unit, checks the cover points of the test plan, and fails when a
figure is under 90%, a cover point is not hit, an exclusion has no reason or
a test of that run did not pass, because then the figures are not those of a
passing suite.
``make ci`` runs it right after ``make test``, so CI simulates the suite once
and gets its coverage from those runs.

``make test COVERAGE=0`` builds plain models and leaves no data, and ``make
coverage`` then fails because it has nothing to read. A test run by hand with
pytest builds a plain model unless ``LMB_COVERAGE=1`` is set. Note that the
plain and the instrumented model of a testbench share one build folder, so
switching between them builds the model again, mostly from the compiler cache.

What is measured
----------------

Verilator's line coverage puts a counter on every block of statements and
every case item (line points, ``v_line``), and one on each side of every
``if`` and every ``?:`` (branch points, ``v_branch``). An ``if`` without an
``else`` still has an else point, which counts the cycles the condition was
false. A continuous ``assign`` without ``?:`` has no point. Toggle coverage is
not collected.

We count the points of the files under ``rtl/``. The RAM models in
``rtl/sim`` are left out, because they stand in for the macros and are not
shipped. A module that is built into several testbenches (lmb_link in its
unit testbench and in lmb_top, for example) counts once per source place, and
a point counts as hit when any test hit it. A unit is a folder of ``rtl/``,
and ``rtl/lmb_top.sv`` is the unit ``top``. Packages count with their folder,
so the functions of ``rtl/pkg/lmb_pkg.sv`` are the unit ``pkg``.

Every unit and the whole RTL must reach 90% of its line points and 90% of its
branch points. A point can be excluded only by a row of
``dv/coverage/exclusions.txt``, which names the file, the text of the line and
the reason. A row without all three fails the report, every exclusion is
counted in the report, and an exclusion that no longer matches a point fails
the report too, so that a stale row is noticed.

There are eight exclusions. Seven are the lines of the constant functions in
``lmb_link_crc``, which compute the localparams ``ROWS`` and ``OFFSET``.
Verilator evaluates them at elaboration, so their points can never count.
Without these exclusions the link would stay under 90% of its line points.
With them it reaches all of its 52 line and 92 branch points in the
``make ci`` of the ``.ci/run`` of commit e6cc15c.
The eighth is the NOP item of ``cmd_allowed`` in the scheduler's command
checker, because the checker calls that function only for commands other than
NOP.

Note that Verilator counts no branch or case item whose only statement is
``return``. Such a point stays at zero however often a test reaches it, so
every function is written to return once, at the end, as ``cmd_allowed`` and
``bank_state_allows`` of the scheduler's command checker and ``rank_level`` of
the scheduler package do. With the checker's own unit test
(``dv/unit/sched/test_sched_check.py``, described in Command scheduler
(lmb_sched), Verification), lmb_sched reaches all of its 135 line and 180
branch points in the same ``make ci``.

A figure under the target that the README's known-issues list carries has a
row in ``dv/coverage/shortfalls.txt`` (unit, line or branch, and the reason).
The report prints such a figure and does not fail on it, and it names a listed
figure that has reached the target, so that its row can go. Any other figure
under the target fails the report.

The figures of ``make test`` are those of the seeds that CI runs. ``make
regress`` runs every seed (Build and check flow, Tests), and ``make
coverage`` after it reports the whole set.

Cover points
------------

The cover points are those of the top-level test plan (Cover points).
``dv/coverage/cover_points.txt`` gives the evidence for each of them, under
its name as the plan's table spells it. There are three kinds of evidence.

============ ==================================================================
Evidence     Holds when
============ ==================================================================
``point``    a line or branch point on a line of the named file that holds the
             given text was reached (an else point does not count)
``cover``    the named ``LMB_COVER`` property, given as module and property,
             was hit in any model
``test``     every test whose node id starts with the given text ran in the
             last ``make test`` or ``make regress`` and passed
============ ==================================================================

For example, the address modes are shown by the case items of
``lmb_pktdec_rd`` and ``lmb_pktdec_wr`` for the 16-bit and 8-bit deltas and
the full-address branch, together with the directed ``delta_modes`` test. A
cover point of the plan with no evidence, evidence for a name that is not in
the plan, and evidence whose file line no longer exists all fail the report.
The outcomes come from ``build/logs/results``, which ``make test`` writes. The
RTL's own ``LMB_COVER`` properties are counted too (``--coverage-user``), and
the summary lists each with its count. Only those named by ``cover`` evidence
are checked.

Reports
-------

================================ =================================================
File                             Contents
================================ =================================================
``build/coverage/summary.txt``   line and branch figures per unit and in all, the
                                 cover points and every check that failed
``build/coverage/missed.txt``    every point that no test reached, with its line
``build/coverage/merged.dat``    the merged data, for ``verilator_coverage
                                 --annotate``
``build/coverage/data``          one data file per simulation
================================ =================================================

Cost
----

Instrumentation makes every model larger and its runs slower, but CI still
simulates the suite only once. The cost has not been measured on this
version. On earlier sources, with only the ports of the lmb_top model public,
coverage changed the build of that model very little and made a top-level run
noticeably longer. The data files of a run are small, and merging and
checking them is quick next to the tests.
