"""Corner cases of the bank hold, the refresh limits and the scrub rate."""

import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

from lmb_ddr5 import ACT, MRW, PRE, RD, REF_MODE_MR, REFAB, TIMING_NAMES, TIMING_RESET, WR
from lmb_link_host import Request
from lmb_tb import (REG_PAGE_POLICY, REG_REF_CTRL, REG_TIMING_B, REG_TIMING_SELECT, REG_WATERMARK,
                    MaintTestbench, Settings, TestFailure)
from lmb_top_common import place, run_top, seeds
from maint_common import INIT_TABLE, REG_SCRUB_RATE, ref_ctrl, scrub_registers
from test_perf import act_row, bank_of
from test_reconfig import TIMING_B, swap_range, window_cycles
from test_scrub import next_read, scrub_reads

SEED_FILE = "mend_sched_seeds.txt"

GROUP_TIMING, GROUP_REFRESH, GROUP_SCHED, GROUP_SCRUB = 1 << 0, 1 << 1, 1 << 2, 1 << 3
TCK_PER_MEM = 4


def bank_unit(amap, sc, rank, bank_group, bank, row, rng):
    """A 64-byte aligned request address in 32-byte units in one row of one bank, at a random
    column, through the address map."""
    byte = sc << amap.sc_bit | rank << amap.rank_bit | row << amap.row_base | rng.randrange(4) << 6
    for index, bit in enumerate(amap.bg_bits):
        byte |= (bank_group >> index & 1) << bit
    for index, bit in enumerate(amap.ba_bits):
        byte |= (bank >> index & 1) << bit
    for bit in amap.col_bits:
        byte |= rng.randrange(2) << bit
    assert amap.locate(byte)[:5] == (sc, rank, bank_group, bank, row), f"address {byte:#x} is off its bank"
    return byte >> 5


def recording(tb):
    for device in tb.devices:
        device.record_commands = True
    return tb


async def commit_swap(tb, groups, values):
    """COMMIT write of a timing-set swap with other groups on both sub-channels, declared to the
    device models, and its answer. Returns the memory cycle in which the write was seen."""
    written = await tb.commit_write(groups)
    for device in tb.devices:
        device.declare_swap(values, *swap_range(written))
    result, _ = await tb.commit_wait()
    for device in tb.devices:
        device.bound_swap((tb.mem_cycle + 1) * TCK_PER_MEM)
    if result != 1:
        raise TestFailure(f"commit of groups {groups:#x} written in memory cycle {written} ended with "
                          f"COMMIT_RESULT {result}, expected 1")
    return written


# Water marks that meet, with T_RCD above T_RAS

MARKS_TIMING = dict(TIMING_RESET, T_RCD=80, T_RAS=71, T_RC=107)
MARKS_WATERMARK = 8 | 8 << 8
MARKS_ROUNDS = 20
MARKS_ROUND_GAP = 50
MARKS_OTHER_ROW_ROUNDS = MARKS_ROUNDS // 2
# The 60 requests need a few hundred memory cycles on one bank, a refresh included
MARKS_WAIT = 10000
MARKS_WRITE_WAIT = 2000
MARKS_HISTORY = 2000
POLICIES = {"closed": 0, "open": 1, "idle": 2 | 32 << 8}


def bank_commands(tb, sc, rank, bank_group, bank, since_tck):
    return [(tck, name, second) for tck, name, command_rank, first, second in tb.devices[sc].commands
            if tck >= since_tck and command_rank == rank and name in (ACT, PRE, RD, WR)
            and bank_of(first) == (bank_group, bank)]


