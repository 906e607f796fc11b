"""Each reset alone in mid-traffic, and the first access after it ends."""

import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from lmb_format import CREDIT_NONE, KIND_READ, PAYLOAD_BYTES, TYPE_READ, make_flit, pack_link_header
from lmb_link_host import Request, build_packet
from lmb_tb import (REG_DEST_ID, REG_ID, REG_LAT, REG_RELEASE_CYCLES, REG_STATUS, STATUS_INIT_DONE,
                    Settings, Testbench)
from lmb_top_common import place, random_traffic, run_top, seeds

# long enough that the reset port checks, which start 8 link cycles into a reset, see most of it
FIRST_FLIT_RESET_CYCLES = 40


async def datapath_case(dut, which):
    tb = Testbench(dut, Settings(check_reset_ports=True))
    await tb.bring_up()
    rng = random.Random(tb.seed + 500)
    pulses = len(tb.dram_reset_pulses)
    mrw_before = [device.counts.get("MRW", 0) for device in tb.devices]
    generator = cocotb.start_soon(random_traffic(tb, 10000, rng, gap=(0, 4)))
    await ClockCycles(dut.clk_link_i, 1500)
    generator.cancel()
    in_flight = len(tb.host.outstanding())
    tb.log.info("%s reset with %d requests in flight", which, in_flight)
    await tb.datapath_reset(which)
    released = tb.link_cycle

    # the port comes back and the host must bring the link up again
    await tb.wait_ready(limit_link_cycles=15000)
    tb.log.info("link up again %d link cycles after release", tb.link_cycle - released)
    # the flit presented in the first ready cycle is taken, and bring-up proves it was used
    if tb.first_ready_after is None:
        tb.fail("rx_ready_o never rose after the datapath reset")
    else:
        tb.log.info("rx_ready_o first high %d link cycles after release, flit presented %s",
                    *tb.first_ready_after)
    if tb.host.lost_links < 1:
        tb.fail("the host never saw INIT from the block after the datapath reset")
    if len(tb.dram_reset_pulses) <= pulses:
        tb.fail("DRAM RESET_n was not pulsed again after the datapath reset")
    mrw_after = [device.counts.get("MRW", 0) for device in tb.devices]
    if mrw_after == mrw_before:
        tb.fail("the initialization table was not played again")
    sent = await random_traffic(tb, 200, rng)
    await tb.wait_responses()
    await tb.idle_link(200)
    tb.finish()
    assert in_flight > 0, "no request was in flight at the reset"
    assert sent > 0


@cocotb.test()
async def link_reset(dut):
    await datapath_case(dut, "link")


@cocotb.test()
async def mem_reset(dut):
    await datapath_case(dut, "mem")


@cocotb.test()
async def register_reset(dut):
    tb = Testbench(dut, Settings(check_reset_ports=True))
    await tb.bring_up()
    # a link loss during bring-up (its own datapath reset) does not count
    lost_before = tb.host.lost_links
    rng = random.Random(tb.seed + 600)
    generator = cocotb.start_soon(random_traffic(tb, 150, rng, gap=(0, 6)))
    await ClockCycles(dut.clk_link_i, 800)
    await tb.register_reset()
    # reads as soon as the reset ends
    identity = await tb.reg_read(REG_ID)
    dest = await tb.reg_read(REG_DEST_ID)
    latency = await tb.reg_read(REG_LAT)
    status = await tb.reg_read(REG_STATUS)
    await generator
    await tb.wait_responses()
    await tb.idle_link(200)
    tb.finish()
    assert identity == 0x4C4D4201, f"ID {identity:#x} right after the register reset"
    assert dest == 0, f"DEST_ID {dest:#x} after the register reset, reset value 0"
    assert latency == 36 | 34 << 8, f"LAT {latency:#x} after the register reset"
    assert status & STATUS_INIT_DONE, "STATUS.INIT_DONE lost after a register reset alone"
    assert tb.host.lost_links == lost_before, "the link went down on a register reset"


def stale_read_flit(tb, rid, rng):
    """Read-class flit 0 holding one whole read packet and fill, as a host sends it first
    after a bring-up."""
    request = Request(0, rid, 64, place(rng, 64, rng.randrange(1 << 16)))
    packet = build_packet(TYPE_READ, [request], tb.settings.dest_id)
    header = pack_link_header(KIND_READ, 0, 0xFF, 0, CREDIT_NONE, 0, 0)
    return make_flit(header, packet + bytes(PAYLOAD_BYTES - len(packet)))


