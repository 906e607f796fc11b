"""Unit tests of lmb_timing against the DDR5 checker of dv/common.

Random command streams are driven on cmd_i, and every cycle each bit of ok_o is
compared with the checker's verdict for that command in that slot of the
cycle after next, counting the commands up to the previous cycle. Each bit of
ok_ahead_o is compared in the same way one cycle further on, and against the
ok_o of the cycle after."""

import json
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import lmb_layout as L
from ddr5_timing import (COLUMN_SPACING_MIN, COLUMN_SPACINGS, LIMIT_NAMES, MPC_ZQCAL_LATCH,
                         MPC_ZQCAL_START, RESET_LIMITS, Ddr5TimingChecker)
from lmb_runner import ROOT, run_sim

NUM_SC, NUM_RANKS, NUM_BG, NUM_BA, SLOTS = 2, 2, 8, 4, 2
BANKS = NUM_RANKS * NUM_BG * NUM_BA
TCK_W = 12
SEEDS = json.loads((ROOT / "dv" / "tests" / "cases" / "timing_seeds.json").read_text())
CMD = {"NOP": 0, "ACT": 1, "RD": 2, "WR": 3, "PRE": 4, "PREAB": 5, "REFAB": 6, "REFSB": 7,
       "MRW": 8, "MPC": 9, "SRE": 10, "SRX": 11, "PDE": 12, "PDX": 13, "PRESB": 14}
RANK_CMDS = ("PREAB", "PRESB", "REFAB", "REFSB", "MRW", "MPC", "SRE", "PDE", "SRX", "PDX")
BANK_CMDS = ("ACT", "RD", "WR", "PRE")

CMD_W = L.width(L.DRAM_CMD)
OK_W = L.width(L.TIMING_OK)
OK_COMPARED = ("act", "pre", "rd", "wr", "pre_ab", "ref_ab", "ref_sb", "sre", "srx", "pde", "pdx",
               "pre_sb", "mrw", "mpc")
# Power-down and ZQ limits, which come from the power settings rather than the timing set
POWER_NAMES = ("T_PD", "T_ZQCAL", "T_ZQLAT")
POWER_RESET = {"T_PD": 0, "T_ZQCAL": 0, "T_ZQLAT": 0}
ALL_NAMES = list(LIMIT_NAMES) + list(POWER_NAMES)
ERROR_LIMIT_CYCLES = 100000

# Denials with a single cause, over every test of the run
DENIALS = {}
CONSTRAINT_KEYS = ("T_RCD", "T_RP", "T_RAS", "T_RC", "T_RRD", "T_FAW", "T_CCD", "T_WTR", "T_RTP",
                   "T_WR", "T_RTW", "T_RTR_RANK", "T_WTW_RANK", "T_WTR_RANK", "T_PPD", "T_RFC",
                   "T_RFCSB", "REFsb", "T_XP", "T_CPDED", "T_XS", "T_MRD", "bank open",
                   "bank closed", "REFsb in 1x mode", "T_PD", "T_ZQCAL", "T_ZQLAT")


def timing_fields(limits):
    return {name.lower(): limits[name] & 0xFFF for name in LIMIT_NAMES}


def pack_cfg(limits, cfg_2x, prev=None, window=False):
    """mem_cfg_t with the same timing and refresh mode on both sub-channels. The unit takes
    the refresh mode of each rank from rank_2x_i, so cfg_2x must change nothing."""
    sc_cfg = {"timing": timing_fields(limits), "ref_2x": int(bool(cfg_2x)),
              "timing_window": int(window),
              "timing_prev": timing_fields(prev if prev is not None else limits)}
    power = {"t_pd": limits.get("T_PD", 0), "t_zqcal": limits.get("T_ZQCAL", 0),
             "t_zqlat": limits.get("T_ZQLAT", 0)}
    return L.pack(L.MEM_CFG, {"sc": [sc_cfg] * NUM_SC, "power": power})


def pack_cmd(cmd, rank=0, bg=0, ba=0, ap=False, op=0):
    return L.pack(L.DRAM_CMD, {"cmd": CMD[cmd], "rank": rank, "bg": bg, "ba": ba, "ap": int(ap),
                               "op": op})


def unpack_ok(flat, sc, slot):
    return L.unpack(L.TIMING_OK, flat >> ((sc * SLOTS + slot) * OK_W))


def bound(tck):
    """Compare bound of a limit, as the timing document defines it."""
    return 0 if tck <= 0 else (tck - 1) // 2


def rfc_of(limits, mode_2x):
    return limits["T_RFC2"] if mode_2x else limits["T_RFC1"]


def bounds_key(limits, modes, sc):
    """Everything of the settings that a permission of sub-channel sc depends on: the bound
    of every limit in force, with the column floor, the T_RFC of each rank and the
    auto-precharge sums, and the refresh mode of each rank."""
    lim = {name: limits[name] for name in ALL_NAMES}
    for name in COLUMN_SPACINGS:
        lim[name] = max(lim[name], COLUMN_SPACING_MIN)
    values = [lim[name] for name in ALL_NAMES if name not in ("T_RFC1", "T_RFC2")]
    values += [rfc_of(lim, mode_2x) for mode_2x in modes[sc]]
    values += [lim["T_RAS"] + lim["T_RP"], lim["T_RTP"] + lim["T_RP"], lim["T_WR"] + lim["T_RP"]]
    return tuple(bound(value) for value in values), modes[sc]


def modes_of(modes):
    """Refresh mode per sub-channel and rank, from one mode for every rank or a nested list."""
    if isinstance(modes, bool):
        return tuple((modes,) * NUM_RANKS for _ in range(NUM_SC))
    return tuple(tuple(bool(mode) for mode in ranks) for ranks in modes)


