"""Changes of the refresh mode under traffic, with 2x refresh intervals close to T_RFC."""

import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from lmb_ddr5 import ACT, MRW, NOP, REF_MODE_MR, REFAB, REFSB
from lmb_link_host import Request
from lmb_tb import REG_REF_CTRL, REG_STATUS, STATUS_COMMIT_BUSY, MaintTestbench, Settings, TestFailure, bits
from lmb_top_common import run_top, seeds
from maint_common import INIT_TABLE, rank_unit, ref_ctrl, scrub_registers, send_random

SEED_FILE = "mend_refresh_seeds.txt"
# seeds of each test that make test runs, the first of its line in the seed file
CI_SEEDS = 6

GROUP_REFRESH = 1 << 1
TCK_PER_MEM = 4
RANKS = [(sc, rank) for sc in range(2) for rank in range(2)]

# Memory cycles of offer and issue per refresh or MRW (interface specification, Refresh mode),
# from the COMMIT write to the commit applied in the memory domain, and from the last MRW to
# the answer seen in STATUS, a few register cycles of crossing and one poll of two register
# cycles and a read
ISSUE = 10
TAKE = 60
ANSWER = 300
# memory cycles without a due point that an idle commit leaves for the COMMIT write
IDLE_AHEAD = 60
# most refreshes of step 2 a case may need; a setup that needs more is refused, not judged
STEP_TWO_MOST = 40
# tCK of the three memory cycles before a due point that hold an extra refresh or the MRW
DUE_GUARD = 3 * TCK_PER_MEM


