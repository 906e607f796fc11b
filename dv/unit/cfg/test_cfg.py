"""Unit tests of lmb_cfg: register access, commits, the live sequencer, datapath and
register resets.

Expected values are the register map's reset values and the commit rules of
the interface specification (Registers, Live reconfiguration). The testbench
plays the maintenance unit: it reports the refresh rate, the out ranks and the
end of setup after a programmable lag."""

import random
from pathlib import Path

import cocotb
import cocotb.utils
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from lmb_runner import run_sim

REG = {"ID": 0x000, "STATUS": 0x004, "INT_STATUS": 0x008, "INT_ENABLE": 0x00C, "COMMIT": 0x010,
       "DEST_ID": 0x014, "LINK_REPLAY_TIMEOUT": 0x018, "COMMIT_WAIT": 0x01C, "MAP_SC_RANK": 0x020, "MAP_BG": 0x024,
       "MAP_BA": 0x028, "MAP_COL": 0x02C, "MAP_ROW_BASE": 0x030, "CAPACITY": 0x034,
       "PAGE_POLICY": 0x040, "WATERMARK": 0x044, "QOS_MAP": 0x048, "RETIRE": 0x04C,
       "REF_CTRL": 0x050, "REF_TREFI": 0x054, "SCRUB_RATE": 0x058, "LAT": 0x060,
       "INIT_COUNT": 0x064, "PWR_CTRL": 0x070, "PWR_IDLE": 0x074, "ZQ_CTRL": 0x078,
       "ZQ_TIME": 0x07C, "TIMING_SELECT": 0x0F0, "ERR_LINK_CRC": 0x300, "ERR_DROPPED_ID": 0x30C,
       "ERR_ECC_CE": 0x310, "ERR_ECC_UE": 0x314, "ERR_SCRUB_CE": 0x318, "ERR_SCRUB_UE": 0x31C,
       "LOG_DROPPED_ID": 0x320, "LOG_ECC_ADDR": 0x324, "LOG_SCRUB_ADDR": 0x328}
RESET = {"ID": 0x4C4D4201, "STATUS": None, "INT_ENABLE": 0, "DEST_ID": 0,
         "LINK_REPLAY_TIMEOUT": 512, "COMMIT_WAIT": 0x10000, "MAP_SC_RANK": 8 | 9 << 8, "MAP_BG": 10 | 11 << 8 | 12 << 16,
         "MAP_BA": 13 | 14 << 8, "MAP_COL": 15 | 16 << 8 | 17 << 16 | 18 << 24,
         "MAP_ROW_BASE": 19, "CAPACITY": 0x200000, "PAGE_POLICY": 32 << 8,
         "WATERMARK": 8 | 24 << 8, "QOS_MAP": 0xE4, "RETIRE": 0, "REF_CTRL": 4 << 4 | 4 << 8,
         "REF_TREFI": 8580, "SCRUB_RATE": 4096, "LAT": 36 | 34 << 8, "INIT_COUNT": 0,
         "PWR_CTRL": 17 << 8, "PWR_IDLE": 64 | 8192 << 16, "ZQ_CTRL": 32768,
         "ZQ_TIME": 2200 | 66 << 16, "TIMING_SELECT": 0}
TIMING_NAMES = ["T_RCD", "T_RP", "T_RAS", "T_RC", "T_RRD_S", "T_RRD_L", "T_FAW", "T_CCD_S",
                "T_CCD_L", "T_CCD_L_WR", "T_WTR_S", "T_WTR_L", "T_RTP", "T_WR", "T_RTW",
                "T_RTR_RANK", "T_WTW_RANK", "T_WTR_RANK", "T_PPD", "T_RFC1", "T_RFC2", "T_RFCSB",
                "T_RRD_SB", "T_XP", "T_CPDED", "T_XS", "T_MRD"]
TIMING_RESET = [36, 36, 71, 107, 8, 11, 32, 8, 11, 44, 48, 64, 17, 108, 14, 10, 10, 10, 2, 650,
                353, 254, 66, 17, 11, 672, 31]
GROUP_TIMING, GROUP_REFRESH, GROUP_SCHED, GROUP_SCRUB, GROUP_RETIRE = 0, 1, 2, 3, 4
GROUP_MAP, GROUP_INIT, GROUP_LINK = 5, 6, 7
STATUS_INIT_DONE, STATUS_COMMIT_BUSY = 1, 4
RESULT_NONE, RESULT_APPLIED, RESULT_ABORTED, RESULT_TIMEOUT = 0, 1, 2, 3
INT_COMMIT_DONE, INT_SCRUB_UE, INT_COMMIT_TIMEOUT = 1 << 6, 1 << 8, 1 << 9
# Reset value and field width of COMMIT_WAIT, the bound of a commit step's wait for the rank
# states in memory cycles (Registers, Commits)
COMMIT_WAIT_RESET = 65536
COMMIT_WAIT_MASK = (1 << 17) - 1
NEVER = 1 << 30
# Window rule of the specification: largest limit of either set in tCK, rounded
# up to memory cycles, plus two
WINDOW_LAG = 2

# Bit offsets in mem_cfg_t, from the least significant bit
SC_W = 705
SC_FIELDS = {"timing": (0, 324), "timing_prev": (324, 324), "timing_window": (648, 1),
             "t_refi": (649, 16), "ref_pullin": (665, 4), "ref_postpone": (669, 4),
             "ref_sb": (673, 1), "ref_2x": (674, 1), "qos_class": (675, 8), "wm_high": (683, 6),
             "wm_low": (689, 6), "page_idle": (695, 8), "page_policy": (703, 2)}
POWER_BASE = 1426
POWER_FIELDS = {"t_zqlat": (0, 8), "t_zqcal": (8, 12), "zq_interval": (20, 16), "zq_en": (36, 1),
                "t_pd": (37, 8), "sr_idle": (45, 16), "sr_en": (61, 1), "pd_idle": (62, 12),
                "pd_en": (74, 1)}
TOP_FIELDS = {"cwl": (1410, 8), "cl": (1418, 8), "scrub_rate": (1501, 16), "retired": (1517, 4)}


def bits(value, offset, width):
    return (value >> offset) & ((1 << width) - 1)


class Cfg:
    """Decoded view of mem_cfg_o."""

    def __init__(self, value):
        self.value = value

    def sc(self, sc, name):
        offset, width = SC_FIELDS[name]
        return bits(self.value, sc * SC_W + offset, width)

    def timing(self, sc, prev=False):
        word = self.sc(sc, "timing_prev" if prev else "timing")
        return [bits(word, (26 - i) * 12, 12) for i in range(27)]

    def power(self, name):
        offset, width = POWER_FIELDS[name]
        return bits(self.value, POWER_BASE + offset, width)

    def top(self, name):
        return bits(self.value, *TOP_FIELDS[name])


def cfg(dut):
    return Cfg(int(dut.mem_cfg_o.value))


class Apb:
    def __init__(self, dut):
        self.dut = dut

    async def access(self, addr, write, data=0):
        dut = self.dut
        await RisingEdge(dut.pclk_i)
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = addr
        dut.pwdata_i.value = data
        await RisingEdge(dut.pclk_i)
        dut.penable_i.value = 1
        while True:
            await ReadOnly()
            if int(dut.pready_o.value):
                break
            await RisingEdge(dut.pclk_i)
        result = (int(dut.prdata_o.value), int(dut.pslverr_o.value))
        await RisingEdge(dut.pclk_i)
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        return result

    async def read(self, addr):
        return await self.access(addr, False)

    async def write(self, addr, data):
        return (await self.access(addr, True, data))[1]


START_LOG = []  # (cl, t_rcd of sub-channel 0) seen in every cycle with init_start_o high
MAINT = {"ref_lag": 1, "out_lag": 1, "setup_lag": 1}
INIT = {"lag": 5}  # memory cycles the initialization table takes


