"""Seeds, registers and helpers shared by the maintenance, scrub and ECC tests."""

import os
from pathlib import Path

from cocotb.triggers import ClockCycles

from lmb_top_common import DV

from lmb_ddr5 import MRW, REFAB, REFSB
from lmb_link_host import Request
from lmb_ref import log_word
from lmb_tb import INIT_MPC, INIT_MRW, INIT_RESET, INIT_WAIT

SEED_FILE = DV / "tests" / "cases" / "maint_seeds.txt"

# the shared table with a ZQ calibration that lasts tZQCAL (2,200 tCK), ending with a wait
# that covers T_ZQLAT, because the block's timing checks do not see the table's commands
INIT_TABLE = (
    (INIT_RESET, 0x0, 32),
    (INIT_WAIT, 0x0, 16),
    (INIT_MRW, 0xF, 0x00 << 8 | 0x08),
    (INIT_MRW, 0xF, 0x08 << 8 | 0x11),
    (INIT_MPC, 0xF, 0x05),
    (INIT_WAIT, 0x0, 560),
    (INIT_MPC, 0xF, 0x04),
    (INIT_WAIT, 0x0, 24),
)

REF_MODE_2X = 1 << 0
REF_SAME_BANK = 1 << 1


def maint_seeds(name):
    for line in Path(SEED_FILE).read_text().splitlines():
        line = line.split("#")[0].strip()
        if line.startswith(name + ":"):
            return [int(value) for value in line.split(":", 1)[1].split()]
    raise KeyError(name)


def ref_ctrl(mode_2x=False, same_bank=False, postpone=4, pullin=4):
    return int(mode_2x) * REF_MODE_2X | int(same_bank) * REF_SAME_BANK | postpone << 4 | pullin << 8


def rank_unit(rng, sc, rank, size=64, amap=None):
    """A random request address in 32-byte units on one rank, default address map."""
    block = rng.randrange(1 << 18) << 2 | rank << 1 | sc
    if size >= 64:
        return block * 8 + rng.randrange(0, 8 - size // 32 + 1, 2)
    return block * 8 + rng.randrange(8)


def refresh_commands(device):
    """(tck, rank, name, bank index) of every refresh the device saw."""
    out = []
    for tck, name, rank, first, _ in device.commands:
        if name in (REFAB, REFSB):
            out.append((tck, rank, name, (first >> 6) & 3 if name == REFSB else None))
    return out


def mode_register_writes(device):
    return [(tck, rank, (first >> 5) & 0xFF, second & 0xFF)
            for tck, name, rank, first, second in device.commands if name == MRW]


async def steady_reads(tb, rng, until_cycle, ranks=((0, 0), (0, 1), (1, 0), (1, 1)), outstanding=48,
                       sizes=(64,), write_share=0.0):
    """Keep a random stream of requests on the given (sub-channel, rank) pairs."""
    while tb.mem_cycle < until_cycle:
        if len(tb.host.outstanding()) < outstanding:
            send_random(tb, rng, 8, ranks, sizes, write_share)
        await ClockCycles(tb.dut.clk_link_i, 8)


def send_random(tb, rng, count, ranks, sizes, write_share):
    """Draw count requests on the given (sub-channel, rank) pairs and send those whose block is
    free, reads in the read class and writes in the write class."""
    host = tb.host
    reads = []
    writes = []
    for _ in range(count):
        sc, rank = rng.choice(ranks)
        size = rng.choice(sizes)
        unit = rank_unit(rng, sc, rank, size)
        if rng.random() < write_share:
            if not host.blocked(2, unit // 8, 1):
                writes.append(Request(1, host.allocate_rid(), size, unit, tb.random_data(size)))
        elif not host.blocked(1, unit // 8, 0):
            reads.append(Request(0, host.allocate_rid(), size, unit))
    if reads:
        host.send_requests(1, reads)
    if writes:
        host.send_requests(2, writes)


def report(line):
    """Print a measured figure and keep it in the build folder's figure list."""
    print(line)
    build = Path(os.environ.get("LMB_BUILD", DV.parent / "build"))
    build.mkdir(parents=True, exist_ok=True)
    with open(build / "maint_figures.txt", "a") as out:
        out.write(line + "\n")


# Power, ZQ and scrub registers

REG_SCRUB_RATE = 0x058
REG_PWR_CTRL = 0x070
REG_PWR_IDLE = 0x074
REG_ZQ_CTRL = 0x078
REG_ZQ_TIME = 0x07C
REG_ERR_SCRUB_CE = 0x318
REG_ERR_SCRUB_UE = 0x31C
REG_LOG_SCRUB_ADDR = 0x328
INT_SCRUB_UE = 1 << 8

PWR_PD_EN = 1 << 0
PWR_SR_EN = 1 << 1
PWR_ZQ_EN = 1 << 2

POWER_RESET = {"t_pd": 17, "t_zqcal": 2200, "t_zqlat": 66}
SCRUB_RATE_RESET = 4096


def power_registers(pd_en=False, pd_idle=64, sr_en=False, sr_idle=8192, zq_en=False, zq_interval=32768,
                    **timing):
    values = dict(POWER_RESET, **timing)
    enables = int(pd_en) * PWR_PD_EN | int(sr_en) * PWR_SR_EN | int(zq_en) * PWR_ZQ_EN
    return [
        (REG_PWR_CTRL, enables | values["t_pd"] << 8),
        (REG_PWR_IDLE, pd_idle | sr_idle << 16),
        (REG_ZQ_CTRL, zq_interval),
        (REG_ZQ_TIME, values["t_zqcal"] | values["t_zqlat"] << 16),
    ]


def power_timing(**power):
    values = dict(POWER_RESET, **{key: value for key, value in power.items() if key in POWER_RESET})
    return {"T_PD": values["t_pd"], "T_ZQCAL": values["t_zqcal"], "T_ZQLAT": values["t_zqlat"]}


def scrub_registers(rate):
    """The scrub gap in memory cycles, 0 for off, None for the reset rate."""
    return [(REG_SCRUB_RATE, SCRUB_RATE_RESET if rate is None else rate)]


def scrub_log_word(sc, rank, bank_group, bank, row, uncorrectable):
    """LOG_SCRUB_ADDR has the fields of LOG_ECC_ADDR."""
    return log_word(sc, rank, bank_group, bank, row, uncorrectable)
