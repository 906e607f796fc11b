# Lucena-MBC

Lucena-MBC is a message-interface DDR5 memory buffer controller in
SystemVerilog. A host sends packets of read and write requests over a 512-bit
flit link at 575 MHz. The block decodes them, maps each request onto one of two
40-bit DDR5 sub-channels with two ranks each (DDR5-4400 at a 1:4 ratio, 550
MHz), schedules DDR5 commands, and returns read data, write completions and
error responses in packets. It holds 128 reads and 64 writes in flight and
serves requests of 32 to 256 bytes.

```
 rx flits -> lmb_link -> lmb_pktdec -> [crossings] -> lmb_admit -> lmb_queues -> lmb_sched -> lmb_phyif -> DDR5 PHY
                ^                       (lmb_queues)      |             |        lmb_timing        |
                |                                         v             v        lmb_refresh       v
 tx flits <- lmb_link <- packer <- reassembly <- [crossing] <- read capture <- lmb_wdata <------ read beats
                        (lmb_rdret, link side)        (lmb_rdret, memory side)
                         lmb_cfg: APB registers, shadow and committed settings, error logs, interrupt
```

## Features

- Flit link with CRC-32 per flit, 8-bit sequence numbers, cumulative
  acknowledge and nak, a 64-flit replay buffer with a replay timer, per-class
  credits, duplicate suppression, fill words for partly filled flits, and a
  bring-up handshake (INIT and INIT_ACK with an epoch bit).
- Packet decoding: header checks, four read messages per link cycle, serial
  write decode with the length checked before any request leaves, 8-bit and
  16-bit address deltas, and per-request or per-packet error responses.
- Admission with a request-ID check over all 1,024 IDs, a programmable
  address map, capacity and retired-rank checks, 128 read tags, 64 shared
  write slots, and same-block hazards (forwarding from the write buffer,
  merges into the open newest slot, slot chains, urgent slots). The read-wait
  count of a new slot is a balanced adder tree over registered state.
- Per sub-channel read and write queues with per-bank selection (one triangle
  of each age and same-bank matrix is stored), a two-stage FR-FCFS scheduler
  (timeout, QoS class, row hit, age) pipelined as mode, candidate, pick and
  issue stages (the read or write mode registered a cycle ahead in a copy per
  entry, the pick made on timing permissions formed a cycle further ahead
  and checked against the spacing the commands before it leave, the issue
  stage checked exactly against the timing permissions), the bursts of one
  request chained in the issue stage at the DRAM's column spacing, write
  drain between water marks (marks above the slot count act as the slot
  count, and a drain and the gap after it last at least 16 memory cycles), a
  newly opened row kept for a waiting row hit until a column command has used
  it, closed, open and idle-timeout page policies, two command slots per
  memory cycle, and decisions reported to the queues from the command
  register.
- Timing set A and B registers with every constraint of the interface
  specification tracked per bank, bank group, rank and sub-channel, and column
  spacings below 8 tCK applied as 8. Each limit is compared a cycle ahead into
  a registered flag, so a permission is an AND of flags, and a second set of
  flags a cycle further ahead gives the scheduler's pick stage the
  permissions of the cycle its pick will issue in. Every rank and bank group
  keeps its own copy of the bank limits next to its four banks.
- Rank maintenance in lmb_refresh, offered to the scheduler's free command
  slot from registered offers and granted once the scheduler's registered
  yield keeps requests off the rank: all-bank refresh with postponement and pull-in
  at 1x and 2x rates, same-bank refresh in 2x mode (PREsb and REFsb per bank
  index, indexes served in turn, only the index being refreshed held), the
  two ranks of a sub-channel staggered by half an interval, the refresh mode
  written to MR4 after the initialization table and on a rate commit,
  power-down and self-refresh on idle with their own idle times (no PDE while
  data of the rank is still on the bus), periodic ZQ calibration per rank
  (a due ZQCal Start goes ahead of a refresh that has room), retirement (drain, PREab, SRE,
  and a rank asleep when it is retired wakes to serve the requests admitted
  before) and return to service (SRX, T_XS, exit refresh). After SRX the 2x
  refresh counts are paired before the mode write that leaves 2x mode. An
  awake rank leaving 2x mode pays its debt once, then pairs its 2x counts and
  carries a debt owed at its mode write into 1x mode.
- Write buffer of 64 x 256 bytes in SRAM, SEC-DED on every 40-bit beat, WR
  data on a fixed-latency path (3 and 4 memory cycles after the WR, against a
  deadline of 5), correction of single-bit and flagging of double-bit errors
  with poisoned responses, and several responses packed per return packet.
- Patrol scrub: a walker over every block of every rank in service, paced
  by `SCRUB_RATE` from one scrub RD to the next (admission takes the next
  address early and the scheduler holds its RD at pick and at issue until the
  pace of that cycle allows it),
  skipping retired and sleeping ranks and
  blocks with a write slot. A burst with corrected beats and no uncorrectable
  one is written back through a 64-byte scrub buffer in the write buffer,
  unless a host write to the block was admitted first. An uncorrectable burst
  is never written back, and is counted, logged and raises `SCRUB_UE`. Scrub
  counters and log are separate from those of host reads.
- PHY interface with CA encoding, write data at CWL, read enables at CL and a
  register-loaded initialization table.
- APB registers with shadow and committed copies, error counters and logs,
  interrupts, and a live reconfiguration sequencer: a commit names its groups
  and sub-channels, groups are applied in a fixed order, a timing-set swap
  enforces the larger of the old and new limits for a window as long as the
  largest constraint, retirement and return to service complete when the
  rank has changed state, and the committed copy is applied again after every
  datapath reset, however closely two resets follow each other (the memory
  domain asks for it with a numbered request and loads only the image that
  answers its latest one). A commit's answer is kept in the memory domain and sent
  again after a register reset, and the register side takes only the first
  answer after a commit or a register reset. A refresh-rate or retirement
  step that waits longer than `COMMIT_WAIT` memory cycles on the ranks (65,536
  after reset) ends the commit with `COMMIT_RESULT` 3 and
  `INT_STATUS.COMMIT_TIMEOUT`. A request to a rank that is being retired or
  returned to service gets an error response or is served, in class order, as
  the interface specification states.

What is not built yet is in the known-issues list below.

## Results

