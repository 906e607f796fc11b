"""Register reset values and access types through the APB port."""

import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from lmb_ddr5 import TIMING_NAMES, TIMING_RESET
from lmb_format import KIND_READ, MODE_FULL, STATUS_POISONED, TYPE_READ
from lmb_link_host import Request, build_packet
from lmb_tb import (REG_INT_STATUS, REG_TIMING_A, REG_TIMING_B, INT_INIT_DONE, Settings, Testbench,
                    TestFailure)
from lmb_top_common import run_top, seeds

# offset: (name, access, reset value, writable mask)
REGISTERS = {
    0x000: ("ID", "RO", 0x4C4D4201, 0),
    0x004: ("STATUS", "RO", 1 << 2, 0),
    0x008: ("INT_STATUS", "W1C", 0, 0),
    0x00C: ("INT_ENABLE", "RW", 0, 0x3FF),
    0x010: ("COMMIT", "WO", 0, 0),
    0x014: ("DEST_ID", "RW", 0, 0xFF),
    0x018: ("LINK_REPLAY_TIMEOUT", "RW", 512, 0xFFF),
    0x01C: ("COMMIT_WAIT", "RW", 0x10000, 0x1FFFF),
    0x020: ("MAP_SC_RANK", "RW", 8 | 9 << 8, 0x3F3F),
    0x024: ("MAP_BG", "RW", 10 | 11 << 8 | 12 << 16, 0x3F3F3F),
    0x028: ("MAP_BA", "RW", 13 | 14 << 8, 0x3F3F),
    0x02C: ("MAP_COL", "RW", 15 | 16 << 8 | 17 << 16 | 18 << 24, 0x3F3F3F3F),
    0x030: ("MAP_ROW_BASE", "RW", 19, 0x3F),
    0x034: ("CAPACITY", "RW", 0x200000, 0x3FFFFF),
    0x040: ("PAGE_POLICY", "RW", 32 << 8, 0xFF03),
    0x044: ("WATERMARK", "RW", 8 | 24 << 8, 0x3F3F),
    0x048: ("QOS_MAP", "RW", 0xE4, 0xFF),
    0x04C: ("RETIRE", "RW", 0, 0xF),
    0x050: ("REF_CTRL", "RW", 4 << 4 | 4 << 8, 0xFF3),
    0x054: ("REF_TREFI", "RW", 8580, 0xFFFF),
    0x058: ("SCRUB_RATE", "RW", 4096, 0xFFFF),
    0x060: ("LAT", "RW", 36 | 34 << 8, 0xFFFF),
    0x064: ("INIT_COUNT", "RW", 0, 0x3F),
    0x070: ("PWR_CTRL", "RW", 17 << 8, 0xFF07),
    0x074: ("PWR_IDLE", "RW", 64 | 8192 << 16, 0xFFFF0FFF),
    0x078: ("ZQ_CTRL", "RW", 32768, 0xFFFF),
    0x07C: ("ZQ_TIME", "RW", 2200 | 66 << 16, 0xFF0FFF),
    0x0F0: ("TIMING_SELECT", "RW", 0, 1),
    0x300: ("ERR_LINK_CRC", "CNT", 0, 0),
    0x304: ("ERR_PKT_FAULT", "CNT", 0, 0),
    0x308: ("ERR_PKT_ERRRSP", "CNT", 0, 0),
    0x30C: ("ERR_DROPPED_ID", "CNT", 0, 0),
    0x310: ("ERR_ECC_CE", "CNT", 0, 0),
    0x314: ("ERR_ECC_UE", "CNT", 0, 0),
    0x318: ("ERR_SCRUB_CE", "CNT", 0, 0),
    0x31C: ("ERR_SCRUB_UE", "CNT", 0, 0),
    0x320: ("LOG_DROPPED_ID", "RO", 0, 0),
    0x324: ("LOG_ECC_ADDR", "RO", 0, 0),
    0x328: ("LOG_SCRUB_ADDR", "RO", 0, 0),
}
for _index, _name in enumerate(TIMING_NAMES):
    REGISTERS[REG_TIMING_A + 4 * _index] = (_name + "_A", "RW", TIMING_RESET[_name], 0xFFF)
    REGISTERS[REG_TIMING_B + 4 * _index] = (_name + "_B", "RW", TIMING_RESET[_name], 0xFFF)