def flat_modes(modes):
    """rank_2x_i, bit 2 * sc + rank."""
    return sum(int(mode) << (sc * NUM_RANKS + rank)
               for sc, ranks in enumerate(modes) for rank, mode in enumerate(ranks))


class UnitChecker(Ddr5TimingChecker):
    """The DDR5 checker with the T_RFC rule of the timing unit: each rank's bound comes from
    its mode on rank_2x_i, not from the mode its last REFab was issued in, and the bench sets
    it per rank."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.rfc = {}

    def refresh_cycle(self, sc, rank, lim):
        return self.rfc[sc, rank]


def enabled_bits(cands):
    """Permissions that the commands of one cycle can newly give on their own rank: the
    column commands and PRE of a bank they open, the ACT of a bank they close and the
    commands that need idle banks, the exit from a power state, everything after the exit,
    and MPC after a ZQCal Latch. Every other permission can only be taken away."""
    bits = {name: 0 for name in OK_COMPARED}
    for cand in cands:
        if cand is None:
            continue
        cmd, rank, bg, ba, ap = cand
        bank = 1 << (rank * 32 + bg * NUM_BA + ba)
        closed = 0
        if cmd == "ACT":
            for name in ("rd", "wr", "pre"):
                bits[name] |= bank
            bits["pre_ab"] |= 1 << rank
            bits["pre_sb"] |= 1 << (rank * NUM_BA + ba)
        elif (cmd in ("RD", "WR") and ap) or cmd == "PRE":
            closed = bank
            bits["ref_sb"] |= 1 << (rank * NUM_BA + ba)
        elif cmd == "PREAB":
            closed = ((1 << 32) - 1) << (rank * 32)
            bits["ref_sb"] |= ((1 << NUM_BA) - 1) << (rank * NUM_BA)
        elif cmd == "PRESB":
            closed = sum(1 << (rank * 32 + group * NUM_BA + ba) for group in range(NUM_BG))
            bits["ref_sb"] |= 1 << (rank * NUM_BA + ba)
        elif cmd == "PDE":
            bits["pdx"] |= 1 << rank
        elif cmd == "SRE":
            bits["srx"] |= 1 << rank
        elif cmd == "MPC":
            bits["mpc"] |= 1 << rank
        elif cmd in ("PDX", "SRX"):
            for name in ("act", "pre", "rd", "wr"):
                bits[name] |= ((1 << 32) - 1) << (rank * 32)
            for name in ("ref_sb", "pre_sb"):
                bits[name] |= ((1 << NUM_BA) - 1) << (rank * NUM_BA)
            for name in ("pre_ab", "ref_ab", "sre", "srx", "pde", "pdx", "mrw", "mpc"):
                bits[name] |= 1 << rank
        if closed:
            bits["act"] |= closed
            for name in ("ref_ab", "sre", "mrw", "mpc"):
                bits[name] |= 1 << rank
    return bits


def bank_of(index):
    return index // 32, (index // NUM_BA) % NUM_BG, index % NUM_BA


def clash(earlier, later):
    """Commands that the scheduler's same-cycle and next-cycle rules keep apart."""
    if earlier is None or later is None:
        return False
    cmd_a, rank_a, bg_a, ba_a, _ = earlier
    cmd_b, rank_b, bg_b, ba_b, _ = later
    if cmd_a in ("RD", "WR") and cmd_b in ("RD", "WR"):
        return True
    if rank_a != rank_b:
        return False
    if cmd_a == "ACT" and cmd_b == "ACT":
        return True
    if cmd_a in RANK_CMDS or cmd_b in RANK_CMDS:
        return True
    return (bg_a, ba_a) == (bg_b, ba_b)


