Physical design
===============

Lucena-MBC is built for the ASAP7 PDK with the OpenROAD flow scripts. One flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``) serve ``lmb_top`` and every unit top, so a unit can be
synthesized, timed and laid out on its own with exactly the settings of the
whole design. Static timing is run by ``syn/sta.tcl`` in OpenROAD, whose timer
is OpenSTA.

Running
-------

Both targets take a copy of ``rtl/``, ``syn/config.mk``,
``syn/port_clock.tcl``, ``syn/macros_bb.v``, ``syn/constraints.sdc`` and
``syn/sta.tcl`` when they start and work on that copy only, so files that are
edited during a run do not change under it. The flow gets the copied
``config.mk`` as its design configuration, and that file names the copied
``port_clock.tcl``. This matters for the scripts in particular, because
OpenROAD reads a script as it runs it, and an edit in the middle of a run
breaks it. The time of the copy is
written to ``snapshot.txt`` next to it, and every timing report repeats it. The
file lists of ``rtl/`` are rewritten there into plain lists for the flow, one
per top, with the RAM simulation models replaced by the blackboxes.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Target
     - Runs
     - Results
   * - ``synth``
     - synthesis and timing of every top in ``SYNTH_TOPS`` (default
       ``lmb_top``)
     - ``build/synth/reports/asap7/<top>/base`` (``lmb_sta.txt``,
       ``lmb_sta_paths.txt``, ``synth_stat.txt``)
   * - ``pnr``
     - the whole flow to a routed block for every top in ``PNR_TOPS`` (by
       default the eleven units, with ``lmb_pktdec`` and ``lmb_rdret`` as
       their parts, see `Units in parts`_), one after the other, then timing
       with extracted parasitics
     - ``build/pnr/reports/asap7/<top>/base`` (``lmb_sta_final.txt`` and the
       flow's own reports), one folder per top
   * - ``pnr-cells``
     - the flow's synthesis of every top in ``PNR_TOPS`` at its layout size
     - the standard cells and macros of each top, printed, and
       ``build/pnr_cells/reports/asap7/<top>/base/synth_stat.txt``
   * - ``pnr-sta``
     - ``pnr-cells``, then the flow's ``1_synth.odb`` and ``syn/sta.tcl``
       for every top in ``PNR_TOPS``, before placement
     - ``build/pnr_cells/reports/asap7/<top>/base/lmb_sta.txt`` and
       ``lmb_sta_paths.txt``
   * - ``pnr-table``
     - ``scripts/pnr_table.py`` on the reports of every top in ``PNR_TOPS``
     - the table in `Layout results`_
   * - ``hold-drift``
     - ``syn/hold_slack.tcl`` on the globally routed and the final database
       of ``HOLD_TOP`` in ``HOLD_WORK`` (default ``lmb_link`` in
       ``build/pnr``), then ``scripts/hold_drift.py``
     - ``lmb_hold_grt.tsv`` and ``lmb_hold_final.tsv`` in the unit's report
       folder, and the comparison of their hold slack at BC on the terminal

For example, ``make synth SYNTH_TOPS="lmb_refresh lmb_pktdec"`` synthesizes
and times two units one after the other, and
``make pnr PNR_TOPS="lmb_refresh lmb_wdata"`` lays out two units.
``FLOW_HOME`` points at the flow scripts (``/opt/orfs/flow`` by default). The
flow runs with two threads (``NUM_CORES``).

Two runs at the same time must not share a build folder, because each one
replaces the source copy when it starts. Give each its own with ``BUILD``, for
example ``make synth SYNTH_TOPS=lmb_wdata BUILD=$PWD/build/wdata``.

``make synth`` and ``make pnr-sta`` fail if a top does not synthesize or
cannot be timed, or if its clock domain crossings cannot be reported (see
below). ``make pnr`` fails unless every top routes with every net routed, the
router reports no DRC violation, no setup or hold slack is negative at either
corner and no crossing path misses its bound. A top that fails does not stop
the tops after it, and the target names every top that failed at the end.

Flow settings
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value and reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``, the SystemVerilog front end that reads our packages and
       structs
   * - ``SYNTH_ARGS``
     - ``-noabc``, which skips the ABC pass that the default script runs
       before the final mapping (see below)
   * - ``SYNTH_HIERARCHICAL``, ``ABC_AREA``
     - 1 and 1, so that the hierarchy is kept and ABC maps each module with
       the area script (see `Whole design`_)
   * - ``ABC_CLOCK_PERIOD_IN_PS``
     - 1739, the link period, because ABC takes a single target
   * - ``ADDER_MAP_FILE``
     - empty, so no full-adder cells are extracted and ABC maps the adder
       logic
   * - ``CORNER``, ``CORNERS``
     - ``WC`` for mapping, ``WC BC`` for timing. ``WC`` is the SS library at
       0.63 V and 100 C, ``BC`` the FF library at 0.77 V and 25 C
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the platform's NLDM libraries of the corner plus ``ADDITIONAL_LIBS``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the three RAM macros below
   * - ``MACRO_PLACE_HALO``
     - 2 x 2 um
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``, because the macros have no layout
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 % and 0.55, with the per-unit values of `Layout`_

We skip the early ABC pass, because on earlier sources it ran over
``lmb_wdata`` so long that it was stopped before it finished. The final ABC
mapping is still the long step. Flattened and with the speed script it did
not finish for ``lmb_sched`` and ``lmb_timing`` alone, nor for the whole
design, so the hierarchy is kept and the area script is used (see
`Whole design`_).

The RAM wrappers in ``rtl/common`` map onto these macros.

======================== ============ ====================================================
Macro                    Ports        Used by
======================== ============ ====================================================
``fakeram7_64x256``      1RW          ``lmb_ram_sp`` in ``lmb_wdata`` and ``lmb_link_tx``
``fakeregfile_64x64``    1R1W         ``lmb_ram_1r1w`` of depth 64 or less
``fakeregfile_128x64``   1R1W         ``lmb_ram_1r1w`` of depth 128
======================== ============ ====================================================

The wrappers of depth 64 and 128 are instantiated in ``lmb_link_rxbuf`` and
``lmb_rdret_reasm``. A wrapper of a smaller depth uses the low rows of a
64-row macro. The backlog of the beat queue in ``lmb_phyif_beats`` is such a
wrapper of depth 32 in every build, six macros wide per sub-channel, so it
adds twelve macros to the full design. The reduced builds of `Layout`_ and
`Gate-level checks`_ have more wrappers of a smaller depth. Note that the platform's Verilog stubs of the register
files name their pins differently from the LEF and Liberty views, so synthesis
reads ``syn/macros_bb.v`` instead. The flow also blackboxes every cell of
``ADDITIONAL_LIBS``.

Constraints
-----------

============== =============== =========== =========
Clock          Port            Period      Frequency
============== =============== =========== =========
``clk_link_i`` ``clk_link_i``  1739 ps     575 MHz
``clk_mem_i``  ``clk_mem_i``   1818 ps     550 MHz
``pclk_i``     ``pclk_i``      1818 ps     550 MHz
============== =============== =========== =========

The specification allows the register clock any rate up to the memory clock,
so ``pclk_i`` is timed at the memory period.

A unit or part with a single clock calls its port ``clk_i``. The clock on it
takes the name of the top-level clock that drives it (``clk_link_i`` for
``lmb_link``, ``lmb_pktdec`` and the parts ``lmb_pktdec_wr``,
``lmb_pktdec_rd`` and ``lmb_rdret_link``, ``clk_mem_i`` for the others), so
reports read the same at every level.

Each port is constrained against the clock of the logic on its other side. For
the tops with more than one clock (``lmb_top``, ``lmb_cfg``, ``lmb_queues``,
``lmb_rdret`` and its part ``lmb_rdret_mem``) the constraint file lists the
link-side and APB ports by name.
Every other data port belongs to the memory clock, or to the only clock of a
single-clock unit. A port that feeds a synchronizer is thus constrained in the
domain that launches it, and its path to the synchronizer is a crossing path
of the unit (see `Timing exceptions`_).

A unit top can also cut a crossing in two, when the port's other side is one
half of a crossing that lies in the neighbouring unit. For example,
``lane_data_i`` of ``lmb_rdret_link`` carries the storage of a read-return
FIFO, written on the memory clock in ``lmb_rdret_mem``, and ``link_up_o`` of
``lmb_link`` is sampled by a register-clock synchronizer in ``lmb_cfg``. Such
a port keeps the delays of its own domain and gets the same delays on the
clock of the other half as well, on a virtual clock of that name where the
unit has no such clock. Its paths are then crossing paths of the unit too,
bounded by the crossing's maximum delay less the 30 % port delay, which is the
share left to the neighbour as for any port. The ports are listed by top in
the constraint file.

=================== ================== ===============================================
Top                 Clock of far half  Ports
=================== ================== ===============================================
``lmb_link``        ``pclk_i``         ``link_up_o``
``lmb_admit``       ``clk_link_i``     ``rreq_i``, ``wreq_i``
``lmb_wdata``       ``clk_link_i``     ``wdat_i``
``lmb_rdret_link``  ``clk_mem_i``      ``lane_tag_i``, ``lane_sect_i``, ``lane_two_i``,
                                       ``lane_poison_i``, ``lane_data_i``, ``fwd_i``,
                                       ``info_i``, ``cpl_i``
=================== ================== ===============================================

The tops with two or three clocks hold both halves of every crossing they
touch, so they need no entry. At those tops a FIFO's storage read out through a
port (``rreq_o`` of ``lmb_queues``, ``lane_data_o`` of ``lmb_rdret_mem``) is
already a path from one clock to the other.

Every input and output port other than a clock gets its own maximum and
minimum delay.

=================== ================================================
Port constraint     Value
=================== ================================================
Input delay, max    30 % of the period of the port's clock
Input delay, min    0
Output delay, max   30 % of the period
Output delay, min   0
Input drive         ``BUFx2_ASAP7_75t_R``
Output load         3.9 fF, about four buffer inputs
=================== ================================================

Note that at unit level the 30 % input delay is pessimistic for most ports,
because inside ``lmb_top`` they are driven straight from a register of the
neighbouring unit. We keep it, so that a unit that meets timing alone leaves
its neighbour the same share of the cycle.

In layout the port delays change their reference once the clock tree is built.
A port delay counts from the ideal clock edge, but with propagated clocks
every register of the unit sees the edge one insertion delay later. An input
bit that feeds a register straight would then need the whole insertion delay
in hold buffers, and an output would lose it from its setup budget, although
the register on the other side of the port hangs on the same top-level tree.
So before clock tree synthesis ``syn/port_clock.tcl`` (the flow's
``PRE_CTS_TCL`` hook) sets the delays of every port again, with the same
values, from the clock pin of the register on our side of it. An input takes
the register or macro at the end of its worst path that does not end at a
port, and an output the register that launches its worst path. Both ends of
a path from port to port must count from the same pin, or the path carries
the whole insertion delay on top of both port delays. An output whose worst
path starts at an input therefore takes the pin of that input, and an input
that reaches outputs only takes the pin of the output its worst path ends
at. Only a port with no register on either side keeps the ideal edge. Until
the tree exists the clocks are ideal and nothing changes. The layout of ``lmb_link`` still ends with 62 hold endpoints failing at BC (see
`Layout results`_).

Timing exceptions
-----------------

The constraint file has two exceptions per ordered pair of clocks, and the
timing script one more.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Exception
     - Reason
   * - ``set_max_delay -ignore_clock_latency`` from each clock to each
       other clock, of the shorter of the two periods (1739 ps where the link
       clock is one of them, 1818 ps between ``clk_mem_i`` and ``pclk_i``)
     - The three clocks come from unrelated sources, so a path between two
       of them has no fixed phase and a clock check means nothing. Every
       crossing goes through ``lmb_sync``, ``lmb_cdc_hold`` or
       ``lmb_async_fifo``, which work at any phase as long as their data
       paths are short enough. The bound is counted from the launching
       register without clock latency (below).
   * - ``set_false_path -hold`` from each clock to each other clock
     - At an arbitrary phase a change can land in any hold window. Every
       crossing path ends at a synchronizer, whose first flop may go
       metastable and is given a cycle to settle, or at data that the
       handshake holds still while it is taken (the word of
       ``lmb_cdc_hold`` until the acknowledge returns, a FIFO entry until
       the read pointer has come back to the write side).
   * - Recovery and removal checks off in ``syn/sta.tcl`` before layout
     - The reset nets reach every register without buffers until placement,
       so their timing means nothing yet. The final timing after ``make pnr``
       checks them.

There is no other false path, no multicycle path and no case analysis.

The bound comes from the two crossings. A word of ``lmb_cdc_hold`` and its
request leave the source at the same edge, and the destination takes the
word in the cycle after the request has passed its two synchronizer flops,
so at the earliest two destination periods later. A FIFO entry is written at
the same edge as the write pointer that covers it, and is read only after
that pointer has passed the two flops on the read side. Either data path
therefore has two destination periods, and a bound of one leaves the other
for metastability and the skew between the two clock trees. The bits of a
Gray-coded pointer change at most once per source cycle, and the pointer is
read correctly only if no bit arrives a whole step later than another. A
bound no longer than the source period keeps that skew below one step, so
the bound is the shorter of the two periods. For example, the write pointer
of a request FIFO in ``lmb_queues``, launched on the link clock and sampled
on the memory clock, gets 1739 ps, and so does the path from the FIFO's
storage through the read multiplexer to the register of ``lmb_admit`` that
takes the request.

The bound is a maximum delay, so OpenSTA checks it at both corners like a
setup check, and with ``-ignore_clock_latency`` the clock trees on either
side do not count, as the phase is arbitrary anyway. It also covers the few
paths from one domain's reset into the reset synchronizers of another
(``lmb_rst_sync``), whose recovery is checked after layout only.
Before clock tree synthesis ``syn/port_clock.tcl`` takes its reference
registers from paths within one clock only, and leaves the delays of a port
on the clock of a crossing's other half at the ideal edge.

Timing before layout
--------------------

The area script of ABC leaves high fan-out nets in one of two shapes. Either a
long chain of ``BUFx2`` cells drives the loads, or a single small gate drives
all of them (one ``INVx1`` on the 64 bank trackers of ``lmb_timing``). Neither
survives into layout, because the flow takes the synthesis buffers out and
rebuilds the net, so ``make synth`` repairs the netlist electrically before it
times anything. ``syn/sta.tcl`` loads ``1_synth.odb``, the database that the
floorplan step reads, and runs these steps on it.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Step
     - What it does and where the flow does the same
   * - ``set_dont_use`` with ``DONT_USE_CELLS``
     - Keeps the platform's excluded cells out of the repair, as the
       placement steps of the flow do.
   * - ``remove_buffers``
     - Removes every buffer that synthesis inserted. The flow does this at
       the start of timing-driven global placement (and in the floorplan step
       when ``REMOVE_ABC_BUFFERS`` is set).
   * - ``buffer_ports``
     - Puts a ``BUFx2`` on every input and output port, as global placement
       does unless ``DONT_BUFFER_PORTS`` is set.
   * - ``repair_design -pre_placement``
     - Repairs slew, capacitance and fan-out against the library limits
       (320 ps slew at the slow corner) and buffers each high fan-out net as
       a tree. The flow runs ``repair_design`` after global placement, where
       the wires are known. Before placement every pin sits at the origin,
       and plain ``repair_design`` then only resizes drivers and inserts no
       buffer at all, so we use its pre-placement mode, which sizes and
       buffers by load and gain instead of by wire.

No maximum fan-out is set, because neither the flow nor the ASAP7 platform
sets one, and the library limits are the ones that count. No setup repair is
run either. The floorplan step of the flow starts with ``repair_timing``
(unbuffer, size up, swap), which would hide in the figures what the RTL
must fix, so the slack in the reports is that of the RTL, the area mapping
and buffered nets. No path is excluded and no exception is added. The report
gives the cell counts of the synthesized netlist per block, then the counts
after each step and the run time of the repair.

Without the repair the slack of the netlist as mapped says little about
layout. On earlier sources the setup and hold slack of a unit changed
considerably with it, so every slack before layout in this document is taken
after it. Plain ``repair_design`` before placement left the enable of the CRC
state flops of the ``lmb_link`` transmitter on one ``INVx4`` with no buffer
tree, and the paths through it failed setup. That is why the pre-placement
mode is needed. The whole design is repaired in one piece, and the run time of
its repair is given in `Whole design`_.

Clocks stay ideal and there is no wire yet, so slack on logic paths is still
somewhat optimistic. Hold slack at an input port is now measured through the
port buffer, and a port that feeds a register or a macro pin directly can
still show a small negative hold slack, because the minimum input delay is
zero. The flow's hold repair adds the delay during layout.

Each report lists the cells per block, the worst setup and hold slack of the
paths within each clock per corner, the clock domain crossings, the 20 worst
setup paths at the slow corner, the worst path ending in each block, the worst
path between two registers of each clock, and the number of failing endpoints
per block. The crossings come as one row per ordered pair of clocks, with
its bound, the worst slack against it at each corner, the endpoints it
reaches and those that fail, followed by the total of failing endpoints.

========== ========== ===== ======== ======== ========= ========== ==========
launch     capture    bound slack WC slack BC endpoints failing WC failing BC
========== ========== ===== ======== ======== ========= ========== ==========
clk_link_i clk_mem_i  1739  891.3    1050.4   414       0          0
clk_mem_i  clk_link_i 1739  1571.5   1664.7   23        0          0
========== ========== ===== ======== ======== ========= ========== ==========

The example is ``lmb_queues`` at its layout size before placement (``make
pnr-sta``, source copy of 2026-12-23 03:13:36 UTC, which holds its RTL of
this version). The script
fails the run when a path between two clocks is timed without its maximum
delay or against another bound, when a top with two clocks has no crossing
path at all, or when the section cannot be made for any other reason. The
same section is part of the timing after layout, where a failing crossing
endpoint fails sign-off. ``lmb_sta_paths.txt`` gives every
cell along the worst paths with its arrival time. Cells made by ABC carry
generated names, so a path is read from its start and end registers, which
keep their RTL names (``u_slots.rwait_q[15]`` is a bit of ``rwait_q`` in
``lmb_admit_slots``).

Whole design
------------

``lmb_top`` maps only with hierarchy kept and the flow's ABC area script
(``SYNTH_HIERARCHICAL=1``, ``ABC_AREA=1``, now the defaults of
``syn/config.mk``). Flattened and with the speed script, the final ABC mapping
of the whole design did not finish, so the hierarchy is kept. With the
hierarchy kept, ABC maps each module on its own, and the area script runs one
mapping pass where the speed script runs five rounds of resynthesis, so every
module finishes. Note that the area script does not size for speed, so the
slack below is somewhat pessimistic against a speed mapping.

The figures below are those of ``make synth`` (``SYNTH_TOPS`` at its
default, ``lmb_top``) on a source copy taken at 2026-12-23 08:38:52 UTC
(commit 5362aba), whose RTL is that of this version except ``lmb_refresh``
and ``lmb_timing``, which changed after it in the handling of refresh-mode
changes, and the wiring of ``lmb_top`` between them (their layouts of this
version are in `Layout results`_). Yosys took 58 minutes
and peaked at 6.9 GB, and the whole target 86 minutes at a peak of 8.3 GB
(``/usr/bin/time``), of which 1,111 s were the electrical repair, on a
machine shared with layouts. Every clock is met at both corners, and no
endpoint has negative setup or hold slack. Cells are the synthesized cell
instances per block in the report, and slack is in picoseconds.

.. list-table::
   :header-rows: 1
   :widths: 18 14 14 54

   * - Block
     - Cells
     - Failing endpoints (WC)
     - Worst setup path ending in the block (WC slack, ps)
   * - ``lmb_queues``
     - 394,046
     - 0
     - +622.8 on ``clk_mem_i``, ``u_queues.g_sc[1].u_rdq/valid_q[62]`` to ``u_queues.g_sc[1].u_rdq/u_order/upper_bank_q[950]``
   * - ``lmb_timing``
     - 318,450
     - 0
     - +628.4 on ``clk_mem_i``, ``u_cfg/u_seq/mem_cfg_o[882]`` to ``u_timing/g_sc[1].u_sc/g_group[0].flag_close[121]``
   * - ``lmb_sched``
     - 396,242
     - 0
     - +467.8 on ``clk_mem_i``, ``u_refresh.g_sc[0].u_sc/g_rank[0].u_rank/offer_o[22]`` to ``u_sched.idle_o``
   * - ``lmb_rdret``
     - 155,703
     - 0
     - +409.4 on ``clk_link_i``, ``u_link.u_tx/una_q[4]`` to ``u_rdret.u_link.u_packer/cq_count_q[4]``
   * - ``lmb_admit``
     - 94,072
     - 0
     - +98.3 on ``clk_mem_i``, ``u_admit/u_tags/blocked_o[117]`` to ``u_admit/u_slots/rwait_q[407]``
   * - ``lmb_cfg``
     - 84,154
     - 0
     - +523.9 on ``pclk_i``, ``paddr_i[4]`` to ``u_cfg/u_regs/committed_q[1029]``
   * - ``lmb_pktdec``
     - 77,276
     - 0
     - +305.3 on ``clk_link_i``, ``u_pktdec.u_wr/u_align/ring_pos_q[0]`` to ``u_pktdec.u_wr/u_align/ring_pos_q[3]``
   * - ``lmb_phyif``
     - 38,129
     - 0
     - +533.1 on ``clk_mem_i``, ``u_cfg/u_seq/table_count_q[4]`` to ``u_phyif/g_sc[0].u_beats/rd_tl_q[17]``
   * - ``lmb_wdata``
     - 37,241
     - 0
     - +841.9 on ``clk_mem_i``, ``u_sched.g_sc[1].u_sc/u_issue/cmd_o[127]`` to ``u_wdata/u_wdat_in/count_o[1]``
   * - ``lmb_link``
     - 32,599
     - 0
     - +708.2 on ``clk_link_i``, ``tx_ready_i`` to ``u_link.u_tx/replay_o``
   * - ``lmb_refresh``
     - 12,585
     - 0
     - +394.3 on ``clk_mem_i``, ``u_refresh.g_sc[1].u_sc/g_rank[0].u_rank/offer_o[22]`` to ``u_refresh.g_sc[1].u_sc/levels_q[1]``
   * - ``lmb_top``
     - 1,641,168
     - 0
     - +222.1 on ``pclk_i``, ``paddr_i[6]`` to ``prdata_o[0]``

The row of ``lmb_top`` gives the whole design. Of its cells, 665 are in the
top itself and six in the three reset synchronizers, and its path is the APB
read multiplexer from port to port.

=========== ====== ========= ========= ========= =========
Clock       Period Setup WC  Setup BC  Hold WC   Hold BC
=========== ====== ========= ========= ========= =========
clk_link_i  1739   305.3     969.5     54.3      10.3
clk_mem_i   1818   98.3      981.8     11.1      3.1
pclk_i      1818   222.1     479.7     44.0      19.0
=========== ====== ========= ========= ========= =========

The worst memory-clock path ends in ``lmb_admit``, from the tag table's
blocked bits into the read-wait count of a new slot. The smallest hold slack
(+3.1 ps at BC) runs from ``phy_rd_data_i`` straight into the read beat
register of ``lmb_phyif``, and the smallest into a macro pin (+8.1 ps at BC)
from the input register of the beat queue into a write data pin of a backlog
macro. Ports that feed a register straight are repaired for hold in layout in
any case.

The crossings of the same run, against the bounds of `Timing exceptions`_,
meet every bound.

========== ========== ===== ======== ======== ========= ========== ==========
launch     capture    bound slack WC slack BC endpoints failing WC failing BC
========== ========== ===== ======== ======== ========= ========== ==========
clk_link_i clk_mem_i  1739  930.9    1347.0   1173      0          0
clk_link_i pclk_i     1739  1103.5   1434.1   101       0          0
clk_mem_i  clk_link_i 1739  576.5    1174.7   5618      0          0
clk_mem_i  pclk_i     1818  1186.6   1514.5   257       0          0
pclk_i     clk_link_i 1739  1603.8   1679.9   1         0          0
pclk_i     clk_mem_i  1818  1637.9   1735.7   2052      0          0
========== ========== ===== ======== ======== ========= ========== ==========

Against the copy of 2026-12-23 02:36:28 UTC (commit 29b1ef0), before the
mends of ``lmb_cfg``, ``lmb_refresh``, ``lmb_sched`` and ``lmb_admit``, the design grew by 78,423 cells, 78,870 of them in ``lmb_sched``, whose mends
(kept rows and the water-mark rules) are the only change of that block. We
have not broken the growth down further. The
memory clock gained 38.3 ps on the same path in ``lmb_admit``, and the
smallest crossing slack fell from +601.9 to +576.5 ps.

The unit documents that give synthesis figures take them from the table above.
A unit synthesized alone with ``make synth SYNTH_TOPS=<unit>`` sees the 30 %
port delays instead of its neighbours, so its slack differs from that of the
same block inside ``lmb_top``.

Area
----

``lmb_queues``, ``lmb_timing`` and ``lmb_sched`` hold about two thirds of the
cells of the whole design (`Whole design`_). Most of ``lmb_timing`` is the
magnitude compares of the elapsed counters in its bank trackers, one per bank
of each rank and sub-channel, and the registered flags of its two permission
sets. The age and same-bank matrices of ``lmb_queues`` store only the pairs
above the diagonal, and the full matrices are rebuilt from them with wires.

Layout
------

``make pnr`` lays out the block unit by unit, because ``lmb_top`` is far
beyond what the flow routes on our machines (about 30,000 cells an hour, and
18 GB of memory for 60,000 cells). Every unit runs the stock flow from the
same ``syn/config.mk`` and ``syn/constraints.sdc``, in its own folder under
``build/pnr``, and is then timed by ``syn/sta.tcl`` on the routed database
with parasitics extracted by OpenRCX, propagated clocks and recovery and
removal checks on.

A unit of up to about 40,000 cells is laid out at full size. A larger one is
built smaller for layout, with the same RTL. The sizes come from
``LMB_LAYOUT_*`` defines that ``lmb_pkg`` reads, and only the ``pnr`` target
passes them (``PNR_SIZES_<top>`` in the Makefile), so the shipped and tested
build always has the full sizes. Before its layout, a reduced unit is linted
at its sizes with Verilator ``-Wall`` and slang, the same way ``make lint``
does at full size, and a lint message fails the unit.

================================ =============================================================
Define                           Effect
================================ =============================================================
``LMB_LAYOUT_SUBCHANNELS=1``     one sub-channel (``NUM_SC``)
``LMB_LAYOUT_BANK_GROUPS=2``     two bank groups, so 8 banks per rank (``NUM_BG``)
``LMB_LAYOUT_SLOTS=n``           n write slots and n entries per queue, 2n read tags
``LMB_LAYOUT_INIT_ENTRIES=8``    eight entries of the initialization table
``LMB_LAYOUT_WDATA_BITS=256``    256-bit entries in the write-data crossing
``LMB_LAYOUT_READ_LANES=2``      two read lanes in the packet decoder (``RREQ_LANES``)
``LMB_LAYOUT_CAPTURE_DEPTH=32``  32 entries in the RD queue of a read capture (``RD_CAPTURE_DEPTH``)
================================ =============================================================

The cell counts at layout size below are the standard cells of the
synthesized netlist, from the flow's own synthesis with the defines
(``synth_stat.txt``). Layout adds buffers, hold cells and tap cells to them.
``make pnr-cells`` gives these counts without a layout. It lints every unit or
part of ``PNR_TOPS`` at its layout size like ``make pnr``, runs the flow up to
the Yosys netlist in ``build/pnr_cells``, and prints the standard cells and
macros of the whole top. A missing report, or one whose totals do not add up,
fails the top. The counts at layout size in the table come from one ``make
pnr-cells`` of all eleven units, on a source copy taken at
2026-12-22 03:42:21 UTC, except that of ``lmb_rdret``, which comes from the
run of `Units in parts`_ on the copy of 2026-12-22 05:49:15 UTC, after its
body was moved into two halves. The copy of 03:42:21 UTC predates the later
changes of ``lmb_wdata``, ``lmb_cfg`` and ``lmb_phyif``, and that of 05:49:15
UTC the ECC events of ``lmb_rdret``, so the layout-size counts of these four
units are not those of this version. ``lmb_sched``, ``lmb_refresh``,
``lmb_admit``, ``lmb_cfg`` and ``lmb_timing`` changed after both copies as
well. The count of
``lmb_sched`` is therefore that of ``make pnr-sta PNR_TOPS=lmb_sched`` on the
source copy of 2026-12-23 04:47:48 UTC (`Timing of the parts before
placement`_), and those of ``lmb_cfg``, ``lmb_refresh`` and ``lmb_timing``
come from the flow's synthesis in their layouts of `Layout results`_ (source
copies of 2026-12-23 03:54:13, 23:10:52 and 22:09:25 UTC). The count of ``lmb_admit``
comes from the flow's synthesis in its layout (source copy of 2026-12-23
06:45:59 UTC). All five hold the RTL of this version. The counts at full
size are the synthesized cells of each block inside ``lmb_top`` in `Whole
design`_, from the copy of 2026-12-23 08:38:52 UTC, which holds the RTL of
this version except those of ``lmb_refresh`` and ``lmb_timing``.

