Build and check flow
====================

Every check runs from the repository root through make. The Makefile sets
``LMB_ROOT`` to the repository root and exports it, because the file lists in
``rtl/`` name their sources as ``${LMB_ROOT}/...``. Everything that a target
builds goes under ``build/``, and ``make clean`` removes it.

Continuous integration calls ``.ci/run``. It installs any missing apt package
that the checks use (ccache among them), makes sure that Verilator 5 and Yosys
with ``read_slang`` are the builds in ``/usr/local/bin`` and that sby, Yices
and eqy are there, installs the Python packages pinned in
``dv/requirements.txt`` and runs ``make ci``. It passes with an empty ``HOME``.

``make ci`` starts lint, elab, formal and mutants-ci in the background, each
with its log in ``build/infra/ci``, and runs test in the foreground and
figures and coverage after it. When all of them have ended it prints the four
logs with the time each took, repeats the pytest summary line, and ends with
the total time and a line that lists the failed checks. Every check runs even
when another one fails, and the exit status is non-zero if any check failed.

Targets
-------

============== ======================================= =========================================
Target         Runs                                    Fails on
============== ======================================= =========================================
lint           Verilator ``--lint-only -Wall`` and     any Verilator warning not waived in
               slang ``-Werror`` on every shipped      ``rtl/lint_waivers.vlt``, and any slang
               file list                               warning or error
test           a build pass of every model, then       a model that does not build, a failed
               ``python3 -m pytest dv`` on the seeds   test, a collection error, or no test at
               of CI, one worker per core, models      all (pytest exit 5)
               with line and branch coverage
regress        as test, on every seed                  as test
figures        ``scripts/figures.py`` on the logs of   a missing or unreadable figure line
               ``make test``
coverage       ``scripts/coverage.py`` on the data of  a figure under 90%, a cover point of the
               the last test or regress                test plan not hit, an exclusion without
                                                       its reason, a failed test, or no data
                                                       (Coverage)
elab           Yosys with ``syn/elab.ys``              a latch, a combinational loop, an
                                                       undriven or multiply driven net
formal         sby on every task of ``formal/*.sby``,  a failed, undecided or timed-out task
               ``FORMAL_JOBS`` (2) at once
model          rumur on every ``model/*.m``            a model error or deadlock, a model that
                                                       does not build or runs past five minutes,
                                                       or no model
mutants        ``scripts/mutants.py run``              any row neither killed, proved
                                                       equivalent nor a waived survivor
mutants-ci     ``scripts/mutants.py run --ci``         as mutants, and also a row whose result
                                                       differs from its status in the table
format         ``verible-verilog-format --inplace``    (reformats ``rtl/**/*.sv``)
format-check   ``verible-verilog-format --verify``     a file that the formatter would change
ci             test, with lint, elab, formal and       any of the seven
               mutants-ci beside it, then figures and
               coverage
============== ======================================= =========================================

Model, regress, format and format-check are not part of ``make ci``.

File lists
----------

