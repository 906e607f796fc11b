Coverage
========

``make coverage`` measures how much of the RTL the test suite exercises. It
builds every testbench model again with Verilator's ``--coverage-line`` and
``--coverage-user``, under ``build/coverage`` so that the models of ``make
test`` stay as they are, and runs the whole suite on them the way ``make
test`` does: a build pass, then every test, longest first. Each simulator run
writes its own data file to ``build/coverage/data``. ``scripts/coverage.py``
then merges the files with ``verilator_coverage`` into
``build/coverage/merged.dat``, sums the points per unit, checks the test
plan's cover points, and fails when a figure is under 90% or a cover point is
not hit. ``make coverage-report`` does the last step alone on the data that
is there.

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
the reason, and every exclusion is counted in the report. An exclusion that
no longer matches a point fails the report, so that a stale row is noticed.

The only exclusions are the seven lines of the constant functions in
``lmb_link_crc``, which compute the localparams ``ROWS`` and ``OFFSET``.
Verilator evaluates them at elaboration, so their points can never count.
We ran the link's unit test, ``test_top_link`` and
``random_data_backpressure`` on the coverage models, outside ``make
coverage``, and reported them with ``scripts/coverage.py``. The link then
reaches 100% of its 52 line and 92 branch points, against 89.7% of 58 lines
and 97.9% of 94 branches without the exclusions.

Cover points
------------

The cover points are those of the test plan (doc/testplan.rst, Cover points).
``dv/coverage/cover_points.txt`` gives the evidence for each of them, under
its name as the plan's table spells it. There are two kinds of evidence.

============ ==================================================================
Evidence     Holds when
============ ==================================================================
``point``    a line or branch point on a line of the named file that holds the
             given text was reached (an else point does not count)
``test``     every test whose node id starts with the given text ran under
             ``make coverage`` and passed
============ ==================================================================

For example, the address modes are shown by the case items of
``lmb_pktdec_rd`` and ``lmb_pktdec_wr`` for the 16-bit and 8-bit deltas and
the full-address branch, together with the directed ``delta_modes`` test. A
cover point of the plan with no evidence, evidence for a name that is not in
the plan, and evidence whose file line no longer exists all fail the report.
The RTL's own ``LMB_COVER`` properties are counted too (``--coverage-user``),
and the summary lists each with its count, but they are not checked.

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
``build/coverage/junit.xml``     the test results of the coverage run
================================ =================================================

``make coverage`` runs for about as long as ``make test`` and the builds
again, so it is not part of ``make ci``.