.. list-table::
   :header-rows: 1
   :widths: 16 14 42 18

   * - Unit
     - Cells in ``lmb_top``
     - Defines for layout
     - Cells, layout size
   * - ``lmb_queues``
     - 394,046
     - ``SUBCHANNELS=1``, ``SLOTS=8``, ``BANK_GROUPS=2``, ``WDATA_BITS=256``
     - 34,460
   * - ``lmb_timing``
     - 318,450
     - ``SUBCHANNELS=1``, ``BANK_GROUPS=2``
     - 54,208
   * - ``lmb_sched``
     - 396,242
     - ``SUBCHANNELS=1``, ``SLOTS=16``, ``BANK_GROUPS=2``
     - 21,313
   * - ``lmb_rdret``
     - 155,703
     - ``SUBCHANNELS=1``, ``SLOTS=8``, ``CAPTURE_DEPTH=32``
     - 79,207 and 32 macros
   * - ``lmb_admit``
     - 94,072
     - ``SLOTS=16``, ``BANK_GROUPS=2``
     - 32,134
   * - ``lmb_cfg``
     - 84,154
     - ``SUBCHANNELS=1``, ``SLOTS=16``, ``INIT_ENTRIES=8``
     - 45,900
   * - ``lmb_pktdec``
     - 77,276
     - ``READ_LANES=2``
     - 58,251
   * - ``lmb_phyif``
     - 38,129
     - ``SUBCHANNELS=1``, ``INIT_ENTRIES=8``
     - 18,992 and 6 macros
   * - ``lmb_link``
     - 32,599
     - none
     - 30,975 and 16 macros
   * - ``lmb_wdata``
     - 37,241
     - none
     - 32,043 and 8 macros
   * - ``lmb_refresh``
     - 12,585
     - none
     - 13,048