for _index in range(32):
    REGISTERS[0x200 + 4 * _index] = (f"INIT_TABLE{_index}", "RW", 0, 0xFFFFFFFF)

UNLISTED = (0x038, 0x05C, 0x068, 0x06C, 0x080, 0x0EC, 0x0F4, 0x16C, 0x1EC, 0x280, 0x2FC, 0x32C,
            0xFFC)


@cocotb.test()
async def registers(dut):
    tb = Testbench(dut, Settings(check_reset_ports=True))
    # the datapath stays in reset, so that STATUS keeps its reset value and writes do nothing
    await tb.start(hold_datapath=True)
    failures = []

    async def access(address, value=None, error=False):
        if value is None:
            return await tb.reg_read(address, error=error)
        await tb.reg_write(address, value, error=error)
        return None

    for address, (name, kind, reset, _) in sorted(REGISTERS.items()):
        value = await access(address)
        if value is not None and value != reset:
            failures.append(f"{name} reset value {value:#x}, expected {reset:#x}")

    for address, (name, kind, reset, mask) in sorted(REGISTERS.items()):
        if kind == "RW":
            for pattern in (0xFFFFFFFF, 0xA5A5A5A5 & mask or 0x1):
                await access(address, pattern)
                value = await access(address)
                if value is not None and value != pattern & mask:
                    failures.append(f"{name} wrote {pattern:#x}, read {value:#x}, expected {pattern & mask:#x}")
            await access(address, reset)
        elif kind == "RO":
            await access(address, 0xFFFFFFFF, error=True)
            value = await access(address)
            if value is not None and value != reset:
                failures.append(f"{name} changed to {value:#x} by a write")
        elif kind == "W1C":
            await access(address, 0xFFFFFFFF)
            value = await access(address)
            if value:
                failures.append(f"{name} reads {value:#x} after clearing")
        elif kind == "WO":
            value = await access(address)
            if value:
                failures.append(f"{name} reads {value:#x}, write-only registers read 0")
        elif kind == "CNT":
            await access(address, 0x1234)
            value = await access(address)
            if value:
                failures.append(f"{name} reads {value:#x} after a clearing write")

    for address in UNLISTED:
        await access(address, error=True)
        await access(address, 0xFFFFFFFF, error=True)

    await ClockCycles(dut.pclk_i, 4)
    failures += tb.failures
    assert not failures, f"{len(failures)} register failures: " + "; ".join(failures[:8])
    tb.finish(allow_outstanding=True)


# Counters and logs across datapath resets

COUNTERS = {name: address for address, (name, kind, _, _) in REGISTERS.items() if kind == "CNT"}
LOGS = {name: address for address, (name, kind, _, _) in REGISTERS.items()
        if kind == "RO" and name.startswith("LOG_")}
# INT_STATUS bits of the events below: LINK_CRC, PKT_FAULT, PKT_ERRRSP, DROPPED_ID, ECC_CE, ECC_UE
EVENT_INTERRUPTS = 0x3F