async def meeting_marks(dut, policy, watermark=MARKS_WATERMARK):
    """The rounds under one page policy, with WATERMARK left at its reset value if watermark
    is None."""
    settings = Settings(init_table=INIT_TABLE, watchdog_link_cycles=80000)
    tb = recording(MaintTestbench(dut, settings))
    await tb.bring_up()
    host = tb.host
    amap = settings.map
    rng = random.Random(tb.seed + 3000)

    for name in ("T_RCD", "T_RAS", "T_RC"):
        await tb.reg_write(REG_TIMING_B + 4 * TIMING_NAMES.index(name), MARKS_TIMING[name])
    await tb.reg_write(REG_TIMING_SELECT, 1)
    if watermark is not None:
        await tb.reg_write(REG_WATERMARK, watermark)
    await tb.reg_write(REG_SCRUB_RATE, 0)
    await tb.reg_write(REG_PAGE_POLICY, POLICIES[policy])
    await commit_swap(tb, GROUP_TIMING | GROUP_SCHED | GROUP_SCRUB, MARKS_TIMING)

    sc, rank, bank_group, bank = rng.randrange(2), 0, rng.randrange(8), rng.randrange(4)
    place_text = f"sc{sc} r{rank} bg{bank_group} ba{bank}"
    start_tck = tb.tck()
    other_rounds = set(rng.sample(range(MARKS_ROUNDS), MARKS_OTHER_ROW_ROUNDS))
    sent = []
    for number in range(MARKS_ROUNDS):
        while True:
            row = rng.randrange(1 << 18)
            unit = bank_unit(amap, sc, rank, bank_group, bank, row, rng)
            if not host.blocked(2, unit // 8, 1):
                break
        write = Request(1, host.allocate_rid(), 64, unit, tb.random_data(64))
        read = Request(0, host.allocate_rid(), 64, unit)
        if rng.random() < 0.5:
            host.send_requests(2, [write, read])
        else:
            # a read-class read of the block waits for the write's completion, as the host must
            host.send_requests(2, [write])
            waited = 0
            while write.rid not in host.answered_cycle:
                if waited > MARKS_WRITE_WAIT:
                    raise TestFailure(f"round {number}: no completion of the write to {place_text} row {row} "
                                      f"within {MARKS_WRITE_WAIT} memory cycles")
                await ClockCycles(dut.clk_mem_i, 4)
                waited += 4
            host.send_requests(1, [read])
        sent += [(write.rid, "write", row), (read.rid, "read", row)]
        if number in other_rounds:
            for _ in range(16):
                other = rng.randrange(1 << 18)
                other_unit = bank_unit(amap, sc, rank, bank_group, bank, other, rng)
                cls = rng.choice((1, 2))
                if other != row and not host.blocked(cls, other_unit // 8, 0):
                    break
            else:
                raise TestFailure(f"round {number}: no free block of another row of {place_text}")
            other_read = Request(0, host.allocate_rid(), 64, other_unit)
            host.send_requests(cls, [other_read])
            sent.append((other_read.rid, "other-row read", other))
        await ClockCycles(dut.clk_mem_i, rng.randint(0, MARKS_ROUND_GAP))

    last_sent = tb.mem_cycle
    while host.outstanding() and tb.mem_cycle - last_sent < MARKS_WAIT:
        await ClockCycles(dut.clk_mem_i, 16)
    missing = [(rid, kind, row) for rid, kind, row in sent if rid in host.model.in_flight]
    if missing:
        recent = bank_commands(tb, sc, rank, bank_group, bank, tb.tck() - MARKS_HISTORY * TCK_PER_MEM)
        counts = {name: sum(1 for _, seen, _ in recent if seen == name) for name in (ACT, PRE, RD, WR)}
        rows = sorted({act_row(second) for _, name, second in recent if name == ACT})
        served = bank_commands(tb, sc, rank, bank_group, bank, start_tck)
        total = {name: sum(1 for _, seen, _ in served if seen == name) for name in (ACT, PRE, RD, WR)}
        raise TestFailure(
            f"{len(missing)} of {len(sent)} requests to {place_text} unanswered {MARKS_WAIT} memory cycles after "
            f"the last round, first (ID, kind, row) {missing[:6]}. In the last {MARKS_HISTORY} memory cycles the "
            f"bank got {counts[ACT]} ACT, {counts[PRE]} PRE, {counts[RD]} RD and {counts[WR]} WR, ACT rows R17:R4 "
            f"{rows[:6]}. Since the commit it got {total[ACT]} ACT, {total[PRE]} PRE, {total[RD]} RD and "
            f"{total[WR]} WR, the last in tCK {served[-1][0] if served else None}, and the last round was sent in "
            f"tCK {last_sent * TCK_PER_MEM}")
    served = bank_commands(tb, sc, rank, bank_group, bank, start_tck)
    marks = "at reset" if watermark is None else f"{watermark:#06x}"
    tb.log.info("meeting marks, %s page, WATERMARK %s, %s: %d requests answered, bank got %d ACT and %d "
                "column commands", policy, marks, place_text, len(sent),
                sum(1 for _, name, _ in served if name == ACT), sum(1 for _, name, _ in served if name in (RD, WR)))
    tb.finish()


@cocotb.test()
async def meeting_marks_closed(dut):
    await meeting_marks(dut, "closed")


@cocotb.test()
async def meeting_marks_open(dut):
    await meeting_marks(dut, "open")


@cocotb.test()
async def meeting_marks_idle(dut):
    await meeting_marks(dut, "idle")


# POSTPONE lowered below a rank's debt

DEBT_TREFI = 2000
DEBT_OLD_POSTPONE = 6
DEBT_NEW_POSTPONE = 1
DEBT_PULLIN = 4
DEBT_AT_COMMIT = 5
DEBT_REACH_INTERVALS = 14
DEBT_AFTER_INTERVALS = 8
# due points that must be held to the new limit alone after the debt came down
DEBT_CHECKED_AFTER = 4
DEBT_OUTSTANDING = 112
# The testbench's slack for the block's own start of the refresh count (test plan, Decisions)
COUNT_SLACK = TIMING_RESET["T_MRD"] + 256
# Back to back refreshes: the commit's arrival and a closing PREab before the first, the
# issue pipeline between the others
FIRST_REFRESH_TCK = 800 + TIMING_RESET["T_RFC1"]
REFRESH_GAP_SLACK = 200


class RankLoad:
    """64-byte reads to random banks and rows of one rank, kept in flight until stopped."""

    def __init__(self, tb, rng, sc, rank):
        self.tb, self.rng, self.sc, self.rank = tb, rng, sc, rank
        self.running = True

    async def run(self):
        tb, host, amap = self.tb, self.tb.host, self.tb.settings.map
        while self.running:
            if len(host.outstanding()) < DEBT_OUTSTANDING:
                reads = []
                for _ in range(8):
                    unit = bank_unit(amap, self.sc, self.rank, self.rng.randrange(8), self.rng.randrange(4),
                                     self.rng.randrange(1 << 18), self.rng)
                    if not host.blocked(1, unit // 8, 0):
                        reads.append(Request(0, host.allocate_rid(), 64, unit))
                if reads:
                    host.send_requests(1, reads)
            await ClockCycles(tb.dut.clk_link_i, 4)


class RefreshCount:
    """Due points and REFab of one rank as the command bus shows them. Traffic starts after the
    setup step's MR4 writes, so the count starts from the memory cycle of the last one up to
    COUNT_SLACK tCK later, and a rule holds if some start in that range satisfies it."""

    def __init__(self, tb, sc, rank, interval):
        self.tb, self.sc, self.rank, self.interval = tb, sc, rank, interval
        self.offset = rank * (interval // 2)
        # commands since DRAM RESET_n last went low, that is, of the last initialization
        since = tb.dram_reset_low_since * TCK_PER_MEM
        writes = []
        for device in tb.devices:
            commands = [entry for entry in device.commands if entry[0] >= since]
            traffic = [tck for tck, name, *_ in commands if name in (ACT, RD, WR, REFAB)]
            first = min(traffic) if traffic else None
            writes += [tck for tck, name, _, command, _ in commands
                       if name == MRW and command >> 5 & 0xFF == REF_MODE_MR and (first is None or tck < first)]
        if not writes:
            raise TestFailure("no MR4 write of the setup step before traffic")
        self.earliest = max(writes) // TCK_PER_MEM * TCK_PER_MEM
        self.starts = range(self.earliest, self.earliest + COUNT_SLACK + 1, TCK_PER_MEM)
        self.read = 0
        self.times = []
        self.since = since

    def refreshes(self, until_tck=None):
        commands = self.tb.devices[self.sc].commands
        self.times += [tck for tck, name, rank, *_ in commands[self.read:]
                       if name == REFAB and rank == self.rank and tck >= self.since]
        self.read = len(commands)
        return [tck for tck in self.times if until_tck is None or tck <= until_tck]

    def due(self, start, tck):
        return max(0, (tck - start - self.offset) // self.interval)

    def debt(self, start, tck, refreshes):
        return self.due(start, tck) - sum(1 for time in refreshes if time <= tck)

    def least_debt(self, tck):
        """The debt under the latest start, which counts the fewest due points."""
        return self.debt(self.starts[-1], tck, self.refreshes(tck))

    def lowered(self, start, commit_tck, end_tck, old, new, pullin):
        """The rule of a commit that lowers POSTPONE, under one start of the count: at
        every due point the debt is at most the larger of old and new POSTPONE + 1 until it is
        down to the new POSTPONE, and at most the new POSTPONE + 1 from then on. Returns the
        tCK at which it came down, the due points held to the new limit and the problems."""
        refreshes = self.refreshes(end_tck)
        down = next((tck for tck in [commit_tck] + [time for time in refreshes if time >= commit_tck]
                     if self.debt(start, tck, refreshes) <= new), None)
        problems = []
        checked = 0
        number = 1
        while start + self.offset + number * self.interval <= end_tck:
            point = start + self.offset + number * self.interval
            held = self.debt(start, point, refreshes)
            limit = max(old, new) + 1 if down is None or point < down else new + 1
            checked += down is not None and point >= down
            if held > limit:
                problems.append(f"debt {held} at the due point in tCK {point}, limit {limit}")
            number += 1
        for time in refreshes:
            if self.debt(start, time, refreshes) < -pullin:
                problems.append(f"debt {self.debt(start, time, refreshes)} after the REFab in tCK {time}, "
                                f"pull-in limit {pullin}")
        return down, checked, problems


@cocotb.test()
async def postpone_lowered(dut):
    old_ctrl = ref_ctrl(postpone=DEBT_OLD_POSTPONE, pullin=DEBT_PULLIN)
    settings = Settings(init_table=INIT_TABLE, ref_trefi=DEBT_TREFI, ref_ctrl=old_ctrl, response_credits=64,
                        watchdog_link_cycles=120000)
    tb = recording(MaintTestbench(dut, settings, registers=scrub_registers(0)))
    await tb.bring_up()
    rng = random.Random(tb.seed + 3100)
    sc, rank = rng.randrange(2), rng.randrange(2)
    count = RefreshCount(tb, sc, rank, DEBT_TREFI)
    load = RankLoad(tb, rng, sc, rank)
    cocotb.start_soon(load.run())

    # The lower limit waits in the shadow register, so that the COMMIT write alone follows the
    # due point that brings the debt to DEBT_AT_COMMIT
    await tb.reg_write(REG_REF_CTRL, ref_ctrl(postpone=DEBT_NEW_POSTPONE, pullin=DEBT_PULLIN))
    limit = tb.mem_cycle + DEBT_REACH_INTERVALS * DEBT_TREFI // TCK_PER_MEM
    highest = None
    while True:
        debt = count.least_debt(tb.tck())
        highest = debt if highest is None else max(highest, debt)
        if debt >= DEBT_AT_COMMIT:
            break
        if tb.mem_cycle > limit:
            raise TestFailure(f"sc{sc} r{rank} under load never owed {DEBT_AT_COMMIT} refreshes in "
                              f"{DEBT_REACH_INTERVALS} intervals (highest debt {highest}, count from tCK "
                              f"{count.starts[-1]}, REFab at tCK {count.refreshes()[:16]})")
        await FallingEdge(dut.clk_mem_i)
    written = await tb.commit_write(GROUP_REFRESH)
    commit_tck = written * TCK_PER_MEM
    result, _ = await tb.commit_wait()
    if result != 1:
        raise TestFailure(f"commit of POSTPONE {DEBT_NEW_POSTPONE} ended with COMMIT_RESULT {result}")

    await ClockCycles(dut.clk_mem_i, DEBT_AFTER_INTERVALS * DEBT_TREFI // TCK_PER_MEM)
    load.running = False
    end_tck = tb.tck()
    await tb.wait_responses()
    tb.finish()

    outcomes = {start: count.lowered(start, commit_tck, end_tck, DEBT_OLD_POSTPONE, DEBT_NEW_POSTPONE, DEBT_PULLIN)
                for start in count.starts}
    good = [start for start, (down, checked, problems) in outcomes.items()
            if down is not None and checked >= DEBT_CHECKED_AFTER and not problems]
    chosen = good[-1] if good else count.starts[-1]
    down, checked, problems = outcomes[chosen]
    refreshes = count.refreshes(end_tck)
    judged = (end_tck - chosen - count.offset) // count.interval
    tb.log.info("sc%d r%d: COMMIT write at tCK %d with debt %d, down to %d at tCK %s, REFab at %s", sc, rank,
                commit_tck, debt, DEBT_NEW_POSTPONE, down, [time for time in refreshes if time >= commit_tck][:12])
    tb.log.info("postpone lowered: %d due points judged, %d of them held to the new limit, %d REFab judged "
                "against the pull-in limit, %d starts of the count keep the rule", judged, checked,
                len(refreshes), len(good))
    assert good, (f"sc{sc} r{rank}, POSTPONE {DEBT_OLD_POSTPONE} lowered to {DEBT_NEW_POSTPONE} at debt {debt}: no "
                  f"start of the refresh count from tCK {count.starts[0]} to {count.starts[-1]} keeps the rule. "
                  f"Under the latest, the debt came down at tCK {down}, {checked} due points were held to the new "
                  f"limit after it (at least {DEBT_CHECKED_AFTER} needed), problems: {'; '.join(problems[:4])}")

    # the debt above the new limit is paid at once, one REFab as soon as the last allows
    paying = [time for time in refreshes if commit_tck <= time <= down]
    assert paying and paying[0] - commit_tck <= FIRST_REFRESH_TCK, \
        f"first REFab of sc{sc} r{rank} {paying[0] - commit_tck if paying else None} tCK after the COMMIT write, " \
        f"at most {FIRST_REFRESH_TCK}"
    spaced = [(later - earlier, later) for earlier, later in zip(paying, paying[1:])
              if later - earlier > TIMING_RESET["T_RFC1"] + REFRESH_GAP_SLACK]
    assert not spaced, f"REFab of sc{sc} r{rank} paying the debt not back to back: (gap, tCK) {spaced[:4]}"


# Scrub rate raised with a timing-set swap

SCRUB_BEFORE = 48
SCRUB_AFTER = 755
SCRUB_TRIALS = SCRUB_BEFORE
# every this many trials the first scrub RD after the raised rate is awaited before the rate
# goes back, so that a gap of SCRUB_AFTER shows at the ports
SCRUB_HOLD_EVERY = 4
SCRUB_HOST_OUTSTANDING = 12
SCRUB_HOST_BLOCKS = 1 << 14
# A commit reaches the memory domain at most two register cycles and three memory cycles after
# the COMMIT write, which the APB monitor sees up to half a register cycle early. The timing
# window opens seven cycles after the arrival and closes W later, groups 1 and 2 are skipped
# in a cycle each and group 3 is applied in the next. A RD reaches the bus up to four memory
# cycles after it leaves the scheduler.
REG_CYCLE_MEM = 6


def rate_step_range(written, window):
    return written + 7 + window + 2, written + 3 + 2 * REG_CYCLE_MEM + 3 + 7 + window + 3 + 1 + 4


class RateSteps:
    """The SCRUB_RATE that may hold when a scrub RD is on the bus, from the commits' ranges."""

    def __init__(self, rate):
        self.first = rate
        self.steps = []

    def add(self, earliest, latest, new):
        self.steps.append((earliest, latest, new))

    def possible(self, cycle):
        rates = {self.first}
        for earliest, latest, new in self.steps:
            if cycle > latest:
                rates = {new}
            elif cycle >= earliest:
                rates.add(new)
        return rates


async def host_traffic(tb, rng, state):
    """32-byte host reads in both classes, served as BC8, and writes of every size, so that
    every BL16 RD on the bus is a scrub read."""
    host = tb.host
    while state["running"]:
        if len(host.outstanding()) >= SCRUB_HOST_OUTSTANDING:
            await ClockCycles(tb.dut.clk_link_i, 8)
            continue
        cls = rng.choice((1, 2))
        requests = []
        for _ in range(rng.randint(1, 4)):
            block = rng.randrange(SCRUB_HOST_BLOCKS)
            if cls == 2 and rng.random() < 0.5:
                if not host.blocked(2, block, 1):
                    size = rng.choice((32, 64, 128, 256))
                    requests.append(Request(1, host.allocate_rid(), size, place(rng, size, block),
                                            tb.random_data(size)))
            elif not host.blocked(cls, block, 0):
                requests.append(Request(0, host.allocate_rid(), 32, block * 8 + rng.randrange(8)))
        if requests:
            host.send_requests(cls, requests)
        await ClockCycles(tb.dut.clk_link_i, rng.randint(8, 40))


async def set_scrub(tb, select, rate):
    await tb.reg_write(REG_TIMING_SELECT, select)
    await tb.reg_write(REG_SCRUB_RATE, rate)


@cocotb.test()
async def scrub_rate_raised(dut):
    settings = Settings(init_table=INIT_TABLE, watchdog_link_cycles=400000)
    tb = recording(MaintTestbench(dut, settings, registers=scrub_registers(SCRUB_BEFORE)))
    await tb.bring_up()
    for name in TIMING_NAMES:
        await tb.reg_write(REG_TIMING_B + 4 * TIMING_NAMES.index(name), TIMING_B[name])
    window = window_cycles(TIMING_RESET, TIMING_B)
    start = tb.tck()
    rng = random.Random(tb.seed + 3200)
    state = {"running": True}
    cocotb.start_soon(host_traffic(tb, rng, state))
    rates = RateSteps(SCRUB_BEFORE)
    steps = []

    for trial in range(SCRUB_TRIALS):
        offset = trial % SCRUB_BEFORE
        await set_scrub(tb, 1, SCRUB_AFTER)
        await next_read(tb, start)
        await ClockCycles(dut.clk_mem_i, offset + 1)
        written = await commit_swap(tb, GROUP_TIMING | GROUP_SCRUB, TIMING_B)
        earliest, latest = rate_step_range(written, window)
        rates.add(earliest, latest, SCRUB_AFTER)
        steps.append((trial, offset, earliest, latest))
        tb.log.info("trial %d: COMMIT write %d memory cycles after a scrub RD, rate step in memory cycles %d "
                    "to %d", trial, offset + 1, earliest, latest)
        if trial % SCRUB_HOLD_EVERY == 0:
            waited = 0
            while not any(burst.tck // TCK_PER_MEM > latest for _, burst in scrub_reads(tb, latest * TCK_PER_MEM)):
                if waited > SCRUB_AFTER + 400:
                    raise TestFailure(f"trial {trial}: no scrub RD within {SCRUB_AFTER + 400} memory cycles of "
                                      f"the raised rate")
                await ClockCycles(dut.clk_mem_i, 8)
                waited += 8
        await set_scrub(tb, 0, SCRUB_BEFORE)
        written = await commit_swap(tb, GROUP_TIMING | GROUP_SCRUB, TIMING_RESET)
        earliest, latest = rate_step_range(written, window)
        rates.add(earliest, latest, SCRUB_BEFORE)
    await next_read(tb, start)
    state["running"] = False
    await tb.wait_responses()
    tb.finish()

    reads = scrub_reads(tb, start)
    problems = []
    decided_after = 0
    for (_, first), (sc, second) in zip(reads, reads[1:]):
        gap = second.tck // TCK_PER_MEM - first.tck // TCK_PER_MEM
        possible = rates.possible(second.tck // TCK_PER_MEM)
        decided_after += possible == {SCRUB_AFTER}
        if gap < min(possible):
            problems.append(f"scrub RD of sc{sc} at tCK {second.tck} {gap} memory cycles after the one before, "
                            f"SCRUB_RATE {'/'.join(str(rate) for rate in sorted(possible))} in force")
    around = sum(1 for _, _, earliest, latest in steps
                 if any(earliest <= burst.tck // TCK_PER_MEM <= latest for _, burst in reads))
    tb.log.info("scrub rate raised: %d trials, %d scrub RDs, %d held to %d alone, %d trials with a scrub RD "
                "inside the range of the rate step", len(steps), len(reads), decided_after, SCRUB_AFTER, around)
    assert not problems, f"{len(problems)} scrub RDs closer than the rate: " + "; ".join(problems[:6])
    assert decided_after >= SCRUB_TRIALS // SCRUB_HOLD_EVERY, \
        f"{decided_after} scrub RDs came where only SCRUB_RATE {SCRUB_AFTER} can hold, fewer than the " \
        f"{SCRUB_TRIALS // SCRUB_HOLD_EVERY} trials that waited for one"


CASES = ["meeting_marks_closed", "meeting_marks_open", "meeting_marks_idle", "postpone_lowered",
         "scrub_rate_raised"]

# tests that fail on the block as it is, with the reason seen
FAILING = {}


def cases():
    for name in CASES:
        for seed in seeds(name, SEED_FILE):
            marks = [pytest.mark.xfail(strict=True, reason=FAILING[name])] if name in FAILING else []
            yield pytest.param(name, seed, marks=marks)


@pytest.mark.parametrize("testcase,seed", list(cases()))
def test_mend_sched(testcase, seed):
    run_top("mend_sched", testcase, seed)