The write-data crossing of the queues is narrowed to 256 bits, because its
two 512-bit FIFOs alone hold 24,000 of the 61,092 cells that the other three
defines left on earlier sources.

A reduced layout places and routes the same logic at a smaller fan-out, so it
does not show every full-size problem. For example, each limit bit of
``lmb_timing`` drives 16 bank trackers at layout size instead of 64.

Three units are written so that they build smaller with the same RTL, which
does not change their logic at full size. The unit tests of all three pass on
that RTL.

- ``lmb_rdret`` is made of fixed-size parts per sub-channel (a crossing and a
  read capture each, 77,000 cells for the two), the packer and the
  reassembly, so it shrinks with the sub-channels. The reassembly counts the
  sectors of every lane in a loop and arbitrates between two lanes only when
  there are two. The RD queue of the capture takes its depth,
  ``RD_CAPTURE_DEPTH``, from ``lmb_pkg``, which ``LMB_LAYOUT_CAPTURE_DEPTH``
  lowers. With column commands at least two memory cycles apart, 32 entries
  cover a read latency of 64 memory cycles at the ports of the unit (see
  below).
- ``lmb_pktdec`` scales with the flit width and its read lanes. The lane
  count is set by ``LMB_LAYOUT_READ_LANES``, and the lane assertions of
  ``lmb_pktdec_rd`` check that the valid lanes fill from lane 0 up, for any
  count. The window of the read aligner is twice the lane count, eight words
  at full size, because a group needs one word more than it has lanes. A
  group of two 5-byte messages is 10 bytes long, so the read decoder keeps
  the byte where the next group starts, in as many bits as the lane count
  needs (one at full size, two at two lanes). A lane count outside 2 to 7
  stops the elaboration of ``lmb_pktdec_rd``, because a packet of 16 messages
  must fit its group FIFO of eight, and a full read aligner may show only
  eight words, which a group after the head fills at seven lanes.
- ``lmb_phyif`` is almost all beat timelines of the two sub-channels (24,000
  cells each). The initialization sequencer takes the sub-channel from the
  index of the target, and a build with one sub-channel drops the targets of
  the other.

Each reduced build lints clean with Verilator ``-Wall`` and slang.
``lmb_phyif`` comes to 18,992 cells and 6 macros at layout size, since the
backlog of its beat queue is a RAM. ``lmb_cfg`` stays a little above 40,000
cells. Its bank-group map registers are written out for three
bank-group bits, and ``BANK_GROUPS`` is not available to it.

``test_phyif_layout`` runs every unit test of ``lmb_phyif`` on its layout
build, one sub-channel and eight initialization entries, and all of them
pass (PHY interface, Verification). The beat queue keeps its full depth at
that size, so the queue tests fill it to its bound of 28 sectors as at full
size.

``lmb_rdret`` and ``lmb_pktdec`` stay well above 40,000 cells. The table gives
their modules at layout size, from the module counts of the ``synth_stat.txt``
of each unit in the ``make pnr-cells`` run of `Units in parts`_, with the part
that holds each module. Small modules are merged into their parent there, so
the rest of ``lmb_rdret_mem`` holds the tag-record, completion and freed-tag
crossings, the scrub check and the ECC events. Each of the eight RAM wrappers
of the reassembly has four register-file macros and two tie cells, and the
macros come on top of the standard cells.

=============== ===================== =========================================== ======
Unit            Part                  Module                                      Cells
=============== ===================== =========================================== ======
``lmb_rdret``   ``lmb_rdret_link``    packer                                      25,966
``lmb_rdret``   ``lmb_rdret_link``    reassembly, without its RAM wrappers        12,524
``lmb_rdret``   ``lmb_rdret_link``    RAM wrappers of the sector banks                16
``lmb_rdret``   ``lmb_rdret_mem``     crossing of the read bursts                 12,259
``lmb_rdret``   ``lmb_rdret_mem``     read capture, without its RD queue          11,004
``lmb_rdret``   ``lmb_rdret_mem``     crossing of the forwarded sectors            6,265
``lmb_rdret``   ``lmb_rdret_mem``     RD queue of the capture, 32 entries          6,194
``lmb_rdret``   ``lmb_rdret_mem``     rest                                         4,979
``lmb_pktdec``  ``lmb_pktdec_wr``     word aligner of the write class             24,178
``lmb_pktdec``  ``lmb_pktdec_wr``     write decoder                                9,321
``lmb_pktdec``  ``lmb_pktdec_rd``     word aligner of the read class              14,889
``lmb_pktdec``  ``lmb_pktdec_rd``     group FIFO of the read decoder               4,910
``lmb_pktdec``  ``lmb_pktdec_rd``     read decoder                                 4,893
``lmb_pktdec``  none                  event merge                                     60
=============== ===================== =========================================== ======

In ``lmb_rdret`` only the reassembly and the RD queue scale with a package
size. At ``SLOTS=16`` and a 64-entry RD queue the unit had 90,231 cells. The
shorter queue saved 8,437 of the difference, and half the tags only 2,474,
because the write path of the eight sector banks is as wide at any tag
count. The packer, the two data crossings and the capture are fixed in size.
In ``lmb_pktdec`` two read lanes with the eight-word read window left 67,620
cells, and the four-word window 58,014, both before the read decoder kept
the byte where a group starts. The write class does not scale. Its aligner
keeps three flits and shows eight words, one write-data entry of 512 bits,
and with its decoder it holds 33,499 of the 58,251 cells.

``test_pktdec_two_lanes`` runs every unit test of ``lmb_pktdec`` on the
two-lane build in ``make test``, with two reads per cycle in the throughput
test.

The layout build of ``lmb_rdret`` runs the unit tests of ``dv/unit/rdret``,
all but the link throughput (``test_rdret_layout``, Read return path, Verification), and
passes every one. With an RD every two memory cycles and each last beat 63
memory cycles after its RD, a read latency of 64 cycles counting the RD's
own, the 32-entry queue holds the 32 RDs unanswered at the ports
(``test_rdret_layout_at_depth``), because a full queue takes a RD in the
cycle that frees its head.

Units in parts
~~~~~~~~~~~~~~

Neither unit fits a layout of about 40,000 cells whole, and the modules that
make them large do not scale, so each is laid out as parts. A part is a submodule of its unit
that is a layout top of its own, of about 40,000 cells or fewer.
``PNR_PARTS_<unit>`` in the Makefile names the parts of a unit. A part is
built from the file list of its unit at the sizes of its unit
(``PNR_SIZES_<unit>``), linted at those sizes before its run like a reduced
unit, and constrained by ``syn/constraints.sdc`` like any top. By default
``make pnr``, ``make pnr-cells`` and ``make pnr-table`` take the four parts
in place of the two units, and a whole unit can still be named in
``PNR_TOPS``, as below. The source copy holds a file list for each part,
that of its unit.

.. list-table::
   :header-rows: 1
   :widths: 18 13 41 14 14

   * - Part
     - Unit
     - Contents
     - Clocks
     - Cells, layout size
   * - ``lmb_pktdec_wr``
     - ``lmb_pktdec``
     - write-class aligner and decoder
     - ``clk_link_i``
     - 33,589
   * - ``lmb_pktdec_rd``
     - ``lmb_pktdec``
     - read-class aligner, decoder and group FIFO
     - ``clk_link_i``
     - 25,099
   * - ``lmb_rdret_mem``
     - ``lmb_rdret``
     - read capture with its RD queue, ECC events, scrub check and the five
       crossings
     - ``clk_mem_i``, ``clk_link_i``
     - 40,743
   * - ``lmb_rdret_link``
     - ``lmb_rdret``
     - reassembly and packer
     - ``clk_link_i``
     - 38,705 and 32 macros

The counts are those of ``make pnr-cells PNR_TOPS="lmb_pktdec lmb_pktdec_wr
lmb_pktdec_rd lmb_rdret lmb_rdret_mem lmb_rdret_link"`` on the source copy of
2026-12-22 05:49:15 UTC, which holds the RTL of ``lmb_pktdec`` of this version.
The ECC events of ``lmb_rdret_mem`` changed after that copy (Read return path,
ECC events), so the counts of ``lmb_rdret`` and its parts are those of the
earlier events. The whole units
came to 58,251 standard cells (``lmb_pktdec``) and 79,207 and 32 macros
(``lmb_rdret``) there. The flow's synthesis took 49 to 79 s for a part and
107 and 136 s for the units, with peaks of 0.22 to 0.75 GB for a part and
0.53 and 0.82 GB for the units (``/usr/bin/time``), and the target took
8 minutes 25 s. A
part synthesized as a top comes out a little larger than the same module
inside its unit, by 42 cells for ``lmb_rdret_mem`` and 407 for
``lmb_pktdec_rd``, so the parts of ``lmb_rdret`` together have 79,448
standard cells and those of ``lmb_pktdec`` 58,688. We have not looked into
where the difference lies.

The write and read classes of ``lmb_pktdec`` were already submodules, and
they are its parts. The event merge, two 3-bit counters in the body of the
unit that pass on the fault and error events of both classes one per cycle,
is in neither part and is not laid out. It has 60 cells, and its inputs are
the ``fault_o`` and ``err_rsp_o`` outputs of the two parts, which a part
layout constrains like any other output.

``lmb_rdret`` had its crossings, ECC events and scrub check in its own body,
so that body was moved into two submodules, ``lmb_rdret_mem`` and
``lmb_rdret_link`` (Read return path), and ``lmb_rdret`` now only connects them,
with no cell of its own. The ports and behaviour of the unit are unchanged.
All five unit tests of ``dv/unit/rdret`` pass on the new hierarchy, at full
size and at layout size. ``scripts/rdret_halves_proof.py`` proves the
flattened unit equivalent to that of the commit before the change, at the
layout size by default and at full size with ``--full``. It flattens both in
Yosys, matches registers and nets by name once the instance names of the
halves are dropped, and proves every match with ``equiv_simple``. The RAM
macros are blackboxes there, matched by name, and their inputs are proved
like any other net. Every matched bit was proved, 42,080 at layout size in
163 CPU s and 62,153 at full size in 427 CPU s, each run with a peak below
0.35 GB. With one comparison of the ECC events changed in a copy of
``lmb_rdret_mem``, one bit stays unproved and the script fails.

