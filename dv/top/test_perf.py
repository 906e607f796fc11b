"""Measured figures: unloaded read latency, bus occupancy and link overhead."""

import random
import statistics

import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time

from lmb_format import KIND_READ, KIND_RESP, KIND_WRITE
from lmb_link_host import Request
from lmb_tb import LINK_PERIOD_PS, MEM_PERIOD_PS, TCK_PS, Settings, Testbench, report_figure
from lmb_top_common import place, run_top, seeds

LATENCY_TARGET = 48
READ_TARGET = 0.70
MIX_TARGET = 0.60
BYTES_PER_READ_TARGET = 8

REG_SCRUB_RATE = 0x058
SCRUB_GROUP = 1 << 3

# Every size gets this many trials, interleaved in a random order. A rank is refreshed
# about every 8,580 tCK once its pull-in is done, so a few trials meet a refresh.
LATENCY_SIZES = (32, 64, 128, 256)
LATENCY_TRIALS = 12
LATENCY_GAP = 300

# No target is set for a single-bank stream. With every burst at the
# slot-rounded T_CCD_L the bus carries exactly the DRAM limit, and the tolerance covers the
# start and end of the window and a refresh that falls into it beyond its own T_RFC.
STREAM_TOLERANCE = 0.05
STREAM_WARM = 300
STREAM_WINDOW = 2000
STREAM_OUTSTANDING = 32


def even(tck):
    return tck + (tck & 1)


