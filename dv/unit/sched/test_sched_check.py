"""Unit tests of the scheduler's command checker, fed command streams at its own ports."""

import os
import re
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import lmb_layout as L
import sched_fields as F
from ddr5_check import Ddr5Check
from lmb_runner import run_sim
from timing_model import TimingModel

MEM_PERIOD_PS = 1818
RANK_CMDS = ("PREAB", "REFAB", "SRE", "SRX", "PDE", "PDX", "MRW", "MPC")
INDEX_CMDS = ("REFSB", "PRESB")
OK_FIELD = {"ACT": "act", "RD": "rd", "WR": "wr", "PRE": "pre", "PREAB": "pre_ab",
            "REFAB": "ref_ab", "REFSB": "ref_sb", "PRESB": "pre_sb", "SRE": "sre", "SRX": "srx",
            "PDE": "pde", "PDX": "pdx", "MRW": "mrw", "MPC": "mpc"}
# Not a command of cmd_e, so the checker has no permission for it
BAD_CODE = 15
WAIT_LIMIT = 400


class PowerTimingModel(TimingModel):
    """The bench's timing model with power-down entry and exit, which it leaves out: PDE once
    the rank's other limits allow, PDX T_CPDED after the PDE, and any command T_XP after
    the PDX."""

    def __init__(self, limits):
        # The model permits REFsb in 2x mode only
        super().__init__(limits, mode_2x=True)
        self.down = [None, None]

    def command(self, tck, c):
        super().command(tck, c)
        if c["name"] == "PDE":
            self.down[c["rank"]] = tck
        elif c["name"] == "PDX":
            self.down[c["rank"]] = None
            self._bump(self.rank_any, c["rank"], tck + self.t["t_xp"])

    def ok(self, tck):
        fields = L.unpack(L.TIMING_OK, super().ok(tck))
        fields["pde"] = fields["pdx"] = 0
        for rank in range(F.NUM_RANKS):
            if self.down[rank] is not None:
                # A rank in power-down permits PDX alone
                for name in fields:
                    if name in ("act", "pre", "rd", "wr"):
                        fields[name] &= ~(((1 << 32) - 1) << (32 * rank))
                    elif name in ("ref_sb", "pre_sb"):
                        fields[name] &= ~(0xF << (4 * rank))
                    else:
                        fields[name] &= ~(1 << rank)
                if tck >= self.down[rank] + self.t["t_cpded"]:
                    fields["pdx"] |= 1 << rank
            elif tck >= self.rank_any[rank] and not self.asleep[rank]:
                fields["pde"] |= 1 << rank
        return L.pack(L.TIMING_OK, fields)


def command(name, rank=0, bg=0, ba=0, row=0, col=0, code=None):
    return {"cmd": L.CMD_CODES[name] if code is None else code, "name": name, "rank": rank,
            "bg": bg, "ba": ba, "row": row, "col": col, "ap": 0}


NOP = command("NOP")
# Every permission set, so that an illegal stream trips only the rule it breaks
ALL_OK = [{name: (1 << L.width(width)) - 1 for name, width in L.TIMING_OK}] * F.CMD_SLOTS


def bank_of(c):
    return c["rank"] * 32 + c["bg"] * 4 + c["ba"]


def permitted(ok, c):
    """The timing model's permission bit for a command in one slot."""
    field = ok[OK_FIELD[c["name"]]]
    if c["name"] in RANK_CMDS:
        return field >> c["rank"] & 1
    if c["name"] in INDEX_CMDS:
        return field >> (c["rank"] * 4 + c["ba"]) & 1
    return field >> bank_of(c) & 1