The memory half holds every crossing, because an ``lmb_async_fifo`` cannot
be cut between its two clocks, and so it is the part with both clocks. Its
link-side ports are listed by name in ``syn/constraints.sdc``, as those of
``lmb_rdret`` are, and its other data ports belong to the memory clock. We
read the constraints with OpenSTA on the netlists of all four parts from the
run above, and every port got the clock of its side.

Ports between two parts carry the port delays of `Constraints`_ at both
ends, 30 % of the link period each. In ``lmb_rdret_link`` the ready signals
of the burst lanes and of the forwarded sector are formed from the valid and
sector bits that come in from the crossings, with no register between, so
the path from those inputs to the ready outputs has 40 % of the link cycle
inside the part. ``syn/port_clock.tcl`` keeps the ideal edge for these
outputs, which no register drives, while an input is referred to the clock
pin of the register its earliest path reaches. A path from port to port of
that kind failed setup in the layout of ``lmb_wdata`` (see `Layout
results`_). Inside ``lmb_rdret`` the same path starts and ends at the read
pointers of the crossings, in one link cycle.

Three of the four parts have been laid out (see `Layout results`_), and
``lmb_rdret_link`` has not.

Every unit uses a core utilization of 40 % and a placement density of 0.55,
unless it has its own ``CORE_UTILIZATION.<top>`` or ``PLACE_DENSITY.<top>``
line in ``syn/config.mk``. Two units are limited by their pins rather than
their cells, because the pin placer needs a die perimeter that holds every
pin.

=============== ======= ============== =========== ================================
Unit            Pins    Cell area      Utilization Perimeter at 40 %, needed
=============== ======= ============== =========== ================================
``lmb_refresh`` 3,366   1,260 um2      15 %        240 um, 323 um
``lmb_sched``   4,192   1,624 um2      10 %        271 um, about 412 um
=============== ======= ============== =========== ================================

The figures of ``lmb_sched`` are those at layout size, estimated from the
pin pitch that the placer reported for ``lmb_refresh``. The other units fit
their pins at 40 %.

Hold is repaired by the flow itself. The clock tree step runs
``repair_timing`` for setup and hold once the tree is built, and the global
route step runs it again with the parasitics of the global route.
``syn/config.mk`` sets neither ``SKIP_CTS_REPAIR_TIMING`` nor
``SKIP_INCREMENTAL_REPAIR``, and ``HOLD_SLACK_MARGIN`` is 0, its default, for
every unit but those with register-file or SRAM macros (``lmb_link``,
``lmb_phyif``, ``lmb_wdata`` and ``lmb_rdret_link``), so hold is repaired up
to zero slack at both corners. In the full-size layout of ``lmb_link`` this
repair ran and 62 endpoints failed after detailed routing, all write data
pins of register-file macros, and in the layout of ``lmb_phyif`` at its
layout size one such pin failed, as described in `Layout results`_. The
units with macros now repair hold up to 50 ps (``HOLD_SLACK_MARGIN.<top>``).
``lmb_link`` has been taken with it through global routing only.

Timing of the parts before placement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-sta`` times a top at its layout size before any layout is run. It
synthesizes the top as ``make pnr-cells`` does, builds the database that the
floorplan step reads, and runs ``syn/sta.tcl`` on it with the electrical
repair of `Timing before layout`_. A part takes one to two minutes and stays
below 0.8 GB, where its layout takes about an hour. Besides the sections of
``make synth``, the report gives the worst path from an input to an output
and the worst setup and hold paths into a macro pin, because the unit alone
cannot fix the first and the macro model sets the second.