async def init_responder(dut):
    """Answers every initialization start after a few memory cycles, and records the
    settings in force when the table is started. A datapath reset stops a table."""
    remaining = None
    while True:
        await RisingEdge(dut.clk_mem_i)
        if not int(dut.rst_mem_ni.value):
            dut.init_done_i.value = 0
            remaining = None
        elif remaining is not None:
            remaining -= 1
            if remaining == 0:
                dut.init_done_i.value = 1
                remaining = None
        elif int(dut.init_start_o.value):
            START_LOG.append((int(dut.cl_o.value), int(dut.t_rcd_o.value)))
            remaining = INIT["lag"]


async def maintenance(dut):
    """Reports each setting of the active registers MAINT[...] memory cycles after it
    changes, as the maintenance unit does once its mode register write, drain or
    return to service is over."""
    ref_2x, out, setup_done = 0, 0, 0
    waits = {"ref": 0, "out": 0, "setup": 0}
    while True:
        await RisingEdge(dut.clk_mem_i)
        if not int(dut.rst_mem_ni.value):
            ref_2x, out, setup_done = 0, 0, 0
        else:
            view = cfg(dut)
            wanted_rate = view.sc(0, "ref_2x") | view.sc(1, "ref_2x") << 1
            wanted_out = view.top("retired")
            for key, current, wanted, lag in (("ref", ref_2x, wanted_rate, MAINT["ref_lag"]),
                                              ("out", out, wanted_out, MAINT["out_lag"])):
                waits[key] = waits[key] + 1 if current != wanted else 0
                if waits[key] >= lag:
                    if key == "ref":
                        ref_2x = wanted
                    else:
                        out = wanted
                    waits[key] = 0
            if int(dut.setup_o.value):
                waits["setup"] += 1
                if waits["setup"] >= MAINT["setup_lag"]:
                    setup_done = 1
            else:
                waits["setup"] = 0
                setup_done = 0
        dut.rank_ref_2x_i.value = ref_2x
        dut.rank_out_i.value = out
        dut.setup_done_i.value = setup_done


async def start(dut, ref_lag=1, out_lag=1, setup_lag=1, pclk_ps=10000):
    MAINT.update(ref_lag=ref_lag, out_lag=out_lag, setup_lag=setup_lag)
    for name in ("presetn_i", "rst_mem_ni", "rst_link_ni", "psel_i", "penable_i", "pwrite_i",
                 "paddr_i", "pwdata_i", "init_done_i", "link_up_i", "crc_error_i", "drop_valid_i",
                 "drop_id_i", "ecc_ce_count_i", "ecc_ue_count_i", "ecc_log_ue_i", "ecc_row_i",
                 "scrub_ce_i", "scrub_ue_i", "scrub_sc_i", "scrub_row_i", "rank_out_i",
                 "rank_ref_2x_i", "setup_done_i"):
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.pclk_i, pclk_ps, unit="ps").start())
    cocotb.start_soon(Clock(dut.clk_mem_i, 1818, unit="ps").start())
    cocotb.start_soon(Clock(dut.clk_link_i, 1740, unit="ps").start())
    cocotb.start_soon(init_responder(dut))
    cocotb.start_soon(maintenance(dut))
    await ClockCycles(dut.pclk_i, 3)
    dut.presetn_i.value = 1
    dut.rst_mem_ni.value = 1
    dut.rst_link_ni.value = 1
    return Apb(dut)


async def wait_for(dut, name, value=1, cycles=2000):
    for _ in range(cycles):
        await RisingEdge(dut.clk_mem_i)
        await ReadOnly()
        if int(getattr(dut, name).value) == value:
            await RisingEdge(dut.clk_mem_i)
            return
    raise AssertionError(f"{name} did not reach {value}")


async def wait_idle(apb, limit=400):
    for _ in range(limit):
        status, _ = await apb.read(REG["STATUS"])
        if not status & STATUS_COMMIT_BUSY:
            return status
    raise AssertionError("COMMIT_BUSY stayed high")


async def commit(apb, groups, sc_mask=0, limit=400):
    assert await apb.write(REG["COMMIT"], 1 << 31 | sc_mask << 8 | groups) == 0
    return await wait_idle(apb, limit)


async def datapath_reset(dut):
    dut.rst_mem_ni.value = 0
    dut.rst_link_ni.value = 0
    await ClockCycles(dut.clk_mem_i, 5)
    dut.rst_mem_ni.value = 1
    dut.rst_link_ni.value = 1
    await wait_for(dut, "link_enable_o")


async def register_reset(dut):
    dut.presetn_i.value = 0
    await ClockCycles(dut.pclk_i, 3)
    dut.presetn_i.value = 1


def window_cycles(*sets):
    largest = max(max(limits) for limits in sets)
    return (largest + 3) // 4 + WINDOW_LAG


@cocotb.test()
async def reset_values_and_access(dut):
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    await wait_for(dut, "link_enable_o")
    for name, value in RESET.items():
        data, err = await apb.read(REG[name])
        assert err == 0, f"{name} read error"
        if value is not None:
            assert data == value, f"{name} reads {data:#x}, reset value {value:#x}"
    for index, value in enumerate(TIMING_RESET):
        for base in (0x100, 0x180):
            data, err = await apb.read(base + 4 * index)
            assert (data, err) == (value, 0), f"timing {base + 4 * index:#x}: {data}"
    status, _ = await apb.read(REG["STATUS"])
    assert status & STATUS_INIT_DONE, "INIT_DONE must be set once traffic runs"
    # The active settings after bring-up are the reset values of the register map
    view = cfg(dut)
    for sc in range(2):
        assert view.timing(sc) == TIMING_RESET and view.timing(sc, prev=True) == TIMING_RESET
        assert view.sc(sc, "timing_window") == 0
        assert view.sc(sc, "wm_high") == 24 and view.sc(sc, "t_refi") == 8580
    assert view.top("scrub_rate") == 4096
    assert (view.power("pd_en"), view.power("sr_en"), view.power("zq_en")) == (0, 0, 0)
    assert (view.power("t_pd"), view.power("pd_idle"), view.power("sr_idle")) == (17, 64, 8192)
    assert (view.power("zq_interval"), view.power("t_zqcal"), view.power("t_zqlat")) == \
        (32768, 2200, 66)
    # Errors: unmapped offset, write to a read-only register
    assert (await apb.read(0x7F0))[1] == 1
    assert await apb.write(0x7F0, 1) == 1
    assert await apb.write(REG["ID"], 0) == 1
    assert await apb.write(REG["STATUS"], 0) == 1
    assert await apb.write(REG["LOG_SCRUB_ADDR"], 0) == 1
    # Read-write registers hold what was written, in the shadow copy only
    assert await apb.write(REG["WATERMARK"], 5 | 40 << 8) == 0
    assert (await apb.read(REG["WATERMARK"]))[0] == 5 | 40 << 8
    await ClockCycles(dut.clk_mem_i, 20)
    assert int(dut.wm_high_o.value) == 24, "a shadow write must not reach the active settings"