class CheckBench:
    """Drives lmb_sched_check as the scheduler does: cmd_q_i is the cmd_d_i of the cycle
    before, the bank table counts every command up to cmd_q_i, timing_ok_i comes from the
    timing model for each slot's own tCK, and a rank command is offered and granted."""

    def __init__(self, dut):
        self.dut = dut
        self.model = PowerTimingModel(F.TIMING_DEFAULTS)
        self.check = Ddr5Check(F.TIMING_DEFAULTS, "sc0", mode_2x=True)
        self.cycle = 0
        self.cmd_q = [NOP, NOP]
        self.open = [False] * F.BANKS_PER_SC
        self.rows = [0] * F.BANKS_PER_SC
        self.issued = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, MEM_PERIOD_PS, unit="ps").start())
        dut.rst_ni.value = 0
        dut.active_i.value = 0
        dut.cmd_d_i.value = 0
        dut.cmd_q_i.value = 0
        dut.timing_ok_i.value = 0
        dut.bank_open_i.value = 0
        dut.bank_row_i.value = 0
        dut.maint_i.value = 0
        dut.grant_i.value = 0
        await ClockCycles(dut.clk_i, 4)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def permissions(self):
        """Model permissions of both slots of the next cycle."""
        return [L.unpack(L.TIMING_OK, self.model.ok(4 * (self.cycle + 1) + 2 * slot))
                for slot in range(F.CMD_SLOTS)]

    async def drive(self, pair, ok=None, maint=None, grant=None, hold=(0, 0), active=1, cmd_q=None):
        """One cycle of decided commands. A rank command is offered by maintenance and
        granted unless maint or grant say otherwise."""
        dut = self.dut
        ok = ok or self.permissions()
        offered = [slot for slot, c in enumerate(pair) if c["name"] in RANK_CMDS + INDEX_CMDS
                   or c["cmd"] == BAD_CODE]
        if maint is None and offered:
            slot = offered[0]
            maint = {"valid": 1, "ok": 1 << slot, "cmd": pair[slot]}
        if grant is None:
            grant = int(bool(offered))
        maint = dict(maint or {})
        maint["rank_hold"], maint["bank_hold"] = hold
        dut.active_i.value = active
        dut.cmd_d_i.value = L.pack([L.DRAM_CMD] * F.CMD_SLOTS, pair)
        dut.cmd_q_i.value = L.pack([L.DRAM_CMD] * F.CMD_SLOTS, cmd_q or self.cmd_q)
        dut.timing_ok_i.value = L.pack([L.TIMING_OK] * F.CMD_SLOTS, ok)
        dut.bank_open_i.value = sum(1 << b for b in range(F.BANKS_PER_SC) if self.open[b])
        dut.bank_row_i.value = sum(row << (18 * b) for b, row in enumerate(self.rows))
        dut.maint_i.value = L.pack(L.MAINT_REQ, maint)
        dut.grant_i.value = grant
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        for slot, c in enumerate(pair):
            if c["name"] == "NOP":
                continue
            tck = 4 * self.cycle + 2 * slot
            self.model.command(tck, c)
            self.check.command(tck, c["name"], c["rank"], c["bg"], c["ba"], c["row"], False)
            self.issued.append((self.cycle, slot, c["name"]))
            self.track(c)
        self.cmd_q = list(pair)

    def track(self, c):
        name, rank = c["name"], c["rank"]
        if name == "ACT":
            self.open[bank_of(c)] = True
            self.rows[bank_of(c)] = c["row"]
        elif name == "PRE":
            self.open[bank_of(c)] = False
        elif name == "PREAB":
            for b in range(rank * 32, rank * 32 + 32):
                self.open[b] = False
        elif name == "PRESB":
            for bg in range(8):
                self.open[rank * 32 + bg * 4 + c["ba"]] = False

    async def issue(self, *pair):
        """Wait, with NOPs, until the model permits both commands of the pair in their own
        slots, then drive them, and a NOP after them so that no bypass rule applies."""
        pair = list(pair) + [NOP] * (F.CMD_SLOTS - len(pair))
        for _ in range(WAIT_LIMIT):
            ok = self.permissions()
            if all(c["name"] == "NOP" or permitted(ok[slot], c) for slot, c in enumerate(pair)):
                await self.drive(pair, ok)
                await self.drive([NOP, NOP])
                return
            await self.drive([NOP, NOP])
        raise AssertionError(f"{[c['name'] for c in pair]} not permitted in {WAIT_LIMIT} cycles")


