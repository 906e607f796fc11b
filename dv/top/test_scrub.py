"""Patrol scrub: coverage and rate, write-back of corrected data, uncorrectable blocks, host writes."""

import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from lmb_ddr5 import ACT, PRE, RD, WR
from lmb_format import ECC_CLEAN, ECC_UNCORRECTABLE, STATUS_POISONED
from lmb_link_host import Request
from lmb_ref import AddressMap, bursts_of, ecc_decode
from lmb_tb import (REG_ERR_ECC_CE, REG_ERR_ECC_UE, REG_INT_ENABLE, REG_INT_STATUS, REG_RETIRE, TIMING_SLOW,
                    MaintTestbench, Settings)
from lmb_top_common import place, run_top
from test_ecc_random import check_counters, check_scrub, read_back
from test_perf import bank_of, keep_busy
from maint_common import (INIT_TABLE, INT_SCRUB_UE, REG_ERR_SCRUB_CE, REG_ERR_SCRUB_UE, REG_LOG_SCRUB_ADDR,
                          REG_SCRUB_RATE,
                          maint_seeds, report, scrub_log_word, scrub_registers)

# one 64 KB unit: 1,024 blocks of 64 bytes, 256 per rank
CAPACITY_UNITS = 1
SCRUB_BLOCKS = CAPACITY_UNITS * 65536 // 64
FAST_RATE = 4
WALK_RATE = 200


def scrub_testbench(dut, rate=FAST_RATE, retire=0, amap=None, **overrides):
    settings = Settings(map=amap or AddressMap(capacity=CAPACITY_UNITS), init_table=INIT_TABLE,
                        watchdog_link_cycles=250000, **overrides)
    registers = scrub_registers(rate)
    if retire:
        registers.append((REG_RETIRE, retire))
    tb = MaintTestbench(dut, settings, registers=registers)
    for sc in range(2):
        for rank in range(2):
            if retire >> (2 * sc + rank) & 1:
                tb.devices[sc].exempt_ranks.add(rank)
    return tb


def scrub_bursts_of(tb):
    """Every 64-byte block below the capacity as (sc, burst key)."""
    amap = tb.host.model.map
    return [bursts_of(amap, 2 * block, 64)[0][:2] for block in range(SCRUB_BLOCKS)]


def reads_since(tb, tck):
    return [(sc, burst) for sc, device in enumerate(tb.devices) for burst in device.read_log if burst.tck >= tck]


def writes_to(tb, sc, key, since_tck):
    rank, bank_group, bank, row, base, _ = key
    return [burst for burst in tb.devices[sc].write_log
            if burst.tck >= since_tck and (burst.rank, burst.bank_group, burst.bank, burst.row) ==
            (rank, bank_group, bank, row) and burst.base & ~15 == base]


def pass_cycles(rate, blocks=SCRUB_BLOCKS):
    """A bound on one scrub pass in memory cycles. With one scrub in flight a read takes
    its DRAM round trip, about 60 memory cycles, whatever the rate."""
    return blocks * max(rate, 60) * 3 // 2 + 2000