@cocotb.test()
async def commit_applies_groups(dut):
    apb = await start(dut)
    await wait_for(dut, "link_enable_o")
    assert int(dut.t_rcd_o.value) == 36 and int(dut.cl_o.value) == 36
    await apb.write(0x100, 40)  # T_RCD, set A
    await apb.write(0x180 + 4 * 26, 45)  # T_MRD, set B
    await apb.write(REG["WATERMARK"], 6 | 30 << 8)
    await apb.write(REG["DEST_ID"], 0x5A)
    await apb.write(REG["LAT"], 40 | 38 << 8)
    await apb.write(REG["RETIRE"], 0b0100)
    await apb.write(REG["INT_ENABLE"], 0x1FF)
    status = await commit(apb, 1 << GROUP_TIMING | 1 << GROUP_SCHED | 1 << GROUP_LINK)
    assert (status >> 4) & 3 == RESULT_APPLIED, "COMMIT_RESULT must say applied"
    await ClockCycles(dut.clk_link_i, 20)
    assert int(dut.t_rcd_o.value) == 40
    assert int(dut.t_mrd_o.value) == 31, "set A stays active while TIMING_SELECT is 0"
    assert int(dut.wm_high_o.value) == 30
    assert int(dut.dest_id_o.value) == 0x5A
    assert int(dut.retired_o.value) == 0, "retirement was not committed"
    assert int(dut.cl_o.value) == 36, "latency applies only at initialization"
    int_status, _ = await apb.read(REG["INT_STATUS"])
    assert int_status & INT_COMMIT_DONE, "COMMIT_DONE interrupt"
    assert int(dut.irq_o.value) == 1
    await apb.write(REG["INT_STATUS"], 0x1FF)
    assert (await apb.read(REG["INT_STATUS"]))[0] == 0
    assert int(dut.irq_o.value) == 0
    # Select set B and retire a rank
    await apb.write(REG["TIMING_SELECT"], 1)
    await commit(apb, 1 << GROUP_TIMING | 1 << GROUP_RETIRE)
    await ClockCycles(dut.clk_mem_i, 10)
    assert int(dut.t_mrd_o.value) == 45 and int(dut.t_rcd_o.value) == 36
    assert int(dut.retired_o.value) == 0b0100
    # A datapath reset applies the committed copy again, latency included
    await commit(apb, 1 << GROUP_INIT)
    dut.rst_mem_ni.value = 0
    dut.rst_link_ni.value = 0
    await ClockCycles(dut.clk_mem_i, 5)
    assert int(dut.traffic_en_o.value) == 0 and int(dut.link_enable_o.value) == 0
    dut.rst_mem_ni.value = 1
    dut.rst_link_ni.value = 1
    START_LOG.clear()
    await wait_for(dut, "link_enable_o")
    assert START_LOG == [(40, 36)], (
        f"the table must start once, after the committed settings are loaded: {START_LOG}")
    assert int(dut.retired_o.value) == 0b0100, "a retired rank survives a datapath reset"
    assert int(dut.t_mrd_o.value) == 45 and int(dut.cl_o.value) == 40
    assert int(dut.wm_high_o.value) == 30 and int(dut.dest_id_o.value) == 0x5A
    # A register reset alone leaves the active settings running
    await register_reset(dut)
    await ClockCycles(dut.clk_mem_i, 20)
    assert int(dut.traffic_en_o.value) == 1
    assert int(dut.wm_high_o.value) == 30 and int(dut.t_mrd_o.value) == 45
    assert (await apb.read(REG["WATERMARK"]))[0] == RESET["WATERMARK"]


@cocotb.test()
async def uncommitted_group_stays_out(dut):
    """A shadow value of a group left out of a commit stays out of the committed copy, so a
    later datapath reset does not apply it either."""
    apb = await start(dut)
    await wait_for(dut, "link_enable_o")
    await apb.write(REG["RETIRE"], 0b0100)
    await apb.write(REG["WATERMARK"], 4 | 20 << 8)
    await commit(apb, 1 << GROUP_SCHED)
    await ClockCycles(dut.clk_mem_i, 10)
    assert int(dut.wm_high_o.value) == 20 and int(dut.retired_o.value) == 0
    await datapath_reset(dut)
    assert int(dut.wm_high_o.value) == 20, "the committed water mark must survive the reset"
    assert int(dut.retired_o.value) == 0, "an uncommitted retirement must not apply"


@cocotb.test()
async def shadow_write_during_commit(dut):
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    # Hold the memory domain in reset so the commit stays busy
    dut.rst_mem_ni.value = 0
    assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_SCHED) == 0
    status, _ = await apb.read(REG["STATUS"])
    assert status & STATUS_COMMIT_BUSY, "COMMIT_BUSY"
    assert await apb.write(REG["WATERMARK"], 1) == 1, "shadow write during a commit must fail"
    assert (await apb.read(REG["WATERMARK"]))[0] == RESET["WATERMARK"], "and change nothing"
    assert await apb.write(REG["INT_ENABLE"], 1) == 0, "non-shadowed registers stay writable"
    assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_TIMING) == 1, \
        "a second commit while one is in progress must fail"
    dut.rst_mem_ni.value = 1
    status = await wait_idle(apb)
    assert (status >> 4) & 3 == RESULT_APPLIED, "the commit is carried by the image after reset"


@cocotb.test()
async def timing_window(dut):
    """A set swap on one sub-channel keeps the old set in timing_prev for exactly the
    window length of the specification, then the new set alone is in force."""
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    set_b = list(TIMING_RESET)
    set_b[TIMING_NAMES.index("T_RCD")] = 64
    set_b[TIMING_NAMES.index("T_XS")] = 901
    for index, value in enumerate(set_b):
        if value != TIMING_RESET[index]:
            await apb.write(0x180 + 4 * index, value)
    await apb.write(REG["TIMING_SELECT"], 1)
    expected = window_cycles(TIMING_RESET, set_b)
    assert await apb.write(REG["COMMIT"], 1 << 31 | 0b01 << 8 | 1 << GROUP_TIMING) == 0
    written = cocotb.utils.get_sim_time("ps")
    opened = closed = None
    cycles = 0
    for _ in range(3000):
        await RisingEdge(dut.clk_mem_i)
        await ReadOnly()
        cycles += 1
        view = cfg(dut)
        assert view.sc(1, "timing_window") == 0 and view.timing(1) == TIMING_RESET, \
            "sub-channel 1 was not named"
        if view.sc(0, "timing_window"):
            if opened is None:
                opened = cycles
                open_ps = cocotb.utils.get_sim_time("ps")
                assert view.timing(0) == set_b, "the new set is in force from the first cycle"
            assert view.timing(0, prev=True) == TIMING_RESET, "the old set stays in timing_prev"
        elif opened is not None:
            closed = cycles
            assert view.timing(0) == set_b and view.timing(0, prev=True) == set_b
            break
    assert opened is not None and closed is not None, "the window never opened and closed"
    assert closed - opened == expected, f"window of {closed - opened} cycles, expected {expected}"
    # The window opens a bounded time after the COMMIT write: two register cycles and three
    # memory cycles to the memory domain, then the settle time and two steps
    bound_ps = 2 * 10000 + (3 + 4 + 3) * 1818
    assert open_ps - written <= bound_ps, f"window opened {open_ps - written} ps after the write"
    status = await wait_idle(apb)
    assert (status >> 4) & 3 == RESULT_APPLIED


@cocotb.test()
async def refresh_waits_for_rate(dut):
    """A refresh commit is done only when the maintenance unit reports the new rate."""
    apb = await start(dut, ref_lag=300)
    await wait_for(dut, "traffic_en_o")
    await apb.write(REG["REF_CTRL"], 1 | 4 << 4 | 4 << 8)
    await apb.write(REG["PWR_CTRL"], 0b111 | 20 << 8)
    await apb.write(REG["ZQ_CTRL"], 1000)
    assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_REFRESH) == 0
    await ClockCycles(dut.clk_mem_i, 60)
    view = cfg(dut)
    assert view.sc(0, "ref_2x") == 1 and view.sc(1, "ref_2x") == 1, "fields applied at once"
    assert (view.power("pd_en"), view.power("sr_en"), view.power("zq_en")) == (1, 1, 1)
    assert view.power("t_pd") == 20 and view.power("zq_interval") == 1000
    status, _ = await apb.read(REG["STATUS"])
    assert status & STATUS_COMMIT_BUSY, "busy until the DRAM runs at the new rate"
    await ClockCycles(dut.clk_mem_i, 300)
    status = await wait_idle(apb)
    assert (status >> 4) & 3 == RESULT_APPLIED


@cocotb.test()
async def retire_and_return(dut):
    """Retirement is done when the rank is out; clearing the bit is done when it is back."""
    apb = await start(dut, out_lag=250)
    await wait_for(dut, "traffic_en_o")
    await apb.write(REG["RETIRE"], 0b1010)
    # Only sub-channel 1 is named, so rank 1 of sub-channel 0 keeps running
    assert await apb.write(REG["COMMIT"], 1 << 31 | 0b10 << 8 | 1 << GROUP_RETIRE) == 0
    await ClockCycles(dut.clk_mem_i, 60)
    assert cfg(dut).top("retired") == 0b1000
    assert (await apb.read(REG["STATUS"]))[0] & STATUS_COMMIT_BUSY
    status = await wait_idle(apb)
    assert (status >> 4) & 3 == RESULT_APPLIED
    assert int(dut.rank_out_i.value) == 0b1000
    # Return to service
    await apb.write(REG["RETIRE"], 0)
    assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_RETIRE) == 0
    await ClockCycles(dut.clk_mem_i, 60)
    assert cfg(dut).top("retired") == 0
    assert (await apb.read(REG["STATUS"]))[0] & STATUS_COMMIT_BUSY, "busy until the rank is back"
    status = await wait_idle(apb)
    assert int(dut.rank_out_i.value) == 0