We ran it on the four parts and the two units that had not been laid out
(``make pnr-sta PNR_TOPS="lmb_rdret_link lmb_cfg lmb_pktdec_wr lmb_rdret_mem
lmb_queues lmb_pktdec_rd"``, source copy of 2026-12-22 10:14:15 UTC). No
endpoint fails at either corner. Slack is in picoseconds, setup at WC and
hold at BC. The copy predates the crossing bounds and the changes of
``lmb_cfg``, so the row of ``lmb_cfg`` is of earlier sources, and the
crossings of these tops were not timed against the bounds.

================== ======= ====== ============ =========================== ========
Top                Cells   Macros Clock        Setup WC                    Hold BC
================== ======= ====== ============ =========================== ========
``lmb_queues``     34,460  0      clk_mem_i    +561.4                      +20.8
                                  clk_link_i   +818.1                      +20.9
``lmb_cfg``        46,164  0      pclk_i       +204.9                      +17.9
                                  clk_mem_i    +628.6                      +9.6
                                  clk_link_i   +610.1                      +30.8
``lmb_pktdec_wr``  33,589  0      clk_link_i   +248.2                      +10.3
``lmb_pktdec_rd``  25,099  0      clk_link_i   +551.4                      +21.1
``lmb_rdret_mem``  40,312  0      clk_mem_i    +394.0                      +22.9
                                  clk_link_i   +822.5                      +30.8
``lmb_rdret_link`` 38,705  32     clk_link_i   +267.6                      +6.8
================== ======= ====== ============ =========================== ========

The worst paths read as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Top
     - Worst setup path at WC
     - Paths from port to port and into macros
   * - ``lmb_queues``
     - ``wrq_push_valid_i`` to ``q2s_o[0]``, +561.4
     - that path is the port-to-port one
   * - ``lmb_cfg``
     - ``paddr_i[3]`` to ``prdata_o[14]`` on ``pclk_i``, +204.9, the APB
       read mux with no register between
     - only that one. The worst into a register is +524.5 (``paddr_i[3]``
       to ``u_regs/committed_q``)
   * - ``lmb_pktdec_wr``
     - ``u_align/ring_pos_q[3]`` to ``u_align/ring_pos_q[4]``, +248.2,
       between two registers
     - none from port to port. The worst from an input is +307.1
       (``wdat_ready_i`` to ``u_align/ring_pos_q[4]``)
   * - ``lmb_pktdec_rd``
     - ``link_up_i`` to ``u_align/ring_pos_q[2]``, +551.4
     - none. The worst between two registers is +591.3 (``state_q[4]``
       to ``u_align/ring_pos_q[2]``)
   * - ``lmb_rdret_mem``
     - ``rd_beats_i[320]`` to ``g_sc[0].u_capture/pack_q[160]``, +394.0
     - none. The worst between two registers is +659.9
   * - ``lmb_rdret_link``
     - ``rsp_ready_i`` to ``u_packer/cq_count_q[4]``, +267.6
     - ``lane_sect_i[1]`` to ``fwd_ready_o``, +307.4. Into a macro
       ``rsp_ready_i`` to a read enable of the reassembly, +345.2, and
       hold +6.8 from ``fwd_i[0]`` to a write data pin

The worst path of ``lmb_pktdec_wr`` runs from the position of the write
aligner through the words that it shows and the write decoder back into the
position, in one link cycle. Clocks are still ideal and there are no wires
here, so this slack is an upper bound for the layout.

The crossings were timed against the bounds before placement in two later
runs of ``make pnr-sta``: ``lmb_queues``, ``lmb_rdret_mem`` and
``lmb_rdret_link`` on the source copies of 2026-12-23 03:13:36, 03:41:44 and
03:49:15 UTC, and ``lmb_link``, ``lmb_wdata`` and ``lmb_admit`` on that of
07:26:17 UTC. The RTL of these tops in those copies is that of this version.
Each bound is 1739 ps, and no crossing endpoint fails at either corner. A
port-cut top (see `Constraints`_) has crossing paths only from the side of
its virtual clock.

================== =============================== ======== ======== =========
Top                Launch to capture               Slack WC Slack BC Endpoints
================== =============================== ======== ======== =========
``lmb_queues``     ``clk_link_i`` to ``clk_mem_i`` +891.3   +1050.4  414
                   ``clk_mem_i`` to ``clk_link_i`` +1571.5  +1664.7  23
``lmb_rdret_mem``  ``clk_link_i`` to ``clk_mem_i`` +1512.1  +1632.2  22
                   ``clk_mem_i`` to ``clk_link_i`` +955.3   +1093.5  841
``lmb_rdret_link`` ``clk_mem_i`` to ``clk_link_i`` +283.7   +484.2   2865
``lmb_link``       ``clk_link_i`` to ``pclk_i``    +981.2   +1094.9  1
``lmb_wdata``      ``clk_link_i`` to ``clk_mem_i`` +1108.9  +1168.1  1026
``lmb_admit``      ``clk_link_i`` to ``clk_mem_i`` +311.1   +495.9   66
================== =============================== ======== ======== =========

``lmb_sched`` was timed the same way on the RTL of this version (``make
pnr-sta PNR_TOPS=lmb_sched``, source copy of 2026-12-23 04:47:48 UTC), at its
layout size of one sub-channel, 16 slots and two bank groups. It has 21,313
standard cells and no macro, and no endpoint fails at either corner.

======================================== ========== ===========================================
``lmb_sched`` before placement           Slack, ps  Path
======================================== ========== ===========================================
Setup at WC                              +360.8     ``maint_i[9]`` to ``g_sc[0].u_sc/u_issue/cmd_o[42]``
Setup at BC                              +574.8
Hold at WC                               +18.7
Hold at BC                               +7.0       ``cfg_i[812]`` to ``g_sc[0].u_sc/retire_q[0]``
Setup at WC between two registers        +653.0     ``g_sc[0].u_sc/u_issue/cmd_o[119]`` to ``cmd_o[42]``
Setup at WC from port to port            +410.1     ``traffic_en_i`` to ``stat_o[18]``
======================================== ========== ===========================================

The worst setup path runs from the maintenance offer into the command
register of the issue stage, as in the layout of ``lmb_sched`` in `Layout
results`_. The unit has one clock, so it has no crossing.

Layout results
--------------

The table is written by ``make pnr-table``, which runs
``scripts/pnr_table.py`` on the reports of every top in ``PNR_TOPS``. It
takes the worst slack per clock and corner, the worst crossing slack at WC and
the failing crossing endpoints of both corners (``none`` for a top with one
clock), the routed and unrouted nets from ``lmb_sta_final.txt``, the router's DRC count from the metrics of the detailed
route step, and the standard cells, macros and cell area from the metrics of
the final report. A top whose run did not finish, or whose reports are
missing or do not parse, fails the script by name, and the table is then left
as it was. The row of a part names its unit, which ``make pnr-table`` passes
to the script (``--part <part>=<unit>``). Each row gives the source copy of
its layout. With ``PNR_TABLE_ARGS=--keep`` the rows of units that are not
given stay as they are (with ``not timed`` for the crossings of a layout from
before they were bounded), so a layout of one unit replaces its own row only.
The reports of the older rows are not kept in the repository, and a layout
folder holds them only until it is removed.

.. Generated by scripts/pnr_table.py (make pnr-table) from the reports of make pnr. Edit the script, not the table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Sizes
     - Cells
     - Macros
     - Area (um2)
     - Routed nets
     - Unrouted
     - DRC
     - Clock
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Crossing WC
     - Crossing failing
     - Source copy
   * - ``lmb_timing``
     - SUBCHANNELS=1 BANK_GROUPS=2
     - 61,606
     - 0
     - 6,872
     - 59,968
     - 0
     - 0
     - ``clk_mem_i``
     - 89.1
     - 737.3
     - 20.9
     - 5.8
     - none
     - none
     - 2026-12-23 22:09:25 UTC
   * - ``lmb_sched``
     - SUBCHANNELS=1 SLOTS=16 BANK_GROUPS=2
     - 28,826
     - 0
     - 2,841
     - 28,565
     - 0
     - 0
     - ``clk_mem_i``
     - 92.8
     - 469.4
     - 5.0
     - 6.9
     - none
     - none
     - 2026-12-23 06:45:57 UTC
   * - ``lmb_admit``
     - SLOTS=16 BANK_GROUPS=2
     - 37,375
     - 0
     - 4,780
     - 35,938
     - 0
     - 0
     - ``clk_mem_i``
     - 57.0
     - 439.3
     - 14.7
     - 2.6
     - 244.4
     - 0
     - 2026-12-23 06:45:59 UTC
   * - ``lmb_phyif``
     - SUBCHANNELS=1 INIT_ENTRIES=8
     - 22,999
     - 6
     - 4,020
     - 23,099
     - 0
     - 0
     - ``clk_mem_i``
     - 182.2
     - 781.5
     - 11.0
     - -3.8
     - not timed
     - not timed
     - 2026-12-22 05:37:03 UTC
   * - ``lmb_link``
     - full
     - 38,237
     - 16
     - 11,678
     - 37,865
     - 0
     - 0
     - ``clk_link_i``
     - 219.5
     - 738.9
     - 27.1
     - -39.0
     - not timed
     - not timed
     - 2026-12-21 23:21:50 UTC
   * - ``lmb_refresh``
     - full
     - 15,420
     - 0
     - 1,516
     - 14,617
     - 0
     - 0
     - ``clk_mem_i``
     - 52.7
     - 408.2
     - 15.9
     - 12.6
     - none
     - none
     - 2026-12-23 23:10:52 UTC
   * - ``lmb_pktdec_rd``, part of ``lmb_pktdec``
     - READ_LANES=2
     - 25,629
     - 0
     - 3,118
     - 24,817
     - 0
     - 0
     - ``clk_link_i``
     - 262.5
     - 782.1
     - 28.1
     - 8.7
     - not timed
     - not timed
     - 2026-12-22 09:03:55 UTC
   * - ``lmb_pktdec_wr``, part of ``lmb_pktdec``
     - READ_LANES=2
     - 34,214
     - 0
     - 3,971
     - 33,232
     - 0
     - 0
     - ``clk_link_i``
     - 39.0
     - 700.5
     - 7.6
     - 0.1
     - not timed
     - not timed
     - 2026-12-22 09:40:53 UTC
   * - ``lmb_queues``
     - SUBCHANNELS=1 SLOTS=8 BANK_GROUPS=2 WDATA_BITS=256
     - 37,195
     - 0
     - 5,213
     - 36,372
     - 0
     - 0
     - ``clk_link_i``
     - 517.2
     - 851.9
     - 22.0
     - 1.8
     - 781.8
     - 0
     - 2026-12-23 06:46:01 UTC
   * -
     -
     -
     -
     -
     -
     -
     -
     - ``clk_mem_i``
     - 366.0
     - 606.2
     - 32.6
     - 15.1
     -
     -
     -
   * - ``lmb_rdret_mem``, part of ``lmb_rdret``
     - SUBCHANNELS=1 SLOTS=8 CAPTURE_DEPTH=32
     - 42,094
     - 0
     - 6,267
     - 40,634
     - 0
     - 0
     - ``clk_link_i``
     - 391.4
     - 783.2
     - 29.6
     - 13.4
     - not timed
     - not timed
     - 2026-12-22 11:23:30 UTC
   * -
     -
     -
     -
     -
     -
     -
     -
     - ``clk_mem_i``
     - 214.1
     - 802.3
     - 11.6
     - 1.5
     -
     -
     -
   * - ``lmb_cfg``
     - SUBCHANNELS=1 SLOTS=16 INIT_ENTRIES=8
     - 52,140
     - 0
     - 6,621
     - 50,072
     - 0
     - 0
     - ``clk_link_i``
     - 433.5
     - 846.4
     - 29.6
     - 13.1
     - 563.1
     - 0
     - 2026-12-23 03:54:13 UTC
   * -
     -
     -
     -
     -
     -
     -
     -
     - ``clk_mem_i``
     - 254.0
     - 816.1
     - -1.2
     - -3.2
     -
     -
     -
   * -
     -
     -
     -
     -
     -
     -
     -
     - ``pclk_i``
     - 6.5
     - 369.5
     - 14.1
     - 1.9
     -
     -
     -

.. End of the table generated by scripts/pnr_table.py

The rows come from ``make pnr`` runs of 21 to 23 December 2026, one unit at
a time (``make pnr PNR_TOPS=<unit>``) with each unit in a work folder of its
own, on a machine shared with CI runs, syntheses and gate-level runs. The
table was written with ``scripts/pnr_table.py`` given those folders. The runs
of ``lmb_sched``, ``lmb_timing``, ``lmb_admit`` and ``lmb_phyif`` (copies of
22 December, 01:58:46, 02:53:18, 03:39:58 and 05:37:03 UTC) gave the flow six
threads (``make pnr NUM_CORES=6``), the earlier ones two.

Six rows are of this version and carry the crossing bounds: ``lmb_refresh``
(source copy of 2026-12-23 23:10:52 UTC), ``lmb_timing`` (22:09:25 UTC),
``lmb_cfg`` (03:54:13 UTC), and
``lmb_sched``, ``lmb_admit`` and ``lmb_queues`` (06:45:57 to 06:46:01 UTC).
These copies differ from this version in the wording of a comment at most.
The last three were run in two steps. The flow went up to global routing
for all three at once with two threads each (the ORFS target ``grt`` on the
folder and copy of ``make pnr``), beside the detailed routing of
``lmb_cfg``, and ``make pnr-unit-<unit>`` then took each from there to its
sign-off, one unit at a time, with six or seven threads, so that no two
detailed routes ran at once. ``scripts/pnr_table.py --keep`` was given each
work folder alone.

The rows of ``lmb_link``, ``lmb_rdret_mem``, ``lmb_phyif`` and the two parts
of ``lmb_pktdec`` are of earlier sources and predate the
crossing bounds of `Timing exceptions`_, so they read ``not timed`` in the
crossing columns. The RTL of all but ``lmb_phyif`` is that of this version.
``lmb_phyif`` changed after its layout in the initialization sequencer, where
an MRW or MPC entry now releases RESET_n first. The bounds matter for
``lmb_rdret_mem``, which has two clocks, and for ``lmb_link``, whose port
``link_up_o`` feeds a synchronizer of ``lmb_cfg`` (see `Constraints`_). Their
paths between two clocks were timed against the bounds before placement only
(`Timing of the parts before placement`_). The other three have one clock and
no such port, so they have no crossing path and the bounds do not change
their figures.

``lmb_sched`` was laid out at its layout size (one sub-channel, 16 slots, two
bank groups) on the source copy of 2026-12-23 06:45:57 UTC, whose RTL is that
of this version but for the wording of one comment, with the kept rows and
the water-mark rules. The flow took 56 minutes up to global routing with two
threads, beside other layout steps, and 33 minutes from there with six, 27 of
them in detailed routing, at a peak of 16.5 GB. It ended with every net
routed, no DRC violation and positive slack at both corners. Its core
utilization of 10 % leaves room for its pins, so the die is large for its
cells, and tap cells make up most of the instances of the final report. The
worst setup path (+92.8 ps at WC) runs from ``traffic_en_i`` into the chain
register of the issue stage, and the maintenance offer ``maint_i`` into the
command register follows at +95.6 ps. The worst path between two registers
has +275.6 ps. Hold has +5.0 ps at WC and +6.9 ps at BC, where the worst path
runs from ``maint_i`` into the command register. The unit has one clock and no
crossing.

``lmb_timing`` was laid out at its layout size (one sub-channel, two bank
groups, 54,208 cells from synthesis) on the source copy of 2026-12-23
22:09:25 UTC, whose RTL of the unit is that of this version, with the
``T_RFC`` bound of each rank. The flow took 60 minutes with six threads,
beside unit and top-level tests, at a peak of 16.7 GB. It ended with every
net routed, no DRC violation and positive slack at both corners. Its worst
setup path (+89.1 ps at WC) runs from a timing limit of ``cfg_i`` into the
registered close flags of a bank group, a port with the 30 % input delay, and
its worst path between two registers has +672.7 ps. The worst hold path
(+5.8 ps at BC) runs from ``rank_2x_i`` into its register. The unit has one
clock and no crossing.

``lmb_admit`` was laid out at its layout size (16 slots, two bank groups,
32,134 cells from synthesis) on the source copy of 2026-12-23 06:45:59 UTC,
whose RTL is that of this version, with the scrub hold. The flow took 67
minutes up to global routing with two threads, beside other layout steps,
and 33 minutes from there with seven, 28 of them in detailed routing, at a
peak of 12.4 GB. It ended with every net routed, no DRC violation and
positive slack at both corners. The worst setup path (+57.0 ps at WC) is the
read-wait count of a new slot in ``u_slots`` from ``cmd_i``, the same count
that is the worst path of the whole design before layout, and the worst
between two registers (+501.6 ps) ends there too, from the pending flags of
``u_tags``. The worst path from port to port has +109.5 ps (``cfg_i`` to
``scrub_ready_o``, both port delays of 30 %). The worst hold path (+2.6 ps at
BC) is the removal check of ``rst_ni`` at a register of the drop events, and
hold has +14.7 ps at WC. The unit's only crossing is cut at its ports: the
write request from the FIFO of ``lmb_queues`` on the link clock to
``wreq_ready_o`` meets its share of the bound with +244.4 ps at WC (66
endpoints, none failing; see `Constraints`_).

``lmb_phyif`` was laid out at its layout size (one sub-channel, eight
initialization entries, 18,992 cells and six ``fakeregfile_64x64`` from
synthesis) with the backlog RAM of its beat queue, in 43 minutes with a peak
of 9.1 GB. Detailed routing took 27 minutes. Every net is routed, the router
left no DRC violation, and setup holds at both corners. The worst setup path
(+182.2 ps at WC) runs from ``init_table_i`` through the command of the
initialization sequencer and the column decode of the beat placement into the
read timeline, and the worst path between two registers (+384.4 ps) from the
write timeline into a head register of the beat queue. One hold path fails
at BC, by 3.8 ps, from the input register of the beat queue
(``arrival_q[191]``) straight into a write data pin of a backlog macro
(``u_backlog/g_col[2].g_64.u_macro/wdata_in[63]``). The macro needs 50 ps of
hold after its write clock, which arrives 9.5 ps after the clock of the
register. After global routing, where the flow repairs hold for the last
time, the smallest hold slack of these paths was +4.4 ps. No other endpoint
fails. This is the same kind of failure as in ``lmb_link`` below, and the unit now repairs its hold to 50 ps as well. Its layout with that
margin stopped in clock tree synthesis (see the end of this section).

``lmb_link`` was laid out at full size in 85 minutes, with a peak of 14.3 GB.
Detailed routing took 61 minutes and ended with no DRC violation, and every
net is routed. Setup holds at both corners (+219.5 ps at WC, from
``tx_ready_i`` into the transmit payload register). Hold fails at BC on 62
endpoints, by up to 39.0 ps, so the layout fails its sign-off. All of them
are write data pins of four of the seven register file macros of the read
buffer (``u_rx/u_rd_buf``), 40 on column 0, 14 on column 2, 7 on column 5
and one on column 3, and all are driven from ``u_rx/proto_payload_q``. The
sign-off report lists only the worst path of each clock, and its count of
negative slacks counts pairs of corner and check, not endpoints. 

We timed copies of the globally routed database (``5_1_grt.odb``, with the
estimates of ``estimate_parasitics -global_routing`` that the flow's last
hold repair used) and of the final one (``6_final.odb`` with
``6_final.spef``) in OpenROAD. The worst path at BC reads as follows on both.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - ``proto_payload_q[15]`` to ``g_col[0]`` ``wdata_in[15]``, BC, ps
     - After global routing
     - After detailed routing
   * - Clock edge at the launching register
     - 218.4
     - 179.6
   * - Clock edge at the macro's ``wclk``
     - 343.8
     - 306.4
   * - Skew, macro later
     - 125.4
     - 126.8
   * - Clock to Q of the register
     - 55.3
     - 50.5
   * - Wires and the one buffer up to the macro pin
     - 121.5
     - 87.3
   * - Hold time of the macro
     - 50.0
     - 50.0
   * - Slack
     - +1.6
     - -39.0

The path needs the skew plus the macro's hold time, about 177 ps, in its own
delay, and a register's clock to Q gives only about 50 ps of it at BC. The
hold time of the platform's register file is 50 ps at every slew and at both
corners, because it has one timing view with constant tables, which the flow
reads for both. The skew is made by the clock tree. The clock tree step
clusters the macro clock pins in groups of up to four within 93.6 um, and
the leaf ``clkbuf_leaf_5_clk_i`` drives the read and write clock of column 0
and the write clocks of columns 2 and 5, 100 fF of pin load, through wires
that add 164 ps and leave a slew of 390 ps at the pin of column 0. The write
clocks of columns 0, 2 and 5, and that of column 3 on the next leaf, get the
edge about 250 to 310 ps after the clock port at BC, while the registers get
it at 176 to 206 ps and the clock pins of the twelve other macros at 151 to
189 ps. The skew is the same on the estimates
and after extraction, and so is the hold time. The repair does work at BC. It
ended at +0.13 ps, the globally routed database has +0.2 ps at BC, and hold
at WC is never below +27 ps. The difference lies in the data wires, which
the estimate made 32.6 ps slower than the extraction (95.1 ps against
62.5 ps on this path), and the repair built the delay of the path from those
wires.

``make hold-drift`` times both databases of a unit at every endpoint and
compares the hold slack at BC. We ran it on copies of the databases of this
layout (``make hold-drift BUILD=<folder> HOLD_WORK=<folder with the copies
and the source copy in src>``).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - ``make hold-drift``, ``lmb_link``, 8,119 endpoints
     - Result
   * - Hold at BC below 0 ps after detailed routing
     - 62, worst -39.0 ps
   * - Hold at BC below 50 ps after detailed routing
     - 2,575 (1,599 register data pins, 644 ``wdata_in`` of the receive
       buffers, 277 ``wd_in`` of the replay SRAM, 55 other)
   * - Slack after detailed routing minus slack after global routing
     - worst -44.2 ps, median -2.0 ps, largest +18.4 ps
   * - Endpoints that lost more than 20, 30 and 40 ps
     - 201, 89 and 21. All 21, and 87 of the 89, are pins of the read
       buffer's macros
   * - Largest loss on a register data pin below 50 ps
     - 13.5 ps
   * - Setup at WC of the 2,575 endpoints below 50 ps
     - worst +233.8 ps (``u_tx/tx_flit_o[171]``), two below 300 ps

Of the 2,575 endpoints, 1,277 are port inputs (``rsp_flit_i`` into the
response queue, ``rx_flit_i`` into the input register), whose minimum input
delay is 0.

No endpoint lost more than 50 ps, so the margin that ``syn/config.mk`` sets
covers this layout. We ran the clock tree and global route steps of the flow
with it on a copy of this layout's ``3_place.odb`` and ``3_place.sdc``
(``make -C $FLOW_HOME DESIGN_CONFIG=<copy>/src/syn/config.mk
LMB_SRC=<copy>/src WORK_HOME=<copy> LMB_TOP=lmb_link do-cts``, then
``do-grt``), and timed the result the same way. Detailed routing was not run.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - After global routing
     - Layout, margin 0
     - Trial, margin 50
   * - Hold buffers of the clock tree step
     - 307
     - 5,844
   * - Hold buffers of the global route step
     - 322
     - 585
   * - Cell area, utilization
     - 11,677 um2, 42 %
     - 12,103 um2, 44 %
   * - Global route wire length, overflow
     - 429,059 um, 0
     - 447,012 um, 0
   * - Worst hold at BC
     - +0.2 ps
     - +47.2 ps
   * - Worst setup at WC
     - +178.3 ps
     - +180.1 ps

If every endpoint of the trial loses after detailed routing what it lost in
the layout, the worst hold slack at BC is +14.4 ps, on a read address pin of
column 5. That is a prediction, and a new layout must confirm it. The margin
repairs every endpoint below 50 ps, so most of the new buffers go on the
port inputs and registers, which lost at most 13.5 ps. After global routing
the endpoints that were below 50 ps keep at least +204.4 ps of setup at WC.

We also ran the clock tree step with the macro clock pins clustered in
pairs within 10 um (``CTS_ARGS`` with ``-macro_clustering_size 2
-macro_clustering_max_diameter 10``, margin 0). The write buffer's macros
then got the edge later than before, the hold repair of the clock tree step
found 558 endpoints below zero instead of 264 and inserted 3,177 buffers, so
that setting was not kept. A size of 1 made the clock tree step crash. The
failing paths already run from a register straight into the macro, and
their required delay comes from the clock tree and the macro's hold time, so
no change in the RTL removes it.

``lmb_refresh`` was laid out at full size (13,048 cells from synthesis) on the
source copy of 2026-12-23 23:10:52 UTC, which holds the RTL of this version,
in 19 minutes with four flow threads, at a peak of 6.8 GB (``/usr/bin/time``
of ``make pnr``), beside top-level tests. Every net is routed, the router left
no DRC violation, and setup and hold hold at both corners. The unit has one
clock and no crossing. The worst setup path (+52.7 ps at WC) runs from
``timing_ok_i`` to ``maint_o``, so it holds both port delays of 30 %. The
worst path between two registers has +195.9 ps, in the data-due counter
(``quiet_q``) of a sub-channel. The worst hold path (+12.6 ps at BC) runs from
``cfg_i`` into that counter, and the worst on a reset pin has +12.9 ps.

``lmb_cfg`` was laid out at its layout size (one sub-channel, 16 slots and
eight initialization entries, 45,900 cells from synthesis) on the source copy
of 2026-12-23 03:54:13 UTC, which holds the RTL of this version but for the
wording of one comment. The run went through global routing with four flow
threads in 39 minutes. Its detailed routing was stopped once and was then run
again from the global route of the same folder (``make pnr-unit-lmb_cfg`` on
the same copy), with eight threads, in 63 minutes at a peak of 16.2 GB. Every
net is routed and the router left no DRC violation. Setup holds on all three
clocks at both corners, and every crossing meets its bound, the smallest by
+563.1 ps (``pclk_i`` to ``clk_mem_i``, 908 endpoints).

The worst setup path (+6.5 ps at WC on ``pclk_i``) is the APB read mux from
``paddr_i`` to ``prdata_o``, port to port with both port delays of 30 %,
and the worst that ends in a register has +175.2 ps (``paddr_i`` into the
committed image of ``u_regs``). The layout fails its sign-off on hold. At BC
11 endpoints fail removal by up to 3.2 ps, all of them reset pins of the
settings register ``mem_cfg_o`` of ``u_seq`` reached from ``rst_mem_ni``
(``mem_cfg_o[390]`` the worst, and five of them also at WC, by up to 1.2 ps). ``make
hold-drift HOLD_TOP=lmb_cfg`` gives them +6.2 ps at worst on the estimates
of global routing, where the flow last repairs hold, and up to 11.0 ps less
after extraction. Every one has more than 1,200 ps of setup slack, so a hold
margin as in ``lmb_link`` would cover them. ``lmb_cfg`` has no such margin
yet, and no layout has tried one.

The first layout of ``lmb_wdata`` at full size (source copy of 2026-12-22
04:41 UTC) was not finished, and has no row. After clock tree synthesis 971
endpoints failed setup, and the flow's repair left one, ``wdat_ready_o``, at
-553.8 ps at WC (``4_cts_final.rpt``). Every failing path started at
``cmd_i`` and ran through the bank arbitration of the early WR read
(Write buffer, WR data). One ended at ``wdat_ready_o``, most of the others at the
write data pins of the bank macros, and the rest at their address and enable
pins and in the forward queue. The path to ``wdat_ready_o`` had two causes.
Its input delay counted from the clock pin of a register, 420 ps of
insertion delay after the ideal edge, while the output kept the ideal edge,
so the path carried the insertion delay on top of both port delays. The rest
of its delay was the depth of the arbitration, which also made the other
endpoints fail. Both causes have since been removed. ``syn/port_clock.tcl``
now gives both ends of a path from port to port the same reference (see
`Constraints`_), and in ``lmb_wdata`` no output depends on ``cmd_i``, and
``cmd_i`` no longer reaches the write data of the macros.

The second layout of ``lmb_wdata`` (source copy of 2026-12-22 06:21 UTC,
hold margin 50 ps) passed clock tree synthesis with no setup violation and
its hold repaired to the margin, and then stopped with an error in detailed
routing after 5,043 s, at a memory peak of 21.8 GB with six threads. Its log
was not kept, so whether the router ran out of memory or failed otherwise is
not known, and the unit has no row.

``lmb_pktdec_rd``, the read half of ``lmb_pktdec`` at two read lanes, was
laid out in 32 minutes with a peak of 9.3 GB, 21 minutes of it in detailed
routing. Every net is routed, the router left no DRC violation, and setup
and hold hold at both corners. The worst setup path (+262.5 ps at WC) runs
from the ring position of the flit aligner (``u_align/ring_pos_q``) into the
group register of the read decoder, and the worst hold path (+8.7 ps at BC)
from ``rst_ni`` into a reset pin.

``lmb_pktdec_wr``, the write half with the same two read lanes, was laid out
in 39 minutes with a peak of 11.5 GB, 24 minutes of it in detailed routing.
It ended with every net routed, no DRC violation and positive slack at both
corners, but with little margin. The worst setup path (+39.0 ps at WC) is the
loop of the aligner's ring position (``u_align/ring_pos_q`` back into
itself), and the worst hold path (+0.1 ps at BC) is the removal check of
``rst_ni`` at ``wdat_valid_o``.

