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

Both targets take a copy of ``rtl/``, ``syn/macros_bb.v`` and
``syn/constraints.sdc`` when they start and work on that copy only, so units
that are edited during a run do not change under it. The time of the copy is
written to ``snapshot.txt`` next to it, and every timing report repeats it. The
file lists of ``rtl/`` are rewritten there into plain lists for the flow, one
per top, with the RAM simulation models replaced by the blackboxes.

============ ================================== ======================================
Target       Runs                               Results
============ ================================== ======================================
synth        synthesis and timing of every top  ``build/synth/reports/asap7/<top>/base``
             in ``SYNTH_TOPS`` (default         (``lmb_sta.txt``, ``lmb_sta_paths.txt``,
             ``lmb_top``)                       ``synth_stat.txt``)
pnr          the whole flow to a routed block   ``build/pnr/reports/asap7/<top>/base``
             for ``PNR_TOP`` (default           (``lmb_sta_final.txt`` and the flow's
             ``lmb_refresh``), then timing with own reports)
             extracted parasitics
============ ================================== ======================================

For example, ``make synth SYNTH_TOPS="lmb_refresh lmb_pktdec"`` synthesizes
and times two units one after the other, and ``make pnr`` lays out
``lmb_refresh``. ``FLOW_HOME`` points at the flow scripts
(``/opt/orfs/flow`` by default). The flow runs with two threads
(``NUM_CORES``).

Two runs at the same time must not share a build folder, because each one
replaces the source copy when it starts. Give each its own with ``BUILD``, for
example ``make synth SYNTH_TOPS=lmb_wdata BUILD=$PWD/build/wdata``. The unit
figures below were measured that way, two units at a time.

``make synth`` fails if a top does not synthesize or cannot be timed.
``make pnr`` fails unless every net is routed, the router reports no DRC
violation and no setup or hold slack is negative at either corner.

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
       the area script (see `Whole design`_). The unit figures below were
       measured before this default, flattened and with the speed script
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
     - 40 % and 0.55, a starting point for unit trials

With the default script (no ``-noabc``), ``lmb_pktdec`` took 8 minutes,
``lmb_admit`` 21, and the early ABC pass over ``lmb_wdata`` was stopped after
27 minutes. With ``-noabc`` most units take 5 to 25 minutes, but the final ABC
mapping is still the long step, and for ``lmb_sched`` and ``lmb_timing`` it did
not end within 40 minutes (see `What has not been run`_). The whole design
maps only with hierarchy kept and the area script (see `Whole design`_).

The RAM wrappers in ``rtl/common`` map onto these macros.

======================== ============ ====================================================
Macro                    Ports        Used by
======================== ============ ====================================================
``fakeram7_64x256``      1RW          ``lmb_ram_sp`` in ``lmb_wdata`` and ``lmb_link_tx``
``fakeregfile_64x64``    1R1W         ``lmb_ram_1r1w`` of depth 64
``fakeregfile_128x64``   1R1W         ``lmb_ram_1r1w`` of depth 128
======================== ============ ====================================================

The wrappers of depth 64 and 128 are instantiated in ``lmb_link_rxbuf`` and
``lmb_rdret_reasm``. Note that the platform's Verilog stubs of the register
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

A unit with a single clock calls its port ``clk_i``. The clock on it takes the
name of the top-level clock that drives the unit (``clk_link_i`` for
``lmb_link`` and ``lmb_pktdec``, ``clk_mem_i`` for the others), so reports read
the same at every level.

Each port is constrained against the clock of the logic on its other side. For
the tops with more than one clock (``lmb_top``, ``lmb_cfg``, ``lmb_queues``,
``lmb_rdret``) the constraint file lists the link-side and APB ports by name.
Every other data port belongs to the memory clock, or to the only clock of a
single-clock unit. A port that feeds a synchronizer is thus constrained in the
domain that launches it, and the clock groups leave it untimed.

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

Timing exceptions
-----------------

