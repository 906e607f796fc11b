"""Live reconfiguration, rank retirement and return to service under traffic."""

import random
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from lmb_ddr5 import REF_MODE_BIT, REF_MODE_MR, REFAB, REFSB, TIMING_NAMES, TIMING_RESET
from lmb_format import KIND_WRITE
from lmb_link_host import Request
from lmb_ref import SECTOR_BYTES
from lmb_tb import (APB_PERIOD_PS, COMMIT_GO, MaintTestbench, INIT_MPC, INIT_MRW, INIT_RESET, INIT_WAIT,
                    INT_COMMIT_DONE, REG_COMMIT, REG_DEST_ID, REG_INT_ENABLE, REG_INT_STATUS, REG_LAT,
                    REG_LINK_REPLAY_TIMEOUT, REG_PAGE_POLICY, REG_QOS_MAP, REG_REF_CTRL, REG_RETIRE, REG_STATUS,
                    REG_TIMING_B, REG_TIMING_SELECT, REG_WATERMARK, RESULT_ABORTED, RESULT_APPLIED, RESULT_NONE,
                    STATUS_COMMIT_BUSY, STATUS_INIT_DONE, Settings, Testbench, TestFailure, report_figure)
from lmb_top_common import DV, run_top

COMMIT_TARGET = 1000
TCK_PER_MEM = 4

GROUP_TIMING, GROUP_REFRESH, GROUP_SCHED, GROUP_RETIRE = 1 << 0, 1 << 1, 1 << 2, 1 << 4

# The window opens seven memory cycles after the image arrives, and the image arrives at most
# two register cycles plus three memory cycles after the COMMIT write. The write is sampled
# half a register cycle before its completing edge, so three more cycles are allowed. The swap
# reaches the command bus four memory cycles after the window opens.
REG_CYCLE_MEM = 6
SWAP_EARLIEST = 7
SWAP_LATEST = 3 + 2 * REG_CYCLE_MEM + 3 + 7 + 4