``lmb_queues`` was laid out at its layout size (one sub-channel, 8 slots, two
bank groups, write data 256 bits wide, 34,460 cells from synthesis) on the
source copy of 2026-12-23 06:46:01 UTC, with the crossing bounds. The flow
took 60 minutes up to global routing with two threads, beside other layout
steps, and 37 minutes from there with seven, 31 of them in detailed routing,
at a peak of 13.4 GB. Every net is routed, the router left no DRC violation,
and both clocks have positive slack at both corners. Every crossing meets its
bound, the closest from the link to the memory clock with +781.8 ps at WC
(414 endpoints), against +891.3 ps before placement. The worst setup path
(+366.0 ps at WC on ``clk_mem_i``) runs from ``wrq_push_i`` into the row-hit
flags of the write queue, and the worst hold path (+1.8 ps at BC on
``clk_link_i``) is the removal check of ``rst_link_ni`` at the read request
crossing. Slack within each clock is the same as in its layout on the copy
of 2026-12-22 10:24:23 UTC, whose RTL of this unit was the same and whose
constraints had no crossing bound.

``lmb_rdret_mem``, the memory-side half of ``lmb_rdret`` at one
sub-channel, 8 slots and a 32-entry RD queue, was laid out in 36 minutes with
a peak of 14.8 GB, 22 minutes of it in detailed routing. Every net is routed,
the router left no DRC violation, and both clocks have positive slack at both
corners. The worst setup path (+214.1 ps at WC on ``clk_mem_i``) runs from
``rd_beats_i`` into the packing register of the read capture, and the worst
hold path (+1.5 ps at BC on ``clk_mem_i``) is the removal check of
``rst_mem_ni`` at the event register of the scrub counter.

The layouts of ``lmb_pktdec_rd``, ``lmb_pktdec_wr`` and ``lmb_rdret_mem``
ran with six threads on source copies whose RTL of these
units is that of this version.

A third layout of ``lmb_phyif``, the first with its hold margin of 50 ps
(source copy of 2026-12-22 08:47 UTC), stopped in clock tree synthesis. After
placement 1,367 endpoints had less than 50 ps of hold at BC, the worst at
-28.8 ps on a write data pin of a backlog macro, and the repair inserted
4,463 hold buffers (8.2 % more area) before it reached the flow's limit on
inserted buffers (``RSZ-0060``), with the worst endpoint at +14.3 ps. Setup
had no violation after placement. The first layout, with a margin of 0,
stands in the table, failing hold at BC by 3.8 ps.

What has not been run
---------------------

- A mapped netlist of ``lmb_timing``, ``lmb_queues`` and ``lmb_sched`` at full
  size on their own. Their final ABC mapping did not finish with the
  flattened speed script, and they have not been run alone with the present
  settings. Their figures come from the whole-design run above.
- A layout of the whole design, so the margins of `Whole design`_ after
  placement and routing are not known.
- A finished layout of ``lmb_wdata`` and ``lmb_rdret_link``, a layout of
  ``lmb_phyif`` on its sources of this version, a layout of ``lmb_link`` with
  its hold margin, a finished one of ``lmb_phyif`` with its hold margin, and
  a layout of ``lmb_cfg`` with a hold margin.
- Timing against the crossing bounds after layout for ``lmb_rdret_mem``,
  ``lmb_link``, ``lmb_wdata`` and ``lmb_rdret_link``, which were timed against
  them before placement only.
- The top-level test (``make gls``) and the X check (``make xcheck``) on
  the full-size netlist of `Whole design`_. Both have run only on the reduced
  netlist of `Reduced netlist`_ (see `Gate-level results`_). At the costs of
  `Cost of the simulation`_, Icarus needs about 19 GB to compile the full
  netlist with the platform's cell models, which the 24 GB of the machine
  cannot give beside its other jobs, and the rewritten models have not been
  tried on it.
- ``make gls`` in Verilator on any netlist of ``lmb_top``, which needs about
  24 GB even for the reduced one.

OpenSTA warns (``STA-1111``) that a few XOR and XNOR arcs of the FF libraries
have no match in the SS libraries, which come from an older release of the
cell library. We have not checked how the fast corner times those arcs.

Gate-level checks
-----------------

Two checks run on a synthesized netlist of ``lmb_top``, by default the one
that ``make synth`` writes (``1_2_yosys.v`` under
``build/synth/results/asap7/lmb_top/base``). Neither is part of ``make ci``,
and like ``make synth`` they are started by hand. When the netlist is
missing, every gate-level target fails and names it, because a synthesis of
``lmb_top`` takes up to two hours and is never started from here. ``NETLIST`` points them at another netlist, for example the
reduced one of `Reduced netlist`_:
``make gls NETLIST=build/gate_synth/results/asap7/lmb_top/base/1_2_yosys.v``.

========== ========== ============================================== ===========================
Target     Simulator  Runs                                           Passes when
========== ========== ============================================== ===========================
``gls``    Icarus     ``random_data`` of ``dv/top/test_data.py``     the cocotb test passes
                      with the first seed of ``seeds.txt`` (1):
                      bring-up, then 500 random reads and writes
                      of 32 to 256 bytes, each response checked
                      against the reference model
``xcheck`` Icarus     ``dv/gate/tb_xcheck.sv``: reset from X, then   no checked output is X or
                      256 memory cycles with two register reads      Z, and one at least was X
                                                                     before reset
========== ========== ============================================== ===========================

``make gls`` reuses a top-level test as it is. ``dv/gate/lmb_gate.py``
hands the netlist, the cell models and the RAM models of
``rtl/sim_models.f`` to the cocotb runner in place of ``rtl/lmb_top.f``.
``GLS_SIM`` picks the simulator. It is ``icarus`` for ``lmb_top``, because
Verilator needs about 24 GB for even the reduced netlist (see
`Cost of the simulation`_), and ``verilator`` for a unit netlist. Another
test of ``dv/top`` can be picked with ``GLS_MODULE`` and ``GLS_TESTCASE``, for
example ``make gls GLS_MODULE=order GLS_TESTCASE=same_address``. With
``GLS_TOP`` and ``GLS_TESTS`` the same target runs a unit test on a unit
netlist, which is how we brought it up (see `Gate-level results`_).

``short_data`` of the same file is the shorter choice, at 3,923 ns
simulated at the reduced sizes against 7,307 ns for ``random_data`` (``make
gate-rtl``). It brings the block up in the same way, writes each size once
to one of four blocks, reads each size from all four and then sends 24
random requests of both classes to the same blocks, so that the reads return
data that the writes put through the write buffer, the PHY and the DRAM
model. It runs in ``make test`` on the RTL like every other top-level test.
On the netlist ``random_data`` took 36 minutes (see `Gate-level results`_),
within the hour of ``GATE_TIMEOUT``, so it is the test of ``make gls``, and ``short_data`` is the test of ``make
gls-selftest`` (``make gls GLS_TESTCASE=short_data`` runs it alone).

Icarus compiles the simulation once per netlist and form of the cell models
(see `Cell models`_), into a folder under ``build`` named after both paths,
and compiles it again only when the netlist or a model is newer. ``make gls-compile`` runs only that compile,
which needs about three times the memory of the run, so that it can be
started on its own when the machine has the room. ``make gls``, ``make
gate-rtl`` and ``make xcheck`` stop after ``GATE_TIMEOUT`` (3600 s) and are
held to ``GATE_MEMORY_GB`` (12 GB) of address space, and a run that hits
either limit fails with the limit named (``stopped after GATE_TIMEOUT`` or
``out of GATE_MEMORY_GB``). A compile that fails leaves no simulation behind,
so the next run compiles again. ``make xcheck-compile`` is the compile of
``make xcheck`` alone.