async def legal_stream(b):
    """Every command of the checker in a stream that the timing model permits: bank
    commands in both slots, rank commands offered in either slot, refresh, mode writes, ZQ
    calibration, power-down and self-refresh."""
    await b.issue(command("ACT", 0, 1, 2, 5), command("ACT", 1, 0, 0, 7))
    await b.issue(command("RD", 0, 1, 2, 5), command("ACT", 0, 3, 1, 9))
    await b.issue(command("WR", 1, 0, 0, 7))
    await b.issue(NOP, command("RD", 0, 3, 1, 9))
    await b.issue(command("PRE", 0, 1, 2), command("PRE", 1, 0, 0))
    await b.issue(command("PREAB", 0))
    await b.issue(command("REFAB", 0))
    await b.issue(NOP, command("REFSB", 1, 0, 1))
    await b.issue(command("ACT", 1, 2, 3, 1))
    await b.issue(command("PRESB", 1, 0, 3))
    await b.issue(command("MRW", 0), command("MPC", 1))
    await b.issue(command("PDE", 0))
    await b.issue(command("ACT", 1, 5, 2, 3))
    await b.issue(command("PDX", 0))
    await b.issue(command("PRE", 1, 5, 2))
    await b.issue(NOP, command("SRE", 1))
    await b.issue(command("ACT", 0, 6, 0, 11))
    await b.issue(command("SRX", 1))
    await b.issue(command("ACT", 1, 7, 1, 12), command("PRE", 0, 6, 0))


async def wait_permitted(b, c, slot=0):
    for _ in range(WAIT_LIMIT):
        if permitted(b.permissions()[slot], c):
            return
        await b.drive([NOP, NOP])
    raise AssertionError(f"{c['name']} not permitted in {WAIT_LIMIT} cycles")


# Illegal streams, each with the one assertion that it must trip. Every permission is set
# in the breaking cycle, unless the rule is the timing permission, so that no other rule fires.
async def open_two_banks(b):
    await b.issue(command("ACT", 0, 1, 2, 5), command("ACT", 1, 0, 0, 7))


async def two_columns(b):
    await open_two_banks(b)
    await wait_permitted(b, command("WR", 1, 0, 0, 7), 1)
    await b.drive([command("RD", 0, 1, 2, 5), command("WR", 1, 0, 0, 7)], ok=ALL_OK)


async def two_per_bank(b):
    await open_two_banks(b)
    await wait_permitted(b, command("PRE", 0, 1, 2), 1)
    await b.drive([command("RD", 0, 1, 2, 5), command("PRE", 0, 1, 2)], ok=ALL_OK)


async def two_act(b):
    await b.drive([command("ACT", 0, 1, 2, 5), command("ACT", 0, 4, 0, 5)], ok=ALL_OK)


async def rank_not_alone(b):
    await b.drive([command("REFAB", 0), command("ACT", 0, 4, 0, 5)], ok=ALL_OK)


async def bypass_column(b):
    await open_two_banks(b)
    await wait_permitted(b, command("RD", 1, 0, 0, 7))
    await b.drive([command("RD", 0, 1, 2, 5), NOP])
    await b.drive([command("RD", 1, 0, 0, 7), NOP], ok=ALL_OK)


async def bypass_act(b):
    await b.drive([command("ACT", 0, 1, 2, 5), NOP])
    await b.drive([command("ACT", 0, 4, 0, 5), NOP], ok=ALL_OK)


async def bypass_pre_pair(b):
    await b.issue(command("ACT", 0, 1, 2, 5))
    await b.issue(command("ACT", 0, 4, 0, 5))
    await wait_permitted(b, command("PRE", 0, 4, 0))
    await b.drive([command("PRE", 0, 1, 2), NOP])
    await b.drive([command("PRE", 0, 4, 0), NOP], ok=ALL_OK)


async def bypass_bank(b):
    await b.issue(command("ACT", 0, 1, 2, 5))
    await wait_permitted(b, command("PRE", 0, 1, 2))
    await b.drive([command("RD", 0, 1, 2, 5), NOP])
    await b.drive([command("PRE", 0, 1, 2), NOP], ok=ALL_OK)


async def bypass_rank(b):
    await b.drive([command("PREAB", 0), NOP])
    await b.drive([command("PREAB", 0), NOP], ok=ALL_OK)


async def timing_denied(b):
    await b.issue(command("ACT", 0, 1, 2, 5))
    await b.drive([command("ACT", 0, 1, 3, 5), NOP])


async def unknown_command(b):
    await b.drive([command("NOP", 0, code=BAD_CODE), NOP], ok=ALL_OK)


async def closed_bank(b):
    await b.drive([command("RD", 0, 1, 2, 5), NOP], ok=ALL_OK)


async def held_rank(b):
    await b.drive([command("ACT", 0, 1, 2, 5), NOP], ok=ALL_OK, hold=(0b01, 0))