async def wait_applied(dut, check, cycles=200):
    """Memory cycle count until check(cfg) first holds."""
    for count in range(cycles):
        await RisingEdge(dut.clk_mem_i)
        await ReadOnly()
        if check(cfg(dut)):
            return count
    raise AssertionError("the group was never applied")


async def expect_timeout(dut, apb, limit=COMMIT_WAIT_RESET):
    """The commit stays busy for limit memory cycles after its waiting group was applied,
    then ends with COMMIT_RESULT 3, COMMIT_DONE and COMMIT_TIMEOUT."""
    await ClockCycles(dut.clk_mem_i, limit - 20)
    status, _ = await apb.read(REG["STATUS"])
    assert status & STATUS_COMMIT_BUSY, "the wait ended before its bound"
    for _ in range(10):
        status, _ = await apb.read(REG["STATUS"])
        if not status & STATUS_COMMIT_BUSY:
            break
    else:
        raise AssertionError("COMMIT_BUSY stayed high past the wait bound")
    assert (status >> 4) & 3 == RESULT_TIMEOUT, f"STATUS {status:#x}"
    int_status, _ = await apb.read(REG["INT_STATUS"])
    assert int_status & (INT_COMMIT_DONE | INT_COMMIT_TIMEOUT) == INT_COMMIT_DONE | INT_COMMIT_TIMEOUT, \
        f"INT_STATUS {int_status:#x}"
    assert int(dut.irq_o.value) == 1, "COMMIT_TIMEOUT is enabled"


@cocotb.test()
async def refresh_wait_times_out(dut):
    """A refresh-rate step whose rate never shows ends the commit timed out, with the
    refresh group in force and the later groups left out."""
    apb = await start(dut, ref_lag=NEVER)
    await wait_for(dut, "traffic_en_o")
    await apb.write(REG["INT_ENABLE"], INT_COMMIT_TIMEOUT)
    await apb.write(REG["REF_CTRL"], 1 | 4 << 4 | 4 << 8)
    await apb.write(REG["WATERMARK"], 9 | 33 << 8)
    await apb.write(REG["DEST_ID"], 0x33)
    groups = 1 << GROUP_REFRESH | 1 << GROUP_SCHED | 1 << GROUP_LINK
    assert await apb.write(REG["COMMIT"], 1 << 31 | groups) == 0
    await wait_applied(dut, lambda view: view.sc(0, "ref_2x") == 1)
    await expect_timeout(dut, apb)
    view = cfg(dut)
    assert view.sc(0, "ref_2x") == 1 and view.sc(1, "ref_2x") == 1
    assert view.sc(0, "wm_high") == 24 and view.sc(1, "wm_high") == 24, "scheduling was applied"
    await ClockCycles(dut.clk_link_i, 20)
    assert int(dut.dest_id_o.value) == 0, "link settings were applied"
    # A datapath reset applies the committed copy, so the result reads 1 again
    MAINT["ref_lag"] = 1
    await datapath_reset(dut)
    status = await wait_idle(apb)
    assert (status >> 4) & 3 == RESULT_APPLIED, f"STATUS {status:#x} after the datapath reset"
    view = cfg(dut)
    assert view.sc(0, "wm_high") == 33 and view.sc(0, "ref_2x") == 1
    # and the next commit runs normally
    await apb.write(REG["INT_STATUS"], INT_COMMIT_DONE | INT_COMMIT_TIMEOUT)
    await apb.write(REG["WATERMARK"], 9 | 34 << 8)
    status = await commit(apb, 1 << GROUP_SCHED)
    assert (status >> 4) & 3 == RESULT_APPLIED
    assert cfg(dut).sc(0, "wm_high") == 34
    assert not (await apb.read(REG["INT_STATUS"]))[0] & INT_COMMIT_TIMEOUT


@cocotb.test()
async def retire_wait_times_out(dut):
    """A retirement whose rank never goes out ends the commit timed out, and the link
    group behind it is left out."""
    apb = await start(dut, out_lag=NEVER)
    await wait_for(dut, "traffic_en_o")
    await apb.write(REG["INT_ENABLE"], INT_COMMIT_TIMEOUT)
    await apb.write(REG["COMMIT_WAIT"], 3000)
    await apb.write(REG["RETIRE"], 0b0001)
    await apb.write(REG["DEST_ID"], 0x44)
    assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_RETIRE | 1 << GROUP_LINK) == 0
    await wait_applied(dut, lambda view: view.top("retired") == 0b0001)
    await expect_timeout(dut, apb, limit=3000)
    assert cfg(dut).top("retired") == 0b0001
    await ClockCycles(dut.clk_link_i, 20)
    assert int(dut.dest_id_o.value) == 0, "link settings were applied"


@cocotb.test()
async def slow_rank_within_bound(dut):
    """A rank that takes most of the bound still completes the commit as applied."""
    apb = await start(dut, out_lag=2800)
    await wait_for(dut, "traffic_en_o")
    await apb.write(REG["COMMIT_WAIT"], 3000)
    await apb.write(REG["RETIRE"], 0b0010)
    status = await commit(apb, 1 << GROUP_RETIRE, limit=400)
    assert (status >> 4) & 3 == RESULT_APPLIED, f"STATUS {status:#x}"
    assert not (await apb.read(REG["INT_STATUS"]))[0] & INT_COMMIT_TIMEOUT


class BusyCount:
    """Counts memory cycles from the cycle in which applied(cfg) first holds. Started before
    the COMMIT write, so that no APB access in between can hide the group's first cycle."""

    def __init__(self, dut, applied):
        self.dut = dut
        self.cycles = None
        self.task = cocotb.start_soon(self.run(applied))

    async def run(self, applied):
        await wait_applied(self.dut, applied, cycles=400)
        self.cycles = 0
        while True:
            await RisingEdge(self.dut.clk_mem_i)
            self.cycles += 1

    async def until_idle(self, apb):
        """Cycles counted at the first STATUS read with COMMIT_BUSY low, and that STATUS."""
        status = await wait_idle(apb, limit=4000)
        self.task.cancel()
        assert self.cycles is not None, "the waiting group was never applied"
        return self.cycles, status


