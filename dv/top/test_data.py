"""Random read and write data integrity against the reference model."""

import random

import cocotb
import pytest

from lmb_top_common import random_traffic, run_top, seeds
from lmb_tb import Settings, Testbench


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


@pytest.mark.parametrize("seed", seeds("random_data"))
def test_random_data(seed):
    run_top("data", "random_data", seed)


@pytest.mark.parametrize("seed", seeds("random_data_backpressure"))
def test_random_data_backpressure(seed):
    run_top("data", "random_data_backpressure", seed)
