"""Constrained-random stress of the whole block with live commits and ECC errors."""

import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from lmb_ddr5 import TIMING_RESET, MaintSubChannel
from lmb_format import ECC_CLEAN, KIND_WRITE, TYPE_READ, TYPE_WRITE
from lmb_link_host import Request, build_packet
from lmb_ref import AddressMap, bursts_of
from lmb_tb import (CL_RESET, CWL_RESET, INT_COMMIT_DONE, INT_DROPPED_ID, INT_LINK_CRC, INT_PKT_ERRRSP,
                    INT_PKT_FAULT, REF_LIMIT_RESET, REF_TREFI_RESET, REG_ERR_DROPPED_ID, REG_ERR_LINK_CRC,
                    REG_ERR_PKT_ERRRSP, REG_ERR_PKT_FAULT, REG_INT_ENABLE, REG_INT_STATUS, REG_LOG_DROPPED_ID,
                    REG_PAGE_POLICY, REG_QOS_MAP, REG_REF_CTRL, REG_RETIRE, REG_STATUS, REG_TIMING_B,
                    REG_TIMING_SELECT, REG_WATERMARK, MaintTestbench, Settings, TestFailure)
from lmb_top_common import DV, place, run_top
from maint_common import (INIT_TABLE, INT_SCRUB_UE, PWR_PD_EN, PWR_SR_EN, PWR_ZQ_EN, REG_PWR_CTRL,
                          REG_PWR_IDLE, REG_SCRUB_RATE, REG_ZQ_CTRL, REG_ZQ_TIME, POWER_RESET, ref_ctrl, report)
from test_ecc_random import check_counters, check_scrub, read_back
from test_reconfig import TIMING_B, ReconfigBench, named_sub_channels, timed_commit, write_timing_set

SEED_FILE = DV / "tests" / "cases" / "stress_seeds.txt"

GROUP_TIMING, GROUP_REFRESH, GROUP_SCHED, GROUP_SCRUB, GROUP_RETIRE = 0, 1, 2, 3, 4
INT_ECC_CE, INT_ECC_UE, INT_COMMIT_TIMEOUT = 1 << 4, 1 << 5, 1 << 9

# 512 KB over both sub-channels: every rank holds four rows of four 256-byte blocks per bank,
# so row hits and row misses both come up often
CAPACITY_UNITS = 8
BLOCKS = CAPACITY_UNITS * 65536 // 256
TREFI = 3900
COMMITS = 10
STEP_LINK_CYCLES = (500, 1800)
INJECT_EVERY = 150
# at most this many ranks out of service at once
RETIRED_LIMIT = 2

PAGE_POLICIES = (0, 1, 2)
WATERMARKS = (1 | 2 << 8, 4 | 12 << 8, 8 | 24 << 8, 16 | 40 << 8, 30 | 60 << 8)
SCRUB_RATES = (0, 8, 16, 64, 300, 4096)


def stress_seeds():
    values = []
    for line in SEED_FILE.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line.startswith("stress:"):
            values += [int(value) for value in line.split(":", 1)[1].split()]
    return values


def random_map(rng):
    """Bits 8 to 14 shuffled over sub-channel, rank, bank group and bank. C6 and C7 sit below
    the row so that a row holds several blocks, and C8 and C9 above the capacity."""
    low = list(range(8, 15))
    rng.shuffle(low)
    return AddressMap(sc_bit=low[0], rank_bit=low[1], bg_bits=tuple(low[2:5]), ba_bits=tuple(low[5:7]),
                      col_bits=(15, 16, 35, 36), row_base=17, capacity=CAPACITY_UNITS)


class StressDevice(MaintSubChannel):
    def violation(self, text):
        super().violation(text)
        # the commands around it, for the log of a failing seed
        if self.log and text.startswith("tCK "):
            tck = int(text.split()[1].rstrip(":"))
            recent = [(when, name, rank, hex(first), hex(second))
                      for when, name, rank, first, second in self.commands[-64:] if when >= tck - 160]
            self.log.info("sc%d commands from tCK %d: %s", self.sc, tck - 160, recent)