@cocotb.test()
async def commit_wait_limit(dut):
    """COMMIT_WAIT resets to 65,536, holds 17 bits, is refused while a commit is busy, and the
    value written before a COMMIT bounds that commit's rank wait. A limit of 0 times out a step
    that has to wait at all, and lets one whose ranks are already in place complete."""
    apb = await start(dut, out_lag=600)
    await wait_for(dut, "traffic_en_o")
    assert await apb.read(REG["COMMIT_WAIT"]) == (COMMIT_WAIT_RESET, 0)
    assert await apb.write(REG["COMMIT_WAIT"], 0xFFFF_FFFF) == 0
    assert (await apb.read(REG["COMMIT_WAIT"]))[0] == COMMIT_WAIT_MASK
    await apb.write(REG["INT_ENABLE"], INT_COMMIT_TIMEOUT)

    # A rank that needs 600 cycles against a limit of 400: refused write, then time-out
    limit = 400
    await apb.write(REG["COMMIT_WAIT"], limit)
    await apb.write(REG["RETIRE"], 0b0001)
    count = BusyCount(dut, lambda view: view.top("retired") == 0b0001)
    assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_RETIRE) == 0
    assert await apb.write(REG["COMMIT_WAIT"], 5000) == 1, "COMMIT_WAIT write while busy"
    assert (await apb.read(REG["COMMIT_WAIT"]))[0] == limit, "a refused write changes nothing"
    cycles, status = await count.until_idle(apb)
    assert (status >> 4) & 3 == RESULT_TIMEOUT, f"STATUS {status:#x}"
    assert limit <= cycles <= limit + 80, f"answered {cycles} cycles after the group, limit {limit}"
    int_status, _ = await apb.read(REG["INT_STATUS"])
    assert int_status & INT_COMMIT_TIMEOUT, f"INT_STATUS {int_status:#x}"
    await apb.write(REG["INT_STATUS"], INT_COMMIT_DONE | INT_COMMIT_TIMEOUT)
    await ClockCycles(dut.clk_mem_i, 700)

    # The same rank change within a limit of 1,000 is applied
    await apb.write(REG["COMMIT_WAIT"], 1000)
    await apb.write(REG["RETIRE"], 0b0011)
    count = BusyCount(dut, lambda view: view.top("retired") == 0b0011)
    assert await apb.write(REG["COMMIT"], 1 << 31 | 0b01 << 8 | 1 << GROUP_RETIRE) == 0
    cycles, status = await count.until_idle(apb)
    assert (status >> 4) & 3 == RESULT_APPLIED, f"STATUS {status:#x}"
    assert 600 <= cycles <= 680, f"answered {cycles} cycles after the group, rank took 600"
    assert not (await apb.read(REG["INT_STATUS"]))[0] & INT_COMMIT_TIMEOUT

    # Limit 0: a rank that has to change times out at once
    await apb.write(REG["COMMIT_WAIT"], 0)
    await apb.write(REG["RETIRE"], 0b0111)
    count = BusyCount(dut, lambda view: view.top("retired") == 0b0111)
    assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_RETIRE) == 0
    cycles, status = await count.until_idle(apb)
    assert (status >> 4) & 3 == RESULT_TIMEOUT, f"STATUS {status:#x}"
    assert cycles <= 60, f"answered {cycles} cycles after the group with limit 0"
    await ClockCycles(dut.clk_mem_i, 700)

    # Limit 0 with the refresh rate unchanged: nothing to wait for, so applied
    await apb.write(REG["REF_TREFI"], 4000)
    status = await commit(apb, 1 << GROUP_REFRESH)
    assert (status >> 4) & 3 == RESULT_APPLIED, f"STATUS {status:#x}"
    assert cfg(dut).sc(0, "t_refi") == 4000

    # A register reset brings the reset value back
    await register_reset(dut)
    await wait_idle(apb)
    assert (await apb.read(REG["COMMIT_WAIT"]))[0] == COMMIT_WAIT_RESET


@cocotb.test()
async def groups_in_order(dut):
    """Timing, refresh, scheduling, scrub and retirement are applied in that order, each
    after the one before it is done, to the named sub-channel only."""
    apb = await start(dut, ref_lag=40, out_lag=40)
    await wait_for(dut, "traffic_en_o")
    await apb.write(0x180 + 4 * TIMING_NAMES.index("T_RCD"), 50)
    await apb.write(REG["TIMING_SELECT"], 1)
    await apb.write(REG["REF_CTRL"], 1 | 4 << 4 | 4 << 8)
    await apb.write(REG["WATERMARK"], 10 | 30 << 8)
    await apb.write(REG["SCRUB_RATE"], 777)
    await apb.write(REG["RETIRE"], 0b1111)
    groups = 1 << GROUP_TIMING | 1 << GROUP_REFRESH | 1 << GROUP_SCHED | 1 << GROUP_SCRUB | \
        1 << GROUP_RETIRE
    assert await apb.write(REG["COMMIT"], 1 << 31 | 0b10 << 8 | groups) == 0
    first = {}
    cycle = 0
    rate_seen = None
    for _ in range(4000):
        await RisingEdge(dut.clk_mem_i)
        await ReadOnly()
        cycle += 1
        view = cfg(dut)
        seen = {"window_open": view.sc(1, "timing_window") == 1,
                "window_closed": "window_open" in first and view.sc(1, "timing_window") == 0,
                "refresh": view.sc(1, "ref_2x") == 1, "sched": view.sc(1, "wm_high") == 30,
                "scrub": view.top("scrub_rate") == 777, "retire": view.top("retired") == 0b1100}
        for name, hit in seen.items():
            if hit and name not in first:
                first[name] = cycle
        if rate_seen is None and int(dut.rank_ref_2x_i.value) == 0b10:
            rate_seen = cycle
        assert view.sc(0, "ref_2x") == 0 and view.sc(0, "wm_high") == 24
        assert view.timing(0) == TIMING_RESET and view.sc(0, "timing_window") == 0
        if "retire" in first and int(dut.rank_out_i.value) == 0b1100:
            break
    status = await wait_idle(apb)
    assert (status >> 4) & 3 == RESULT_APPLIED
    order = ["window_open", "window_closed", "refresh", "sched", "scrub", "retire"]
    assert all(name in first for name in order), first
    assert [first[name] for name in order] == sorted(first[name] for name in order), first
    assert first["sched"] > rate_seen, "scheduling waits for the new refresh rate"
    assert cfg(dut).top("retired") == 0b1100, "only the ranks of sub-channel 1 retire"


@cocotb.test()
async def commit_without_groups(dut):
    """A commit that names no group is answered as applied and changes nothing."""
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    before = int(dut.mem_cfg_o.value)
    await apb.write(REG["WATERMARK"], 3 | 9 << 8)
    await apb.write(REG["INT_ENABLE"], INT_COMMIT_DONE)
    status = await commit(apb, 0)
    assert (status >> 4) & 3 == RESULT_APPLIED
    assert (await apb.read(REG["INT_STATUS"]))[0] & INT_COMMIT_DONE
    assert int(dut.mem_cfg_o.value) == before
    # A COMMIT write without GO does nothing
    assert await apb.write(REG["COMMIT"], 1 << GROUP_SCHED) == 0
    await ClockCycles(dut.clk_mem_i, 50)
    assert not (await apb.read(REG["STATUS"]))[0] & STATUS_COMMIT_BUSY
    assert int(dut.mem_cfg_o.value) == before


@cocotb.test()
async def result_survives_register_reset(dut):
    """COMMIT_RESULT keeps the outcome of a commit whose answer had arrived before a
    register reset, and reads 0 for a commit lost with the shadow registers."""
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    await apb.write(REG["WATERMARK"], 7 | 21 << 8)
    await commit(apb, 1 << GROUP_SCHED)
    await register_reset(dut)
    # busy until the memory domain has sent its last answer again
    status = await wait_idle(apb)
    assert (status >> 4) & 3 == RESULT_APPLIED, f"STATUS {status:#x} after the register reset"
    assert int(dut.wm_high_o.value) == 21
    # A commit lost before its image left the register domain
    await apb.write(REG["WATERMARK"], 7 | 22 << 8)
    assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_SCHED) == 0
    dut.presetn_i.value = 0
    await ClockCycles(dut.pclk_i, 3)
    dut.presetn_i.value = 1
    status = await wait_idle(apb)
    assert (status >> 4) & 3 in (RESULT_NONE, RESULT_ABORTED), f"STATUS {status:#x}"
    await ClockCycles(dut.clk_mem_i, 50)
    assert int(dut.wm_high_o.value) == 21, "a lost or aborted commit applies nothing"
    # Two lost commits in a row still read as lost
    for _ in range(2):
        await apb.write(REG["WATERMARK"], 7 | 23 << 8)
        assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_SCHED) == 0
        await register_reset(dut)
        status = await wait_idle(apb)
        assert (status >> 4) & 3 in (RESULT_NONE, RESULT_ABORTED), f"STATUS {status:#x}"
    assert int(dut.wm_high_o.value) == 21
    # and the next commit is answered normally
    await apb.write(REG["WATERMARK"], 7 | 25 << 8)
    status = await commit(apb, 1 << GROUP_SCHED)
    assert (status >> 4) & 3 == RESULT_APPLIED and int(dut.wm_high_o.value) == 25