Every ``rtl/*.f`` other than ``rtl/sim_models.f`` is a shipped build.
``rtl/lmb_top.f`` builds ``lmb_top``, and a unit list ``rtl/<unit>.f`` builds
``lmb_<unit>`` (``rtl/pktdec.f`` builds ``lmb_pktdec``). ``make lint`` picks up
a new list by itself as ``lint-<unit>``. The lists leave out the simulation
models of the RAM macros. ``make lint`` adds ``rtl/sim_models.f``, a
testbench that needs the macros passes it to ``run_sim`` among its file lists,
and elaboration reads the blackboxes in ``syn/macros_bb.v`` instead. The
blackboxes carry the pin names of the ASAP7 LEF views, which differ from the
platform's own Verilog stub of the register files.

Lint
----

A waiver is one ``lint_off`` line in ``rtl/lint_waivers.vlt`` with a comment
above it that gives the reason. We keep waivers to one rule in one file, or to
a line range with ``-lines`` where a single spot needs it. The waivers at
present are these.

============== ====================== ==============================================
Rule           Where                  Reason
============== ====================== ==============================================
UNUSEDPARAM    ``rtl/*_pkg.sv``       each unit uses only some package constants
SYNCASYNCNET   reset inputs only      ``disable iff`` in the assertion macros reads
                                      the asynchronous reset in a clocked context
============== ====================== ==============================================

The second waiver matches the reset names (``rst_*ni`` and ``presetn_i``), so
a sync and async mix on any other signal still warns. slang has no waiver
file, so its warnings are fixed in the RTL. A single list can be checked on its
own, for example with ``make lint-lmb_top`` or ``make lint-pktdec``.

Elaboration
-----------

``syn/elab.ys`` reads the whole design with ``read_slang`` (with ``SYNTHESIS``
defined, so the assertions drop out), runs ``proc``, flattens the hierarchy and
then checks the netlist.

========================================== ==================================================
Check                                      Catches
========================================== ==================================================
``select -assert-none`` on latch cells     a latch from ``always_latch`` or ``always @*``
``check -assert``                          a combinational loop, a net read but never driven,
                                           conflicting drivers
``scc -expect 0``                          a combinational loop
grep for x constants in the netlist        a variable that nothing assigns
========================================== ==================================================

Note that ``read_slang`` gives a variable with no assignment the constant x
as its driver, so ``check`` cannot see it as undriven. This is why the script
writes the netlist to ``build/infra/elab.il`` and fails on any x constant in
it. A deliberate x assignment (a don't-care default in a case statement, for
example) fails the same way, so the RTL assigns a known value there. An
``always_comb`` that does not assign a signal on every path comes out of
``read_slang`` as a logic loop rather than a latch, and it is reported as a
loop. The log is ``build/infra/elab.log``.

Tests
-----

Every unit testbench is ``dv/unit/<unit>/test_<unit>.py``, and the top-level
tests are ``dv/top/test_*.py``. Each file holds the cocotb tests and one plain
pytest function ``test_<name>()`` that calls ``lmb_runner.run_sim``, which
builds the testbench with Verilator, runs it and asserts that every cocotb
test passed. Pytest collects only these functions, because the cocotb tests
run inside the simulator (``dv/conftest.py`` keeps pytest off them). Builds go
to ``build/<name>``, or under ``$LMB_BUILD`` if it is set.

A test that is known to fail stays in the suite with
``pytest.mark.xfail(reason=..., strict=True)``, and the README lists it among
the known issues. One testbench can be run alone, for example::

    python3 -m pytest dv/unit/link -p no:cacheprovider

``make test`` runs pytest twice. The first pass builds every testbench model
and simulates nothing. It runs with ``LMB_BUILD_ONLY`` set, so that
``dv/conftest.py`` keeps one test per model and ``run_sim`` skips each test
once its model is built. Every top-level test runs on the one lmb_top model of
``run_top``, so a single top-level test builds it, and each unit test function
builds its own. The longest builds start first, ``BUILD_WORKERS`` of them at
once (half the cores that ``nproc`` reports, and at least two) with ``make -j
BUILD_JOBS`` (2) each. The second pass runs every test on the finished models,
one worker per core. Verilator skips a model whose sources and options are
unchanged, so nothing is built again there, and no worker waits on another's
build. A model that does not build fails the first pass and then each of its
tests in the second.

In the second pass each worker takes one test at a time (``--dist load
--maxschedchunk 1``), and ``dv/conftest.py`` puts the tests in the order of
the run times it lists, longest first, so that the short tests fill the gaps
at the end. The times are pytest durations of earlier full runs, so
``scrub_pending_write`` (623 s) and the three commit time-out tests start at
once. A test that is not listed counts as 10 seconds. When a new test
turns out to be long, it gets a row in that list. Each outcome file in
``build/logs/results`` holds the outcome and the run time in seconds
(``passed 94.8``), which the planted-fault runs read.

CI and regression seeds
~~~~~~~~~~~~~~~~~~~~~~~

One suite serves both CI and the regression. Every test case runs in CI with
at least its first fixed seed, and the extra seeds of the long random tests
run only in ``make regress``. ``CI_SEEDS`` in ``dv/conftest.py`` says how many
seeds of each such test CI takes, counted in the order of the test's seed file
in ``dv/tests/cases``. The later seeds get the ``regress`` mark, and pytest
leaves them out unless ``LMB_REGRESS`` is set, which ``make regress`` does.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Test
     - Seeds in CI
     - Seeds only in regress
   * - ``test_stress``
     - 201, 202
     - 203, 205, 207, 208, 209, 211
   * - ``test_ecc_random`` ``ecc_random_host``
     - 101, 102
     - 105, 107 to 112, 114 to 116
   * - ``test_ecc_random`` ``ecc_random_scrub``
     - 101
     - 102, 105, 107 to 112, 114 to 116

Every other test runs all of its seeds in CI. A single regression seed can be
run by hand with its node id and ``LMB_REGRESS=1``, for example::

    LMB_REGRESS=1 python3 -m pytest "dv/top/test_stress.py::test_stress[205]" -p no:cacheprovider

Every cocotb test of a unit testbench has a bound in simulated time, which
``dv/common/lmb_budget.py`` lists per test module (and for a few long tests on
their own) and sets as the test's cocotb timeout (a shorter timeout of the
test's own stays). A bound is about three times the simulated time of the
longest test it covers, for example 120 us for the scheduler tests, whose
bandwidth tests take 37 us. A design that hangs or
slows down so far that a test runs past its bound fails that test with
``SimTimeoutError``. The bound is a cycle count and so does not depend on how
fast or busy the machine is. ``run_sim`` loads that module ahead of the test
module, so that the bounds are set before cocotb collects the tests.

Build time
~~~~~~~~~~

``make test`` spends its time on the C++ compilation of the models and on
the simulations. We keep the builds short in these ways.

* Verilator writes the code that runs every cycle and the code that runs once
  at start-up (constructors, random initial values) into separate files. The
  first is compiled with ``-O2`` and the second with ``-O0``, through the
  ``OPT_FAST``, ``OPT_GLOBAL`` and ``OPT_SLOW`` variables of Verilator's
  makefile, which ``lmb_runner`` passes in ``MAKEFLAGS``. One start-up file
  of lmb_timing, which lmb_top holds too, takes over ten minutes at ``-O2``
  on a busy machine. Never add ``-march=native``, because gcc 12 miscompiles
  under it on some hosts. The models are single-threaded (Verilator's
  default), because the workers already fill the cores.
* Every build goes through ccache, with the cache in ``build/ccache``. The
  Verilator run-time library is compiled once per run instead of once per
  testbench. ``run_sim`` runs Verilator in the build folder and gives it every
  source and include folder relative to that folder, so the C++ of a model
  does not depend on where the tree is. A planted fault is built in a copy of
  the tree under ``build/mutants``, and ccache gives it the objects of
  ``make test``'s build of the same model except where the fault changes
  Verilator's output. The link model with M001, for example, took 45 s with
  16 of its 17 objects from the cache, against 246 s from a cold cache.
  Under ``make ci`` the copies are built with coverage like the models of
  ``make test``, because a plain copy would find none of its objects there.
* Each model is built once, in the build pass, with one model per top module
  and parameter or define set. The lmb_top model, the longest build, starts
  first and gets ``LMB_TOP_BUILD_JOBS`` compilers (one per core).
* Under ``make ci`` the planted faults wait until the build pass of ``make
  test`` has ended (``build/logs/results/built``) before they build. Their
  builds then take most objects from the cache, and no more than
  ``BUILD_WORKERS`` models compile at once on the machine, each with
  ``BUILD_JOBS`` compilers.

Every top-level test holds the lmb_top model through a shared file lock for
its whole run, so that nothing rebuilds it underneath. Whether the model is
stale is checked under a second lock (``build/top_lmb.build.lock``), and only
a stale model takes the model lock exclusively. An exclusive request waits for
every shared holder, so taking it on every run, as an earlier version did,
let only one top-level test run at a time whatever the number of workers.

The figures below were measured on the same 8-core machine while a
full-design synthesis and other builds and tests ran on it, at a load average
of 21 to 41, so every wall-clock figure is several times what an idle machine
takes. CPU time is user plus system time of the whole process tree. The
concurrency of the earlier runs was read from the start and end times of
their cocotb result files.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Measurement
     - Result
   * - Top-level runs at once in a full run with eight workers, earlier lock
     - up to 1 (72 runs of 2,782 s took 2,878 s from first start to last end)
   * - Top-level runs at once under ``-n 2``, this lock
     - 2
   * - lmb_top build from a cold cache, ``make -j 4``
     - 753 s wall, 666 s CPU, of which Verilator 44 s (68 MB of C++ in 96 files)
   * - Build pass of the unit models, two at once, ``make -j 3`` each (16 built, the refresh and secded models were up to date)
     - 2,610 s wall, 1,638 s CPU
   * - Longest unit builds in that pass
     - tb_sched (both variants) 970 s and 865 s, lmb_timing without and with assertions 681 s and 463 s
   * - Build pass with every model up to date
     - 71 s wall
   * - lmb_top build after an RTL change in most units, warm cache, ``make -j 4``
     - 696 s wall
   * - Four ``test_perf`` cases and ``commit_latency`` under ``-n 2``, lmb_top built by the first run
     - 890 s wall, 888 s CPU (bandwidth_mix 82 s, latency 60 s and link_overhead 30 s once the model was built)
   * - Planted faults M016 to M018 (two runs of the unchanged tests, three rows)
     - 964 s wall, all three killed
   * - Planted faults M026 and M027 with the unchanged-tree outcome taken from a test run
     - 40 s wall, both killed

In the full run with the earlier lock, the top-level tests alone therefore
took as long as all their runs added up.

Simulation time
~~~~~~~~~~~~~~~

cocotb builds a Verilator model with ``--public-flat-rw`` by default, which
keeps every signal of the design visible to the testbench as it is written,
so Verilator can neither inline nor fold any of it. The top-level tests drive
and read the ports of lmb_top and nothing else (top-level test plan,
Testbench), so ``run_sim`` builds lmb_top without that option and with a
control file that makes only the signals of the lmb_top module public
(``PORTS_ONLY`` in ``dv/common/lmb_runner.py``). The unit testbenches keep
cocotb's default, because some of them read signals inside their unit (the
scheduler test reads ``drain_q``, for example).

We compared CPU seconds, because the machine was shared at a load average of
25 to 35 and its wall-clock times change with the load. CPU time is user plus
system time of the whole pytest process tree, and the split between the model
and the Python testbench comes from ``perf record`` at 200 Hz over the same
run. The older version is that of the restored second stage of rank
maintenance, before the refresh offers were registered, the timing unit got
its flags and the scheduler's second stage was split, and it ran the same
``swap_read_load`` test at the same time.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - lmb_top model
     - ``swap_read_load`` CPU s
     - Model
     - Python testbench
     - ``scrub_walk`` CPU s
     - Build CPU s, ``make -j 2``
   * - Older version, ``--public-flat-rw``
     - 99.8
     - 74 s
     - 22 s
     - not run
     - 545
   * - This version, ``--public-flat-rw``
     - 139.5
     - 113 s
     - 23 s
     - 431.9
     - 611
   * - This version, lmb_top signals only
     - 88.7
     - 60 s
     - 25 s
     - 179.9
     - 939

So the slowdown of this version was all in the model, and the Python
testbench cost the same. The C++ of the model grew from 69 MB to 83 MB. The
functions of lmb_timing took 27 s of the older run and 30 s of this one, so
the timing flags cost about 3 s, and the other 37 s are in the logic that
Verilator inlines into the top module, which perf cannot split by unit. In
both versions most of the model's time is in Verilator's input stage (the
``ico`` functions), which runs once at the start of every evaluation, that is
at every edge of any of the three clocks, and which holds the logic of most
units. Without ``--public-flat-rw`` the same test takes 36% less CPU time
than before and 11% less than the older version, and ``scrub_walk`` takes 58%
less than before. Verilator takes longer to optimize that model, so its build
costs about 330 CPU seconds more, once per run.

CI time on two cores
~~~~~~~~~~~~~~~~~~~~

A whole ``.ci/run`` with these changes has not been run yet. We estimate a
two-core run (``taskset -c 0,1``) as the CPU seconds of every check divided by
two, plus the longest single job. The figures of the test runs come from the
run-time table of ``dv/conftest.py`` for the seeds that CI runs, with the
top-level rows scaled by the measurements above, and the others from the last
``.ci/run`` on eight cores.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Part
     - CPU s
     - Basis
   * - Model builds of ``make test``, with coverage
     - about 3,200
     - lmb_top about 1,160 (Coverage, Cost), and 16 unit models 1,638 when
       plain, plus 25%
   * - Test runs of ``make test``, 278 nodes, with coverage
     - 7,400 to 9,400
     - run-time table, top-level rows at 0.65 to 0.95 of it (as
       ``scrub_walk`` and ``swap_read_load``) and the commit time-out and
       stress rows at 0.42 to 0.50, then 14% more for the top-level rows
   * - ``make lint`` and ``make elab``
     - about 1,000
     - wall time of the last run, one process each
   * - ``make formal``
     - up to 1,600
     - two tasks at once for 790 s
   * - ``make mutants-ci``
     - not measured
     - 28 rows, each a build from the cache and a unit test
   * - ``make figures`` and ``make coverage``
     - under 100
     -

Without the planted faults that is 13,300 to 15,300 CPU seconds, or 6,600 to
7,700 s on two cores, and the longest job (the commit-boundary proof, up to
1,400 s) comes on top, so two cores will take more than 7,000 s. The three
commit time-out tests (about 1,260 CPU seconds together in the table) will be
much shorter once the rank-wait limit can be programmed.

Logs and figures
~~~~~~~~~~~~~~~~

``make test`` keeps the output of every simulation in ``build/logs``, one file
per pytest node, named after the node with ``/`` and ``::`` replaced
(``dv.top.test_perf.py__test_perf[1-latency].log``). The same text is also
repeated on pytest's captured output, where a failing test shows it. The
outcome of each test goes to ``build/logs/results``, the pytest durations to
the end of the test log and to ``build/logs/junit.xml``, and the time of every
build that compiled anything to ``build/logs/builds.txt``.

The performance and reconfiguration tests print each measured figure on one
line of the form::

    FIGURE commit_latency <value> memory_cycles <= 1000 window=<W>

that is, the name, the value, the unit, the comparison and the target of the
statement of work (or ``none`` for a figure without a target) and any details
as ``key=value``. ``make figures`` (``scripts/figures.py``) collects these
lines from the logs into the table ``build/figures.txt``, marks each figure
as met or missed, and fails if a figure of its list is missing or a
``FIGURE`` line cannot be read. It needs the logs of a full ``make test``, and
``make ci`` runs it right after the tests. The tests assert their targets
themselves, so a missed target also fails ``make test``.

Models
------

``make model`` translates each Murphi model with rumur, compiles the C with
``cc -O2 -mcx16`` and runs it with a limit of 300 seconds (``MODEL_TIMEOUT``).
A model passes when rumur reports no error. The error trace of a failing model
is in ``build/infra/model/<name>.log``.

Mutants
-------

Mutants are one-line faults planted in a copy of the tree to show that the
tests catch real bugs. The product never carries them. They are kept in
``dv/mutants/mutants.csv``.

========= ==============================================================
Column    Content
========= ==============================================================
id        ``M001`` and up, never reused
unit      unit folder under ``rtl/``
file      RTL file, relative to the repository root
line      line number
old       the line as it is, without indentation
new       the line with the fault
test      pytest node that must catch it (``dv/unit/<unit>`` when drawn)
proof     eqy file that proves the row equivalent, empty for most rows
status    ``drawn``, or the last result written by ``run --record``
waiver    reason the mutant may survive, empty for almost every row
========= ==============================================================

A draw appends rows for one unit::

    scripts/mutants.py draw --unit link --count 6 --seed 1

The candidate lines are the statement lines of ``rtl/<unit>/*.sv`` that an
operator can change. Comments, declarations, loop headers, assertions, macro
calls and anything inside ``ifndef SYNTHESIS`` are left out, and so are lines
already in the table. A line inside an ``always_ff`` or ``always_comb`` block
or a function that holds an ``if`` or ``case`` condition, or assigns a state,
valid, ready or enable signal, counts as control logic. Half of the lines (rounded up) come from the
control lines and half from the rest. Each half is picked by ``shuf`` with the
output of ``yes <seed>`` as its random source, so the same seed on the same
files draws the same lines. The fault is one of the operators that apply to
the line, chosen with the same seed.

=================== ============================================
Operator            Example
=================== ============================================
invert condition    ``if (push)`` to ``if (!(push))``
== to !=, != to ==  ``a == b`` to ``a != b``
< to <=, > to >=    ``count_q < Depth`` to ``count_q <= Depth``
>= to >             ``a >= b`` to ``a > b``
&& to ||, || to &&  ``valid && ready`` to ``valid || ready``
constant 1 to 0     ``1'b1`` to ``1'b0``, ``'1`` to ``'0``
constant 0 to 1     ``1'b0`` to ``1'b1``, ``'0`` to ``'1``
drop increment      ``ptr_q + 1'b1`` to ``ptr_q``
swap ternary        ``s ? a : b`` to ``s ? b : a``
valid to 0          ``out_valid_o = x;`` to ``out_valid_o = 1'b0;``
=================== ============================================

The unit owner then sets the test column to the test that should catch each
row. Later draws only add rows. A row leaves the table only when it does not
build or its line is gone.

``scripts/mutants.py run`` groups the rows by test file and runs each group
in one folder under ``build/mutants``, the group with the longest tests
first. Under ``make ci`` a row whose test runs for 300 seconds or more gets a
group of its own, so that the rows of the scheduler tests run at the same
time. Each test of a
group must pass on an unchanged copy, because a test that already fails
cannot judge a mutant. On its own the tool runs that test first. In ``make
ci`` it takes the outcome from the ``make test`` that runs beside it instead
(``--baseline build/logs/results``), runs the rows meanwhile and judges them
once the outcome is there, and runs the test itself only if ``make test``
ended without one. Once ``make test`` has ended, more copies run at once
(``--jobs-after``). For each row it copies the repository (without
``build/`` and ``.git``) into the folder, finds the old text (doc/mutants.rst
says how a moved line is found) and applies the new text. Verilator then lints
the unit's own file list (or, for a unit without one, every list that holds
the file) to see that the copy still builds, the test's model is built on its
own, and the test runs with ``--runxfail``.

A hung or slowed simulation is ended by the testbench, through its own
watchdog or the simulated-time bound of every unit test, so the result of a
row never depends on the speed of the machine. A CPU-time limit backs this
up. Each process of a run may take ten times the test's CPU seconds on the
unchanged tree (``--timeout-factor``), and at least 600 CPU seconds
(``--timeout``). Under ``--baseline`` those are the CPU seconds of ``make
test`` if it has written them when the run starts, and otherwise those that
``dv/common/lmb_run_times.py`` lists for the test. A wall-clock limit four
times as long (``--wall-factor``) only ends a stuck run, because beside
``make test`` the wall time of a run can be several times its CPU time. The
end of either limit is reported as ``timeout``, a failure, and never as a
kill, although the simulator stopped by ``SIGXCPU`` fails the test like one.
Each process of the lint and the model build may take an hour of CPU time,
with four hours of wall time as the backstop, because a build time does not
scale with the test. A row that names a proof file in its proof column is
judged by eqy instead.

============= ===============================================================
Result        Meaning
============= ===============================================================
killed        the test failed, which is the aim
equivalent    eqy proved the faulty copy equal to the design
survived      the test passed with the fault in place
not proved    eqy did not prove the row's proof
undecided     the proof ran past its limit (``--proof-timeout``, 1,800 s)
no build      the mutated copy does not compile, so the row must be removed
timeout       the test or its build ran past its CPU or wall-clock limit
gone          the old text is on no line near the recorded one
ambiguous     two lines equally near the recorded one hold the old text
test fails    the test fails without the mutant too
no test ran   pytest collected no test (exit 5), so the test column is wrong
error N       pytest ended with exit code N (collection or usage error)
no proof      the proof file named by the row is missing
============= ===============================================================

The run fails on any result other than killed or equivalent, except survived
on a waived row, and on more than two waived rows in the table. A survivor
gets a new test, or is proved equivalent with eqy, or is waived with the
reason. A row whose old text is gone or ambiguous is reported on its own line
as an error, and must leave the table by hand.

Every row runs in every run, the waived ones too. With ``--ci`` the run also
fails on a row whose result differs from its status column, so the committed
table always holds the outcome of the last run and no row stays ``drawn``.
Each row prints the CPU seconds of its lint, model build and run (or of its
proof), and the run ends with their sum. ``--unit`` and ``--id``
limit a run to one unit or to some rows, ``--jobs`` sets how many copies run
at once, ``--proofs`` and ``--proof-jobs`` how many proofs and how many
partitions of each, ``--keep`` keeps the mutated copies for debugging, and
``--record`` writes each result and the line it was found on into the table.
``scripts/mutants.py apply <row> <file>`` writes the faulty copy of one RTL
file, which the proofs use.