def cycles_of(tck):
    return -(-tck // TCK_PER_MEM)


class Traffic:
    """Random reads and writes kept outstanding on some ranks until stopped. The outstanding
    limit counts every request of the host, or with own only those of these ranks."""

    def __init__(self, tb, rng, ranks, outstanding=40, write_share=0.5, own=False):
        self.tb, self.rng, self.ranks = tb, rng, list(ranks)
        self.outstanding, self.write_share, self.own = outstanding, write_share, own
        self.running = True
        self.task = cocotb.start_soon(self.run())

    def waiting(self):
        host = self.tb.host
        if not self.own:
            return len(host.outstanding())
        # a block of the default address map has the sub-channel in bit 0 and the rank in bit 1
        blocks = [host.request_block.get(rid) for rid in host.outstanding()]
        return sum(1 for block in blocks if block is not None and (block & 1, block >> 1 & 1) in self.ranks)

    async def run(self):
        while self.running:
            if self.waiting() < self.outstanding:
                send_random(self.tb, self.rng, 6, self.ranks, (32, 64, 128), self.write_share)
            await ClockCycles(self.tb.dut.clk_link_i, 8)

    async def stop(self):
        self.running = False
        await self.task


def full_load(tb, rng, ranks=RANKS):
    return Traffic(tb, rng, ranks, outstanding=100, write_share=0.3)


def rank_load(tb, rng, key):
    """A quarter of the full load on one rank. Ranks that are held keep their share and no
    more, because a sub-channel whose read queue of 64 fills with held requests stops
    admission for every rank."""
    return Traffic(tb, rng, [key], outstanding=25, write_share=0.3, own=True)


def mode_bench(dut, trefi, same_bank, postpone, pullin):
    settings = Settings(init_table=INIT_TABLE, ref_trefi=trefi, watchdog_link_cycles=40000,
                        ref_ctrl=ref_ctrl(False, same_bank, postpone, pullin))
    tb = MaintTestbench(dut, settings, registers=scrub_registers(0))
    for device in tb.devices:
        device.record_commands = True
    return tb


class LimitWatch:
    """A rank at its refresh limit gets its refresh as soon as the timing allows (interface
    specification, Refresh). After a REFab with no command to the rank since, the next refresh
    must come within ISSUE memory cycles of the later of T_RFC of the mode that REFab was
    issued in and the debt of some index reaching POSTPONE (1 when POSTPONE is 0)."""

    def __init__(self, tb):
        self.tb = tb
        self.seen = [0, 0]
        self.refab = {key: None for key in RANKS}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        tb = self.tb
        t = tb.settings.timing
        limit = max(tb.settings.postpone, 1)
        while True:
            await ClockCycles(tb.dut.clk_mem_i, 1)
            for sc, device in enumerate(tb.devices):
                for tck, name, rank, _, _ in device.commands[self.seen[sc]:]:
                    if name == REFAB:
                        self.refab[(sc, rank)] = (tck, device.ranks[rank].refab_mode_2x)
                    elif name != NOP:
                        self.refab[(sc, rank)] = None
                self.seen[sc] = len(device.commands)
            late = tb.tck() - ISSUE * TCK_PER_MEM
            for (sc, rank), last in self.refab.items():
                device = tb.devices[sc]
                if last is None or device.refresh_start is None or device.sleeping(rank):
                    continue
                since, mode_2x = last
                if late < since + (t["T_RFC2"] if mode_2x else t["T_RFC1"]):
                    continue
                debt = min(max(device.debts(rank, late, paid)) for paid in device.paid_choices(rank))
                if debt >= limit:
                    tb.fail(f"tCK {tb.tck()}: sc{sc} r{rank} at refresh debt {debt} since tCK {late} or "
                            f"earlier got no refresh and no other command after its REFab of tCK {since} "
                            f"in the {'2x' if mode_2x else '1x'} mode")
                    self.refab[(sc, rank)] = None


def rank_bound(tb, sc, rank, written, mode_2x):
    """tCK from the COMMIT write to the MRW of one rank that the interface specification
    allows (Refresh mode), and the refreshes of step 2. Until its MRW the rank is timed by its
    old mode: step 1 closes its banks, step 2 pays every index down to 0 with REFab (REFsb for
    an index where a REFab would pass the pull-in limit) while the due points of the old
    interval keep coming, a rank leaving 2x mode then gets one round of extra refreshes, and a
    rank entering 2x mode goes back to step 2 if a due point passes before its MRW."""
    t = tb.settings.timing
    device = tb.devices[sc]
    leaving = not mode_2x
    rfc = t["T_RFC2"] if leaving else t["T_RFC1"]
    issue = ISSUE * TCK_PER_MEM
    start = written * TCK_PER_MEM
    owed = device.debts(rank, start)
    base = device.grid(rank, start)
    pullin = tb.settings.pullin
    paid = [0] * 4

    def debts(at):
        # a due point is counted in the memory cycle that holds it
        due = device.grid(rank, start + at + TCK_PER_MEM) - base
        return [debt + due - count for debt, count in zip(owed, paid)]

    # a refresh just before the commit may still hold the rank for its T_RFC
    now = TAKE * TCK_PER_MEM + max(t["T_RAS"] + t["T_WR"] + t["T_RP"], rfc) + 2 * issue
    refreshes = 0
    while True:
        owing = debts(now) if leaving else debts(now + DUE_GUARD + issue)
        if max(owing) <= 0:
            break
        if min(owing) > -pullin:
            paid = [count + 1 for count in paid]
            refreshes += 1
            now += rfc + issue
        else:
            for index, debt in enumerate(owing):
                if debt > 0:
                    paid[index] += 1
                    refreshes += 1
                    now += t["T_RRD_SB"] + issue
            now += t["T_RFCSB"]
        if refreshes > STEP_TWO_MOST:
            raise TestFailure(f"sc{sc} r{rank} with debts {owed} at the commit is not paid in {STEP_TWO_MOST} "
                              f"refreshes at T_RFC {rfc} tCK; the settings of the case leave step 2 too little room")
    if leaving:
        refab = rfc + issue + DUE_GUARD
        refsb_round = 3 * (t["T_RRD_SB"] + issue + DUE_GUARD) + t["T_RFCSB"]
        same_bank = bool(tb.settings.ref_ctrl >> 1 & 1)
        now += max(refab, refsb_round) if same_bank else refab
    return now + DUE_GUARD + issue, refreshes


def commit_bound(tb, mode_2x, written):
    """Memory cycles from the COMMIT write to its answer: the last MRW of the awake ranks, each
    rank timed by its own mode, and the answer."""
    ranks = [rank_bound(tb, sc, rank, written, mode_2x) for sc, rank in RANKS]
    return cycles_of(max(tck for tck, _ in ranks)) + ANSWER, max(count for _, count in ranks)


async def change_mode(tb, mode_2x, label, ready=None):
    """REF_CTRL with the new mode and COMMIT of the refresh group on both sub-channels, checked
    against the bound of the specification, with ready awaited between the two writes.
    Returns the memory cycle of the COMMIT write."""
    s = tb.settings
    same_bank = bool(s.ref_ctrl >> 1 & 1)
    await tb.reg_write(REG_REF_CTRL, ref_ctrl(mode_2x, same_bank, s.postpone, s.pullin))
    if ready is not None:
        await ready()
    for device in tb.devices:
        device.mode_change_to = mode_2x
    written = await tb.commit_write(GROUP_REFRESH)
    debts = {(sc, rank): tb.devices[sc].debts(rank, written * TCK_PER_MEM) for sc, rank in RANKS}
    counts = {(sc, rank): list(tb.devices[sc].ranks[rank].refreshes_2x) for sc, rank in RANKS}
    bound, step_two = commit_bound(tb, mode_2x, written)
    tb.log.info("%s: COMMIT written in memory cycle %d, debts per bank index %s, 2x refreshes %s, bound %d "
                "memory cycles with up to %d refreshes of step 2", label, written, debts, counts, bound, step_two)

    result = None
    while tb.mem_cycle - written <= bound:
        status = await tb.reg_read(REG_STATUS)
        if not status & STATUS_COMMIT_BUSY:
            result = bits(status, 4, 2)
            break
        await ClockCycles(tb.dut.clk_mem_i, 8)
    done = tb.mem_cycle
    for device in tb.devices:
        device.mode_change_to = None
    summary = change_summary(tb, written * TCK_PER_MEM)
    tb.log.info("%s: answer %s after %d memory cycles, per rank %s", label, result, done - written, summary)
    if result is None:
        raise TestFailure(f"{label}: no answer to the COMMIT of memory cycle {written} within {bound} memory "
                          f"cycles (REF_TREFI {s.ref_trefi}, debts {debts}); per rank since the write {summary}")
    if result != 1:
        raise TestFailure(f"{label}: COMMIT_RESULT {result} after {done - written} memory cycles, expected 1")

    operand = 1 << 4 if mode_2x else 0
    for sc, rank in RANKS:
        writes = summary[(sc, rank)]["MRW"]
        if writes != [operand]:
            raise TestFailure(f"{label}: sc{sc} r{rank} got MR4 writes {writes} by the answer in memory cycle "
                              f"{done}, expected one with operand {operand:#04x}")
        if tb.devices[sc].ranks[rank].mode_2x != mode_2x:
            raise TestFailure(f"{label}: sc{sc} r{rank} is not in the {'2x' if mode_2x else '1x'} mode")
    return written


def change_summary(tb, since):
    """Per rank, the refreshes, the MR4 operands and the ACT since a tCK, and the tCK of the
    first MR4 write."""
    summary = {}
    for sc, rank in RANKS:
        mine = [entry for entry in tb.devices[sc].commands if entry[0] >= since and entry[2] == rank]
        writes = [entry for entry in mine if entry[1] == MRW and bits(entry[3], 5, 8) == REF_MODE_MR]
        summary[(sc, rank)] = {
            REFAB: sum(1 for entry in mine if entry[1] == REFAB),
            REFSB: sum(1 for entry in mine if entry[1] == REFSB),
            "MRW": [entry[4] & 0xFF for entry in writes],
            "MRW tCK": writes[0][0] if writes else None,
            ACT: sum(1 for entry in mine if entry[1] == ACT),
        }
    return summary


def next_due(device, rank, tck):
    origin = device.mode_origin[rank]
    assert origin is not None, "the due points of a rank are known only after its first mode change"
    interval = device.ref_interval(rank)
    return origin + ((tck - origin) // interval + 1) * interval


async def pulled_in(tb, trefi):
    """Wait until every rank is pulled in by at least one refresh and none falls due in the
    next IDLE_AHEAD memory cycles, so that the COMMIT finds no debt to pay in step 2."""
    waited = tb.mem_cycle
    while True:
        tck = tb.tck()
        if all(max(tb.devices[sc].debts(rank, tck)) < 0
               and next_due(tb.devices[sc], rank, tck) - tck > IDLE_AHEAD * TCK_PER_MEM for sc, rank in RANKS):
            return
        if tb.mem_cycle - waited > cycles_of(4 * trefi):
            raise TestFailure("the idle ranks were not pulled in together within four 1x intervals")
        await ClockCycles(tb.dut.clk_mem_i, 1)


def log_broken(tb):
    """Log the refreshes and mode writes of every rank that broke a check of the device model."""
    for sc, device in enumerate(tb.devices):
        for rank in range(2):
            if any(f"r{rank} " in violation for violation in device.violations):
                history = [(tck, name, bits(first, 6, 2) if name == REFSB else bits(second, 0, 8) if name == MRW
                            else "") for tck, name, number, first, second in device.commands
                           if number == rank and name in (REFAB, REFSB, MRW)]
                tb.log.info("sc%d r%d refreshes and mode writes: %s", sc, rank, history)


async def answered_after(tb, rng, since, label):
    """Writes and read-backs on every rank after the change, and an ACT to every rank after its
    MRW."""
    host = tb.host
    for sc, rank in RANKS:
        units = [rank_unit(rng, sc, rank) for _ in range(4)]
        host.send_requests(2, [Request(1, host.allocate_rid(), 64, unit, tb.random_data(64)) for unit in units])
        await tb.wait_responses(limit_link_cycles=20000)
        # the written blocks may be read from the write queue, the fresh ones only from the DRAM
        fresh = [rank_unit(rng, sc, rank) for _ in range(4)]
        host.send_requests(1, [Request(0, host.allocate_rid(), 64, unit) for unit in units + fresh])
        await tb.wait_responses(limit_link_cycles=20000)
    summary = change_summary(tb, since)
    for sc, rank in RANKS:
        entry = summary[(sc, rank)]
        after = [command for command in tb.devices[sc].commands
                 if command[2] == rank and command[1] == ACT and command[0] > entry["MRW tCK"]]
        if not after:
            raise TestFailure(f"{label}: no ACT to sc{sc} r{rank} after its MRW at tCK {entry['MRW tCK']}")


async def idle_after(tb):
    """Two intervals of the 1x mode with nothing queued. Every rank is then refreshed early
    down to PULLIN, so a debt that the block carried over the change as more than the device
    model did breaks the pull-in limit."""
    await ClockCycles(tb.dut.clk_mem_i, cycles_of(2 * tb.settings.ref_trefi))


async def leave_2x(dut, trefi_range, postpone_range, pullin_range, same_bank=False, loaded=False, idle=False):
    """2x mode committed after bring-up, random traffic on every rank, then 1x committed with the
    traffic still running (or after it with idle). With loaded, one rank is kept busy until its
    debt reaches POSTPONE, and the COMMIT is written then."""
    rng = random.Random(cocotb.RANDOM_SEED + 70)
    trefi, postpone, pullin = (rng.randint(*trefi_range), rng.randint(*postpone_range),
                               rng.randint(*pullin_range))
    tb = mode_bench(dut, trefi, same_bank, postpone, pullin)
    tb.log.info("REF_TREFI %d, POSTPONE %d, PULLIN %d, SAME_BANK %d", trefi, postpone, pullin, same_bank)
    try:
        await leave_steps(tb, rng, trefi, postpone, same_bank, loaded, idle)
    finally:
        log_broken(tb)


async def leave_steps(tb, rng, trefi, postpone, same_bank, loaded, idle):
    dut = tb.dut
    await tb.bring_up()
    LimitWatch(tb)
    await change_mode(tb, True, "into 2x")

    traffic = Traffic(tb, rng, RANKS)
    await ClockCycles(dut.clk_mem_i, rng.randint(1000, 3000))
    if loaded:
        sc, rank = rng.choice(RANKS)
        load = Traffic(tb, rng, [(sc, rank)], outstanding=64, write_share=0.3)
        waited = tb.mem_cycle
        while max(tb.devices[sc].debts(rank, tb.tck())) < postpone:
            if tb.mem_cycle - waited > cycles_of((postpone + 2) * trefi // 2):
                raise TestFailure(f"sc{sc} r{rank} under load did not reach a debt of {postpone} in "
                                  f"{tb.mem_cycle - waited} memory cycles")
            await ClockCycles(dut.clk_mem_i, 1)
        tb.log.info("sc%d r%d at debt %s in memory cycle %d", sc, rank, tb.devices[sc].debts(rank, tb.tck()),
                    tb.mem_cycle)
    if same_bank:
        for _ in range(40):
            if mixed_counts(tb):
                break
            await ClockCycles(dut.clk_mem_i, 100)
        else:
            raise TestFailure("no rank with mixed 2x refresh counts after 4,000 memory cycles of traffic")
    if idle:
        await traffic.stop()
        await tb.wait_responses(limit_link_cycles=20000)
    written = await change_mode(tb, False, "into 1x", (lambda: pulled_in(tb, trefi)) if idle else None)
    if not idle:
        await traffic.stop()
    if loaded:
        await load.stop()
    await tb.wait_responses(limit_link_cycles=30000)
    await answered_after(tb, rng, written * TCK_PER_MEM, "into 1x")
    await idle_after(tb)
    tb.finish()


@cocotb.test()
async def leave_2x_all_bank(dut):
    await leave_2x(dut, (2608, 2636), (1, 4), (0, 4))


@cocotb.test()
async def leave_2x_loaded(dut):
    await leave_2x(dut, (2630, 2630), (4, 4), (0, 4), loaded=True)


@cocotb.test()
async def leave_2x_same_bank(dut):
    await leave_2x(dut, (2608, 2636), (1, 4), (0, 4), same_bank=True)


@cocotb.test()
async def leave_2x_same_bank_loaded(dut):
    await leave_2x(dut, (2630, 2630), (4, 4), (0, 4), same_bank=True, loaded=True)


@cocotb.test()
async def leave_2x_slow(dut):
    await leave_2x(dut, (2540, 2590), (1, 4), (0, 4))


@cocotb.test()
async def leave_2x_short(dut):
    # the 2x interval of 670 to 700 tCK is just above T_RFC, and every rank is idle and paid up
    # at the commit, so that step 2 has nothing to pay
    await leave_2x(dut, (1340, 1400), (1, 4), (1, 4), idle=True)


@cocotb.test()
async def enter_2x(dut):
    """Random traffic on every rank in the 1x mode, then 2x committed with it still running."""
    rng = random.Random(cocotb.RANDOM_SEED + 70)
    trefi, postpone, pullin = rng.randint(2608, 2636), rng.randint(1, 4), rng.randint(0, 4)
    same_bank = rng.random() < 0.5
    tb = mode_bench(dut, trefi, same_bank, postpone, pullin)
    tb.log.info("REF_TREFI %d, POSTPONE %d, PULLIN %d, SAME_BANK %d", trefi, postpone, pullin, same_bank)
    try:
        await enter_steps(tb, rng)
    finally:
        log_broken(tb)


async def enter_steps(tb, rng):
    dut = tb.dut
    await tb.bring_up()
    LimitWatch(tb)
    traffic = Traffic(tb, rng, RANKS)
    await ClockCycles(dut.clk_mem_i, rng.randint(1000, 3000))
    written = await change_mode(tb, True, "into 2x")
    await traffic.stop()
    await tb.wait_responses(limit_link_cycles=30000)
    await answered_after(tb, rng, written * TCK_PER_MEM, "into 2x")
    await idle_after(tb)
    tb.finish()


def mixed_counts(tb):
    return any(len({count % 2 for count in device.ranks[rank].refreshes_2x}) == 2
               for device in tb.devices for rank in range(2))


async def at_limit(tb, ranks, mixed=False):
    """Wait until one of the ranks owes POSTPONE on some index, with mixed 2x counts on some
    rank if asked."""
    postpone = tb.settings.postpone
    sc, rank = ranks[0]
    most = cycles_of((postpone + 2) * tb.devices[sc].ref_interval(rank)) + (4000 if mixed else 0)
    waited = tb.mem_cycle
    while True:
        tck = tb.tck()
        owing = [(sc, rank) for sc, rank in ranks if max(tb.devices[sc].debts(rank, tck)) >= postpone]
        if owing and (mixed_counts(tb) or not mixed):
            tb.log.info("debt %d reached in memory cycle %d by %s, debts %s", postpone, tb.mem_cycle, owing,
                        {(sc, rank): tb.devices[sc].debts(rank, tck) for sc, rank in ranks})
            return
        if tb.mem_cycle - waited > most:
            raise TestFailure(f"no rank of {ranks} under load reached a debt of {postpone}"
                              f"{' with mixed 2x counts on some rank' if mixed else ''} in "
                              f"{tb.mem_cycle - waited} memory cycles")
        await ClockCycles(tb.dut.clk_mem_i, 1)


def full_load_bench(dut, trefi_range, postpone_range, pullin_range, same_bank):
    rng = random.Random(cocotb.RANDOM_SEED + 70)
    trefi, postpone, pullin = (rng.randint(*trefi_range), rng.randint(*postpone_range),
                               rng.randint(*pullin_range))
    tb = mode_bench(dut, trefi, same_bank, postpone, pullin)
    tb.log.info("REF_TREFI %d, POSTPONE %d, PULLIN %d, SAME_BANK %d", trefi, postpone, pullin, same_bank)
    return tb, rng


async def after_full_load(tb, rng, loads, written, label):
    """A further stretch of the load in the new mode, then fresh requests on every rank and
    two idle intervals."""
    await ClockCycles(tb.dut.clk_mem_i, 1000)
    for load in loads:
        await load.stop()
    await tb.wait_responses(limit_link_cycles=30000)
    await answered_after(tb, rng, written * TCK_PER_MEM, label)
    await idle_after(tb)
    tb.finish()


async def leave_full_load(dut, trefi_range, postpone_range, pullin_range, same_bank=False):
    """Random reads and writes on every rank at full load from bring-up to the end, 2x mode
    committed, and 1x committed when a rank is at a debt of POSTPONE."""
    tb, rng = full_load_bench(dut, trefi_range, postpone_range, pullin_range, same_bank)
    try:
        await tb.bring_up()
        LimitWatch(tb)
        traffic = full_load(tb, rng)
        await ClockCycles(dut.clk_mem_i, rng.randint(500, 1500))
        await change_mode(tb, True, "into 2x")
        await ClockCycles(dut.clk_mem_i, rng.randint(1000, 3000))
        written = await change_mode(tb, False, "into 1x", lambda: at_limit(tb, RANKS, same_bank))
        await after_full_load(tb, rng, [traffic], written, "into 1x")
    finally:
        log_broken(tb)


async def enter_full_load(dut, same_bank):
    """Full load on three ranks in the 1x mode while the fourth is idle and pulled in, then 2x
    committed when the other rank of its sub-channel is at a debt of POSTPONE, and the load on
    all four from the commit on. The idle rank gets its MRW into 2x mode while the other still
    pays its debt in the 1x mode, and is loaded meanwhile."""
    # POSTPONE 3 or 4 keeps the paying rank in step 2 for longer than the other rank takes to
    # reach its limit in 2x mode
    tb, rng = full_load_bench(dut, (1000, 1340), (3, 4), (0, 4), same_bank)
    sc, first = rng.randrange(2), rng.randrange(2)
    paying = 1 - first
    tb.log.info("sc%d r%d idle until the commit, r%d paying", sc, first, paying)
    try:
        await tb.bring_up()
        LimitWatch(tb)
        loads = [rank_load(tb, rng, key) for key in RANKS if key != (sc, first)]
        await ClockCycles(dut.clk_mem_i, rng.randint(1000, 3000))

        async def ready():
            device = tb.devices[sc]
            waited = tb.mem_cycle
            while not (max(device.debts(paying, tb.tck())) >= tb.settings.postpone
                       and max(device.debts(first, tb.tck())) <= 0):
                if tb.mem_cycle - waited > cycles_of((tb.settings.postpone + 2) * tb.settings.ref_trefi):
                    raise TestFailure(f"sc{sc} r{paying} under load did not reach a debt of "
                                      f"{tb.settings.postpone} with the idle r{first} paid up")
                await ClockCycles(dut.clk_mem_i, 1)
            loads.append(rank_load(tb, rng, (sc, first)))


        written = await change_mode(tb, True, "into 2x", ready)
        summary = change_summary(tb, written * TCK_PER_MEM)
        changed, paid = summary[(sc, first)]["MRW tCK"], summary[(sc, paying)]["MRW tCK"]
        paid_after = [command[0] for command in tb.devices[sc].commands
                      if changed < command[0] < paid and command[1] == REFAB and command[2] == paying]
        if not paid_after:
            raise TestFailure(f"sc{sc} r{paying} got no REFab between the MRW of r{first} at tCK {changed} and "
                              f"its own, so the case of one rank in 2x mode beside a paying one did not arise")
        tb.log.info("sc%d r%d in 2x mode from tCK %d, r%d paying until tCK %d and in 2x mode from tCK %d", sc,
                    first, changed, paying, paid_after[-1], paid)
        await after_full_load(tb, rng, loads, written, "into 2x")
    finally:
        log_broken(tb)


@cocotb.test()
async def leave_2x_trefi_1096(dut):
    await leave_full_load(dut, (1096, 1096), (3, 3), (4, 4))


@cocotb.test()
async def leave_2x_full_load(dut):
    await leave_full_load(dut, (1000, 1340), (2, 4), (0, 4))


@cocotb.test()
async def leave_2x_full_load_same_bank(dut):
    await leave_full_load(dut, (1000, 1340), (2, 4), (0, 4), same_bank=True)


@cocotb.test()
async def leave_2x_same_bank_no_postpone(dut):
    # with POSTPONE 0 the limit is a debt of 1, which a pairing REFsb after a paying REFab and
    # the T_RFCSB before the MRW would let two due points pass at these intervals
    await leave_full_load(dut, (1000, 1100), (0, 0), (0, 4), same_bank=True)


@cocotb.test()
async def enter_2x_full_load(dut):
    await enter_full_load(dut, same_bank=False)


@cocotb.test()
async def enter_2x_full_load_same_bank(dut):
    await enter_full_load(dut, same_bank=True)


@cocotb.test()
async def steady_2x_full_load(dut):
    """2x mode committed at REF_TREFI 1,000 under full load, which every rank then keeps up,
    and every request answered once the load stops."""
    tb, rng = full_load_bench(dut, (1000, 1000), (2, 4), (0, 4), False)
    try:
        await tb.bring_up()
        traffic = full_load(tb, rng)
        await ClockCycles(dut.clk_mem_i, rng.randint(500, 1500))
        await change_mode(tb, True, "into 2x")
        await ClockCycles(dut.clk_mem_i, 1000)
        await traffic.stop()
        # a block that serves the held ranks answers 100 requests in a few thousand link cycles
        await tb.wait_responses(limit_link_cycles=10000)
        tb.finish()
    finally:
        log_broken(tb)


TESTS = ("leave_2x_all_bank", "leave_2x_loaded", "leave_2x_same_bank", "leave_2x_same_bank_loaded",
         "leave_2x_slow", "leave_2x_short", "enter_2x", "leave_2x_trefi_1096", "leave_2x_full_load",
         "leave_2x_full_load_same_bank", "leave_2x_same_bank_no_postpone", "enter_2x_full_load",
         "enter_2x_full_load_same_bank", "steady_2x_full_load")
FAILING = {
    "steady_2x_full_load": "a rank held at its refresh limit in 2x mode with a 2x interval of 500 tCK serves no "
                           "RD or WR (README, Known issues)",
}
# seeds that fail where the rest of their test passes
FAILING_SEEDS = {
    ("leave_2x_same_bank_no_postpone", 3): "a round of four same-bank refreshes under full load can outlast a "
                                           "2x interval of 516 tCK with POSTPONE 0 (README, Known issues)",
}


def cases():
    for name in TESTS:
        for index, seed in enumerate(seeds(name, SEED_FILE)):
            reason = FAILING.get(name) or FAILING_SEEDS.get((name, seed))
            marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
            if index >= CI_SEEDS:
                marks.append(pytest.mark.regress)
            yield pytest.param(name, seed, marks=marks)


@pytest.mark.parametrize("testcase,seed", list(cases()))
def test_mend_refresh(testcase, seed):
    run_top("mend_refresh", testcase, seed)