There is one exception in the constraint file, and one in the timing script.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Exception
     - Reason
   * - ``set_clock_groups -asynchronous`` between ``clk_link_i``,
       ``clk_mem_i`` and ``pclk_i``
     - The three clocks come from unrelated sources. Every crossing goes
       through ``lmb_sync``, ``lmb_cdc_hold`` or ``lmb_async_fifo``, which
       work at any phase. Note that this also leaves the skew between the bits
       of a Gray-coded pointer unconstrained. It is small in a compact layout
       but is not checked.
   * - Recovery and removal checks off in ``syn/sta.tcl`` before layout
     - The reset nets reach every register without buffers until placement,
       so their timing means nothing yet. The final timing after ``make pnr``
       checks them.

There is no false path, multicycle path or case analysis.

Timing before layout
--------------------

``make synth`` times the netlist as it leaves synthesis. There is no wire
load model and no placement, so a net is loaded only by the pins on it, clocks
are ideal and nothing is buffered yet. Two effects follow. Slack on logic
paths is somewhat optimistic, because wires are missing, and a net of high
fanout looks slower than it will be once it is buffered. Hold slack at a port
that feeds a register or a macro pin directly is negative by up to the hold
time of that pin, because the minimum input delay is zero. The flow's hold
repair adds the delay during layout.

Each report lists the cells per block, the worst setup and hold slack per
clock and corner, the 20 worst setup paths at the slow corner, the worst path
ending in each block, the worst path between two registers of each clock, and
the number of failing endpoints per block. ``lmb_sta_paths.txt`` gives every
cell along the worst paths with its arrival time. Cells made by ABC carry
generated names, so a path is read from its start and end registers, which
keep their RTL names (``u_slots.rwait_q[15]`` is a bit of ``rwait_q`` in
``lmb_admit_slots``).

Unit results
------------

Every unit was synthesized and timed on its own with
``make synth SYNTH_TOPS=lmb_<unit>`` on 2026-12-20, two units at a time on a
shared machine. The snapshot column gives the time of the source copy that
each run took (UTC). Cells are standard cells and macros of the synthesized
netlist, flops are its flip-flop cells, and area is the cell area that Yosys
reports (um2, macros included). Slack is in picoseconds. A run that did not
produce a netlist within 40 minutes was stopped.

.. list-table::
   :header-rows: 1
   :widths: 14 10 11 9 8 10 10

   * - Unit
     - Snapshot
     - Cells
     - Flops
     - Macros
     - Area
     - Run time
   * - ``lmb_link``
     - 17:14:23
     - 27,708
     - 4,956
     - 16
     - 10,603
     - 4 min
   * - ``lmb_pktdec``
     - 17:20:22
     - 77,420
     - 7,073
     - 0
     - 9,053
     - 12 min
   * - ``lmb_admit``
     - 19:17:22
     - 84,537
     - 13,477
     - 0
     - 12,246
     - 30 min
   * - ``lmb_queues``
     - 18:14:23
     - not finished
     -
     -
     -
     - over 40 min
   * - ``lmb_sched``
     - 17:34:22
     - not finished
     -
     -
     -
     - over 40 min
   * - ``lmb_timing``
     - 17:46:38
     - not finished
     -
     -
     -
     - over 40 min
   * - ``lmb_refresh``
     - 20:00:03
     - 7,227
     - 582
     - 0
     - 869
     - 2 min
   * - ``lmb_wdata``
     - 17:14:26
     - 47,013
     - 3,938
     - 8
     - 17,778
     - 6 min
   * - ``lmb_rdret``
     - 18:34:10
     - 149,109
     - 20,652
     - 32
     - 27,897
     - 17 min
   * - ``lmb_phyif``
     - 18:54:47
     - 57,799
     - 7,311
     - 0
     - 7,117
     - 8 min
   * - ``lmb_cfg``
     - 19:51:03
     - 63,405
     - 14,098
     - 0
     - 9,927
     - 6 min

