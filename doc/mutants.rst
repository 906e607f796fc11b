Planted faults
==============

The planted faults are deliberate test bugs. Each row of
``dv/mutants/mutants.csv`` is a one-line change to the RTL that we plant in a
copy of the repository, to show that a test catches it. The shipped RTL never
carries one, and no row is a switch or a parameter of the product.

A row gives the file and line, the old and the new text, the test that must
catch the fault, and for a fault that cannot be seen the eqy proof of that
instead. Its status column holds the result of the last run, and its waiver
column the reason a survivor may stay. The build and check flow document
(Mutants) describes the columns and the options of ``scripts/mutants.py``.

Judging a row
-------------

A row is killed only when its own test fails on the faulty copy. The test
can fail through a check of the testbench, an assertion of the RTL, the
testbench's cycle watchdog, or the bound in simulated time that every test
has (``dv/common/lmb_budget.py``, about three times the longest case of a
unit test module, and twice the measured time of a top-level test).
A build error or a time-out is never a kill. Each process of a run may take
ten times the test's CPU seconds on the unchanged tree, and at least ten
minutes of CPU time, so a slow machine cannot stop a run that would finish.
A wall-clock limit four times as long is only a backstop for a stuck run.

A row whose test passes has survived. It then gets a new or stronger test,
or an eqy proof that the fault cannot be seen at the ports, and the test or
proof goes into the row. At most two rows may be waived, each with its reason
in the table. Every other outcome fails the run.

Drawing
-------

The thirty lines were drawn once with ``shuf`` from a fixed seed by
``scripts/mutants.py draw``, spread over the units in proportion to their
size, about half of them in control logic, and each fault was picked from the
tool's fixed list of operators. The table was committed before any run. A row
leaves the table only if it does not build or its line is gone, and later
draws only add rows.