Each figure is a measurement of the make target named beside it, against
its target. The tests print each figure as a `FIGURE` line
and assert its target, and `make figures` collects the lines of the last
`make test` into `build/figures.txt`. The figures of `make test` and `make
ci` below are those of the `.ci/run` of commit e6cc15c that started on 23
December 2026 at 23:41 UTC, on a clean clone with an empty HOME, which passed
every check (see CI time). The whole-design figures are those of `make synth`
on the copy named in the row.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Unloaded read latency, link cycles, DRAM time and held time excluded, worst of 12 trials per size | 32 bytes 40.1, 64 bytes 40.1, 128 bytes 40.0, 256 bytes 39.7 (two trials met a refresh and were judged with the held time excluded) | at most 48 | `make test`, `dv/top/test_perf.py` latency |
| Random 64-byte reads, data-bus occupancy, lower of the two sub-channels | 85.0% (sub-channel 0: 86.2%) | at least 70% | `make test`, `dv/top/test_perf.py` bandwidth_read |
| Random 2:1 read/write mix, data-bus occupancy, lower of the two sub-channels | 78.0% (sub-channel 0: 84.4%) | at least 60% | `make test`, `dv/top/test_perf.py` bandwidth_mix |
| Downstream link bytes per read, packets of eight reads in 64 KB | 8.000 | at most 8 | `make test`, `dv/top/test_perf.py` link_overhead |
| Upstream link occupancy at the random-read figure | 100.0% (73.3% in the mix run) | none | `make test`, `dv/top/test_perf.py` bandwidth_read |
| 256-byte reads to one bank, data-bus occupancy | 57.1% (bursts of a request 12 tCK apart, requests 20 tCK apart, where the DRAM allows 66.7%) | none (the test's floor of 63.3% is missed and listed) | `make test`, `dv/top/test_perf.py` single_bank_stream |
| Random 64-byte reads with the PHY read delay at the bound of the PHY ports (114 memory cycles at CL 36), data-bus occupancy, lower sub-channel | 53.1% (sub-channel 1: 56.1%) | none | `make test`, `dv/top/test_phy_delay.py` longest_delay_read_bandwidth |
| Timing-set commit under full random-read load, memory cycles (upper bound of the specification's count) | 218 (window 182) | within 1,000 | `make test`, `dv/top/test_reconfig.py` commit_latency |
| RTL line and branch coverage, whole suite of CI | 99.2% of lines and 99.5% of branches. Every unit is at 93.4% of lines and 96.6% of branches or more, and every cover point of the test plan and every RTL cover property is hit (`c_drain_meets` of `lmb_sched_cand` 1,261 times) | at least 90% | `make ci` (`make test`, then `make coverage`, Coverage) |
| Whole design at the slow corner before layout, worst setup slack, ps (source copy of 2026-12-23 08:38:52 UTC, commit 5362aba, RTL of this version except lmb_refresh and lmb_timing, see Known issues) | memory clock +98.3 (worst path inside lmb_admit), link clock +305.3, register clock +222.1. No endpoint fails, hold is positive at both corners (smallest +3.1 at BC), and the netlist has 1,641,168 cells. Every crossing path meets its bound (smallest slack +576.5, memory to link clock, 0 of 9,202 endpoints failing) | 0 or more | `make synth` (Physical design, Whole design) |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, shared packages in `rtl/pkg`, wrappers in `rtl/common`, RAM simulation models in `rtl/sim`. `rtl/lmb_top.f` is the shipped file list and `rtl/<unit>.f` are the unit lists |
| `dv/` | cocotb testbenches: `dv/unit/<unit>` unit tests, `dv/top` top-level tests, `dv/env` host, SerDes, DDR5 device and APB models, `dv/model` the reference model, `dv/mutants` the planted-fault table, `dv/tests/cases` seeds, `dv/common` runner, bounds and DDR5 checker, `dv/coverage` coverage tools, `dv/gate` gate-level testbench and cell models |
| `doc/` | Specification (`interface.rst`, `registers.rst`), architecture, unit documents, test plan, design review, formal, physical design, flow |
| `model/` | Murphi models of the link protocol and the admission pipeline |
| `formal/` | SymbiYosys harnesses of the link transmitter (replay buffer, payload, header and CRC fields of sent flits), the commit boundary and the held-data crossing |
| `syn/` | Elaboration script, macro blackboxes, flow configuration, constraints and timing scripts (`sta.tcl`, `port_clock.tcl`, `hold_slack.tcl`) |
| `sw/lmb_regs.h` | Register header for software |
| `scripts/` | Planted-fault tool, figure collector, coverage report, simulated-time table, layout table, the hold-drift comparison and the equivalence proof of the read return halves |

## Running

The test command is `make ci`. It runs `make test` (unit and top-level cocotb
tests on Verilator, on models built with line and branch coverage) and, beside
it, `make lint` (Verilator `-Wall` and slang on every shipped file list), `make
elab` (Yosys with `read_slang`: no latch, loop, undriven or multiply driven
net), `make formal` (the SymbiYosys proofs of the link transmitter, the commit
boundary and the held-data crossing) and `make mutants-ci` (all 30 planted faults, each against its named
test or eqy proof, checked against the outcome the table records), then `make
figures` and `make coverage` (the coverage of those same runs against 90% per
unit, the test plan's cover points and the exclusions), and fails if any of
them fails. `.ci/run` installs the apt packages it uses (ccache among them) and
the pinned Python packages of `dv/requirements.txt` (cocotb 2.1,
cocotbext-apb) and calls it. Verilator 5, Yosys with `read_slang`, slang,
SymbiYosys with Yices and Bitwuzla, eqy and Verible are expected on the machine,
and `.ci/run` fails if one of the tools of `make formal` or `make mutants-ci`
is missing.

CI runs every test case with at least one fixed seed, except those of
`test_reduced_marks`, whose reduced lmb_top model is a second build of several
hundred CPU seconds. `make regress` runs the whole set, which adds that file, seeds 7 to 12 of every `test_mend_refresh` case, seeds 203, 205, 207, 208, 209 and 211 of `test_stress`,
seeds 105, 107 to 112 and 114 to 116 of `ecc_random_host` and seeds 102,
105, 107 to 112 and 114 to 116 of `ecc_random_scrub` and seeds 38 and 39 of
every `test_ecc_count_resets` case (`dv/conftest.py`, `CI_SEEDS`), and seeds
2 and 3 of
every `test_phy_delay` and `test_latency_range` case, which `regress_cases` of `dv/top/lmb_top_common.py`
marks from `dv/tests/cases/seeds.txt`.

Every testbench model is built once per top level and parameter set, and all
top-level tests share one lmb_top model. The models are built with only the
ports of their top module public (and the few internal signals a testbench
reads, listed in `dv/common/lmb_runner.py`), at `-O2` with Verilator's
functions split at 2,000 statements, through ccache with its cache in
`build/ccache`, which a clean clone starts empty. `make test` prints the CPU
seconds of its model builds and of its test runs, each outcome file in
`build/logs/results` holds a test's wall and CPU seconds, and `make ci` prints
the wall and CPU seconds of every check and of the whole run.

Every cocotb test is held to a bound in simulated time, a unit test to the
row of its module in `dv/common/lmb_budget.py` and a top-level test to twice
its measured time in `dv/common/lmb_sim_times.py`. Each simulation is also held
to a CPU bound taken from the run-time table `dv/common/lmb_run_times.py`, far
above what the test needs. A test stopped at either bound fails, even where
it is an expected failure, with a message that names the bound (Build and check flow,
Bounds of a test).

Everything a run writes goes under its build folder, `build/` unless `BUILD`
names another (`make test BUILD=../build_a`), so two runs with different
folders in one tree share no file. `make test`, `make regress`, `make
figures`, `make coverage`, `make ci` and `make clean` hold a lock in that
folder, and a second run on the same folder fails at once. A planted-fault run
holds a lock of its own there (Build and check flow, Build folder).

### CI time

The `.ci/run` of commit e6cc15c started on 23 December 2026 at 23:41 UTC on a
clean clone with an empty HOME and passed every check in 20 minutes, on eight
cores with no layout beside it. The times are those that `make ci` printed.
After that commit only documents changed.

| Part | Wall s | CPU s |
|---|---|---|
| `make ci` in all | 1,171 | 8,563 |
| `make test` (584 passed, 8 expected failures) | 1,166 | 6,291 |
| `make test`: model builds | 530 | 2,074 |
| `make test`: test runs | | 4,164 |
| `make mutants-ci`, beside the tests (24 killed, 5 proved equivalent, M009 survived as waived) | 1,116 | 1,688 |
| `make formal`, beside | 333 | 340 |
| `make elab`, beside | 275 | 143 |
| `make lint`, beside | 199 | 95 |

The expected failures are `single_bank_stream` and the six CI seeds of `test_mend_refresh` steady_2x_full_load and seed 3 of its leave_2x_same_bank_no_postpone (see Known issues). An earlier
version (0a0b33d, 21 December), with 5,316 CPU s in `make ci`, took 2,667 s
when held to two cores with `taskset -c 0,1`. This version has not been run on
two cores. At 8,563 CPU s, two cores would need about 4,300 s of it, below the
7,000 s that CI has there, if the CPU time of a run alone is no higher.

Every model is built with only its ports public, because with every signal
public and writable Verilator evaluates all logic that reads such a signal on
every call of the model (its input-combinational region), which is once per
clock edge and per write from Python. The models stay at `-O2`, because at
`-O1` the lmb_top model built faster but a top-level test ran longer, so the
run as a whole took more CPU time.

Outside CI, `make model` runs the Murphi models with rumur, `make
model-selftest` the planted faults of the link model, `make synth`
synthesis and static timing with the OpenROAD flow scripts on ASAP7, `make
pnr` the layout of every unit or part in `PNR_TOPS` one after the other (the
larger units at the reduced sizes of the physical design document, two of them in parts),
`make pnr-table` the table of layout results in the physical design document, `make gls`
a top-level test on the synthesized netlist in Icarus and `make xcheck` a
reset of the netlist from X in Icarus. `make synth-gate` builds the reduced `lmb_top` netlist that these
two can run on. `make gls-selftest` checks that `make gls` fails on a copy of
the netlist with one response data bit tied, and `make xcheck-selftest` that
`make xcheck` fails on a copy with one reset removed (Physical design,
Gate-level checks).

## Known issues

Each line is a test that fails, a target that is missed, a feature not yet
built or a weakness that was found, with its reason.

| Item | Reason |
|---|---|
| Whole design timed before layout only | `make synth` of the source copy of 2026-12-23 08:38:52 UTC (commit 5362aba, RTL of this version except lmb_refresh and lmb_timing, whose handling of refresh-mode changes came after it, and the wiring between them in lmb_top; the layouts of both of this version are clean; hierarchy kept, area script, timed after the flow's electrical repair) meets all three clocks at the slow corner with +98.3 ps on the memory clock, the smallest margin, on a path inside lmb_admit, and every crossing path within its bound (Physical design, Whole design). The netlist is not sized for speed, wires are estimated from wire-load models, and no layout of the whole design exists, so the margin after placement and routing is not known. |
| Whole design maps only with the ABC area script | With the speed script and a flattened design the final mapping of the whole design did not finish, so `syn/config.mk` keeps the hierarchy and uses the area script. The slack figures are thus of a netlist not sized for speed. |
| Area | The whole design is 1,641,168 cells in `make synth` of the copy of 2026-12-23 08:38:52 UTC (lmb_sched 396,242, lmb_queues 394,046, lmb_timing 318,450, lmb_rdret 155,703). lmb_sched grew by 78,870 cells with its mends (kept rows and water-mark rules) against the copy of 2026-12-23 02:36:28 UTC; the growth was not broken down further. Past 40,000 cells, layout runs at reduced sizes, and `lmb_pktdec` and `lmb_rdret` in parts (Physical design, Layout). |
| Maintenance commands wait for the yield | The offers of lmb_refresh are registered, and the scheduler grants an offer only once the yield it registered from the previous cycle's offer keeps requests off the rank. A refresh, precharge, mode write, ZQ command, PDE or SRE whose offer is shown when its command becomes permitted is therefore on `cmd_o` one memory cycle after the first cycle in which the DDR5 timing allows it, or two when its rank has a command on `cmd_o` in that cycle, that is two or three cycles after `timing_ok_i` first permits it. PDX and SRX need no yield and issue in the first allowed cycle. `dv/unit/sched/test_maint_delay.py` (`make test` of the `.ci/run` of commit 730cb82, where both nodes print the same figures) measured this against the DDR5 checker of `dv/common` under host traffic with power-down, ZQ calibration, retirements and a refresh-mode change. Of 461 commands whose offer was shown from the cycle it was made, 417 took one cycle, 29 PREsb and REFsb took two behind a command to another bank index of their rank, and the 15 PDX and SRX none (Command scheduler, Results). |
| A maintenance offer can be passed over by the other rank's | Each sub-channel shows one offer, and the offer shown keeps its place until it is withdrawn or only the other rank's command is permitted. An offer whose command becomes permitted while the other rank's offer holds the place waits for that offer's grant, and gets its place at most three memory cycles later, so it issues up to three cycles later than the bound above (Command scheduler, Maintenance commands). In `test_maint_delay` (`make test` of commit 730cb82) six of 645 maintenance commands were passed over so, and got their place one or two cycles later. `test_maint_delay[all]` checks the place and the delay of every offer, including those that wait unseen behind the other rank's, which it reads inside `lmb_refresh_sc`. The bound holds while the waiting command stays permitted. An offer whose permission lapses before its grant can lose its place again to a permitted offer of the other rank and wait once more, and no test has reached that case. From the RTL, a rank held for its sequence gets no command that could take a permission back, so such a lapse needs a timing commit that lengthens a limit or, under same-bank refresh, a command to another bank index of the rank that was decided before the yield. Once the permission is back, the offer again waits for at most one grant of the other rank, so no rank starves, but the total wait is neither bounded in the scheduler document nor tested. |
| Separate requests to one bank 20 tCK apart | The bursts of one request issue at the slot-rounded T_CCD_L (12 tCK for reads, T_CCD_L_WR of 44 tCK for writes at the reset timing), but two requests to one bank are 20 tCK apart, because stage one of the queues names the next winner of a bank only after the previous entry has been removed. `test_perf` single_bank_stream measures 256-byte reads to one bank against the 66.7% of the data bus that the DRAM allows and fails its floor of 95% of that limit, scaled down by the time a refresh held the rank (`STREAM_TOLERANCE` in `dv/top/test_perf.py`, figure `single_bank_read_stream`). It stays in the suite as an expected failure. The default address map spreads consecutive blocks over sub-channels, ranks and banks, so the random and sequential figures are not affected. |
| Look-ahead permissions pause after a bound change | In the cycle after any change of the timing bounds or the refresh mode (a swap window opening or closing, a power or refresh-rate commit), `ok_ahead_o` of lmb_timing permits nothing, so the scheduler's pick stage loses one cycle of picks at each such change. The issue stage still checks `ok_o`, so no limit is broken. The assertion that the next `ok_o` permits nothing that `ok_ahead_o` refused is checked per rank and skips a rank that had a command. The finer rule per command is checked only by the timing unit's testbench. |
| A rank held to T_RFC1 after leaving 2x mode | Each rank's `T_RFC` bound follows the mode it is set to, not the mode of its last REFab, so after the MRW that leaves 2x mode the rank's next command waits `T_RFC1` from its last REFab of 2x mode. With the reset timing set that is 263 tCK longer than DDR5 needs (`T_MRD` after the MRW), once per rank and change, and a rank woken from self-refresh after a change out of 2x mode waits it before its exit REFab. |
| A T_MRD below 15 tCK leaves two cycles on the old mode | A rank's new mode reaches the timing permissions for commands from the fourth memory cycle after its MRW. A `T_MRD` of 15 tCK or more keeps the rank idle until then, and DDR5 requires at least 16, but the register takes any value, and with a shorter one a command in the two cycles before is still timed by the old mode, a REFsb to a rank just set to 1x mode included, which only the maintenance sequencer keeps off the bus. |
| 2x mode under full load at a 2x interval near T_RFC2 serves nothing | A rank kept busy at its refresh limit gets one REFab per interval, each after its banks are closed, and serves only between the end of one REFab and the next due point. With `REF_TREFI` 1,000 in 2x mode (a 500 tCK interval against 356 tCK of `T_RFC2`) that gap is shorter than an ACT, `T_RCD` and a column command, so under the full load of `test_mend_refresh` steady_2x_full_load (100 requests outstanding on all four ranks) no RD or WR reaches the held ranks, their requests fill the read queue, and admission stops for every rank. The test is an expected failure. The full-load cases of mode changes leave 2x mode within 3,000 memory cycles of entering it, and the held requests are then served. The shortest interval at which the gap suffices was not measured, and paying more than one refresh per hold, which would widen the gap, has not been tried. |
| Same-bank rounds with POSTPONE 0 near a 500 tCK interval | With same-bank refresh and `POSTPONE` 0 every due point puts all four indexes of a rank at its limit, and each index is closed with PREsb and refreshed on its own, one after the other. Under full load with writes each close waits up to `T_WR` + `T_RP`, so a round of four can outlast a 2x interval of 516 tCK and an index reaches a debt of 2 (`RefreshDebtBelowLimit`). `test_mend_refresh` leave_2x_same_bank_no_postpone seed 3 (`REF_TREFI` 1,032) shows it before its commit of 1x mode reaches the rank and is an expected failure; the other 11 seeds pass. Closing the next index while the current one refreshes has not been tried. |
| Read delay from self-refresh after a mode change not stated | The interface specification (Power-down) gives the delay of a read to a rank in self-refresh as `T_XS`, the `T_RFC` of the exit refresh and about four memory cycles. A rank woken after a change of the refresh mode also gets its extra refreshes and MRW before the exit refresh, which the text leaves out. |
| Early WR read from the command bus | lmb_wdata reads the SRAM in the WR's own cycle, addressed from the scheduler's command register, so that register still reaches the bank enables and addresses and the fill and forward state in one cycle. No output of lmb_wdata depends on it, because the write data waits in a two-entry queue whose ready is registered, and each fill is done one cycle later for it (Write buffer). In `make synth SYNTH_TOPS=lmb_wdata` on the `lmb_wdata` RTL of commit cd63dfa, which differs from this version in assertions only, the worst path starts at `cmd_i` and has +405.7 ps, against -21.9 ps to `wdat_ready_o` on the RTL before that commit. In the whole-design `make synth` of 5362aba the worst path ending in lmb_wdata has +841.9 ps, from the scheduler's command register. |
| Power-down waits a little longer than needed | No PDE is decided until CL + 11 tCK after the rank's last RD and T_WR + 3 tCK after its last WR, rounded up to memory cycles, plus three cycles of the offer pipeline, a few cycles past the DDR5 minimum that the specification states. |
| ZQCal Start can be late by one refresh | A due ZQCal Start goes ahead of any refresh that has room, but a refresh already under way finishes first, so the Start can come up to T_WR + T_RP + T_RFC after it fell due. |
| Scrub hold checked on two timing sets only | The hold that keeps a scrub RD to `SCRUB_RATE` after the previous one is checked in the admission unit test and by `make test` at the top level, with scrub alone and beside host reads and writes. At the reset timing `test_scrub` runs it under the closed page policy (scrub_walk, scrub_closed_host), the open one (scrub_open_walk, scrub_open_host, scrub_open_rate) and the idle-timeout one (scrub_idle_walk with an idle time of 160 memory cycles, scrub_idle_host with 70). scrub_slow_walk and scrub_slow_host run the open policy on the slower set of `test_data` with `T_RFC1` of 902 tCK, CL 40 and CWL 38. No other timing set, and no other policy on the slower set, is run. scrub_bandwidth_read, scrub_bandwidth_mix and the stress seeds run scrub beside traffic but do not check its spacing. The idle-timeout tests hold the precharge to no latest time, because the register description gives none. From the commit timing of the interface specification, a new rate applies 8 to 30 memory cycles after its `COMMIT` write, a window longer than the 18 cycles between a scrub's take and its RD, so no test is sure to apply one to a scrub read that is already queued. |
| ECC counts follow the responses | An event reaches its counter up to 64 register clock cycles after the last beat of its burst, so a count read right after a response can still be short. The tests read the counters once two reads agree. |
| ECC log order within a memory cycle | Bursts of the two sub-channels that end in the same memory cycle are logged in sub-channel order, so `LOG_ECC_ADDR` can name a burst of sub-channel 1 whose RD was 2 tCK earlier than the sub-channel 0 burst that ends beside it. The host ECC check of `test_ecc_random` accepts either burst of such a pair (seed 107 had one). |
| ECC counts of a read perhaps forwarded are a range | A host read admitted after a scrub's write-back is forwarded from that slot and counts nothing, while the scrub's RD of its burst falls in the read's window (`test_stress` seed 207 had one, and `ERR_ECC_CE` read one below the count that took the RD as the host's). The ports do not show whose RD it was, so the reference model holds the host counters to a range from none for every read with an event, matched to BL16 bursts only, whose sectors were all written again after it was sent. The scrub counters may then take its burst, and the log checks are skipped when such a burst is the latest. Over the eight `test_stress` seeds of `make regress` this widened none to seven reads per seed (two in seed 207). A scrub RD with an uncorrectable beat matched to a read forwarded from a host write slot would still be reported as a missing poison. |
| Commit time-out shown only through settings | Traffic cannot hold a rank, so `test_reconfig` commit_timeout_rate, commit_timeout_retire and commit_timeout_register_reset provoke the time-out with T_RFC as long as tREFI and `COMMIT_WAIT` at 3,000 memory cycles. The reset value of 65,536 is only read back. |
| Latency behind maintenance judged with the held time excluded | `test_perf` latency judges every trial, and a trial whose read met a refresh or a wake-up has the time its rank was held excluded as the interface specification (Latency) states. That time is excluded as a whole, including the part of the read's own path through the block that overlaps it, so a slow restart after a refresh would be hidden unless it cost more than about 26 link cycles. Few trials meet a refresh (2 of 48 in the `make test` of the `.ci/run` of commit 730cb82), and none meets a wake-up, because power-down is off in `test_perf`. The held-time rules for wake-ups are checked only by `test_perf_rules`. |
| Commit figure is an upper bound | Neither event of the specification's commit count is visible at the ports, so `commit_latency` counts from the COMMIT write to the first command only the new set allows, or COMMIT_DONE if that is sooner. |
| Commit-boundary proof bounded | `make formal` checks the sequencer against a model written from the commit rules, at every port, to depth 22 (292 s and 126 CPU s in the `make formal` of the `.ci/run` of commit e6cc15c, beside `make test`), at a reduced size (timing limits up to 7 tCK, wait limits up to 3). A commit that names every group, a second live commit and a live commit after a later datapath reset lie beyond that depth and are checked only by the Verilator twin of each property. The `COMMIT_WAIT` register and the ticket are covered by the lmb_cfg unit test only, and the crossings by that test and by the proof of `lmb_cdc_hold` on its own. The numbered request for the committed copy is checked at the sequencer's port by the proof (`a_copy_req`), and its crossing and the register side's number by the unit test `test_cfg_resets` and the top-level `test_mend` second_datapath_reset only. |
| A settled commit can wait for the register domain | An image that has settled while an answer is still pending waits until the register domain has taken that answer, so that a pending answer never changes. It happens after a register reset, when the last answer is sent again and the committed copy follows it. If the register domain is reset again and held there at that point, the commit is taken but applied only once the register domain has left reset, although the commit rules say it runs on without the register domain. The unit test `answer_replaced_while_waiting` and the twin `random_commits` reach the wait, but not with a long second register reset. |
| A request sent before a return commit is not held to status 5 | The specification lets such a request wait in the block past the exit refresh, so the tests accept either answer in class order, and wait for the answers to requests sent before the window opened before they write `COMMIT`. |
| Upstream link has no margin at the read figure | In the random-read bandwidth run the upstream link was busy in 100.0% of its cycles. The read target is met, but a higher read rate could not be returned. |
| Testbenches see only listed internal signals | Every model is built with only its ports public, because a public writable signal made Verilator evaluate all logic that reads it on every call of the model. A testbench that reads a signal below its top module fails to find it unless the signal is listed in `READ_SIGNALS` of `dv/common/lmb_runner.py`, and `LMB_PUBLIC_ALL=1` builds with every signal public for probing by hand. |
| Top-level time bounds come from one run | The simulated-time bound of a top-level test is twice its time in `dv/common/lmb_sim_times.py`, measured once on the CI seeds of every test (Build and check flow, Bounds of a test). The regression seeds of `test_stress` and `test_ecc_random` have no rows and share the bound of their test; in one run of all of them, on sources older than commit 9f23965 (22 December), before the mends of this version, none took more than 1.13 times its test's row. The rows of `test_phy_delay` are those of seed 1, and seeds 2 and 3 took at most 1.04 times them, within the bound of 20 us that `LMB_SIM_FLOOR` gives every case of that file. A test that grows past twice its time fails until its row is measured again with `scripts/sim_times.py`. A hang in `test_scrub` scrub_pending_write, the longest, still runs about 500 CPU s before it fails. |
| Gate-level and model targets bounded by wall time | `make gls`, `make gate-rtl` and `make xcheck` stop after `GATE_TIMEOUT` (3,600 s) of wall time and `make model` after 300 s per model and 1,800 s for the link model with two flits in flight, so on a loaded machine a run that would pass can fail. Such a stop is a failure, never a pass. |
| Stress seeds only in regress | CI runs seeds 201 and 202 of `test_stress` while `make regress` runs the rest. |
| ECC counter saturation not tested | `ERR_ECC_CE` and `ERR_ECC_UE` are exact under a flood of errors, and `test_ecc_counts` ecc_counts_flood counts 28,672 corrected beats and 4,096 poisoned sectors as the model does, and the `lmb_cfg` unit test carries more than 65,535 corrected beats in one handshake with the register clock at 500 kHz. Saturation at 0xFFFFFFFF is not tested, because at the flood rate of 16 corrected beats per memory cycle 2^32 of them take about 0.49 s of memory clock, and a write clears a counter instead of loading it. Only the saturation of the gathered sum is run, at a width of 8 bits in `dv/unit/cfg/test_cfg_evt.py`. The register counters themselves are run at their limit by `dv/unit/cfg/test_cfg_regs.py`, which drives the increment port of `lmb_cfg_regs` past 0xFFFFFFFF, with a write in the same cycle as an increment, against a model of the register description, but the whole path to 0xFFFFFFFF is not. |
| ECC counts across writes and resets checked to the specification's ranges | `test_ecc_count_resets` writes the counters, pulses `presetn_i` and resets the datapath while errored reads return, and holds every read of `ERR_ECC_CE`, `ERR_ECC_UE` and `LOG_ECC_ADDR` to the range that the interface specification (SEC-DED) allows (Lucena-MBC top-level test plan). A count cleared by a write within 64 register cycles of its burst's last beat cannot be told from one that had already shown, so a write that dropped the counts on their way would still pass as long as none is counted twice. Over seeds 37 to 39 the counts cleared unread were at most 6.4% of what the windows allowed, about what the two or three register cycles between each read and its write bring (`make regress` seeds of `dv/top/test_ecc_count_resets.py`, in a run of that file alone on sources no newer than commit 7da55dd of 22 December, before the datapath-reset mend of `lmb_cfg`). The specification does not say whether bursts that end while `presetn_i` is low count afterwards, nor whether a register reset clears `LOG_ECC_ADDR`, so the tests accept either. In that run the log read right after each of the 18 register resets named a burst, never 0. In each datapath case the two resets together lost at most 30 counts of a counter, all of bursts that ended within the window before a reset, which the specification allows. The specification names only the counts as lost there, but `LOG_ECC_ADDR` then also keeps an earlier burst than the last one on `phy_rd_data_i`, as a run of `ecc_counts_mem_reset` with the window's bursts required showed, and the tests accept any burst of the window. |
| `test_ecc_counts` bounded by the longest top-level time | `dv/common/lmb_sim_times.py` has no rows for `test_ecc_counts`, so its cases are bounded at twice the longest top-level row instead of twice their own simulated time. |
| Held-data crossing across a reset proved on its own | `lmb_cdc_hold` now takes no new word after a reset of either side until it has seen the acknowledge low, and a source reset holds the acknowledge high until two destination cycles after it ends (Lucena-MBC architecture, Clock domains). `make formal` proves it unbounded with both clocks and both resets free (`cdc_hold prove`, Formal verification, Held-data crossing), but on a 4-bit word, with metastability modelled only through the free timing of the clock edges, and with no simulation twin. The unit test `resets_of_either_side` of `lmb_cfg_evt` resets either side at random beside a stream of events and checks that no count arrives twice and that every count after the last reset arrives, but a two-state simulation cannot show a word sampled while it changes, and the test passes on the crossing before the fix as well. While the destination alone is in reset its two handshake flops hold through an enable taken from that reset, so the reset can catch them mid-change, but the destination stays in reset for longer than they need to settle. The reset of that side is synchronized from the OR of the two reset inputs, as the commit ticket's is, so a source reset that begins just as the destination leaves reset can give it a short pulse. |
| Link proofs are bounded | The replay-buffer properties hold to depths 12 to 80 (`make formal`). A full buffer and a sequence number that wraps are reached only in simulation. A cover of the full buffer needs depth 70 and one of the wrap 265 or more, which `make formal` cannot afford (Formal verification, What is left out). |
| Link payload and CRC proofs check part of a flit | The payload task of `make formal` checks 8 data bits of the tracked flit and its head offset. The CRC task checks the CRC field of the tracked flit to depth 12 on a reduced flit, with payload bits 0 to 7 and 440 to 447 only, at most one set bit among the sequence number, ack and credit counts and one among the head offset and payload, and the status held constant. The CRC columns of payload bits 8 to 439, flits with several of those bits set and every flit but the tracked one are checked in simulation only (Formal verification, CRC check). The ack, nak and credit fields of every flit are checked to depth 80. |
| Link header checks assume the receiver's nak rule | The header task of `make formal` assumes that a nak is owed only while the link is up and not clearing, a rule of the receiver that no proof checks, and it takes the ack, nak and credit status from the cycle in which a flit is selected, three pipeline steps before it leaves, as the link layer document describes, where the interface specification only says that they are filled in when the flit is transmitted. |
| Scheduler checker's bank-state rule tried on fixed streams | `dv/unit/sched/test_sched_check.py` trips `a_bank_state` of `lmb_sched_check` with a RD to a closed bank and, in the 14 cases of `test_sched_check_bank_state`, with an ACT to an open bank (same and other row), a RD and a WR to another row than the open one, a WR to a bank closed by PRE and by PREsb, a RD after an auto-precharging RD, a PRE to a closed bank (never opened, and closed by PREab), REFab, SRE, MRW and MPC with a bank of their rank open and a REFsb with a bank of its index open. Each breaking command is refused by the bench's DDR5 checker for its bank state alone, after a stream that the checker passes, and the assertion fires in its cycle and in no other. The rule of the scheduler document leaves out PDE and PREab, which DDR5 allows with a bank open, and `test_sched_check_legal[bank_scope]` checks that these, a REFsb beside an open bank of another index or of the other rank and rank commands beside an open bank of the other rank fire nothing. Each case is one fixed stream with one bank, and the rule is checked against the bank table that the bench drives on `bank_open_i` and `bank_row_i`, not one that the scheduler builds. |
| Bank-state cases next to a bank change | No violation case of `test_sched_check_bank_state` opens or closes the bank in the cycle just before the breaking command, where the checker's bypass rules overlap the bank table. A trial by hand of an MRW one cycle after a RD fired both `a_bypass_rules` and `a_bank_state`. |
| Checker refuses a PRE to a closed bank | `lmb_sched_check` holds a PRE to an open bank, as the scheduler document states, which is stricter than DDR5. The scheduler document does not say why. |
| Crossing bounds after layout in some tops only | Every path between two clocks, Gray-pointer bits included, has a maximum delay of the shorter of the two periods with clock latency ignored, and no hold check (Physical design, Timing exceptions). `syn/sta.tcl` reports it per clock pair in `make synth`, `make pnr-sta` and the final timing of `make pnr`, and fails where the section cannot be formed. After layout it is met in `lmb_cfg` (smallest slack +563.1 ps at WC, register to memory clock), `lmb_queues` (+781.8 ps, link to memory clock) and on the crossing ports of `lmb_admit` (+244.4 ps). `lmb_rdret_mem`, `lmb_link`, `lmb_wdata` and `lmb_rdret_link` have no layout timed against the bounds. Before placement the bound is met in `make pnr-sta` of `lmb_link` (+981.2 ps) and `lmb_wdata` (+1,108.9 ps) on the source copy of 2026-12-23 07:26:17 UTC, of `lmb_rdret_mem` (+955.3 ps) and `lmb_rdret_link` (+283.7 ps) at their layout sizes on the source copies of 2026-12-23 03:41:44 and 03:49:15 UTC (RTL of these tops as in this version), and in the whole design of 5362aba (+576.5 ps, `make synth`). The clock latency of the launching registers is left out of the bound, and no report measures the skew between the bits of a Gray-coded pointer itself. |
| Crossings cut at unit ports bounded per unit | A crossing split between two units (FIFO storage in `lmb_queues` read by `lmb_admit` and `lmb_wdata`, the read-return FIFOs between the two parts of `lmb_rdret`, `link_up_o` into the register-clock synchronizer of `lmb_cfg`) is bounded in each unit as the bound less a 30 % port delay, on a virtual clock of the far side. The two halves together can exceed the bound, and only the timing of `lmb_top` checks the sum. |
| Reset paths into other domains' reset synchronizers bounded | The paths from one domain's reset into another domain's `lmb_rst_sync` carry the same maximum delay, as recovery checks, which count only after layout. Before placement, unbuffered, they showed up to -9,101 ps in `lmb_cfg` (from `presetn_i`). |
| Fast-corner arcs without a slow-corner match | OpenSTA warns (STA-1111) that the arcs of the XOR2, XNOR2 and HAxp5 cells in the fast-corner library have no match in the slow-corner library, which is of an older release. How the fast corner times these arcs has not been checked. |
| Murphi models are cut down | The link model runs with traffic without end, so sequence numbers and credit counts wrap, and with one flit in flight per direction, one lost or corrupted flit and one reset it checks every invariant, assertion and liveness property. With two flits in flight it is checked with one reset, no lost or corrupted flit and no liveness, because with a fault it ran out of 4 GB and its liveness pass would need far more than 30 minutes (Link protocol model, Runs). Three flits in flight, more than one fault or reset, the two credit classes of the block and the count of the replay timer are left out, and the runs rest on reductions that the document gives. The hazard model leaves out IDs, errors, several blocks and the second sub-channel (Link protocol model and Hazard model of admission). |
| Planted fault M009 waived | The reset value of free `lmb_queues_wrq` entries can be seen only across the queues and the scheduler, which masks invalid entries, so no test can see it, and an eqy proof on earlier sources did not finish. It is the only waiver. |
| Admission proofs of the planted faults are long | The eqy proofs of M010, M012 and M013 are single ABC runs (173 to 233 CPU s each in the `make mutants-ci` of the `.ci/run` of commit e6cc15c). Their limit is 30 minutes of CPU time per process, so a busy machine slows them but cannot stop them, with four hours of wall time as a backstop. |
| Layouts: six of this version, one failing hold | `make pnr` laid out on the sources of this version `lmb_refresh` at full size and `lmb_timing`, `lmb_sched`, `lmb_admit`, `lmb_queues` and `lmb_cfg` at their layout sizes, with the crossing bounds (Physical design, Layout results). The detailed routes ran one at a time, and the steps before them partly side by side. The first four end with every net routed, no DRC violation and positive slack at both corners: setup at WC +52.7, +89.1, +92.8 and +57.0 ps, hold at BC +12.6, +5.8, +6.9 and +2.6 ps. `lmb_cfg` (one sub-channel, 16 slots, eight initialization entries, source copy of 2026-12-23 03:54:13 UTC, its detailed routing stopped once and run again from the same global route) has every net routed, no DRC violation, setup met on its three clocks (+6.5 ps at WC on the APB read mux, port to port) and every crossing within its bound, but 11 reset pins of the settings register of its sequencer fail removal at BC by up to 3.2 ps (five of them at WC by up to 1.2 ps), all reached from `rst_mem_ni`. `make hold-drift` gives them +6.2 ps at worst on the estimates of global routing, where the flow last repairs hold, and each has more than 1,200 ps of setup slack, so a hold margin like that of `lmb_link` would cover them; no layout has tried it. `lmb_queues` (one sub-channel, 8 slots, two bank groups, 256-bit write data, source copy of 2026-12-23 06:46:01 UTC, its RTL unchanged since its earlier layout) was laid out again with the crossing bounds: clean at both corners (setup +366.0 ps at WC, hold +1.8 ps at BC on the removal check of a reset), the same slack within each clock as before. The layouts of the two parts of `lmb_pktdec`, `lmb_rdret_mem`, `lmb_link` and `lmb_phyif` are of earlier sources and predate the crossing bounds. The RTL of all but `lmb_phyif` is that of this version, and `lmb_phyif` changed after its layout (RESET_n released before an MRW or MPC entry). Of these, `lmb_pktdec_wr` has +0.1 ps of hold at BC and `lmb_rdret_mem` +1.5 ps, both on the removal check of a reset, and `lmb_pktdec_wr` +39.0 ps of setup at WC on the ring position of its aligner. `lmb_link` at full size (two layouts) has every net routed and no DRC violation, but 62 endpoints fail hold at BC, worst by 39.0 ps, all of them write data pins of four read buffer macros fed from one receive register, which the flow's last hold repair (after global routing) saw passing. `make hold-drift` found that no endpoint lost more than 44.2 ps from the global-route estimate to the extraction, and `syn/config.mk` now repairs its hold to 50 ps, which a trial through global routing predicts at +14.4 ps after routing; no third layout has run. `lmb_phyif` (three layouts) stands at its first: every net routed, no DRC violation, setup +182.2 ps at WC, but one hold path at BC failing by 3.8 ps into a write data pin of a backlog macro. Its third layout, with the hold margin of 50 ps, stopped in clock tree synthesis at the flow's limit on inserted hold buffers (4,463 buffers, worst hold +14.3 ps). These two are listed misses after two attempts each, with the best figures above. `lmb_rdret_link` has not been laid out, and `lmb_wdata` has no finished layout (see its own line). |
| Macro clock pins share clock-tree leaves | In the layout of `lmb_link` one leaf buffer of the clock tree drives up to four register-file clock pins, which leaves those macros about 127 ps late against the registers that feed them at BC. That skew is why their write data pins need hold buffers. Clustering the macro clock pins in pairs made hold worse in a trial, and it is not fixed. |
| Register-file hold time has no fast-corner view | The platform register file gives a constant hold time of 50 ps at every slew and at both corners, so the fast-corner hold checks at the macro pins use the same value as the slow corner. |
| Layout of lmb_wdata not done | The first `make pnr` of `lmb_wdata` at full size (source copy of 2026-12-22 04:41 UTC) had 971 endpoints failing setup after clock tree synthesis, all on paths from `cmd_i` through the bank arbitration of the early WR read, and the flow's repair left `wdat_ready_o` at -553.8 ps at WC. That path also carried 420 ps of clock insertion, because `syn/port_clock.tcl` gave its input a register's clock pin and its output the ideal edge. The script now gives both ends of a path from port to port the same pin, and lmb_wdata keeps `cmd_i` off its outputs and off the write data of its macros (Physical design, Layout). The second layout (source copy of 2026-12-22 06:21 UTC, hold margin 50 ps) passed clock tree synthesis with no setup violation and then stopped with an error in detailed routing after 5,043 s at a memory peak of 21.8 GB on six threads. Its log was not kept, so the cause is not known, and after two attempts the unit has no layout figures. A third run would use two threads to lower the router's memory. |
| Two units laid out in parts | At their layout sizes `lmb_rdret` has 79,207 standard cells and 32 macros (one sub-channel, 8 slots, a 32-entry RD queue) and `lmb_pktdec` 58,251 (two read lanes), against about 40,000 for a unit layout, and the modules that make them large do not scale with any package size. `make pnr` therefore lays each out as two parts: `lmb_pktdec_wr` (33,589 cells) and `lmb_pktdec_rd` (25,099), and the two halves of `lmb_rdret`, `lmb_rdret_mem` (40,743, on both clocks) and `lmb_rdret_link` (38,705 and 32 macros) (`make pnr-cells`, source copy of 2026-12-22 05:49:15 UTC, before the ECC events of `lmb_rdret_mem`). `lmb_pktdec_wr`, `lmb_pktdec_rd` and `lmb_rdret_mem` are laid out clean, and `lmb_rdret_link` is not laid out. The event merge of `lmb_pktdec` (60 cells) is in neither part and is not laid out. Ports between two parts carry the 30 % port delays at both ends, so the ready signals of `lmb_rdret_link`, formed from its valid inputs with no register between, keep 40 % of the link cycle inside the part (Physical design, Units in parts). `lmb_cfg` is at 45,900 cells at its layout size on this version (the flow's synthesis in its layout, source copy of 2026-12-23 03:54:13 UTC). `make pnr-sta` on the source copy of 2026-12-22 10:14:15 UTC timed the four parts, `lmb_queues` and `lmb_cfg` (then 46,164 cells, before the numbered copy request) before placement at their layout sizes, with no endpoint failing at either corner. The smallest setup slack there is +204.9 ps, from `paddr_i` to `prdata_o` in `lmb_cfg`, then +248.2 ps on the position register of the write aligner in `lmb_pktdec_wr`, and the smallest hold slack +6.8 ps into a write data pin of a reassembly macro in `lmb_rdret_link`. Clocks are ideal and there are no wires before placement, so these are upper bounds for the layouts (Physical design, Timing of the parts before placement). |
| PHY read delay bound checked at the top level with one seed | The interface specification bounds the time from a RD on CA to its last beat on `phy_rd_data_i` at 125 memory cycles (Lucena-MBC interface specification, Timing of the PHY ports). The top-level testbench returns each read beat a fixed number of memory cycles after its cycle on `phy_rd_en_o`, two unless a test sets another PHY delay. In `make test`, `test_phy_delay` runs 500 random reads and writes of 32 to 256 bytes with the delay at the longest that the bound allows, 114 memory cycles at CL 36 and 93 at CL 120 (with `T_RTW` raised to 96), and at 57 at CL 36. The reference model checks every response, and the test checks that every RD's last beat comes within the bound and that at the longest delay some RD takes all of it. At 114, in seed 1 of the `make test` of commit 730cb82, up to 62 RDs of a sub-channel were unanswered at the PHY ports, two below the read capture's depth of 64. `make test` runs seed 1 and `make regress` seeds 2 and 3 as well, all on the reset timing set but for `T_RTW` at CL 120. `test_latency_range` runs CL from 30 to 120 with the PHY delay of two only, so the bound is reached at CL 36 and 120 alone. The read capture's unit tests hold each RD queue at its depth and one past it (`test_rdret_at_depth`, `test_rdret_layout_at_depth`). |
| Eight latency pairs run at the top level, both beat queues full at once not shown | `LAT` allows CWL from 28 to 120, and the beat queue of `lmb_phyif` holds the WR sectors that can wait at the largest CWL (PHY interface, Beat queue). The unit test of `lmb_phyif` runs every CWL from 28 to 120 with BL16 WRs every 8 tCK, and fills the queue at CWL 120. At the top level, `test_latency_range` runs random reads and writes at eight pairs of CL and CWL, among them CWL 28, CWL 120 with CL 120, the widest gap each way between CL and CWL, and one odd pair (Lucena-MBC top-level test plan). A stream of row hits there gives WRs 8 tCK apart on both sub-channels at once, and at CWL 120 `c_queue_full` is hit. In seeds 1 to 3 of the two CWL 120 cases the longest such run was 35 to 39 WRs on sub-channel 0 and 29 to 33 on sub-channel 1, and the two runs overlapped for 22 to 26 WRs of each, where 14 fill the queue (`dv/top/test_latency_range.py`, seeds 1 to 3 as `make regress` runs them, in a run of that file alone, on sources no newer than commit fa1926c of 22 December, before the mends of this version). The link cannot feed both sub-channels at that rate for long, so the runs end well before the 96 WRs per sub-channel that the stream carries, while sub-channel 0 alone ran 95 in a row. In these runs the fast WRs of sub-channel 0 went out in tCK phase 0, where a sector waits one cycle less than the queue holds, so only sub-channel 1 can have filled its queue. The coverage data merges the two sub-channels' copies of the beat queue, so it does not show which copy was full. `test_phy_delay` runs CWL 118 at CL 120 and the other tests CWL 34 and 38. The other CWLs run in the unit test only. |
| `LAT` takes unsupported latencies | The block supports CL up to 120 and CWL from 28 to 120 tCK (Registers, Latency and initialization), but `LAT` takes any value without `pslverr_o`. At the fastest WR rate a CWL from 123 overfills the beat queue of `lmb_phyif`, and from 135 wrong beats are placed (Design review, B5). Only the assertion `a_latency_range` of `lmb_phyif` catches such a value, in simulation, once initialization is done. `test_latency_range` runs the edges of the supported range, CWL 28 and 120 and CL 120, but no test writes an unsupported value. |
| Latency-bound timing limits not stated | The register and interface documents give the reset values of `T_RTW`, `T_WTR_RANK`, `T_WTR_S`, `T_WTR_L` and `T_WR`, which suit CL 36 and CWL 34, and the interface specification says that they grow with CL and CWL, but it gives no rule for them. The block keeps to the limits as programmed, so with the reset timing set a pair such as CL 30 and CWL 120 puts RD and WR data on the same beats, which the DDR5 device model of the testbench flags. Firmware must raise them, and only `test_latency_range` does so, by its own DDR5 rule. |
| DDR5 device model flags exact overlaps only | The device model of the top-level testbench reports RD and WR data on the same beats, but not a turnaround gap that is too short, so such a gap is caught only through the programmed limits (`T_RTW`, `T_WTR_*`) that its checker holds the commands to. A trial check of the gaps, not part of this version, took as its rule the idle beats that the reset timing set leaves at the reset latencies (8 beats between a RD and a WR burst, 4 between bursts of the two ranks). Under it 16 top-level tests failed, all through their own settings: timing set B of `test_reconfig` and `test_stress` programs `T_RTR_RANK` and `T_WTW_RANK` at 8, the floor the specification allows, which puts bursts of the two ranks back to back, and `test_phy_delay` longest_delay_data_largest_cl sets `T_RTW` to 96 at CL 120, which leaves 4 idle beats between a RD and a WR. The specification does not yet say whether those floors or the test settings must change. |
| Read bandwidth at a long PHY delay | With the PHY delay at 114 memory cycles at CL 36, the random 64-byte reads of `bandwidth_read` fill 53.1% of the data bus of the lower sub-channel (56.1% of the other, upstream link 68.6%), against 85.0% with the delay of two (`make test` of the `.ci/run` of commit 730cb82, `dv/top/test_phy_delay.py` longest_delay_read_bandwidth, seed 1). Seeds 2 and 3 of `make regress` gave 51.5% and 52.7% on sources no newer than commit 30c119d of 22 December, before the mends of this version. At most 112 reads are outstanding at the host, as in `bandwidth_read`, and each read holds its tag 112 memory cycles longer, so fewer reads per cycle fit in flight. The interface specification states no bandwidth at a long PHY delay, so the figure is printed without a target. |
| Read decoder lane counts | The read decoder of `lmb_pktdec` accepts 2 to 7 read lanes, and `make test` runs 4 (shipped) and 2 (layout build) only. Three, five, six and seven lanes passed the unit tests once, outside the suite. The eqy proof that the changed decoder is equivalent at four lanes to the one before it was run once and is not kept in the repository. |
| Read return layout node leaves out the link rate | `test_rdret_layout` runs every read return case but `link_throughput`, because one sub-channel cannot fill the link. The rdret nodes run explicit case lists, so a new case must be added to them to run. |
| A new build folder starts with an empty compiler cache | Each `BUILD` folder holds its own ccache, so the first run on a new folder builds every model from scratch, like a clean clone. Two folders can share one cache by setting `CCACHE_DIR`, since ccache may be used by several runs at once. |
| Reduced layouts miss full-size fan-out | At layout size a limit bit of `lmb_timing` drives 16 bank trackers instead of 64, so a reduced layout does not show every full-size path. |
| Gate-level test and X check at reduced size only | Both checks ran only on the reduced lmb_top netlist of `make synth-gate` (874,075 cells from the source copy of 2026-12-22 00:52:45 UTC, which predates the backlog RAM and RESET_n release of `lmb_phyif`, the ECC events of `lmb_rdret` and `lmb_cfg`, the held-data crossing's reset rules and the write-data queue of `lmb_wdata`, with 8 slots, 16 read tags and 8 initialization entries, ports and address map unchanged), with `GATE_MEMORY_GB=16`. `make gls` passes `random_data` there in Icarus, which brings the block up and checks 500 random reads and writes of 32 to 256 bytes against the reference model in 7,307 ns simulated. The compile (`make gls-compile`) took 84 s and 89 CPU s at a peak of 10.6 GB, the run 2,151 s and 2,144 CPU s at 3.9 GB, within the 3,600 s of `GATE_TIMEOUT`, and the shorter `short_data` passes in 933 s. `make gls-selftest` passes, so with one response data bit tied in a copy of the netlist `make gls` fails on scoreboard errors. `make xcheck` passes there too (155 control output bits X before reset and all known after it, compile 81 s at 10.6 GB and run 175 s at 3.9 GB), and `make xcheck-selftest` passes. These runs compiled the platform's cell models. Neither check has run on a full-size netlist of `make synth`, of which one exists whose RTL is that of this version except lmb_refresh (1,641,168 cells, source copy of 2026-12-23 08:38:52 UTC). With the platform's models Icarus would need about 19 GB to compile it. Icarus now compiles the cell models that `dv/gate/lmb_cell_models.py` rewrites (timing views dropped, combinational cells as UDPs, each cell compared with the platform's by `make gate-cells`), which cut the compile peak of five unit netlists to 38 to 47 % and the run peak to 33 to 39 % (`make gls-compile` with and without `GATE_CELLS=platform`, Physical design, Cost of the simulation). `lmb_wdata` is of the RTL of commit cd63dfa, which differs from this version in assertions only, `lmb_refresh` of the sources before its last three changes (the offer choice, the retirement wake and exit pairing, and the single payment of debt when an awake rank leaves 2x mode), and the other three of the sources before the read return split and the ECC count changes. From these shares the full netlist is predicted at 7.2 to 8.9 GB to compile and 2.3 to 2.7 GB to run, within `GATE_MEMORY_GB` (12 GB), and the reduced one at 4.0 to 5.0 GB and 1.3 to 1.5 GB. No lmb_top netlist has been compiled with the rewritten models yet, and none of the mended sources exists, so the gate-level test and X check of lmb_top still rest on the platform's models, and `make gls-selftest` and `make xcheck-selftest` have not run on this version. Their planted faults name `rsp_flit_o` of `lmb_rdret_packer` and `dram_reset_n_o` of `lmb_phyif_init`, which the RTL of this version still has. On the `lmb_refresh` netlist of the sources before its offer-choice change, five unit tests pass in Icarus with either form, each at the same simulated time. Verilator needs about 24 GB for even the reduced netlist, so `make gls` runs lmb_top in Icarus (`GLS_SIM`). Both targets take the netlist of `make synth` unless `NETLIST` names the reduced one. |
| Gate-level checks are functional only | Both simulators ignore the delays of the ASAP7 cell models, and an X reported by `make xcheck` must be traced to its flop, because a gate passes an X that its other inputs would mask. `make xcheck` samples the outputs from 16 memory cycles after reset, so a flop without reset that is loaded with known values before then is not found. In `make xcheck-selftest` the X on `dram_reset_n_o` lasted only three checked cycles. Icarus runs the rewritten cell models, which `make gate-cells` holds to the platform's on every input of 0, 1, x and z of a combinational cell and on 20,000 random steps of a sequential one. A cell turned into a UDP settles in fewer evaluation steps than its gates, which could change a capture only where a clock passes through a cell, and no clock does in the netlists of this version. |
| Unused PHY write beats not checked for X at gate level | The top-level testbench reads only the enabled and unmasked beats of `phy_wr_data_o` and `phy_wr_mask_o`, because the DRAM model stores nothing else, so in the Icarus run of `make gls` an unknown bit in an unused or masked beat is not reported. An unknown bit in a beat that is used fails the test. |
| Copy request number not proved against wrap | The request for the committed copy carries a 4-bit number, and the sequencer loads only the image that answers its latest request. That a stale image is at most a few requests old, far from a wrap of the number, is argued from the crossing and not proved, because the proof sees the sequencer alone with free image numbers. |
| Synchronizer inputs from flops not testable in simulation | `traffic_en_o` of the sequencer and the link state are now registered in their source domains before their synchronizers, so no decode can glitch into them. A two-state, zero-delay simulation cannot show such a glitch, so no test fails on the decodes they replace. The variant `second_reset_beside_register_reset_20ns` of `test_cfg_resets` passes on the earlier request too, because there the register reset re-armed it. |
| Retirement of a sleeping rank waits for the busy window | A rank asleep when its retirement bit arrives wakes only if the scheduler still reports it busy after 16 memory cycles, because the scheduler reports a newly retired rank busy for at least nine cycles while requests admitted just before may be on their way. While the read queue is full that window pauses, so the rank can wake with nothing queued (SRX, exit REFab, SRE), which costs the commit about T_XS + T_RFC and is harmless. No test reaches it. `test_mend` retire_asleep sweeps reads from 0 to 24 memory cycles after the `COMMIT` write at the top level, and the refresh unit test drives the busy bit from its stand-in. |
| Commit answer of a sleeping rank's retirement judged from the interrupt | `test_mend` retire_asleep takes the time of the commit answer from the rise of `irq_o`, which lags the memory domain by a few register cycles, so an answer given up to about 15 memory cycles before the rank's SRE would not be caught there. The RTL assertion `a_out_drained` of `lmb_refresh_rank` checks the rule itself. |
| Debt assertion after POSTPONE is lowered | `RefreshDebtBelowLimit` of `lmb_refresh_sc` keeps the old POSTPONE in force for an index until its debt is down to the new one, as the interface specification (Refresh) states. A block that never paid the debt down would therefore not trip it. The unit test `test_refresh[limits]` and the top-level `test_mend_sched` postpone_lowered check that the REFab come back to back and that the debt comes down (7 of 14 due points of the top-level run were judged against the new limit). |
| Scrub hold high for the cycle of a rate change | The scrub hold of `lmb_admit_scrub` is also high in the one memory cycle in which `SCRUB_RATE` changes, so a scrub RD picked then is dropped and issues up to three cycles later than needed, even when the rate is lowered. |
| Scrub-rate test has no margin on its strictest check | `test_mend_sched` scrub_rate_raised requires 12 scrub RDs where only `SCRUB_RATE` 755 can hold, and its seed gives exactly 12, so a change of scrub timing can fail it without a fault in the rate hold. A RD picked just before the rate step and issued after it under the old rate is caught by the RTL assertion `a_issue_at_rate`, not by the port check, because the step is known at the ports only to within 24 memory cycles. |
| Kept row behind a read with no timeout | A newly opened row is kept for its waiting row hit until a column command has used it (Command scheduler, Kept rows). A hit that column commands of a higher class pass over for a long time keeps the other class's misses to its bank waiting that long. With the request timeout of every class in use the wait is bounded, but a read with no timeout can hold them without bound. No test reaches it. |
| Reduced-size starvation test in make regress only | `test_mend_sched` meeting_marks runs the one-bank rounds with T_RCD 80 above T_RAS 71 and water marks 8 and 8 under each page policy on seeds 1 to 3 at full size. `test_reduced_marks` runs the same rounds on the 8-slot lmb_top of `make synth-gate` under each policy, with marks 11 and 16 (seeds 1 to 3) and with the reset marks 8 and 24 (seeds 4 to 6). Its model took 373 CPU s to build with an empty compiler cache, so it runs in `make regress` only and `make ci` does not run it. Every mark pair of a top-level starvation test acts as 8 and 8. Marks that leave a gap, crossing marks and a high mark of 0 have no top-level starvation test at either size. The rounds end at the last response, and a write completes at admission, so writes still in their slots then are not followed to the bus. The idle-timeout case uses 32 memory cycles, above T_RCD; an idle time below T_RCD is tried only in the scheduler unit tests. |
| Only an all-zero head word is fill | A head word of type 0 with any other bit set is not fill but a packet fault (`ERR_PKT_FAULT`), and the decoder discards its class's stream up to the next marked head, as the interface specification (Packets, Errors) states. A host that sends type 0 with stray bits as fill loses the rest of that flit's packets of the class. |
| Device model near a due point at a change of the refresh mode | When an extra refresh or the MRW of an awake rank leaving 2x mode comes within 16 tCK of a due point, the device model of the testbench cannot tell whether the block counted that point before the command, so it keeps both debts and flags only when both break a limit. The 16 tCK is the block's issue delay, not a figure of the interface specification. A carry that the block makes one too small stays within `POSTPONE` + 1 under load and is caught only if a later pull-in shows it. The model accepts any MRW after SRX that changes the rank's refresh mode and leaves the check that a commit changed `REF_CTRL.MODE_2X` to the tests (`test_mend` sleep_through_1x checks the operand). |
| A commit that restores the refresh mode during a change | A rank whose committed mode returns to its own before its MRW pays its debt and gets an MRW of its own mode, which starts its next interval, as the interface specification (Refresh mode) states. The device model of the top-level testbench restarts the interval at such an MRW and flags it when a debt is still owed, but no top-level test makes such a commit, and only the refresh unit test (`test_refresh` leave_2x_revoked) runs the case. When the commit falls in the cycle in which the MRW of the first change is granted, the rank records the mode it wrote, but the interval it starts and the carry of its debt follow the committed mode until its next MRW, which comes at once. The unit test steps around that cycle, so no test reaches it. |
| lmb_admit alone misses the memory clock at full size | `make synth SYNTH_TOPS=lmb_admit` at full size gives -107.4 ps at the slow corner on 256 endpoints from `u_tags/pend_o` to `u_slots/rwait_q`, both on the source copy of 2026-12-23 03:59:01 UTC, whose `lmb_admit` is that of this version (93,997 cells), and on a copy of the sources of 29b1ef0, before the scrub-hold change (93,969 cells), neither with the crossing bounds. In the whole-design `make synth` of 5362aba the same paths have +98.3 ps, and the layout of lmb_admit at its layout size (16 slots, source copy of 2026-12-23 06:45:59 UTC) has +57.0 ps (Physical design). The read-wait adder tree of a new slot is the deepest path of the memory clock. |
| Two-core CI time not measured for this version | The `.ci/run` of commit e6cc15c took 1,171 s with 8,563 CPU s in `make ci` on eight cores. Were 8,563 CPU s the cost of a run alone, two cores would need about 4,300 s, below the 7,000 s that CI has there, but no run of this version was held to two cores. An earlier version with 5,316 CPU s took 2,667 s on two cores. |
| One burst chain at a time | A pick that issues beside a running chain does not start a chain of its own, and when a maintenance offer is granted and the chain may use only the offer's slot, no column issues in that cycle. The cover property `c_column_waits_for_offer` of the issue stage marks that cycle. The scheduler unit test `test_column_waits_for_offer` reaches it (10 hits in the coverage of `make ci`) with T_PPD raised to 10, and checks that the waiting read's bursts all issue in order. |
| Water marks at the reduced gate-level size | At the 8 slots of `make synth-gate` a water mark above 8 acts as 8, so both reset values act as 8. The marks then meet, so a drain starts with all 8 slots held, runs for at least 16 memory cycles and ends at 7 slots or fewer, and the next drain starts no sooner than 16 cycles later. `dv/unit/sched/test_sched_marks.py` checks the drain at the 8-slot defines against this rule, and `test_reduced_marks` (`make regress` only) runs the starvation rounds of `test_mend_sched` on the reduced lmb_top with marks 11 and 16 and with the reset marks. Only `test_reduced_marks` and the `random_data` of `make gate-rtl` run on the reduced lmb_top. |