.. list-table::
   :header-rows: 1
   :widths: 16 14 12 12 12 12 14

   * - Unit
     - Clock
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Failing endpoints (WC)
   * - ``lmb_link``
     - ``clk_link_i``
     - 498.7
     - 886.8
     - 31.6
     - 1.4
     - 0
   * - ``lmb_pktdec``
     - ``clk_link_i``
     - 404.2
     - 833.3
     - 0.0
     - -1.3
     - 0
   * - ``lmb_admit``
     - ``clk_mem_i``
     - -236.1
     - 407.7
     - 16.5
     - 6.2
     - 380
   * - ``lmb_refresh``
     - ``clk_mem_i``
     - -101.5
     - 336.9
     - -13.1
     - -7.8
     - 20
   * - ``lmb_wdata``
     - ``clk_mem_i``
     - 147.1
     - 455.0
     - 9.3
     - -21.6
     - 0
   * - ``lmb_rdret``
     - ``clk_link_i``
     - -235.8
     - 719.1
     - 38.5
     - 16.4
     - 7
   * -
     - ``clk_mem_i``
     - 668.5
     - 982.8
     - 26.0
     - 13.3
     - 0
   * - ``lmb_phyif``
     - ``clk_mem_i``
     - 670.8
     - 988.2
     - -14.7
     - -8.6
     - 0
   * - ``lmb_cfg``
     - ``clk_link_i``
     - 492.0
     - 877.0
     - 53.3
     - 23.7
     - 0
   * -
     - ``clk_mem_i``
     - 483.4
     - 903.6
     - -0.2
     - -1.3
     - 0
   * -
     - ``pclk_i``
     - 80.3
     - 421.9
     - 39.1
     - 17.5
     - 0

Every negative hold slack in the table is the port case described above, for
example ``phy_rd_data_i`` straight into ``rd_beats_o`` in ``lmb_phyif`` and
``wdat_i`` into the write data pins of the buffer macros in ``lmb_wdata``.

Worst paths
-----------

A path is given from its start point (a port or a register) to its end
register, with the logic between them as it appears in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 14 10 44 32

   * - Unit
     - Slack WC
     - Path
     - Change
   * - ``lmb_admit``
     - -236.1
     - ``cmd_i`` (the commands issued this cycle, arriving at 30 % of the
       period) is decoded into the last RD of each sub-channel, whose tag
       selects a bit of ``pend_match`` (a 128 to 1 mux) to give
       ``last_hit``. The registered population count ``pend_count`` is then
       corrected by ``prev_tag_hit`` and both ``last_hit`` bits in three
       chained 8-bit adds, and the result loads ``rwait_q`` of the new slot
       in ``lmb_admit_slots``. All 380 failing endpoints are bits of
       ``rwait_q``. Between registers the worst is ``prev_slot_q`` into
       ``u_slots.fwd_pend_q`` (309.2).
     - Sum the three small terms first and add them once, or apply
       ``last_hit`` to the new slot as a decrement in the next cycle, so that
       ``cmd_i`` no longer reaches ``rwait_q``.
   * - ``lmb_refresh``
     - -101.5
     - ``stat_i`` (bank open, grant and rank busy from the scheduler) through
       the per-rank offer logic and the choice of rank in
       ``lmb_refresh_sc`` to ``maint_o``, a path from a port to a port. All
       20 failing endpoints are bits of ``maint_o``. Inside ``lmb_top`` the
       same path closes a loop from the scheduler back into its own
       arbitration within one memory cycle.
     - Register ``maint_o``, or ``stat_i`` on entry. An offer waits for its
       grant anyway, so the extra cycle costs no throughput.
   * - ``lmb_rdret``
     - -235.8
     - ``u_packer.rq_head_q`` selects the tag of the head request
       (``rq_q[rq_head_q].tag``), which is both the next ``free_tag_q`` and
       the read address of all 32 reassembly register files. The mux takes
       about 600 ps and the single gate that drives the 32 address pins
       another 1,029 ps, because nothing is buffered before layout. The
       same start reaches the macro address pins with 51.2 ps to spare.
     - Register the tag of the next head one cycle ahead, so that the RAM
       address and ``free_tag_q`` come from a flop.
   * - ``lmb_wdata``
     - 147.1
     - ``fill_i`` to ``wdat_ready_o``, a path from a port to a port through
       the fill bookkeeping. Between registers the worst is 748.6.
     - None needed.
   * - ``lmb_cfg``
     - 80.3
     - The APB read from ``paddr_i`` through the register read mux to
       ``prdata_o``, a path from a port to a port. With 30 % of the period
       on each side it has 40 % of the register clock (727 ps) for the whole
       mux, and wires after layout can take the 80 ps that are left.
     - If layout takes the margin, read the register in the APB setup cycle,
       when ``paddr_i`` is already valid, and drive ``prdata_o`` from a flop
       in the access cycle. Accesses still complete without wait states.
   * - ``lmb_pktdec``
     - 404.2
     - ``link_up_i`` into the write decoder state ``u_wr.state_q``. Between
       registers, ``u_wr.u_align.ring_pos_q`` into the same state (649.4).
     - None needed.
   * - ``lmb_link``
     - 498.7
     - ``mem_ready_i`` through the bring-up state machine and the accept
       decision into the head offsets of the read buffer
       (``u_rx.u_rd_buf.head_offset_q``). Between registers,
       ``u_rx.expected_q`` into the same flops (796.0). In the transmitter,
       ``tx_ready_i`` to ``replay_o`` (586.6).
     - None needed.
   * - ``lmb_phyif``
     - 670.8
     - ``cmd_i`` into the beat timelines ``rd_tl_q`` and ``wr_tl_q`` of
       ``lmb_phyif_beats``. Between registers, ``u_init.state_q`` (1121.1).
     - None needed.