def window_cycles(*sets):
    """Memory cycles the timing window stays open: W = ceil(L / 4) + 2."""
    largest = max(values[name] for values in sets for name in TIMING_NAMES)
    return -(-largest // TCK_PER_MEM) + 2


def swap_range(start):
    return (start + SWAP_EARLIEST) * TCK_PER_MEM, (start + SWAP_LATEST) * TCK_PER_MEM

# set B: longer row and refresh times, shorter turnarounds, write recovery and exits
TIMING_B = dict(TIMING_RESET)
TIMING_B.update({"T_RCD": 46, "T_RP": 44, "T_RAS": 80, "T_RC": 124, "T_RRD_L": 14, "T_FAW": 40,
                 "T_CCD_L": 14, "T_WTR_L": 72, "T_RFC1": 720, "T_PPD": 4,
                 "T_RRD_S": 6, "T_RTP": 12, "T_WR": 96, "T_CCD_L_WR": 36, "T_WTR_S": 40,
                 "T_RTR_RANK": 8, "T_WTW_RANK": 8, "T_RFC2": 300, "T_RFCSB": 200, "T_RRD_SB": 50,
                 "T_XS": 600, "T_MRD": 24})
SHORTER_OF_BOTH = {name: min(TIMING_B[name], TIMING_RESET[name]) for name in TIMING_NAMES}
LONGER = sorted(name for name in TIMING_NAMES if TIMING_B[name] > TIMING_RESET[name])
SHORTER = sorted(name for name in TIMING_NAMES if TIMING_B[name] < TIMING_RESET[name])

REF_MODE_2X = 1

SEED_FILE = DV / "tests" / "cases" / "reconfig_seeds.txt"


def reconfig_seeds():
    values = []
    for line in Path(SEED_FILE).read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            values += [int(value) for value in line.split()]
    return values


class ReconfigBench(Testbench):
    def __init__(self, dut, settings):
        settings.record_commands = True
        super().__init__(dut, settings)
        self.commit_cycles = []
        # (memory cycle of the COMMIT write, old set, new set) of every timing swap
        self.swap_log = []
        self.commit_start = None

    def rank_bit(self, unit):
        sc, rank, *_ = self.settings.map.locate(unit * SECTOR_BYTES)
        return 2 * sc + rank

    def tck(self):
        """First tCK of the next memory cycle that the device models will decode."""
        return (self.mem_cycle + 1) * TCK_PER_MEM


# Traffic

class Load:
    """The bandwidth test's load: random 64-byte requests over every bank of both ranks,
    as many as the read tags and write credits allow."""

    def __init__(self, tb, rng, write_share=0.0, outstanding=112, priorities=True):
        self.tb = tb
        self.rng = rng
        self.write_share = write_share
        self.outstanding = outstanding
        self.priorities = priorities
        self.skip_ranks = set()
        self.reads_only_ranks = set()
        # when set, a list of 32-byte addresses to draw from instead of all of memory
        self.units = None
        self.running = True
        self.sent = 0
        self.task = None
        # block -> [(link cycle, op, ID)], for the log of a failing run
        self.history = {}

    def start(self):
        self.task = cocotb.start_soon(self.run())
        return self

    async def stop(self):
        self.running = False
        await ClockCycles(self.tb.dut.clk_link_i, 4)

    async def run(self):
        tb = self.tb
        host = tb.host
        while self.running:
            reads_out = sum(1 for op in host.request_write.values() if op == 0)
            backlog = len(host.link.streams[KIND_WRITE].packets)
            if reads_out < self.outstanding and backlog < 2:
                reads = []
                writes = []
                blocks = set()
                for _ in range(8):
                    unit = self.rng.choice(self.units) if self.units else self.rng.randrange(1 << 31) & ~1
                    bit = tb.rank_bit(unit)
                    # a read and a write to one block in the two classes have no defined order
                    if bit in self.skip_ranks or unit // 8 in blocks:
                        continue
                    blocks.add(unit // 8)
                    write = self.rng.random() < self.write_share and bit not in self.reads_only_ranks
                    if write and not host.blocked(2, unit // 8, 1):
                        writes.append(Request(1, host.allocate_rid(), 64, unit, tb.random_data(64)))
                    elif not write and not host.blocked(1, unit // 8, 0):
                        priority = self.rng.randrange(4) if self.priorities else 0
                        reads.append(Request(0, host.allocate_rid(), 64, unit, priority=priority))
                for request in reads + writes:
                    self.history.setdefault(request.address // 8, []).append(
                        (tb.link_cycle, request.op, request.rid))
                if reads:
                    host.send_requests(1, reads)
                if writes:
                    host.send_requests(2, writes)
                self.sent += len(reads) + len(writes)
            await ClockCycles(tb.dut.clk_link_i, 2)


def rank_unit(rng, sc, rank, size=64):
    """A random address in 32-byte units on one rank, under the default address map."""
    block = rng.randrange(1 << 20) << 2 | rank << 1 | sc
    sectors = size // 32
    offset = rng.randrange(0, 8 - sectors + 1, 2) if sectors < 8 else 0
    return block * 8 + offset


# Commits

def named_sub_channels(mask):
    return [sc for sc in range(2) if mask == 0 or mask >> sc & 1]


async def write_timing_set(tb, base, values):
    for index, name in enumerate(TIMING_NAMES):
        await tb.reg_write(base + 4 * index, values[name])


async def commit_write_to_b(tb, groups):
    """COMMIT write of a swap to set B on both sub-channels, declared to the device models;
    returns the memory cycle of the write."""
    start = await tb.commit_write(groups)
    for device in tb.devices:
        device.declare_swap(TIMING_B, *swap_range(start))
    return start


async def timed_commit(tb, groups, sub_channels=0, swap_to=None, label="commit"):
    """Commit, wait for its end and return (COMMIT_RESULT, memory cycles from the COMMIT
    write to the rise of the COMMIT_DONE interrupt)."""
    await tb.reg_write(REG_INT_STATUS, INT_COMMIT_DONE)
    rises = len(tb.irq_rises)
    start = await tb.commit_write(groups, sub_channels)
    tb.commit_start = start
    if swap_to is not None:
        for sc in named_sub_channels(sub_channels):
            tb.devices[sc].declare_swap(swap_to, *swap_range(start))
    result, seen = await tb.commit_wait()
    for _ in range(64):
        if len(tb.irq_rises) > rises:
            break
        await FallingEdge(tb.dut.clk_mem_i)
    if len(tb.irq_rises) > rises:
        end = tb.irq_rises[rises]
    else:
        tb.fail(f"{label}: no COMMIT_DONE interrupt")
        end = seen
    cycles = end - start
    if swap_to is not None:
        for sc in named_sub_channels(sub_channels):
            tb.devices[sc].bound_swap((end + 1) * TCK_PER_MEM)
        # the answer comes after the window has closed
        window = window_cycles(swap_to, *(tb.devices[sc].swaps[-1].old for sc in named_sub_channels(sub_channels)))
        if cycles < SWAP_EARLIEST + window:
            tb.fail(f"{label}: COMMIT_DONE {cycles} memory cycles after the COMMIT write, before a "
                    f"window of {window} cycles could have closed")
    tb.log.info("%s: groups %#x, sub-channels %d, result %d, %d memory cycles", label, groups,
                sub_channels, result, cycles)
    if result != RESULT_APPLIED:
        tb.fail(f"{label}: COMMIT_RESULT {result}, expected 1")
    return result, cycles


async def swap_timing(tb, select, values, label, sub_channels=0):
    await tb.reg_write(REG_TIMING_SELECT, select)
    old = tb.devices[named_sub_channels(sub_channels)[0]].timing
    result, cycles = await timed_commit(tb, GROUP_TIMING, sub_channels, swap_to=values, label=label)
    tb.commit_cycles.append(cycles)
    tb.swap_log.append((tb.commit_start, dict(old), dict(values)))
    return cycles


# Evidence of the set in force

# spacings that the controller applies as 8 tCK at least
COLUMN_FLOOR = ("T_CCD_S", "T_CCD_L", "T_CCD_L_WR", "T_RTR_RANK", "T_WTW_RANK")


def applied(values, name):
    return max(8, values[name]) if name in COLUMN_FLOOR else values[name]


def new_set_alone(commands, since, old, new):
    """tCK of the first command from since on whose gap to an earlier command is legal under
    the new set but below the larger of the two sets, or None. The controller keeps the larger
    value until the window has closed, so such a command shows the new set alone in force."""
    last_act = {}
    last_act_group = {}
    last_rd = {}
    last_rd_group = {}

    def shows_new(name, gap):
        low = applied(new, name)
        return low <= gap < max(low, applied(old, name))

    for tck, name, rank, first, _ in commands:
        group = (first >> 8) & 7
        bank = (rank, group, (first >> 6) & 3)
        pairs = []
        if name == "ACT":
            for other in range(8):
                if (rank, other) in last_act_group:
                    pairs.append(("T_RRD_L" if other == group else "T_RRD_S", last_act_group[(rank, other)]))
            last_act[bank] = tck
            last_act_group[(rank, group)] = tck
        elif name in ("RD", "WR"):
            if bank in last_act:
                pairs.append(("T_RCD", last_act[bank]))
            if name == "RD":
                if 1 - rank in last_rd:
                    pairs.append(("T_RTR_RANK", last_rd[1 - rank]))
                for other in range(8):
                    if (rank, other) in last_rd_group:
                        pairs.append(("T_CCD_L" if other == group else "T_CCD_S", last_rd_group[(rank, other)]))
                last_rd[rank] = tck
                last_rd_group[(rank, group)] = tck
        if tck >= since and any(shows_new(limit, tck - earlier) for limit, earlier in pairs):
            return tck
    return None


async def start_bench(dut, write_share=0.0, **overrides):
    options = {"response_credits": 64, "watchdog_link_cycles": 80000}
    options.update(overrides)
    tb = ReconfigBench(dut, Settings(**options))
    await tb.bring_up()
    await tb.reg_write(REG_INT_ENABLE, INT_COMMIT_DONE)
    rng = random.Random(tb.seed + 1700)
    load = Load(tb, rng, write_share).start()
    await ClockCycles(dut.clk_link_i, 400)
    return tb, rng, load


async def finish_load(tb, load):
    await load.stop()
    await tb.wait_responses(limit_link_cycles=20000)
    await tb.idle_link(200)
    log_data_errors(tb, load)


def log_data_errors(tb, load):
    """Requests of the load to each block whose data came back wrong, with their answers."""
    host = tb.host
    for text in host.errors:
        if "data differs" not in text or "address unit" not in text:
            continue
        unit = int(text.split("address unit ")[1].split(",")[0], 16)
        entries = [(cycle, "W" if op else "R", rid, host.answered_cycle.get(rid))
                   for cycle, op, rid in load.history.get(unit // 8, [])]
        tb.log.info("%s; requests to block %#x (sent, op, ID, last answer): %s", text, unit // 8, entries)


def commands_since(tb, sc, tck):
    return [entry for entry in tb.devices[sc].commands if entry[0] >= tck]


def column_commands(tb, since, until=None):
    """(auto-precharge count, column command count) on both sub-channels in [since, until)."""
    precharged = 0
    total = 0
    for sc in range(2):
        for tck, name, _, _, second in commands_since(tb, sc, since):
            if until is not None and tck >= until:
                break
            if name in ("RD", "WR"):
                total += 1
                if not second >> 10 & 1:
                    precharged += 1
    return precharged, total


# Timing-set swaps under load

async def swap_under_load(dut, write_share, label):
    tb, rng, load = await start_bench(dut, write_share)
    await write_timing_set(tb, REG_TIMING_B, TIMING_B)
    figures = []
    for round_number in range(2):
        figures.append(await swap_timing(tb, 1, TIMING_B, f"{label} A to B, round {round_number}"))
        await ClockCycles(dut.clk_link_i, 1500)
        figures.append(await swap_timing(tb, 0, TIMING_RESET, f"{label} B to A, round {round_number}"))
        await ClockCycles(dut.clk_link_i, 1500)

    # one sub-channel alone, the other keeps set A
    figures.append(await swap_timing(tb, 1, TIMING_B, f"{label} A to B on sc1", sub_channels=2))
    await ClockCycles(dut.clk_link_i, 1500)
    figures.append(await swap_timing(tb, 0, TIMING_RESET, f"{label} B to A on sc1", sub_channels=2))
    await ClockCycles(dut.clk_link_i, 500)
    await finish_load(tb, load)
    tb.log.info("%s: commits took %s memory cycles to COMMIT_DONE, %d requests, set B longer in %s, "
                "shorter in %s", label, figures, load.sent, LONGER, SHORTER)
    tb.finish()
    assert load.sent > 1000, f"only {load.sent} requests under load"


@cocotb.test()
async def swap_read_load(dut):
    await swap_under_load(dut, 0.0, "read_load")


@cocotb.test()
async def swap_mix_load(dut):
    await swap_under_load(dut, 1 / 3, "mix_2_to_1")


@cocotb.test()
async def commit_latency(dut):
    """Timing-set commits under the bandwidth test's random-read load. Each commit is timed
    from its COMMIT write to the first command that only the new set allows, less the four
    memory cycles a limit takes to reach the command bus, or to COMMIT_DONE if that is sooner.
    That span holds the specification's count, from the image's arrival to the window's close,
    so it bounds the count from above."""
    tb = ReconfigBench(dut, Settings(response_credits=64, watchdog_link_cycles=80000))
    await tb.bring_up()
    await tb.reg_write(REG_INT_ENABLE, INT_COMMIT_DONE)
    rng = random.Random(tb.seed + 1700)
    load = Load(tb, rng, 0.0, priorities=False).start()
    await ClockCycles(dut.clk_link_i, 400)
    await write_timing_set(tb, REG_TIMING_B, TIMING_B)
    for round_number in range(3):
        await swap_timing(tb, 1, TIMING_B, f"latency A to B {round_number}")
        await ClockCycles(dut.clk_link_i, rng.randrange(300, 900))
        await swap_timing(tb, 0, TIMING_RESET, f"latency B to A {round_number}")
        await ClockCycles(dut.clk_link_i, rng.randrange(300, 900))
    await finish_load(tb, load)

    window = window_cycles(TIMING_RESET, TIMING_B)
    figures = []
    for number, (start, old, new) in enumerate(tb.swap_log):
        until = tb.swap_log[number + 1][0] * TCK_PER_MEM if number + 1 < len(tb.swap_log) else None
        seen = []
        for sc in range(2):
            commands = [entry for entry in tb.devices[sc].commands if until is None or entry[0] < until]
            seen.append(new_set_alone(commands, start * TCK_PER_MEM, old, new))
        if None in seen:
            tb.fail(f"commit {number}: no command showed the new set alone before the next commit "
                    f"(first per sub-channel {seen})")
            continue
        # the new set must be in force on every named sub-channel
        shown = max(seen) // TCK_PER_MEM - 4 - start
        if shown < SWAP_EARLIEST + window:
            tb.fail(f"commit {number}: the new set alone was in force {shown} memory cycles after "
                    f"the COMMIT write, before a window of {window} cycles could have closed")
        # COMMIT_DONE also comes after the window has closed, so the sooner of the two bounds it
        figures.append(min(shown, tb.commit_cycles[number]))
    tb.log.info("commit bound per commit %s, COMMIT write to COMMIT_DONE %s, window W=%d",
                figures, tb.commit_cycles, window)
    tb.finish()
    assert len(figures) == len(tb.swap_log), "a commit could not be timed"
    met = report_figure("commit_latency", max(figures), "memory_cycles", "<=", COMMIT_TARGET,
                        window=window, done=max(tb.commit_cycles))
    assert met, f"timing-set commit took up to {max(figures)} memory cycles, target {COMMIT_TARGET}"


# Refresh rate

def ref_ctrl(mode_2x, postpone=4, pullin=4):
    return int(mode_2x) | postpone << 4 | pullin << 8


def dram_modes(tb):
    """Refresh mode of each rank's DRAM, None for a rank in self-refresh."""
    return [[None if state.power_state == "self-refresh" else state.mode_2x for state in device.ranks]
            for device in tb.devices]


async def change_rate(tb, mode_2x, label):
    # keep the limits the test started with, which the device model checks
    await tb.reg_write(REG_REF_CTRL, ref_ctrl(mode_2x, tb.settings.postpone, tb.settings.pullin))
    mark = [len(device.commands) for device in tb.devices]
    for device in tb.devices:
        device.mode_change_to = mode_2x
    result, cycles = await timed_commit(tb, GROUP_REFRESH, label=label)
    for device in tb.devices:
        device.mode_change_to = None
    modes = dram_modes(tb)
    written = sum(1 for sc, device in enumerate(tb.devices)
                  for _, name, _, first, _ in device.commands[mark[sc]:]
                  if name == "MRW" and (first >> 5) & 0xFF == REF_MODE_MR)
    tb.log.info("%s: DRAM modes %s after %d memory cycles, %d MR%d writes", label, modes, cycles,
                written, REF_MODE_MR)
    if any(mode not in (None, mode_2x) for ranks in modes for mode in ranks):
        tb.fail(f"{label}: the commit ended with DRAM refresh modes {modes}")


def mode_spans(tb, since):
    """REFab per rank between consecutive refresh-mode writes from since on, summed over the
    ranks: entry k counts the REFab from the k-th mode write to the next one."""
    spans = {}
    for device in tb.devices:
        for rank in range(2):
            mine = [entry for entry in device.commands if entry[0] >= since and entry[2] == rank]
            writes = [tck for tck, name, _, first, _ in mine
                      if name == "MRW" and (first >> 5) & 0xFF == REF_MODE_MR]
            for number in range(len(writes) - 1):
                count = sum(1 for tck, name, _, _, _ in mine
                            if name == "REFab" and writes[number] <= tck < writes[number + 1])
                spans[number] = spans.get(number, 0) + count
    return [spans[number] for number in sorted(spans)]


@cocotb.test()
async def refresh_rate_load(dut):
    # a short tREFI so that several intervals of each rate fit in the run
    trefi = 3900
    tb, rng, load = await start_bench(dut, 1 / 3, ref_trefi=trefi, ref_ctrl=ref_ctrl(False))
    interval_link = trefi // TCK_PER_MEM
    since = tb.tck()
    for mode_2x in (True, False, True, False):
        await change_rate(tb, mode_2x, f"rate {'2x' if mode_2x else '1x'}")
        await ClockCycles(dut.clk_link_i, 3 * interval_link)
    # a last mode write closes the fourth phase
    await change_rate(tb, True, "rate 2x again")
    await finish_load(tb, load)
    # Each mode write comes after the debt of the old rate is paid, so the REFab between two
    # writes are the refreshes of one phase, however far they were postponed.
    refreshes = mode_spans(tb, since)
    tb.log.info("REFab between the mode writes of each phase (2x, 1x, 2x, 1x), all ranks: %s", refreshes)
    tb.finish()
    # four ranks, three 1x intervals and a commit per phase: about 24 REFab at 2x and 12 at 1x
    assert len(refreshes) == 4, f"{len(refreshes)} phases between refresh-mode writes"
    assert refreshes[0] > refreshes[1] and refreshes[2] > refreshes[3], refreshes


REF_SAME_BANK = 1 << 1


def refreshes_by_kind(tb, since, until):
    """(REFab, REFsb) counts over both sub-channels in [since, until)."""
    counts = {REFAB: 0, REFSB: 0}
    for device in tb.devices:
        for entry in device.commands:
            if since <= entry[0] < until and entry[1] in counts:
                counts[entry[1]] += 1
    return counts[REFAB], counts[REFSB]


@cocotb.test()
async def refresh_bank_mode_load(dut):
    """All-bank and same-bank refresh in 2x mode are swapped by commits of group 1 under the
    2:1 mix. After a commit to same-bank refresh the ranks are refreshed with REFsb, after the
    commit back with REFab only, and the device model checks every refresh constraint."""
    trefi = 3900
    tb, rng, load = await start_bench(dut, 1 / 3, ref_trefi=trefi, ref_ctrl=ref_ctrl(True))
    interval_link = trefi // TCK_PER_MEM
    await ClockCycles(dut.clk_link_i, 2 * interval_link)
    spans = []
    for same_bank in (True, False, True):
        await tb.reg_write(REG_REF_CTRL, ref_ctrl(True, tb.settings.postpone, tb.settings.pullin)
                           | int(same_bank) * REF_SAME_BANK)
        result, cycles = await timed_commit(tb, GROUP_REFRESH, label=f"same bank {int(same_bank)}")
        if result != RESULT_APPLIED:
            tb.fail(f"refresh-mode commit (same bank {int(same_bank)}) ended with COMMIT_RESULT {result}")
        start = tb.tck()
        await ClockCycles(dut.clk_link_i, 3 * interval_link)
        spans.append((same_bank, refreshes_by_kind(tb, start, tb.tck())))
    await finish_load(tb, load)
    tb.log.info("(same bank, (REFab, REFsb)) after each commit: %s", spans)
    tb.finish()
    for same_bank, (all_bank, per_bank) in spans:
        if same_bank:
            assert per_bank > 0, f"no REFsb in three intervals after the commit to same-bank refresh: {spans}"
        else:
            assert per_bank == 0 and all_bank > 0, f"REFsb or no REFab after the commit back to all-bank refresh: {spans}"


# Power-down, self-refresh and ZQ settings

REG_PWR_CTRL, REG_PWR_IDLE, REG_ZQ_CTRL = 0x070, 0x074, 0x078
PD_EN, SR_EN, ZQ_EN = 1 << 0, 1 << 1, 1 << 2
T_PD_RESET = 17


class PowerBench(ReconfigBench, MaintTestbench):
    """Reconfiguration bench on the device model with the maintenance checks."""

    def make_device(self, sc):
        device = MaintTestbench.make_device(self, sc)
        device.record_commands = True
        return device


def power_events(tb, since, until=None):
    """(PDE, SRE, ZQCal Start) counts per (sub-channel, rank) in [since, until)."""
    counts = {}
    for sc, device in enumerate(tb.devices):
        for tck, rank, name in device.power_log:
            if tck >= since and (until is None or tck < until) and name in ("PDE", "SRE"):
                counts[(sc, rank, name)] = counts.get((sc, rank, name), 0) + 1
        for tck, rank, kind in device.zq_log:
            if tck >= since and (until is None or tck < until) and kind == "start":
                counts[(sc, rank, "ZQ")] = counts.get((sc, rank, "ZQ"), 0) + 1
    return counts


@cocotb.test()
async def power_settings_load(dut):
    """Power-down, self-refresh on idle and periodic ZQ calibration are turned on and off again
    by commits of group 1 under the 2:1 mix, with two ranks left idle at a time."""
    tb = PowerBench(dut, Settings(response_credits=64, watchdog_link_cycles=80000))
    await tb.bring_up()
    await tb.reg_write(REG_INT_ENABLE, INT_COMMIT_DONE)
    rng = random.Random(tb.seed + 1900)
    load = Load(tb, rng, 1 / 3).start()
    idle = [{1, 2}, {0, 3}]
    load.skip_ranks = idle[0]
    await ClockCycles(dut.clk_link_i, 400)

    await tb.reg_write(REG_PWR_CTRL, PD_EN | SR_EN | ZQ_EN | T_PD_RESET << 8)
    await tb.reg_write(REG_PWR_IDLE, 32 | 600 << 16)
    await tb.reg_write(REG_ZQ_CTRL, 1)
    await timed_commit(tb, GROUP_REFRESH, label="power saving on")
    on_since = tb.tck()
    for phase in range(4):
        load.skip_ranks = idle[phase % 2]
        await ClockCycles(dut.clk_link_i, 2500)
    on_until = tb.tck()

    await tb.reg_write(REG_PWR_CTRL, T_PD_RESET << 8)
    await timed_commit(tb, GROUP_REFRESH, label="power saving off")
    # an entry decided just before the commit may still be on its way to the command bus
    off_since = tb.tck() + 16 * TCK_PER_MEM
    load.skip_ranks = idle[0]
    await ClockCycles(dut.clk_link_i, 2500)
    load.skip_ranks = set()
    await ClockCycles(dut.clk_link_i, 1500)
    await finish_load(tb, load)

    enabled = power_events(tb, on_since, on_until)
    disabled = power_events(tb, off_since)
    tb.log.info("power events while on %s, after the commit of off %s, %d requests", enabled, disabled,
                load.sent)
    for sc in range(2):
        for rank in range(2):
            for name in ("PDE", "SRE", "ZQ"):
                if not enabled.get((sc, rank, name)):
                    tb.fail(f"no {name} to sc{sc} rank {rank} while power saving and ZQ were on")
    if disabled:
        tb.fail(f"power-down, self-refresh or ZQ calibration after the commit that turned them off: {disabled}")
    tb.finish()
    assert load.sent > 1000


# Scheduling settings

@cocotb.test()
async def scheduling_changes(dut):
    tb, rng, load = await start_bench(dut, 1 / 3)
    shares = {}
    for policy, name in ((1, "open"), (0, "closed"), (2, "idle timeout"), (0, "closed again")):
        await tb.reg_write(REG_PAGE_POLICY, policy | 16 << 8)
        await tb.reg_write(REG_WATERMARK, rng.choice((4 | 12 << 8, 8 | 24 << 8, 16 | 40 << 8)))
        await tb.reg_write(REG_QOS_MAP, rng.choice((0xE4, 0x1B, 0x00, 0xFF)))
        await timed_commit(tb, GROUP_SCHED, label=f"page policy {name}")
        since = tb.tck()
        await ClockCycles(dut.clk_link_i, 1500)
        precharged, total = column_commands(tb, since)
        shares[name] = (precharged, total)
    await finish_load(tb, load)
    tb.log.info("auto-precharge share of column commands per policy: %s", shares)
    tb.finish()
    for name, (precharged, total) in shares.items():
        assert total > 200, f"only {total} column commands under {name} page policy"
    # every request is one 64-byte burst, so closed page puts auto-precharge on each
    for name in ("closed", "closed again"):
        precharged, total = shares[name]
        assert precharged == total, f"{total - precharged} of {total} column commands without " \
                                    f"auto-precharge after the commit of closed page"
    precharged, total = shares["open"]
    assert precharged <= total // 20, f"{precharged} of {total} column commands with auto-precharge " \
                                      f"after the commit of open page"


# Commit while refresh is postponed to its limit

@cocotb.test()
async def commit_refresh_postponed(dut):
    postpone = 2
    tb, rng, load = await start_bench(dut, 1 / 3, page_policy=1, ref_trefi=2400,
                                      ref_ctrl=ref_ctrl(False, postpone, 2))
    await write_timing_set(tb, REG_TIMING_B, TIMING_B)
    device = tb.devices[0]

    # Every bank of sc0 rank 0, two rows each, so that the rank always has a request ready
    # and its refresh is put off until it must issue.
    rows = [rng.randrange(1 << 18) for _ in range(2)]
    load.units = [row << 14 | column << 10 | bank << 8 | group << 5 | sector
                  for row in rows for column in range(16) for bank in range(4) for group in range(8)
                  for sector in (0, 2, 4, 6)]
    commits = [(GROUP_TIMING, 1, TIMING_B), (GROUP_TIMING, 0, TIMING_RESET), (GROUP_REFRESH, True, None),
               (GROUP_REFRESH, False, None)]
    reached = []
    highest = 0
    for group, value, values in commits:
        limit = tb.mem_cycle + 8 * 2400 // TCK_PER_MEM
        while True:
            debt = device.refresh_debt(0, tb.tck())
            highest = max(highest, debt or 0)
            if debt is not None and debt >= postpone:
                break
            if tb.mem_cycle > limit:
                raise TestFailure(f"refresh of sc0 rank 0 never postponed to its limit {postpone} "
                                  f"in eight intervals (highest debt {highest})")
            await FallingEdge(dut.clk_mem_i)
        reached.append((tb.mem_cycle, debt))
        if group == GROUP_TIMING:
            await swap_timing(tb, value, values, f"timing commit at debt {debt}")
        else:
            await change_rate(tb, value, f"rate commit at debt {debt}")
        await ClockCycles(dut.clk_link_i, 2400 // TCK_PER_MEM)
    await finish_load(tb, load)
    tb.log.info("commits at (memory cycle, debt of sc0 rank 0): %s, %d requests", reached, load.sent)
    tb.finish()


# Retirement

def retired_rank_commands(tb, sc, rank, since):
    return [entry for entry in commands_since(tb, sc, since) if entry[2] == rank]


def check_stored_writes(tb, writes, label):
    """Every write that was answered OK holds its data in the device model."""
    model = tb.host.model
    missing = 0
    for request in writes:
        if request.rid in model.retired_answers:
            continue
        for sector in range(request.size // SECTOR_BYTES):
            unit = request.address + sector
            if unit in model.unknown_sectors:
                continue
            expected = model.sector(unit)
            for beat in range(8):
                sc, rank, bank_group, bank, row, column = model.map.locate(unit * SECTOR_BYTES + beat * 4)
                stored = tb.devices[sc].beat(rank, bank_group, bank, row, column) & 0xFFFFFFFF
                if stored != int.from_bytes(expected[beat * 4:beat * 4 + 4], "little"):
                    missing += 1
    if missing:
        tb.fail(f"{label}: {missing} written beats are not in the DRAM")


async def retire(tb, load, sc, rank, label, retired=True, outstanding=True):
    """Commit RETIRE with the rank's bit set or cleared while traffic may reach it."""
    model = tb.host.model
    bit = 2 * sc + rank
    mask = (model.retire_mask | 1 << bit) if retired else (model.retire_mask & ~(1 << bit))
    model.open_window(bit, outstanding)
    await tb.reg_write(REG_RETIRE, mask)
    since = tb.tck()
    result, cycles = await timed_commit(tb, GROUP_RETIRE, label=label)
    model.close_window(bit, retired)
    return since, cycles


async def wait_self_refresh(tb, sc, rank, bound_link, label):
    """A retirement's commit ends once the rank is in self-refresh, so the rank must already
    be there; the wait only bounds how late it is if not."""
    start = tb.link_cycle
    if tb.devices[sc].ranks[rank].power_state != "self-refresh":
        tb.fail(f"{label}: the commit ended before sc{sc} rank {rank} entered self-refresh")
    while tb.devices[sc].ranks[rank].power_state != "self-refresh":
        if tb.link_cycle - start > bound_link:
            raise TestFailure(f"{label}: sc{sc} rank {rank} not in self-refresh {bound_link} link "
                              f"cycles after its retirement")
        await ClockCycles(tb.dut.clk_link_i, 8)
    return tb.link_cycle - start


def check_exit(tb, sc, rank, since, label):
    """SRX, then the exit REFab as the rank's first command, before the return's commit ended."""
    commands = [command[:2] for command in retired_rank_commands(tb, sc, rank, since)]
    names = [name for _, name in commands]
    if "NOP" not in names:
        tb.fail(f"{label}: no SRX to sc{sc} rank {rank} before the commit ended")
        return
    after = names[names.index("NOP") + 1:]
    if not after or after[0] != "REFab":
        tb.fail(f"{label}: the first commands after SRX are {after[:4]}, expected the exit REFab "
                f"before the commit ended")


async def answered_within(tb, rids, bound, label):
    host = tb.host
    start = tb.link_cycle
    pending = set(rids)
    while pending:
        pending = {rid for rid in pending if host.answered_cycle.get(rid, -1) < host.sent_cycle[rid]}
        if pending and tb.link_cycle - start > bound:
            raise TestFailure(f"{label}: {len(pending)} of {len(rids)} requests unanswered after "
                              f"{bound} link cycles, IDs {sorted(pending)[:10]}")
        await ClockCycles(tb.dut.clk_link_i, 16)


ALLOWED_AFTER_RETIRE = {"ACT", "RD", "WR", "PRE", "PREsb", "PREab", "REFab", "REFsb", "SRE"}


@cocotb.test()
async def retire_during_drain(dut):
    sc, rank = 1, 1
    tb, rng, load = await start_bench(dut, 0.0, watermark=8 | 24 << 8)
    host = tb.host
    load.skip_ranks = {2 * sc + rank}

    # reads and enough writes to the rank to pass the high water mark
    writes = [Request(1, host.allocate_rid(), 64, rank_unit(rng, sc, rank), tb.random_data(64))
              for _ in range(40)]
    reads = [Request(0, host.allocate_rid(), 64, rank_unit(rng, sc, rank)) for _ in range(16)]
    device = tb.devices[sc]
    mark = len(device.commands)
    # the reads travel between the writes in the write class, so that every one of them has
    # been admitted once the last write completion is back
    host.send_requests(2, writes[:20] + reads + writes[20:])
    start = tb.link_cycle
    while not (any(name == "WR" and r == rank for _, name, r, _, _ in device.commands[mark:])
               and all(tb.host.answered_cycle.get(request.rid, -1) >= tb.host.sent_cycle[request.rid]
                       for request in writes)):
        if tb.link_cycle - start > 4000:
            raise TestFailure("no write drain to the rank within 4000 link cycles")
        await FallingEdge(dut.clk_mem_i)
    drained_before = sum(1 for _, name, r, _, _ in device.commands[mark:] if name == "WR" and r == rank)

    # every request to the rank has been admitted, so none of them may get status 5
    since, cycles = await retire(tb, load, sc, rank, "retire during drain", outstanding=False)
    slept = await wait_self_refresh(tb, sc, rank, 6000, "retire during drain")
    drained = sum(1 for _, name, r, _, _ in device.commands[mark:] if name == "WR" and r == rank)

    # queued reads are served and later requests get status 5
    await answered_within(tb, [request.rid for request in reads + writes], 8000, "queued requests")
    later = [Request(rng.randrange(2), host.allocate_rid(), 64, rank_unit(rng, sc, rank)) for _ in range(24)]
    for request in later:
        if request.op:
            request.data = tb.random_data(64)
    host.send_requests(2, later)
    await answered_within(tb, [request.rid for request in later], 4000, "requests after the retirement")
    await ClockCycles(dut.clk_link_i, 1000)
    await finish_load(tb, load)

    after = retired_rank_commands(tb, sc, rank, since)
    entry = next((index for index, command in enumerate(after) if command[1] == "SRE"), None)
    wrong = [command[:3] for command in after[:entry] if command[1] not in ALLOWED_AFTER_RETIRE]
    if wrong:
        tb.fail(f"commands to the retiring rank other than drain, refresh and SRE: {wrong[:6]}")
    if entry is not None and len(after) > entry + 1:
        tb.fail(f"commands to the rank in self-refresh: {[command[:3] for command in after[entry + 1:entry + 7]]}")
    check_stored_writes(tb, writes, "writes queued at the retirement")
    tb.log.info("retire during drain: %d of 40 WR issued before the commit, %d by self-refresh, "
                "commit %d memory cycles, self-refresh %d link cycles after it, %d answers of "
                "status 5 in the commit window", drained_before, drained, cycles, slept,
                len(host.model.retired_answers))
    tb.finish()
    assert drained_before < 40, "the drain had finished before the commit"


@cocotb.test()
async def retire_and_return(dut):
    sc, rank = 0, 1
    tb, rng, load = await start_bench(dut, 1 / 3, watermark=8 | 24 << 8)
    host = tb.host
    bit = 2 * sc + rank

    # blocks written before the retirement are read back after the return
    kept = [Request(1, host.allocate_rid(), 64, rank_unit(rng, sc, rank), tb.random_data(64)) for _ in range(16)]
    host.send_requests(2, kept)
    await answered_within(tb, [request.rid for request in kept], 4000, "writes before the retirement")
    await ClockCycles(dut.clk_link_i, 600)

    since, _ = await retire(tb, load, sc, rank, "retire under traffic")
    await wait_self_refresh(tb, sc, rank, 6000, "retire under traffic")
    await ClockCycles(dut.clk_link_i, 1500)
    sleep_tck = tb.tck()

    # A request that gets status 5 now and is admitted after the return would be served,
    # which the model cannot predict, so the load leaves the rank alone around the return.
    load.skip_ranks = {bit}
    await answered_within(tb, [rid for rid, expected in host.model.in_flight.items()
                               if expected.address is not None and tb.rank_bit(expected.address) == bit],
                          4000, "requests to the retired rank")

    back_since, cycles = await retire(tb, load, sc, rank, "return to service", retired=False)
    check_exit(tb, sc, rank, back_since, "return to service")
    load.skip_ranks = set()
    device = tb.devices[sc]
    if device.ranks[rank].power_state != "active":
        tb.fail(f"the commit of the return ended with the rank in {device.ranks[rank].power_state}")

    # the rank serves requests again, and the data written before the retirement is there
    retired_before = len(host.model.retired_answers)
    probe = [Request(0, host.allocate_rid(), 64, request.address) for request in kept]
    probe += [Request(0, host.allocate_rid(), 64, rank_unit(rng, sc, rank)) for _ in range(16)]
    host.send_requests(1, probe)
    await answered_within(tb, [request.rid for request in probe], 6000, "requests after the return")
    await ClockCycles(dut.clk_link_i, 3000)
    await finish_load(tb, load)

    asleep = [command[:3] for command in retired_rank_commands(tb, sc, rank, sleep_tck)
              if command[0] < back_since]
    if asleep:
        tb.fail(f"commands to the retired rank before its return: {asleep[:6]}")
    # IDs are reused, so only answers of status 5 taken since the probes were sent count
    late = set(host.model.retired_answers[retired_before:])
    served = [request.rid for request in probe if request.rid not in late]
    issued = [command for command in retired_rank_commands(tb, sc, rank, back_since) if command[1] in ("RD", "WR")]
    tb.log.info("return to service: commit %d memory cycles, %d probes served, %d column commands "
                "to the rank since", cycles, len(served), len(issued))
    tb.finish()
    assert len(served) == len(probe), f"{len(probe) - len(served)} requests after the return got status 5"
    assert load.sent > 1000


async def return_to_service(tb, sc, rank, label):
    """Commit the rank's return while traffic may reach it. The requests sent before the
    window opens expect status 5, so the COMMIT write waits for their answers."""
    model = tb.host.model
    bit = 2 * sc + rank
    window = model.open_window(bit, outstanding=False)
    earlier = [rid for rid, expected in model.in_flight.items()
               if expected.window is not window and expected.address is not None
               and tb.rank_bit(expected.address) == bit]
    await answered_within(tb, earlier, 4000, f"{label}: requests to the retired rank")
    await tb.reg_write(REG_RETIRE, model.retire_mask & ~(1 << bit))
    since = tb.tck()
    _, cycles = await timed_commit(tb, GROUP_RETIRE, label=label)
    model.close_window(bit, retired=False)
    check_exit(tb, sc, rank, since, label)
    return window, since, cycles


async def send_to_rank(tb, pairs, reads, sent, gap=4):
    """A write and a read of one block in a write-class packet, and a read of another block
    in the read class, over and over. The two classes use their own blocks."""
    host = tb.host
    turn = 0
    while True:
        unit = pairs[turn % len(pairs)]
        if not host.blocked(2, unit // 8, 1):
            packet = [Request(1, host.allocate_rid(), 64, unit, tb.random_data(64)),
                      Request(0, host.allocate_rid(), 64, unit)]
            for outcome in host.send_requests(2, packet):
                sent += [(tb.mem_cycle, expected) for expected in outcome.responses]
        unit = reads[turn % len(reads)]
        if not host.blocked(1, unit // 8, 0):
            for outcome in host.send_requests(1, [Request(0, host.allocate_rid(), 64, unit)]):
                sent += [(tb.mem_cycle, expected) for expected in outcome.responses]
        turn += 1
        await ClockCycles(tb.dut.clk_link_i, gap)


@cocotb.test()
async def return_under_traffic(dut):
    """A retired rank is returned to service while both classes keep sending to it. Each of
    these requests may get status 5 or be served, status 5 only ahead of the served ones of
    its class, and a write answered with status 5 must leave the block as it was. A request
    sent after the commit was seen answered must be served."""
    sc, rank = 1, 0
    bit = 2 * sc + rank
    tb, rng, load = await start_bench(dut, 1 / 3)
    load.outstanding = 48
    host = tb.host
    model = host.model

    # blocks of the rank with known data, written before it is retired
    units = sorted({rank_unit(rng, sc, rank) & ~7 for _ in range(16)})
    pairs, reads = units[:8], units[8:]
    written = [Request(1, host.allocate_rid(), 64, unit, tb.random_data(64)) for unit in units]
    host.send_requests(2, written)
    await answered_within(tb, [request.rid for request in written], 4000, "writes before the retirement")
    await retire(tb, load, sc, rank, "retire")
    await wait_self_refresh(tb, sc, rank, 6000, "retire")
    await ClockCycles(dut.clk_link_i, 500)

    sent = []
    sender = cocotb.start_soon(send_to_rank(tb, pairs, reads, sent))
    await ClockCycles(dut.clk_link_i, 40)
    window, _, _ = await return_to_service(tb, sc, rank, "return under traffic")
    written_at = tb.commit_start
    done_at = tb.mem_cycle
    await ClockCycles(dut.clk_link_i, 200)
    sender.cancel()
    await finish_load(tb, load)

    # the data of every write that executed, and of none that did not
    probe = [Request(0, host.allocate_rid(), 64, unit) for unit in units]
    host.send_requests(1, probe)
    await answered_within(tb, [request.rid for request in probe], 4000, "reads after the return")

    in_window = [(cycle, expected) for cycle, expected in sent if expected.window is window]
    turned_away = sum(1 for cycle, expected in in_window if cycle > written_at and expected.got_retired)
    served = sum(1 for cycle, expected in in_window if cycle < done_at and expected.got_retired is False)
    tb.log.info("return under traffic: %d requests to the rank in the window, %d sent after the COMMIT "
                "write got status 5, %d sent before the answer was seen were served, window counts %s",
                len(in_window), turned_away, served, window.counts)
    tb.finish()
    # the rank stays out of service for T_XS after its SRX, and the answer follows the exit refresh
    assert turned_away > 0, "no request sent after the COMMIT write got status 5"
    assert served > 0, "no request sent before COMMIT_DONE was seen was served"


# Retirement with writes below the low water mark

RESULT_TIMED_OUT = 3
INT_COMMIT_TIMEOUT = 1 << 9
REG_COMMIT_WAIT = 0x01C
COMMIT_WAIT_RESET = 65536


@cocotb.test()
async def retire_writes_below_low_mark(dut):
    """A rank is retired while four writes to it sit below the low water mark and reads to the
    other rank of its sub-channel are always ready. The retirement completes once the writes
    have drained and the rank is in self-refresh, or it times out after the specification's
    65,536 memory cycles with COMMIT_RESULT 3, COMMIT_TIMEOUT and the rank still retired."""
    sc, rank = 0, 1
    bit = 2 * sc + rank
    tb, rng, load = await start_bench(dut, 0.0, watermark=8 | 24 << 8)
    host = tb.host
    load.skip_ranks = {bit}
    await tb.reg_write(REG_INT_ENABLE, INT_COMMIT_DONE | INT_COMMIT_TIMEOUT)
    writes = [Request(1, host.allocate_rid(), 64, rank_unit(rng, sc, rank), tb.random_data(64)) for _ in range(4)]
    host.send_requests(2, writes)
    await answered_within(tb, [request.rid for request in writes], 4000, "writes before the retirement")
    device = tb.devices[sc]
    if sum(1 for _, name, r, _, _ in device.commands if name == "WR" and r == rank):
        tb.log.info("some of the writes drained before the retirement")

    model = host.model
    model.open_window(bit)
    await tb.reg_write(REG_RETIRE, 1 << bit)
    await tb.reg_write(REG_INT_STATUS, INT_COMMIT_DONE | INT_COMMIT_TIMEOUT)
    start = await tb.commit_write(GROUP_RETIRE)
    result = None
    while tb.mem_cycle - start < COMMIT_WAIT_RESET + 4000:
        busy, result = await apb_status(tb)
        if not busy:
            break
        await ClockCycles(dut.pclk_i, 200)
    else:
        await load.stop()
        raise TestFailure(f"retirement not answered {COMMIT_WAIT_RESET + 4000} memory cycles after its COMMIT write")
    cycles = tb.mem_cycle - start
    model.close_window(bit, retired=True)
    status = await tb.reg_read(REG_INT_STATUS)
    drained = sum(1 for _, name, r, _, _ in device.commands if name == "WR" and r == rank)
    tb.log.info("retirement with writes below the low mark: COMMIT_RESULT %d after %d memory cycles, "
                "INT_STATUS %#x, %d of 4 WR issued", result, cycles, status, drained)
    if result == RESULT_APPLIED:
        if device.ranks[rank].power_state != "self-refresh":
            tb.fail("the retirement was answered 1 with the rank not in self-refresh")
        if drained < 4:
            tb.fail(f"the rank entered self-refresh with {4 - drained} writes not issued")
    elif result == RESULT_TIMED_OUT:
        if cycles < COMMIT_WAIT_RESET:
            tb.fail(f"the retirement timed out {cycles} memory cycles after its COMMIT write")
        if status & (INT_COMMIT_DONE | INT_COMMIT_TIMEOUT) != INT_COMMIT_DONE | INT_COMMIT_TIMEOUT:
            tb.fail(f"INT_STATUS {status:#x} after a time-out, expected COMMIT_DONE and COMMIT_TIMEOUT")
    else:
        tb.fail(f"the retirement ended with COMMIT_RESULT {result}")

    # the rank is retired either way, so the reference model expects status 5
    later = [Request(0, host.allocate_rid(), 64, rank_unit(rng, sc, rank)) for _ in range(8)]
    host.send_requests(1, later)
    await answered_within(tb, [request.rid for request in later], 4000, "requests after the retirement")
    await finish_load(tb, load)
    check_stored_writes(tb, writes, "writes queued at the retirement")
    tb.finish()


# Commit time-out

# Set A with T_RFC1 and T_RFC2 at their largest value. With a tREFI a little shorter than that,
# a rank that owes refreshes can never pay them off: every REFab is followed by a due point
# before the next one is allowed, so the debt stays where it was.
TIMING_SLOW_REFRESH = dict(TIMING_RESET, T_RFC1=4095, T_RFC2=4095)
STUCK_TREFI = 4092
STUCK_POSTPONE = 15
# debt of each rank of sub-channel 0 before the commit, so that it cannot reach 0 in the wait
STUCK_DEBT = 4
GROUP_LINK = 1 << 7
# COMMIT_WAIT of the time-out tests, in memory cycles
TIMEOUT_WAIT = 3000


async def wait_debt(tb, sc, debt, limit_cycles):
    """Wait until both ranks of the sub-channel owe at least debt refreshes."""
    device = tb.devices[sc]
    start = tb.mem_cycle
    while True:
        debts = [device.refresh_debt(rank, tb.tck()) for rank in range(2)]
        if None not in debts and min(debts) >= debt:
            return debts
        if tb.mem_cycle - start > limit_cycles:
            raise TestFailure(f"sc{sc} refresh debts {debts} did not reach {debt} in {limit_cycles} "
                              f"memory cycles under load")
        await ClockCycles(tb.dut.clk_mem_i, 16)


async def stuck_bench(dut, sc):
    tb, rng, load = await start_bench(dut, 1 / 3, ref_trefi=STUCK_TREFI,
                                      ref_ctrl=ref_ctrl(False, STUCK_POSTPONE, 0),
                                      watchdog_link_cycles=100000)
    await tb.reg_write(REG_INT_ENABLE, INT_COMMIT_DONE | INT_COMMIT_TIMEOUT)
    await tb.reg_write(REG_COMMIT_WAIT, TIMEOUT_WAIT)
    limit = await tb.reg_read(REG_COMMIT_WAIT)
    if limit != TIMEOUT_WAIT:
        tb.fail(f"COMMIT_WAIT reads {limit} after a write of {TIMEOUT_WAIT}")
    await write_timing_set(tb, REG_TIMING_B, TIMING_SLOW_REFRESH)
    await tb.reg_write(REG_TIMING_SELECT, 1)
    debts = await wait_debt(tb, sc, STUCK_DEBT, 12 * STUCK_TREFI // TCK_PER_MEM)
    tb.log.info("sc%d refresh debts %s before the commit", sc, debts)
    return tb, rng, load


async def commit_until_timeout(tb, groups, sc, label):
    """A commit that swaps sub-channel sc to TIMING_SLOW_REFRESH and then waits on its ranks
    until COMMIT_WAIT runs out. Checks the time-out outcome and returns the memory cycle of
    the answer."""
    dut = tb.dut
    device = tb.devices[sc]
    window = window_cycles(TIMING_RESET, TIMING_SLOW_REFRESH)
    await tb.reg_write(REG_INT_STATUS, INT_COMMIT_DONE | INT_COMMIT_TIMEOUT)
    rises = len(tb.irq_rises)
    start = await tb.commit_write(groups, 1 << sc)
    device.declare_swap(TIMING_SLOW_REFRESH, *swap_range(start))

    # the limit is taken at the COMMIT write and cannot change under a busy commit
    await tb.reg_write(REG_COMMIT_WAIT, 2 * TIMEOUT_WAIT, error=True)
    limit = await tb.reg_read(REG_COMMIT_WAIT)
    if limit != TIMEOUT_WAIT:
        tb.fail(f"{label}: COMMIT_WAIT reads {limit} after a write while the commit was busy")

    lowest = [None, None]
    result = None
    while tb.mem_cycle - start < SWAP_LATEST + window + TIMEOUT_WAIT + 2000:
        for rank in range(2):
            debt = device.refresh_debt(rank, tb.tck())
            if debt is not None and tb.mem_cycle - start > SWAP_LATEST + window:
                lowest[rank] = debt if lowest[rank] is None else min(lowest[rank], debt)
        busy, result = await apb_status(tb)
        if not busy:
            break
        await ClockCycles(dut.pclk_i, 20)
    else:
        raise TestFailure(f"{label}: COMMIT_BUSY still high {TIMEOUT_WAIT + 2000 + window} memory "
                          f"cycles after the COMMIT write")
    device.bound_swap(tb.tck())
    answer = tb.irq_rises[rises] if len(tb.irq_rises) > rises else None
    status = await tb.reg_read(REG_INT_STATUS)
    tb.log.info("%s: COMMIT_RESULT %d, irq_o rose %s memory cycles after the COMMIT write, INT_STATUS "
                "%#x, lowest debts of sc%d in the wait %s", label, result,
                None if answer is None else answer - start, status, sc, lowest)
    if None not in lowest and max(lowest) <= 0:
        raise TestFailure(f"{label}: both ranks paid their refresh debt in the wait (lowest {lowest}), "
                          f"so the stimulus did not hold them")
    if result != RESULT_TIMED_OUT:
        tb.fail(f"{label}: COMMIT_RESULT {result}, expected 3 (timed out)")
    if status & (INT_COMMIT_DONE | INT_COMMIT_TIMEOUT) != INT_COMMIT_DONE | INT_COMMIT_TIMEOUT:
        tb.fail(f"{label}: INT_STATUS {status:#x}, expected COMMIT_DONE and COMMIT_TIMEOUT")
    if answer is None:
        tb.fail(f"{label}: irq_o did not rise for the answer")
    else:
        # the waiting step is applied in the cycle after the window has closed
        earliest = start + SWAP_EARLIEST + window + TIMEOUT_WAIT
        latest = start + SWAP_LATEST + window + 2 + TIMEOUT_WAIT + 4 * REG_CYCLE_MEM
        if not earliest <= answer <= latest:
            tb.fail(f"{label}: answered {answer - start} memory cycles after the COMMIT write, expected "
                    f"{earliest - start} to {latest - start}")
    if not int(dut.irq_o.value):
        tb.fail(f"{label}: irq_o low with COMMIT_DONE and COMMIT_TIMEOUT enabled")
    return answer


async def recover_refresh(tb, sc, label):
    """A commit of set A on sub-channel sc, which lets its ranks pay their refreshes."""
    await tb.reg_write(REG_INT_STATUS, INT_COMMIT_TIMEOUT)
    await tb.reg_write(REG_TIMING_SELECT, 0)
    await timed_commit(tb, GROUP_TIMING, 1 << sc, swap_to=TIMING_RESET, label=label)
    status = await tb.reg_read(REG_INT_STATUS)
    if status & INT_COMMIT_TIMEOUT:
        tb.fail(f"{label}: INT_STATUS.COMMIT_TIMEOUT set by a commit that was applied")


async def wait_until(tb, predicate, bound_cycles, text):
    start = tb.mem_cycle
    while not predicate():
        if tb.mem_cycle - start > bound_cycles:
            raise TestFailure(f"{text} not within {bound_cycles} memory cycles")
        await ClockCycles(tb.dut.clk_mem_i, 16)
    return tb.mem_cycle - start


@cocotb.test()
async def commit_timeout_rate(dut):
    """A commit of set B with tRFC above tREFI, the 2x rate, open page and the retirement of
    rank 1, on sub-channel 0 with both ranks owing refreshes. The rate change cannot pay the
    debt, so the commit times out: set B and the 2x rate stay in force, the page policy and
    the retirement are not applied. A commit of set A then lets the ranks change rate, and a
    datapath reset applies the whole committed copy."""
    sc = 0
    tb, rng, load = await stuck_bench(dut, sc)
    host = tb.host
    await tb.reg_write(REG_REF_CTRL, ref_ctrl(True, STUCK_POSTPONE, 0))
    await tb.reg_write(REG_PAGE_POLICY, 1 | 32 << 8)
    await tb.reg_write(REG_RETIRE, 1 << (2 * sc + 1))
    for device in tb.devices:
        device.mode_change_to = True
    answer = await commit_until_timeout(tb, GROUP_TIMING | GROUP_REFRESH | GROUP_SCHED | GROUP_RETIRE, sc,
                                        "rate commit")
    readback = [await tb.reg_read(address) for address in (REG_REF_CTRL, REG_PAGE_POLICY, REG_RETIRE)]
    if readback != [ref_ctrl(True, STUCK_POSTPONE, 0), 1 | 32 << 8, 1 << (2 * sc + 1)]:
        tb.fail(f"REF_CTRL, PAGE_POLICY and RETIRE read {[hex(value) for value in readback]} after the time-out")

    await recover_refresh(tb, sc, "set A after the time-out")
    device = tb.devices[sc]
    waited = await wait_until(tb, lambda: all(state.mode_2x for state in device.ranks), 20000,
                              "the 2x refresh mode on both ranks of sc0")
    for each in tb.devices:
        each.mode_change_to = None
    tb.log.info("sc0 ranks in the 2x mode %d memory cycles after the commit of set A", waited)

    # closed page and rank 1 of sub-channel 0 in service, because groups 2 and 4 were not applied
    since = tb.tck()
    await ClockCycles(dut.clk_link_i, 2000)
    precharged, total = 0, 0
    rank_one = 0
    for tck, name, rank, _, second in commands_since(tb, sc, since):
        if name in ("RD", "WR"):
            total += 1
            precharged += not second >> 10 & 1
            rank_one += rank == 1
    tb.log.info("after the recovery: %d of %d column commands of sc0 auto-precharged, %d to rank 1",
                precharged, total, rank_one)
    if total < 100 or precharged != total:
        tb.fail(f"{precharged} of {total} column commands of sc0 auto-precharged after the time-out, "
                f"expected closed page")
    if not rank_one:
        tb.fail("no column command to sc0 rank 1 after the time-out, whose retirement was not applied")

    # a datapath reset applies the committed copy, which holds the whole commit
    await load.stop()
    await tb.wait_responses(limit_link_cycles=20000)
    marks = [len(each.commands) for each in tb.devices]
    link_ups = len(tb.link_up_rises)
    await tb.datapath_reset("mem")
    await tb.wait_ready(limit_link_cycles=30000)
    if len(tb.link_up_rises) <= link_ups:
        raise TestFailure("link_up_o did not rise after the reset")
    host.model.retire_mask = 1 << (2 * sc + 1)
    load = Load(tb, rng, 1 / 3).start()
    since = tb.tck()
    await ClockCycles(dut.clk_link_i, 3000)
    await finish_load(tb, load)
    precharged, total = 0, 0
    for tck, name, rank, _, second in commands_since(tb, sc, since):
        if name in ("RD", "WR"):
            total += 1
            precharged += not second >> 10 & 1
    late = [command[:3] for command in tb.devices[sc].commands[marks[sc]:]
            if command[2] == 1 and command[1] in ("ACT", "RD", "WR")]
    modes = dram_modes(tb)
    tb.log.info("after the datapath reset: %d of %d column commands of sc0 auto-precharged, DRAM modes %s, "
                "%d requests", precharged, total, modes, load.sent)
    if late:
        tb.fail(f"column or ACT commands to sc0 rank 1 after the reset, which the committed copy retires: "
                f"{late[:6]}")
    if total < 100 or precharged > total // 20:
        tb.fail(f"{precharged} of {total} column commands of sc0 auto-precharged after the reset, expected "
                f"open page from the committed copy")
    if modes[sc][0] is not True:
        tb.fail(f"sc0 rank 0 in the refresh mode {modes[sc][0]} after the reset, expected the committed 2x")
    tb.finish()


@cocotb.test()
async def commit_timeout_retire(dut):
    """A commit of set B with tRFC above tREFI, the retirement of rank 0 of sub-channel 0 and a
    new DEST_ID, with the rank owing refreshes. The rank cannot pay them before its SRE, so the
    commit times out: set B and the retirement stay in force and the link group is not applied.
    A commit of set A then lets the rank enter self-refresh."""
    sc, rank = 0, 0
    bit = 2 * sc + rank
    tb, rng, load = await stuck_bench(dut, sc)
    host = tb.host
    old_dest = tb.settings.dest_id
    await tb.reg_write(REG_DEST_ID, old_dest ^ 0xFF)
    await tb.reg_write(REG_RETIRE, 1 << bit)
    host.model.open_window(bit)
    answer = await commit_until_timeout(tb, GROUP_TIMING | GROUP_RETIRE | GROUP_LINK, sc, "retirement")
    host.model.close_window(bit, retired=True)
    device = tb.devices[sc]
    if device.ranks[rank].power_state == "self-refresh":
        tb.fail("the retirement timed out with the rank in self-refresh")
    dest = await tb.reg_read(REG_DEST_ID)
    if dest != old_dest ^ 0xFF:
        tb.fail(f"DEST_ID reads {dest:#x} after the time-out, expected the shadow {old_dest ^ 0xFF:#x}")

    # Rank 1 spends all its time on refreshes at its limit under set B, so its queued reads
    # hold up the read class until set A is back.
    await recover_refresh(tb, sc, "set A after the time-out")
    waited = await wait_until(tb, lambda: device.ranks[rank].power_state == "self-refresh", 20000,
                              "self-refresh of the retired rank")
    sleep_tck = tb.tck()

    # the retirement stays in force and the old DEST_ID still applies
    probe = [Request(0, host.allocate_rid(), 64, rank_unit(rng, sc, rank)) for _ in range(8)]
    host.send_requests(1, probe)
    await answered_within(tb, [request.rid for request in probe], 8000, "requests to the retired rank")
    await ClockCycles(dut.clk_link_i, 2000)
    asleep = [command[:3] for command in commands_since(tb, sc, sleep_tck) if command[2] == rank]
    if asleep:
        tb.fail(f"commands to the retired rank in self-refresh: {asleep[:6]}")

    # a return whose wait ends within COMMIT_WAIT is answered applied
    _, _, cycles = await return_to_service(tb, sc, rank, "return within COMMIT_WAIT")
    if cycles >= TIMEOUT_WAIT:
        tb.fail(f"the return took {cycles} memory cycles, not within COMMIT_WAIT {TIMEOUT_WAIT}")
    await ClockCycles(dut.clk_link_i, 1000)
    await finish_load(tb, load)
    tb.log.info("retired rank in self-refresh %d memory cycles after the commit of set A, answer at "
                "memory cycle %d, return answered after %d memory cycles, %d requests", waited, answer,
                cycles, load.sent)
    tb.finish()


# Commit register protocol

async def apb_status(tb):
    status = await tb.reg_read(REG_STATUS)
    return status & STATUS_COMMIT_BUSY, (status >> 4) & 3


@cocotb.test()
async def commit_protocol(dut):
    tb, rng, load = await start_bench(dut, 1 / 3)
    await write_timing_set(tb, REG_TIMING_B, TIMING_B)

    # back to back: the second COMMIT right after the first has ended
    await swap_timing(tb, 1, TIMING_B, "first of two")
    await swap_timing(tb, 0, TIMING_RESET, "second of two")

    # a shadow write while a commit is busy gets PSLVERR and is ignored
    await tb.reg_write(REG_TIMING_SELECT, 1)
    await commit_write_to_b(tb, GROUP_TIMING)
    busy, _ = await apb_status(tb)
    if not busy:
        tb.fail("STATUS.COMMIT_BUSY low right after a COMMIT write under load")
    else:
        await tb.reg_write(REG_WATERMARK, 4 | 12 << 8, error=True)
        await tb.reg_write(REG_COMMIT, GROUP_SCHED | 1 << 31, error=True)
    result, _ = await tb.commit_wait()
    for sc in range(2):
        tb.devices[sc].bound_swap(tb.tck())
    if result != RESULT_APPLIED:
        tb.fail(f"commit with a rejected shadow write ended with result {result}")
    watermark = await tb.reg_read(REG_WATERMARK)
    if watermark != (8 | 24 << 8):
        tb.fail(f"WATERMARK reads {watermark:#x} after a write during a commit")

    # a commit that names no group ends at once and changes nothing
    result, cycles = await timed_commit(tb, 0, label="no group")
    await ClockCycles(dut.clk_link_i, 1000)
    await finish_load(tb, load)
    tb.finish()


# Commit outcomes

def settings_seen(tb, since, label):
    """(set B in force, open page) from the commands since tck since. Under set A the load
    opens some bank exactly T_RCD before its column command, and closed page puts
    auto-precharge on every column command."""
    gaps = [min_gap(tb, sc, since, "ACT", ("RD", "WR")) for sc in range(2)]
    gaps = [gap for gap in gaps if gap is not None]
    precharged, total = column_commands(tb, since)
    if not gaps or total < 100:
        raise TestFailure(f"{label}: too little traffic to tell the settings ({total} column commands)")
    page_open = precharged <= total // 20
    if not page_open and precharged != total:
        tb.fail(f"{label}: {precharged} of {total} column commands auto-precharged, neither open nor "
                f"closed page")
    return min(gaps) >= TIMING_B["T_RCD"], page_open


async def expect_settings(tb, set_b, page_open, label, link_cycles=1200):
    since = tb.tck()
    await ClockCycles(tb.dut.clk_link_i, link_cycles)
    seen = settings_seen(tb, since, label)
    tb.log.info("%s: set %s and %s page in force", label, "B" if seen[0] else "A",
                "open" if seen[1] else "closed")
    if seen != (set_b, page_open):
        tb.fail(f"{label}: set {'B' if seen[0] else 'A'} and {'open' if seen[1] else 'closed'} page in "
                f"force, expected set {'B' if set_b else 'A'} and {'open' if page_open else 'closed'} page")


async def shadow_b_open(tb):
    """Shadow registers of set B and open page, not yet committed."""
    await write_timing_set(tb, REG_TIMING_B, TIMING_B)
    await tb.reg_write(REG_TIMING_SELECT, 1)
    await tb.reg_write(REG_PAGE_POLICY, 1 | 32 << 8)


@cocotb.test()
async def commit_while_busy(dut):
    """A COMMIT write while COMMIT_BUSY is high gets PSLVERR and is ignored, and the commit in
    progress goes on."""
    tb, rng, load = await start_bench(dut, 0.0)
    await shadow_b_open(tb)
    await tb.reg_write(REG_INT_STATUS, INT_COMMIT_DONE)
    await commit_write_to_b(tb, GROUP_TIMING)
    busy, _ = await apb_status(tb)
    if not busy:
        raise TestFailure("STATUS.COMMIT_BUSY low right after a COMMIT write under load")
    await tb.reg_write(REG_COMMIT, GROUP_SCHED | COMMIT_GO, error=True)
    await tb.reg_write(REG_COMMIT, GROUP_TIMING | GROUP_SCHED | COMMIT_GO, error=True)
    result, _ = await tb.commit_wait()
    for device in tb.devices:
        device.bound_swap(tb.tck())
    if result != RESULT_APPLIED:
        tb.fail(f"the commit in progress ended with COMMIT_RESULT {result}, expected 1")
    done = await tb.reg_read(REG_INT_STATUS)
    if not done & INT_COMMIT_DONE:
        tb.fail("INT_STATUS.COMMIT_DONE not set after the commit ended")
    await ClockCycles(dut.clk_link_i, 200)
    # set B from the commit, closed page because the rejected COMMIT of group 2 did nothing
    await expect_settings(tb, True, False, "after a COMMIT write while busy")
    await finish_load(tb, load)
    tb.finish()


@cocotb.test()
async def commit_no_group(dut):
    """A commit that names no group is taken and answered 1 with COMMIT_DONE, and no setting
    changes, though the shadows hold new values."""
    tb, rng, load = await start_bench(dut, 0.0)
    await shadow_b_open(tb)
    result, cycles = await timed_commit(tb, 0, label="no group")
    if cycles > 200:
        tb.fail(f"a commit that names no group took {cycles} memory cycles")
    await expect_settings(tb, False, False, "after a commit of no group")
    # the shadows are untouched, so a commit of both groups then applies them
    await tb.reg_write(REG_INT_STATUS, INT_COMMIT_DONE)
    await swap_timing_and_policy(tb)
    await ClockCycles(dut.clk_link_i, 200)
    await expect_settings(tb, True, True, "after the commit of groups 0 and 2")
    await finish_load(tb, load)
    tb.finish()


async def swap_timing_and_policy(tb):
    result, cycles = await timed_commit(tb, GROUP_TIMING | GROUP_SCHED, swap_to=TIMING_B, label="set B, open page")
    return result


@cocotb.test()
async def commit_go_low(dut):
    """A COMMIT write with GO low has no effect and no error."""
    tb, rng, load = await start_bench(dut, 0.0)
    await shadow_b_open(tb)
    await tb.reg_write(REG_INT_STATUS, INT_COMMIT_DONE)
    await tb.reg_write(REG_COMMIT, GROUP_TIMING | GROUP_SCHED)
    busy, _ = await apb_status(tb)
    if busy:
        tb.fail("STATUS.COMMIT_BUSY high after a COMMIT write with GO low")
    await expect_settings(tb, False, False, "after a COMMIT write with GO low")
    done = await tb.reg_read(REG_INT_STATUS)
    if done & INT_COMMIT_DONE:
        tb.fail("INT_STATUS.COMMIT_DONE set by a COMMIT write with GO low")
    await finish_load(tb, load)
    tb.finish()


@cocotb.test()
async def commit_shadow_write(dut):
    """A shadow write between a COMMIT write and its answer gets PSLVERR and is ignored, and
    the commit applies the shadows as they were at the COMMIT write."""
    tb, rng, load = await start_bench(dut, 0.0)
    await shadow_b_open(tb)
    await commit_write_to_b(tb, GROUP_TIMING | GROUP_SCHED)
    busy, _ = await apb_status(tb)
    if not busy:
        raise TestFailure("STATUS.COMMIT_BUSY low right after a COMMIT write under load")
    await tb.reg_write(REG_PAGE_POLICY, 0 | 32 << 8, error=True)
    await tb.reg_write(REG_TIMING_SELECT, 0, error=True)
    await tb.reg_write(REG_TIMING_B, TIMING_B["T_RCD"] + 10, error=True)
    result, _ = await tb.commit_wait()
    for device in tb.devices:
        device.bound_swap(tb.tck())
    if result != RESULT_APPLIED:
        tb.fail(f"commit with rejected shadow writes ended with COMMIT_RESULT {result}")
    readback = [await tb.reg_read(address) for address in (REG_PAGE_POLICY, REG_TIMING_SELECT, REG_TIMING_B)]
    if readback != [1 | 32 << 8, 1, TIMING_B["T_RCD"]]:
        tb.fail(f"PAGE_POLICY, TIMING_SELECT and T_RCD of set B read {[hex(value) for value in readback]} "
                f"after writes during the commit")
    await ClockCycles(dut.clk_link_i, 200)
    await expect_settings(tb, True, True, "after a commit with rejected shadow writes")
    await finish_load(tb, load)
    tb.finish()


@cocotb.test()
async def commit_register_reset_late(dut):
    """A register reset after the image has settled in the memory domain: the commit is
    applied whole and COMMIT_RESULT reads 1 once it is complete, while the shadows and the
    committed copy are back at their reset values."""
    tb, rng, load = await start_bench(dut, 0.0)
    await shadow_b_open(tb)
    start = await commit_write_to_b(tb, GROUP_TIMING | GROUP_SCHED)
    # two register cycles and three memory cycles to arrive, five to settle, then margin
    while tb.mem_cycle < start + SWAP_LATEST:
        await FallingEdge(dut.clk_mem_i)
    await tb.register_reset()
    result = None
    for _ in range(400):
        busy, result = await apb_status(tb)
        if not busy:
            break
    for device in tb.devices:
        device.bound_swap(tb.tck())
    if result != RESULT_APPLIED:
        tb.fail(f"register reset after the image settled: COMMIT_RESULT {result}, expected 1")
    readback = [await tb.reg_read(address) for address in (REG_PAGE_POLICY, REG_TIMING_SELECT, REG_TIMING_B)]
    if readback != [0 | 32 << 8, 0, TIMING_RESET["T_RCD"]]:
        tb.fail(f"PAGE_POLICY, TIMING_SELECT and T_RCD of set B read {[hex(value) for value in readback]} "
                f"after the register reset")
    await tb.reg_write(REG_INT_ENABLE, INT_COMMIT_DONE)
    await ClockCycles(dut.clk_link_i, 200)
    await expect_settings(tb, True, True, "after a register reset late in a commit")
    await finish_load(tb, load)
    tb.finish()


@cocotb.test()
async def commit_datapath_reset(dut):
    """A memory-domain reset right behind a COMMIT write: the committed copy, which holds the
    commit, is applied whole after the reset and COMMIT_RESULT reads 1."""
    tb, rng, load = await start_bench(dut, 0.0)
    await shadow_b_open(tb)
    start = await commit_write_to_b(tb, GROUP_TIMING | GROUP_SCHED)
    load.running = False
    await ClockCycles(dut.clk_mem_i, 4)
    link_ups = len(tb.link_up_rises)
    await tb.datapath_reset("mem")
    for device in tb.devices:
        device.timing = TIMING_B
    await tb.wait_ready(limit_link_cycles=30000)
    if len(tb.link_up_rises) <= link_ups:
        raise TestFailure("link_up_o did not rise after the reset")
    result = None
    for _ in range(400):
        busy, result = await apb_status(tb)
        if not busy:
            break
    if result != RESULT_APPLIED:
        tb.fail(f"datapath reset during a commit: COMMIT_RESULT {result}, expected 1")
    readback = [await tb.reg_read(address) for address in (REG_PAGE_POLICY, REG_TIMING_SELECT)]
    if readback != [1 | 32 << 8, 1]:
        tb.fail(f"PAGE_POLICY and TIMING_SELECT read {[hex(value) for value in readback]} after the reset")
    load = Load(tb, rng, 0.0).start()
    await ClockCycles(dut.clk_link_i, 400)
    await expect_settings(tb, True, True, "after a datapath reset during a commit")
    await finish_load(tb, load)
    tb.finish()


@cocotb.test()
async def commit_timeout_register_reset(dut):
    """A register reset halfway through the wait of a rate commit that times out. Until the
    answer arrives COMMIT_BUSY reads 1, a COMMIT write gets PSLVERR and shadow writes are
    taken, and the answer then reads 3 at the time the commit would have timed out without
    the reset."""
    sc = 0
    tb, rng, load = await stuck_bench(dut, sc)
    await tb.reg_write(REG_REF_CTRL, ref_ctrl(True, STUCK_POSTPONE, 0))
    for device in tb.devices:
        device.mode_change_to = True
    device = tb.devices[sc]
    window = window_cycles(TIMING_RESET, TIMING_SLOW_REFRESH)
    await tb.reg_write(REG_INT_STATUS, INT_COMMIT_DONE | INT_COMMIT_TIMEOUT)
    start = await tb.commit_write(GROUP_TIMING | GROUP_REFRESH, 1 << sc)
    device.declare_swap(TIMING_SLOW_REFRESH, *swap_range(start))
    while tb.mem_cycle < start + window + TIMEOUT_WAIT // 2:
        await ClockCycles(dut.clk_mem_i, 64)
    device.bound_swap(tb.tck())
    await tb.register_reset()

    # COMMIT_WAIT is back at its reset value, while the commit keeps the limit it started with
    busy, result = await apb_status(tb)
    if not busy:
        tb.fail(f"COMMIT_BUSY low after a register reset in the wait of a commit (COMMIT_RESULT {result})")
    limit = await tb.reg_read(REG_COMMIT_WAIT)
    if limit != COMMIT_WAIT_RESET:
        tb.fail(f"COMMIT_WAIT reads {limit} after a register reset, reset value {COMMIT_WAIT_RESET}")
    await tb.reg_write(REG_WATERMARK, 6 | 20 << 8)
    watermark = await tb.reg_read(REG_WATERMARK)
    if watermark != 6 | 20 << 8:
        tb.fail(f"WATERMARK reads {watermark:#x} after a shadow write while the answer is awaited")
    await tb.reg_write(REG_COMMIT, GROUP_SCHED | COMMIT_GO, error=True)
    while True:
        busy, result = await apb_status(tb)
        if not busy:
            break
        if tb.mem_cycle - start > SWAP_LATEST + window + COMMIT_WAIT_RESET + 2000:
            raise TestFailure("COMMIT_BUSY still high long after the commit should have timed out")
        await ClockCycles(dut.pclk_i, 2)
    cycles = tb.mem_cycle - start
    tb.log.info("answer after the register reset: COMMIT_RESULT %d, %d memory cycles after the COMMIT write",
                result, cycles)
    if result != RESULT_TIMED_OUT:
        tb.fail(f"COMMIT_RESULT {result} after a register reset in the wait, expected 3")
    # the answer is seen by a STATUS read that starts up to six register cycles after it
    latest = SWAP_LATEST + window + 2 + TIMEOUT_WAIT + 4 * REG_CYCLE_MEM + 6 * REG_CYCLE_MEM
    if not SWAP_EARLIEST + window + TIMEOUT_WAIT <= cycles <= latest:
        tb.fail(f"the commit was answered {cycles} memory cycles after its write, expected "
                f"{SWAP_EARLIEST + window + TIMEOUT_WAIT} to {latest} from the COMMIT_WAIT it started with")

    # the shadows are back at set A, so a commit of group 0 lets the ranks change rate
    await tb.reg_write(REG_INT_ENABLE, INT_COMMIT_DONE)
    await tb.reg_write(REG_INT_STATUS, INT_COMMIT_DONE | INT_COMMIT_TIMEOUT)
    await timed_commit(tb, GROUP_TIMING, 1 << sc, swap_to=TIMING_RESET, label="set A after the time-out")
    waited = await wait_until(tb, lambda: all(state.mode_2x for state in device.ranks), 20000,
                              "the 2x refresh mode on both ranks of sc0")
    for each in tb.devices:
        each.mode_change_to = None
    await ClockCycles(dut.clk_link_i, 1000)
    await finish_load(tb, load)
    tb.log.info("sc0 ranks in the 2x mode %d memory cycles after the commit of set A, %d requests", waited,
                load.sent)
    tb.finish()


@cocotb.test()
async def commit_wait_register_reset(dut):
    """A register reset while a commit of a long timing window is being applied. Until its
    answer arrives COMMIT_BUSY reads 1 and COMMIT_WAIT reads its reset value. The register
    domain holds no commit after the reset, so a COMMIT_WAIT write is taken without PSLVERR
    and bounds only later commits. The commit is then answered 1."""
    tb, rng, load = await start_bench(dut, 0.0)
    await write_timing_set(tb, REG_TIMING_B, TIMING_SLOW_REFRESH)
    await tb.reg_write(REG_TIMING_SELECT, 1)
    start = await tb.commit_write(GROUP_TIMING)
    for device in tb.devices:
        device.declare_swap(TIMING_SLOW_REFRESH, *swap_range(start))
    window = window_cycles(TIMING_RESET, TIMING_SLOW_REFRESH)
    while tb.mem_cycle < start + window // 2:
        await ClockCycles(dut.clk_mem_i, 16)
    await tb.register_reset()

    busy, _ = await apb_status(tb)
    limit = await tb.reg_read(REG_COMMIT_WAIT)
    await tb.reg_write(REG_COMMIT_WAIT, TIMEOUT_WAIT)
    after = await tb.reg_read(REG_COMMIT_WAIT)
    still_busy, _ = await apb_status(tb)
    while True:
        busy_now, result = await apb_status(tb)
        if not busy_now:
            break
        if tb.mem_cycle - start > SWAP_LATEST + window + 2000:
            raise TestFailure("COMMIT_BUSY still high long after the window should have closed")
        await ClockCycles(dut.pclk_i, 10)
    for device in tb.devices:
        device.bound_swap(tb.tck())
    tb.log.info("register reset in the window: COMMIT_BUSY %d, COMMIT_WAIT %d and %d after a write, "
                "COMMIT_RESULT %d", busy, limit, after, result)

    # back to set A, which the shadows hold again after the reset
    await tb.reg_write(REG_INT_ENABLE, INT_COMMIT_DONE)
    await timed_commit(tb, GROUP_TIMING, swap_to=TIMING_RESET, label="set A")
    await finish_load(tb, load)
    tb.finish()
    assert busy and still_busy, "COMMIT_BUSY low after a register reset under a commit"
    assert limit == COMMIT_WAIT_RESET, f"COMMIT_WAIT reads {limit} after a register reset"
    assert after == TIMEOUT_WAIT, f"COMMIT_WAIT reads {after} after a write of {TIMEOUT_WAIT} behind a register reset"
    assert result == RESULT_APPLIED, f"COMMIT_RESULT {result} for a commit taken before the register reset"


@cocotb.test()
async def commit_register_reset_in_access(dut):
    """A register reset asserted in the access cycle of a COMMIT write, before the rising edge
    that would complete it. The write never happened: COMMIT_RESULT reads the answer of the
    commit before it, and set A and closed page stay in force."""
    tb, rng, load = await start_bench(dut, 0.0)
    await shadow_b_open(tb)
    busy, before = await apb_status(tb)

    # setup and access cycle driven by hand, so that the reset lands inside the access
    await FallingEdge(dut.pclk_i)
    dut.paddr_i.value = REG_COMMIT
    dut.pwdata_i.value = GROUP_TIMING | GROUP_SCHED | COMMIT_GO
    dut.pwrite_i.value = 1
    dut.psel_i.value = 1
    await FallingEdge(dut.pclk_i)
    dut.penable_i.value = 1
    await Timer(APB_PERIOD_PS // 5, unit="ps")
    if not int(dut.pready_o.value):
        raise TestFailure("pready_o low in the access cycle of the COMMIT write")
    dut.presetn_i.value = 0
    tb.reg_reset = True
    await FallingEdge(dut.pclk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    await ClockCycles(dut.pclk_i, 4)
    await FallingEdge(dut.pclk_i)
    dut.presetn_i.value = 1
    tb.reg_reset = False

    result = None
    for _ in range(400):
        busy, result = await apb_status(tb)
        if not busy:
            break
    tb.log.info("register reset in the access cycle: COMMIT_RESULT %d, %d before the write", result, before)
    if busy:
        tb.fail("COMMIT_BUSY still high after a register reset that cut a COMMIT write")
    elif result != before:
        tb.fail(f"COMMIT_RESULT {result} after a register reset that cut a COMMIT write, expected {before}, "
                f"the answer of the commit before it")
    await tb.reg_write(REG_INT_ENABLE, INT_COMMIT_DONE)
    await expect_settings(tb, False, False, "after a register reset that cut a COMMIT write")
    await finish_load(tb, load)
    tb.finish()


# Every group in one commit, and commits around a datapath reset

REG_CAPACITY, REG_SCRUB_RATE = 0x034, 0x058
GROUP_SCRUB, GROUP_MAP = 1 << 3, 1 << 5
# 32 GB, half of the load's spread of addresses
SMALL_CAPACITY = 0x80000


def above_capacity(rng, capacity, count):
    """64-byte reads at or above a capacity, below the reset capacity."""
    low = capacity * 65536 // 32
    return [Request(0, 0, 64, low + rng.randrange((0x200000 - capacity) * 65536 // 32 // 2) * 2)
            for _ in range(count)]


# Four tCK above the reset CWL. Past 38 a WR's data would meet that of a RD to the other rank
# T_WTR_RANK after it.
CWL_COMMITTED = 38


@cocotb.test()
async def commit_every_group(dut):
    """One commit of every group on both sub-channels under the 2:1 mix: set B, the 2x rate,
    open page with new water marks, a new scrub rate, the retirement of one rank, a smaller
    capacity, a new CWL and a new replay timeout. It is answered 1, after which set B, the 2x
    rate, open page and the retirement are in force while the capacity and the CWL wait for the
    next initialization. A datapath reset then applies the capacity and the CWL as well. The
    device models place WR data at the old CWL until that reset and at the new one after it."""
    sc, rank = 1, 0
    bit = 2 * sc + rank
    tb, rng, load = await start_bench(dut, 1 / 3)
    host = tb.host
    await write_timing_set(tb, REG_TIMING_B, TIMING_B)
    await tb.reg_write(REG_TIMING_SELECT, 1)
    await tb.reg_write(REG_REF_CTRL, ref_ctrl(True, tb.settings.postpone, tb.settings.pullin))
    await tb.reg_write(REG_PAGE_POLICY, 1 | 32 << 8)
    await tb.reg_write(REG_WATERMARK, 4 | 12 << 8)
    await tb.reg_write(REG_SCRUB_RATE, 1024)
    await tb.reg_write(REG_RETIRE, 1 << bit)
    await tb.reg_write(REG_CAPACITY, SMALL_CAPACITY)
    await tb.reg_write(REG_LAT, tb.settings.cl | CWL_COMMITTED << 8)
    await tb.reg_write(REG_LINK_REPLAY_TIMEOUT, 600)
    for device in tb.devices:
        device.mode_change_to = True
    host.model.open_window(bit)
    result, cycles = await timed_commit(tb, 0xFF, swap_to=TIMING_B, label="every group")
    host.model.close_window(bit, retired=True)
    for device in tb.devices:
        device.mode_change_to = None
    modes = dram_modes(tb)
    if tb.devices[sc].ranks[rank].power_state != "self-refresh":
        tb.fail("the commit of every group ended with the retired rank awake")
    if any(mode is False for ranks in modes for mode in ranks):
        tb.fail(f"the commit of every group ended with DRAM refresh modes {modes}")

    # reads above the new capacity are still served, because group 5 waits for a reset
    probes = above_capacity(rng, SMALL_CAPACITY, 8)
    for probe in probes:
        probe.rid = host.allocate_rid()
        while tb.rank_bit(probe.address) == bit:
            probe.address += 2
    host.send_requests(1, probes)
    await expect_settings(tb, True, True, "after the commit of every group", link_cycles=2000)
    await answered_within(tb, [probe.rid for probe in probes], 6000, "reads above the new capacity")

    # the datapath reset applies the capacity, and keeps everything else
    await load.stop()
    await tb.wait_responses(limit_link_cycles=20000)
    for device in tb.devices:
        device.timing = TIMING_B
        device.cwl = CWL_COMMITTED
    tb.settings.cwl = CWL_COMMITTED
    await tb.datapath_reset("mem")
    await tb.wait_ready(limit_link_cycles=30000)
    tb.settings.map.capacity = SMALL_CAPACITY
    if tb.devices[sc].ranks[rank].power_state != "self-refresh":
        tb.fail("the retired rank is awake after the datapath reset")
    probes = above_capacity(rng, SMALL_CAPACITY, 8)
    for probe in probes:
        probe.rid = host.allocate_rid()
    host.send_requests(1, probes)
    load = Load(tb, rng, 1 / 3).start()
    await ClockCycles(dut.clk_link_i, 400)
    await expect_settings(tb, True, True, "after the datapath reset", link_cycles=2000)
    await finish_load(tb, load)
    modes = dram_modes(tb)
    tb.log.info("commit of every group: %d memory cycles, DRAM modes after the reset %s, %d requests",
                cycles, modes, load.sent)
    if any(mode is False for ranks in modes for mode in ranks):
        tb.fail(f"DRAM refresh modes {modes} after the datapath reset, expected the committed 2x")
    tb.finish()


async def answered_commit(tb, label, limit_pclk=40000):
    """Poll STATUS until COMMIT_BUSY falls. Returns (COMMIT_RESULT, INIT_DONE in that read)."""
    waited = 0
    while waited < limit_pclk:
        status = await tb.reg_read(REG_STATUS)
        if not status & STATUS_COMMIT_BUSY:
            return (status >> 4) & 3, bool(status & STATUS_INIT_DONE)
        await ClockCycles(tb.dut.pclk_i, 10)
        waited += 12
    raise TestFailure(f"{label}: COMMIT_BUSY still high {limit_pclk} register cycles on")


@cocotb.test()
async def commit_link_reset(dut):
    """A COMMIT write while rst_link_ni is low, and another right after a memory-domain reset
    has ended, while the initialization table plays. Neither commit is answered before traffic
    has started, each is answered 1, and its settings are in force once the link is up."""
    tb, rng, load = await start_bench(dut, 0.0)
    await shadow_b_open(tb)
    await load.stop()
    await tb.wait_responses(limit_link_cycles=20000)

    # COMMIT while the link reset is held, so the committed copy takes it in at the reset's end
    reset = cocotb.start_soon(tb.datapath_reset("link", cycles=400))
    await ClockCycles(dut.clk_link_i, 20)
    if not tb.link_reset:
        raise TestFailure("rst_link_ni released before the COMMIT write")
    await tb.commit_write(GROUP_TIMING | GROUP_SCHED)
    busy, _ = await apb_status(tb)
    if not tb.link_reset:
        raise TestFailure("rst_link_ni released before the COMMIT write had been seen")
    if not busy:
        tb.fail("STATUS.COMMIT_BUSY low right after a COMMIT write during the link reset")
    for device in tb.devices:
        device.timing = TIMING_B
    await reset
    result, init_done = await answered_commit(tb, "commit during the link reset")
    tb.log.info("commit during the link reset: COMMIT_RESULT %d, INIT_DONE %d at the answer", result, init_done)
    if result != RESULT_APPLIED:
        tb.fail(f"commit during the link reset: COMMIT_RESULT {result}, expected 1")
    if not init_done:
        tb.fail("commit during the link reset answered before the initialization had finished")
    await tb.wait_ready(limit_link_cycles=30000)
    load = Load(tb, rng, 0.0).start()
    await ClockCycles(dut.clk_link_i, 400)
    await expect_settings(tb, True, True, "after a commit during the link reset")
    await load.stop()
    await tb.wait_responses(limit_link_cycles=20000)

    # COMMIT right after a memory reset, before traffic: back to set A and closed page
    await tb.reg_write(REG_TIMING_SELECT, 0)
    await tb.reg_write(REG_PAGE_POLICY, 0 | 32 << 8)
    await tb.datapath_reset("mem")
    start = await tb.commit_write(GROUP_TIMING | GROUP_SCHED)
    if int(dut.link_up_o.value):
        raise TestFailure("the link was up before the COMMIT write, so the case was not reached")
    for device in tb.devices:
        device.declare_swap(TIMING_RESET, start * TCK_PER_MEM, (start + 200000) * TCK_PER_MEM)
    result, init_done = await answered_commit(tb, "commit before traffic")
    for device in tb.devices:
        device.bound_swap(tb.tck())
    cycles = tb.mem_cycle - start
    window = window_cycles(TIMING_RESET, TIMING_B)
    tb.log.info("commit before traffic: COMMIT_RESULT %d, INIT_DONE %d at the answer, %d memory cycles "
                "after the COMMIT write", result, init_done, cycles)
    if result != RESULT_APPLIED:
        tb.fail(f"commit before traffic: COMMIT_RESULT {result}, expected 1")
    if not init_done:
        tb.fail("commit written before traffic answered before the initialization had finished")
    if cycles < SWAP_EARLIEST + window:
        tb.fail(f"commit before traffic answered {cycles} memory cycles after the COMMIT write, before a "
                f"window of {window} cycles could have closed")
    await tb.wait_ready(limit_link_cycles=30000)
    load = Load(tb, rng, 0.0).start()
    await ClockCycles(dut.clk_link_i, 400)
    await expect_settings(tb, False, False, "after a commit before traffic")
    await finish_load(tb, load)
    tb.finish()


# Register reset in the middle of a commit (review R11)

@cocotb.test()
async def commit_register_reset(dut):
    """A timing and a page-policy change in one commit, with a register reset inside it. Both
    apply or neither does, and COMMIT_RESULT says which."""
    tb, rng, load = await start_bench(dut, 0.0)
    trials = []
    # applied is True while set B and open page are in force
    applied = False
    for delay in (0, 1, 2, 3, 5, 8, 12, 20):
        target = not applied
        await write_timing_set(tb, REG_TIMING_B, TIMING_B)
        await tb.reg_write(REG_TIMING_SELECT, int(target))
        await tb.reg_write(REG_PAGE_POLICY, (1 if target else 0) | 32 << 8)
        start = await tb.commit_write(GROUP_TIMING | GROUP_SCHED)
        # until the outcome is known, check only what both sets forbid
        for device in tb.devices:
            device.declare_swap(SHORTER_OF_BOTH, *swap_range(start))
        if delay:
            await ClockCycles(dut.pclk_i, delay)
        await tb.register_reset()
        result = None
        for _ in range(400):
            busy, result = await apb_status(tb)
            if not busy:
                break
        now = tb.tck()
        for device in tb.devices:
            device.bound_swap(now)
            if result == RESULT_APPLIED:
                device.declare_swap(TIMING_B if target else TIMING_RESET, now, now)
            elif result in (RESULT_ABORTED, RESULT_NONE):
                device.declare_swap(TIMING_RESET if target else TIMING_B, now, now)
        await tb.reg_write(REG_INT_ENABLE, INT_COMMIT_DONE)
        since = tb.tck()
        await ClockCycles(dut.clk_link_i, 1200)
        precharged, total = column_commands(tb, since)
        gaps = [min_gap(tb, sc, since, "ACT", ("RD", "WR")) for sc in range(2)]
        gap = min(value for value in gaps if value is not None)
        # under set A the load opens some bank exactly T_RCD before its column command
        set_b = gap >= TIMING_B["T_RCD"]
        page_open = precharged <= total // 20
        if not page_open and precharged != total:
            tb.fail(f"reset {delay}: {precharged} of {total} column commands auto-precharged, "
                    f"neither open nor closed page")
        timing_new = set_b == target
        page_new = page_open == target
        seen = {RESULT_APPLIED: "applied", RESULT_ABORTED: "aborted", RESULT_NONE: "lost"}.get(result, "?")
        trials.append((delay, result, gap, precharged, total))
        tb.log.info("register reset %d into a commit to %s: COMMIT_RESULT %d (%s), ACT to column "
                    "%d tCK, %d of %d column commands auto-precharged", delay,
                    "B, open page" if target else "A, closed page", result, seen, gap, precharged, total)
        if timing_new != page_new:
            tb.fail(f"reset {delay}: the commit was applied in part (timing set {'new' if timing_new else 'old'}, "
                    f"page policy {'new' if page_new else 'old'})")
        if result == RESULT_APPLIED and not (timing_new and page_new):
            tb.fail(f"reset {delay}: COMMIT_RESULT 1 but the settings did not change")
        if result in (RESULT_ABORTED, RESULT_NONE) and (timing_new or page_new):
            tb.fail(f"reset {delay}: COMMIT_RESULT {result} but the settings changed")
        if result not in (RESULT_APPLIED, RESULT_ABORTED, RESULT_NONE):
            tb.fail(f"reset {delay}: COMMIT_RESULT {result}")
        if timing_new == page_new and timing_new:
            applied = target
        for device in tb.devices:
            device.timing = TIMING_B if applied else TIMING_RESET
        # the shadow registers are back at their reset values
        select = await tb.reg_read(REG_TIMING_SELECT)
        if select != 0:
            tb.fail(f"TIMING_SELECT reads {select} after a register reset")
    await finish_load(tb, load)
    tb.log.info("trials (delay, result, ACT to column, auto-precharged, column commands): %s", trials)
    tb.finish()


def min_gap(tb, sc, since, first_name, second_names):
    """Shortest gap from first_name to one of second_names on one bank, in tCK."""
    opened = {}
    best = None
    for tck, name, rank, first, _ in commands_since(tb, sc, since):
        key = (rank, (first >> 8) & 7, (first >> 6) & 3)
        if name == first_name:
            opened[key] = tck
        elif name in second_names and key in opened:
            gap = tck - opened.pop(key)
            best = gap if best is None else min(best, gap)
    return best


# Datapath reset after commits (review R6 and S3)

# the testbench's usual table, which leaves the DRAM in the 1x refresh mode
INIT_WITHOUT_REFRESH_MODE = (
    (INIT_RESET, 0x0, 32),
    (INIT_WAIT, 0x0, 16),
    (INIT_MRW, 0xF, 0x00 << 8 | 0x08),
    (INIT_MRW, 0xF, 0x08 << 8 | 0x11),
    (INIT_MPC, 0xF, 0x05),
    (INIT_WAIT, 0x0, 560),
    (INIT_MPC, 0xF, 0x04),
    (INIT_WAIT, 0x0, 24),
)


async def reset_after_commits(dut, which):
    sc_retired, rank_retired = 1, 0
    tb, rng, load = await start_bench(dut, 1 / 3, ref_trefi=3900, init_table=INIT_WITHOUT_REFRESH_MODE)
    host = tb.host
    await write_timing_set(tb, REG_TIMING_B, TIMING_B)
    await swap_timing(tb, 1, TIMING_B, "timing B")
    await change_rate(tb, True, "rate 2x")
    await retire(tb, load, sc_retired, rank_retired, "retire")
    await wait_self_refresh(tb, sc_retired, rank_retired, 6000, "retire")
    await ClockCycles(dut.clk_link_i, 800)

    # datapath reset in mid-traffic
    load.running = False
    await ClockCycles(dut.clk_link_i, 4)
    marks = [len(device.commands) for device in tb.devices]
    link_ups = len(tb.link_up_rises)
    for device in tb.devices:
        device.timing = TIMING_B
    await tb.datapath_reset(which)
    await tb.wait_ready(limit_link_cycles=30000)
    if len(tb.link_up_rises) <= link_ups:
        raise TestFailure("link_up_o did not rise after the reset")
    up_tck = tb.link_up_rises[link_ups] * TCK_PER_MEM

    # in the setup step after the table: the refresh mode of every rank in service, and
    # self-refresh of the retired rank
    for sc, device in enumerate(tb.devices):
        commands = device.commands[marks[sc]:]
        table_end = max((tck for tck, name, _, _, _ in commands if name == "MPC" and tck < up_tck), default=None)
        traffic = min((tck for tck, name, _, _, _ in commands if name in ("ACT", "RD", "WR")), default=None)
        for rank in range(2):
            retired = (sc, rank) == (sc_retired, rank_retired)
            mine = [command for command in commands if command[2] == rank]
            mode = [tck for tck, name, _, first, second in mine
                    if name == "MRW" and (first >> 5) & 0xFF == REF_MODE_MR and second >> REF_MODE_BIT & 1]
            first_use = min((tck for tck, name, _, _, _ in mine if name in ("ACT", "RD", "WR", "REFab")),
                            default=None)
            entry = [tck for tck, name, _, _, _ in mine if name == "SRE"]
            # the setup step ends before traffic and the link start
            if retired:
                # the SRE may share its memory cycle with the rise of link_up_o
                if not entry or entry[0] >= up_tck + TCK_PER_MEM or (traffic is not None and entry[0] > traffic):
                    tb.fail(f"{which} reset: retired sc{sc} rank {rank} not in self-refresh before the link "
                            f"came up (SRE at {entry[:1]}, link up at tCK {up_tck}, first ACT, RD or WR at "
                            f"{traffic})")
            elif (not mode or mode[0] >= up_tck or (first_use is not None and mode[0] > first_use)
                  or (table_end is not None and mode[0] < table_end)):
                tb.fail(f"{which} reset: sc{sc} rank {rank} refresh mode 2x written at {mode[:1]}, expected "
                        f"after the table (tCK {table_end}) and before the link came up (tCK {up_tck}) and "
                        f"the rank's first ACT, RD, WR or REFab (tCK {first_use})")
    modes = dram_modes(tb)

    # the committed settings are in force and still read back
    select = await tb.reg_read(REG_TIMING_SELECT)
    control = await tb.reg_read(REG_REF_CTRL)
    retired_bits = await tb.reg_read(REG_RETIRE)
    if select != 1 or not control & REF_MODE_2X or retired_bits != 1 << (2 * sc_retired + rank_retired):
        tb.fail(f"{which} reset: TIMING_SELECT {select}, REF_CTRL {control:#x}, RETIRE {retired_bits:#x}")
    load = Load(tb, rng, 1 / 3).start()
    await ClockCycles(dut.clk_link_i, 4000)
    probe = [Request(0, host.allocate_rid(), 64, rank_unit(rng, sc_retired, rank_retired)) for _ in range(8)]
    host.send_requests(1, probe)
    await finish_load(tb, load)
    late = [command[:3] for command in tb.devices[sc_retired].commands[marks[sc_retired]:]
            if command[2] == rank_retired and command[1] in ("ACT", "RD", "WR")]
    if late:
        tb.fail(f"{which} reset: column or ACT commands to the retired rank: {late[:6]}")
    tb.log.info("%s reset: DRAM refresh modes %s before traffic", which, modes)
    tb.finish()


@cocotb.test()
async def mem_reset_after_commits(dut):
    await reset_after_commits(dut, "mem")


@cocotb.test()
async def link_reset_after_commits(dut):
    await reset_after_commits(dut, "link")


@cocotb.test()
async def build_only(dut):
    """Only proves that the build starts."""
    await ClockCycles(dut.clk_mem_i, 2)


RECONFIG_TESTS = ["swap_read_load", "swap_mix_load", "commit_latency", "refresh_rate_load",
                  "scheduling_changes", "commit_refresh_postponed", "retire_during_drain",
                  "retire_and_return", "commit_protocol", "commit_while_busy", "commit_no_group",
                  "commit_go_low", "commit_shadow_write", "commit_register_reset",
                  "commit_register_reset_late", "commit_datapath_reset", "mem_reset_after_commits",
                  "link_reset_after_commits", "power_settings_load", "retire_writes_below_low_mark",
                  "refresh_bank_mode_load", "commit_timeout_rate", "commit_timeout_retire",
                  "commit_timeout_register_reset", "commit_every_group", "commit_link_reset",
                  "commit_register_reset_in_access", "return_under_traffic", "commit_wait_register_reset"]

KNOWN = {}


def cases():
    for name in RECONFIG_TESTS:
        if name in KNOWN:
            yield pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=KNOWN[name]))
        else:
            yield name


@pytest.mark.parametrize("testcase", list(cases()))
@pytest.mark.parametrize("seed", reconfig_seeds())
def test_reconfig(testcase, seed):
    run_top("reconfig", testcase, seed)
