"""Unit tests of lmb_phyif: CA encoding, beat placement and the initialization table.

The CA decoder and the expected beat positions follow the interface
specification (DDR5 command encoding, Timing of the PHY ports)."""

import json
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from lmb_runner import layout_defines, run_sim

SLOTS, PHASES, BEATS, CA_W, BEAT_W = 2, 4, 8, 14, 40

# Sizes of the build, from the LMB_LAYOUT_* defines that the pytest node passes, as lmb_pkg
# derives them
DEFINES = dict(item.split("=") for item in os.environ.get("PHYIF_DEFINES", "").split())
NUM_SC = int(DEFINES.get("LMB_LAYOUT_SUBCHANNELS", 2))
INIT_ENTRIES = int(DEFINES.get("LMB_LAYOUT_INIT_ENTRIES", 32))
CMD = {"NOP": 0, "ACT": 1, "RD": 2, "WR": 3, "PRE": 4, "PREAB": 5, "REFAB": 6, "REFSB": 7,
       "MRW": 8, "MPC": 9, "SRE": 10, "PDE": 12, "PRESB": 14}
INIT_END, INIT_MRW, INIT_MPC, INIT_WAIT, INIT_RESET = 0, 1, 2, 3, 4
WATCHDOG = 20000
ROOT = Path(__file__).resolve().parents[3]
SEEDS = json.loads((ROOT / "dv" / "tests" / "cases" / "phyif_seeds.json").read_text())

# CWL range of LAT (register description) and the column spacing the scheduler keeps
CWL_RANGE = range(28, 121)
CL_RANGE = range(28, 121)
COLUMN_SPACING_TCK = 8
# lmb_wdata sends the first sector of a WR three memory cycles after it and the second one
# cycle later, one sector per cycle in command order, each within WR_DATA_LEAD cycles of its WR
FIRST_SECTOR_CYCLES = 3
WR_DATA_LEAD = 5


def bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def field(flat, index, width):
    return bits(flat, index * width, width)


def decode_phase(ca, second=None):
    """Decode one command from its first CA word (and second word if two-cycle)."""
    c = [bits(ca, i, 1) for i in range(CA_W)]
    if c[0] == 0 and c[1] == 0:
        row = c[2] | c[3] << 1 | c[4] << 2 | c[5] << 3
        row |= bits(second, 0, 13) << 4 | bits(second, 13, 1) << 17
        return {"cmd": "ACT", "ba": bits(ca, 6, 2), "bg": bits(ca, 8, 3), "row": row}
    if c[0] == 1 and c[1] == 0:
        op = (c[2], c[3], c[4])
        if op in ((1, 1, 0), (1, 1, 1)):
            return {"cmd": "WR" if op == (1, 1, 0) else "RD", "bc8": c[5] == 0,
                    "ba": bits(ca, 6, 2), "bg": bits(ca, 8, 3),
                    "col": bits(second, 1, 8), "ap": bits(second, 10, 1) == 0}
        if op == (1, 0, 0):
            return {"cmd": "MRW", "mr": bits(ca, 5, 8), "data": bits(second, 0, 8)}
        raise AssertionError(f"unknown two-cycle command CA={ca:#x}")
    op = (c[2], c[3], c[4])
    if op == (0, 1, 1):
        return {"cmd": "PRE", "ba": bits(ca, 6, 2), "bg": bits(ca, 8, 3)}
    if op == (0, 1, 0):
        return {"cmd": "PRESB", "ba": bits(ca, 6, 2)} if c[10] else {"cmd": "PREAB"}
    if op == (0, 0, 1):
        return {"cmd": "REFSB", "ba": bits(ca, 6, 2)} if c[10] else {"cmd": "REFAB"}
    if op == (1, 0, 1):
        return {"cmd": "SRE"} if c[9] else {"cmd": "PDE"}
    if op == (1, 1, 0):
        return {"cmd": "MPC", "op": bits(ca, 5, 8)}
    if op == (1, 1, 1):
        return {"cmd": "NOP"}
    raise AssertionError(f"unknown command CA={ca:#x}")