Whole design
------------

``lmb_top`` maps only with hierarchy kept and the flow's ABC area script
(``SYNTH_HIERARCHICAL=1``, ``ABC_AREA=1``, now the defaults of
``syn/config.mk``). Flattened and with the speed script, the final ABC mapping
of the whole design ran for 3 hours and 50 minutes without finishing and was
stopped, after a first attempt of 18 minutes. With the hierarchy kept, ABC maps
each module on its own, and the area script runs one mapping pass where the
speed script runs five rounds of resynthesis, so every module finishes. Note
that the area script does not size for speed, so the slack below is somewhat
pessimistic against a speed mapping.

The run took a copy of ``rtl/`` at 2026-12-20 23:29:54 UTC, with the first
stage of rank maintenance (no same-bank refresh, power-down, ZQ or scrub
walker). Yosys took 75 minutes and peaked at 3.7 GB, and the timing script 12
minutes more, on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 46

   * - Block
     - Cells
     - Failing endpoints (WC)
     - Worst path ending in the block (WC slack, ps)
   * - ``lmb_queues``
     - 440,947
     - 2,076
     - -3077.9, ``u_refresh`` rank state through the maintenance offer and
       the scheduler's pick into ``u_rdq.hit_q``
   * - ``lmb_timing``
     - 251,757
     - 754
     - -516.5, ``limits_q`` into ``ok_o`` of a sub-channel
   * - ``lmb_sched``
     - 188,039
     - 3,653
     - -3128.5, ``u_refresh`` rank state ``state_q`` through ``maint_o``
       and the arbitration into the bank idle counters ``idle_count_q``
   * - ``lmb_rdret``
     - 155,072
     - 235
     - -98.6 on ``clk_link_i``, ``u_reasm.rotate_q`` into ``complete_q``
   * - ``lmb_admit``
     - 93,378
     - 0
     - 178.5
   * - ``lmb_cfg``
     - 85,632
     - 0
     - 577.9 on ``pclk_i``
   * - ``lmb_pktdec``
     - 77,429
     - 0
     - 212.7
   * - ``lmb_phyif``
     - 52,967
     - 0
     - 474.7, from ``u_cfg.u_seq``
   * - ``lmb_wdata``
     - 38,850
     - 0
     - 889.0
   * - ``lmb_link``
     - 31,061
     - 0
     - 658.3
   * - ``lmb_refresh``
     - 3,634
     - 116
     - -2246.8, its own rank state through ``lmb_sched`` and back into
       ``levels_q``
   * - ``lmb_top``
     - 1,419,037
     - 6,834
     -

The cell area is 195,455 um2 with the 56 RAM macros, of which 46,543 um2 are
sequential cells.

=========== ====== ========= ========= ========= =========
Clock       Period Setup WC  Setup BC  Hold WC   Hold BC
=========== ====== ========= ========= ========= =========
clk_link_i  1739   -98.6     852.8     32.7      1.4
clk_mem_i   1818   -3128.5   -572.1    -14.7     -8.6
pclk_i      1818   196.0     467.8     21.7      9.3
=========== ====== ========= ========= ========= =========