Five rows have left so far, because the RTL was rewritten under them. M019
and M020 went when the refresh unit moved its per sub-channel logic into
``lmb_refresh_sc.sv`` and the write stage was rewritten, and M031 and M032
were drawn in their place. M031 went when the rank logic of
``lmb_refresh_rank.sv`` was rewritten (M033 drawn), M032 when the write stage
was re-timed (M034 drawn), and M014 when the scheduler's second stage was
split (M035 drawn). The old text of M032 (``after_valid_q <= 1'b0;``) is still
in the file as the reset value of that register, but that is a different
fault, so the row was not moved there.

Moved lines
-----------

The RTL keeps changing after a draw, so the recorded line number is only
where the search starts. The tool takes the recorded line if it still holds
the old text (spaces aside). Otherwise it looks outward, one line above and
below at a time, up to 200 lines, and takes the nearest line with the old
text. Past that it takes the old text only where it occurs once in the whole
file. Two equally near lines, or several lines far away, make the row
ambiguous, and no line makes it gone. Both fail the run with an error line
that names the row and its text, and the row must then leave the table by
hand. ``--record`` writes the line that was used back into the table.

For example, M017 moved from line 220 to line 329 of ``lmb_timing_rank.sv``
when the rank tracker grew. M015 was drawn on line 107 of
``lmb_sched_pkg.sv``, and ``open_next = 1'b0;`` now stands on lines 98 and
110, so the nearer one is taken, which is the precharge branch that was
drawn.

Equivalent faults
-----------------

Some faults change a value that nothing can observe, such as the reset value
of a register that is always written before it is read. We prove these with
eqy. Each proof is a file under ``formal/eqy`` that compares the unit as it
is (gold) with a copy that carries the fault of the row (gate), written by
``scripts/mutants.py apply``, which refuses a row whose old text it cannot
find. A row that names a proof is judged by it alone: ``equivalent`` when eqy
proves the designs equal, and a failure when it does not or runs past its
limit. The limit is 30 minutes of CPU time for each process of the proof, so
that a busy machine cannot stop a proof that would finish, and four hours of
wall time backstop it.

A small harness around the unit holds its reset in the first cycle, which
puts both designs in their reset state. Where a port carries a payload with a
valid, the harness compares the payload only while the valid is high,
because the receiver ignores it otherwise. Note that a passing proof says
nothing about the assertions, which are left out with ``SYNTHESIS``.

The proofs of M010, M012 and M013 hide every internal name, so that only the
ports are matched, and give the whole miter to ABC (signal correspondence,
then PDR). Registers without a reset start at any value, independently in
the two designs. To check that harness we ran the same flow on an observable
fault (``pred_valid_q`` cleared at allocation), and it failed on ``ready_o``
in the fourth cycle.

The proofs of M021 and M024 match every net by name except the register with
the fault and the nets that follow from it, and collect each net into one
partition (``group * \1``), each proved with ABC's PDR. Registers without a
reset start at zero in both designs. This is no loss, because a matched
register has the same next-state logic in both designs, so two equal start
values stay equal whatever they are, and the register with the fault has a
reset, which the harness applies first. The M024 harness puts the valid and
the flit in one port, so that one partition holds both registers and PDR can
see that the flit is loaded whenever the valid rises.

A matched net is a free input of every partition that reads it, so an
unmatched register must take along every matched net that gates it, or PDR
finds a false difference. In M021 the orders ``fwd_q`` feed the forward
output FIFO, whose write enable is a matched net, so the whole FIFO
(``u_fwd_out``) and the bank check ``g_bank_check``, which only an assertion
reads, are left unmatched as well. The proof of M021 tries SAT induction to
depth 2 on every partition first, which settles the wide registers that only
match themselves faster than PDR, and hands the rest to PDR. That SAT run
starts the registers of the gate at any value, so it can prove too little
but never too much. To check the M021 harness we ran it on the observable
fault of M034 (``fill_valid_q`` set at reset), and it failed.

.. list-table::
   :header-rows: 1
   :widths: 8 30 40 22

   * - Row
     - Fault
     - Why it cannot be seen
     - Proof
   * - M010
     - Reset value of ``pred_valid_q`` in ``lmb_admit_slots``
     - Read only through ``ready_o``, which is gated by ``valid_q``, and
       written when a slot is allocated
     - ``m010.eqy``
   * - M012
     - Reset value of ``pred_q``
     - Read only while ``pred_valid_q`` is set, and written with it
     - ``m012.eqy``
   * - M013
     - Reset value of ``rwait_q``
     - Read only through ``ready_o`` of a valid slot, and written when the
       slot is allocated
     - ``m013.eqy``
   * - M021
     - Reset value of the forward orders ``fwd_q`` in ``lmb_wdata``
     - Read only through grants of a valid order, through the forward FIFO
       while nothing is pushed and through ``fwd_done_o.slot`` while its
       valid is low, and written on every push
     - ``m021.eqy``
   * - M024
     - Reset value of ``rsp_flit_o`` in ``lmb_rdret_packer``
     - Seen only while ``rsp_valid_o`` is low, and every field is written
       with the first flit
     - ``m024.eqy``

To rerun a proof, for example that of M024, from the repository root::

   python3 scripts/mutants.py run --id M024

Waived faults
-------------

One row is waived, with its reason in the waiver column. It runs in every
run and must come out as survived, so a waiver can never hide a build error
or a time-out.

M009 sets the reset value of the entries of free slots in
``lmb_queues_wrq``. The queue hands every entry to the scheduler, which masks
each one with its valid bit, and a push writes the whole entry, so the fault
can be seen only across both units. A proof with the hidden-name harness,
tried on earlier sources, did not finish.

Running
-------

``make mutants`` runs every row, and ``make mutants-ci`` runs every row too
and also fails when a result differs from the status column, so the
committed table always holds the outcome of the last run and no row can stay
``drawn``. Both run ``MUTANT_JOBS`` copies at once (three on eight cores)
beside the proofs, and ``make mutants-ci`` takes the result of each test on
the unchanged tree from the ``make test`` beside it, and runs
``MUTANT_JOBS_AFTER`` copies (four on eight cores) once that has ended. A
mutant run stops the cocotb regression at its first failing test
(``COCOTB_MAX_FAILURES=1``), so a killed row ends within seconds and most of
its cost is the build of its model, which ccache shortens. A copy is built
with the options of ``make test`` (with coverage under ``make ci``), so the
cache gives it every object of that build that the fault leaves unchanged,
and the coverage data of a copy stays in the copy.

Each row prints the CPU seconds of its lint, model build and test run, or of
its proof, and the run ends with their sum. A row names a single test case
where its test function has many, so that a survivor never runs a long
regression. The scheduler rows name one case of
``test_sched_model_timing`` each for that reason.

After a merge, the whole table is run again and the results and moved lines
written back with::

   python3 scripts/mutants.py run --record

Results
-------

The table gives the ``make mutants-ci`` of the ``make ci`` in the
``.ci/run`` of commit 730cb82, which started on 23 December 2026 at 04:46 UTC
on eight cores shared with two layouts and other runs. That commit holds the
RTL of this version but for the condition of one cover property of
``lmb_sched_cand``, which no row touches. The run had three copies at once
and up to three proofs beside ``make test``, and four copies once that had
ended. Every row has the result its status column records, which is 24
killed, five proved equivalent and one waived survivor. The CPU seconds are
those of the lint, the model build and the test run of the row, or of its
proof. The test of every killed row failed within four seconds, and the
proofs took 90 to 380 seconds of wall time.

.. list-table::
   :header-rows: 1
   :widths: 7 8 40 11 7 27

   * - Row
     - Unit
     - Test or proof
     - Result
     - CPU s
     - Ended by
   * - M001
     - link
     - ``link/test_link.py::test_link``
     - killed
     - 15
     - testbench check, no INIT while down
   * - M002
     - link
     - ``link/test_link.py::test_link``
     - killed
     - 18
     - simulated-time bound
   * - M003
     - link
     - ``link/test_link.py::test_link``
     - killed
     - 17
     - testbench check, 700 flits dropped as duplicates
   * - M004
     - pktdec
     - ``pktdec/test_pktdec.py::test_pktdec``
     - killed
     - 11
     - RTL assertion ``a_consume_avail``
   * - M005
     - pktdec
     - ``pktdec/test_pktdec.py::test_pktdec``
     - killed
     - 17
     - cycle watchdog, write flit not taken for 5,000 cycles
   * - M006
     - pktdec
     - ``pktdec/test_pktdec.py::test_pktdec_link_drop``
     - killed
     - 14
     - testbench check, padding of a cut write not zero
   * - M007
     - pktdec
     - ``pktdec/test_pktdec.py::test_pktdec_link_drop``
     - killed
     - 12
     - cycle watchdog, write flit not taken for 5,000 cycles
   * - M008
     - queues
     - ``queues/test_queues.py::test_queues``
     - killed
     - 38
     - testbench check, wrong read data
   * - M009
     - queues
     - ``queues/test_queues.py::test_queues``
     - survived
     - 97
     - test passed (waived)
   * - M010
     - admit
     - ``m010.eqy``
     - equivalent
     - 302
     - proof
   * - M011
     - admit
     - ``admit/test_admit.py::test_admit``
     - killed
     - 18
     - RTL assertion ``a_slot_cand_free``
   * - M012
     - admit
     - ``m012.eqy``
     - equivalent
     - 285
     - proof
   * - M013
     - admit
     - ``m013.eqy``
     - equivalent
     - 379
     - proof
   * - M015
     - sched
     - ``sched/test_sched.py::test_sched_model_timing[test_random_mix_closed]``
     - killed
     - 86
     - RTL assertion ``a_bank_state_tracks`` of the queues
   * - M016
     - timing
     - ``timing/test_timing.py::test_timing``
     - killed
     - 340
     - testbench check, ACT permission against the model
   * - M017
     - timing
     - ``timing/test_timing.py::test_timing``
     - killed
     - 119
     - testbench check, ACT permission against the model
   * - M018
     - timing
     - ``timing/test_timing.py::test_timing_column_pair``
     - killed
     - 111
     - testbench check, ``IssueSameCycle`` never raised
   * - M021
     - wdata
     - ``m021.eqy``
     - equivalent
     - 491
     - proof
   * - M022
     - rdret
     - ``rdret/test_rdret.py::test_rdret``
     - killed
     - 13
     - testbench check, wrong packet type
   * - M023
     - rdret
     - ``rdret/test_rdret.py::test_rdret``
     - killed
     - 15
     - testbench check, wrong read status
   * - M024
     - rdret
     - ``m024.eqy``
     - equivalent
     - 141
     - proof
   * - M025
     - rdret
     - ``rdret/test_rdret.py::test_rdret``
     - killed
     - 14
     - testbench check, response against the model
   * - M026
     - phyif
     - ``phyif/test_phyif.py::test_phyif``
     - killed
     - 10
     - testbench check, initialization commands
   * - M027
     - phyif
     - ``phyif/test_phyif.py::test_phyif``
     - killed
     - 10
     - testbench check, two ranks selected at once
   * - M028
     - cfg
     - ``cfg/test_cfg.py::test_cfg``
     - killed
     - 16
     - testbench check, register value
   * - M029
     - cfg
     - ``cfg/test_cfg.py::test_cfg``
     - killed
     - 16
     - testbench check, uncommitted retirement applied
   * - M030
     - cfg
     - ``cfg/test_cfg.py::test_cfg``
     - killed
     - 11
     - testbench check, initialization table started twice
   * - M033
     - refresh
     - ``refresh/test_refresh.py::test_refresh[modes]``
     - killed
     - 12
     - device model, MRW to MR0
   * - M034
     - wdata
     - ``wdata/test_wdata.py::test_wdata``
     - killed
     - 12
     - cycle watchdog, buffer did not drain
   * - M035
     - sched
     - ``sched/test_sched.py::test_sched_model_timing[test_random_mix_idle]``
     - killed
     - 63
     - RTL assertion ``a_idle_bank_open``

In all the rows took 2,703 CPU seconds, 1,597 of them in the five proofs and
1,106 in the 25 simulated rows. A row is judged once the ``make test`` beside
it has written the outcome of its test on the unchanged tree, so the first
row was judged 1,739 s after the start and the run ended after 2,780 s. Most
of the cost of a killed row is the build of its model, which is why the rows
of the timing unit, whose model is the largest, cost 111 to 340 CPU seconds
and most others 10 to 38. The proofs of M010, M012 and M013 are one ABC
process each (285 to 379 CPU seconds).