async def held_bank(b):
    await b.drive([NOP, command("ACT", 1, 3, 2, 5)], ok=ALL_OK, hold=(0, 1 << (4 + 2)))


async def inactive(b):
    await b.drive([command("ACT", 0, 1, 2, 5), NOP], ok=ALL_OK, active=0)


async def issued_two_columns(b):
    await b.drive([NOP, NOP], cmd_q=[command("RD", 0, 1, 2, 5), command("RD", 1, 0, 0, 7)], ok=ALL_OK)


async def awake_in_self_refresh(b):
    await b.issue(command("SRE", 1))
    await b.drive([command("ACT", 1, 0, 0, 7), NOP], ok=ALL_OK)


async def awake_in_power_down(b):
    await b.issue(command("PDE", 0))
    await b.drive([command("ACT", 0, 1, 2, 5), NOP], ok=ALL_OK)


async def grant_other_command(b):
    offer = {"valid": 1, "ok": 1, "cmd": command("REFAB", 0)}
    await b.drive([command("REFAB", 1), NOP], ok=ALL_OK, maint=offer)


async def rank_command_not_granted(b):
    await b.drive([command("MRW", 0), NOP], ok=ALL_OK, maint={}, grant=0)


VIOLATIONS = {
    "two_columns": (two_columns, "a_one_column"),
    "two_per_bank": (two_per_bank, "a_one_command_per_bank"),
    "two_act": (two_act, "a_one_act_per_rank"),
    "rank_not_alone": (rank_not_alone, "a_rank_command_alone"),
    "bypass_column": (bypass_column, "a_bypass_rules"),
    "bypass_act": (bypass_act, "a_bypass_rules"),
    "bypass_pre": (bypass_pre_pair, "a_bypass_rules"),
    "bypass_bank": (bypass_bank, "a_bypass_rules"),
    "bypass_rank": (bypass_rank, "a_bypass_rules"),
    "timing_denied": (timing_denied, "a_timing_respected"),
    "unknown_command": (unknown_command, "a_timing_respected"),
    "closed_bank": (closed_bank, "a_bank_state"),
    "held_rank": (held_rank, "a_holds_respected"),
    "held_bank": (held_bank, "a_holds_respected"),
    "inactive": (inactive, "a_quiet_when_inactive"),
    "issued_two_columns": (issued_two_columns, "a_issued_one_column"),
    "awake_in_self_refresh": (awake_in_self_refresh, "a_quiet_while_asleep"),
    "awake_in_power_down": (awake_in_power_down, "a_quiet_while_asleep"),
    "grant_other_command": (grant_other_command, "a_maint_as_offered"),
    "rank_command_not_granted": (rank_command_not_granted, "a_maint_as_offered"),
}


@cocotb.test(timeout_time=100, timeout_unit="us")
async def check_stream(dut):
    """Play the stream that CHECK_CASE names, then idle for a few cycles."""
    case = os.environ["CHECK_CASE"]
    b = CheckBench(dut)
    await b.start()
    if case == "legal":
        await legal_stream(b)
        names = {name for _, _, name in b.issued}
        assert names == set(OK_FIELD), f"commands left out of the stream: {set(OK_FIELD) - names}"
    else:
        await VIOLATIONS[case][0](b)
    for _ in range(4):
        await b.drive([NOP, NOP])


def run(case):
    run_sim(name="unit_sched_check", toplevel="lmb_sched_check", test_module="test_sched_check",
            test_dir=Path(__file__).parent, filelists=["sched.f"], testcase="check_stream",
            extra_env={"CHECK_CASE": case})


def fired(text):
    return set(re.findall(r"lmb_sched_check\S*: (a_\w+)", text))


def test_sched_check_legal(capfd):
    run("legal")
    out = capfd.readouterr()
    assert not fired(out.out + out.err), f"assertions fired on a legal stream: {fired(out.out + out.err)}"


@pytest.mark.parametrize("case", list(VIOLATIONS))
def test_sched_check_violation(case, capfd):
    capfd.readouterr()
    with pytest.raises((AssertionError, RuntimeError)):
        run(case)
    out = capfd.readouterr()
    assert fired(out.out + out.err) == {VIOLATIONS[case][1]}, \
        f"expected {VIOLATIONS[case][1]} alone, saw {sorted(fired(out.out + out.err)) or 'none'}"