class StressBench(ReconfigBench, MaintTestbench):
    """Reconfiguration bench on the device model with the maintenance checks and burst logs."""

    def make_device(self, sc):
        device = StressDevice(sc, TIMING_RESET, cl=CL_RESET, cwl=CWL_RESET, ref_trefi=REF_TREFI_RESET,
                              ref_mode_2x=False, postpone=REF_LIMIT_RESET, pullin=REF_LIMIT_RESET,
                              pattern_seed=self.pattern_seed, log=self.log)
        device.record_commands = True
        return device


class Committed:
    """What the block should be running on, per sub-channel where the commit names them."""

    def __init__(self, settings, postpone, pullin, power, scrub_rate):
        self.mode_2x = [settings.mode_2x] * 2
        self.postpone = postpone
        self.pullin = pullin
        self.power = power
        self.scrub_rate = scrub_rate
        self.retired = 0
        # every retirement and return window, for the counts of the report
        self.windows = []


# Traffic

class StressLoad:
    """Random packets of every size in both classes over the whole capacity, with a few that
    the block must answer with errors."""

    def __init__(self, tb, rng, write_share, outstanding):
        self.tb = tb
        self.rng = rng
        self.write_share = write_share
        self.outstanding = outstanding
        self.idle = set()
        self.running = True
        self.sent = 0
        self.faults = {"capacity": 0, "alignment": 0, "destination": 0, "write in read": 0}

    def start(self):
        cocotb.start_soon(self.run())
        return self

    async def stop(self):
        self.running = False
        await ClockCycles(self.tb.dut.clk_link_i, 8)

    def request(self, cls):
        tb = self.tb
        host = tb.host
        rng = self.rng
        size = rng.choice((32, 64, 128, 256))
        op = 1 if cls == 2 and rng.random() < self.write_share else 0
        draw = rng.random()
        if draw < 0.01:
            self.faults["capacity"] += 1
            block = BLOCKS + rng.randrange(1 << 16)
            unit = place(rng, size, block)
        else:
            block = rng.randrange(BLOCKS)
            if tb.rank_bit(block * 8) in self.idle:
                return None
            unit = place(rng, size, block)
            if draw < 0.02 and size >= 64:
                # a 64-byte request off its boundary, or one that crosses its block
                self.faults["alignment"] += 1
                unit = block * 8 + (1 if size < 256 else rng.randrange(1, 8))
        if host.blocked(cls, block, op):
            return None
        timeout = rng.choice((0, 0, 0, rng.randrange(1, 256)))
        return Request(op, host.allocate_rid(), size, unit, tb.random_data(size) if op else None,
                       priority=rng.randrange(4), thread=rng.randrange(256), timeout=timeout)

    def send_faulty(self, cls, requests):
        """One packet that the decoder answers with an error per message."""
        tb = self.tb
        host = tb.host
        dest = tb.settings.dest_id
        if cls == 1 and self.rng.random() < 0.5:
            self.faults["write in read"] += 1
            requests = requests[:15] + [Request(1, host.allocate_rid(), 32, requests[0].address,
                                                tb.random_data(32))]
            raw = build_packet(TYPE_READ, requests, dest)
        else:
            self.faults["destination"] += 1
            raw = build_packet(TYPE_READ if cls == 1 else TYPE_WRITE, requests[:16], dest ^ 0x81)
        host.submit(cls, raw, requests=requests[:16])

    async def run(self):
        tb = self.tb
        host = tb.host
        rng = self.rng
        while self.running:
            backlog = len(host.link.streams[KIND_WRITE].packets)
            if len(host.outstanding()) >= self.outstanding or backlog > 2:
                await ClockCycles(tb.dut.clk_link_i, 4)
                continue
            cls = rng.choice((1, 2))
            requests = []
            for _ in range(rng.randint(1, 12)):
                request = self.request(cls)
                if request is not None:
                    requests.append(request)
            if requests:
                if rng.random() < 0.01:
                    self.send_faulty(cls, requests)
                else:
                    host.send_requests(cls, requests)
                self.sent += len(requests)
            await ClockCycles(tb.dut.clk_link_i, rng.randint(0, 16))


# ECC errors