TWO_CYCLE = {"ACT", "RD", "WR", "MRW"}


class PhyMonitor:
    """Collects decoded commands with their tCK, and write and read beats. Checks that the read
    beats at the PHY ports reach rd_beats_o one cycle later."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.commands = []  # (tck, sc, rank, decoded)
        self.wr_beats = {}  # (sc, beat index) -> (data, mask)
        self.rd_en = set()  # (sc, beat index)
        self.idle_phase_errors = []
        self.read_in = None  # (valid, data) at the PHY ports for the next edge
        self.read_beats_checked = 0
        self.active = True

    async def run(self):
        while self.active:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            if not int(self.dut.rst_ni.value):
                self.read_in = None
                continue
            read_out = (int(self.dut.rd_valid_o.value), int(self.dut.rd_beats_o.value))
            if self.read_in is not None:
                assert read_out == self.read_in, f"read beats in cycle {self.cycle} differ from the PHY ports"
                self.read_beats_checked += bin(read_out[0]).count("1")
            self.read_in = (int(self.dut.phy_rd_valid_i.value), int(self.dut.phy_rd_data_i.value))
            ca = int(self.dut.phy_ca_o.value)
            cs = int(self.dut.phy_cs_n_o.value)
            wr_en = int(self.dut.phy_wr_en_o.value)
            wr_data = int(self.dut.phy_wr_data_o.value)
            wr_mask = int(self.dut.phy_wr_mask_o.value)
            rd_en = int(self.dut.phy_rd_en_o.value)
            for sc in range(NUM_SC):
                for phase in range(PHASES):
                    cs_bits = field(cs, sc * PHASES + phase, 2)
                    if cs_bits == 3:
                        continue
                    assert phase % 2 == 0, f"chip select in odd phase {phase}"
                    rank = 0 if cs_bits == 2 else 1
                    assert cs_bits in (1, 2), "two ranks selected at once"
                    first = field(ca, sc * PHASES + phase, CA_W)
                    second = field(ca, sc * PHASES + phase + 1, CA_W)
                    self.commands.append((4 * self.cycle + phase, sc, rank,
                                          decode_phase(first, second)))
                for beat in range(BEATS):
                    index = 8 * self.cycle + beat
                    if bits(wr_en, sc * BEATS + beat, 1):
                        self.wr_beats[(sc, index)] = (field(wr_data, sc * BEATS + beat, BEAT_W),
                                                      bits(wr_mask, sc * BEATS + beat, 1))
                    if bits(rd_en, sc * BEATS + beat, 1):
                        self.rd_en.add((sc, index))


def check_sizes(dut):
    """The sizes the test assumes are those the model was built with."""
    assert len(dut.phy_ca_o) == NUM_SC * PHASES * CA_W, "sub-channels of the build"
    assert len(dut.init_table_i) == 32 * INIT_ENTRIES, "initialization entries of the build"


async def start(dut, cl=36, cwl=34, t_mrd=31, table=()):
    check_sizes(dut)
    dut.rst_ni.value = 0
    dut.init_start_i.value = 0
    dut.cmd_type_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 1818, unit="ps").start())
    dut.cl_i.value = cl
    dut.cwl_i.value = cwl
    dut.t_mrd_i.value = t_mrd
    flat = 0
    for i, entry in enumerate(table):
        flat |= entry << (32 * i)
    dut.init_table_i.value = flat
    dut.init_start_i.value = 0
    for name in ("cmd_type_i", "cmd_rank_i", "cmd_bg_i", "cmd_ba_i", "cmd_row_i", "cmd_col_i",
                 "cmd_ap_i", "cmd_bc8_i", "cmd_op_i", "wr_valid_i", "wr_beats_i", "wr_mask_i",
                 "phy_rd_valid_i", "phy_rd_data_i"):
        getattr(dut, name).value = 0
    monitor = PhyMonitor(dut)
    cocotb.start_soon(monitor.run())
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    return monitor


def entry(op, targets=0, arg=0):
    return op << 28 | targets << 24 | arg


@cocotb.test()
async def init_table_plays(dut):
    """RESET, WAIT, MRW to two ranks and MPC to all four, with T_MRD spacing."""
    t_mrd = 31
    table = [entry(INIT_RESET, 0, 10), entry(INIT_WAIT, 0, 5),
             entry(INIT_MRW, 0b0101, 0x0D5A), entry(INIT_MPC, 0b1111, 0x05), entry(INIT_END)]
    monitor = await start(dut, t_mrd=t_mrd, table=table)
    assert int(dut.dram_reset_n_o.value) == 0, "DRAM reset must be held until the table runs"
    await RisingEdge(dut.clk_i)
    dut.init_start_i.value = 1
    low_cycles = 0
    for cycle in range(2000):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if not int(dut.dram_reset_n_o.value):
            low_cycles += 1
        if int(dut.init_done_o.value):
            break
    else:
        raise AssertionError("initialization did not finish")
    assert low_cycles >= 10, f"RESET held for {low_cycles} cycles, expected at least 10"
    got = [(sc, rank, c["cmd"], c.get("mr"), c.get("data"), c.get("op"))
           for _, sc, rank, c in monitor.commands]
    # Target bit 2 * sc + rank, and a build with fewer sub-channels has no ranks of the others
    expected = [(0, 0, "MRW", 0x0D, 0x5A, None), (1, 0, "MRW", 0x0D, 0x5A, None),
                (0, 0, "MPC", None, None, 0x05), (0, 1, "MPC", None, None, 0x05),
                (1, 0, "MPC", None, None, 0x05), (1, 1, "MPC", None, None, 0x05)]
    expected = [command for command in expected if command[0] < NUM_SC]
    assert got == expected, f"init commands {got}"
    times = [t for t, _, _, _ in monitor.commands]
    for earlier, later in zip(times, times[1:]):
        assert later - earlier >= t_mrd, f"commands {later - earlier} tCK apart, T_MRD {t_mrd}"


@cocotb.test()
async def init_table_without_end(dut):
    """A RESET and then an MPC in each entry after it, with no END: the MPCs go out in order,
    and initialization is done after the last entry."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 500)
    t_mrd = rng.randrange(8, 32)
    ranks = [rng.randrange(2 * NUM_SC) for _ in range(INIT_ENTRIES - 1)]
    table = [entry(INIT_RESET, 0, 4)]
    table += [entry(INIT_MPC, 1 << target, index + 1) for index, target in enumerate(ranks)]
    monitor = await start(dut, t_mrd=t_mrd, table=table)
    dut.init_start_i.value = 1
    for _ in range(INIT_ENTRIES * (t_mrd // 4 + 8) + 20):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.init_done_o.value):
            break
    else:
        raise AssertionError("initialization did not finish")
    assert int(dut.dram_reset_n_o.value) == 1, "DRAM reset held after the table"
    got = [(sc, rank, c["cmd"], c.get("op")) for _, sc, rank, c in monitor.commands]
    expected = [(target // 2, target % 2, "MPC", index + 1) for index, target in enumerate(ranks)]
    assert got == expected, f"init commands {got}"
    last = {}
    for tck, sc, rank, _ in monitor.commands:
        if (sc, rank) in last:
            assert tck - last[(sc, rank)] >= t_mrd, f"commands to one rank {tck - last[(sc, rank)]} tCK apart"
        last[(sc, rank)] = tck


@cocotb.test()
async def init_commands_without_reset(dut):
    """A WAIT and then MRW and MPC entries, with no RESET: RESET_n stays low through the WAIT,
    is high before the first command, and the commands go out in order."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 600)
    t_mrd = rng.randrange(8, 32)
    wait_cycles = rng.randrange(4, 20)
    ranks = [rng.randrange(2 * NUM_SC) for _ in range(min(INIT_ENTRIES, 8) - 2)]
    table = [entry(INIT_WAIT, 0, wait_cycles)]
    table += [entry(INIT_MRW if index % 2 else INIT_MPC, 1 << target, index + 1)
              for index, target in enumerate(ranks)]
    table += [entry(INIT_END, 0, 0)]
    monitor = await start(dut, t_mrd=t_mrd, table=table)
    dut.init_start_i.value = 1
    low_cycles = 0
    for _ in range(wait_cycles + INIT_ENTRIES * (t_mrd // 4 + 8) + 20):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if not int(dut.dram_reset_n_o.value):
            low_cycles += 1
            assert not monitor.commands, "a command went out while RESET_n was low"
        if int(dut.init_done_o.value):
            break
    else:
        raise AssertionError("initialization did not finish")
    assert low_cycles >= wait_cycles, f"RESET_n low for {low_cycles} cycles, the WAIT is {wait_cycles}"
    got = [(sc, rank, c["cmd"]) for _, sc, rank, c in monitor.commands]
    expected = [(target // 2, target % 2, "MRW" if index % 2 else "MPC") for index, target in enumerate(ranks)]
    assert got == expected, f"init commands {got}"


def most_sectors_waiting(cwl):
    """Most sectors that lmb_wdata has delivered while the last of their beats is still ahead,
    with BL16 WRs in tCK phase 2 every 8 tCK (PHY interface, Beat queue)."""
    last_beat_cycle = (2 * (2 + cwl) + 7) // 8
    return last_beat_cycle - FIRST_SECTOR_CYCLES


def column_fields(rng, **fixed):
    fields = {"rank": rng.randrange(2), "bg": rng.randrange(8), "ba": rng.randrange(4),
              "row": rng.randrange(1 << 18), "col": rng.randrange(1 << 7),
              "ap": rng.randrange(2), "bc8": rng.randrange(2), "op": rng.randrange(1 << 16)}
    fields.update(fixed)
    return fields


class Traffic:
    """Drives commands and WR sectors one memory cycle at a time and keeps what the PHY ports
    must show: every command in order, the read enables at CL and the write beats at CWL, with
    the sectors of each WR sent as lmb_wdata sends them."""

    def __init__(self, dut, monitor, rng, cl, cwl):
        self.dut = dut
        self.monitor = monitor
        self.rng = rng
        self.cl = cl
        self.cwl = cwl
        self.sent = []  # (cycle, sc, slot, fields)
        self.expected_wr = {}  # (sc, beat index) -> (data, mask)
        self.rd_expected = set()  # (sc, beat index)
        self.pending = [[] for _ in range(NUM_SC)]  # (earliest cycle, WR cycle, beats, mask, last beat cycle)
        self.delivered = [[] for _ in range(NUM_SC)]  # (cycle sent, cycle of the last beat)
        self.leads = []  # (sc, tCK phase, BC8, cycles from the WR to its sector)
        self.last_column_tck = [-COLUMN_SPACING_TCK] * NUM_SC
        self.last_beat_cycle = 0
        # Its own generator, so that the commands do not depend on the read beats
        self.read_rng = random.Random(int(cocotb.RANDOM_SEED) + 600)

    def cycle(self):
        """Memory cycle of the clock edge that samples the inputs driven now."""
        return self.monitor.cycle + 1

    def column_free(self, sc, slot):
        return 4 * self.cycle() + 2 * slot - self.last_column_tck[sc] >= COLUMN_SPACING_TCK

    async def set_latencies(self, cl, cwl):
        """New CL and CWL once every beat of the old ones has left."""
        while any(self.pending) or self.cycle() <= self.last_beat_cycle + 2:
            await self.step({})
        self.cl, self.cwl = cl, cwl
        self.dut.cl_i.value = cl
        self.dut.cwl_i.value = cwl

    async def step(self, plan, late=0):
        """One memory cycle. plan maps (sc, slot) to (command name, fields). The sectors of a
        WR in this cycle are sent late cycles after lmb_wdata would send them."""
        cycle = self.cycle()
        types = [[0] * SLOTS for _ in range(NUM_SC)]
        values = {name: 0 for name in ("rank", "bg", "ba", "row", "col", "ap", "bc8", "op")}
        for (sc, slot), (kind, fields) in sorted(plan.items()):
            types[sc][slot] = CMD[kind]
            index = sc * SLOTS + slot
            for name, width in (("rank", 1), ("bg", 3), ("ba", 2), ("row", 18), ("col", 7),
                                ("ap", 1), ("bc8", 1), ("op", 16)):
                values[name] |= fields[name] << (index * width)
            self.sent.append((cycle, sc, slot, dict(fields, cmd=kind)))
            tck = 4 * cycle + 2 * slot
            if kind in ("RD", "WR"):
                assert tck - self.last_column_tck[sc] >= COLUMN_SPACING_TCK, "column spacing"
                self.last_column_tck[sc] = tck
            bursts = 1 if fields["bc8"] else 2
            if kind == "RD":
                start_beat = 2 * (tck + self.cl)
                for beat in range(8 * bursts):
                    self.rd_expected.add((sc, start_beat + beat))
                self.last_beat_cycle = max(self.last_beat_cycle, (start_beat + 8 * bursts) // 8)
            if kind == "WR":
                for half in range(bursts):
                    beats = [self.rng.randrange(1 << BEAT_W) for _ in range(BEATS)]
                    mask = self.rng.randrange(256)
                    start_beat = 2 * (tck + self.cwl) + 8 * half
                    for beat in range(BEATS):
                        self.expected_wr[(sc, start_beat + beat)] = (beats[beat], bits(mask, beat, 1))
                    last_cycle = (start_beat + BEATS - 1) // 8
                    self.last_beat_cycle = max(self.last_beat_cycle, last_cycle + 1)
                    self.pending[sc].append((cycle + FIRST_SECTOR_CYCLES + half + late, cycle,
                                             beats, mask, last_cycle, slot, fields["bc8"]))
        wr_valid = wr_beats = wr_mask = 0
        for sc in range(NUM_SC):
            if self.pending[sc] and self.pending[sc][0][0] <= cycle:
                _, wr_cycle, beats, mask, last_cycle, slot, bc8 = self.pending[sc].pop(0)
                assert cycle - wr_cycle <= WR_DATA_LEAD, f"sector sent {cycle - wr_cycle} cycles after its WR"
                self.leads.append((sc, slot, bc8, cycle - wr_cycle))
                self.delivered[sc].append((cycle, last_cycle))
                wr_valid |= 1 << sc
                for beat in range(BEATS):
                    wr_beats |= beats[beat] << ((sc * BEATS + beat) * BEAT_W)
                wr_mask |= mask << (sc * BEATS)
        self.dut.cmd_type_i.value = sum(types[sc][slot] << (4 * (sc * SLOTS + slot))
                                        for sc in range(NUM_SC) for slot in range(SLOTS))
        for name, value in values.items():
            getattr(self.dut, f"cmd_{name}_i").value = value
        self.dut.wr_valid_i.value = wr_valid
        self.dut.wr_beats_i.value = wr_beats
        self.dut.wr_mask_i.value = wr_mask
        # Random read beats, which the unit only registers
        self.dut.phy_rd_valid_i.value = self.read_rng.randrange(1 << (NUM_SC * BEATS))
        self.dut.phy_rd_data_i.value = self.read_rng.randrange(1 << (NUM_SC * BEATS * BEAT_W))
        await RisingEdge(self.dut.clk_i)

    async def finish(self):
        while any(self.pending) or self.cycle() <= self.last_beat_cycle + 4:
            await self.step({})

    def waiting_now(self, sc):
        """Sectors of a sub-channel sent before this cycle whose last beat is not yet placed."""
        cycle = self.cycle()
        return sum(1 for sent, last in self.delivered[sc] if sent < cycle <= last)

    def most_waiting(self, sc, since=0):
        """Most sectors of a sub-channel sent and with their last beat not yet placed, at the
        start of a cycle, counting the sectors from the given one on."""
        delivered = self.delivered[sc][since:]
        events = sorted([(sent + 1, 1) for sent, _ in delivered] + [(last + 1, -1) for _, last in delivered])
        level = best = 0
        for _, change in events:
            level += change
            best = max(best, level)
        return best

    def check(self):
        """Commands come out one cycle after they were sampled, in order, and the beats follow
        them at CL and CWL."""
        decoded = sorted(self.monitor.commands, key=lambda item: (item[0], item[1]))
        expected = sorted(((4 * cycle + 2 * slot, sc, fields) for cycle, sc, slot, fields in self.sent),
                          key=lambda item: (item[0], item[1]))
        assert len(decoded) == len(expected), f"{len(decoded)} commands seen, {len(expected)} sent"
        offset = decoded[0][0] - expected[0][0]
        assert offset % 4 == 0 and abs(offset) <= 8, f"CA delay of {offset} tCK"
        for (t_exp, sc_exp, fields), (t_got, sc_got, rank, got) in zip(expected, decoded):
            assert t_got - t_exp == offset and sc_got == sc_exp, (t_exp, t_got, sc_exp, sc_got)
            assert rank == fields["rank"], (fields, rank)
            kind = fields["cmd"]
            assert got["cmd"] == kind, (fields, got)
            if kind in ("ACT", "PRE", "RD", "WR"):
                assert (got["bg"], got["ba"]) == (fields["bg"], fields["ba"]), (fields, got)
            if kind in ("PRESB", "REFSB"):
                assert got["ba"] == fields["ba"], (fields, got)
            if kind == "ACT":
                assert got["row"] == fields["row"], (fields, got)
            if kind in ("RD", "WR"):
                assert got["col"] == fields["col"], (fields, got)
                assert got["ap"] == bool(fields["ap"]) and got["bc8"] == bool(fields["bc8"]), (fields, got)
            if kind == "MPC":
                assert got["op"] == fields["op"] & 0xFF, (fields, got)
        shift = 2 * offset
        wr_shifted = {(sc, index + shift): value for (sc, index), value in self.expected_wr.items()}
        rd_shifted = {(sc, index + shift) for sc, index in self.rd_expected}
        wrong = sorted(key for key in set(wr_shifted) | set(self.monitor.wr_beats)
                       if wr_shifted.get(key) != self.monitor.wr_beats.get(key))
        assert not wrong, f"{len(wrong)} write beats differ from CWL placement, first (sc, beat) {wrong[:4]}"
        assert self.monitor.rd_en == rd_shifted, "read enables differ from CL placement"
        assert self.monitor.read_beats_checked, "no read beat reached rd_beats_o"


async def bring_up(dut, rng, cl, cwl):
    monitor = await start(dut, cl=cl, cwl=cwl)
    dut.init_start_i.value = 1
    while not int(dut.init_done_o.value):
        await RisingEdge(dut.clk_i)
    return Traffic(dut, monitor, rng, cl, cwl)


def random_plan(traffic, rng, column_rate, wr_share=0.5):
    """Random commands of one cycle on both sub-channels: a column command where the spacing
    allows one, with the given chance, and other commands in the free slots."""
    plan = {}
    for sc in range(NUM_SC):
        slots = [slot for slot in range(SLOTS) if traffic.column_free(sc, slot)]
        column_slot = rng.choice(slots) if slots and rng.random() < column_rate else None
        for slot in range(SLOTS):
            if slot == column_slot:
                kind = "WR" if rng.random() < wr_share else "RD"
            elif rng.random() < 0.4:
                kind = rng.choice(["ACT", "PRE", "PREAB", "REFAB", "PRESB", "REFSB", "MPC"])
            else:
                continue
            fields = column_fields(rng)
            if slot == 1 and (sc, 0) in plan and fields["rank"] == plan[(sc, 0)][1]["rank"]:
                fields["rank"] ^= 1
            plan[(sc, slot)] = (kind, fields)
    return plan


async def fastest_writes(traffic, rng, count, phase=None):
    """count BL16 WRs on each sub-channel, each 8 tCK after the one before, or 10 where the
    tCK phase changes. phase fixes the phase, otherwise each WR takes either."""
    left = [count] * NUM_SC
    chosen = [phase if phase is not None else rng.choice((0, 1)) for _ in range(NUM_SC)]
    while any(left):
        plan = {}
        for sc in range(NUM_SC):
            if left[sc] and traffic.column_free(sc, chosen[sc]):
                plan[(sc, chosen[sc])] = ("WR", column_fields(rng, bc8=0))
                left[sc] -= 1
                if phase is None:
                    chosen[sc] = rng.choice((0, 1))
        await traffic.step(plan)


@cocotb.test()
async def traffic_encoding_and_beats(dut):
    """Random commands at a random CL and CWL: every CA word decodes back, write beats and read
    enables land at CWL and CL after their command. Column commands come as often as the
    8 tCK spacing allows, and some WRs send their sectors a cycle late."""
    rng = random.Random(int(cocotb.RANDOM_SEED))
    cl, cwl = rng.choice(CL_RANGE), rng.choice(CWL_RANGE)
    traffic = await bring_up(dut, rng, cl, cwl)
    dut._log.info("CL %d, CWL %d", cl, cwl)
    for _ in range(600):
        plan = random_plan(traffic, rng, column_rate=0.7)
        late = 1 if rng.random() < 0.3 else 0
        await traffic.step(plan, late)
    await traffic.finish()
    traffic.check()


@cocotb.test()
async def fastest_writes_every_cwl(dut):
    """Every CWL from 28 to 120 with a random CL: BL16 WRs in tCK phase 2 as fast as the column
    spacing allows, which fills the beat queue to its most for that CWL, then random column
    commands at the fastest rate in either phase."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 100)
    traffic = await bring_up(dut, rng, CL_RANGE[0], CWL_RANGE[0])
    peaks = {}
    for cwl in CWL_RANGE:
        await traffic.set_latencies(rng.choice(CL_RANGE), cwl)
        before = [len(traffic.delivered[sc]) for sc in range(NUM_SC)]
        await fastest_writes(traffic, rng, most_sectors_waiting(cwl) // 2 + 4, phase=1)
        await traffic.finish()
        peaks[cwl] = [traffic.most_waiting(sc, before[sc]) for sc in range(NUM_SC)]
        for _ in range(24):
            await traffic.step(random_plan(traffic, rng, column_rate=1.0, wr_share=0.8))
    await traffic.finish()
    traffic.check()
    short = {cwl: peak for cwl, peak in peaks.items() if peak != [most_sectors_waiting(cwl)] * NUM_SC}
    assert not short, f"sectors waiting at most (CWL: per sub-channel) {short}"


@cocotb.test()
async def queue_fills_to_bound(dut):
    """CWL 120 with BL16 WRs in tCK phase 2 every 8 tCK on both sub-channels for 600 cycles.
    The sectors waiting reach the bound of the beat queue and stay there, and every beat is
    still placed right."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 200)
    cwl = CWL_RANGE[-1]
    traffic = await bring_up(dut, rng, rng.choice(CL_RANGE), cwl)
    await fastest_writes(traffic, rng, 300, phase=1)
    await traffic.finish()
    traffic.check()
    bound = most_sectors_waiting(cwl)
    peaks = [traffic.most_waiting(sc) for sc in range(NUM_SC)]
    assert peaks == [bound] * NUM_SC, f"sectors waiting at most {peaks}, bound {bound}"
    assert all(len(traffic.delivered[sc]) == 600 for sc in range(NUM_SC))


@cocotb.test()
async def sectors_at_deadline(dut):
    """CWL 28, the smallest, with BC8 and BL16 WRs in both tCK phases whose sectors come as late
    as WR_DATA_LEAD allows: a BC8 sector, or the second sector of a BL16, in the fifth cycle
    after its WR. Single WRs come first, then WRs as fast as the column spacing allows."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 300)
    cwl = CWL_RANGE[0]
    traffic = await bring_up(dut, rng, rng.choice(CL_RANGE), cwl)
    for bc8 in (1, 0):
        for slot in range(SLOTS):
            for sc in range(NUM_SC):
                late = WR_DATA_LEAD - FIRST_SECTOR_CYCLES - (1 - bc8)
                await traffic.step({(sc, slot): ("WR", column_fields(rng, bc8=bc8))}, late)
                for _ in range(12):
                    await traffic.step({})
    for _ in range(400):
        plan = {}
        for sc in range(NUM_SC):
            slots = [slot for slot in range(SLOTS) if traffic.column_free(sc, slot)]
            if slots:
                plan[(sc, rng.choice(slots))] = ("WR", column_fields(rng))
        # The sectors of a BC8 may come a cycle later than those of a BL16
        late = WR_DATA_LEAD - FIRST_SECTOR_CYCLES - 1
        if plan and all(fields["bc8"] for _, fields in plan.values()) and rng.random() < 0.5:
            late += 1
        await traffic.step(plan, late)
    await traffic.finish()
    traffic.check()
    at_deadline = {(slot, bc8) for sc, slot, bc8, lead in traffic.leads if lead == WR_DATA_LEAD}
    wanted = {(slot, bc8) for slot in range(SLOTS) for bc8 in (0, 1)}
    assert at_deadline == wanted, f"sectors at the deadline only for (slot, BC8) {sorted(at_deadline)}"


async def reset_unit(dut):
    """Three cycles of reset with the command and sector inputs quiet."""
    for name in ("cmd_type_i", "wr_valid_i"):
        getattr(dut, name).value = 0
    dut.rst_ni.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1


@cocotb.test()
async def reset_with_backlog(dut):
    """BL16 WRs in tCK phase 2 every 8 tCK at CWL 120 until their sectors fill the backlog, and a
    reset before the first of their beats. From the first cycle that initialization allows, WRs
    at CWL 28 and then at CWL 120 as fast as the column spacing allows. None of the beats of the
    WRs before the reset may reach the PHY ports, and every beat after it is checked."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 400)
    cl = rng.choice(CL_RANGE)
    before = await bring_up(dut, rng, cl, CWL_RANGE[-1])
    await fastest_writes(before, rng, 12, phase=1)
    while any(before.pending):
        await before.step({})
    # Three head registers and an empty input register, the rest in the backlog
    waiting = [before.waiting_now(sc) for sc in range(NUM_SC)]
    assert all(count >= 3 + 16 for count in waiting), f"sectors waiting at the reset {waiting}"
    first_beat = min(index for _, index in before.expected_wr) // 8
    assert before.cycle() + 1 < first_beat, "the reset comes after the first beat"
    before.monitor.active = False
    dut.cwl_i.value = CWL_RANGE[0]
    await reset_unit(dut)
    monitor = PhyMonitor(dut)
    cocotb.start_soon(monitor.run())
    await RisingEdge(dut.clk_i)
    while not int(dut.init_done_o.value):
        await RisingEdge(dut.clk_i)
    after = Traffic(dut, monitor, rng, cl, CWL_RANGE[0])
    await fastest_writes(after, rng, 9, phase=1)
    await after.finish()
    await after.set_latencies(cl, CWL_RANGE[-1])
    await fastest_writes(after, rng, 40, phase=1)
    await after.finish()
    assert not before.monitor.wr_beats, "write beats on the PHY ports before the reset"
    after.check()


def run_phyif(name, defines=None):
    here = Path(__file__).resolve().parent
    defines = defines or {}
    for seed in SEEDS["runs"]:
        run_sim(name=name, toplevel="tb_phyif", test_module="test_phyif", test_dir=here,
                filelists=["sim_models.f", "phyif.f"], sources=[here / "tb_phyif.sv"], seed=seed,
                defines=defines,
                extra_env={"PHYIF_DEFINES": " ".join(f"{key}={value}" for key, value in defines.items())})


def test_phyif():
    run_phyif("unit_phyif")


# The build that make pnr lays out, with the defines of PNR_SIZES_lmb_phyif
def test_phyif_layout():
    run_phyif("unit_phyif_layout", layout_defines("lmb_phyif"))
