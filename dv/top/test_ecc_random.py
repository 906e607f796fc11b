"""Random traffic over a small memory while stored beats take single and double errors."""

import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from lmb_format import ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE
from lmb_link_host import Request
from lmb_ref import AddressMap, bursts_of, ecc_decode, log_word
from lmb_tb import REG_ERR_ECC_CE, REG_ERR_ECC_UE, REG_LOG_ECC_ADDR, MaintTestbench, Settings
from lmb_top_common import place, run_top
from maint_common import (INIT_TABLE, REG_ERR_SCRUB_CE, REG_ERR_SCRUB_UE, REG_LOG_SCRUB_ADDR, REG_SCRUB_RATE,
                          maint_seeds, report, scrub_registers)

# one 64 KB unit: 256 blocks of 256 bytes over both sub-channels and ranks
CAPACITY_UNITS = 1
BLOCKS = CAPACITY_UNITS * 65536 // 256
REQUESTS = 600
SCRUB_RATE = 8
QUIET_LINK_CYCLES = 12000
WRITE_RECENT = 3000
# tCK per memory cycle at the 1:4 ratio
MEM_CYCLE_TCK = 4


class Injector:
    """Flips of one or two bits in clean stored beats of blocks that no write is about to cover."""

    def __init__(self, tb, rng):
        self.tb = tb
        self.rng = rng
        self.amap = tb.host.model.map
        self.last_write = {}
        self.flipped = {}
        self.last_flip = {}
        self.write_tck = {}
        self.block_of = {bursts_of(self.amap, block * 8 + 2 * half, 64)[0][:2]: block
                         for block in range(BLOCKS) for half in range(4)}

    def busy_blocks(self):
        return {expected.address // 8 for expected in self.tb.host.model.in_flight.values()
                if expected.address is not None}

    def inject(self):
        tb = self.tb
        rng = self.rng
        busy = self.busy_blocks()
        for _ in range(20):
            block = rng.randrange(BLOCKS)
            if block in busy or tb.link_cycle - self.last_write.get(block, -WRITE_RECENT) < WRITE_RECENT:
                continue
            half = rng.randrange(4)
            sc, key, _ = bursts_of(self.amap, block * 8 + 2 * half, 64)[0]
            device = tb.devices[sc]
            rank, bank_group, bank, row, base, _ = key
            columns = rng.sample(range(base, base + 16), rng.randint(1, 4))
            kinds = []
            for column in columns:
                if device.outcome(rank, bank_group, bank, row, column) != ECC_CLEAN:
                    continue
                count = rng.choice((1, 1, 2))
                device.inject(rng, rank, bank_group, bank, row, column, count)
                kinds.append(count)
            if kinds:
                self.flipped.setdefault(block, []).append((tb.link_cycle, half, kinds))
                self.last_flip[(sc, key)] = tb.tck()
                return True
        return False