The memory clock misses by far more than any unit alone did, because in
``lmb_top`` the maintenance offer of ``lmb_refresh`` and the scheduler's grant
form one combinational loop of a memory cycle through both units: a rank state
register drives ``maint_o``, the scheduler arbitrates it against the traffic
pick and updates its bank counters and the queues' hit state, and its grant
comes back into the refresh unit's levels. Registering the offer in
``lmb_refresh`` cuts the loop, and the scheduler's second stage still needs a
pipeline stage of its own. Inside the units, ``lmb_timing`` misses by 516.5 ps
on the limit compares and ``lmb_rdret`` by 98.6 ps on the reassembly rotate.
The negative hold figures are the port case described above. ``lmb_admit``,
which missed by 236.1 ps on its own, meets timing here, because inside
``lmb_top`` its inputs come straight from registers instead of the 30 % input
delay.

Units after re-timing
---------------------

After the whole-design run above, the scheduler, the timing unit, the read
return path and the write stage were re-timed, and each changed unit was
synthesized alone with the defaults of ``syn/config.mk`` (hierarchy kept, ABC
area script), ``make synth SYNTH_TOPS=<unit>``, on a machine shared with
other builds. The figures are WC setup slack before layout, with the 30 %
port delays of a unit alone.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Before
     - After
     - Worst path after
   * - ``lmb_rdret``
     - -139.6 ps (link clock), 454 failing endpoints, 154,993 cells,
       29,871 um2
     - +384.7 ps (link clock), +449.7 ps (memory clock), 158,658 cells,
       30,195 um2
     - ``rsp_ready_i`` into the read enable of the reassembly RAMs
   * - ``lmb_wdata``
     - +340.5 ps, 40,328 cells, 17,013 um2
     - +57.9 ps, 32,051 cells, 16,233 um2
     - ``cmd_i`` into ``wdat_ready_o``, port to port, because a WR now reads
       the SRAM in its own cycle
   * - ``lmb_timing``
     - no figure: yosys-abc stopped with a segmentation fault while mapping
       the module
     - -442.1 ps, 1,280 failing endpoints, 180,237 cells, 22,011 um2
     - a limit register bit driving the compares of 64 bank trackers through
       one small inverter (about 1,500 ps of the path); the compare and flag
       logic behind it takes about 630 ps
   * - ``lmb_queues``
     - +289.3 ps, 442,184 cells, 51,895 um2
     - not finished
     - before: ``rdq_push_i`` through the bank-table lookup and row compare
       into ``u_rdq.hit_q``
   * - ``lmb_sched``
     - 187,661 cells, 18,451 um2, timing report not finished
     - mapping not finished
     -

The fan-out path of ``lmb_timing`` is one the area script leaves unbuffered,
and a copy of the limit registers per rank would halve it. A whole-design run
of the sources before these changes was started as well, and yosys-abc
stopped with the same segmentation fault in ``lmb_timing`` after 1 hour and
49 minutes, and a run of the re-timed sources had not finished when they
landed, so the whole-design figures above are still those of the first stage
of rank maintenance.

Area
----

Two units are far larger than the rest, and both were measured before
technology mapping as well, with Yosys ``synth -flatten -noabc`` on the same
source copy followed by ``stat``. These generic cells are what the final ABC
mapping of the flow receives.

.. list-table::
   :header-rows: 1
   :widths: 28 14 14 44

   * - Unit and source copy
     - Generic cells
     - Flops
     - Notes
   * - ``lmb_timing``, 17:46:38
     - 242,664
     - 10,348
     - 89,546 AND, 54,790 OR, 42,364 XOR and 39,572 MUX. Most of it is the
       magnitude compares of the elapsed counters in the 128 bank trackers
       (two sub-channels, two ranks, 32 banks), each checked for both issue
       slots.
   * - ``lmb_queues``, 18:14:23
     - 416,043
     - 54,208
     - The age and same-bank matrices hold 32,768 of the flops (a full
       64 x 64 matrix of each kind in each of the four queues).
   * - ``lmb_queues``, 18:54:48
     - 332,871
     - 37,568
     - The matrices store only the pairs above the diagonal, 16,128 flops,
       and the full matrices are rebuilt from them with wires.