async def first_flit_case(dut, which):
    tb = Testbench(dut, Settings(check_reset_ports=True))
    await tb.bring_up()
    host = tb.host
    rng = random.Random(tb.seed + 700)
    lost_before = host.lost_links
    await random_traffic(tb, 24, rng, gap=(0, 2))
    in_flight = len(host.outstanding())

    # The block is down after the reset and ignores every flit until the memory side has
    # initialized, so the read in this flit must never be answered. Its ID stays unused.
    rid = host.allocate_rid()
    host.reserved_ids.add(rid)
    offer = stale_read_flit(tb, rid, rng)
    mark = len(host.response_log)
    await tb.datapath_reset(which, cycles=FIRST_FLIT_RESET_CYCLES, offer=offer)
    await tb.wait_ready(limit_link_cycles=15000)

    if tb.first_ready_after is None:
        tb.fail("rx_ready_o never rose after the reset")
    else:
        delay, _ = tb.first_ready_after
        tb.log.info("%s reset: rx_ready_o first high %d link cycles after release", which, delay)
        if tb.first_flit_taken is not offer:
            tb.fail("the flit waiting on rx_flit_i since the reset was not the one taken in the first "
                    "cycle with rx_ready_o high")
    if host.lost_links <= lost_before:
        tb.fail("the host never saw INIT from the block after the reset")

    sent = await random_traffic(tb, 100, rng)
    await tb.wait_responses()
    await tb.idle_link(400)
    stale = [response for _, response in host.response_log[mark:] if response["rid"] == rid]
    if stale:
        tb.fail(f"the read taken during bring-up was answered: {stale[0]}")
    tb.finish()
    assert in_flight > 0, "no request was in flight at the reset"
    assert sent > 0


@cocotb.test()
async def link_reset_first_flit(dut):
    await first_flit_case(dut, "link")


@cocotb.test()
async def mem_reset_first_flit(dut):
    await first_flit_case(dut, "mem")


@cocotb.test()
async def register_reset_first_access(dut):
    tb = Testbench(dut, Settings(check_reset_ports=True))
    await tb.bring_up()
    lost_before = tb.host.lost_links
    rng = random.Random(tb.seed + 800)
    generator = cocotb.start_soon(random_traffic(tb, 150, rng, gap=(0, 6)))
    await ClockCycles(dut.clk_link_i, 400)
    in_flight = len(tb.host.outstanding())
    shadow_dest = tb.settings.dest_id ^ 0x3C

    # setup phase of a DEST_ID write in the first register cycle after the reset
    def setup_phase():
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = 1
        dut.paddr_i.value = REG_DEST_ID
        dut.pwdata_i.value = shadow_dest

    await tb.register_reset(at_release=setup_phase)
    await FallingEdge(dut.pclk_i)
    dut.penable_i.value = 1
    cycle = 1
    error = None
    while cycle <= 20:
        await FallingEdge(dut.pclk_i)
        cycle += 1
        if int(dut.pready_o.value):
            error = int(dut.pslverr_o.value)
            break
    # idle again right after the edge that completes the write, as the APB master does
    await RisingEdge(dut.pclk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    dut.paddr_i.value = 0
    dut.pwdata_i.value = 0
    tb.log.info("first APB write after the register reset ready in cycle %d after presetn_i rose", cycle)

    dest = await tb.reg_read(REG_DEST_ID)
    status = await tb.reg_read(REG_STATUS)
    await generator
    await tb.wait_responses()
    await tb.idle_link(200)
    tb.finish()
    assert error is not None, "pready_o did not rise for the first access after the register reset"
    assert cycle <= REG_RELEASE_CYCLES + 1, \
        f"first access ready in register cycle {cycle} after the reset, later than the release allows"
    assert error == 0, "PSLVERR on the first access after the register reset"
    # the write reached the shadow, while traffic runs on and the old DEST_ID still applies
    assert dest == shadow_dest, f"DEST_ID reads {dest:#x} after the first write of {shadow_dest:#x}"
    assert status & STATUS_INIT_DONE, "STATUS.INIT_DONE lost after a register reset alone"
    assert tb.host.lost_links == lost_before, "the link went down on a register reset"
    assert in_flight > 0, "no request was in flight at the register reset"


RESET_TESTS = ["link_reset", "mem_reset", "register_reset", "link_reset_first_flit", "mem_reset_first_flit",
               "register_reset_first_access"]


@pytest.mark.parametrize("testcase", RESET_TESTS)
@pytest.mark.parametrize("seed", seeds("reset"))
def test_reset(testcase, seed):
    run_top("reset", testcase, seed)