async def traffic(tb, rng, injector, count, inject_every):
    """Random requests of every size on blocks with nothing in flight, with injections between."""
    host = tb.host
    sent = 0
    next_injection = tb.link_cycle + inject_every
    while sent < count:
        if tb.link_cycle >= next_injection:
            injector.inject()
            next_injection = tb.link_cycle + rng.randint(inject_every // 2, inject_every * 3 // 2)
        if len(host.outstanding()) >= 48:
            await ClockCycles(tb.dut.clk_link_i, 8)
            continue
        busy = injector.busy_blocks()
        cls = rng.choice((1, 2))
        requests = []
        for _ in range(rng.randint(1, 8)):
            block = rng.randrange(BLOCKS)
            if block in busy:
                continue
            busy.add(block)
            size = rng.choice((32, 64, 128, 256))
            op = 1 if cls == 2 and rng.random() < 0.4 else 0
            data = tb.random_data(size) if op else None
            if op:
                injector.last_write[block] = tb.link_cycle
                injector.write_tck[block] = tb.tck()
            requests.append(Request(op, host.allocate_rid(), size, place(rng, size, block), data))
        if requests:
            host.send_requests(cls, requests)
            sent += len(requests)
        await ClockCycles(tb.dut.clk_link_i, rng.randint(2, 24))
    await tb.wait_responses(limit_link_cycles=20000)


async def read_back(tb, blocks):
    """Read every injected block whole, one block at a time."""
    host = tb.host
    for block in sorted(blocks):
        host.send_requests(1, [Request(0, host.allocate_rid(), 256, block * 8)])
        if len(host.outstanding()) >= 32:
            await tb.wait_responses(limit_link_cycles=20000)
    await tb.wait_responses(limit_link_cycles=20000)


async def settled(tb, addresses, quiet=500, limit=20000):
    """Register values once they have not moved for quiet memory cycles. The counters sit in
    the register domain and may follow the responses by some cycles."""
    values = [await tb.reg_read(address) for address in addresses]
    for _ in range(limit // quiet):
        await ClockCycles(tb.dut.clk_mem_i, quiet)
        again = [await tb.reg_read(address) for address in addresses]
        if again == values:
            return values
        values = again
    raise AssertionError(f"error counters still moving {limit} memory cycles after the last response")


async def check_counters(tb, ledger):
    ce, ue, log = await settled(tb, (REG_ERR_ECC_CE, REG_ERR_ECC_UE, REG_LOG_ECC_ADDR))
    (low, high), ue_range = ledger.host_counts()
    sites = ", ".join(f"{part} bit in a {sector} sector: {count}"
                      for (part, sector), count in sorted(ledger.corrected_sites.items()))
    forwarded = len(ledger.perhaps_forwarded())
    assert low <= ce <= high, f"ERR_ECC_CE {ce}, the model expects {low} to {high} ({sites}, " \
                              f"{forwarded} reads with an event perhaps forwarded)"
    low, high = ue_range
    assert low <= ue <= high, f"ERR_ECC_UE {ue}, the model expects {low} to {high}"
    problem = log_problem(ledger, log)
    assert problem is None, problem
    return ce, ue


def log_problem(ledger, log):
    """LOG_ECC_ADDR against the model's last host event, or None if it matches."""
    last = ledger.last_host_event()
    if last is not None:
        sc, burst, uncorrectable = last
        # an ambiguous read after it may have been the last host event instead, and a burst
        # matched to a read that was perhaps forwarded may have been a scrub read
        later = [group for group in ledger.ambiguous_sets if max(b.tck for b in group) >= burst.tck]
        later += [other for other in ledger.uncertain_bursts() if other.tck >= burst.tck]
        # Bursts of the two sub-channels read less than a memory cycle apart end in the same
        # memory cycle, and the block takes them as simultaneous, so either may be logged last
        last_events = [(sc, burst, uncorrectable)] + [
            (other_sc, other, bad) for tck, other_sc, other, bad in ledger.host_events
            if other_sc != sc and burst.tck - tck < MEM_CYCLE_TCK]
        wants = []
        for event_sc, event, bad in last_events:
            want = log_word(event_sc, event.rank, event.bank_group, event.bank, event.row, bad)
            mixed = {ECC_CORRECTED, ECC_UNCORRECTABLE} <= set(event.outcomes().values())
            wants.append(want)
            if mixed:
                wants.append(want ^ 1 << 31)
        if not later and log not in wants:
            return f"LOG_ECC_ADDR {log:#010x}, the model expects one of {', '.join(f'{w:#010x}' for w in wants)}"
    return None


async def check_scrub(tb, ledger):
    """Scrub counters and LOG_SCRUB_ADDR against the model. Returns both counts and the
    differences found."""
    scrub_ce, scrub_ue = await settled(tb, (REG_ERR_SCRUB_CE, REG_ERR_SCRUB_UE))
    ranges = ledger.scrub_events()
    problems = []
    for name, seen in (("ce", scrub_ce), ("ue", scrub_ue)):
        low, high = ranges[name]
        if not low <= seen <= high:
            problems.append(f"ERR_SCRUB_{name.upper()} {seen}, the model expects {low} to {high}")
    last = ledger.last_scrub_event()
    if last is not None:
        sc, burst, kind = last
        later = [group for group in ledger.ambiguous_sets if max(b.tck for b in group) >= burst.tck]
        later += [other for other in ledger.uncertain_bursts() if other.tck >= burst.tck]
        if not later:
            log = await tb.reg_read(REG_LOG_SCRUB_ADDR)
            want = log_word(sc, burst.rank, burst.bank_group, burst.bank, burst.row, kind == "ue")
            if log != want:
                problems.append(f"LOG_SCRUB_ADDR {log:#010x}, the model expects {want:#010x}")
    return scrub_ce, scrub_ue, problems


@cocotb.test()
async def ecc_random_host(dut):
    settings = Settings(map=AddressMap(capacity=CAPACITY_UNITS), init_table=INIT_TABLE, watermark=1 | 2 << 8,
                        watchdog_link_cycles=200000)
    tb = MaintTestbench(dut, settings, registers=scrub_registers(0))
    await tb.bring_up()
    ledger = tb.attach_ledger()
    rng = random.Random(tb.seed + 7)
    injector = Injector(tb, rng)
    await traffic(tb, rng, injector, REQUESTS, 60)
    await tb.idle_link(2000)
    await read_back(tb, injector.flipped)
    tb.finish()
    ce, ue = await check_counters(tb, ledger)
    report(f"ECC_RANDOM seed={tb.seed} injections={sum(len(v) for v in injector.flipped.values())} "
           f"blocks={len(injector.flipped)} poisoned={ledger.poisoned} host_ce={ce} host_ue={ue} "
           f"ambiguous={ledger.ambiguous} beats_checked={ledger.checked_beats}")
    assert ledger.poisoned > 0 and ce > 0, "no error reached a host read"


@cocotb.test()
async def ecc_random_scrub(dut):
    settings = Settings(map=AddressMap(capacity=CAPACITY_UNITS), init_table=INIT_TABLE, watermark=1 | 2 << 8,
                        watchdog_link_cycles=250000)
    tb = MaintTestbench(dut, settings, registers=scrub_registers(SCRUB_RATE))
    await tb.bring_up()
    ledger = tb.attach_ledger()
    rng = random.Random(tb.seed + 8)
    injector = Injector(tb, rng)
    await traffic(tb, rng, injector, REQUESTS, 60)
    # a quiet spell lets scrub catch some of what the host has not read
    await tb.idle_link(QUIET_LINK_CYCLES)
    # Blocks that scrub corrected after their last flip, early enough for the write-back to land.
    # A host write close to the scrub read drops the write-back, so those blocks are left out.
    mark = tb.tck()
    corrected = set()
    for sc, per_sc in enumerate(ledger.scrub_bursts()):
        for burst in per_sc:
            place_key = (sc, burst.key())
            block = injector.block_of.get(place_key)
            if (ledger.scrub_kind(burst) == "ce" and injector.last_flip.get(place_key, -1) < burst.tck < mark - 2000
                    and injector.write_tck.get(block, -1) < burst.tck - 4000):
                corrected.add(place_key)
    await read_back(tb, injector.flipped)

    # scrub stops, so that its counters settle with the host's
    await tb.reg_write(REG_SCRUB_RATE, 0)
    await tb.commit(1 << 3)
    tb.finish()
    ce, ue = await check_counters(tb, ledger)

    # scrub counters and log, apart from the host's
    scrub_ce, scrub_ue, problems = await check_scrub(tb, ledger)
    assert not problems, "; ".join(problems)

    # a block that scrub corrected reads clean afterwards
    dirty = [(sc, burst.key()) for sc, device in enumerate(tb.devices) for burst in device.read_log
             if burst.tck >= mark and (sc, burst.key()) in corrected
             and any(ecc_decode(value)[1] != ECC_CLEAN for value in burst.values.values())]
    assert not dirty, f"{len(dirty)} blocks corrected by scrub read back with errors, first {dirty[:2]}"
    report(f"ECC_RANDOM_SCRUB seed={tb.seed} injections={sum(len(v) for v in injector.flipped.values())} "
           f"poisoned={ledger.poisoned} host_ce={ce} host_ue={ue} scrub_ce={scrub_ce} scrub_ue={scrub_ue} "
           f"ambiguous={ledger.ambiguous} beats_checked={ledger.checked_beats}")
    assert scrub_ce > 0 and ledger.poisoned > 0, "errors were not caught by both scrub and host reads"


# (name, read size, sector of the read in its block, (sector, flipped bits) of each beat hit)
MIXED_CASES = (
    ("one sector", 64, 0, ((0, 1), (0, 2))),
    ("two sectors", 64, 0, ((0, 1), (1, 2))),
    ("both sectors corrected", 64, 2, ((2, 1), (3, 1), (2, 2))),
    ("chopped clean half", 32, 4, ((4, 1), (5, 2))),
    ("chopped poisoned half", 32, 5, ((4, 1), (5, 2))),
    ("two bursts", 128, 4, ((4, 1), (6, 2))),
)


async def read_alone(tb, ledger, unit, size):
    """One host read with the link otherwise idle. Returns the change of ERR_ECC_CE and
    ERR_ECC_UE, the model's change of both, and LOG_ECC_ADDR."""
    before = tuple(await settled(tb, (REG_ERR_ECC_CE, REG_ERR_ECC_UE), quiet=100))
    model_before = (list(ledger.host_ce), list(ledger.host_ue))
    tb.host.send_requests(1, [Request(0, tb.host.allocate_rid(), size, unit)])
    await tb.wait_responses()
    # an event shows at most 64 register cycles after the last beat of its burst
    await ClockCycles(tb.dut.pclk_i, 64)
    after = (await tb.reg_read(REG_ERR_ECC_CE), await tb.reg_read(REG_ERR_ECC_UE))
    seen = (after[0] - before[0], after[1] - before[1])
    model = (ledger.host_ce[0] - model_before[0][0], ledger.host_ue[0] - model_before[1][0])
    assert ledger.host_ce[1] - model_before[0][1] == model[0] and ledger.host_ue[1] - model_before[1][1] == model[1], \
        "a read alone was matched to more than one burst outcome"
    return seen, model, await tb.reg_read(REG_LOG_ECC_ADDR)


@cocotb.test()
async def ecc_mixed_burst(dut):
    # a corrected and an uncorrectable beat in one burst, read by the host with scrub off
    settings = Settings(map=AddressMap(capacity=CAPACITY_UNITS), init_table=INIT_TABLE)
    tb = MaintTestbench(dut, settings, registers=scrub_registers(0))
    await tb.bring_up()
    ledger = tb.attach_ledger()
    rng = random.Random(tb.seed + 9)
    amap = tb.host.model.map
    blocks = rng.sample(range(BLOCKS), len(MIXED_CASES))
    problems = []
    for (name, size, sector, hits), block in zip(MIXED_CASES, blocks):
        placed = []
        for hit_sector, count in hits:
            sc, key, _ = bursts_of(amap, block * 8 + (hit_sector & ~1), 64)[0]
            rank, bank_group, bank, row, base, _ = key
            column = base + 8 * (hit_sector & 1) + rng.randrange(8)
            while tb.devices[sc].outcome(rank, bank_group, bank, row, column) != ECC_CLEAN:
                column = base + 8 * (hit_sector & 1) + rng.randrange(8)
            # single flips go to data bits, so that each one is a corrected data beat
            bits = rng.sample(range(32), 1) if count == 1 else rng.sample(range(40), 2)
            tb.devices[sc].flip(rank, bank_group, bank, row, column, bits)
            placed.append(f"{'CE' if count == 1 else 'UE'} in sector {hit_sector} beat {column & 7}")
        (ce, ue), (want_ce, want_ue), log = await read_alone(tb, ledger, block * 8 + sector, size)
        if (ce, ue) != (want_ce, want_ue):
            problems.append(f"{name} ({', '.join(placed)}, read of {size} bytes from sector {sector}): "
                            f"ERR_ECC_CE +{ce} and ERR_ECC_UE +{ue}, the model expects +{want_ce} and +{want_ue}")
        sc, burst, uncorrectable = ledger.last_host_event()
        want = log_word(sc, burst.rank, burst.bank_group, burst.bank, burst.row, uncorrectable)
        # which beat of a mixed read is logged last is not specified
        if log & ~(1 << 31) != want & ~(1 << 31) or (not want_ce and log != want) or (not want_ue and log != want):
            problems.append(f"{name}: LOG_ECC_ADDR {log:#010x}, the model expects {want:#010x}")
    totals = tuple(await settled(tb, (REG_ERR_ECC_CE, REG_ERR_ECC_UE)))
    if totals != (ledger.host_ce[0], ledger.host_ue[0]):
        problems.append(f"in all, ERR_ECC_CE {totals[0]} and ERR_ECC_UE {totals[1]}, the model expects "
                        f"{ledger.host_ce[0]} and {ledger.host_ue[0]}")
    tb.finish()
    report(f"ECC_MIXED seed={tb.seed} cases={len(MIXED_CASES)} poisoned={ledger.poisoned} "
           f"problems={len(problems)}")
    assert not problems, "; ".join(problems)
    assert ledger.poisoned == 5, f"{ledger.poisoned} poisoned responses, the cases hold five"


# seeds that fail on the block as it is, with the reason seen
FAILING = {}


def cases():
    for seed in maint_seeds("ecc_mixed"):
        yield pytest.param("ecc_mixed_burst", seed)
    for testcase in ("ecc_random_host", "ecc_random_scrub"):
        for seed in maint_seeds("ecc_random"):
            reason = FAILING.get((testcase, seed))
            marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
            yield pytest.param(testcase, seed, marks=marks)


@pytest.mark.parametrize("testcase,seed", list(cases()))
def test_ecc_random(testcase, seed):
    run_top("ecc_random", testcase, seed)