def bursts(unit, size):
    """Beats of each burst of a read, lowest 64 bytes first (16 for BL16, 8 for BC8)."""
    sectors = set(range(unit % 8, unit % 8 + size // 32))
    halves = sorted({sector // 2 for sector in sectors})
    return [16 if {2 * half, 2 * half + 1} <= sectors else 8 for half in halves]


def dram_time(timing, cl, beats):
    """tCK that a read of these bursts needs at the DRAM (interface specification, Latency)."""
    spacing = even(max(timing["T_CCD_L"], 8))
    return even(timing["T_RCD"]) + (len(beats) - 1) * spacing + cl + beats[-1] // 2


def link_cycles(tck):
    return tck * TCK_PS / LINK_PERIOD_PS


def link_to_tck(cycle):
    """tCK of the command pins at the edge that takes a flit in this link cycle. Both clocks
    rise at time 0 and the loops count falling edges, so link cycle k ends k link periods
    in, and memory cycle m, which holds tCK 4m to 4m + 3, starts m - 1 memory periods in."""
    return cycle * LINK_PERIOD_PS / TCK_PS + 4


def held_spans(commands, timing, rank, bank, mode_2x):
    """Spans [start, end) in tCK in which the rank was held for a refresh or a wake-up, from
    the device model's record of its commands (interface specification, Latency)."""
    mine = [(tck, name, first) for tck, name, command_rank, first, _ in commands if command_rank == rank]
    rfc = timing["T_RFC2"] if mode_2x else timing["T_RFC1"]
    spans = []
    asleep = None
    woken = False
    for index, (tck, name, first) in enumerate(mine):
        if name == "REFab":
            spans.append((tck, tck + rfc))
            woken = False
        elif name == "REFsb" and (first >> 6) & 3 == bank:
            spans.append((tck, tck + timing["T_RFCSB"]))
        elif name == "PREab":
            following = next((other for _, other, _ in mine[index + 1:]), None)
            if following in ("REFab", "REFsb", "SRE"):
                spans.append((tck, tck + timing["T_RP"]))
        elif name in ("PDE", "SRE"):
            asleep = (name, tck)
        elif name == "NOP" and asleep is not None:
            kind, since = asleep
            spans.append((since, tck + (timing["T_XP"] if kind == "PDE" else timing["T_XS"])))
            woken = kind == "SRE"
            asleep = None
        elif name == "MRW" and woken and (first >> 5) & 0xFF == 4:
            spans.append((tck, tck + timing["T_MRD"]))
    return spans


def covered(spans, low, high):
    """tCK of [low, high) that the union of the spans covers."""
    total = 0
    reach = low
    for start, end in sorted(spans):
        start = max(start, reach)
        end = min(end, high)
        if end > start:
            total += end - start
            reach = end
    return total


def act_row(second):
    """Row bits R17:R4 from the second tCK of an ACT."""
    return (second & 0x1FFF) | (second >> 13 & 1) << 13


def bank_of(first):
    return (first >> 8) & 7, (first >> 6) & 3


async def check_time_base(tb):
    """link_to_tck holds only while each clock's rising edges fall on whole periods from 0."""
    await RisingEdge(tb.dut.clk_link_i)
    link_skew = get_sim_time("ps") - tb.link_cycle * LINK_PERIOD_PS
    await RisingEdge(tb.dut.clk_mem_i)
    mem_skew = get_sim_time("ps") - tb.mem_cycle * MEM_PERIOD_PS
    assert link_skew == 0 and mem_skew == 0, \
        f"clock edges off the time base by {link_skew} ps (link) and {mem_skew} ps (memory)"


async def stop_scrub(tb):
    """A scrub read is a request of its own, so it would keep the DRAM from being idle."""
    await tb.reg_write(REG_SCRUB_RATE, 0)
    await tb.commit(SCRUB_GROUP)


@cocotb.test()
async def latency(dut):
    """Unloaded reads of every size to closed banks, each judged against the target with its
    DRAM time and any time its rank was held for a refresh or a wake-up excluded."""
    tb = Testbench(dut, Settings(record_commands=True, watchdog_link_cycles=60000))
    await tb.bring_up()
    await stop_scrub(tb)
    tb.log_flits = True
    s = tb.settings
    rng = random.Random(tb.seed + 700)
    order = [size for size in LATENCY_SIZES for _ in range(LATENCY_TRIALS)]
    rng.shuffle(order)
    results = {size: [] for size in LATENCY_SIZES}
    problems = []

    await check_time_base(tb)

    for trial, size in enumerate(order):
        await tb.idle_link(LATENCY_GAP)
        mark_rx = len(tb.rx_log)
        mark_tx = len(tb.tx_log)
        unit = place(rng, size, rng.randrange(1 << 20))
        sc, rank, bank_group, bank, row, _ = s.map.locate(unit * 32)
        device = tb.devices[sc]
        mark_commands = len(device.commands)
        tb.host.send_requests(1, [Request(0, tb.host.allocate_rid(), size, unit)])
        await tb.wait_responses(limit_link_cycles=5000)
        taken = [c for c, kind, _ in tb.rx_log[mark_rx:] if kind == KIND_READ]
        answered = [c for c, kind, _, _ in tb.tx_log[mark_tx:] if kind == KIND_RESP]
        if not taken or not answered:
            problems.append(f"trial {trial}: request or response flit not seen")
            continue
        beats = bursts(unit, size)
        dram = dram_time(s.timing, s.cl, beats)

        # the read's own ACT and RD, found in the device model's record
        recent = device.commands[mark_commands:]
        own = [(tck, name, first, second) for tck, name, command_rank, first, second in recent
               if command_rank == rank and name in ("ACT", "RD") and bank_of(first) == (bank_group, bank)]
        opened = [tck for tck, name, _, second in own if name == "ACT" and act_row(second) == row >> 4]
        if not opened:
            problems.append(f"trial {trial}: no ACT of the read's row")
            continue
        reads = [tck for tck, name, _, _ in own if name == "RD" and tck > opened[0]]
        if len(reads) != len(beats):
            problems.append(f"trial {trial}: {len(reads)} RD for a {size}-byte read of {len(beats)} bursts")
            continue

        # another request's command, or a rank command that holds no span, means the read
        # was not unloaded
        arrival = link_to_tck(taken[-1])
        spans = held_spans(device.commands, s.timing, rank, bank, s.mode_2x)
        mine = {opened[0]} | set(reads) | {start for start, _ in spans}
        others = [(tck, name, command_rank) for tck, name, command_rank, _, _ in recent
                  if arrival <= tck <= reads[-1] and tck not in mine
                  and (name in ("ACT", "RD", "WR", "PRE", "PREsb")
                       or name in ("MRW", "MPC") and command_rank == rank)]
        if others:
            problems.append(f"trial {trial}: other commands {others} on sub-channel {sc} with the read")
        held = covered(spans, arrival, opened[0])
        figure = answered[0] - taken[-1] - link_cycles(dram) - link_cycles(held)
        results[size].append((trial, figure, held))
        if held:
            tb.log.info("trial %d, %d bytes: rank held %.1f tCK after the read arrived", trial, size, held)

    late = []
    for size in LATENCY_SIZES:
        figures = [figure for _, figure, _ in results[size]]
        if not figures:
            problems.append(f"no {size}-byte trial could be judged")
            continue
        dram = dram_time(s.timing, s.cl, bursts(0, size))
        trials = [(trial, round(figure, 1), round(held, 1)) for trial, figure, held in results[size]]
        tb.log.info("%d-byte reads, DRAM time %d tCK (%.1f link cycles) excluded, (trial, figure, tCK held): %s",
                    size, dram, link_cycles(dram), trials)
        report_figure(f"latency_{size}", round(max(figures), 1), "link_cycles", "<=", LATENCY_TARGET,
                      median=round(statistics.median(figures), 1), trials=len(figures),
                      held_trials=sum(1 for _, _, held in results[size] if held), dram_tck=dram)
        late += [(size, trial, round(figure, 1)) for trial, figure, _ in results[size] if figure > LATENCY_TARGET]
    tb.finish()
    assert not problems, "; ".join(problems)
    assert not late, f"trials over {LATENCY_TARGET} link cycles (size, trial, figure): {late}"


async def keep_busy(tb, rng, write_share, window_cycles):
    """Random 64-byte requests over every bank of both ranks, measured after a warm-up."""
    host = tb.host
    warm = 400
    start = tb.link_cycle
    measuring = False
    start_up = 0
    mark_link = 0
    while True:
        now = tb.link_cycle
        if not measuring and now - start > warm:
            measuring = True
            tb.measure_bus = True
            start_up = tb.up_class_flits
            mark_link = now
        if measuring and tb.bus_cycles >= window_cycles:
            tb.measure_bus = False
            break
        # reads are capped by the block's 128 tags, writes by its write credits, and
        # a batch goes out only when both have room so that the mix stays as asked
        reads_out = sum(1 for rid in host.request_write if host.request_write[rid] == 0)
        backlog = len(host.link.streams[KIND_WRITE].packets)
        if reads_out < 112 and backlog < 2:
            batch_reads = []
            batch_writes = []
            for _ in range(8):
                unit = rng.randrange(1 << 31) & ~1
                if rng.random() < write_share:
                    if not host.blocked(2, unit // 8, 1):
                        batch_writes.append(Request(1, host.allocate_rid(), 64, unit, tb.random_data(64)))
                elif not host.blocked(1, unit // 8, 0):
                    batch_reads.append(Request(0, host.allocate_rid(), 64, unit))
            if batch_reads:
                host.send_requests(1, batch_reads)
            if batch_writes:
                host.send_requests(2, batch_writes)
        await ClockCycles(tb.dut.clk_link_i, 2)
    link_cycles = tb.link_cycle - mark_link
    occupancy = [beats / (8 * tb.bus_cycles) for beats in tb.bus_beats]
    upstream = (tb.up_class_flits - start_up) / max(1, link_cycles)
    return occupancy, upstream


@cocotb.test()
async def bandwidth_read(dut):
    tb = Testbench(dut, Settings(response_credits=64, watchdog_link_cycles=40000))
    await tb.bring_up()
    rng = random.Random(tb.seed + 800)
    occupancy, upstream = await keep_busy(tb, rng, 0.0, 3000)
    await tb.wait_responses()
    tb.finish()
    met = report_figure("read_bandwidth", min(occupancy), "bus_share", ">=", READ_TARGET,
                        sc0=occupancy[0], sc1=occupancy[1])
    report_figure("read_upstream_link", upstream, "link_share")
    assert met, f"read occupancy {occupancy}, target {READ_TARGET}"


@cocotb.test()
async def bandwidth_mix(dut):
    tb = Testbench(dut, Settings(response_credits=64, watchdog_link_cycles=40000))
    await tb.bring_up()
    rng = random.Random(tb.seed + 900)
    occupancy, upstream = await keep_busy(tb, rng, 1 / 3, 3000)
    await tb.wait_responses()
    tb.finish()
    met = report_figure("mix_bandwidth", min(occupancy), "bus_share", ">=", MIX_TARGET,
                        sc0=occupancy[0], sc1=occupancy[1])
    report_figure("mix_upstream_link", upstream, "link_share")
    assert met, f"mixed occupancy {occupancy}, target {MIX_TARGET}"


@cocotb.test()
async def link_overhead(dut):
    tb = Testbench(dut, Settings(response_credits=64))
    await tb.bring_up()
    rng = random.Random(tb.seed + 1000)
    host = tb.host
    flits_before = host.link.sent_per_kind[KIND_READ]
    reads = 0
    for _ in range(60):
        window = rng.randrange(1 << 16) * 2048
        units = rng.sample(range(0, 2048, 2), 8)
        host.send_requests(1, [Request(0, host.allocate_rid(), 64, window + u) for u in units])
        reads += 8
        while len(host.outstanding()) > 96:
            await ClockCycles(tb.dut.clk_link_i, 4)
    await tb.wait_responses()
    tb.finish()
    per_read = 64 * (host.link.sent_per_kind[KIND_READ] - flits_before) / reads
    met = report_figure("link_bytes_per_read", per_read, "bytes", "<=", BYTES_PER_READ_TARGET, reads=reads)
    assert met, f"{per_read:.2f} link bytes per read, target {BYTES_PER_READ_TARGET}"


@cocotb.test()
async def single_bank_stream(dut):
    """256-byte reads that all hit one row of one bank, so that only T_CCD_L spaces their
    bursts. Data-bus occupancy of the sub-channel beside the DRAM limit."""
    tb = Testbench(dut, Settings(response_credits=64, record_commands=True, watchdog_link_cycles=30000))
    await tb.bring_up()
    await stop_scrub(tb)
    s = tb.settings
    host = tb.host
    rng = random.Random(tb.seed + 1100)

    # the 16 blocks of one row differ only in the column selects C9:C6 of the map
    columns = sum(1 << bit for bit in s.map.col_bits)
    base = rng.randrange(s.map.capacity << 16) & ~columns & ~0xFF
    addresses = [base | sum((k >> index & 1) << bit for index, bit in enumerate(s.map.col_bits))
                 for k in range(16)]
    places = {s.map.locate(address)[:5] for address in addresses}
    assert len(places) == 1, f"the stream's blocks map to {sorted(places)}"
    sc, rank, bank_group, bank, row = places.pop()

    start = tb.mem_cycle
    window = None
    index = 0
    while window is None or tb.bus_cycles < STREAM_WINDOW:
        if window is None and tb.mem_cycle - start >= STREAM_WARM:
            tb.measure_bus = True
            window = tb.mem_cycle
        if len(host.outstanding()) < STREAM_OUTSTANDING:
            batch = []
            for _ in range(8):
                batch.append(Request(0, host.allocate_rid(), 256, addresses[index % 16] >> 5))
                index += 1
            host.send_requests(1, batch)
        await ClockCycles(dut.clk_link_i, 4)
    tb.measure_bus = False
    low, high = window * 4, (window + tb.bus_cycles) * 4
    await tb.wait_responses()

    # what the DRAM allows, and the time the rank was held for refresh in the window
    device = tb.devices[sc]
    limit = 8 / even(max(s.timing["T_CCD_L"], 8))
    held = covered(held_spans(device.commands, s.timing, rank, bank, s.mode_2x), low, high)
    floor = (1 - STREAM_TOLERANCE) * limit * (1 - held / (high - low))
    occupancy = tb.bus_beats[sc] / (8 * tb.bus_cycles)

    # burst spacing inside a request (C5:C4 one up) and between requests
    in_window = [(tck, name, command_rank, first, second) for tck, name, command_rank, first, second
                 in device.commands if low <= tck < high]
    reads = [(tck, second >> 2 & 3) for tck, name, _, _, second in in_window if name == "RD"]
    inside = [later - earlier for (earlier, part), (later, next_part) in zip(reads, reads[1:])
              if next_part == part + 1]
    between = [later - earlier for (earlier, part), (later, next_part) in zip(reads, reads[1:])
               if next_part != part + 1]
    strays = [(tck, name, command_rank, bank_of(first)) for tck, name, command_rank, first, _ in in_window
              if name in ("ACT", "RD", "WR", "PRE") and (command_rank, bank_of(first)) != (rank, (bank_group, bank))]
    acts = sum(1 for _, name, _, _, _ in in_window if name == "ACT")

    report_figure("single_bank_read_stream", occupancy, "bus_share", dram_limit=limit, floor=floor,
                  burst_gap=statistics.median(inside) if inside else 0,
                  request_gap=statistics.median(between) if between else 0,
                  acts=acts, held=held, sc=sc)
    tb.finish()
    assert reads and not strays, f"{len(reads)} RD in the window, commands off the stream's bank: {strays[:8]}"
    assert occupancy >= floor, \
        f"single-bank 256-byte stream fills {occupancy:.3f} of the bus, DRAM limit {limit:.3f}, " \
        f"floor {floor:.3f} (bursts {statistics.median(inside) if inside else 0} tCK apart in a request)"


CASES = ["latency", "bandwidth_read", "bandwidth_mix", "link_overhead", "single_bank_stream"]

# tests that fail on the block as it is, with the reason seen
FAILING = {
    "single_bank_stream": "separate requests to one bank issue 20 tCK apart where the slot-rounded "
                          "T_CCD_L allows 12, so the stream fills 57.2% of the bus against a floor of "
                          "63.3%",
}


def cases():
    for testcase in CASES:
        marks = [pytest.mark.xfail(strict=True, reason=FAILING[testcase])] if testcase in FAILING else []
        yield pytest.param(testcase, marks=marks)


@pytest.mark.parametrize("testcase", list(cases()))
@pytest.mark.parametrize("seed", seeds("perf"))
def test_perf(testcase, seed):
    run_top("perf", testcase, seed)