@cocotb.test()
async def register_reset_sweep(dut):
    """A register reset at every offset from 0 to 80 ns behind a COMMIT write. After it,
    COMMIT_RESULT 1 means the commit is in force and 0 or 2 that nothing of it is."""
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    outcomes = {}
    in_force = 24
    for step in range(62):
        delay_ps = step * 1300
        wanted = 30 if in_force != 30 else 20
        await apb.write(REG["WATERMARK"], 8 | wanted << 8)
        assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_SCHED) == 0
        if delay_ps:
            await Timer(delay_ps, unit="ps")
        dut.presetn_i.value = 0
        await ClockCycles(dut.pclk_i, 3)
        dut.presetn_i.value = 1
        status = await wait_idle(apb)
        result = (status >> 4) & 3
        await ClockCycles(dut.clk_mem_i, 20)
        now = cfg(dut).sc(0, "wm_high")
        outcomes.setdefault(result, []).append(delay_ps)
        assert result in (RESULT_NONE, RESULT_APPLIED, RESULT_ABORTED), f"{delay_ps} ps: {status:#x}"
        if result == RESULT_APPLIED:
            assert now == wanted, f"{delay_ps} ps: COMMIT_RESULT 1 but WATERMARK not applied"
            in_force = wanted
        else:
            assert now == in_force, f"{delay_ps} ps: COMMIT_RESULT {result} but WATERMARK changed"
        # a repeated answer must not change the result afterwards
        await ClockCycles(dut.pclk_i, 20)
        assert ((await apb.read(REG["STATUS"]))[0] >> 4) & 3 == result, f"{delay_ps} ps: result moved"
    dut._log.info("reset offsets by result: %s", {key: len(value) for key, value in outcomes.items()})
    for result in (RESULT_NONE, RESULT_APPLIED, RESULT_ABORTED):
        assert result in outcomes, f"no trial ended with COMMIT_RESULT {result}: {outcomes}"


@cocotb.test()
async def commit_beside_datapath_reset(dut):
    """A COMMIT written from 20 ns before to 40 ns after the end of a datapath reset waits for
    traffic: COMMIT_BUSY stays high until traffic runs, and the commit is then in force. Its
    image can reach the memory side before the committed copy is asked for."""
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    INIT["lag"] = 300

    async def release(delay_ns):
        if delay_ns:
            await Timer(delay_ns, unit="ns")
        dut.rst_mem_ni.value = 1
        dut.rst_link_ni.value = 1

    for step, delay_ns in enumerate(range(0, 65, 5)):
        wanted = 20 + step
        await apb.write(REG["WATERMARK"], 8 | wanted << 8)
        await RisingEdge(dut.pclk_i)
        dut.rst_mem_ni.value = 0
        dut.rst_link_ni.value = 0
        await ClockCycles(dut.clk_mem_i, 5)
        await RisingEdge(dut.pclk_i)
        cocotb.start_soon(release(delay_ns))
        assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_SCHED) == 0
        for _ in range(400):
            running = int(dut.traffic_en_o.value)
            status, _ = await apb.read(REG["STATUS"])
            if running:
                break
            assert status & STATUS_COMMIT_BUSY, \
                f"reset released {delay_ns} ns into the write: STATUS {status:#x} before traffic"
        status = await wait_idle(apb)
        assert (status >> 4) & 3 == RESULT_APPLIED, f"{delay_ns} ns: STATUS {status:#x}"
        assert cfg(dut).sc(0, "wm_high") == wanted, f"{delay_ns} ns: WATERMARK not in force"
    INIT["lag"] = 5