async def wait_scrubbed(tb, targets, since_tck, rate, blocks=SCRUB_BLOCKS):
    """Wait until every (sc, burst key) target has been read since a tCK."""
    pending = set(targets)
    marks = [0, 0]
    for _ in range(pass_cycles(rate, blocks) // 16):
        for sc, device in enumerate(tb.devices):
            for burst in device.read_log[marks[sc]:]:
                if burst.tck >= since_tck:
                    pending.discard((sc, burst.key()))
            marks[sc] = len(device.read_log)
        if not pending:
            return
        await ClockCycles(tb.dut.clk_mem_i, 16)
    raise AssertionError(f"{len(pending)} of {len(targets)} blocks not scrubbed within "
                         f"{pass_cycles(rate, blocks)} memory cycles, first {sorted(pending)[:3]}")


def inject(tb, rng, sc, key, single=1, double=0):
    """Flip bits in distinct beats of one burst: single-bit beats first, then double."""
    rank, bank_group, bank, row, base, _ = key
    columns = rng.sample(range(base, base + 16), single + double)
    for count, column in zip([1] * single + [2] * double, columns):
        tb.devices[sc].inject(rng, rank, bank_group, bank, row, column, count)
    return columns


def stored_outcomes(tb, sc, key):
    rank, bank_group, bank, row, base, _ = key
    return [ecc_decode(tb.devices[sc].beat(rank, bank_group, bank, row, column))[1]
            for column in range(base, base + 16)]


def slow_unit(rng, sc, key):
    """A read on the same rank, in another bank group, so that reads to it queue behind tRC."""
    rank, bank_group = key[0], key[1]
    byte_address = sc << 8 | rank << 9 | (bank_group + 1) % 8 << 10 | rng.randrange(2) << 15 | rng.randrange(4) << 6
    return byte_address // 32


@cocotb.test()
async def scrub_walk(dut):
    # rank 1 of sub-channel 1 is retired, so its 256 blocks must be skipped
    tb = scrub_testbench(dut, retire=1 << 3)
    await tb.bring_up()
    start = tb.tck()
    order = [(sc, key) for sc, key in scrub_bursts_of(tb) if not (sc == 1 and key[0] == 1)]
    await wait_scrubbed(tb, order, start, FAST_RATE, len(order))
    observed = [(sc, burst) for sc, burst in sorted(reads_since(tb, start), key=lambda item: item[1].tck)]
    for sc, burst in observed:
        assert burst.burst16, f"sc{sc}: scrub read at tCK {burst.tck} is not BL16"
    retired = [burst.tck for sc, burst in observed if sc == 1 and burst.rank == 1]
    assert not retired, f"{len(retired)} scrub reads of the retired rank, first at tCK {retired[0]}"
    outside = [(sc, burst.key()) for sc, burst in observed if (sc, burst.key()) not in set(order)]
    assert not outside, f"scrub reads outside the capacity: {outside[:3]}"

    # address order from 0 up to the capacity, then from 0 again
    first = order.index((observed[0][0], observed[0][1].key()))
    for number, (sc, burst) in enumerate(observed):
        want = order[(first + number) % len(order)]
        assert (sc, burst.key()) == want, \
            f"scrub read {number} at tCK {burst.tck} is sc{sc} {burst.key()}, the walk expects sc{want[0]} {want[1]}"

    # a slower rate committed while scrub runs spaces the reads by that many cycles
    await tb.reg_write(REG_SCRUB_RATE, WALK_RATE)
    await tb.commit(1 << 3)
    await ClockCycles(tb.dut.clk_mem_i, 2 * WALK_RATE)
    mark = tb.tck()
    await ClockCycles(tb.dut.clk_mem_i, 40 * WALK_RATE)
    tb.finish()
    times = sorted(burst.tck for sc, burst in reads_since(tb, mark))
    # memory cycles between the RDs, closed page at the reset timing as the rate rule assumes
    gaps = sorted(b // 4 - a // 4 for a, b in zip(times, times[1:]))
    assert len(gaps) >= 20, f"{len(times)} scrub reads in {40 * WALK_RATE} memory cycles at rate {WALK_RATE}"
    median = gaps[len(gaps) // 2]
    report(f"SCRUB_WALK blocks={len(order)} pass_reads={len(observed)} rate={WALK_RATE} median_gap={median} "
           f"shortest_gap={gaps[0]}")
    assert median == WALK_RATE, f"median scrub gap {median} memory cycles, rate {WALK_RATE}"
    assert gaps[0] >= WALK_RATE, f"scrub reads {gaps[0]} memory cycles apart, rate {WALK_RATE}"


@cocotb.test()
async def scrub_correct(dut):
    tb = scrub_testbench(dut)
    await tb.bring_up()
    rng = random.Random(tb.seed + 11)
    targets = rng.sample(scrub_bursts_of(tb), 12)
    start = tb.tck()
    for number, (sc, key) in enumerate(targets):
        inject(tb, rng, sc, key, single=1 + number % 3)
    await wait_scrubbed(tb, targets, start, FAST_RATE)
    await ClockCycles(tb.dut.clk_mem_i, 400)
    for sc, key in targets:
        written = writes_to(tb, sc, key, start)
        assert written, f"sc{sc} {key}: no write-back of a corrected block"
        assert stored_outcomes(tb, sc, key) == [ECC_CLEAN] * 16, f"sc{sc} {key}: still not clean after write-back"
    scrub_ce = await tb.reg_read(REG_ERR_SCRUB_CE)
    scrub_ue = await tb.reg_read(REG_ERR_SCRUB_UE)
    host_ce = await tb.reg_read(REG_ERR_ECC_CE)
    assert scrub_ce == len(targets) and scrub_ue == 0, \
        f"ERR_SCRUB_CE {scrub_ce}, ERR_SCRUB_UE {scrub_ue}, expected one CE event for each of {len(targets)} blocks"
    assert host_ce == 0, f"ERR_ECC_CE {host_ce} without a host read"

    # the host now reads clean data and the host counter stays at 0
    ledger = tb.attach_ledger()
    host = tb.host
    units = sorted({block for block in range(SCRUB_BLOCKS) if bursts_of(host.model.map, 2 * block, 64)[0][:2]
                    in targets})
    host.send_requests(1, [Request(0, host.allocate_rid(), 64, 2 * block) for block in units])
    await tb.wait_responses()
    tb.finish()
    # an event shows at most 64 register cycles after its burst
    await ClockCycles(tb.dut.pclk_i, 64)
    assert await tb.reg_read(REG_ERR_ECC_CE) == 0, "host reads of written-back blocks counted a CE"
    assert ledger.host_ce == [0, 0]


@cocotb.test()
async def scrub_uncorrectable(dut):
    # second review case 1: a correctable and an uncorrectable beat in one burst
    tb = scrub_testbench(dut)
    await tb.bring_up()
    await tb.reg_write(REG_INT_STATUS, 0xFFFFFFFF)
    await tb.reg_write(REG_INT_ENABLE, INT_SCRUB_UE)
    rng = random.Random(tb.seed + 12)
    targets = rng.sample(scrub_bursts_of(tb), 6)
    start = tb.tck()
    for number, (sc, key) in enumerate(targets):
        inject(tb, rng, sc, key, single=1 if number % 2 == 0 else 0, double=1)
    await wait_scrubbed(tb, targets, start, FAST_RATE)
    await ClockCycles(tb.dut.clk_mem_i, 400)
    for sc, key in targets:
        assert not writes_to(tb, sc, key, start), f"sc{sc} {key}: a block with an uncorrectable beat was written"
        assert ECC_UNCORRECTABLE in stored_outcomes(tb, sc, key)
    scrub_ue = await tb.reg_read(REG_ERR_SCRUB_UE)
    scrub_ce = await tb.reg_read(REG_ERR_SCRUB_CE)
    status = await tb.reg_read(REG_INT_STATUS)
    log = await tb.reg_read(REG_LOG_SCRUB_ADDR)
    assert scrub_ue == len(targets), f"ERR_SCRUB_UE {scrub_ue}, {len(targets)} blocks with an uncorrectable beat"
    assert scrub_ce == 0, f"ERR_SCRUB_CE {scrub_ce}, a block with an uncorrectable beat counts only as UE"
    assert status & INT_SCRUB_UE, f"INT_STATUS {status:#x} without SCRUB_UE"
    assert any(level for _, level in tb.irq_changes), "irq_o never rose"
    assert await tb.reg_read(REG_ERR_ECC_UE) == 0, "ERR_ECC_UE counted a scrub event"
    # the log holds the last of them in scrub order
    scrubbed = [(burst.tck, sc, burst) for sc, burst in reads_since(tb, start)
                if (sc, burst.key()) in targets]
    _, sc, burst = max(scrubbed)
    want = scrub_log_word(sc, burst.rank, burst.bank_group, burst.bank, burst.row, True)
    assert log == want, f"LOG_SCRUB_ADDR {log:#010x}, expected {want:#010x}"

    # the host still sees them poisoned
    ledger = tb.attach_ledger()
    host = tb.host
    units = sorted({block for block in range(SCRUB_BLOCKS)
                    if bursts_of(host.model.map, 2 * block, 64)[0][:2] in targets})
    host.send_requests(1, [Request(0, host.allocate_rid(), 64, 2 * block) for block in units])
    await tb.wait_responses()
    tb.finish()
    assert ledger.poisoned == len(targets), f"{ledger.poisoned} poisoned responses, {len(targets)} expected"
    await ClockCycles(tb.dut.pclk_i, 64)
    host_ue = await tb.reg_read(REG_ERR_ECC_UE)
    assert host_ue == ledger.host_ue[0] == ledger.host_ue[1], \
        f"ERR_ECC_UE {host_ue} after the host reads, the model expects {ledger.host_ue}"


@cocotb.test()
async def scrub_pending_write(dut):
    # review R3, on rank 0 of sub-channel 0 alone so that a scrub pass is short
    tb = scrub_testbench(dut, retire=0b1110, watermark=40 | 60 << 8)
    await tb.bring_up()
    rng = random.Random(tb.seed + 13)
    host = tb.host
    amap = host.model.map
    in_service = [block for block in range(SCRUB_BLOCKS) if bursts_of(amap, 2 * block, 64)[0][0] == 0
                  and bursts_of(amap, 2 * block, 64)[0][1][0] == 0]
    blocks = rng.sample(in_service, 8)
    raced = 0
    for number, block in enumerate(blocks):
        sc, key, _ = bursts_of(amap, 2 * block, 64)[0]
        inject(tb, rng, sc, key, single=1)
        since = tb.tck()
        write = Request(1, host.allocate_rid(), 64, 2 * block, tb.random_data(64))
        if number % 2 == 0:
            # the write goes first and stays in its slot behind reads that queue on tRC
            host.send_requests(2, [write])
            host.send_requests(1, [Request(0, host.allocate_rid(), 64, slow_unit(rng, sc, key))
                                   for _ in range(24)])
            await ClockCycles(tb.dut.clk_mem_i, pass_cycles(FAST_RATE, len(in_service)) // 2)
        else:
            # the write follows the scrub read of the block as closely as the host can send it
            await wait_scrubbed(tb, [(sc, key)], since, FAST_RATE, len(in_service))
            host.send_requests(2, [write])
            raced += 1
        await tb.wait_responses()
    await ClockCycles(tb.dut.clk_mem_i, pass_cycles(FAST_RATE, len(in_service)))
    host.send_requests(1, [Request(0, host.allocate_rid(), 256, 8 * (block // 4)) for block in blocks])
    await tb.wait_responses()
    tb.finish()
    report(f"SCRUB_PENDING_WRITE blocks={len(blocks)} raced={raced}")


async def bandwidth_with_scrub(dut, write_share, target, label):
    settings = Settings(response_credits=64, init_table=INIT_TABLE, watchdog_link_cycles=40000)
    tb = MaintTestbench(dut, settings, registers=scrub_registers(None))
    await tb.bring_up()
    rng = random.Random(tb.seed + 14)
    occupancy, upstream = await keep_busy(tb, rng, write_share, 3000)
    await tb.wait_responses()
    tb.finish()
    report(f"BANDWIDTH_SCRUB {label} sc0={occupancy[0]:.3f} sc1={occupancy[1]:.3f} upstream_link={upstream:.3f}")
    assert min(occupancy) >= target, f"{label} occupancy {occupancy} with scrub on, target {target}"


@cocotb.test()
async def scrub_bandwidth_read(dut):
    await bandwidth_with_scrub(dut, 0.0, 0.70, "random_read")


@cocotb.test()
async def scrub_bandwidth_mix(dut):
    await bandwidth_with_scrub(dut, 1 / 3, 0.60, "mix_2_to_1")


# Open page policy

# Four blocks of 64 bytes share a row, the next three 256-byte blocks go to the other ranks,
# and the row changes every 16 blocks. A bank then gets its next row 12 scrub reads after its
# last one, often before a refresh has closed it, so that the walk meets closed banks, row
# hits and row conflicts. The selects that stay 0 below the capacity sit above the row.
OPEN_MAP = {"sc_bit": 8, "rank_bit": 9, "bg_bits": (28, 29, 30), "ba_bits": (31, 32),
            "col_bits": (33, 34, 35, 36), "row_base": 10}
OPEN_PAGE = 1 | 32 << 8
OPEN_RATE = 100
OPEN_READS = 160
# single-bit and double-bit beats of the five blocks with errors of scrub_open_walk
OPEN_ERRORS = ((1, 0), (2, 0), (1, 0), (0, 1), (1, 1))
OPEN_HOST_RATE = 80
OPEN_HOST_CYCLES = 8000
OPEN_HOST_OUTSTANDING = 12
FLIP_GAP = 500
BLOCKS_256 = SCRUB_BLOCKS // 4
# SCRUB_RATE steps of scrub_open_rate, and how early in a period the late commit is written
RATE_FIRST, RATE_SLOW, RATE_FAST, RATE_RESTART = 120, 400, 120, 200
LATE_COMMIT = 56
STOP_CYCLES = 500
GROUP_SCRUB = 1 << 3
# Admission takes the next scrub address this many cycles before the rate allows its RD
TAKE_AHEAD = 18
# A commit of group 3 alone applies 8 to 26 memory cycles after the APB monitor sees its
# COMMIT write (arrival, settling and three skipped groups), and a RD reaches the bus up to
# four cycles after it leaves the scheduler.
APPLY_EARLIEST = 5 + 3
APPLY_LATEST = 3 + 2 * 6 + 3 + 5 + 3 + 4


def open_testbench(dut, rate, page_policy=OPEN_PAGE, **overrides):
    tb = scrub_testbench(dut, rate, amap=AddressMap(capacity=CAPACITY_UNITS, **OPEN_MAP), page_policy=page_policy,
                         **overrides)
    for device in tb.devices:
        device.record_commands = True
    return tb


async def open_bring_up(tb):
    """Bring-up that returns the tCK of its datapath reset, from which the walk starts at 0."""
    await tb.start()
    await tb.program()
    start = tb.tck()
    await tb.wait_ready()
    tb.check_init_sequence()
    return start


def scrub_reads(tb, since, until=None):
    """BL16 RDs of both sub-channels from a tCK on, in time order. The host reads of the
    open-page cases are 32 bytes long and served as BC8, so these are the scrub reads."""
    found = [(burst.tck, sc, burst) for sc, device in enumerate(tb.devices) for burst in device.read_log
             if burst.burst16 and burst.tck >= since and (until is None or burst.tck < until)]
    return [(sc, burst) for _, sc, burst in sorted(found, key=lambda item: item[:2])]


def cycle_of(burst):
    return burst.tck // 4


class BankHistory:
    """ACT, PRE and column commands of every bank, and the tCK of every command per
    sub-channel."""

    def __init__(self, tb):
        self.banks = {}
        self.times = [[], []]
        for sc, device in enumerate(tb.devices):
            for tck, name, rank, first, _ in device.commands:
                if name in (ACT, PRE, RD, WR):
                    self.banks.setdefault((sc, rank) + bank_of(first), []).append((tck, name))
                self.times[sc].append(tck)

    def history(self, sc, burst):
        return self.banks[(sc, burst.rank, burst.bank_group, burst.bank)]

    def previous_column(self, sc, burst):
        earlier = [tck for tck, name in self.history(sc, burst) if name in (RD, WR) and tck < burst.tck]
        return earlier[-1] if earlier else -1

    def access(self, sc, burst, since):
        """hit if the row of the RD was open before tCK since, conflict if another row was
        closed for it after since, closed if its bank was closed."""
        history = self.history(sc, burst)
        opened = max(tck for tck, name in history if name == ACT and tck < burst.tck)
        if opened < since:
            return "hit"
        if any(name == PRE and since <= tck < opened for tck, name in history):
            return "conflict"
        return "closed"

    def quiet(self, sc, since, until):
        """No command on the sub-channel strictly between two tCKs."""
        return not any(since < tck < until for tck in self.times[sc])


class RateTimeline:
    """SCRUB_RATE in force at a memory cycle, from the commits that changed it. None while a
    commit may be landing."""

    def __init__(self, rate):
        self.first = rate
        self.commits = []

    def add(self, written, old, new):
        self.commits.append((written + APPLY_EARLIEST, written + APPLY_LATEST, old, new))

    def at(self, cycle):
        rate = self.first
        for earliest, latest, old, new in self.commits:
            if earliest <= cycle <= latest:
                return None
            if cycle > latest:
                rate = new
        return rate

    def least(self, cycle):
        """The lowest rate that may hold at a cycle."""
        rate = self.at(cycle)
        if rate is not None:
            return rate
        return min(min(old, new) for earliest, latest, old, new in self.commits if earliest <= cycle <= latest)


def check_spacing(reads, history, rates, exact_hits=True):
    """Every scrub RD against the one before it. The gap must be at least the rate in force.
    With scrub alone, a row hit with no other command on its sub-channel in between must
    leave exactly at the rate, because it was ready sooner and waited for the rate. Returns
    the gaps and the differences found."""
    gaps = []
    problems = []
    for (_, first), (sc, second) in zip(reads, reads[1:]):
        gap = cycle_of(second) - cycle_of(first)
        least = rates.least(cycle_of(second))
        rate = rates.at(cycle_of(second))
        kind = history.access(sc, second, first.tck)
        exact = None
        if exact_hits and rate and rates.at(cycle_of(first) + rate - TAKE_AHEAD) == rate and kind == "hit" \
                and history.quiet(sc, first.tck, second.tck):
            exact = rate
        gaps.append((gap, kind, exact))
        if least and gap < least:
            problems.append(f"scrub RD at tCK {second.tck} ({kind}) {gap} memory cycles after the one before, "
                            f"SCRUB_RATE {least}")
        elif exact is not None and gap != exact:
            problems.append(f"scrub RD at tCK {second.tck}, a row hit with nothing else on sc{sc}, {gap} memory "
                            f"cycles after the one before, SCRUB_RATE {exact}")
    return gaps, problems


def check_walk(reads, order, skippable=lambda number, since, until: False):
    """Scrub reads follow the walk from block 0, and a block is left out only if skippable
    says it may be, between the tCKs of the reads around it. Returns the walk numbers read
    and the differences found."""
    index = {place: number for number, place in enumerate(order)}
    numbers = []
    problems = []
    expected = 0
    previous = 0
    for sc, burst in reads:
        number = index.get((sc, burst.key()))
        if number is None or number < expected:
            problems.append(f"scrub read at tCK {burst.tck} of sc{sc} {burst.key()}, walk block "
                            f"{number}, where the walk is at block {expected}")
            break
        left_out = [block for block in range(expected, number) if not skippable(block, previous, burst.tck)]
        if left_out:
            problems.append(f"scrub read at tCK {burst.tck} is walk block {number}, blocks {left_out[:4]} "
                            f"left out without a write slot")
            break
        numbers.append(number)
        expected = number + 1
        previous = burst.tck
    return numbers, problems


def gap_summary(gaps):
    kinds = {kind: sum(1 for _, seen, _ in gaps if seen == kind) for kind in ("hit", "closed", "conflict")}
    exact = sum(1 for _, _, want in gaps if want is not None)
    misses = sorted(gap for gap, kind, _ in gaps if kind != "hit")
    median = misses[len(misses) // 2] if misses else None
    return kinds, exact, median


async def wait_reads(tb, since, count, rate):
    limit = count * (rate + 60) + 4000
    for _ in range(limit // 32):
        if len(scrub_reads(tb, since)) >= count:
            return
        await ClockCycles(tb.dut.clk_mem_i, 32)
    raise AssertionError(f"{len(scrub_reads(tb, since))} of {count} scrub reads within {limit} memory cycles")


async def next_read(tb, since, limit=2000):
    """The next scrub RD, seen in the memory cycle after it reaches the bus."""
    count = len(scrub_reads(tb, since))
    for _ in range(limit):
        await ClockCycles(tb.dut.clk_mem_i, 1)
        reads = scrub_reads(tb, since)
        if len(reads) > count:
            return reads[count][1]
    raise AssertionError(f"no scrub read within {limit} memory cycles")


async def commit_scrub(tb):
    """Commit group 3 and return the memory cycle in which the COMMIT write was seen."""
    written = await tb.commit_write(GROUP_SCRUB)
    result, _ = await tb.commit_wait()
    assert result == 1, f"commit of SCRUB_RATE ended with COMMIT_RESULT {result}"
    return written


async def walk_alone(tb, label):
    """Scrub alone at OPEN_RATE over the open-page map, with errors in five 256-byte blocks
    ahead of the walk. Checks the walk, the spacing, the counters and the write-backs, and
    returns the gap summary, the scrub reads, the bank history and the tCK of the start."""
    start = await open_bring_up(tb)
    rng = random.Random(tb.seed + 15)
    order = scrub_bursts_of(tb)

    # errors ahead of the walk, in five 256-byte blocks. A corrected block is the last of its
    # 256-byte block, so that its write-back slot cannot make the walk skip the next block.
    done = len(scrub_reads(tb, start))
    blocks = rng.sample(range(done // 4 + 2, done // 4 + 18), len(OPEN_ERRORS))
    targets = []
    for (single, double), block in zip(OPEN_ERRORS, blocks):
        corrected = double == 0
        walk_number = 4 * block + (3 if corrected else rng.randrange(4))
        sc, key = order[walk_number]
        inject(tb, rng, sc, key, single=single, double=double)
        targets.append((walk_number, sc, key, corrected))
    await wait_reads(tb, start, max(OPEN_READS, max(number for number, *_ in targets) + 8), OPEN_RATE)
    await ClockCycles(tb.dut.clk_mem_i, 200)
    # an event shows at most 64 register cycles after its burst
    await ClockCycles(tb.dut.pclk_i, 64)
    counters = [await tb.reg_read(address) for address in
                (REG_ERR_SCRUB_CE, REG_ERR_SCRUB_UE, REG_LOG_SCRUB_ADDR, REG_ERR_ECC_CE, REG_ERR_ECC_UE)]
    tb.finish()

    reads = scrub_reads(tb, start)
    chopped = [burst.tck for device in tb.devices for burst in device.read_log
               if burst.tck >= start and not burst.burst16]
    assert not chopped, f"{len(chopped)} BC8 reads with scrub alone, first at tCK {chopped[0]}"
    numbers, problems = check_walk(reads, order)
    history = BankHistory(tb)
    gaps, spacing = check_spacing(reads, history, RateTimeline(OPEN_RATE))
    problems += spacing

    # counters, log and write-back of the five blocks
    read_at = {(sc, burst.key()): burst for sc, burst in reads}
    events = sorted((read_at[(sc, key)].tck, sc, key, corrected) for _, sc, key, corrected in targets
                    if (sc, key) in read_at)
    if len(events) != len(targets):
        problems.append(f"{len(targets) - len(events)} of the blocks with errors were not scrubbed")
    corrected_blocks = sum(1 for *_, corrected in targets if corrected)
    want = [corrected_blocks, len(targets) - corrected_blocks, None, 0, 0]
    if events:
        _, sc, key, corrected = events[-1]
        want[2] = scrub_log_word(sc, key[0], key[1], key[2], key[3], not corrected)
    names = ("ERR_SCRUB_CE", "ERR_SCRUB_UE", "LOG_SCRUB_ADDR", "ERR_ECC_CE", "ERR_ECC_UE")
    for name, seen, expected in zip(names, counters, want):
        if seen != expected:
            problems.append(f"{name} {seen:#x}, expected {expected:#x}" if expected is not None else
                            f"{name} {seen:#x} with no event to log")
    for tck, sc, key, corrected in events:
        written = writes_to(tb, sc, key, tck)
        outcomes = stored_outcomes(tb, sc, key)
        if corrected and (not written or outcomes != [ECC_CLEAN] * 16):
            problems.append(f"sc{sc} {key}: corrected block {'not written back' if not written else 'not clean'}")
        if not corrected and (written or ECC_UNCORRECTABLE not in outcomes):
            problems.append(f"sc{sc} {key}: a block with an uncorrectable beat was written")

    kinds, exact, median = gap_summary(gaps)
    report(f"{label} reads={len(reads)} rate={OPEN_RATE} hits={kinds['hit']} closed={kinds['closed']} "
           f"conflicts={kinds['conflict']} exact_checked={exact} shortest_gap={min(gap for gap, _, _ in gaps)} "
           f"median_miss_gap={median} problems={len(problems)}")
    assert not problems, "; ".join(problems[:6])
    return kinds, exact, reads, history, start


@cocotb.test()
async def scrub_open_walk(dut):
    kinds, exact, reads, _, _ = await walk_alone(open_testbench(dut, OPEN_RATE), "SCRUB_OPEN_WALK")
    assert exact >= 40 and kinds["conflict"] >= 4, \
        f"{exact} row hits held to the rate alone and {kinds['conflict']} row conflicts in {len(reads)} scrub reads"


class NearScrub:
    """Host reads of 32 bytes and writes of every size to the rows around the scrub walk,
    with single-bit errors placed a little ahead of it. Every other 256-byte block with an
    error is kept from host writes, so that its write-back can be checked."""

    def __init__(self, tb, rng, since):
        self.tb = tb
        self.rng = rng
        self.since = since
        self.order = scrub_bursts_of(tb)
        self.index = {place: number for number, place in enumerate(self.order)}
        self.position = 0
        self.written = {}
        self.flipped = {}
        self.flipped_blocks = set()
        self.kept = set()

    def follow(self):
        reads = scrub_reads(self.tb, self.since)
        if reads:
            self.position = self.index.get((reads[-1][0], reads[-1][1].key()), self.position)

    def near(self):
        return (self.position // 4 + self.rng.randrange(-4, 8)) % BLOCKS_256

    def flip(self):
        tb = self.tb
        busy = {expected.address // 8 for expected in tb.host.model.in_flight.values() if expected.address is not None}
        keep = 2 * len(self.kept) <= len(self.flipped_blocks)
        for _ in range(20):
            number = self.position + self.rng.randrange(4, 40)
            block = number // 4
            if number >= len(self.order) or block in self.flipped_blocks or block in busy \
                    or (keep and block in self.written):
                continue
            sc, key = self.order[number]
            inject(tb, self.rng, sc, key, single=1)
            self.flipped[(sc, key)] = tb.tck()
            self.flipped_blocks.add(block)
            if keep:
                self.kept.add(block)
            return

    async def run(self, until):
        tb = self.tb
        rng = self.rng
        host = tb.host
        next_flip = tb.mem_cycle
        while tb.mem_cycle < until:
            self.follow()
            if tb.mem_cycle >= next_flip:
                self.flip()
                next_flip = tb.mem_cycle + FLIP_GAP
            if len(host.outstanding()) >= OPEN_HOST_OUTSTANDING:
                await ClockCycles(tb.dut.clk_link_i, 8)
                continue
            cls = rng.choice((1, 2))
            requests = []
            for _ in range(rng.randint(1, 4)):
                block = self.near()
                if cls == 1 and not host.blocked(1, block, 0):
                    requests.append(Request(0, host.allocate_rid(), 32, block * 8 + rng.randrange(8)))
                elif cls == 2 and block not in self.kept and not host.blocked(2, block, 1):
                    size = rng.choice((32, 64, 128, 256))
                    self.written.setdefault(block, tb.tck())
                    requests.append(Request(1, host.allocate_rid(), size, place(rng, size, block),
                                            tb.random_data(size)))
            if requests:
                host.send_requests(cls, requests)
            await ClockCycles(tb.dut.clk_link_i, rng.randint(8, 40))


async def host_beside(tb, label, rate=OPEN_HOST_RATE):
    """NearScrub traffic for OPEN_HOST_CYCLES beside scrub at the rate, then scrub stopped
    and every written block read back. Checks every response with the reference model, the
    walk with the blocks it may leave out, the spacing, the write-back of corrected blocks
    kept from host writes and the counters. Returns the row access kinds of host and scrub
    reads, the number of write-backs checked and the host CE count."""
    start = await open_bring_up(tb)
    ledger = tb.attach_ledger()
    rng = random.Random(tb.seed + 16)
    traffic = NearScrub(tb, rng, start)
    await traffic.run(tb.mem_cycle + OPEN_HOST_CYCLES)
    await tb.wait_responses()

    # scrub stops, so that the read-back meets no scrub read and the counters settle
    await tb.reg_write(REG_SCRUB_RATE, 0)
    stopped = await commit_scrub(tb)
    await ClockCycles(tb.dut.clk_mem_i, 400)
    until = (stopped + APPLY_EARLIEST) * 4
    reads = scrub_reads(tb, start, until)
    order = traffic.order
    history = BankHistory(tb)

    # A block is left out of the walk only behind a write slot, that is, a host write to its
    # 256-byte block or the write-back of a corrected block of it, sent before the next scrub
    # read, whose slot was freed by a WR after the scrub read before.
    corrected = {}
    for sc, burst in reads:
        if ledger.scrub_kind(burst) == "ce":
            corrected.setdefault(traffic.index.get((sc, burst.key()), -4) // 4, burst.tck)

    def skippable(number, after, before):
        block = number // 4
        opened = min(traffic.written.get(block, before), corrected.get(block, before))
        sc, key = order[4 * block]
        return opened < before and any(burst.tck >= after and (burst.rank, burst.bank_group, burst.bank, burst.row)
                                       == key[:4] and burst.base & ~63 == key[4] & ~63
                                       for burst in tb.devices[sc].write_log)

    numbers, problems = check_walk(reads, order, skippable)
    # host requests go first, so a scrub read may wait longer than the rate alone asks
    gaps, spacing = check_spacing(reads, history, RateTimeline(rate), exact_hits=False)
    problems += spacing

    # row hits and conflicts of host and scrub reads, against the bank's previous column command
    host_reads = [(sc, burst) for sc, device in enumerate(tb.devices) for burst in device.read_log
                  if start <= burst.tck < until and not burst.burst16]
    kinds = {}
    for owner, group in (("host", host_reads), ("scrub", reads)):
        for sc, burst in group:
            kind = history.access(sc, burst, history.previous_column(sc, burst))
            kinds[(owner, kind)] = kinds.get((owner, kind), 0) + 1

    # write-back of the corrected blocks that no host write reached
    checked = 0
    for sc, burst in reads:
        place_key = (sc, burst.key())
        flipped = traffic.flipped.get(place_key)
        if flipped is None or flipped > burst.tck or traffic.index.get(place_key, -4) // 4 not in traffic.kept:
            continue
        checked += 1
        if ledger.scrub_kind(burst) != "ce":
            problems.append(f"sc{sc} {burst.key()}: scrub read after the flip at tCK {flipped} saw no corrected beat")
        elif not writes_to(tb, sc, burst.key(), burst.tck) or stored_outcomes(tb, sc, burst.key()) != [ECC_CLEAN] * 16:
            problems.append(f"sc{sc} {burst.key()}: corrected block with no host write not written back clean")

    # every block the host wrote is read back whole
    await read_back(tb, sorted(traffic.written))
    tb.finish()
    host_ce, host_ue = await check_counters(tb, ledger)
    scrub_ce, scrub_ue, scrub_problems = await check_scrub(tb, ledger)
    problems += scrub_problems
    report(f"{label} responses={tb.host.responses} written_blocks={len(traffic.written)} "
           f"scrub_reads={len(reads)} skipped={numbers[-1] + 1 - len(numbers) if numbers else 0} rate={rate} "
           f"shortest_gap={min(gap for gap, _, _ in gaps)} exact_gaps={sum(1 for gap, _, _ in gaps if gap == rate)} "
           + " ".join(f"{owner}_{kind}={count}" for (owner, kind), count in sorted(kinds.items()))
           + f" host_ce={host_ce} scrub_ce={scrub_ce} written_back_checked={checked} problems={len(problems)}")
    assert not problems, "; ".join(problems[:6])
    return kinds, checked, host_ce


def check_host_beside(tb, kinds, checked, host_ce):
    for owner in ("host", "scrub"):
        for kind in ("hit", "conflict"):
            assert kinds.get((owner, kind), 0) > 0, f"no {owner} read was a row {kind}"
    assert checked >= 2, f"{checked} corrected blocks kept from host writes were scrubbed"
    assert tb.ledger.checked_beats > 0 and host_ce > 0, "no host read met a corrected beat"


@cocotb.test()
async def scrub_open_host(dut):
    tb = open_testbench(dut, OPEN_HOST_RATE)
    check_host_beside(tb, *await host_beside(tb, "SCRUB_OPEN_HOST"))


@cocotb.test()
async def scrub_open_rate(dut):
    tb = open_testbench(dut, RATE_FIRST)
    start = await open_bring_up(tb)
    rates = RateTimeline(RATE_FIRST)
    problems = []
    await wait_reads(tb, start, len(scrub_reads(tb, start)) + 3, RATE_FIRST)

    # a slower rate, committed late in a period so that it lands close to the next take
    await tb.reg_write(REG_SCRUB_RATE, RATE_SLOW)
    before_slow = await next_read(tb, start)
    await ClockCycles(tb.dut.clk_mem_i, max(1, cycle_of(before_slow) + RATE_FIRST - LATE_COMMIT - tb.mem_cycle))
    written = await commit_scrub(tb)
    rates.add(written, RATE_FIRST, RATE_SLOW)
    assert written + APPLY_LATEST < cycle_of(before_slow) + RATE_FIRST, \
        f"the slower rate was committed in memory cycle {written}, too late before the RD due in " \
        f"{cycle_of(before_slow) + RATE_FIRST}"
    await wait_reads(tb, start, len(scrub_reads(tb, start)) + 3, RATE_SLOW)

    # a faster rate, committed right after a scrub RD, applies to the take in waiting
    await tb.reg_write(REG_SCRUB_RATE, RATE_FAST)
    before_fast = await next_read(tb, start)
    written = await commit_scrub(tb)
    rates.add(written, RATE_SLOW, RATE_FAST)
    assert written + APPLY_LATEST < cycle_of(before_fast) + RATE_FAST - TAKE_AHEAD, \
        f"the faster rate was committed in memory cycle {written}, after the take it should bring forward"
    await wait_reads(tb, start, len(scrub_reads(tb, start)) + 6, RATE_FAST)

    # rate 0 right after a scrub RD: no further scrub read
    await tb.reg_write(REG_SCRUB_RATE, 0)
    before_stop = await next_read(tb, start)
    written = await commit_scrub(tb)
    rates.add(written, RATE_FAST, 0)
    assert written + APPLY_LATEST < cycle_of(before_stop) + RATE_FAST - TAKE_AHEAD, \
        f"rate 0 was committed in memory cycle {written}, after the next take"
    await ClockCycles(tb.dut.clk_mem_i, STOP_CYCLES)
    stopped = len(scrub_reads(tb, start))
    late = [burst.tck for _, burst in scrub_reads(tb, before_stop.tck + 1)]
    if late:
        problems.append(f"{len(late)} scrub reads after a commit of rate 0, first at tCK {late[0]}")

    # a non-zero rate again: the address on offer goes first, without a new wait
    await tb.reg_write(REG_SCRUB_RATE, RATE_RESTART)
    written = await commit_scrub(tb)
    rates.add(written, 0, RATE_RESTART)
    await wait_reads(tb, start, stopped + 6, RATE_RESTART)
    tb.finish()

    reads = scrub_reads(tb, start)
    order = scrub_bursts_of(tb)
    problems += check_walk(reads, order)[1]
    history = BankHistory(tb)
    gaps, spacing = check_spacing(reads, history, rates)
    problems += spacing
    times = [burst.tck for _, burst in reads]
    position = {tck: number for number, tck in enumerate(times)}

    def following(burst):
        number = position[burst.tck]
        return reads[number + 1][1] if number + 1 < len(reads) else None

    after_slow, after_fast = following(before_slow), following(before_fast)
    restarted = next((burst for _, burst in reads if burst.tck > before_stop.tck), None)
    slow_gap = cycle_of(after_slow) - cycle_of(before_slow)
    fast_gap = cycle_of(after_fast) - cycle_of(before_fast)
    if slow_gap < RATE_SLOW:
        problems.append(f"the first scrub RD after the slower rate came {slow_gap} memory cycles after the one "
                        f"before, SCRUB_RATE {RATE_SLOW}")
    if not RATE_FAST <= fast_gap < RATE_SLOW - TAKE_AHEAD:
        problems.append(f"the first scrub RD after the faster rate came {fast_gap} memory cycles after the one "
                        f"before, expected {RATE_FAST} or more and less than {RATE_SLOW - TAKE_AHEAD}")
    restart_cycles = None
    if restarted is None:
        problems.append("no scrub read after the rate was made non-zero again")
    else:
        restart_cycles = cycle_of(restarted) - written
        if restart_cycles >= APPLY_LATEST + RATE_RESTART - TAKE_AHEAD:
            problems.append(f"the first scrub RD after the restart came {restart_cycles} memory cycles after the "
                            f"COMMIT write, a new wait of SCRUB_RATE {RATE_RESTART}")
    kinds, exact, median = gap_summary(gaps)
    report(f"SCRUB_OPEN_RATE reads={len(reads)} slow_gap={slow_gap} fast_gap={fast_gap} "
           f"restart_cycles={restart_cycles} hits={kinds['hit']} conflicts={kinds['conflict']} "
           f"exact_checked={exact} problems={len(problems)}")
    assert not problems, "; ".join(problems[:6])
    assert exact >= 8, f"{exact} row hits held to the rate alone in {len(reads)} scrub reads"


# Idle-timeout page policy and a slower timing set

# In the walk a row stays open 160 memory cycles after its last command, longer than the
# rate, so the scrub reads of one row hit it. Its bank comes round again twelve scrub reads
# later, long after the idle time, and must then be closed. Beside the host the idle time of
# 70 cycles lies between the rate and the rate less the take ahead, so that the precharge can
# come while a scrub read of the open row waits for the rate.
IDLE_WALK_TIMEOUT = 160
IDLE_HOST_TIMEOUT = 70
PAGE_CLOSED = 0
PAGE_IDLE = 2
# The slower set of test_data with T_RFC1 and T_XS of a larger die, and CL 40 and CWL 38
TIMING_SLOWER = dict(TIMING_SLOW, T_RFC1=902, T_XS=924)
SLOW_SETTINGS = {"timing": TIMING_SLOWER, "cl": 40, "cwl": 38}


def idle_page(timeout):
    return PAGE_IDLE | timeout << 8


def idle_gaps(history, since):
    """Memory cycles from the last ACT, RD or WR of a bank to each PRE of it from a tCK on."""
    gaps = []
    for commands in history.banks.values():
        last = None
        for tck, name in commands:
            if name == PRE:
                if last is not None and tck >= since:
                    gaps.append((tck // 4 - last // 4, tck))
                last = None
            else:
                last = tck
    return sorted(gaps)


@cocotb.test()
async def scrub_idle_walk(dut):
    tb = open_testbench(dut, OPEN_RATE, idle_page(IDLE_WALK_TIMEOUT))
    kinds, exact, reads, history, start = await walk_alone(tb, "SCRUB_IDLE_WALK")
    gaps = idle_gaps(history, start)
    early = [(gap, tck) for gap, tck in gaps if gap < IDLE_WALK_TIMEOUT]
    report(f"SCRUB_IDLE_PRECHARGE timeout={IDLE_WALK_TIMEOUT} precharges={len(gaps)} "
           f"shortest_idle={gaps[0][0] if gaps else None} longest_idle={gaps[-1][0] if gaps else None}")
    assert not early, f"{len(early)} PRE less than {IDLE_WALK_TIMEOUT} idle memory cycles after the bank's " \
                      f"last command with scrub alone, first {early[0][0]} cycles at tCK {early[0][1]}"
    assert kinds["conflict"] == 0, \
        f"{kinds['conflict']} scrub reads found another row open, although the walk comes back to a bank " \
        f"long after its idle time of {IDLE_WALK_TIMEOUT} cycles"
    assert exact >= 40 and kinds["closed"] >= 20 and len(gaps) >= 20, \
        f"{exact} row hits held to the rate alone, {kinds['closed']} reads of closed banks and {len(gaps)} " \
        f"idle precharges in {len(reads)} scrub reads"


@cocotb.test()
async def scrub_idle_host(dut):
    tb = open_testbench(dut, OPEN_HOST_RATE, idle_page(IDLE_HOST_TIMEOUT))
    check_host_beside(tb, *await host_beside(tb, "SCRUB_IDLE_HOST"))


@cocotb.test()
async def scrub_closed_host(dut):
    # The closed policy precharges after a request unless a queued one hits its row, so row
    # hits and conflicts are not required here.
    tb = open_testbench(dut, OPEN_HOST_RATE, PAGE_CLOSED)
    _, checked, host_ce = await host_beside(tb, "SCRUB_CLOSED_HOST")
    assert checked >= 2, f"{checked} corrected blocks kept from host writes were scrubbed"
    assert tb.ledger.checked_beats > 0 and host_ce > 0, "no host read met a corrected beat"


@cocotb.test()
async def scrub_slow_walk(dut):
    kinds, exact, reads, _, _ = await walk_alone(open_testbench(dut, OPEN_RATE, **SLOW_SETTINGS), "SCRUB_SLOW_WALK")
    assert exact >= 40 and kinds["conflict"] >= 4, \
        f"{exact} row hits held to the rate alone and {kinds['conflict']} row conflicts in {len(reads)} scrub reads"


@cocotb.test()
async def scrub_slow_host(dut):
    tb = open_testbench(dut, OPEN_HOST_RATE, **SLOW_SETTINGS)
    check_host_beside(tb, *await host_beside(tb, "SCRUB_SLOW_HOST"))


TESTS = {"scrub_walk": "scrub_walk", "scrub_correct": "scrub_correct",
         "scrub_uncorrectable": "scrub_uncorrectable", "scrub_pending_write": "scrub_pending_write",
         "scrub_bandwidth_read": "scrub_bandwidth", "scrub_bandwidth_mix": "scrub_bandwidth",
         "scrub_open_walk": "scrub_open_walk", "scrub_open_host": "scrub_open_host",
         "scrub_open_rate": "scrub_open_rate", "scrub_idle_walk": "scrub_idle_walk",
         "scrub_idle_host": "scrub_idle_host", "scrub_closed_host": "scrub_closed_host",
         "scrub_slow_walk": "scrub_slow_walk",
         "scrub_slow_host": "scrub_slow_host"}


# tests that fail on the block as it is, with the reason seen
FAILING = {}


def cases():
    for name, key in TESTS.items():
        for seed in maint_seeds(key):
            marks = [pytest.mark.xfail(strict=True, reason=FAILING[name])] if name in FAILING else []
            yield pytest.param(name, seed, marks=marks)


@pytest.mark.parametrize("testcase,seed", list(cases()))
def test_scrub(testcase, seed):
    run_top("scrub", testcase, seed)