class TimingBench:
    def __init__(self, dut, seed, limits, modes=False, legal=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.legal = legal
        self.limits = dict(limits)
        self.limits = dict(POWER_RESET, **self.limits)
        # Refresh mode of each rank on rank_2x_i, and the ref_2x of cfg_i, which the unit ignores
        self.modes = modes_of(modes)
        self.cfg_2x = False
        self.quiet = False
        self.zq_open = [[False] * NUM_RANKS for _ in range(NUM_SC)]
        self.prev_limits = dict(self.limits)
        self.window = False
        # cfg per cycle; the limits in force hold their reset value for two cycles out of reset
        self.cfg_history = [(dict.fromkeys(ALL_NAMES, 4095), modes_of(False))] * 4
        self.cfg_history.append((dict(self.limits), self.modes))
        self.model = UnitChecker(dict(limits), {"SAME_BANK": 0})
        self.prev = [[None, None] for _ in range(NUM_SC)]
        self.cycle = 1
        self.compared = 0
        self.denials = {}
        self.issued = {}
        # Scripted commands by (sub-channel, slot), each issued once the checker permits it
        self.random_stream = True
        self.forced = {}
        self.issued_at = {}
        self.watches = []
        # ok_o and ok_ahead_o of the cycle before, and how often each relation was checked
        self.last = None
        self.relations = {"equal": 0, "guarded": 0, "commands": 0}
        self.focus = [(self.rng.randrange(NUM_RANKS), self.rng.randrange(NUM_BG),
                       self.rng.randrange(NUM_BA)) for _ in range(6)]

    async def reset(self):
        self.dut.cmd_i.value = 0
        self.dut.cfg_i.value = pack_cfg(self.limits, self.cfg_2x)
        self.dut.rank_2x_i.value = flat_modes(self.modes)
        self.dut.rst_ni.value = 0
        cocotb.start_soon(Clock(self.dut.clk_i, 1818, unit="ps").start())
        for _ in range(3):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def in_force(self):
        """Limits that the specification puts in force for the driven cfg."""
        if not self.window:
            return dict(self.limits)
        out = dict(self.limits)
        out.update({name: max(self.limits[name], self.prev_limits[name]) for name in LIMIT_NAMES})
        return out

    def swap(self, limits):
        """Timing-set swap as the sequencer applies it: old set kept, window opened."""
        self.prev_limits = dict(self.limits)
        self.limits = dict(limits)
        self.window = True

    def set_limits(self, limits):
        """New limits, driven with the commands of the next cycle."""
        self.limits = dict(limits)

    def set_modes(self, modes):
        """New refresh modes per rank, driven with the commands of the next cycle."""
        self.modes = modes_of(modes)

    def _use_limits(self, limits, modes, rfc=None):
        self.model.limits = {name: limits[name] for name in LIMIT_NAMES}
        self.model.power = {name: limits.get(name, 0) for name in POWER_NAMES}
        for sc in range(NUM_SC):
            for rank in range(NUM_RANKS):
                self.model.set_rank_mode(sc, rank, modes[sc][rank])
                self.model.rfc[sc, rank] = rfc_of(limits, modes[sc][rank]) if rfc is None \
                    else rfc[sc, rank]

    def expected(self, sc, slot, limits, mode, ahead=False):
        """ok_o fields for issue at the slot of the next cycle, or ok_ahead_o fields for the
        cycle after. Denials are counted for ok_o only."""
        self._use_limits(limits, mode)
        tck = 4 * (self.cycle + 1 + int(ahead)) + 2 * slot
        note = self._note if not ahead else (lambda errors: None)
        fields = {name: 0 for name in OK_COMPARED}
        for index in range(BANKS):
            rank, bg, ba = bank_of(index)
            for cmd in BANK_CMDS:
                errors = self.model.violations(tck, sc, rank, cmd, bg, ba)
                if not errors:
                    fields[cmd.lower()] |= 1 << index
                else:
                    note(errors)
        for rank in range(NUM_RANKS):
            for cmd, name in (("PREAB", "pre_ab"), ("REFAB", "ref_ab"), ("SRE", "sre"),
                              ("SRX", "srx"), ("PDE", "pde"), ("PDX", "pdx"), ("MRW", "mrw"),
                              ("MPC", "mpc")):
                errors = self.model.violations(tck, sc, rank, cmd)
                if not errors:
                    fields[name] |= 1 << rank
                else:
                    note(errors)
            for ba in range(NUM_BA):
                errors = self.model.violations(tck, sc, rank, "REFSB", 0, ba)
                if not errors:
                    fields["ref_sb"] |= 1 << (rank * NUM_BA + ba)
                else:
                    note(errors)
                errors = self.model.violations(tck, sc, rank, "PRESB", 0, ba)
                if not errors:
                    fields["pre_sb"] |= 1 << (rank * NUM_BA + ba)
                else:
                    note(errors)
        return fields

    def _note(self, errors):
        if len(errors) == 1:
            key = errors[0].split(" from ")[0].split(" of ")[0].split(":")[-1].strip()
            self.denials[key] = self.denials.get(key, 0) + 1
            DENIALS[key] = DENIALS.get(key, 0) + 1

    def compare(self):
        flat = self.dut.ok_o.value.to_unsigned()
        flat_ahead = self.dut.ok_ahead_o.value.to_unsigned()
        limits, mode = self.cfg_history[-3]
        # The look-ahead uses the settings of ok_o in this cycle, and permits nothing in a
        # cycle where those of its sub-channel differ from those of the next ok_o
        guard = {sc: bounds_key(limits, mode, sc) != bounds_key(*self.cfg_history[-2], sc)
                 for sc in range(NUM_SC)}
        seen = {"ok": {}, "ahead": {}, "guard": guard}
        for sc in range(NUM_SC):
            for slot in range(SLOTS):
                got = unpack_ok(flat, sc, slot)
                want = self.expected(sc, slot, limits, mode)
                self._check(got, want, "ok", sc, slot, 1)
                got_ahead = unpack_ok(flat_ahead, sc, slot)
                if guard[sc]:
                    want_ahead = {name: 0 for name in OK_COMPARED}
                else:
                    want_ahead = self.expected(sc, slot, limits, mode, ahead=True)
                self._check(got_ahead, want_ahead, "ok_ahead", sc, slot, 2)
                seen["ok"][sc, slot] = got
                seen["ahead"][sc, slot] = got_ahead
                self._watch(sc, slot, got, got_ahead, want_ahead)
                self.compared += 1
        self._relate(seen)
        self.last = seen

    def _check(self, got, want, port, sc, slot, later):
        for name in OK_COMPARED:
            if got[name] != want[name]:
                diff = got[name] ^ want[name]
                bit = (diff & -diff).bit_length() - 1
                tck = 4 * (self.cycle + later) + 2 * slot
                raise AssertionError(
                    f"cycle {self.cycle} sc{sc} slot{slot} {port}.{name}[{bit}]: "
                    f"RTL {got[name] >> bit & 1}, model {want[name] >> bit & 1} (tCK {tck})")

    def _relate(self, seen):
        """ok_ahead_o of the cycle before against ok_o now. Without a command in between
        they are equal, or after a change of the settings the look-ahead is no looser. A
        command may take permissions away, and gives new ones only as enabled_bits says."""
        last = self.last
        if last is None:
            return
        for sc in range(NUM_SC):
            quiet = all(cand is None for cand in self.prev[sc])
            enabled = enabled_bits(self.prev[sc])
            guarded = last["guard"][sc]
            for slot in range(SLOTS):
                before, now = last["ahead"][sc, slot], seen["ok"][sc, slot]
                for name in OK_COMPARED:
                    if quiet and not guarded:
                        wrong = before[name] ^ now[name]
                    elif quiet:
                        wrong = before[name] & ~now[name]
                    elif not guarded:
                        wrong = now[name] & ~before[name] & ~enabled[name]
                    else:
                        wrong = 0
                    if wrong:
                        bit = (wrong & -wrong).bit_length() - 1
                        raise AssertionError(
                            f"cycle {self.cycle} sc{sc} slot{slot} {name}[{bit}]: ok_o "
                            f"{now[name] >> bit & 1} after ok_ahead_o {before[name] >> bit & 1}, "
                            f"commands {self.prev[sc]}, limits changed {guarded}")
                if quiet and not guarded:
                    self.relations["equal"] += 1
                elif quiet:
                    self.relations["guarded"] += 1
                elif not guarded:
                    self.relations["commands"] += 1

    def watch(self, name, sc, field, target, start, expect_tck=None):
        """Record the first issue tCK that ok_ahead_o, the checker and ok_o permit for one
        bit from cycle start on."""
        rank, bg, ba = target
        if field in ("act", "pre", "rd", "wr"):
            bit = rank * 32 + bg * NUM_BA + ba
        elif field in ("ref_sb", "pre_sb"):
            bit = rank * NUM_BA + ba
        else:
            bit = rank
        item = {"name": name, "sc": sc, "field": field, "bit": bit, "start": start,
                "expect_tck": expect_tck, "ahead": None, "model": None, "ok": None}
        self.watches.append(item)
        return item

    def _watch(self, sc, slot, got, got_ahead, want_ahead):
        for item in self.watches:
            if item["sc"] != sc or self.cycle < item["start"]:
                continue
            field, bit = item["field"], item["bit"]
            for key, fields, later in (("ahead", got_ahead, 2), ("model", want_ahead, 2),
                                       ("ok", got, 1)):
                if item[key] is None and fields[field] >> bit & 1:
                    item[key] = (4 * (self.cycle + later) + 2 * slot, self.cycle)

    async def settle(self, item, limit=400, ok_lead=0):
        """Run without commands until every source has permitted the watched bit, then check
        that ok_ahead_o permits it exactly when the checker does, one cycle before ok_o, and
        at the expected tCK. ok_lead is the number of cycles by which ok_o permits an earlier
        issue, where the look-ahead permitted nothing after a limit change."""
        for _ in range(limit):
            if None not in (item["ahead"], item["model"], item["ok"]):
                break
            await self.step()
        name = item["name"]
        assert None not in (item["ahead"], item["model"], item["ok"]), f"{name}: {item}"
        assert item["ahead"] == item["model"], f"{name}: ok_ahead_o {item['ahead']}, " \
            f"checker {item['model']}"
        assert item["ok"][0] == item["model"][0] - 4 * ok_lead, \
            f"{name}: ok_o {item['ok']}, checker {item['model']}"
        assert item["ok"][1] == item["model"][1] + 1 - ok_lead, \
            f"{name}: ok_o {item['ok']}, checker {item['model']}"
        if item["expect_tck"] is not None:
            assert item["model"][0] == item["expect_tck"], \
                f"{name}: first issue at tCK {item['model'][0]}, expected {item['expect_tck']}"
        self.dut._log.info("%s: ok_ahead_o first permits tCK %d in cycle %d", name,
                           *item["ahead"])

    async def issue(self, sc, slot, cand, limit=400):
        """Issue a command in the first cycle the checker permits it; returns the cycle and
        tCK."""
        self.forced[sc, slot] = cand
        for _ in range(limit):
            await self.step()
            if (sc, slot) not in self.forced:
                return self.issued_at.pop((sc, slot))
        raise AssertionError(f"{cand} not permitted in {limit} cycles")

    def candidate(self):
        rng = self.rng
        roll = rng.random()
        if self.quiet:
            # Mostly rank-level commands, so that every bank is idle often
            cmd = rng.choice(("MPC", "MPC", "MPC", "MRW", "PDE", "PDX", "PDX", "PREAB", "PRESB",
                              "REFAB", "REFSB", "SRE", "SRX", "ACT"))
            return (cmd, rng.randrange(NUM_RANKS), rng.randrange(NUM_BG), rng.randrange(NUM_BA),
                    False)
        if rng.random() < 0.7:
            rank, bg, ba = rng.choice(self.focus)
        else:
            rank, bg, ba = rng.randrange(NUM_RANKS), rng.randrange(NUM_BG), rng.randrange(NUM_BA)
        ap = rng.random() < 0.3
        if roll < 0.30:
            cmd = "ACT"
        elif roll < 0.50:
            cmd = "RD"
        elif roll < 0.65:
            cmd = "WR"
        elif roll < 0.80:
            cmd = "PRE"
        elif roll < 0.83:
            cmd = "PREAB"
        elif roll < 0.86:
            cmd = "REFAB"
        elif roll < 0.88:
            cmd = "REFSB"
        elif roll < 0.95:
            cmd = "PRESB"
        else:
            cmd = rng.choice(("PDE", "PDX", "SRE", "SRX", "MRW", "MPC"))
        return (cmd, rank, bg, ba, ap)

    def _use_strict(self):
        """Commands must pass every limit the RTL may still be using: REFsb only to a rank
        in 2x mode all along, and the longest T_RFC of each rank."""
        window = self.cfg_history[-5:]
        strict = {name: max(limits[name] for limits, _ in window) for name in ALL_NAMES}
        ranks = [(sc, rank) for sc in range(NUM_SC) for rank in range(NUM_RANKS)]
        modes = tuple(tuple(all(seen[sc][rank] for _, seen in window) for rank in range(NUM_RANKS))
                      for sc in range(NUM_SC))
        rfc = {(sc, rank): max(rfc_of(limits, seen[sc][rank]) for limits, seen in window)
               for sc, rank in ranks}
        self._use_limits(strict, modes, rfc)

    def pick(self, sc, slot, chosen):
        tck = 4 * self.cycle + 2 * slot
        self._use_strict()
        tries = 12 if self.legal else 3
        for _ in range(tries):
            cand = self.candidate()
            if any(clash(prev, cand) for prev in self.prev[sc]) or clash(chosen, cand):
                continue
            cmd, rank, bg, ba, ap = cand
            if not self.legal:
                return cand
            if not self.model.violations(tck, sc, rank, cmd, bg, ba, ap):
                return cand
        return None

    def scripted(self, sc, slot, chosen):
        cand = self.forced[sc, slot]
        if any(clash(prev, cand) for prev in self.prev[sc]) or clash(chosen, cand):
            return None
        self._use_strict()
        cmd, rank, bg, ba, ap = cand
        if self.model.violations(4 * self.cycle + 2 * slot, sc, rank, cmd, bg, ba, ap):
            return None
        del self.forced[sc, slot]
        self.issued_at[sc, slot] = (self.cycle, 4 * self.cycle + 2 * slot)
        return cand

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.compare()
        self.dut.cfg_i.value = pack_cfg(self.limits, self.cfg_2x, self.prev_limits, self.window)
        self.dut.rank_2x_i.value = flat_modes(self.modes)
        self.cfg_history.append((self.in_force(), self.modes))
        flat = 0
        for sc in range(NUM_SC):
            chosen = [None, None]
            for slot in range(SLOTS):
                # ok_o of the first cycle out of reset permits nothing
                if (sc, slot) in self.forced:
                    if self.cycle >= 3:
                        chosen[slot] = self.scripted(sc, slot, chosen[0] if slot else None)
                elif self.random_stream and self.cycle >= 3 and self.rng.random() < 0.85:
                    chosen[slot] = self.pick(sc, slot, chosen[0] if slot else None)
                cand = chosen[slot]
                if cand is None:
                    continue
                cmd, rank, bg, ba, ap = cand
                tck = 4 * self.cycle + 2 * slot
                op = 0
                if cmd == "MPC":
                    op = MPC_ZQCAL_LATCH if self.zq_open[sc][rank] else MPC_ZQCAL_START
                    self.zq_open[sc][rank] = not self.zq_open[sc][rank]
                if self.legal:
                    self.model.command(tck, sc, rank, cmd, bg, ba, ap=ap, op=op)
                else:
                    self.model.record(tck, sc, rank, cmd, bg, ba, ap=ap, op=op)
                self.issued[cmd] = self.issued.get(cmd, 0) + 1
                flat |= pack_cmd(cmd, rank, bg, ba, ap, op) << ((sc * SLOTS + slot) * CMD_W)
            self.prev[sc] = chosen
        self.dut.cmd_i.value = flat
        self.cycle += 1

    async def run(self, cycles):
        assert cycles < ERROR_LIMIT_CYCLES
        for _ in range(cycles):
            await self.step()


def random_limits(rng, scale=1):
    """Short limits, related so that each one can be the only one that binds."""
    def pick(low, high):
        return rng.randrange(low * scale, high * scale)
    limits = {}
    limits["T_RRD_S"] = pick(4, 10)
    limits["T_RRD_L"] = limits["T_RRD_S"] + pick(0, 6)
    limits["T_FAW"] = 4 * limits["T_RRD_L"] + pick(2, 20)
    limits["T_RCD"] = pick(6, 30)
    limits["T_RP"] = pick(6, 30)
    limits["T_RAS"] = pick(10, 40)
    limits["T_RC"] = limits["T_RAS"] + limits["T_RP"] + pick(2, 12)
    limits["T_CCD_S"] = pick(4, 12)
    limits["T_CCD_L"] = limits["T_CCD_S"] + pick(0, 8)
    limits["T_CCD_L_WR"] = limits["T_CCD_L"] + pick(0, 20)
    limits["T_WTR_S"] = pick(4, 30)
    limits["T_WTR_L"] = limits["T_WTR_S"] + pick(0, 20)
    limits["T_RTP"] = pick(2, 20)
    limits["T_WR"] = pick(10, 40)
    limits["T_RTW"] = pick(4, 20)
    for name in ("T_RTR_RANK", "T_WTW_RANK", "T_WTR_RANK"):
        limits[name] = pick(4, 24)
    limits["T_PPD"] = pick(2, 14)
    limits["T_RFC1"] = pick(20, 100)
    limits["T_RFC2"] = pick(10, 60)
    limits["T_RFCSB"] = pick(20, 80)
    limits["T_RRD_SB"] = pick(4, 30)
    limits["T_XP"] = pick(4, 20)
    limits["T_CPDED"] = pick(4, 20)
    limits["T_XS"] = pick(20, 100)
    limits["T_MRD"] = pick(4, 30)
    limits["T_PD"] = pick(4, 30)
    limits["T_ZQCAL"] = pick(20, 100)
    limits["T_ZQLAT"] = pick(4, 30)
    return {name: min(value, 4095) for name, value in limits.items()}


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_limits_random(dut):
    """Random legal stream with the set A reset values."""
    bench = TimingBench(dut, SEEDS["reset_limits"], RESET_LIMITS)
    await bench.reset()
    await bench.run(1500)
    dut._log.info("issued %s, single-cause denials %s", bench.issued, bench.denials)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def small_limits_random(dut):
    """Random legal stream with short random limits, so that every constraint binds."""
    rng = random.Random(SEEDS["small_limits"])
    limits = random_limits(rng)
    bench = TimingBench(dut, SEEDS["small_limits"], limits)
    await bench.reset()
    await bench.run(1500)
    dut._log.info("limits %s", limits)
    dut._log.info("issued %s, single-cause denials %s", bench.issued, bench.denials)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def limit_changes(dut):
    """Limits change every few hundred cycles while the counters run."""
    rng = random.Random(SEEDS["limit_changes"])
    bench = TimingBench(dut, SEEDS["limit_changes"], random_limits(rng))
    await bench.reset()
    for _ in range(6):
        await bench.run(rng.randrange(150, 300))
        bench.set_limits(random_limits(rng, rng.choice((1, 2, 4))))
    await bench.run(200)
    dut._log.info("issued %s, look-ahead checks %s", bench.issued, bench.relations)
    check_relations(bench)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def swap_window(dut):
    """Timing-set swaps with the window open: every limit is the larger of the two sets,
    and the new set alone once the window closes. Each new set is longer in some limits
    and shorter in others."""
    rng = random.Random(SEEDS["limit_changes"] + 7)
    bench = TimingBench(dut, SEEDS["limit_changes"] + 7, random_limits(rng))
    await bench.reset()
    await bench.run(200)
    for _ in range(5):
        bench.swap(random_limits(rng, rng.choice((1, 2))))
        await bench.run(rng.randrange(60, 160))
        bench.window = False
        await bench.run(rng.randrange(60, 160))
    dut._log.info("issued %s, look-ahead checks %s", bench.issued, bench.relations)
    assert bench.relations["guarded"] > 0
    check_relations(bench)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def rank_commands_random(dut):
    """Mostly rank-level commands: MRW, ZQ calibration start and latch, power-down with its
    shortest time, PREsb, and the refresh mode of each rank drawn on its own every 40 to 300
    cycles, with cfg_i's ref_2x drawn apart from them."""
    rng = random.Random(SEEDS["refresh_2x"] + 3)
    bench = TimingBench(dut, SEEDS["refresh_2x"] + 3, random_limits(rng), modes=True)
    bench.quiet = True
    await bench.reset()
    for _ in range(8):
        bench.set_modes([[rng.random() < 0.7 for _ in range(NUM_RANKS)] for _ in range(NUM_SC)])
        bench.cfg_2x = rng.random() < 0.5
        await bench.run(rng.randrange(40, 300))
    dut._log.info("issued %s, single-cause denials %s", bench.issued, bench.denials)
    assert bench.issued.get("MPC", 0) > 10 and bench.issued.get("MRW", 0) > 3


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def refresh_2x_random(dut):
    """2x refresh mode: same-bank refresh permitted and T_RFC2 in use."""
    rng = random.Random(SEEDS["refresh_2x"])
    limits = random_limits(rng)
    bench = TimingBench(dut, SEEDS["refresh_2x"], limits, modes=True)
    await bench.reset()
    await bench.run(1200)
    dut._log.info("issued %s, single-cause denials %s", bench.issued, bench.denials)
    assert bench.issued.get("REFSB", 0) > 0


@cocotb.test()
async def constraint_coverage(dut):
    """Every constraint was, at some point of the earlier tests, the only reason for a 0."""
    del dut
    missing = [key for key in CONSTRAINT_KEYS if not DENIALS.get(key)]
    assert not missing, f"never the only cause of a denial: {missing}"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def illegal_random(dut):
    """Random stream that ignores ok_o; ok_o must still follow the model."""
    rng = random.Random(SEEDS["illegal"])
    bench = TimingBench(dut, SEEDS["illegal"], random_limits(rng), modes=True, legal=False)
    await bench.reset()
    await bench.run(1200)
    dut._log.info("issued %s", bench.issued)


def even(tck):
    return tck + (tck & 1)


async def directed_bench(dut, limits, modes=False):
    """Bench that issues only the commands a test asks for, on sub-channel 0."""
    bench = TimingBench(dut, 1, limits, modes=modes)
    bench.random_stream = False
    await bench.reset()
    await bench.run(4)
    return bench


def check_relations(bench, quiet=100):
    """The comparison of ok_ahead_o with the next ok_o was made often enough."""
    assert bench.relations["equal"] > quiet and bench.relations["commands"] > 0, bench.relations


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ahead_rd_after_act(dut):
    """RD after its ACT: ok_ahead_o permits it first for the slot that T_RCD allows."""
    bench = await directed_bench(dut, RESET_LIMITS)
    bank = (0, 1, 2)
    cycle, tck = await bench.issue(0, 1, ("ACT", *bank, False))
    item = bench.watch("T_RCD", 0, "rd", bank, cycle + 1, even(tck + RESET_LIMITS["T_RCD"]))
    await bench.settle(item)
    check_relations(bench, 20)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ahead_rd_after_wr(dut):
    """RD after a WR to the same bank group, another group and the other rank, each limit
    with its own length."""
    limits = dict(RESET_LIMITS, T_WTR_L=64, T_WTR_S=46, T_WTR_RANK=30)
    bench = await directed_bench(dut, limits)
    same, group, rank = (0, 1, 2), (0, 3, 0), (1, 2, 1)
    for bank in (same, group, rank):
        await bench.issue(0, 0, ("ACT", *bank, False))
    await bench.run(40)
    cycle, tck = await bench.issue(0, 0, ("WR", *same, False))
    items = [bench.watch("T_WTR_L", 0, "rd", same, cycle + 1, even(tck + limits["T_WTR_L"])),
             bench.watch("T_WTR_S", 0, "rd", group, cycle + 1, even(tck + limits["T_WTR_S"])),
             bench.watch("T_WTR_RANK", 0, "rd", rank, cycle + 1,
                         even(tck + limits["T_WTR_RANK"]))]
    for item in items:
        await bench.settle(item)
    check_relations(bench, 20)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ahead_wr_after_rd(dut):
    """WR after a RD of another bank group, held by T_RTW alone."""
    limits = dict(RESET_LIMITS, T_RTW=30)
    bench = await directed_bench(dut, limits)
    first, second = (0, 1, 2), (0, 3, 0)
    for bank in (first, second):
        await bench.issue(0, 0, ("ACT", *bank, False))
    await bench.run(40)
    cycle, tck = await bench.issue(0, 1, ("RD", *first, False))
    item = bench.watch("T_RTW", 0, "wr", second, cycle + 1, even(tck + limits["T_RTW"]))
    await bench.settle(item)
    check_relations(bench, 20)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ahead_after_pdx(dut):
    """First ACT after power-down exit, held by T_XP."""
    limits = dict(RESET_LIMITS, T_PD=10)
    bench = await directed_bench(dut, limits)
    await bench.issue(0, 0, ("PDE", 0, 0, 0, False))
    cycle, tck = await bench.issue(0, 0, ("PDX", 0, 0, 0, False))
    item = bench.watch("T_XP", 0, "act", (0, 4, 1), cycle + 1, even(tck + limits["T_XP"]))
    await bench.settle(item)
    check_relations(bench, 20)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ahead_after_refab(dut):
    """First ACT after REFab, held by T_RFC1."""
    bench = await directed_bench(dut, RESET_LIMITS)
    cycle, tck = await bench.issue(0, 1, ("REFAB", 1, 0, 0, False))
    item = bench.watch("T_RFC", 0, "act", (1, 6, 3), cycle + 1,
                       even(tck + RESET_LIMITS["T_RFC1"]))
    await bench.settle(item)
    check_relations(bench, 20)


def ref_sb_bits(bench, sc, rank):
    """The ref_sb bits of a rank in both slots of the ok_o seen last."""
    return [bench.last["ok"][sc, slot]["ref_sb"] >> (rank * NUM_BA) & ((1 << NUM_BA) - 1)
            for slot in range(SLOTS)]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def rank_modes(dut):
    """The two ranks of sub-channel 0 in different refresh modes, and the other way round on
    sub-channel 1. After a REFab to each rank of sub-channel 0 the first ACT is T_RFC1 later on
    the 1x rank and T_RFC2 later on the 2x rank, and REFsb is permitted to the 2x rank alone.
    Then the modes swap while the T_RFC of a new REFab to each rank runs, and the bound of the
    rank's new mode applies from that REFab: T_RFC1 for the rank that left 2x mode, T_RFC2
    for the one that entered it."""
    limits = dict(RESET_LIMITS)
    bench = await directed_bench(dut, limits, modes=[[False, True], [True, False]])
    await bench.run(4)
    assert ref_sb_bits(bench, 0, 0) == [0, 0] and ref_sb_bits(bench, 0, 1) == [15, 15], \
        f"ref_sb of the 1x rank {ref_sb_bits(bench, 0, 0)}, of the 2x rank {ref_sb_bits(bench, 0, 1)}"
    assert ref_sb_bits(bench, 1, 0) == [15, 15] and ref_sb_bits(bench, 1, 1) == [0, 0]

    # Each rank timed by its own mode
    cycle0, tck0 = await bench.issue(0, 0, ("REFAB", 0, 0, 0, False))
    cycle1, tck1 = await bench.issue(0, 1, ("REFAB", 1, 0, 0, False))
    items = [bench.watch("T_RFC2 of the 2x rank", 0, "act", (1, 6, 3), cycle1 + 1,
                         even(tck1 + limits["T_RFC2"])),
             bench.watch("REFsb of the 2x rank", 0, "ref_sb", (1, 0, 2), cycle1 + 1,
                         even(tck1 + limits["T_RFC2"])),
             bench.watch("T_RFC1 of the 1x rank", 0, "act", (0, 2, 1), cycle0 + 1,
                         even(tck0 + limits["T_RFC1"]))]
    for item in items:
        await bench.settle(item)
    assert ref_sb_bits(bench, 0, 0) == [0, 0], "REFsb permitted to the rank in 1x mode"

    # The modes swap while T_RFC runs
    await bench.run(10)
    cycle0, tck0 = await bench.issue(0, 0, ("REFAB", 0, 0, 0, False))
    cycle1, tck1 = await bench.issue(0, 1, ("REFAB", 1, 0, 0, False))
    await bench.run(10)
    bench.set_modes([[True, False], [False, True]])
    items = [bench.watch("T_RFC2 after entering 2x mode", 0, "act", (0, 2, 1), cycle0 + 1,
                         even(tck0 + limits["T_RFC2"])),
             bench.watch("REFsb after entering 2x mode", 0, "ref_sb", (0, 0, 1), cycle0 + 1,
                         even(tck0 + limits["T_RFC2"])),
             bench.watch("T_RFC1 after leaving 2x mode", 0, "act", (1, 6, 3), cycle1 + 1,
                         even(tck1 + limits["T_RFC1"]))]
    for item in items:
        await bench.settle(item)
    assert ref_sb_bits(bench, 0, 1) == [0, 0], "REFsb permitted to the rank that left 2x mode"
    assert ref_sb_bits(bench, 1, 0) == [0, 0] and ref_sb_bits(bench, 1, 1) == [15, 15]
    assert bench.relations["guarded"] > 0, bench.relations
    check_relations(bench, 20)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ahead_set_swap(dut):
    """Timing-set swaps with a RD waiting on T_RCD: a longer set applies at once to an ACT
    issued before it, a shorter one only once the window has closed."""
    short = dict(POWER_RESET, **RESET_LIMITS)
    short["T_RCD"] = 40
    long = dict(short, T_RCD=80)
    bench = await directed_bench(dut, short)

    # Longer set while the RD waits
    bank = (0, 1, 2)
    cycle, tck = await bench.issue(0, 0, ("ACT", *bank, False))
    await bench.run(2)
    bench.swap(long)
    item = bench.watch("T_RCD lengthened", 0, "rd", bank, cycle + 1, even(tck + 80))
    await bench.settle(item)
    await bench.run(20)
    bench.window = False
    await bench.run(20)

    # Shorter set, the larger limit holds while the window is open
    bench.swap(short)
    await bench.run(4)
    bank = (0, 3, 0)
    cycle, tck = await bench.issue(0, 1, ("ACT", *bank, False))
    item = bench.watch("T_RCD window", 0, "rd", bank, cycle + 1, even(tck + 80))
    await bench.settle(item)
    bench.window = False
    await bench.run(4)

    # Window closed, the new set alone
    bank = (1, 5, 1)
    cycle, tck = await bench.issue(0, 0, ("ACT", *bank, False))
    item = bench.watch("T_RCD closed", 0, "rd", bank, cycle + 1, even(tck + 40))
    await bench.settle(item)

    # Window closed with a RD waiting. The shorter limit has passed, so ok_o permits the RD
    # for the cycle after its limits change (3 cycles after cfg_i), and the look-ahead, which
    # permits nothing for one cycle, one cycle later.
    bench.swap(long)
    await bench.run(10)
    bench.swap(short)
    await bench.run(4)
    bank = (1, 7, 3)
    cycle, tck = await bench.issue(0, 0, ("ACT", *bank, False))
    await bench.run(8)
    bench.window = False
    item = bench.watch("T_RCD window closed while waiting", 0, "rd", bank, cycle + 1,
                       4 * (bench.cycle + 5))
    await bench.settle(item, ok_lead=1)
    assert bench.relations["guarded"] > 0, bench.relations
    check_relations(bench, 20)


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def denied_command_flagged(dut):
    """An ACT to an open bank trips the issue assertion."""
    bench = TimingBench(dut, 1, RESET_LIMITS)
    await bench.reset()
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    dut.cmd_i.value = pack_cmd("ACT", 0, 1, 2)
    for _ in range(60):
        await FallingEdge(dut.clk_i)
        dut.cmd_i.value = 0
    dut.cmd_i.value = pack_cmd("ACT", 0, 1, 2)
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        dut.cmd_i.value = 0


async def await_permit(dut, field, target, slot, limit=400):
    """Wait for the ok_o bit of a bank, then one cycle more so that the command
    driven next is checked against the ok_o just seen."""
    rank, bg, ba = target
    index = rank * 32 + bg * NUM_BA + ba
    for _ in range(limit):
        await FallingEdge(dut.clk_i)
        if unpack_ok(dut.ok_o.value.to_unsigned(), 0, slot)[field] >> index & 1:
            await FallingEdge(dut.clk_i)
            return
    raise AssertionError(f"{field} to {target} not permitted in {limit} cycles")


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def column_pair_flagged(dut):
    """Two RD in one cycle, each permitted by ok_o, trip the same-cycle assertion."""
    bench = TimingBench(dut, 1, RESET_LIMITS)
    await bench.reset()
    first, second = (0, 1, 2), (0, 3, 0)
    for target in (first, second):
        await await_permit(dut, "act", target, 0)
        dut.cmd_i.value = pack_cmd("ACT", *target)
        await FallingEdge(dut.clk_i)
        dut.cmd_i.value = 0
    await await_permit(dut, "rd", first, 0)
    await await_permit(dut, "rd", second, 1)
    await await_permit(dut, "rd", first, 0)
    dut.cmd_i.value = pack_cmd("RD", *second) << CMD_W | pack_cmd("RD", *first)
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        dut.cmd_i.value = 0


TESTS_WITH_ASSERTIONS = ["reset_limits_random", "small_limits_random", "limit_changes", "swap_window",
                         "refresh_2x_random", "rank_commands_random", "constraint_coverage"]
AHEAD_TESTS = ["ahead_rd_after_act", "ahead_rd_after_wr", "ahead_wr_after_rd", "ahead_after_pdx",
               "ahead_after_refab", "ahead_set_swap"]


def test_timing(capfd):
    run_sim(name="unit_timing", toplevel="lmb_timing", test_module="test_timing",
            test_dir=Path(__file__).parent, filelists=["timing.f"],
            testcase=TESTS_WITH_ASSERTIONS)
    # The negative test shares the build, so it runs here rather than in a parallel worker
    capfd.readouterr()
    with pytest.raises((AssertionError, RuntimeError)):
        run_sim(name="unit_timing", toplevel="lmb_timing", test_module="test_timing",
                test_dir=Path(__file__).parent, filelists=["timing.f"],
                testcase="denied_command_flagged")
    out = capfd.readouterr()
    assert "IssueSlot0Permitted" in out.out + out.err


def test_timing_ahead():
    run_sim(name="unit_timing", toplevel="lmb_timing", test_module="test_timing",
            test_dir=Path(__file__).parent, filelists=["timing.f"], testcase=AHEAD_TESTS)


def test_timing_rank_modes():
    run_sim(name="unit_timing", toplevel="lmb_timing", test_module="test_timing",
            test_dir=Path(__file__).parent, filelists=["timing.f"], testcase="rank_modes")


def test_timing_illegal_stream():
    # The issue assertions would stop this run at the first denied command, so it is
    # built without them
    run_sim(name="unit_timing_noassert", toplevel="lmb_timing", test_module="test_timing",
            test_dir=Path(__file__).parent, filelists=["timing.f"],
            defines={"SYNTHESIS": 1}, testcase="illegal_random")


def test_timing_column_pair(capfd):
    capfd.readouterr()
    with pytest.raises((AssertionError, RuntimeError)):
        run_sim(name="unit_timing", toplevel="lmb_timing", test_module="test_timing",
                test_dir=Path(__file__).parent, filelists=["timing.f"],
                testcase="column_pair_flagged")
    out = capfd.readouterr()
    assert "IssueSameCycle" in out.out + out.err