class CommitTrace:
    """Memory cycles of a commit beside datapath resets, counted from a start inside the
    first reset: the latest start of traffic, every timing window of sub-channel 0 with its
    previous and new set, and the first rise of irq_o (COMMIT_DONE)."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.traffic = self.irq = None
        self.windows = []  # [opened, closed, previous set, new set]
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        window = traffic = 0
        while True:
            await RisingEdge(dut.clk_mem_i)
            await ReadOnly()
            self.cycle += 1
            view = cfg(dut)
            running = int(dut.traffic_en_o.value)
            if running and not traffic:
                self.traffic = self.cycle
            traffic = running
            if self.irq is None and int(dut.irq_o.value):
                self.irq = self.cycle
            now = view.sc(0, "timing_window")
            if now and not window:
                self.windows.append([self.cycle, None, view.timing(0, prev=True), view.timing(0)])
            elif window and not now:
                self.windows[-1][1] = self.cycle
            window = now

    def stop(self):
        self.task.cancel()


# Memory cycles the datapath is held in reset before and after the COMMIT write, so that
# the committed copy has been asked for before the write
HOLD_CYCLES = 40


async def commit_then_second_reset(dut, apb, marker, second_ns, register_ns=None):
    """Writes set B with T_RCD = marker and commits group 0 while the datapath is held in
    reset. second_ns after the table of the bring-up behind it has started, the memory
    domain is reset again for a few cycles. With register_ns, the register domain is reset
    register_ns after set B is in force again. Returns the trace, the memory cycle of the
    first STATUS read with COMMIT_BUSY low, and that STATUS."""
    await apb.write(0x180 + 4 * TIMING_NAMES.index("T_RCD"), marker)
    await apb.write(REG["TIMING_SELECT"], 1)
    await apb.write(REG["INT_ENABLE"], INT_COMMIT_DONE)
    await apb.write(REG["INT_STATUS"], INT_COMMIT_DONE)
    START_LOG.clear()
    await RisingEdge(dut.pclk_i)
    dut.rst_mem_ni.value = 0
    dut.rst_link_ni.value = 0
    await ClockCycles(dut.clk_mem_i, 5)
    trace = CommitTrace(dut)
    await ClockCycles(dut.clk_mem_i, HOLD_CYCLES)
    assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_TIMING) == 0
    await ClockCycles(dut.clk_mem_i, HOLD_CYCLES)
    dut.rst_mem_ni.value = 1
    dut.rst_link_ni.value = 1
    await wait_for(dut, "init_start_o")
    await Timer(second_ns + 1, unit="ns")
    dut.rst_mem_ni.value = 0
    await ClockCycles(dut.clk_mem_i, 6)
    dut.rst_mem_ni.value = 1
    if register_ns is not None:
        while cfg(dut).timing(0)[0] != marker:
            await RisingEdge(dut.clk_mem_i)
            await ReadOnly()
        await Timer(register_ns, unit="ns")
        await register_reset(dut)
    status = await wait_idle(apb)
    idle = trace.cycle
    await ClockCycles(dut.clk_mem_i, 10)
    trace.stop()
    return trace, idle, status


def check_commit_trace(trace, idle, status, marker, where, answer_seen=True):
    """Checks one commit beside datapath resets against the commit rules and returns its case:
    "live" when it was applied after the last table had started, "first image" when the image
    loaded before that table held it, and "copy behind" when the committed copy behind that
    image was applied as a commit once traffic ran."""
    assert (status >> 4) & 3 == RESULT_APPLIED, f"{where}: STATUS {status:#x}"
    assert trace.traffic is not None and idle > trace.traffic, \
        f"{where}: COMMIT_BUSY low by cycle {idle}, traffic from {trace.traffic}"
    if answer_seen:
        assert trace.irq is not None and trace.irq > trace.traffic, \
            f"{where}: COMMIT_DONE at {trace.irq}, traffic from {trace.traffic}"
    # A window after the start of traffic is a step of the image that answers the commit, so
    # the answer comes only once it has closed, after the window length of the specification
    live = [window for window in trace.windows if window[0] > trace.traffic]
    for opened, closed, previous, new in live:
        assert closed is not None, \
            f"{where}: COMMIT_BUSY low by {idle} while the window opened at {opened} is still open"
        assert closed - opened == window_cycles(previous, new), \
            f"{where}: window of {closed - opened} cycles"
        assert idle > closed and (not answer_seen or trace.irq > closed), \
            f"{where}: COMMIT_DONE at {trace.irq} and COMMIT_BUSY low by {idle}, window {opened} to {closed}"
    view = cfg(trace.dut)
    assert view.sc(0, "timing_window") == 0 and view.timing(0)[0] == marker and \
        view.timing(0, prev=True)[0] == marker, f"{where}: set B is not alone in force"
    held_first = bool(START_LOG) and START_LOG[-1][1] == marker
    if held_first and live:
        assert len(live) == 1 and live[0][2] == live[0][3] and live[0][3][0] == marker, \
            f"{where}: the committed copy must swap set B for itself: {live}"
        return "copy behind"
    if held_first:
        return "first image"
    assert live and live[0][2][0] != marker and live[0][3][0] == marker, \
        f"{where}: a commit applied after the table must open a window to set B"
    return "live"


@cocotb.test()
async def held_answer_behind_copy(dut):
    """A COMMIT of a new timing set written while the datapath is held in reset, and a second
    reset of the memory domain during the table of the bring-up behind it. The image of the
    commit can reach the memory side after that reset, but only the committed copy that
    answers the latest request ends the wait for it, so at every offset the table behind the
    second reset starts with set B in force and no live window opens. The commit is answered
    only once traffic runs. A register reset after set B is in force again must leave
    COMMIT_RESULT at 1, because the commit is in force."""
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    INIT["lag"] = 100
    marker = 40
    cases = {}
    for second_ns in range(24, 84, 8):
        marker += 1
        trace, idle, status = await commit_then_second_reset(dut, apb, marker, second_ns)
        case = check_commit_trace(trace, idle, status, marker, f"second reset {second_ns} ns into the table")
        cases.setdefault(case, []).append(second_ns)
    dut._log.info("second reset offsets by case: %s", cases)
    assert list(cases) == ["first image"], f"an image other than the copy ended the wait: {cases}"
    for register_ns in range(2, 82, 4):
        marker += 1
        trace, idle, status = await commit_then_second_reset(dut, apb, marker, 24, register_ns)
        case = check_commit_trace(trace, idle, status, marker, f"register reset {register_ns} ns after set B",
                                  answer_seen=False)
        assert case == "first image", f"register reset {register_ns} ns after set B: {case}"
    INIT["lag"] = 5


@cocotb.test()
async def sub_channel_commit_survives_reset(dut):
    """The committed copy is kept per sub-channel, so a datapath reset brings back a set
    committed to one sub-channel only."""
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    await apb.write(0x180, 55)  # T_RCD of set B
    await apb.write(REG["TIMING_SELECT"], 1)
    await commit(apb, 1 << GROUP_TIMING, sc_mask=0b10)
    await apb.write(REG["WATERMARK"], 2 | 12 << 8)
    await commit(apb, 1 << GROUP_SCHED, sc_mask=0b01)
    await datapath_reset(dut)
    view = cfg(dut)
    assert view.timing(0)[0] == 36 and view.timing(1)[0] == 55
    assert view.sc(0, "wm_high") == 12 and view.sc(1, "wm_high") == 24


@cocotb.test()
async def setup_before_traffic(dut):
    """After the initialization table, setup_o is high until the maintenance unit is done,
    and only then is traffic enabled."""
    await start(dut, setup_lag=40)
    await wait_for(dut, "init_done_i")
    assert int(dut.traffic_en_o.value) == 0
    high = 0
    for _ in range(200):
        await RisingEdge(dut.clk_mem_i)
        await ReadOnly()
        if int(dut.traffic_en_o.value):
            break
        assert not int(dut.traffic_en_o.value)
        high += int(dut.setup_o.value)
    assert int(dut.traffic_en_o.value) == 1 and int(dut.setup_o.value) == 0
    assert high >= 40, f"setup_o high for {high} cycles, setup took 40"


@cocotb.test()
async def counters_and_logs(dut):
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    await apb.write(REG["INT_ENABLE"], INT_SCRUB_UE)
    for _ in range(7):
        await RisingEdge(dut.clk_link_i)
        dut.crc_error_i.value = 1
    await RisingEdge(dut.clk_link_i)
    dut.crc_error_i.value = 0
    await RisingEdge(dut.clk_mem_i)
    dut.drop_valid_i.value = 1
    dut.drop_id_i.value = 0x155
    dut.ecc_ce_count_i.value = 1
    dut.scrub_ce_i.value = 1
    await RisingEdge(dut.clk_mem_i)
    dut.drop_valid_i.value = 0
    dut.ecc_ce_count_i.value = 0
    dut.ecc_ue_count_i.value = 1
    dut.ecc_log_ue_i.value = 1
    dut.scrub_ce_i.value = 1
    await RisingEdge(dut.clk_mem_i)
    dut.ecc_ue_count_i.value = 0
    dut.ecc_log_ue_i.value = 0
    dut.scrub_ce_i.value = 0
    dut.scrub_ue_i.value = 1
    dut.scrub_sc_i.value = 1
    dut.scrub_row_i.value = 0x2345
    await RisingEdge(dut.clk_mem_i)
    dut.scrub_ue_i.value = 0
    await ClockCycles(dut.pclk_i, 10)
    assert (await apb.read(REG["ERR_LINK_CRC"]))[0] == 7
    assert (await apb.read(REG["ERR_DROPPED_ID"]))[0] == 1
    assert (await apb.read(REG["ERR_ECC_CE"]))[0] == 1
    assert (await apb.read(REG["ERR_ECC_UE"]))[0] == 1
    assert (await apb.read(REG["ERR_SCRUB_CE"]))[0] == 2
    assert (await apb.read(REG["ERR_SCRUB_UE"]))[0] == 1
    assert (await apb.read(REG["LOG_DROPPED_ID"]))[0] == 0x155
    assert (await apb.read(REG["LOG_ECC_ADDR"]))[0] >> 31 == 1
    assert (await apb.read(REG["LOG_SCRUB_ADDR"]))[0] == 1 << 31 | 0x2345 << 7 | 1
    int_status, _ = await apb.read(REG["INT_STATUS"])
    assert int_status & 0b111001 == 0b111001, f"INT_STATUS {int_status:#x}"
    assert int_status & INT_SCRUB_UE, "SCRUB_UE"
    assert int(dut.irq_o.value) == 1
    assert await apb.write(REG["ERR_LINK_CRC"], 0) == 0
    assert (await apb.read(REG["ERR_LINK_CRC"]))[0] == 0
    assert await apb.write(REG["INT_STATUS"], INT_SCRUB_UE) == 0
    after, _ = await apb.read(REG["INT_STATUS"])
    enable, _ = await apb.read(REG["INT_ENABLE"])
    assert int(dut.irq_o.value) == 0, f"INT_STATUS {after:#x} INT_ENABLE {enable:#x}"


# The largest ECC counts of one memory cycle, one burst of two sectors on each sub-channel
# with every beat corrected or every sector poisoned (Read return path, ECC events)
ECC_CE_MOST, ECC_UE_MOST = 32, 4
# An ECC event shows in its register at most 64 register clock cycles after the last beat of
# its burst at the PHY read port (interface specification, SEC-DED). The PHY interface and
# the read return path take five memory cycles of that, no more than five register cycles.
ECC_REGISTER_LAG = 59


async def ecc_counts_at(dut, pclk_ps, cycles, seed):
    """Drives ECC counts on every memory cycle for the given cycles, mostly at the largest
    counts, with the register clock at pclk_ps, and checks ERR_ECC_CE, ERR_ECC_UE and
    LOG_ECC_ADDR against the sums and the last log word driven."""
    apb = await start(dut, pclk_ps=pclk_ps)
    rng = random.Random(seed)
    want_ce = want_ue = 0
    want_log = 0
    for number in range(cycles):
        await RisingEdge(dut.clk_mem_i)
        if rng.random() < 0.8:
            ce, ue = ECC_CE_MOST, ECC_UE_MOST
        else:
            ce, ue = rng.randint(0, ECC_CE_MOST), rng.randint(0, ECC_UE_MOST)
        log_ue, row = rng.randint(0, 1), rng.getrandbits(18)
        dut.ecc_ce_count_i.value = ce
        dut.ecc_ue_count_i.value = ue
        dut.ecc_log_ue_i.value = log_ue
        dut.ecc_row_i.value = row
        want_ce += ce
        want_ue += ue
        if ce or ue:
            want_log = log_ue << 31 | row << 7
    await RisingEdge(dut.clk_mem_i)
    last_event = cocotb.utils.get_sim_time("ps")
    dut.ecc_ce_count_i.value = 0
    dut.ecc_ue_count_i.value = 0

    want = {"ERR_ECC_CE": want_ce, "ERR_ECC_UE": want_ue, "LOG_ECC_ADDR": want_log}
    arrived = {}
    seen = {}
    while len(arrived) < len(want):
        for name, value in want.items():
            seen[name] = (await apb.read(REG[name]))[0]
            if seen[name] == value:
                arrived.setdefault(name, (cocotb.utils.get_sim_time("ps") - last_event) / pclk_ps)
            else:
                assert name == "LOG_ECC_ADDR" or seen[name] < value, \
                    f"{name} reads {seen[name]}, beyond the {value} driven"
        elapsed = (cocotb.utils.get_sim_time("ps") - last_event) / pclk_ps
        assert elapsed <= 2 * ECC_REGISTER_LAG, \
            f"after {elapsed:.0f} register cycles {seen}, expected {want}"
    dut._log.info("register clock %d ps, %d memory cycles: %d corrected, %d uncorrectable, "
                  "settled after %s register cycles", pclk_ps, cycles, want_ce, want_ue,
                  {name: round(lag, 1) for name, lag in arrived.items()})
    late = {name: lag for name, lag in arrived.items() if lag > ECC_REGISTER_LAG}
    assert not late, f"registers reached their values more than {ECC_REGISTER_LAG} register cycles late: {late}"
    for name, value in want.items():
        again = (await apb.read(REG[name]))[0]
        assert again == value, f"{name} moved on to {again} after reaching {value}"


@cocotb.test()
async def ecc_counts_register_clock_at_memory_clock(dut):
    await ecc_counts_at(dut, 1818, 3000, 31)


@cocotb.test()
async def ecc_counts_register_clock_100mhz(dut):
    await ecc_counts_at(dut, 10000, 6000, 32)


@cocotb.test()
async def ecc_counter_written_during_flood(dut):
    """ERR_ECC_CE is written while counts arrive in every memory cycle. Counts on their way
    are added after the write, so the counter must end with every count driven after the
    write and at most those driven up to ECC_REGISTER_LAG register cycles before it."""
    pclk_ps = 10000
    apb = await start(dut, pclk_ps=pclk_ps)
    await ClockCycles(dut.pclk_i, 10)
    rng = random.Random(34)
    driven = []     # (time of the memory edge that takes the count, corrected beats)
    running = True

    async def drive():
        while running:
            ce = rng.randint(0, ECC_CE_MOST)
            dut.ecc_ce_count_i.value = ce
            await RisingEdge(dut.clk_mem_i)
            driven.append((cocotb.utils.get_sim_time("ps"), ce))
        dut.ecc_ce_count_i.value = 0

    task = cocotb.start_soon(drive())
    await ClockCycles(dut.pclk_i, 300)
    assert await apb.write(REG["ERR_ECC_CE"], 0x5A5A5A5A) == 0
    written = cocotb.utils.get_sim_time("ps")
    await ClockCycles(dut.pclk_i, 200)
    running = False
    await task
    await ClockCycles(dut.pclk_i, 2 * ECC_REGISTER_LAG)
    value = (await apb.read(REG["ERR_ECC_CE"]))[0]
    low = sum(ce for at, ce in driven if at > written)
    high = sum(ce for at, ce in driven if at > written - ECC_REGISTER_LAG * pclk_ps)
    dut._log.info("ERR_ECC_CE written during a flood reads %d, expected %d to %d", value, low, high)
    assert low <= value <= high, f"ERR_ECC_CE reads {value} after the write, expected {low} to {high}"


# A handshake of the crossing takes at least six register cycles, 6,600 memory cycles at
# 500 kHz, which holds more than 65,535 corrected beats at the largest counts
@cocotb.test()
async def ecc_counts_register_clock_500khz(dut):
    await ecc_counts_at(dut, 2000000, 25000, 33)


async def commit_then_register_reset(dut, apb, marker, register_ns):
    """Writes set B with T_RCD = marker, resets the datapath and writes COMMIT for group 0
    14 ns after the reset has ended. register_ns after that write the register domain is
    reset. Returns STATUS once COMMIT_BUSY is low."""
    await apb.write(0x180 + 4 * TIMING_NAMES.index("T_RCD"), marker)
    await apb.write(REG["TIMING_SELECT"], 1)
    await RisingEdge(dut.pclk_i)
    dut.rst_mem_ni.value = 0
    dut.rst_link_ni.value = 0
    await ClockCycles(dut.clk_mem_i, 5)
    await RisingEdge(dut.pclk_i)
    dut.rst_mem_ni.value = 1
    dut.rst_link_ni.value = 1
    await Timer(14, unit="ns")
    assert await apb.write(REG["COMMIT"], 1 << 31 | 1 << GROUP_TIMING) == 0
    if register_ns:
        await Timer(register_ns, unit="ns")
    await register_reset(dut)
    status = await wait_idle(apb, limit=1000)
    await ClockCycles(dut.clk_mem_i, 400)
    return status


def check_result(dut, status, marker, where):
    """COMMIT_RESULT 1 means the commit is in force, 0 or 2 that nothing of it is."""
    result = (status >> 4) & 3
    in_force = cfg(dut).timing(0)[0] == marker
    assert result in (RESULT_NONE, RESULT_APPLIED, RESULT_ABORTED), f"{where}: STATUS {status:#x}"
    assert (result == RESULT_APPLIED) == in_force, f"{where}: COMMIT_RESULT {result}, commit in force {in_force}"


@cocotb.test()
async def register_reset_beside_datapath_reset(dut):
    """A COMMIT written just after a datapath reset and a register reset right behind the
    write. The committed copy that the memory side asks for after the register reset holds
    the reset values and not the commit, so COMMIT_RESULT may read 1 only with set B in
    force, and otherwise 0 or 2."""
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    INIT["lag"] = 300
    status = await commit_then_register_reset(dut, apb, 41, 0)
    check_result(dut, status, 41, "register reset right behind the COMMIT write")
    INIT["lag"] = 5


@cocotb.test()
async def answer_replaced_while_waiting(dut):
    """The case above, and then the same with the register reset 5 ns after the write. The
    register block sends the committed copy while the answer that the sequencer sent again
    after the register reset has not been taken. That answer must hold until it is taken
    (the sequencer's assertion a_answer_stable), and COMMIT_RESULT must still agree with the
    set in force."""
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    INIT["lag"] = 300
    await commit_then_register_reset(dut, apb, 41, 0)
    status = await commit_then_register_reset(dut, apb, 42, 5)
    check_result(dut, status, 42, "register reset 5 ns behind the COMMIT write")
    INIT["lag"] = 5


@cocotb.test()
async def second_reset_early_in_table(dut):
    """The commit of held_answer_behind_copy with the second reset 2 to 14 ns into the
    table, where it cuts the handshake of the first image's answer. Each follows one at
    24 ns, so the early resets meet both tickets. The cut handshake must not end the commit:
    COMMIT_BUSY stays high until traffic runs, and the commit is then answered 1 and in
    force."""
    apb = await start(dut)
    await wait_for(dut, "traffic_en_o")
    INIT["lag"] = 100
    marker = 40
    for second_ns in (2, 6, 10, 14):
        for offset in (24, second_ns):
            marker += 1
            trace, idle, status = await commit_then_second_reset(dut, apb, marker, offset)
            check_commit_trace(trace, idle, status, marker, f"second reset {offset} ns into the table")
    INIT["lag"] = 5


def test_cfg():
    here = Path(__file__).resolve().parent
    run_sim(name="unit_cfg", toplevel="tb_cfg", test_module="test_cfg", test_dir=here,
            filelists=["cfg.f"], sources=[here / "tb_cfg.sv"], seed=1)