``make gls-selftest`` shows that the test can fail on the netlist. It copies
``NETLIST`` into ``build/gate/gls_selftest`` with
``dv/gate/lmb_tie_input.py``, which ties the D pin of the flop of bit 300 of
``rsp_flit_o`` in ``lmb_rdret_packer`` high. That bit lies in word 4 of the
payload of every response flit, which holds read data or a packet head, after
the ECC check and before the link CRC, so only the comparison with the
reference model can find it. The self-test runs
``short_data`` on the copy and passes only when ``make gls`` fails with a
scoreboard error.

``make xcheck-selftest`` shows that the X check can fail. It copies
``NETLIST`` into ``build/gate/selftest`` with ``dv/gate/lmb_drop_reset.py``,
which swaps the reset flop behind ``dram_reset_n_o`` in ``lmb_phyif_init``
(``DFFASRHQNx1``) for the flop without reset (``DFFHQNx1``) on the same
clock, data and output nets, and then runs ``make xcheck`` on the copy. The
self-test passes only when that run fails and its log names
``dram_reset_n_o``. Both self-tests rewrite their copy only when it changes,
so a second run reuses its compiled simulation, and neither is part of
``make ci``.

Reduced netlist
~~~~~~~~~~~~~~~

With the platform's cell models the full netlist fits the machine in
neither simulator, and with the rewritten models it has not been tried (see
`Cost of the simulation`_), so ``make synth-gate`` synthesizes a smaller
``lmb_top`` for the two checks, into ``build/gate_synth``, with two of the
layout defines.

================================ =================================================
Define                           Effect
================================ =================================================
``LMB_LAYOUT_SLOTS=8``           8 write slots, 16 read tags and 8 entries per
                                 queue, instead of 64, 128 and 64
``LMB_LAYOUT_INIT_ENTRIES=8``    eight entries of the initialization table
                                 instead of 32
================================ =================================================

Neither changes a port, a register address or the address map, and the
testbench's initialization table has eight entries, so the top-level
testbench and the reference model run on this build unchanged. The host sees
only fewer requests in flight. The sub-channels and bank groups stay at full
size, because they change the PHY ports and the address map that the
testbench programs. Like a reduced layout, ``make synth-gate`` lints the build
at its sizes before it synthesizes it, and it stops at the Yosys netlist.

On the source copy of 2026-12-22 00:52:45 UTC, ``make synth-gate`` wrote a
netlist of 874,075 standard cells and 56 RAM macros. 46,411 of the cells are
flops with reset and 47,517 flops without. The target took 1,035 s with its
lint, with a peak of 3.85 GB.

``make gate-rtl`` runs the test of ``make gls`` (``GLS_MODULE``,
``GLS_TESTCASE``) on the RTL at the same sizes, so that a failure on the
netlist can be told from a failure of the sizes. Note that at 8 slots a water mark above 8 acts as 8, so the reset marks 8
and 24 both act as 8 and meet. A drain then starts with all 8 slots held,
serves writes for at least 16 memory cycles and ends at 7 slots or fewer, and
the next one starts no sooner than 16 cycles later (Command scheduler, Read
and write mode). Writes also go out whenever no read is ready or a slot
starves.

Cell models
~~~~~~~~~~~

Verilator reads the platform's own Verilog models of the RVT cells,
unchanged, from ``$FLOW_HOME/platforms/asap7/verilog/stdcell``
(``asap7sc7p5t_AO``, ``INVBUF``, ``OA`` and ``SIMPLE_RVT_TT_201020.v`` and
``asap7sc7p5t_SEQ_RVT_TT_220101.v``). The gates are Verilog primitives and
the flops are user-defined primitives (UDPs), all with zero delay. Both
simulators ignore the specify blocks, so these checks are functional and say
nothing about timing. The flow's ``dff.v``, which rewrites three flops for
older Verilator releases, is not needed, because Verilator 5.052 runs the
primitives as they are. The RAM macros are simulated by the models in
``rtl/sim``, as in the RTL tests.

Icarus reads a copy of the same five files that
``dv/gate/lmb_cell_models.py`` writes into ``build/gate_cells``, because it
compiles a netlist in less than half the memory that way (see
`Cost of the simulation`_). The copy differs from the platform's files in
three ways.

- The specify blocks are dropped, with the gates and wires that only form
  the conditions of their paths and timing checks. Icarus skips the specify
  blocks anyway, but it builds those gates, eleven of them in the flop with
  set and reset.
- The delayed copies of the inputs (``delayed_D``, ``delayed_CLK``), which
  only a timing check drives, are replaced by the inputs themselves. Icarus
  joins them in the same way when it skips the timing checks.
- A combinational cell with one output becomes a UDP of the same name and
  pins. Its table is the cell's own gates evaluated on every combination of
  0, 1 and x at the inputs. A z at an input reads as x in a UDP, as it does
  in a gate.

The flops, latches, clock gates, the two tie cells and the two adders with
two outputs stay modules built from the platform's own UDPs. Icarus accepts
named pin connections to a UDP, so the netlist is read as it is, and every
cell instance of it is simulated. A UDP instance has no scope and no nets of
its own, which is where the memory of a module instance goes.

Note that a combinational UDP settles in one evaluation where the cell's
gates took up to three, so within one time step a value can reach a flop
input in fewer steps. This cannot change a capture, because no clock in the
netlists passes through a cell. Every clock pin is wired straight from a
clock port through the hierarchy.

``dv/gate/lmb_cell_check.py`` holds every rewritten cell to the platform's.
One Icarus simulation holds both forms of each of the 202 cells, the
rewritten one under another name, drives their inputs together and compares
their outputs with ``!==`` 1 ns after every change, so an X or Z that differs
is counted. A combinational cell gets every combination of 0, 1, x and z at
its inputs. A sequential cell gets 20,000 random steps, in which each input
is set anew with a chance of 5 in 12, and one setting in five is x or z. The
seed is in ``dv/tests/cases/cell_model_seeds.txt``. ``make gls``, ``make
gls-compile`` and ``make xcheck`` write and compare the models again before
they compile whenever the generator, the checker, the seed or a platform
file has changed, and ``make gate-cells`` does only that. ``make
gate-cells-selftest`` removes one row with an x from the table of
``AO21x1`` and ties off the guard of ``DFFHQNx1`` against a clock that
leaves x, in a copy, and passes only when the comparison finds a difference
in these two cells and in no other. The mark of a passed comparison holds the
checksums of the five files, so a model changed by hand afterwards fails the
next gate-level run, which then writes and compares the models again.
``GATE_CELLS=platform`` makes the three targets compile the platform's files
instead, into simulations of their own.

Note that the runner makes every signal public for cocotb, which for a
netlist makes the generated code nine times larger (95 MB instead of
10.5 MB of C++ for ``lmb_refresh``). ``make gls GLS_SIM=verilator``
therefore turns that off and makes only the ports of the top public, through
a Verilator configuration file that ``lmb_gate.py`` writes into the build
folder.

Reset from X
~~~~~~~~~~~~

In Icarus every net and variable starts at X. The flop primitives of the
cell models have no initial value and the RAM models no initial block, so
every flop and every RAM bit stays X until it is reset or written. The
testbench drives no input for the first 100 ps and counts the unknown bits
on the checked outputs, which must not be zero. It then drives every input
to 0 (``tx_ready_i`` to 1), asserts the three resets and starts the clocks
(link 1739 ps, memory and register 1818 ps). The resets are held for 8
register cycles and released together. After 16 memory cycles, which cover
the reset synchronizers, every checked output is sampled on the falling edge
of its own clock for 256 memory cycles. Halfway through, ``ID`` and
``STATUS`` are read over APB, and each read must complete within 16 cycles
with ``prdata_o`` known. With ``INIT_COUNT`` at its reset value of 0, the
window covers the release of ``dram_reset_n_o``, the mode writes of rank
setup and the first INIT flits of link bring-up.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Output
     - Clock
     - Checked
   * - ``rx_ready_o``, ``tx_valid_o``, ``link_up_o``
     - ``clk_link_i``
     - every cycle
   * - ``tx_flit_o[31:0]`` (kind, sequence, acknowledge, nak, credit class
       and count)
     - ``clk_link_i``
     - while ``tx_valid_o`` is high
   * - ``phy_ca_o``, ``phy_cs_n_o``, ``phy_wr_en_o``, ``phy_rd_en_o``,
       ``dram_reset_n_o``
     - ``clk_mem_i``
     - every cycle
   * - ``phy_wr_mask_o``
     - ``clk_mem_i``
     - beats with ``phy_wr_en_o`` high
   * - ``pready_o``, ``pslverr_o``, ``irq_o``
     - ``pclk_i``
     - every cycle
   * - ``prdata_o``
     - ``pclk_i``
     - the completing cycle of the two reads

The payload and CRC of a flit and ``phy_wr_data_o`` are data, and X there is
allowed until data has been written. Note that X in a gate-level netlist is
pessimistic. A gate whose other inputs would mask an X still passes it on,
so an X found here must be traced back to its flop before it is called a
missing reset.

``make gls`` in Icarus starts from the same X. The testbench drives every
input from the first step, and it reads an output as an integer, which fails
on an unknown bit. The write beats are the one exception. On
``phy_wr_data_o`` and ``phy_wr_mask_o`` it reads only the beats whose
``phy_wr_en_o`` bit is high, and of the data only the unmasked ones, because
the DRAM model stores nothing else, and on the netlist the other beats may
be X. In Verilator, which has no X,
the flops and RAM bits without reset start from random values
(``+verilator+rand+reset+2``), as in the RTL tests.

Cost of the simulation
~~~~~~~~~~~~~~~~~~~~~~

We first measured both simulators by hand on unit netlists from ``make synth SYNTH_TOPS=<unit>`` of sources no newer
than commit 8c71552 (21 December), older than every other figure here, on
the shared machine
(load average about 28 on 8 cores), to predict the whole design. Cells are
the cell instances of each netlist. Both cost about the same per cell at
11,000 and at 87,000 cells. Icarus read the platform's cell models then.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Step
     - ``lmb_refresh``, 11,493 cells
     - ``lmb_cfg``, 87,452 cells
     - Per cell
   * - Icarus compile (``iverilog``), platform's models, peak memory
     - 156 MB, 2.6 s
     - 1.19 GB, 20 s
     - 13.6 KB
   * - Icarus run (``vvp``), peak memory
     -
     - 471 MB
     - 5.4 KB
   * - Icarus run, time per memory cycle (three clocks running)
     -
     - 0.144 s
     - 1.6 us
   * - Verilator, ports public, peak memory and C++ written
     - 310 MB, 10.5 MB
     - 2.4 GB, 38 MB (no cocotb)
     - 27 KB, 0.4 to 0.9 KB
   * - Verilator, every signal public
     - 559 MB, 95 MB
     -
     - 49 KB, 8.3 KB
   * - Verilator run under cocotb, memory cycles a second
     - about 190
     -
     - 0.46 us per cycle

In ``make xcheck`` the reduced netlist of `Reduced netlist`_ (874,075 cells)
came close to these rates with the platform's models. Its compile peaked at
10.6 GB, 12.2 KB per cell, and its run at 3.9 GB, 4.5 KB per cell (see
`Gate-level results`_). At that rate Icarus would need about 19 GB to
compile the 1,562,745 cells of the whole design and 7 GB to run it, more
than the machine can give beside a layout.

Where the compile memory goes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Icarus elaborates every instance of a cell module into a scope of its own,
with a net for every pin and every internal wire, and keeps each of them
twice, once in the elaborated design and once in the copy that it hands to
the code generator. A heap profile (``heaptrack``) of the compile of
``lmb_phyif`` with the models reduced to modules without timing shows
235,000 nets for 38,438 cells, which take 70 MB in the elaborated design and
37 MB more in the copy, and a scope per cell, which takes 51 MB in all, of
357 MB of heap. The gates themselves cost little. With the rewritten models
the heap of the same compile peaks at 169 MB, and the parsed netlist, its
instances, pin expressions and wires, takes about a third of it (52 MB).
Sampled with ``ps``, the
compile of ``lmb_rdret`` with the platform's models held 0.3 GB after
parsing, 1.2 GB after elaboration and 1.7 GB at the end of code generation.

We measured the compile of three unit netlists of the sources before the
read return was split into halves and the ECC counts moved to the event port,
copies of
the results of ``make synth SYNTH_TOPS=<unit>``, with
``make gls-compile NETLIST=<copy> GLS_TOP=<unit>``, once with
``GATE_CELLS=platform`` and once with the rewritten models of `Cell models`_.
The memory is the peak that the target prints. The run row is ``vvp -n``
of the compiled ``sim.vvp`` under ``/usr/bin/time``, which loads the whole
design and ends at time zero. A simple testbench of our own that releases
the resets and runs the clocks for 200 memory cycles peaked within 0.2 % of
it.

.. list-table::
   :header-rows: 1
   :widths: 31 23 23 23

   * - Icarus, platform's models against rewritten models
     - ``lmb_phyif``, 38,438 cells
     - ``lmb_cfg``, 81,715 cells
     - ``lmb_rdret``, 158,372 cells
   * - Compile peak, KB
     - 459,512 against 195,632
     - 1,130,692 against 509,440
     - 1,762,584 against 774,308
   * - Compile peak per cell, KB
     - 12.0 against 5.1 (43 %)
     - 13.8 against 6.2 (45 %)
     - 11.1 against 4.9 (44 %)
   * - ``sim.vvp``, MB
     - 38.0 against 11.9
     - 98.3 against 34.7
     - 147.3 against 46.6
   * - Run peak, KB
     - 166,828 against 58,128
     - 425,288 against 154,212
     - 628,304 against 207,408
   * - Run peak per cell, KB
     - 4.3 against 1.5 (35 %)
     - 5.2 against 1.9 (36 %)
     - 4.0 against 1.3 (33 %)
   * - Compile and load time, s
     - 6.1 and 2.5 against 3.3 and 0.8
     - 14.2 and 6.1 against 9.1 and 2.4
     - 17.3 and 11.4 against 7.2 and 3.4