The mapping of neither unit finished within 40 minutes, so there is no cell
area for them yet. For scale, ``lmb_rdret`` maps to 27,897 um2 with its 32
register files and ``lmb_wdata`` to 17,778 um2 with its eight RAM macros.

Layout trial
------------

``make pnr PNR_TOP=lmb_refresh`` was run on a copy of ``rtl/`` taken at
2026-12-20 13:27:32 UTC, before the register clock and the refresh unit
changed. The block has no macro. The run took 24 minutes and finished clean.

================================== ==============================
Result                             Value
================================== ==============================
Cells after synthesis              2,029
Standard cells after layout        2,539
Die area                           830 um2, 45 % utilization
Unrouted nets                      0
Router DRC violations              0 (524 after the first pass)
Setup slack, WC / BC               458.3 ps / 879.4 ps
Hold slack, WC / BC                21.9 ps / 4.0 ps
================================== ==============================

These figures come from ``syn/sta.tcl`` on the final database, with
propagated clocks, parasitics extracted by OpenRCX and recovery and removal
checks on. The worst setup path runs from ``traffic_en_i`` into ``req_q``.
The hold margin at BC is small (4.0 ps), so hold will need watching on the
larger units.

What has not been run
---------------------

- A mapped netlist of ``lmb_timing``, ``lmb_queues`` and ``lmb_sched`` on
  their own. Their final ABC mapping ran past 40 minutes with the flattened
  speed script and was stopped. Their figures come from the whole-design run
  above.
- Synthesis of the second stage of rank maintenance and of the scrub walker.
- A second run of the units whose sources changed after their run in the
  table, which are ``lmb_wdata`` and ``lmb_rdret``.
- Layout of any unit with macros, and of any unit above 2,100 cells. At about
  30,000 cells an hour and 18 GB for 60,000 cells, the larger units need a
  quiet machine, and ``lmb_pktdec`` and ``lmb_admit`` will need
  ``CORE_UTILIZATION`` and ``PLACE_DENSITY`` set for them.
- The fast-corner hold check after layout, which is where the port hold
  figures above are settled.
- The gate-level checks that sign-off also asks for (a top-level test on the
  synthesized netlist and reset from X in Icarus).

OpenSTA warns (``STA-1111``) that a few XOR and XNOR arcs of the FF libraries
have no match in the SS libraries, which come from an older release of the
cell library. We have not checked how the fast corner times those arcs.

Gate-level checks
-----------------

Two checks run on the netlist of ``lmb_top`` that ``make synth`` writes
(``1_2_yosys.v`` under ``build/synth/results/asap7/lmb_top/base``). Neither is
part of ``make ci``, and like ``make synth`` they are started by hand. When
the netlist is missing, both targets call ``make synth`` first, which takes
over an hour for the whole design. ``NETLIST`` points them at another
netlist, for example one from another build folder.

========== ========== ============================================== ===========================
Target     Simulator  Runs                                           Passes when
========== ========== ============================================== ===========================
``gls``    Verilator  ``random_data`` of ``dv/top/test_data.py``     the cocotb test passes
                      with the first seed of ``seeds.txt`` (1):
                      bring-up, then 500 random reads and writes
                      of 32 to 256 bytes, each response checked
                      against the reference model
``xcheck`` Icarus     ``dv/gate/tb_xcheck.sv``: reset from X, then   no checked output is X or
                      256 memory cycles with two register reads      Z, and one at least was X
                                                                     before reset
========== ========== ============================================== ===========================

``make gls`` reuses the top-level test as it is. ``dv/gate/lmb_gate.py``
hands the netlist, the cell models and ``rtl/sim_models.f`` to the same
runner that the RTL tests use, in place of ``rtl/lmb_top.f``. Another test of
``dv/top`` can be picked with ``GLS_MODULE`` and ``GLS_TESTCASE``, for example
``make gls GLS_MODULE=order GLS_TESTCASE=same_address``. With ``GLS_TOP`` and
``GLS_TESTS`` the same target runs a unit test on a unit netlist, which is how
we brought it up (see `Gate-level results`_). Both targets stop
after ``GATE_TIMEOUT`` (3600 s) and are held to ``GATE_MEMORY_GB`` (12 GB)
of address space, and a run that hits either limit fails.