async def one_of_each(tb, rng, round_number):
    """One event of every host-side counter: a corrupted flit, an unframeable packet, a
    destination mismatch, a reused ID, a corrected and an uncorrectable beat. Returns the
    expected counts and logs of this round."""
    host = tb.host
    model = host.model
    dest = tb.settings.dest_id
    base = 0x100000 * (round_number + 1)

    tb.down.inject(lambda header, flit: header["kind"] == KIND_READ, "corrupt")
    host.send_requests(1, [Request(0, host.allocate_rid(), 64, base)])
    await tb.wait_responses()

    short = bytearray(build_packet(TYPE_READ, [Request(0, host.allocate_rid(), 64, base + 8)], dest))
    short[2] = 1
    host.submit(1, bytes(short), isolate=True)
    await tb.wait_responses()

    host.submit(1, build_packet(TYPE_READ, [Request(0, host.allocate_rid(), 64, base + 16)], dest ^ 0x21))
    await tb.wait_responses()

    first = Request(0, host.allocate_rid(), 256, base + 24)
    host.send_requests(1, [first])
    again = Request(0, first.rid, 32, base + 40)
    outcome = host.submit(1, build_packet(TYPE_READ, [again], dest, mode=MODE_FULL))
    if outcome.dropped_ids != [first.rid]:
        raise TestFailure(f"round {round_number}: the reused ID {first.rid} was not in flight")
    await tb.wait_responses()

    logged = None
    for index, bits in enumerate(([rng.randrange(32)], sorted(rng.sample(range(32), 2)))):
        unit = (0x300000 + 0x1000 * (2 * round_number + index)) * 2
        beat = rng.randrange(16)
        place = model.map.locate(unit * 32 + 4 * beat)
        tb.devices[place[0]].flip(*place[1:], bits)
        rid = host.allocate_rid()
        host.send_requests(1, [Request(0, rid, 64, unit)])
        if len(bits) == 2:
            expected = model.in_flight[rid]
            expected.status = STATUS_POISONED
            data = bytearray(expected.data)
            for bit in bits:
                data[4 * beat + bit // 8] ^= 1 << (bit % 8)
            expected.data = bytes(data)
            sc, rank, bank_group, bank, row, _ = place
            logged = sc | rank << 1 | bank_group << 2 | bank << 5 | row << 7 | 1 << 31
        await tb.wait_responses(limit_link_cycles=10000)
    await tb.idle_link(200)
    counts = {"ERR_LINK_CRC": 1, "ERR_PKT_FAULT": 1, "ERR_PKT_ERRRSP": 1, "ERR_DROPPED_ID": 1,
              "ERR_ECC_CE": 1, "ERR_ECC_UE": 1, "ERR_SCRUB_CE": 0, "ERR_SCRUB_UE": 0}
    return counts, {"LOG_DROPPED_ID": first.rid, "LOG_ECC_ADDR": logged}


async def read_settled(tb, names):
    """Counters and logs once two reads 500 memory cycles apart agree, because ECC events
    reach their counters some time after the response."""
    previous = None
    for _ in range(8):
        values = {name: await tb.reg_read(address) for name, address in names.items()}
        if values == previous:
            return values
        previous = values
        await ClockCycles(tb.dut.clk_mem_i, 500)
    raise TestFailure(f"counters still changing: {previous}")


@cocotb.test()
async def counters_after_reset(dut):
    """The error counters, logs and interrupt bits are register state, so a datapath reset
    leaves them as they were, and counting goes on from there."""
    tb = Testbench(dut, Settings())
    await tb.bring_up()
    rng = random.Random(tb.seed + 300)
    names = dict(COUNTERS, **LOGS)
    totals = {name: 0 for name in COUNTERS}
    failures = []
    await tb.reg_write(REG_INT_STATUS, 0x3FF)
    for round_number, which in enumerate(("mem", "link")):
        counts, logs = await one_of_each(tb, rng, round_number)
        for name, count in counts.items():
            totals[name] += count
        expected = dict(totals, **logs)
        before = await read_settled(tb, names)
        interrupts = await tb.reg_read(REG_INT_STATUS)
        for name, value in expected.items():
            if before[name] != value:
                failures.append(f"round {round_number}: {name} reads {before[name]:#x}, expected {value:#x}")
        if interrupts & EVENT_INTERRUPTS != EVENT_INTERRUPTS:
            failures.append(f"round {round_number}: INT_STATUS {interrupts:#x} after one event of each kind")

        await tb.reg_write(REG_INT_STATUS, INT_INIT_DONE)
        await tb.datapath_reset(which)
        await tb.wait_ready(limit_link_cycles=30000)
        await tb.idle_link(200)
        after = await read_settled(tb, names)
        interrupts = await tb.reg_read(REG_INT_STATUS)
        tb.log.info("%s reset: counters and logs before %s, after %s", which, before, after)
        for name in names:
            if after[name] != before[name]:
                failures.append(f"{which} reset: {name} reads {after[name]:#x}, {before[name]:#x} before it")
        if interrupts & EVENT_INTERRUPTS != EVENT_INTERRUPTS:
            failures.append(f"{which} reset: INT_STATUS {interrupts:#x}, the event bits were cleared")
        if not interrupts & INT_INIT_DONE:
            failures.append(f"{which} reset: INT_STATUS.INIT_DONE not set again by the initialization")

    for name, address in COUNTERS.items():
        await tb.reg_write(address, 0)
    cleared = await read_settled(tb, COUNTERS)
    if any(cleared.values()):
        failures.append(f"counters after a clearing write: {cleared}")
    tb.finish()
    assert not failures, f"{len(failures)} failures: " + "; ".join(failures[:8])


@pytest.mark.parametrize("testcase", ["registers", "counters_after_reset"])
@pytest.mark.parametrize("seed", seeds("apb"))
def test_apb(testcase, seed):
    run_top("apb", testcase, seed)
