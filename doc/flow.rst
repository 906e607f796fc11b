Build and check flow
====================

Every check runs from the repository root through make. The Makefile sets
``LMB_ROOT`` to the repository root and exports it, because the file lists in
``rtl/`` name their sources as ``${LMB_ROOT}/...``. Everything that a target
writes goes under the build folder, ``build/`` unless ``BUILD`` names another
one, and ``make clean`` removes it (Build folder). The paths below are those
of the default folder.

Continuous integration calls ``.ci/run``. It installs any missing apt package
that the checks use (ccache among them), makes sure that Verilator 5 and Yosys
with ``read_slang`` are the builds in ``/usr/local/bin`` and that sby, Yices,
Bitwuzla and eqy are there, installs the Python packages pinned in
``dv/requirements.txt`` and runs ``make ci``. It passes with an empty ``HOME``.

``make ci`` starts lint, elab, formal and mutants-ci in the background, each
with its log in ``build/infra/ci``, and runs test in the foreground and
figures and coverage after it. When all of them have ended it prints the four
logs with the wall and CPU seconds each took, repeats the pytest summary line,
and ends with the wall and CPU seconds of the whole run and a line that lists
the failed checks. Every check runs even when another one fails, and the exit
status is non-zero if any check failed.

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
formal         sby on every task of ``formal/*.sby``,  a failed or undecided task, or one that
               ``FORMAL_JOBS`` (2) at once, each       reaches its CPU or wall-clock limit
               process held to ``FORMAL_CPU``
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
writes the netlist to ``elab.il`` in the work folder (``build/infra`` unless
``BUILD`` names another) and fails on any x constant in
it. A deliberate x assignment (a don't-care default in a case statement, for
example) fails the same way, so the RTL assigns a known value there. An
``always_comb`` that does not assign a signal on every path comes out of
``read_slang`` as a logic loop rather than a latch, and it is reported as a
loop. The log is ``elab.log`` in the same folder.

Tests
-----

The tests of a unit are ``dv/unit/<unit>/test_<unit>.py`` and, for some
units, further ``test_*.py`` files beside it. The twins of the formal
harnesses are in ``dv/unit/formal_twins``, and the top-level tests are
``dv/top/test_*.py``. Each file holds its cocotb tests and one or more plain
pytest functions, some of them parametrized, that call
``lmb_runner.run_sim``, which builds the testbench with Verilator, runs it
and asserts that every cocotb test passed. Only ``test_ddr5_check.py`` of
the scheduler simulates nothing, and holds plain Python tests of the DDR5
checker. Pytest collects only the plain functions, because the cocotb tests
run inside the simulator (``dv/conftest.py`` keeps pytest off them). A model
is built in ``<name>`` under ``$LMB_BUILD``, which make sets from ``BUILD``,
and under ``build/`` when it is not set.

A test that is known to fail stays in the suite with
``pytest.mark.xfail(reason=..., strict=True)``, and the README lists it among
the known issues. One testbench can be run alone, for example::

    python3 -m pytest dv/unit/link -p no:cacheprovider

``make test`` runs pytest twice. The first pass builds every testbench model
and simulates nothing. It runs with ``LMB_BUILD_ONLY`` set, so that
``dv/conftest.py`` keeps one test per model and ``run_sim`` skips each test
once its model is built. The top-level tests run on the one lmb_top model of
``run_top``, so a single top-level test builds it, and each unit test function
builds its own. The exception is ``test_reduced_marks``, which runs on a second
lmb_top built with the defines of ``GATE_SIZES`` in the Makefile (8 write
slots and 16 read tags, as ``make synth-gate`` builds it). Its file names that
model in ``TOP_MODEL``, so the build pass counts it as a model of its own.
The models with the longest builds start first, in the order of
``BUILD_FIRST`` in ``dv/conftest.py`` (lmb_top, the scheduler's two models,
the timing unit's, then the others), ``BUILD_WORKERS`` of them at once (half
the cores that ``nproc`` reports, and at least two) with ``make -j
BUILD_JOBS`` (2) each, and each worker takes one model at a time in that order
(``--dist load --maxschedchunk 1``). The second pass runs every test on the
finished models, one worker per core. Verilator skips a model whose sources
and options are unchanged, so nothing is built again there, and no worker
waits on another's build. A model that does not build fails the first pass and
then each of its tests in the second.

In the second pass each worker takes one test at a time (``--dist load
--maxschedchunk 1``), and ``dv/conftest.py`` puts the tests in the order of
their expected run times, longest first, so that the short tests fill the
gaps at the end. The expected times come from the run-time table in
``dv/common/lmb_run_times.py``. It holds the CPU seconds of every test that
took 20 s or more in the outcome files of a ``make ci`` on two cores, then the
median of each test file for the rest, and the first row whose node id
prefix matches a test counts. A test of ``dv/top`` or ``dv/unit`` that no row
matches counts as 10 seconds, and any other test as 1. When a new test turns
out to be long, it gets a row in that table. The table is a module of its
own, so that the planted-fault tool can load it without pytest, which the
Python that eqy runs the tool with does not have. Each outcome file in
``build/logs/results`` holds the outcome, the wall seconds and the CPU
seconds of the test (``passed <seconds> <CPU seconds>``), which the
planted-fault runs read.

CI and regression seeds
~~~~~~~~~~~~~~~~~~~~~~~

One suite serves both CI and the regression. Every test case runs in CI with
at least its first fixed seed, and the extra seeds of the long random tests
run only in ``make regress``. ``CI_SEEDS`` in ``dv/conftest.py`` says how
many seeds of each such test CI takes, counted in the order of the test's seed
file in ``dv/tests/cases``. The later seeds get the ``regress`` mark, and
pytest leaves them out unless ``LMB_REGRESS`` is set, which ``make regress``
does. The one exception to the first rule is ``test_reduced_marks``, whose
file carries the ``regress`` mark itself, so that none of its cases runs in
CI. Its reduced lmb_top, built on its own by pytest, took 373 CPU s with an
empty compiler cache, and 502 CPU s when it was built with coverage after that.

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
   * - ``test_reduced_marks``
     - none
     - 1 to 3 of ``marks_above_slots_*``, 4 to 6 of ``marks_at_reset_*``

Every other test runs all of its seeds in CI. A single regression seed can be
run by hand with its node id and ``LMB_REGRESS=1``, for example::

    LMB_REGRESS=1 python3 -m pytest "dv/top/test_stress.py::test_stress[205]" -p no:cacheprovider

Bounds of a test
~~~~~~~~~~~~~~~~

Every cocotb test has a bound in simulated time, which
``dv/common/lmb_budget.py`` sets as the test's cocotb timeout (a shorter
timeout of the test's own stays). ``run_sim`` loads that module ahead of the
test module, so that the bounds are set before cocotb collects the tests. A
bound is a cycle count and so does not depend on how fast or busy the
machine is.

A unit test takes its bound from ``BOUNDS_US`` in that module, which lists
the test modules (and a few long tests on their own). A bound there is about
three times the simulated time of the longest test it covers, for example
120 us for the scheduler tests, whose bandwidth tests take 37 us.

A top-level test, one on lmb_top, may run twice its own simulated time and
at least 20 us. The simulated time of every cocotb test of ``dv/top``, the
longest of its CI seeds, is in ``dv/common/lmb_sim_times.py``. A test without
a row there takes the longest row of its file, and a file without rows the
longest row of all. The table was measured on the design as it is, and
``scripts/sim_times.py`` prints it again from the results files that the
runs leave in ``$(BUILD)/top_lmb``, so a test whose simulated time changes for
good gets its row measured again. Two seeds of one test differed by up to
10% in the run the table comes from (``test_stress`` 42.5 and 46.2 us,
``random_data_backpressure`` 14.6 and 16.0 us). In a run of every
regression seed, which have no rows of their own, none took more than 1.13
times the row of its test (``test_stress`` seed 203, 51.9 us), well inside
the factor of two. That run was on sources older than commit 9f23965
(22 December), before the mends of this version. The longest test, ``test_scrub`` scrub_pending_write, runs 183 us in 253
CPU s (its row in the run-time table), so a hang there fails after about 500
CPU s instead of the 1,265 s of its CPU bound. Most top-level tests run under
35 us and fail a hang far sooner.

When a test reaches its bound, cocotb ends it with ``SimTimeoutError``.
``run_sim`` reads the results file, and a test that failed after running as
long as its bound is a stop, because the bound ends a test at that time
while a shorter timeout of its own ends it sooner. The pytest test then fails
with ``SimBoundExceeded``, whose message names the cocotb test, the bound and
what it was derived from. Any other failure, at the test's own timeout too,
fails the test as before.

Every simulation that ``run_sim`` starts for a pytest test, of a unit or of
the top level, is also held to a bound in CPU time. It stops any simulation
that runs away without its simulated time moving on. The bound is five times
the longest CPU seconds that ``dv/common/lmb_run_times.py`` gives for any
test of the same file, and at least 300 s. A test without a row of its own,
such as a regression seed, thus gets the bound of the longest test of its
file, and a file without rows gets 300 s. The CPU time of a run grows far
less than its wall time on a loaded or two-core machine, and the factor
leaves room for that, so only a simulation that would not end reaches the
bound. ``run_sim`` sets it as the ``RLIMIT_CPU`` of the simulator process,
which gets ``SIGXCPU`` at the bound and ``SIGKILL`` ten seconds later. A
simulator stopped this way fails its test with ``CpuBoundExceeded``, whose
message gives the bound and what it was derived from. The model build has no
such bound.

A stop at either bound proves nothing about the design, so
``dv/conftest.py`` fails the test even where it is marked as an expected
failure. The tests in ``dv/common`` check both bounds on their own. For the
simulated time, ``test_lmb_budget.py`` runs a small counter
(``lmb_bound_probe``) with a test that hangs, one that fails and one that
reaches its own shorter timeout, and requires a stop for the first only.

================== ======= ==================================================
Variable           Default Effect
================== ======= ==================================================
``LMB_SIM_FACTOR`` 2       multiple of a top-level test's simulated time, and
                           0 turns the top-level bound off
``LMB_SIM_FLOOR``  20      least microseconds of a top-level bound
``LMB_CPU_FACTOR`` 5       multiple of the longest CPU seconds of the file,
                           and 0 turns the CPU bound off (a run with
                           waveforms)
``LMB_CPU_FLOOR``  300     least CPU seconds of the CPU bound
================== ======= ==================================================

A lower CPU limit that the caller has set on pytest itself, as the
planted-fault runs do, takes the place of the bound, and ``run_sim`` names it
when it stops a simulation. A simulation outside pytest, such as that of ``make
gls``, has no CPU bound from ``run_sim``.

Build folder
~~~~~~~~~~~~

The Makefile turns ``BUILD`` into an absolute path and exports it as
``LMB_BUILD``, which ``lmb_runner``, the planted-fault tool and the figure and
coverage scripts read. A test run writes only there: the models and their
results files, the compiler cache, the logs and outcome files, the coverage
data and reports, the figures, the planted-fault copies and proofs, the logs
of ``make ci``, and the Python byte code, which ``PYTHONPYCACHEPREFIX`` sends
to ``$(BUILD)/pycache``. Two runs in one tree with different folders, for
example ``make test BUILD=../build_a`` and ``make test
BUILD=../build_b``, thus share no file. Each folder has a compiler cache of
its own, so the first run on a new folder builds every model from scratch.

``make test``, ``make regress``, ``make figures``, ``make coverage``, ``make
ci`` and ``make clean`` hold the run lock ``$(BUILD)/run.lock`` for their
whole run. A second of them on the same folder fails at once, before it
removes or writes anything, with a message that names the lock and the run
that last took it. The lock is taken with ``flock`` on file descriptor 9 of
the recipe's shell, which the pytest runs, scripts and make runs that the
recipe starts inherit, so it is held until they have ended, even if the make
above them was stopped first. A make run inside a locked one, such as ``make
test`` under ``make ci``, finds the lock on its own descriptor 9 and goes on.
The planted-fault tool has a lock of its own in the same folder (Mutants),
because ``make ci`` runs it beside ``make test``.

Build time
~~~~~~~~~~

``make test`` spends its time on the C++ compilation of the models and on
the simulations. We keep the builds short in these ways.

* Verilator writes the code that runs every cycle and the code that runs once
  at start-up (constructors, random initial values) into separate files. The
  first is compiled with ``-O2`` and the second with ``-O0``, through the
  ``OPT_FAST``, ``OPT_GLOBAL`` and ``OPT_SLOW`` variables of Verilator's
  makefile, which ``lmb_runner`` passes in ``MAKEFLAGS``, because a start-up
  file of lmb_timing, which lmb_top holds too, is very slow to compile at
  ``-O2``. At ``-O1`` the lmb_top model builds faster, but a top-level test
  runs longer, so ``-O2`` costs less CPU time in all. Never add
  ``-march=native``, because gcc 12 miscompiles under it on some hosts. The
  models are single-threaded (Verilator's default), because the workers
  already fill the cores.
* Verilator splits its C++ functions at 2,000 statements
  (``--output-split-cfuncs``, ``SPLIT_STATEMENTS`` in ``lmb_runner``). With
  only the ports public it would otherwise write single functions of tens of
  thousands of lines for the clocked logic of a large model, each of which
  takes gcc minutes at ``-O2``. The split shortens the lmb_top build
  considerably and does not change the run time measurably.
* Every build goes through ccache, with the cache in ``$(BUILD)/ccache``. The
  Verilator run-time library is compiled once per run instead of once per
  testbench. ``run_sim`` runs Verilator in the build folder and gives it every
  source and include folder relative to that folder, so the C++ of a model
  does not depend on where the tree is. A planted fault is built in a copy of
  the tree under ``build/mutants``, and ccache gives it the objects of ``make
  test``'s build of the same model except where the fault changes Verilator's
  output, so a copy usually takes most of its objects from the cache. Under
  ``make ci`` the copies are built with coverage like the models of ``make
  test``, because a plain copy would find none of its objects there.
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

Simulation time
~~~~~~~~~~~~~~~

cocotb builds a Verilator model with ``--public-flat-rw`` by default, which
makes every signal of the design public and writable. Verilator must then
assume that any of them can change between two evaluations, so it can neither
inline nor fold them, and it evaluates all the logic that reads them on every
call of the model, which is once per edge of any of the three clocks and once
per write from Python. On earlier sources this made the top-level tests much
slower. ``run_sim`` therefore builds every model without that option and
passes Verilator a control file, ``public_ports.vlt`` in the build folder,
which ``public_control`` in ``dv/common/lmb_runner.py`` writes. The inputs of
the top module (``*_i`` and ``*_ni``) are public and writable, its outputs
public and read-only, and the internal signals that a testbench reads are
listed per top level in ``READ_SIGNALS``, read-only. The top-level tests drive
and read only the ports of lmb_top (top-level test plan, Testbench), and the
scheduler bench, for example, reads ``drain_q`` of ``lmb_sched_cand``.

A testbench that reads a signal below its top module does not find it
unless the signal is listed in ``READ_SIGNALS``, so a new probe needs a line
there. For probing by hand, ``LMB_PUBLIC_ALL=1`` builds with every signal
public and writable, as cocotb would. The control file is written only when
it changes, because a newer file makes Verilator generate the model again.
A model built with and without ``LMB_PUBLIC_ALL`` uses the same build folder,
so switching between the two builds it again.

Run times
~~~~~~~~~

``make test`` prints the wall and CPU seconds of its build pass with the
three longest builds, and at the end those of the whole run and the CPU
seconds of its test runs. ``make ci`` prints the wall and CPU seconds of each
check that runs beside the tests and of the whole run. CPU seconds are user
and system time of the processes that the recipe's shell has waited for (the
bash builtin ``times``), so they count the work whatever the load of the
machine. The figures of the CI run of this version are in the README
(Running, CI time).

Logs and figures
~~~~~~~~~~~~~~~~

``make test`` keeps the output of every simulation in ``build/logs``, one file
per pytest node, named after the node with ``/`` and ``::`` replaced
(``dv.top.test_perf.py__test_perf[1-latency].log``). The same text is also
repeated on pytest's captured output, where a failing test shows it. The
outcome of each test goes to ``build/logs/results``, the pytest durations to
the end of the test log and to ``build/logs/junit.xml``, and the time of every
build that did any work to ``build/logs/builds.txt``, with its wall and CPU
seconds.

The performance and reconfiguration tests print each measured figure on one
line of the form::

    FIGURE commit_latency <value> memory_cycles <= 1000 window=<W>

that is, the name, the value, the unit, the comparison and the target (or
``none`` for a figure without a target) and any details
as ``key=value``. ``make figures`` (``scripts/figures.py``) collects these
lines from the logs into the table ``build/figures.txt``, marks each figure
as met or missed, and fails if a figure of its list is missing or a
``FIGURE`` line cannot be read. It needs the logs of a full ``make test``, and
``make ci`` runs it right after the tests. The tests assert their targets
themselves, so a missed target also fails ``make test``.

Formal proofs
-------------

``make formal`` runs every task of every ``formal/*.sby`` in a folder of its
own under ``build/formal``, ``FORMAL_JOBS`` at once, and prints one line per
task with its result, its depth, and its wall and CPU seconds. Every process
of a task is held to ``FORMAL_CPU`` CPU seconds (3,600 unless set, through
``ulimit -t``), and the task to ``FORMAL_TIMEOUT`` seconds of wall time
(14,400). The CPU limit is the one that decides, because on a shared machine
the wall time of a proof can be several times its CPU time, and a proof that
would finish must not become undecided. The wall-clock limit is only a
backstop. A task that reaches either limit is reported as undecided and fails
the target. The proofs themselves are described in Formal verification.

Models
------

``make model`` translates each Murphi model with rumur, compiles the C with
``cc -O2 -mcx16`` and runs it with a limit of 300 seconds (``MODEL_TIMEOUT``).
It then runs the link model again with two flits in flight, with a limit of
1,800 seconds (``MODEL_TWO_TIMEOUT``). These verifiers use two threads
(``MODEL_THREADS``) and at most 4 GB of address space (``MODEL_MEMORY``). A
run passes only when rumur reports no error and the search stayed below its
bound, and a missing tool, a build error, a time-out or the memory limit
fails it. Each run prints its states, depth, wall time, CPU time and peak
memory, and rumur's report is in ``build/infra/model/<name>.log``. ``make
model-selftest`` runs copies of the link model with planted faults and
passes only when rumur reports the property each one breaks (Link protocol
model, Running it and Planted faults).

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

The test column of each row is then set to the test that should catch it.
Later draws only add rows. A row leaves the table only when it does not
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
``build/`` and ``.git``) into the folder, finds the old text (Planted faults,
Moved lines, says how a moved line is found) and applies the new text.
Verilator then lints the unit's own file list (or, for a unit without one,
every list that holds the file) to see that the copy still builds, the test's
model is built on its own, and the test runs with ``--runxfail``.

The copies and the proofs have fixed folders, ``$(BUILD)/mutants/slot<n>``
and ``$(BUILD)/eqy/<row>``, so two runs on one build folder would overwrite
each other's copies. ``scripts/mutants.py run`` therefore holds an exclusive
lock on ``$(BUILD)/mutants.lock`` for the whole run, and a second run on the
same folder, such as ``make mutants`` beside ``make ci``, fails at once with a
message that names the process holding it. A copy leaves out the build folder
and any folder at the top of the tree that holds a run lock. In its slot the
copy and its own build folder stand to each other as the tree and ``BUILD``
do. With the default folder the copy is the slot and its build folder is
``slot<n>/build``, and with ``BUILD=../build_a`` for the tree
``wt/tree`` they are ``slot<n>/wt/tree`` and ``slot<n>/build_a``. Verilator
thus gets the same relative paths in a copy as in ``make test``, and ccache
serves the copy the objects of ``make test``.

A hung or slowed simulation is ended by the testbench, through its own
watchdog or the simulated-time bound of every test, so the result of a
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
The copies run with ``LMB_CPU_FACTOR=0``, so that the CPU bound of
``run_sim`` (Bounds of a test) stays off and the row's own limit alone
decides.
Each process of the lint and the model build may take an hour of CPU time,
with four hours of wall time as the backstop, because a build time does not
scale with the test. A row that names a proof file in its proof column is
judged by eqy instead. Every process of a
proof is held to ``--proof-timeout`` CPU seconds (1,800), so that a busy
machine slows a proof but cannot stop one that would finish, and the proof
to ``--proof-wall`` seconds of wall time (14,400) as a backstop.

============= ===============================================================
Result        Meaning
============= ===============================================================
killed        the test failed, which is the aim
equivalent    eqy proved the faulty copy equal to the design
survived      the test passed with the fault in place
not proved    eqy did not prove the row's proof
undecided     the proof reached its CPU or wall-clock limit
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