We measured ``lmb_refresh`` (12,791 cells, all 670 flops ``DFFASRHQNx1``),
on the sources before its last two changes, and ``lmb_wdata`` (36,976 cells,
4,142 of its 4,314 flops ``DFFHQx4``) in the same way.

.. list-table::
   :header-rows: 1
   :widths: 31 34 35

   * - Icarus, platform's models against rewritten models
     - ``lmb_refresh``, 12,791 cells
     - ``lmb_wdata``, 36,976 cells
   * - Compile peak, KB
     - 168,188 against 64,508 (38 %)
     - 424,312 against 201,256 (47 %)
   * - Run peak, KB
     - 60,972 against 21,044 (35 %)
     - 147,096 against 56,724 (39 %)
   * - ``sim.vvp``, MB
     - 12.1 against 3.2
     - 31.8 against 11.1

The compile peak is that of ``iverilog`` itself, which a direct call
confirmed within 0.2 %. The share depends on the flops, because a flop stays
a module, so it now costs several times a combinational cell.
We compiled netlists of 40,000 instances of one cell each, every input on
the output of a random earlier instance, with ``iverilog -g2012`` under
``/usr/bin/time``.

=============== ================ =================
Cell            Platform's model Rewritten model
=============== ================ =================
``INVx1``       6.3 KB           2.7 KB
``AO21x1``      10.0 KB          3.4 KB
``DFFHQx4``     12.5 KB          10.9 KB
``DFFASRHQNx1`` 35.6 KB          17.4 KB
=============== ================ =================

The other forms and options that we tried changed little, each measured
with ``iverilog -g2012`` under ``/usr/bin/time`` on the same unit netlists.

- ``-gno-specify`` gives the same ``sim.vvp`` and the same peak, because
  Icarus 13 skips specify blocks unless ``-gspecify`` is given.
- Models without timing in which every cell stays a module
  (``lmb_cell_models.py --form module``) save 11 % at ``lmb_phyif``, 17 %
  at ``lmb_cfg`` and 4 % at ``lmb_rdret``, most of it in the flop with set
  and reset.
- Only the cell models that the netlist uses (``--netlist``), in either
  form, change the peak by less than 0.1 %.
- ``-gno-io-range-error``, ``-g2009`` and ``-g2005-sv`` change the peak by
  less than 0.1 %. ``-g2005`` does not compile the RAM models, which are
  SystemVerilog.
- The jemalloc allocator (``LD_PRELOAD``) saves 5 % at ``lmb_phyif``, and
  ``make gls`` does not use it.
- A copy of the ``lmb_phyif`` netlist without its attributes (``hdlname``,
  ``src`` and the like, 0.56 MB of text) compiles with the rewritten models
  in 178,224 KB instead of 195,740 KB, 9 % less. The checks read the netlist
  as it is, so this is left for a netlist that would not fit otherwise.

Earlier we had also tried stripping the source attributes of the netlist,
which changes nothing, and flattening the combinational cells into
assignments with Yosys, which saves only 13 % at ``lmb_cfg``, because the
flops keep their own scopes.

Prediction for lmb_top
^^^^^^^^^^^^^^^^^^^^^^

The rewritten models cut the compile peak of the five units to 38 to 47 %
and the run peak to 33 to 39 % of the figures with the platform's models.
The share follows the kind of flop more than their number. ``DFFHQx4``
keeps most of its cost when rewritten, so ``lmb_wdata`` has the highest
share, and ``lmb_refresh``, whose flops all have set and reset, the lowest.
The flops of the reduced netlist are about half of each kind, so we expect
it to fall within the range.

=================================== =============== ==================
Netlist                             Compile peak    Run peak
=================================== =============== ==================
Reduced, 874,075 cells              4.0 to 5.0 GB   1.3 to 1.5 GB
Whole design, 1,562,745 cells       7.2 to 8.9 GB   2.3 to 2.7 GB
=================================== =============== ==================

The figures are the measured peaks of the reduced netlist with the
platform's models (10.6 GB and 3.9 GB) times the shares of the units, and
for the whole design the same scaled by its cells (19.0 GB and 7.0 GB).
Summing the per-cell figures of the table above over the cells of the
reduced netlist (780,147 combinational cells at about 3 KB, 47,517
``DFFHQx4`` and 46,411 ``DFFASRHQNx1``) gives a lower 3.7 GB. The
predicted compile and run of the whole design both fit ``GATE_MEMORY_GB``
(12 GB), and the compile fits the 24 GB machine beside a layout of six
threads (up to 14 GB) if little else runs. The prediction has not been tried
on the netlist of `Whole design`_.

Verilator would need about 43 GB to turn the whole design into C++, and
about 24 GB for the reduced netlist, which is why ``make gls`` runs
``lmb_top`` in Icarus. With the platform's models Icarus under cocotb
advanced 1.9 memory cycles a second in ``random_data`` on the reduced
netlist and 2.5 in ``short_data`` (3.5 and 4.6 ns of simulated time a
second). In the runs of `Gate-level results`_ on the ``lmb_refresh``
netlist, Icarus under cocotb advanced about 270 memory cycles a second with
either form of the cell models and Verilator about 390. In these short unit
tests much of the time goes to cocotb itself.

We found no such saving for Verilator. On the ``lmb_refresh`` netlist it
peaked at 348 MB as the target runs it, 400 MB without inlining
(``-fno-inline``), 560 MB without optimization (``-O0``) and 348 MB with its
two sub-channel blocks verilated on their own (``hier_block``). Its own
statistics show 118 MB once the cell libraries and the netlist are parsed, and
about 19 KB per cell more in the steps that copy each cell instance into the
scopes of the design (inlining, linking and scoping).

The reduced netlist keeps at full size the units that do not scale with its
two defines, which is why it is still 56 % of the whole design. A netlist
that fits Verilator needs one sub-channel or fewer bank groups as well, and
both change what the testbench sees (the PHY ports and the address map that
it programs).

Gate-level results
~~~~~~~~~~~~~~~~~~

Runs of 2026-12-22 on the shared machine, beside layouts of other units. All
of them ran on the reduced netlist of ``lmb_top`` that ``make synth-gate``
wrote from the source copy of 00:52:45 UTC (874,075 cells, see
`Reduced netlist`_), which predates the backlog RAM and RESET_n release of
``lmb_phyif``, the ECC events of ``lmb_rdret`` and ``lmb_cfg`` and the
write-data queue of ``lmb_wdata``, with
``NETLIST=build/gate_synth/results/asap7/lmb_top/base/1_2_yosys.v``
and ``GATE_MEMORY_GB=16``. None was tried at the default of 12 GB. They
compiled the platform's cell models, as ``GATE_CELLS=platform`` does now,
because the rewritten models of `Cell models`_ came later. Times are
wall time and CPU time (user and system) of the whole target, and memory is
the peak resident size of its largest process. Several units changed after
that copy. The beat queue of ``lmb_phyif`` got its backlog RAM and its
initialization sequencer the early release of RESET_n, ``lmb_rdret`` and
``lmb_cfg`` got the new ECC events, and ``lmb_wdata`` got its write-data
queue. The netlist has not been built again since, so
these results are those of the earlier RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make gls-compile``
     - compiles the netlist with the cell and RAM models in 84 s, 89 CPU s,
       with a peak of 10.6 GB (10,635,144 KB).
   * - ``make gls`` (``random_data``, seed 1)
     - passes. Bring-up, then 500 requests and 500 responses checked
       against the reference model, 7,307 ns simulated, the same as on the
       RTL at these sizes. The test took 2,093 s, the target 2,151 s and
       2,144 CPU s with the compiled simulation, with a peak of 3.9 GB
       (3,923,812 KB).
   * - ``make gls GLS_TESTCASE=short_data`` (seed 1)
     - passes. Bring-up, then 44 requests and 44 responses checked against
       the reference model, 3,923 ns simulated, the same as on the RTL at
       these sizes. The test took 859 s, the target 933 s and 931 CPU s,
       with a peak of 3.9 GB (3,922,196 KB).
   * - ``make gls-selftest``
     - passes. On the copy with bit 300 of ``rsp_flit_o`` tied high,
       ``make gls`` fails with 35 scoreboard errors, the first at 2,726 ns
       on a response packet head and the next on read data with bit 4 of
       one byte set (``0x65`` read as ``0x75``). The run took
       892 s, 889 CPU s, with a peak of 3.9 GB. The compile of the copy took
       85 s, 90 CPU s, with a peak of 10.6 GB.
   * - ``make xcheck``
     - passes. 155 of the 167 control output bits that the testbench
       counts are X before reset. The resets are released at 14,744 ps, and
       no checked output is X or Z in the 795 clock cycles checked on the
       three clocks from 16 to 272 memory cycles after the release.
       ``ID`` reads ``4c4d4201`` and ``STATUS`` reads ``00000011``. The
       compile took 81 s with a peak of 10.6 GB (10,635,128 KB), the run
       175 s with a peak of 3.9 GB (3,887,652 KB) for 517 ns simulated.
   * - ``make xcheck-selftest``
     - passes. On the copy without the reset of ``dram_reset_n_o``,
       ``make xcheck`` fails with that output X in the first three memory
       cycles it checks (43,832 to 47,468 ps), and every other checked
       output known. The compile of the copy took 77 s with a peak of
       10.6 GB, the run 176 s with a peak of 3.9 GB.

The testbench loops start a picosecond after time zero, because in Icarus
the clocks of the netlist fall from X at time zero and an output read then,
such as ``rx_ready_o``, is still X. The offset changes no edge that the RTL
tests see. The self-test's failing run
still simulates the whole test, 3,923 ns, because the scoreboard collects
its errors and the test fails at its end.

In the X self-test the X lasts only three samples, until the initialization
sequencer first writes the flop. Note that the check starts 16 memory cycles
after the release, so a flop without reset that its logic loads with known
values before then is not found.

The runs below bring ``make gls`` up on a unit netlist and measure the RTL
at the reduced sizes. The unit netlist is that of ``make synth
SYNTH_TOPS=lmb_refresh`` of the sources before the change of its offer
choice (12,791 cells), and Icarus ran the rewritten cell models unless
``GATE_CELLS=platform`` is given.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Run
     - Netlist
     - Outcome
   * - ``make gls GLS_SIM=icarus GLS_TOP=lmb_refresh NETLIST=<its 1_2_yosys.v>
       GLS_TESTS=dv/unit/refresh GLS_MODULE=refresh GLS_TESTCASE=lazy_1x,policies_1x,no_postpone_no_pullin,traffic_restart,same_bank_2x``
     - ``lmb_refresh``
     - all five pass, 31,059.62 ns simulated, 38 s and 38 CPU s with the
       compile of 1 s, 65 MB peak
   * - The same with ``GATE_CELLS=platform``
     - ``lmb_refresh``
     - all five pass, each test at the same simulated time as with the
       rewritten models, 50 s and 50 CPU s with the compile, 168 MB peak
   * - The same, on a copy of the netlist with the D pin of the flop
       ``traffic_q`` tied high (``dv/gate/lmb_tie_input.py``)
     - ``lmb_refresh`` with one pin changed
     - all five fail (``setup_done not within 300 cycles``), 6 s
   * - The same in Verilator (``GLS_SIM=verilator``, the default for a
       unit)
     - ``lmb_refresh``
     - all five pass, 29,461.60 ns simulated, 79 s and 96 CPU s with the
       build, 379 MB peak
   * - ``make gate-rtl`` (``random_data``, seed 1)
     - none, RTL with ``SLOTS=8``, ``INIT_ENTRIES=8``
     - passes, 500 requests and 500 responses checked against the reference
       model, 7,307 ns simulated in 4.4 s, 199 s with the build, 0.57 GB
       peak
   * - ``make gate-rtl GLS_TESTCASE=short_data`` (seed 1)
     - none, RTL with ``SLOTS=8``, ``INIT_ENTRIES=8``
     - passes, 44 requests, 3,923 ns simulated in 1.4 s
   

Two of the five ``lmb_refresh`` tests simulate longer in Icarus than in
Verilator (``policies_1x`` 8,544 ns against 7,271 ns, ``traffic_restart``
3,541 ns against 3,219 ns) and pass in both. Flops without reset start as X
in one and random in the other, and we have not looked further into the
difference.

``random_data_backpressure`` has not been run by ``make gate-rtl`` since
``a_tag_cand_seen`` of ``lmb_admit`` leaves out scrub reads, which take no
tag. With 16 tags all of them can be busy while responses are held back.

The reduced ``lmb_top`` thus passes the top-level tests ``random_data`` and
``short_data`` with their data checked against the reference model, in Icarus with the platform's cell models and
the RAM models, and it leaves reset from X with every checked control output
known. The full-size netlist has run neither check. With the platform's
cell models Icarus would need about 19 GB to compile it, and with the
rewritten models 7.2 to 8.9 GB are predicted (see `Cost of the
simulation`_). A full-size netlist exists (`Whole design`_), from a source
copy that predates the changes of ``lmb_cfg``, ``lmb_refresh``, ``lmb_sched``
and ``lmb_admit``, and neither check has been run on it. So the release
gate's gate-level test and X check are met at the reduced size only.
