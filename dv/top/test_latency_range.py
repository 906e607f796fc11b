"""Random traffic at CL and CWL pairs across the range that LAT supports."""

import random
from typing import NamedTuple

import cocotb
import pytest

from lmb_ddr5 import TIMING_RESET, WR
from lmb_link_host import Request
from lmb_ref import AddressMap
from lmb_tb import REG_LAT, Settings, Testbench
from lmb_top_common import place, random_traffic, regress_cases, run_top
from test_phy_delay import write_sectors_waiting

# DDR5 counts the write-side limits from the end of the write burst and the turnarounds of
# the data bus from the data of both commands, so these move with CL and CWL. The reset set
# is that of CL 36 and CWL 34, and each rule gives its reset value there. A burst is 8 tCK.
BURST_TCK = 8


def data_bus_rules(cl, cwl):
    return {
        # RD data, then 4 tCK of postamble, preamble and turnaround before the WR data
        "T_RTW": cl - cwl + BURST_TCK + 4,
        # WR data of one rank, then the same gap before RD data of the other
        "T_WTR_RANK": cwl - cl + BURST_TCK + 4,
        # tWTR_S, tWTR_L and tWR after the last WR beat, 2.5, 10 and 30 ns at 2,200 MHz
        "T_WTR_S": cwl + BURST_TCK + 6,
        "T_WTR_L": cwl + BURST_TCK + 22,
        "T_WR": cwl + BURST_TCK + 66,
    }


def timing_for(cl, cwl):
    """The reset set with every latency-bound limit raised where the pair needs more."""
    timing = dict(TIMING_RESET)
    for name, value in data_bus_rules(cl, cwl).items():
        timing[name] = max(timing[name], value)
    return timing


# CL two above CWL as DDR5 pairs them, and odd latencies, which put the first WR beat in the
# middle of a memory cycle's beats. Then the largest of both, and the widest gaps either way.
LATENCIES = {
    "smallest_cwl": (30, 28),
    "cwl_40": (42, 40),
    "cwl_64": (66, 64),
    "odd_latencies": (81, 79),
    "cwl_96": (98, 96),
    "largest_cl_and_cwl": (120, 120),
    "smallest_cwl_largest_cl": (120, 28),
    "largest_cwl_cl_30": (30, 120),
}

SIZES = (32, 64, 128, 256)
# 64-byte writes of the row-hit stream per sub-channel, then writes of every size, then random
# requests
FASTEST = 96
WRITE_STREAM = 200
MIXED = 500
PACKET_WRITES = (8, 16)
SUB_CHANNELS = 2
# BL16 WRs 8 tCK apart bring a sector a memory cycle, and 14 of them fill the beat queue at
# CWL 120 (PHY interface, Beat queue), so the row-hit stream must give a run at least this long
# on each sub-channel
FASTEST_RUN = 16


class Run(NamedTuple):
    writes: int
    longest: int
    first_tck: int
    last_tck: int


def write_runs(tb):
    """Per sub-channel, the WRs on CA since the last datapath reset, the longest run of them
    8 tCK apart and the tCK of its first and last WR."""
    out = []
    for device in tb.devices:
        ticks = sorted(tck for tck, name, _, _, _ in device.commands
                       if name == WR and tck >= 4 * tb.phy.cleared_at)
        best = Run(len(ticks), 0, None, None)
        start = 0
        for index in range(len(ticks)):
            if index and ticks[index] - ticks[index - 1] != 8:
                start = index
            if index - start + 1 > best.longest:
                best = Run(len(ticks), index - start + 1, ticks[start], ticks[index])
        out.append(best)
    return out


def filling_writes(cwl):
    """BL16 WRs 8 tCK apart in tCK phase 2 that fill the beat queue at this CWL. Their sectors
    arrive one a memory cycle, and the queue holds as many as the longest wait in cycles
    (PHY interface, Beat queue)."""
    wait = (4 + 2 * cwl + 7) // 8 - 3
    return (wait + 1) // 2


def shared_writes(runs):
    """WRs of each sub-channel's longest run that lie in the time that all the runs share, the
    fewest over the sub-channels."""
    if any(run.longest == 0 for run in runs):
        return 0
    first = max(run.first_tck for run in runs)
    last = min(run.last_tck for run in runs)
    return min(sum(1 for tck in range(run.first_tck, run.last_tck + 1, 8) if first <= tck <= last)
               for run in runs)