Cell models
~~~~~~~~~~~

Both simulators read the platform's own Verilog models of the RVT cells,
unchanged, from ``$FLOW_HOME/platforms/asap7/verilog/stdcell``
(``asap7sc7p5t_AO``, ``INVBUF``, ``OA`` and ``SIMPLE_RVT_TT_201020.v`` and
``asap7sc7p5t_SEQ_RVT_TT_220101.v``). The gates are Verilog primitives and
the flops are user-defined primitives, all with zero delay. Both simulators
ignore the specify blocks, so these checks are functional and say nothing
about timing. The flow's ``dff.v``, which rewrites three flops for older
Verilator releases, is not needed, because Verilator 5.052 runs the
primitives as they are. The RAM macros are simulated by the models in
``rtl/sim``, as in the RTL tests.

Note that the runner makes every signal public for cocotb, which for a
netlist makes the generated code nine times larger (95 MB instead of
10.5 MB of C++ for ``lmb_refresh``). ``make gls`` therefore turns that off and
makes only the ports of the top public, through a Verilator configuration
file that ``lmb_gate.py`` writes into the build folder.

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

Verilator has no X. In ``make gls`` the flops and RAM bits without reset
start from random values (``+verilator+rand+reset+2``), as in the RTL tests.

Cost of the simulation
~~~~~~~~~~~~~~~~~~~~~~

We measured both simulators by hand on unit netlists from
``make synth SYNTH_TOPS=<unit>`` of the same sources, on the shared machine
(load average about 28 on 8 cores), to predict the whole design. Cells are
the cell instances of each netlist. Both cost about the same per cell at
11,000 and at 87,000 cells.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Step
     - ``lmb_refresh``, 11,493 cells
     - ``lmb_cfg``, 87,452 cells
     - Per cell
   * - Icarus compile (``iverilog``), peak memory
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

The last whole-design run had 1,419,037 cells. At these rates Icarus would
need about 19 GB to compile it and 7.7 GB to run it, at about 2.3 s per
memory cycle, so the X check would run in about 15 minutes once compiled.
Verilator would need about 38 GB to turn it into C++, and then 0.6 to 1.3 GB
of C++ to compile. Neither fits in 12 GB, and Verilator does not fit in the
24 GB of the machine. Even if it did, the cocotb run of ``lmb_refresh``
advanced about 190 memory cycles a second, so at 123 times the cells a
microsecond of ``random_data`` would take about 6 minutes.

We tried two ways to make Icarus smaller. Stripping the source attributes of
the netlist changes nothing. Flattening the combinational cells into
assignments with Yosys saves only 13 % at ``lmb_cfg``, because the flops
keep their own scopes, so the checks keep the cell models as they are.

Gate-level results
~~~~~~~~~~~~~~~~~~

Runs of 2026-12-21 on the shared machine. The unit netlist is that of
``make synth SYNTH_TOPS=lmb_refresh`` of the same sources.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Run
     - Netlist
     - Outcome
   * - ``make gls GLS_TOP=lmb_refresh NETLIST=<its 1_2_yosys.v>
       GLS_TESTS=dv/unit/refresh GLS_MODULE=refresh GLS_TESTCASE=lazy_1x,policies_1x,no_postpone_no_pullin,traffic_restart,same_bank_2x``
     - ``lmb_refresh``, 11,493 cells
     - all five pass, 29.5 us simulated in 85 s (about 190 memory cycles
       a second), 196 s with the build, 379 MB peak
   * - The same, on a copy of the netlist with the D pin of the flop
       ``traffic_q`` tied high
     - ``lmb_refresh`` with one pin changed
     - all five fail (``setup_done not within 300 cycles``), 38 s

Neither target has run on a netlist of ``lmb_top``. The whole-design
synthesis of these sources was still in its ABC mapping when the runs above
were made, and at the rates of `Cost of the simulation`_ neither simulator
fits the whole design in 12 GB. So ``make xcheck`` has not yet reset any
netlist of ``lmb_top`` from X, and the release gate's two gate-level checks
are not met.