class Injector:
    """One or two flipped bits in clean stored beats of blocks with nothing in flight, half of
    them just ahead of the scrub walker while scrub runs."""

    def __init__(self, tb, rng, scrub_on):
        self.tb = tb
        self.rng = rng
        self.scrub_on = scrub_on
        self.amap = tb.host.model.map
        self.flipped = {}
        self.running = True
        self.scrub_index = {bursts_of(self.amap, 2 * half, 64)[0][:2]: half for half in range(BLOCKS * 4)}
        self.walker = None
        self.marks = [0, 0]

    def busy(self):
        return {expected.address // 8 for expected in self.tb.host.model.in_flight.values()
                if expected.address is not None}

    def follow_scrub(self):
        """A new BL16 RD of a block that no host request in flight can own is a scrub read, so
        its 64-byte block is where the walker is."""
        busy = self.busy()
        for sc, device in enumerate(self.tb.devices):
            for burst in device.read_log[self.marks[sc]:]:
                half = self.scrub_index.get((sc, burst.key()))
                if half is not None and half // 4 not in busy:
                    self.walker = half
            self.marks[sc] = len(device.read_log)

    def inject(self):
        tb = self.tb
        rng = self.rng
        busy = self.busy()
        for _ in range(20):
            if self.walker is not None and self.scrub_on() and rng.random() < 0.5:
                half = (self.walker + rng.randint(4, 48)) % (BLOCKS * 4)
            else:
                half = rng.randrange(BLOCKS * 4)
            block = half // 4
            if block in busy:
                continue
            sc, key, _ = bursts_of(self.amap, 2 * half, 64)[0]
            device = tb.devices[sc]
            rank, bank_group, bank, row, base, _ = key
            counts = []
            for column in rng.sample(range(base, base + 16), rng.randint(1, 3)):
                if device.outcome(rank, bank_group, bank, row, column) == ECC_CLEAN:
                    count = rng.choice((1, 1, 2))
                    device.inject(rng, rank, bank_group, bank, row, column, count)
                    counts.append(count)
            if counts:
                self.flipped.setdefault(block, []).append((tb.link_cycle, counts))
                return

    async def run(self):
        next_injection = self.tb.link_cycle + INJECT_EVERY
        while self.running:
            await ClockCycles(self.tb.dut.clk_link_i, 16)
            self.follow_scrub()
            if self.running and self.tb.link_cycle >= next_injection:
                self.inject()
                next_injection = self.tb.link_cycle + self.rng.randint(INJECT_EVERY // 2, INJECT_EVERY * 3 // 2)


# Commits

def power_words(power):
    enables = int(power["pd_en"]) * PWR_PD_EN | int(power["sr_en"]) * PWR_SR_EN | int(power["zq_en"]) * PWR_ZQ_EN
    return [(REG_PWR_CTRL, enables | POWER_RESET["t_pd"] << 8),
            (REG_PWR_IDLE, power["pd_idle"] | power["sr_idle"] << 16),
            (REG_ZQ_CTRL, power["zq_interval"]),
            (REG_ZQ_TIME, POWER_RESET["t_zqcal"] | POWER_RESET["t_zqlat"] << 16)]


def random_power(rng):
    return {"pd_en": rng.random() < 0.5, "sr_en": rng.random() < 0.4, "zq_en": rng.random() < 0.5,
            "pd_idle": rng.choice((8, 32, 120)), "sr_idle": rng.choice((300, 900, 2500)),
            "zq_interval": rng.randint(1, 4)}


def earlier_in_flight(tb, bit):
    """Requests to the rank in flight that were sent before its window opened."""
    window = tb.host.model.windows.get(bit)
    return [rid for rid, expected in tb.host.model.in_flight.items()
            if expected.window is not window and expected.address is not None and expected.address < BLOCKS * 8
            and tb.rank_bit(expected.address) == bit]


async def open_windows(tb, state, bits, label, limit=8000):
    """Requests to these ranks get either outcome from now on. Those already in flight expect
    the old one, so the COMMIT write waits until they are answered, while traffic to the
    ranks goes on."""
    for bit in bits:
        state.windows.append(tb.host.model.open_window(bit, outstanding=False))
    start = tb.link_cycle
    for bit in bits:
        while earlier_in_flight(tb, bit):
            if tb.link_cycle - start > limit:
                raise TestFailure(f"{label}: requests to rank bit {bit} unanswered after {limit} link cycles, "
                                  f"IDs {earlier_in_flight(tb, bit)[:8]}")
            await ClockCycles(tb.dut.clk_link_i, 16)


async def commit_step(tb, rng, state, load, number):
    """Shadow writes for a random set of groups and sub-channels, one commit, and the
    expectations of the models around it."""
    model = tb.host.model
    groups = [group for group in (GROUP_TIMING, GROUP_REFRESH, GROUP_SCHED, GROUP_SCRUB, GROUP_RETIRE)
              if rng.random() < 0.4]
    if not groups and rng.random() < 0.8:
        groups = [rng.choice((GROUP_TIMING, GROUP_REFRESH, GROUP_SCHED, GROUP_SCRUB, GROUP_RETIRE))]
    mask = rng.choice((0, 0, 1, 2))
    named = named_sub_channels(mask)
    notes = []
    swap_to = None
    mode_change = {}
    returning = []
    retiring = []

    if GROUP_TIMING in groups:
        select = rng.randrange(2)
        await tb.reg_write(REG_TIMING_SELECT, select)
        swap_to = TIMING_B if select else TIMING_RESET
        notes.append(f"timing set {'B' if select else 'A'}")

    if GROUP_REFRESH in groups:
        mode_2x = rng.random() < 0.5
        same_bank = rng.random() < 0.5
        await tb.reg_write(REG_REF_CTRL, ref_ctrl(mode_2x, same_bank, state.postpone, state.pullin))
        for sc in named:
            if state.mode_2x[sc] != mode_2x:
                mode_change[sc] = mode_2x
            state.mode_2x[sc] = mode_2x
        state.power = random_power(rng)
        for address, value in power_words(state.power):
            await tb.reg_write(address, value)
        notes.append(f"refresh {'2x' if mode_2x else '1x'}{' same-bank' if same_bank else ''}, power {state.power}")

    if GROUP_SCHED in groups:
        policy = rng.choice(PAGE_POLICIES)
        await tb.reg_write(REG_PAGE_POLICY, policy | rng.choice((8, 32, 64)) << 8)
        await tb.reg_write(REG_WATERMARK, rng.choice(WATERMARKS))
        await tb.reg_write(REG_QOS_MAP, rng.randrange(256))
        notes.append(f"page policy {policy}")

    if GROUP_SCRUB in groups:
        state.scrub_rate = rng.choice(SCRUB_RATES)
        await tb.reg_write(REG_SCRUB_RATE, state.scrub_rate)
        notes.append(f"scrub rate {state.scrub_rate}")

    retire_mask = state.retired
    if GROUP_RETIRE in groups:
        candidates = [2 * sc + rank for sc in named for rank in range(2)]
        bit = rng.choice(candidates)
        if state.retired >> bit & 1:
            returning.append(bit)
        elif bin(state.retired).count("1") < RETIRED_LIMIT:
            retiring.append(bit)
        retire_mask = state.retired
        for bit in retiring + returning:
            retire_mask ^= 1 << bit
        await tb.reg_write(REG_RETIRE, retire_mask)
        notes.append(f"RETIRE {retire_mask:04b}")

    await open_windows(tb, state, retiring + returning, f"commit {number}")
    for sc, mode_2x in mode_change.items():
        tb.devices[sc].mode_change_to = mode_2x

    since = tb.tck()
    mask_groups = sum(1 << group for group in groups)
    label = f"commit {number} of groups {mask_groups:#04x} on sub-channels {named}: {', '.join(notes) or 'none'}"
    await timed_commit(tb, mask_groups, mask, swap_to=swap_to, label=label)

    # a rank that slept during the commit gets its mode write when it wakes
    for sc in mode_change:
        device = tb.devices[sc]
        device.mode_change_to = None
        slept = {rank for tck, rank, name in device.power_log if tck >= since and name in ("SRE", "SRX")}
        for rank, device_state in enumerate(device.ranks):
            if (device_state.power_state != "self-refresh" and rank not in slept
                    and device_state.mode_2x != mode_change[sc]):
                tb.fail(f"{label}: sc{sc} rank {rank} runs in {'2x' if device_state.mode_2x else '1x'} "
                        f"mode after the commit")
    for bit in retiring:
        sc, rank = divmod(bit, 2)
        if tb.devices[sc].ranks[rank].power_state != "self-refresh":
            tb.fail(f"{label}: the commit ended before sc{sc} rank {rank} was in self-refresh")
    for bit in retiring + returning:
        model.close_window(bit, retired=bit in retiring)
    state.retired = retire_mask
    return groups


# Checks at the end

async def check_link_and_decoder(tb):
    crc, fault, errrsp, dropped, dropped_log, status = [
        await tb.reg_read(address) for address in (REG_ERR_LINK_CRC, REG_ERR_PKT_FAULT, REG_ERR_PKT_ERRRSP,
                                                   REG_ERR_DROPPED_ID, REG_LOG_DROPPED_ID, REG_STATUS)]
    problems = []
    # INIT_DONE, LINK_UP, no commit busy and the last one applied
    expected = {"ERR_LINK_CRC": (crc, tb.down.stats["corrupted"]), "ERR_PKT_FAULT": (fault, 0),
                "ERR_PKT_ERRRSP": (errrsp, tb.host.model.error_packets), "ERR_DROPPED_ID": (dropped, 0),
                "LOG_DROPPED_ID": (dropped_log, 0), "STATUS": (status, 0x13)}
    for name, (seen, wanted) in expected.items():
        if seen != wanted:
            problems.append(f"{name} {seen}, the model expects {wanted}")
    return expected, problems


def check_interrupts(status, counts):
    """INT_STATUS bits that the counters decide. A scrub CE may or may not set ECC_CE, so only
    host events require it."""
    problems = []
    required = {INT_LINK_CRC: counts["crc"] > 0, INT_PKT_ERRRSP: counts["errrsp"] > 0,
                INT_SCRUB_UE: counts["scrub_ue"] > 0}
    for bit, wanted in required.items():
        if bool(status & bit) != wanted:
            problems.append(f"INT_STATUS {status:#x}: bit {bit:#x} {'clear' if wanted else 'set'}")
    for bit, name in ((INT_PKT_FAULT, "PKT_FAULT"), (INT_DROPPED_ID, "DROPPED_ID"),
                      (INT_COMMIT_TIMEOUT, "COMMIT_TIMEOUT")):
        if status & bit:
            problems.append(f"INT_STATUS {status:#x}: {name} set")
    if counts["ce"] and not status & INT_ECC_CE:
        problems.append(f"INT_STATUS {status:#x}: ECC_CE clear after {counts['ce']} corrected beats")
    if counts["ue"] and not status & INT_ECC_UE:
        problems.append(f"INT_STATUS {status:#x}: ECC_UE clear after {counts['ue']} poisoned sectors")
    return problems


# Test

@cocotb.test()
async def stress(dut):
    rng = random.Random(cocotb.RANDOM_SEED * 7919 + 3)
    link_errors = rng.choice((0.0, 0.0, 0.003, 0.01))
    settings = Settings(map=random_map(rng), init_table=INIT_TABLE, ref_trefi=TREFI,
                        ref_ctrl=ref_ctrl(rng.random() < 0.5, False, rng.choice((2, 4)), rng.choice((2, 4))),
                        page_policy=rng.choice(PAGE_POLICIES) | 32 << 8, watermark=rng.choice(WATERMARKS),
                        response_credits=rng.choice((8, 24, 64)), response_release=(0, rng.choice((0, 20, 60))),
                        tx_backpressure=rng.choice((0.1, 0.3, 0.5)), rx_ready_gap=rng.choice((0.0, 0.1)),
                        down_error_rate=link_errors, up_error_rate=link_errors,
                        down_drop_rate=link_errors / 2, up_drop_rate=link_errors / 2,
                        watchdog_link_cycles=400000)
    power = random_power(rng)
    scrub_rate = rng.choice(SCRUB_RATES[1:])
    tb = StressBench(dut, settings)
    tb.extra_registers = power_words(power) + [(REG_SCRUB_RATE, scrub_rate)]
    await tb.bring_up()
    await write_timing_set(tb, REG_TIMING_B, TIMING_B)
    await tb.reg_write(REG_INT_ENABLE, INT_COMMIT_DONE)
    ledger = tb.attach_ledger()
    state = Committed(settings, settings.postpone, settings.pullin, power, scrub_rate)
    tb.log.info("stress: map %s, REF_CTRL %#x, power %s, scrub rate %d, link errors %.3f, "
                "back-pressure %.1f, response credits %d", settings.map, settings.ref_ctrl, power, scrub_rate,
                link_errors, settings.tx_backpressure, settings.response_credits)

    load = StressLoad(tb, random.Random(rng.random()), rng.choice((0.3, 0.5, 0.7)), rng.choice((48, 96, 128))).start()
    injector = Injector(tb, random.Random(rng.random()), lambda: state.scrub_rate > 0)
    cocotb.start_soon(injector.run())
    commits = []
    for number in range(COMMITS):
        # some ranks rest for a phase, so that power-down, self-refresh and ZQ come up
        load.idle = set(rng.sample(range(4), rng.choice((0, 0, 1, 2))))
        await ClockCycles(dut.clk_link_i, rng.randint(*STEP_LINK_CYCLES))
        commits.append(await commit_step(tb, rng, state, load, number))

    # every rank back in service, so that the blocks hit by errors can be read back
    load.idle = set()
    returning = [bit for bit in range(4) if state.retired >> bit & 1]
    if returning:
        await open_windows(tb, state, returning, "final return")
        await tb.reg_write(REG_RETIRE, 0)
        await timed_commit(tb, 1 << GROUP_RETIRE, label="final return to service")
        for bit in returning:
            tb.host.model.close_window(bit, retired=False)
        state.retired = 0
    await ClockCycles(dut.clk_link_i, 1000)
    injector.running = False
    await load.stop()
    await tb.wait_responses(limit_link_cycles=30000)
    await tb.idle_link(2000)
    await read_back(tb, set(injector.flipped))

    # scrub stops so that its counters settle with the host's
    await tb.reg_write(REG_SCRUB_RATE, 0)
    await timed_commit(tb, 1 << GROUP_SCRUB, label="scrub off")
    await tb.idle_link(400)
    tb.finish()

    ce, ue = await check_counters(tb, ledger)
    scrub_ce, scrub_ue, problems = await check_scrub(tb, ledger)
    link_counts, more = await check_link_and_decoder(tb)
    problems += more
    status = await tb.reg_read(REG_INT_STATUS)
    problems += check_interrupts(status, {"crc": link_counts["ERR_LINK_CRC"][0],
                                          "errrsp": link_counts["ERR_PKT_ERRRSP"][0],
                                          "ce": ce, "ue": ue, "scrub_ue": scrub_ue})
    counts = {}
    for device in tb.devices:
        for name, value in device.counts.items():
            counts[name] = counts.get(name, 0) + value
    windows = {}
    for window in state.windows:
        kind = windows.setdefault("return" if window.returning else "retire", {"retired": 0, "served": 0})
        for outcome, count in window.counts.items():
            kind[outcome] += count
    power_events = {}
    for device in tb.devices:
        for _, _, name in device.power_log:
            power_events[name] = power_events.get(name, 0) + 1
        power_events["ZQ"] = power_events.get("ZQ", 0) + sum(1 for entry in device.zq_log if entry[2] == "start")
    report(f"STRESS seed={tb.seed} requests={load.sent} responses={tb.host.responses} "
           f"commits={len(commits)} groups={sorted(set(g for c in commits for g in c))} "
           f"retired_answers={len(tb.host.model.retired_answers)} window_answers={windows} faults={load.faults} "
           f"injected_blocks={len(injector.flipped)} poisoned={ledger.poisoned} host_ce={ce} host_ue={ue} "
           f"scrub_ce={scrub_ce} scrub_ue={scrub_ue} ambiguous={ledger.ambiguous} "
           f"perhaps_forwarded={len(ledger.perhaps_forwarded())} "
           f"link_crc={link_counts['ERR_LINK_CRC'][0]} commands={counts} power={power_events} "
           f"mem_cycles={tb.mem_cycle}")
    assert not problems, "; ".join(problems)
    assert load.sent > 2000, f"only {load.sent} requests sent"


# seeds that fail on the block as it is, with the reason seen
FAILING = {}


def cases():
    for seed in stress_seeds():
        reason = FAILING.get(seed)
        marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
        yield pytest.param(seed, marks=marks)


@pytest.mark.parametrize("seed", list(cases()))
def test_stress(seed):
    run_top("stress", "stress", seed)