def row_hit_blocks(rng, count):
    """Blocks of one row and bank in each bank group of rank 0 in turn, so that their WRs can
    go out 8 tCK apart, count of them on each sub-channel. The sub-channels alternate, so that
    the writes of both reach the block at the same time."""
    amap = AddressMap()
    bank, row = rng.randrange(4), rng.randrange(1 << 12)

    def spread(value, positions):
        return sum((value >> index & 1) << position for index, position in enumerate(positions))

    blocks = []
    for index in range(count):
        for sc in range(SUB_CHANNELS):
            address = (sc << amap.sc_bit | spread(index % 8, amap.bg_bits) | spread(bank, amap.ba_bits)
                       | spread(index // 8 % 16, amap.col_bits) | row << amap.row_base)
            blocks.append(address >> 8)
    return blocks


def queue_writes(tb, rng, blocks, sizes):
    """One write to each block, every packet queued at once, so that the host sends them as
    fast as its write credits allow."""
    host = tb.host
    requests = []
    for block in blocks:
        size = rng.choice(sizes)
        requests.append(Request(1, host.allocate_rid(), size, place(rng, size, block), tb.random_data(size),
                                priority=rng.randrange(4), thread=rng.randrange(256)))
    sent = 0
    while sent < len(requests):
        step = rng.randint(*PACKET_WRITES)
        host.send_requests(2, requests[sent:sent + step])
        sent += step
    return len(requests)


def read_back(tb, blocks):
    """A 256-byte read of every block, checked against the reference model's image."""
    host = tb.host
    host.send_requests(1, [Request(0, host.allocate_rid(), 256, block * 8) for block in blocks])
    return len(blocks)


async def latency_pair(dut, cl, cwl):
    settings = Settings(cl=cl, cwl=cwl, timing=timing_for(cl, cwl), record_commands=True)
    tb = Testbench(dut, settings)
    tb.phy.record = True
    await tb.bring_up()
    lat = await tb.reg_read(REG_LAT)
    assert lat == cl | cwl << 8, f"LAT reads {lat:#06x}, {cl | cwl << 8:#06x} was written"
    rng = random.Random(tb.seed + 1400)

    # Row-hit stream, writes of every size, random requests of both classes over the blocks
    # written and as many fresh ones, then every block read back
    stream = row_hit_blocks(rng, FASTEST)
    sent = queue_writes(tb, rng, stream, (64,))
    await tb.wait_responses()
    written = rng.sample(range(1 << 20), WRITE_STREAM)
    sent += queue_writes(tb, rng, written, SIZES)
    await tb.wait_responses()
    pool = stream + written + rng.sample(range(1 << 20), len(stream) + WRITE_STREAM)
    sent += await random_traffic(tb, MIXED, rng, blocks=pool, gap=(0, 2), max_outstanding=120)
    await tb.wait_responses()
    sent += read_back(tb, pool)
    await tb.wait_responses()
    await tb.idle_link(200)

    runs = write_runs(tb)
    shared = shared_writes(runs)
    depths, problems = write_sectors_waiting(tb)
    tb.log.info("CL %d CWL %d: sent %d requests, %d responses, per sub-channel WRs and longest run "
                "8 tCK apart %s, %d WRs of each run at the same time, at most %s WR sectors "
                "between WR and last beat", cl, cwl, sent, tb.host.responses,
                [(run.writes, run.longest, run.first_tck, run.last_tck) for run in runs], shared, depths)
    tb.finish()
    assert tb.host.responses == sent, f"{tb.host.responses} responses to {sent} requests"
    assert not problems, "; ".join(problems)
    short = [f"sc{sc} {run.longest}" for sc, run in enumerate(runs) if run.longest < FASTEST_RUN]
    assert not short, f"the row-hit stream gave at most {', '.join(short)} WRs 8 tCK apart, " \
        f"{FASTEST_RUN} are needed on each sub-channel"
    assert shared >= filling_writes(cwl), \
        f"the longest runs of the sub-channels shared the time of {shared} WRs, " \
        f"{filling_writes(cwl)} fill both beat queues at CWL {cwl}"


@cocotb.test()
async def smallest_cwl(dut):
    await latency_pair(dut, *LATENCIES["smallest_cwl"])


@cocotb.test()
async def cwl_40(dut):
    await latency_pair(dut, *LATENCIES["cwl_40"])


@cocotb.test()
async def cwl_64(dut):
    await latency_pair(dut, *LATENCIES["cwl_64"])


@cocotb.test()
async def odd_latencies(dut):
    await latency_pair(dut, *LATENCIES["odd_latencies"])


@cocotb.test()
async def cwl_96(dut):
    await latency_pair(dut, *LATENCIES["cwl_96"])


@cocotb.test()
async def largest_cl_and_cwl(dut):
    await latency_pair(dut, *LATENCIES["largest_cl_and_cwl"])


@cocotb.test()
async def smallest_cwl_largest_cl(dut):
    await latency_pair(dut, *LATENCIES["smallest_cwl_largest_cl"])


@cocotb.test()
async def largest_cwl_cl_30(dut):
    await latency_pair(dut, *LATENCIES["largest_cwl_cl_30"])


# tests that fail on the block as it is, with the reason seen
FAILING = {}


@pytest.mark.parametrize("testcase,seed", list(regress_cases("latency_range", LATENCIES, FAILING)))
def test_latency_range(testcase, seed):
    run_top("latency_range", testcase, seed)
