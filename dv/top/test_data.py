"""Random read and write data integrity against the reference model."""

import random

import cocotb
import pytest

from lmb_link_host import Request
from lmb_top_common import place, random_traffic, run_top, seeds
from lmb_tb import Settings, Testbench

SIZES = (32, 64, 128, 256)


async def integrity(dut, settings, count, **traffic):
    tb = Testbench(dut, settings)
    await tb.bring_up()
    rng = random.Random(tb.seed + 100)
    sent = await random_traffic(tb, count, rng, **traffic)
    await tb.wait_responses()
    await tb.idle_link(200)
    tb.log.info("sent %d requests, %d responses, %d dropped", sent, tb.host.responses, len(tb.host.model.dropped))
    tb.finish()
    assert tb.host.responses == sent, f"{tb.host.responses} responses to {sent} requests"
    return tb


@cocotb.test()
async def random_data(dut):
    await integrity(dut, Settings(), 500)


@cocotb.test()
async def random_data_backpressure(dut):
    settings = Settings(response_credits=3, response_release=(0, 40), tx_backpressure=0.4,
                        rx_ready_gap=0.2, timing=dict(__import__("lmb_tb").TIMING_SLOW),
                        cl=40, cwl=38)
    tb = await integrity(dut, settings, 250)

    # Response credits used up
    exhausted = tb.host.link.stats["credits_exhausted"]
    tb.log.info("response credits used up %d times", exhausted)
    assert exhausted > 0, "the response credits were never used up"


@cocotb.test()
async def short_data(dut):
    """Every size written to and read from four blocks, then random traffic on them. A
    microsecond of the synthesized lmb_top takes minutes in Icarus, so make gls-selftest
    runs this test rather than random_data."""
    tb = Testbench(dut, Settings())
    await tb.bring_up()
    host = tb.host
    rng = random.Random(tb.seed + 200)
    blocks = [0x900 + 37 * i for i in range(4)]

    # One write of each size, then reads of each size from every block
    writes = [Request(1, host.allocate_rid(), size, place(rng, size, block), tb.random_data(size))
              for size, block in zip(SIZES, blocks)]
    host.send_requests(2, writes)
    await tb.wait_responses()
    reads = [Request(0, host.allocate_rid(), size, place(rng, size, block)) for size in SIZES for block in blocks]
    host.send_requests(1, reads)
    await tb.wait_responses()

    # Reads and writes of both classes in flight together
    sent = len(writes) + len(reads)
    sent += await random_traffic(tb, 24, rng, blocks=blocks, gap=(0, 4))
    await tb.wait_responses()
    await tb.idle_link(64)
    tb.log.info("sent %d requests, %d responses", sent, host.responses)
    tb.finish()
    assert host.responses == sent, f"{host.responses} responses to {sent} requests"


@pytest.mark.parametrize("seed", seeds("random_data"))
def test_random_data(seed):
    run_top("data", "random_data", seed)


@pytest.mark.parametrize("seed", seeds("random_data_backpressure"))
def test_random_data_backpressure(seed):
    run_top("data", "random_data_backpressure", seed)


@pytest.mark.parametrize("seed", seeds("short_data"))
def test_short_data(seed):
    run_top("data", "short_data", seed)
