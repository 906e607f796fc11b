"""Unit tests of lmb_refresh with a scheduler stand-in.

The stand-in keeps banks open with ACTs to ranks and bank indexes that are not held, grants
the offered maintenance command in a free slot when its permission is set (sometimes later,
as a busy scheduler would), and reports bank state and busy ranks back. Every command goes
through the DDR5 checker of dv/common, and a refresh model written from the specification
counts the refresh debt of every rank and bank index at tCK precision, with the stagger of
the ranks, same-bank refresh, mode changes and the self-refresh rules."""

import json
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import lmb_layout as L
from ddr5_timing import MPC_ZQCAL_LATCH, MPC_ZQCAL_START, RESET_LIMITS, Ddr5TimingChecker
from lmb_runner import ROOT, run_sim

NUM_SC, NUM_RANKS, NUM_BG, NUM_BA, SLOTS = 2, 2, 8, 4, 2
SEEDS = json.loads((ROOT / "dv" / "tests" / "cases" / "refresh_seeds.json").read_text())
CMD_W = L.width(L.DRAM_CMD)
OK_W = L.width(L.TIMING_OK)
MAINT_W = L.width(L.MAINT_REQ)
STAT_W = L.width(L.SCHED_STAT)
# Short timing so that refreshes come often
LIMITS = {"T_RFC1": 60, "T_RFC2": 40, "T_RFCSB": 24, "T_RRD_SB": 8, "T_XS": 70, "T_RP": 12,
          "T_RAS": 20, "T_RC": 34, "T_RCD": 10, "T_FAW": 16, "T_RRD_S": 4, "T_RRD_L": 6,
          "T_MRD": 12, "T_XP": 10, "T_CPDED": 6}
POWER = {"T_PD": 14, "T_ZQCAL": 90, "T_ZQLAT": 20}
# Reset timing set, where T_RFC1 takes half of a 2x interval of about 1,300 tCK
RESET_TIMING = dict(RESET_LIMITS)
OK_FIELDS = {"PREAB": "pre_ab", "REFAB": "ref_ab", "SRE": "sre", "SRX": "srx", "PDE": "pde",
             "PDX": "pdx", "MRW": "mrw", "MPC": "mpc"}
MR4_2X = 1 << 4


class RefreshModel:
    """Refresh debt per sub-channel, rank and bank index, as the specification counts it.

    Rank r of a sub-channel falls due at start + interval + r * (interval // 2) and every
    interval after that, and one new interval after the first tCK of the cycle of an MRW
    that changes its mode. A due point in a cycle strictly between the cycle of a rank's SRE
    and the cycle of its SRX is not counted. REFab pays every index of its rank and REFsb its
    own index, except the refreshes that pay nothing (after an SRX, and the extra refreshes of a
    mode change)."""

    def __init__(self, t_refi, postpone, pullin):
        self.t_refi, self.postpone, self.pullin = t_refi, postpone, pullin
        self.segments = {}
        self.paid = {}
        self.frozen = {}

    def enable(self, tck, mode_2x):
        interval = self.t_refi // 2 if mode_2x else self.t_refi
        for sc in range(NUM_SC):
            for rank in range(NUM_RANKS):
                key = (sc, rank)
                self.segments[key] = (tck + interval + rank * (interval // 2), interval)
                self.paid[key] = [0] * NUM_BA
                self.frozen[key] = []

    def disable(self):
        self.segments = {}

    def new_mode(self, sc, rank, cycle, mode_2x):
        """A mode write: a debt of at most 0 restarts at 0, a positive one counts twice in
        2x mode and half, rounded up, in 1x mode."""
        key = (sc, rank)
        carried = []
        for ba in range(NUM_BA):
            debt = self.debt(sc, rank, ba, 4 * cycle)
            carried.append(0 if debt <= 0 else 2 * debt if mode_2x else (debt + 1) // 2)
        interval = self.t_refi // 2 if mode_2x else self.t_refi
        self.segments[key] = (4 * cycle + interval, interval)
        self.paid[key] = [-debt for debt in carried]
        self.frozen[key] = []

    def debt(self, sc, rank, ba, tck):
        key = (sc, rank)
        if key not in self.segments:
            return 0
        first, interval = self.segments[key]
        count = 0
        for point in range(first, tck + 1, interval):
            if not any(low <= point and (high is None or point < high)
                       for low, high in self.frozen[key]):
                count += 1
        return count - self.paid[key][ba]

    def debts(self, sc, rank, tck):
        return [self.debt(sc, rank, ba, tck) for ba in range(NUM_BA)]

    def sleep(self, sc, rank, sre_cycle):
        if (sc, rank) in self.frozen:
            self.frozen[(sc, rank)].append([4 * (sre_cycle + 1), None])

    def wake(self, sc, rank, srx_cycle):
        if (sc, rank) in self.frozen and self.frozen[(sc, rank)]:
            self.frozen[(sc, rank)][-1][1] = 4 * srx_cycle


class StandIn:
    """Scheduler stand-in and checks for both sub-channels."""

    def __init__(self, dut, seed, t_refi, postpone, pullin, mode_2x=False, same_bank=False,
                 limits=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.settings = dict(t_refi=t_refi, postpone=postpone, pullin=pullin, mode_2x=mode_2x,
                             same_bank=same_bank)
        self.power = {"pd_en": 0, "pd_idle": 0, "sr_en": 0, "sr_idle": 0, "t_pd": POWER["T_PD"],
                      "zq_en": 0, "zq_interval": 0, "t_zqcal": POWER["T_ZQCAL"],
                      "t_zqlat": POWER["T_ZQLAT"]}
        self.scrub_rate, self.capacity = 0, 1
        self.cl = 0
        self.read_rate = 0.0  # share of the stand-in's commands to open banks that are RDs
        self.write_rate = 0.0  # and WRs
        self.t_wr = 0  # T_WR of the unit's timing set, which the PDE rule reads
        self.last_read = {}  # tCK of the latest RD per (sc, rank)
        self.last_write = {}
        self.pde_after_read = []  # tCK from the latest RD of the rank to each PDE
        self.pde_after_write = []
        self.model = RefreshModel(t_refi, postpone, pullin)
        self.checker = Ddr5TimingChecker(limits or LIMITS, {"MODE_2X": int(mode_2x),
                                                  "SAME_BANK": int(mode_2x and same_bank),
                                                  "POSTPONE": postpone, "PULLIN": pullin,
                                                  "REF_TREFI": t_refi}, power=POWER)
        self.rank_mode = {(sc, r): int(mode_2x) for sc in range(NUM_SC) for r in range(NUM_RANKS)}
        # Mode of the last MRW of MR4 per rank, which rank_2x_o shows from the cycle of the MRW
        self.written = {key: 0 for key in self.rank_mode}
        self.cycle = 0
        self.traffic = False
        self.setup = False
        self.retired = 0
        self.busy = [[True, True] for _ in range(NUM_SC)]
        # busy as driven in the previous cycle, on which a hold of this cycle was decided
        self.busy_driven = [row[:] for row in self.busy]
        self.busy_before = [row[:] for row in self.busy]
        self.grant_rate = 1.0
        self.act_rate = 0.3
        self.scrub_ready_rate = 0.0
        self.scrub_addrs = []
        self.cmd_now = [[None, None] for _ in range(NUM_SC)]
        self.issued = {}
        self.holds = [[False, False] for _ in range(NUM_SC)]
        self.hold_starts = []
        self.asleep = set()
        self.powered_down = set()
        self.out_seen = set()
        self.after_srx = {}
        self.exiting = set()  # (sc, rank) from its SRX to its exit refresh
        self.offered = {}  # (sc, rank) -> command of its latest offer
        self.parity = {(sc, r): [0] * NUM_BA for sc in range(NUM_SC) for r in range(NUM_RANKS)}
        self.log = []
        # POSTPONE in force per index after a commit lowered it, and how far a debt went above
        # the new POSTPONE + 1 meanwhile
        self.postpone_held = {}
        self.peak_over = {}
        # tCK at which the debt of a rank changing mode was first at most 0 at every index
        self.paid_down = {}
        # Last cycle in which an MRW of the mode before a commit may still issue
        self.old_mode_until = -1
        self.offer_now = [None] * NUM_SC

    # Settings
    def cfg(self):
        s = self.settings
        sc_cfg = {"ref_2x": int(s["mode_2x"]), "ref_sb": int(s["same_bank"]),
                  "ref_postpone": s["postpone"], "ref_pullin": s["pullin"], "t_refi": s["t_refi"],
                  "timing": {"t_wr": self.t_wr}, "timing_prev": {"t_wr": self.t_wr}}
        return L.pack(L.MEM_CFG, {"retired": self.retired, "scrub_rate": self.scrub_rate,
                                  "capacity": self.capacity, "power": self.power, "cl": self.cl,
                                  "sc": [sc_cfg] * NUM_SC})

    def apply(self):
        self.dut.cfg_i.value = self.cfg()

    def same_bank(self, sc, rank):
        return self.settings["same_bank"] and self.settings["mode_2x"] and \
            self.rank_mode[(sc, rank)]

    async def reset(self):
        dut = self.dut
        dut.traffic_en_i.value = 0
        dut.setup_i.value = 0
        self.apply()
        dut.stat_i.value = 0
        dut.timing_ok_i.value = 0
        dut.cmd_i.value = 0
        dut.scrub_ready_i.value = 0
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 1818, unit="ps").start())
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self._run())

    def enable(self, on=True, after_setup=False):
        """traffic_en_i from the next cycle on. After a rank setup the retired ranks stay in
        self-refresh; after a restart of traffic every rank is active again."""
        self.traffic = on
        self.dut.traffic_en_i.value = int(on)
        if on:
            start = 4 * (self.cycle + 1)
            self.model.enable(start, self.settings["mode_2x"])
            if after_setup:
                for key in self.asleep:
                    self.model.frozen[key].append([start, None])
                return
            for sc_ranks in self.checker.ranks:
                for state in sc_ranks:
                    state.power = "active"
            self.asleep = set()
            self.powered_down = set()
        else:
            self.model.disable()
            # The DRAM is initialized again, so the 2x counts restart
            self.parity = {key: [0] * NUM_BA for key in self.parity}
            self.paid_down = {}

    # Per cycle, at the falling edge
    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self._check_refresh_rule()
            self._drive_stat_and_ok()
            await Timer(1, unit="ps")
            maint = L.split(dut.maint_o.value.to_unsigned(), MAINT_W, NUM_SC)
            self._check_rank_stat(L.unpack(L.RANK_STAT, dut.rank_stat_o.value.to_unsigned()))
            self._check_rank_modes(dut.rank_2x_o.value.to_unsigned())
            self._scrub()
            grant = 0
            cmd_next = [[None, None] for _ in range(NUM_SC)]
            for sc in range(NUM_SC):
                offer = L.unpack(L.MAINT_REQ, maint[sc])
                self._watch_holds(sc, offer)
                if self._grant(sc, offer, cmd_next[sc]):
                    grant |= 1 << sc
                self._traffic(sc, offer, cmd_next[sc])
                for slot in range(SLOTS):
                    cmd = cmd_next[sc][slot]
                    if cmd is None:
                        continue
                    name = L.CMD_NAMES[cmd["cmd"]]
                    self.checker.command(4 * (self.cycle + 1) + 2 * slot, sc, cmd["rank"], name,
                                         cmd.get("bg", 0), cmd.get("ba", 0), op=cmd.get("op", 0))
                    if cmd.get("maint"):
                        self._issued(sc, cmd, name)
            stat_words = L.split(dut.stat_i.value.to_unsigned(), STAT_W, NUM_SC)
            flat_stat = 0
            for sc in range(NUM_SC):
                word = stat_words[sc] | (grant >> sc & 1) << (STAT_W - 1)
                flat_stat |= word << (sc * STAT_W)
            dut.stat_i.value = flat_stat
            await RisingEdge(dut.clk_i)
            self.cmd_now = cmd_next
            flat = 0
            for sc in range(NUM_SC):
                for slot in range(SLOTS):
                    cmd = cmd_next[sc][slot]
                    if cmd is not None:
                        fields = {k: v for k, v in cmd.items() if k != "maint"}
                        flat |= L.pack(L.DRAM_CMD, fields) << ((sc * SLOTS + slot) * CMD_W)
            await Timer(1, unit="ps")
            dut.cmd_i.value = flat

    def _drive_stat_and_ok(self):
        self.busy_before = self.busy_driven
        self.busy_driven = [row[:] for row in self.busy]
        tck_next = 4 * (self.cycle + 1)
        flat_ok = 0
        flat_stat = 0
        for sc in range(NUM_SC):
            for slot in range(SLOTS):
                tck = tck_next + 2 * slot
                fields = {name: 0 for name in OK_FIELDS.values()}
                fields["ref_sb"] = fields["pre_sb"] = 0
                for rank in range(NUM_RANKS):
                    for cmd, name in OK_FIELDS.items():
                        if not self.checker.violations(tck, sc, rank, cmd):
                            fields[name] |= 1 << rank
                    for ba in range(NUM_BA):
                        bit = 1 << (rank * NUM_BA + ba)
                        if not self.checker.violations(tck, sc, rank, "REFSB", 0, ba):
                            fields["ref_sb"] |= bit
                        if not self.checker.violations(tck, sc, rank, "PRESB", 0, ba):
                            fields["pre_sb"] |= bit
                flat_ok |= L.pack(L.TIMING_OK, fields) << ((sc * SLOTS + slot) * OK_W)
            bank_open = 0
            for rank in range(NUM_RANKS):
                for bg in range(NUM_BG):
                    for ba in range(NUM_BA):
                        if self.checker.ranks[sc][rank].banks[bg][ba].open:
                            bank_open |= 1 << (rank * 32 + bg * NUM_BA + ba)
            busy = sum(int(self.busy[sc][rank]) << rank for rank in range(NUM_RANKS))
            flat_stat |= L.pack(L.SCHED_STAT, {"rank_busy": busy, "bank_open": bank_open}) \
                << (sc * STAT_W)
        self.dut.timing_ok_i.value = flat_ok
        self.dut.stat_i.value = flat_stat

    def _watch_holds(self, sc, offer):
        for rank in range(NUM_RANKS):
            held = bool(offer["rank_hold"] >> rank & 1)
            if held and not self.holds[sc][rank] and self.traffic:
                debt = max(self.model.debts(sc, rank, 4 * self.cycle - 1))
                self.hold_starts.append((sc, rank, self.cycle, debt, self.busy_before[sc][rank],
                                         bool(self.retired >> (2 * sc + rank) & 1)))
            self.holds[sc][rank] = held
        self.offer_now[sc] = None
        if offer["valid"]:
            cmd = offer["cmd"]
            name = L.CMD_NAMES[cmd["cmd"]]
            self.offer_now[sc] = name
            held = offer["rank_hold"] >> cmd["rank"] & 1
            self.offered[(sc, cmd["rank"])] = name
            if name in ("PRESB", "REFSB") and not held:
                assert offer["bank_hold"] >> (cmd["rank"] * NUM_BA + cmd["ba"]) & 1, \
                    f"cycle {self.cycle} sc{sc}: {name} offered without holding its index"
            elif name not in ("PRESB", "REFSB"):
                assert held, f"cycle {self.cycle} sc{sc}: {name} to rank {cmd['rank']} without hold"

    def _rank_in_use(self, sc, rank, chosen):
        used = [c for c in self.cmd_now[sc] + chosen if c is not None]
        return any(c["rank"] == rank for c in used)

    def _grant(self, sc, offer, chosen):
        if not offer["valid"] or not (self.traffic or self.setup):
            return False
        cmd = offer["cmd"]
        name = L.CMD_NAMES[cmd["cmd"]]
        if self._rank_in_use(sc, cmd["rank"], chosen) or self.rng.random() > self.grant_rate:
            return False
        for slot in range(SLOTS):
            if offer["ok"] >> slot & 1:
                tck = 4 * (self.cycle + 1) + 2 * slot
                errors = self.checker.violations(tck, sc, cmd["rank"], name, 0, cmd["ba"],
                                                 op=cmd["op"])
                assert not errors, f"cycle {self.cycle} sc{sc}: {name} offered as permitted: {errors}"
                chosen[slot] = dict(cmd, maint=True)
                return True
        return False

    def _issued(self, sc, cmd, name):
        rank = cmd["rank"]
        key = (sc, rank)
        cycle = self.cycle + 1
        self.issued[name] = self.issued.get(name, 0) + 1
        self.log.append((cycle, sc, rank, name, cmd["ba"], cmd["op"]))
        if key in self.after_srx:
            self.after_srx[key].append(name)
        changing = self.rank_mode[key] != int(self.settings["mode_2x"])
        tck = 4 * cycle
        if name == "SRE":
            assert not any(self.model.debt(sc, rank, ba, tck) > self.settings["postpone"] + 1
                           for ba in range(NUM_BA))
            self.model.sleep(sc, rank, cycle)
            self.asleep.add(key)
        elif name == "SRX":
            self.model.wake(sc, rank, cycle)
            self.asleep.discard(key)
            self.after_srx[key] = []
            self.exiting.add(key)
        elif name == "PDE":
            self.powered_down.add(key)
            if key in self.last_read:
                self.pde_after_read.append(tck - self.last_read[key])
            if key in self.last_write:
                self.pde_after_write.append(tck - self.last_write[key])
        elif name == "PDX":
            self.powered_down.discard(key)
        elif name == "MRW":
            assert cmd["op"] >> 8 == 4, f"MRW to MR{cmd['op'] >> 8}"
            mode = int(bool(cmd["op"] & MR4_2X))
            assert cmd["op"] & 0xFF & ~MR4_2X == 0, f"MR4 operand {cmd['op'] & 0xFF:#x}"
            assert mode == int(self.settings["mode_2x"]) or cycle <= self.old_mode_until, \
                "MRW of the wrong refresh mode"
            if self.traffic:
                debts = self.model.debts(sc, rank, tck + 3)
                exiting = key in self.exiting
                # Leaving 2x mode, a due point after the debt was paid down is carried over
                carried = self.rank_mode[key] == 1 and mode == 0 and key in self.paid_down
                assert exiting or mode != self.rank_mode[key] or max(debts) <= 0, \
                    f"sc{sc} rank{rank}: MRW kept mode {mode} with debts {debts}"
                assert exiting or carried or max(debts) <= 0, \
                    f"sc{sc} rank{rank}: mode written with debt {debts}"
                # Pairing of the 2x counts, also for a rank that slept through the change
                if self.rank_mode[key] and not mode and not self.setup:
                    assert not any(self.parity[key]), \
                        f"sc{sc} rank{rank}: 2x mode left with odd refresh counts {self.parity[key]}"
                self.model.new_mode(sc, rank, cycle, mode)
            self.rank_mode[key] = mode
            self.written[key] = mode
            self.parity[key] = [0] * NUM_BA
            self.paid_down.pop(key, None)
        elif name in ("REFAB", "REFSB"):
            assert key not in self.asleep, f"{name} to a rank in self-refresh"
            indexes = range(NUM_BA) if name == "REFAB" else [cmd["ba"]]
            if name == "REFSB":
                assert self.rank_mode[key], "REFsb in 1x mode"
            # From the SRX on, the refreshes pay nothing up to the exit refresh, which is the
            # first REFab in the committed mode
            exit_refresh = key in self.exiting
            if exit_refresh and name == "REFAB" and not changing:
                self.exiting.discard(key)
            debts = self.model.debts(sc, rank, tck)
            # Out of 2x mode, a REFab pays while some index owes and none is at the pull-in
            # limit, and a REFsb while its own index owes. Otherwise a refresh for indexes
            # whose 2x counts are all odd is an extra one that pays nothing. Anything else
            # pays, such as an early refresh of an idle rank that was under way when the
            # change came.
            if name == "REFAB":
                settles = max(debts) >= 1 and min(debts) > -self.settings["pullin"]
            else:
                settles = debts[cmd["ba"]] >= 1
            odd = [self.parity[key][ba] for ba in indexes]
            extra = changing and self.rank_mode[key] and not settles and all(odd)
            if self.rank_mode[key]:
                for ba in indexes:
                    self.parity[key][ba] ^= 1
            if not exit_refresh and not extra:
                for ba in indexes:
                    self.model.paid[key][ba] += 1
                floor = -self.settings["pullin"]
                debts = self.model.debts(sc, rank, tck)
                assert min(debts) >= floor, f"sc{sc} rank{rank}: {name} at debts {debts}, below {floor}"
            if changing and not exit_refresh and max(debts) <= 0:
                self.paid_down.setdefault(key, tck)

    def _traffic(self, sc, offer, chosen):
        """An ACT or PRE of the stand-in in a free slot, to a bank that is not held."""
        if not self.traffic or self.rng.random() > self.act_rate:
            return
        free = [slot for slot in range(SLOTS) if chosen[slot] is None]
        if not free:
            return
        rank = self.rng.randrange(NUM_RANKS)
        key = (sc, rank)
        if (offer["rank_hold"] >> rank & 1) or key in self.asleep or key in self.powered_down:
            return
        if not self.busy[sc][rank] or self._rank_in_use(sc, rank, chosen):
            return
        bg, ba = self.rng.randrange(NUM_BG), self.rng.randrange(NUM_BA)
        if offer["bank_hold"] >> (rank * NUM_BA + ba) & 1:
            return
        bank = self.checker.ranks[sc][rank].banks[bg][ba]
        name = "PRE" if bank.open else "ACT"
        if bank.open:
            draw = self.rng.random()
            if draw < self.read_rate:
                name = "RD"
            elif draw < self.read_rate + self.write_rate:
                name = "WR"
        slot = free[0]
        tck = 4 * (self.cycle + 1) + 2 * slot
        if self.checker.violations(tck, sc, rank, name, bg, ba):
            return
        chosen[slot] = {"cmd": L.CMD_CODES[name], "rank": rank, "bg": bg, "ba": ba}
        if name == "RD":
            self.last_read[key] = tck
        if name == "WR":
            self.last_write[key] = tck

    def _scrub(self):
        valid = int(self.dut.scrub_valid_o.value)
        ready = self.rng.random() < self.scrub_ready_rate
        if valid and ready:
            self.scrub_addrs.append((self.cycle, self.dut.scrub_o.value.to_unsigned()))
        self.dut.scrub_ready_i.value = int(ready)

    def _check_refresh_rule(self):
        """Debt at most POSTPONE + 1. After a commit lowers POSTPONE below the debt of an index,
        the larger of the old and new POSTPONE + 1 bounds it until it is down to the new
        POSTPONE, and the new limit from then on."""
        postpone = self.settings["postpone"]
        tck = 4 * self.cycle - 1
        for sc in range(NUM_SC):
            for rank in range(NUM_RANKS):
                debts = self.model.debts(sc, rank, tck)
                awake = (sc, rank) not in self.asleep and (sc, rank) not in self.exiting
                changing = self.rank_mode[(sc, rank)] != int(self.settings["mode_2x"]) or \
                    self.cycle <= self.old_mode_until
                if not (self.traffic and changing and awake):
                    self.paid_down.pop((sc, rank), None)
                elif max(debts) <= 0:
                    self.paid_down.setdefault((sc, rank), tck)
                for ba, debt in enumerate(debts):
                    key = (sc, rank, ba)
                    held = max(self.postpone_held.get(key, postpone), postpone)
                    assert debt <= held + 1, f"cycle {self.cycle} sc{sc} rank{rank}: refresh " \
                                             f"debts {debts} above POSTPONE + 1 = {held + 1}"
                    self.postpone_held[key] = postpone if debt <= postpone else held
                    self.peak_over[key] = max(self.peak_over.get(key, 0), debt - postpone - 1)

    def _check_rank_stat(self, stat):
        for sc in range(NUM_SC):
            for rank in range(NUM_RANKS):
                bit = 2 * sc + rank
                asleep = bool(stat["asleep"] >> bit & 1)
                assert asleep == ((sc, rank) in self.asleep), \
                    f"cycle {self.cycle} sc{sc} rank{rank}: asleep {asleep}"
                if stat["out"] >> bit & 1:
                    self.out_seen.add((sc, rank))
                    # out is registered from the busy bit driven in the cycle before
                    if self.traffic and self.retired >> bit & 1:
                        assert asleep and not self.busy_before[sc][rank], \
                            f"cycle {self.cycle} sc{sc} rank{rank}: out of service while " \
                            f"{'busy' if asleep else 'awake'}"
        self.rank_stat = stat

    def _check_rank_modes(self, flat):
        for (sc, rank), mode in self.written.items():
            shown = flat >> (sc * NUM_RANKS + rank) & 1
            assert shown == mode, f"cycle {self.cycle} sc{sc} rank{rank}: rank_2x_o {shown} " \
                                  f"after an MRW of MR4 with mode {mode}"

    # Helpers for tests
    async def run(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)

    async def until(self, condition, limit, what):
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if condition():
                return
        raise AssertionError(f"{what} not within {limit} cycles")

    def set_retired(self, value):
        self.retired = value
        self.apply()

    def busy_now(self, sc, rank):
        """A rank busy from the next clock edge on, together with a setting applied now, as the
        scheduler reports a retirement in the cycle the bit arrives."""
        self.busy[sc][rank] = True
        self.busy_driven[sc][rank] = True
        flat = 0
        words = L.split(self.dut.stat_i.value.to_unsigned(), STAT_W, NUM_SC)
        for index, word in enumerate(words):
            fields = L.unpack(L.SCHED_STAT, word)
            if index == sc:
                fields["rank_busy"] |= 1 << rank
            flat |= L.pack(L.SCHED_STAT, fields) << (index * STAT_W)
        self.dut.stat_i.value = flat

    def lazy_holds_ok(self, must_level):
        """A busy rank that is not retired is held for refresh only at the must level."""
        for sc, rank, cycle, debt, busy, retired in self.hold_starts:
            if busy and not retired:
                assert debt >= must_level - 1, \
                    f"sc{sc} rank{rank} held at cycle {cycle} with debt {debt}, busy"

    def names(self, sc, rank, first=0):
        return [entry[3] for entry in self.log if entry[1:3] == (sc, rank) and entry[0] >= first]


async def start(dut, seed, **settings):
    """Reset, rank setup with traffic off, then traffic."""
    bench = StandIn(dut, seed, **settings)
    await bench.reset()
    await bench.run(3)
    bench.setup = True
    dut.setup_i.value = 1
    await bench.until(lambda: bench.rank_stat["setup_done"], 300, "setup_done")
    bench.setup = False
    dut.setup_i.value = 0
    await bench.run(2)
    bench.enable()
    return bench


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def lazy_1x(dut):
    """Busy ranks: a refresh starts only at the must level and the rule holds."""
    bench = await start(dut, SEEDS["lazy_1x"], t_refi=300, postpone=4, pullin=4)
    await bench.run(4000)
    bench.lazy_holds_ok(4)
    assert bench.issued.get("REFAB", 0) >= 4000 * 4 // 300 * NUM_SC * NUM_RANKS * 3 // 4
    assert bench.issued.get("PREAB", 0) > 10


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def policies_1x(dut):
    """Busy and idle ranks in turn, with a slow scheduler: pull-in while idle, late refresh
    while busy."""
    bench = await start(dut, SEEDS["policies_1x"], t_refi=211, postpone=3, pullin=5)
    for _ in range(12):
        bench.busy = [[bench.rng.random() < 0.5 for _ in range(NUM_RANKS)] for _ in range(NUM_SC)]
        bench.grant_rate = bench.rng.choice((1.0, 0.5, 0.1))
        await bench.run(bench.rng.randrange(200, 500))
    bench.lazy_holds_ok(3)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def no_postpone_no_pullin(dut):
    """POSTPONE and PULLIN at 0."""
    bench = await start(dut, SEEDS["no_postpone"], t_refi=157, postpone=0, pullin=0)
    for _ in range(6):
        bench.busy = [[bench.rng.random() < 0.5 for _ in range(NUM_RANKS)] for _ in range(NUM_SC)]
        await bench.run(400)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def traffic_restart(dut):
    """Dropping traffic_en_i clears the debt; counting restarts at the next rise."""
    bench = await start(dut, SEEDS["traffic_restart"], t_refi=190, postpone=4, pullin=2,
                        mode_2x=True)
    for _ in range(4):
        await bench.run(bench.rng.randrange(50, 600))
        bench.enable(False)
        await bench.run(bench.rng.randrange(3, 20))
        bench.enable(True)
    await bench.run(300)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def same_bank_2x(dut):
    """2x mode with same-bank refresh: busy ranks get REFsb per index with only that index
    held, idle ranks are refreshed early with REFab."""
    bench = await start(dut, SEEDS["same_bank_2x"], t_refi=602, postpone=2, pullin=3,
                        mode_2x=True, same_bank=True)
    bench.act_rate = 0.6
    for _ in range(8):
        bench.busy = [[bench.rng.random() < 0.8 for _ in range(NUM_RANKS)] for _ in range(NUM_SC)]
        bench.grant_rate = bench.rng.choice((1.0, 0.3))
        await bench.run(500)
    assert bench.issued.get("REFSB", 0) > 60
    assert bench.issued.get("PRESB", 0) > 5
    # The rank was never held as a whole for a same-bank refresh
    bench.lazy_holds_ok(2)


async def mode_changes(dut, seed, same_bank):
    bench = await start(dut, seed, t_refi=400, postpone=3, pullin=2, same_bank=same_bank)
    bench.act_rate = 0.5
    for step in range(6):
        bench.busy = [[bench.rng.random() < 0.7 for _ in range(NUM_RANKS)] for _ in range(NUM_SC)]
        await bench.run(bench.rng.randrange(300, 700))
        bench.settings["mode_2x"] = not bench.settings["mode_2x"]
        bench.apply()
        want = int(bench.settings["mode_2x"])
        await bench.until(lambda: bench.rank_stat["ref_2x"] == 3 * want, 600,
                          f"change {step} to mode {want}")
        assert all(mode == want for mode in bench.rank_mode.values())
        bench.checker.refresh["SAME_BANK"] = int(want and same_bank)
    await bench.run(600)
    # One MRW per rank in the rank setup, then one per rank and change
    assert bench.issued.get("MRW", 0) == 7 * NUM_SC * NUM_RANKS


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def mode_change_all_bank(dut):
    """1x to 2x and back, three times, under traffic: debt paid, MRW to MR4 with the new
    OP[4], extra refreshes until every 2x count is even, new interval from the MRW."""
    await mode_changes(dut, SEEDS["mode_change"], same_bank=False)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def mode_change_same_bank(dut):
    """The same with same-bank refresh in 2x mode."""
    await mode_changes(dut, SEEDS["mode_change"] + 1, same_bank=True)


async def retire_and_return(dut, seed, mode_2x):
    """Retire ranks, let them drain and sleep, then return them to service."""
    bench = await start(dut, seed, t_refi=240, postpone=3, pullin=2, mode_2x=mode_2x)
    for sleeper in ((0, 1), (1, 0), (0, 0)):
        sc, rank = sleeper
        await bench.run(bench.rng.randrange(200, 500))
        bench.set_retired(1 << (2 * sc + rank))
        await bench.run(bench.rng.randrange(20, 200))
        assert sleeper not in bench.asleep, "SRE while requests are queued"
        bench.busy[sc][rank] = False
        await bench.until(lambda: sleeper in bench.asleep, 400, f"SRE of {sleeper}")
        await bench.run(bench.rng.randrange(300, 900))
        assert sleeper in bench.out_seen
        bench.out_seen.clear()
        bench.set_retired(0)
        bench.busy[sc][rank] = True
        await bench.until(lambda: bench.after_srx.get(sleeper) == ["REFAB"], 400,
                          f"exit of {sleeper}")
        await bench.run(5)
        stat = bench.rank_stat
        assert stat["out"] == 0 and stat["asleep"] == 0, stat
    await bench.run(500)
    assert bench.issued.get("SRX", 0) == 3


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def retire_and_return_1x(dut):
    await retire_and_return(dut, SEEDS["self_refresh_1x"], mode_2x=False)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def retire_and_return_2x(dut):
    await retire_and_return(dut, SEEDS["self_refresh_same_bank"], mode_2x=True)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def setup_after_reset(dut):
    """Rank setup with traffic off: MRW of the committed mode to every rank, SRE to the
    retired one, then setup_done; traffic then runs and the retired rank stays asleep."""
    bench = StandIn(dut, 5, t_refi=300, postpone=3, pullin=2, mode_2x=True)
    bench.retired = 0b0100
    bench.busy = [[False, False], [False, False]]  # nothing is queued before traffic
    await bench.reset()
    await bench.run(5)
    bench.setup = True
    dut.setup_i.value = 1
    await bench.until(lambda: bench.rank_stat["setup_done"], 300, "setup_done")
    for sc in range(NUM_SC):
        for rank in range(NUM_RANKS):
            names = bench.names(sc, rank)
            expect = ["MRW", "SRE"] if (sc, rank) == (1, 0) else ["MRW"]
            assert names == expect, f"sc{sc} rank{rank} setup commands {names}"
    assert bench.rank_stat["asleep"] == 0b0100 and bench.rank_stat["ref_2x"] == 3
    bench.setup = False
    dut.setup_i.value = 0
    # admission answers every request to the retired rank, so nothing of it is queued
    bench.busy = [[True, True], [False, True]]
    bench.enable(after_setup=True)
    # The SRE granted in the last setup cycle is on the command port one cycle later
    started = bench.cycle + 2
    await bench.run(1500)
    assert bench.names(1, 0, started) == [], \
        f"commands to the retired rank: {bench.names(1, 0, started)}"
    assert bench.issued.get("REFAB", 0) > 10


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def power_down_and_idle_self_refresh(dut):
    """Idle ranks power down after PD_IDLE cycles and leave on demand or when a refresh falls
    due; with SR_EN they enter self-refresh after SR_IDLE and leave on demand."""
    bench = await start(dut, SEEDS["power"], t_refi=700, postpone=3, pullin=1)
    bench.power.update(pd_en=1, pd_idle=20)
    bench.apply()
    for _ in range(10):
        bench.busy = [[bench.rng.random() < 0.4 for _ in range(NUM_RANKS)] for _ in range(NUM_SC)]
        await bench.run(bench.rng.randrange(100, 600))
    assert bench.issued.get("PDE", 0) > 5 and bench.issued.get("PDX", 0) > 3
    bench.power.update(sr_en=1, sr_idle=300)
    bench.apply()
    for _ in range(6):
        bench.busy = [[bench.rng.random() < 0.4 for _ in range(NUM_RANKS)] for _ in range(NUM_SC)]
        await bench.run(bench.rng.randrange(400, 900))
    assert bench.issued.get("SRE", 0) > 2 and bench.issued.get("SRX", 0) > 1
    for sc in range(NUM_SC):
        for rank in range(NUM_RANKS):
            names = bench.names(sc, rank)
            for i, name in enumerate(names):
                if name == "SRX":
                    assert names[i + 1:i + 2] in ([], ["REFAB"]), f"after SRX: {names[i:i + 3]}"


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def power_down_after_read_data(dut):
    """No PDE while read data of the rank is on its way: at least CL + 9 tCK after its last RD,
    with a power-down idle time far shorter than that."""
    bench = await start(dut, SEEDS["power"], t_refi=4000, postpone=3, pullin=1)
    bench.cl = 60
    bench.read_rate = 0.7
    bench.act_rate = 0.8
    bench.power.update(pd_en=1, pd_idle=1)
    bench.apply()
    for _ in range(60):
        bench.busy = [[bench.rng.random() < 0.5 for _ in range(NUM_RANKS)] for _ in range(NUM_SC)]
        await bench.run(bench.rng.randrange(20, 80))
    bound = bench.cl + 9
    gaps = sorted(bench.pde_after_read)
    assert gaps and gaps[0] >= bound, f"PDE {gaps[:1]} tCK after the rank's last RD, at least {bound}"
    near = [gap for gap in gaps if gap < bound + 40]
    print(f"power_down_after_read_data: {len(gaps)} PDE after a RD, {len(near)} within 10 cycles of the bound")
    assert len(near) >= 3, f"only {len(near)} PDE came close behind a RD: {gaps[:8]}"


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def power_down_after_write_data(dut):
    """No PDE while write data of the rank is on its way: at least T_WR + 1 tCK after its last
    WR, with a power-down idle time far shorter than that."""
    bench = await start(dut, SEEDS["power_write"], t_refi=4000, postpone=3, pullin=1)
    bench.t_wr = bench.checker.limits["T_WR"]
    bench.write_rate = 0.7
    bench.act_rate = 0.8
    bench.power.update(pd_en=1, pd_idle=1)
    bench.apply()
    for _ in range(60):
        bench.busy = [[bench.rng.random() < 0.5 for _ in range(NUM_RANKS)] for _ in range(NUM_SC)]
        await bench.run(bench.rng.randrange(20, 80))
    bound = bench.t_wr + 1
    gaps = sorted(bench.pde_after_write)
    assert gaps and gaps[0] >= bound, f"PDE {gaps[:1]} tCK after the rank's last WR, at least {bound}"
    near = [gap for gap in gaps if gap < bound + 40]
    print(f"power_down_after_write_data: {len(gaps)} PDE after a WR, {len(near)} within 10 cycles of the bound")
    assert len(near) >= 3, f"only {len(near)} PDE came close behind a WR: {gaps[:8]}"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def return_after_mode_change(dut):
    """A rank retired into self-refresh misses a refresh-mode change, and on its return gets
    SRX, the refreshes that pair its 2x counts when it leaves 2x mode, the MRW of MR4 with the
    new mode, then the exit REFab."""
    bench = await start(dut, SEEDS["return_mode"], t_refi=400, postpone=3, pullin=2)
    sleeper = (0, 1)
    sc, rank = sleeper
    for step in range(2):
        await bench.run(bench.rng.randrange(200, 400))
        bench.set_retired(1 << (2 * sc + rank))
        bench.busy[sc][rank] = False
        await bench.until(lambda: sleeper in bench.asleep, 400, f"SRE of {sleeper}")
        await bench.run(bench.rng.randrange(100, 300))
        bench.settings["mode_2x"] = not bench.settings["mode_2x"]
        bench.apply()
        want = int(bench.settings["mode_2x"])
        awake = [key for key in bench.rank_mode if key != sleeper]
        await bench.until(lambda: all(bench.rank_mode[key] == want for key in awake), 600,
                          f"change {step} to mode {want}")
        assert bench.rank_mode[sleeper] != want, "MRW to a rank in self-refresh"
        await bench.run(bench.rng.randrange(50, 300))
        bench.set_retired(0)
        bench.busy[sc][rank] = True
        await bench.until(lambda: bench.after_srx.get(sleeper, [])[-2:] == ["MRW", "REFAB"], 400,
                          f"exit of {sleeper} with the mode write")
        extras = bench.after_srx[sleeper][:-2]
        assert all(name in ("REFAB", "REFSB") for name in extras), bench.after_srx[sleeper]
        await bench.until(lambda: bench.rank_stat["ref_2x"] == 3 * want, 20, "mode of both ranks")
    await bench.run(500)
    assert bench.issued.get("SRX", 0) == 2


async def sleep_through_rate_change(dut, seed, same_bank):
    """A rank in self-refresh in 2x mode sleeps through a commit of 1x mode and is then woken.
    Before the MRW that leaves 2x mode every index must have an even count of 2x refreshes
    since the last mode write, so a rank that went to sleep with odd counts gets extra
    refreshes between its SRX and the MRW. With all-bank refresh the rank sleeps on idle and a
    request wakes it. With same-bank refresh it is retired and returned to service, because a
    retirement can cut a round of REFsb short and leave only some counts odd."""
    bench = await start(dut, seed, t_refi=400, postpone=3, pullin=2, mode_2x=True,
                        same_bank=same_bank)
    bench.act_rate = 0.6
    bench.power.update(sr_en=1, sr_idle=60)
    bench.apply()
    sleeper = (0, 1)
    sc, rank = sleeper
    bit = 1 << (2 * sc + rank)
    kinds = {"even": lambda odd: not any(odd), "odd": all,
             "mixed": lambda odd: any(odd) and not all(odd)}
    targets = ["mixed", "odd", "mixed", "even"] if same_bank else ["odd", "even", "odd"]

    async def wake():
        bench.set_retired(0)
        bench.busy[sc][rank] = True
        await bench.until(lambda: sleeper not in bench.asleep, 400, f"SRX of {sleeper}")

    for step, target in enumerate(targets):
        # Sleep until the 2x counts at the SRE are of the kind wanted
        for _ in range(20):
            await bench.run(bench.rng.randrange(100, 400))
            bench.busy[sc][rank] = False
            if same_bank:
                bench.set_retired(bit)
            await bench.until(lambda: sleeper in bench.asleep, 600, f"SRE of {sleeper}")
            odd = list(bench.parity[sleeper])
            if kinds[target](odd):
                break
            await wake()
        else:
            raise AssertionError(f"no SRE with {target} 2x counts in 20 tries")
        await bench.run(bench.rng.randrange(20, 200))
        bench.settings["mode_2x"] = False
        bench.apply()
        awake = [key for key in bench.rank_mode if key != sleeper]
        await bench.until(lambda: all(bench.rank_mode[key] == 0 for key in awake), 600,
                          f"change {step} to 1x")
        await bench.run(bench.rng.randrange(10, 100))
        assert sleeper in bench.asleep and bench.rank_mode[sleeper] == 1
        await wake()
        # The MRW check of the stand-in fails on odd counts
        await bench.until(lambda: bench.after_srx.get(sleeper, [])[-2:] == ["MRW", "REFAB"], 400,
                          f"exit {step} of {sleeper} with the mode write")
        extras = bench.after_srx[sleeper][:-2]
        expect = {"even": [], "odd": ["REFAB"]}.get(target, ["REFSB"] * sum(odd))
        assert extras == expect, f"2x counts {odd} at the SRE, extra refreshes {extras}"
        print(f"sleep_through_rate_change: 2x counts {odd} at the SRE, then SRX, {extras}, MRW")
        bench.checker.refresh["SAME_BANK"] = 0
        # Back to 2x for the next round
        await bench.run(bench.rng.randrange(50, 200))
        bench.settings["mode_2x"] = True
        bench.apply()
        await bench.until(lambda: all(mode == 1 for mode in bench.rank_mode.values()), 600,
                          f"change {step} back to 2x")
        bench.checker.refresh["SAME_BANK"] = int(same_bank)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def sleep_through_rate_change_all_bank(dut):
    await sleep_through_rate_change(dut, SEEDS["sleep_rate"], same_bank=False)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def sleep_through_rate_change_same_bank(dut):
    await sleep_through_rate_change(dut, SEEDS["sleep_rate"] + 1, same_bank=True)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def retire_sleeping_rank(dut):
    """A rank with requests queued when its retired bit arrives, asleep, powered down, on its
    way into or out of self-refresh, serves them before it enters self-refresh and only then
    is out of service. A rank asleep with nothing queued stays asleep. The stand-in checks in
    every cycle that a retired rank is out only while it is asleep and not busy."""
    bench = await start(dut, SEEDS["retire_asleep"], t_refi=700, postpone=3, pullin=2)
    bench.act_rate = 0.5
    sleeper = (0, 1)
    sc, rank = sleeper
    bit = 1 << (2 * sc + rank)

    async def retire(ahead=0):
        """Requests of the rank queued as the bit arrives, or some cycles before it."""
        if ahead:
            bench.busy[sc][rank] = True
            await bench.run(ahead)
        bench.busy_now(sc, rank)
        bench.set_retired(bit)
        return bench.issued.get("SRX", 0)

    def serving():
        return sleeper not in bench.asleep and sleeper not in bench.powered_down and \
            not bench.holds[sc][rank]

    async def served_then_out(what):
        await bench.until(serving, 300, f"{what}: rank in service for its queued requests")
        assert sleeper not in bench.out_seen, f"{what}: out of service with requests queued"
        await bench.run(bench.rng.randrange(30, 120))
        bench.busy[sc][rank] = False
        await bench.until(lambda: sleeper in bench.asleep, 400, f"{what}: SRE after the requests")
        await bench.until(lambda: sleeper in bench.out_seen, 3, f"{what}: out after the SRE")
        first = bench.cycle + 2
        await bench.run(300)
        assert bench.names(sc, rank, first) == [], \
            f"{what}: commands to the retired rank {bench.names(sc, rank, first)}"

    async def back():
        bench.set_retired(0)
        bench.busy[sc][rank] = True
        await bench.until(serving, 400, "return to service")
        await bench.run(2)
        assert not bench.rank_stat["out"] >> bit & 1, "out after the return to service"
        bench.out_seen.clear()
        await bench.run(bench.rng.randrange(50, 150))

    # Asleep on idle, requests queued as the bit arrives
    bench.power.update(sr_en=1, sr_idle=60)
    bench.apply()
    for ahead in (0, 0, 1):
        bench.busy[sc][rank] = False
        await bench.until(lambda: sleeper in bench.asleep, 600, "SRE on idle")
        await bench.run(bench.rng.randrange(5, 100))
        await retire(ahead)
        await served_then_out(f"asleep, requests {ahead} cycles ahead of the bit")
        await back()

    # Asleep on idle, busy only for the nine cycles in which admitted requests may still come
    bench.busy[sc][rank] = False
    await bench.until(lambda: sleeper in bench.asleep, 600, "SRE on idle")
    await bench.run(20)
    exits = await retire()
    await bench.run(8)
    bench.busy[sc][rank] = False
    await bench.until(lambda: sleeper in bench.out_seen, 20, "out of an idle sleeping rank")
    await bench.run(200)
    assert bench.issued.get("SRX", 0) == exits, "SRX of a retired rank with nothing queued"
    await back()

    # Power-down
    bench.power.update(pd_en=1, pd_idle=10, sr_idle=4000)
    bench.apply()
    bench.busy[sc][rank] = False
    await bench.until(lambda: sleeper in bench.powered_down, 600, "PDE on idle")
    await bench.run(bench.rng.randrange(3, 30))
    await retire()
    await served_then_out("power-down")
    await back()

    # On the way in: the bit arrives up to eight cycles after the SRE is first offered
    bench.power.update(pd_en=0, sr_idle=60)
    bench.apply()
    for delay in range(9):
        bench.busy[sc][rank] = False
        bench.offered.pop(sleeper, None)
        await bench.until(lambda: bench.offered.get(sleeper) == "SRE", 600, "SRE offered")
        await bench.run(delay)
        await retire()
        await served_then_out(f"entry, {delay} cycles")
        await back()

    # On the way out: the bit arrives up to 30 cycles after a request wakes the rank
    for delay in (0, 1, 2, 4, 8, 16, 30):
        bench.busy[sc][rank] = False
        await bench.until(lambda: sleeper in bench.asleep, 600, "SRE on idle")
        await bench.run(bench.rng.randrange(5, 50))
        bench.busy[sc][rank] = True
        await bench.run(delay)
        await retire()
        await served_then_out(f"exit, {delay} cycles")
        await back()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def zq_calibration(dut):
    """ZQ start and latch per rank every interval, T_ZQCAL between them, T_ZQLAT after. A due
    Start goes before a refresh that has room, and only a refresh already under way, with the
    close before it, can hold the Start back."""
    # a refresh every 75 cycles, so that Starts often fall due while one is under way or owed
    bench = await start(dut, SEEDS["zq"], t_refi=300, postpone=1, pullin=2)
    bench.power.update(zq_en=1, zq_interval=1)
    bench.apply()
    await bench.run(9000)
    # closing the rank after the stand-in's last ACT, the REFab and its T_RFC, and four cycles
    # of pipeline for each of the three commands
    late = -(-(LIMITS["T_RAS"] + LIMITS["T_RP"] + LIMITS["T_RFC1"]) // 4) + 3 * 4
    refreshes = ("REFAB", "REFSB")
    delayed = overtaken = 0
    for sc in range(NUM_SC):
        for rank in range(NUM_RANKS):
            ops = [entry[5] & 0xFF for entry in bench.log
                   if entry[1:3] == (sc, rank) and entry[3] == "MPC"]
            assert len(ops) >= 14, f"sc{sc} rank{rank}: {len(ops)} MPC"
            assert ops[0::2] == [MPC_ZQCAL_START] * len(ops[0::2])
            assert ops[1::2] == [MPC_ZQCAL_LATCH] * len(ops[1::2])
            starts = [entry[0] for entry in bench.log if entry[1:3] == (sc, rank)
                      and entry[3] == "MPC" and entry[5] & 0xFF == MPC_ZQCAL_START]
            for a, b in zip(starts, starts[1:]):
                assert 1024 <= b - a <= 1024 + 4 + late, f"sc{sc} rank{rank}: ZQ starts {b - a} cycles apart"
                due = a + 1024
                before = [entry[0] for entry in bench.log if entry[1:3] == (sc, rank)
                          and entry[3] in refreshes and due <= entry[0] < b]
                assert len(before) <= 1, f"sc{sc} rank{rank}: refreshes at {before} before the Start at {b}"
                # once the Start is due the rank is held for it alone, or right after a refresh
                # that was under way, so any other hold is a refresh that began after the due point
                holds = [cycle for hsc, hrank, cycle, *_ in bench.hold_starts
                         if (hsc, hrank) == (sc, rank) and due + 3 <= cycle < b
                         and not any(r - 2 <= cycle <= r + 4 for r in before)]
                assert not holds, f"sc{sc} rank{rank}: held again at cycle {holds[0]} before the " \
                                  f"Start at {b}, due at {due}"
                # a refresh whose T_RFC still ran at the due point held the Start back
                rfc = -(-LIMITS["T_RFC1"] // 4)
                delayed += any(due - rfc < entry[0] < b for entry in bench.log
                               if entry[1:3] == (sc, rank) and entry[3] in refreshes)
                # the model's payments are final, so the refreshes after the Start are added back
                later = sum(1 for entry in bench.log if entry[1:3] == (sc, rank) and entry[3] == "REFAB"
                            and entry[0] >= b)
                owed = bench.model.debt(sc, rank, 0, 4 * b) + later
                overtaken += owed >= bench.settings["postpone"]
    print(f"zq_calibration: {delayed} Starts behind a refresh under way, {overtaken} ahead of one at the limit")
    assert delayed and overtaken, "the run did not make a Start and a refresh meet both ways"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def scrub_walker(dut):
    """Addresses 64 bytes apart up to the capacity and around, each held until taken, and none
    offered after SCRUB_RATE goes to 0. Admission paces the takes, so no gap is checked here."""
    bench = await start(dut, SEEDS["scrub"], t_refi=4000, postpone=3, pullin=2)
    bench.capacity = 1  # 64 KB, 1,024 blocks
    bench.scrub_rate = 3
    bench.scrub_ready_rate = 0.5
    bench.apply()
    await bench.run(9000)
    addrs = [addr for _, addr in bench.scrub_addrs]
    assert len(addrs) > 1100, len(addrs)
    expect = [(2 * i) % 2048 for i in range(len(addrs))]
    assert addrs == expect, "scrub addresses out of order"
    bench.scrub_rate = 0
    bench.apply()
    await bench.run(20)
    count = len(bench.scrub_addrs)
    await bench.run(200)
    assert len(bench.scrub_addrs) == count, "scrub went on with SCRUB_RATE 0"


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def postpone_lowered(dut):
    """POSTPONE lowered from 6 to 1 while a busy rank owes 5, a few cycles before its next due
    point: REFab back to back at T_RFC1 until the debt is down to 1, the old limit in force
    until then, with a due point passing while the debt is above 2, and the new one after."""
    rng = random.Random(SEEDS["postpone_lowered"])
    t_refi = rng.randrange(1800, 3001)
    bench = await start(dut, SEEDS["postpone_lowered"], t_refi=t_refi, postpone=6, pullin=4)
    bench.act_rate = 0.5
    sc, rank = 0, 0

    def next_due():
        first, interval = bench.model.segments[(sc, rank)]
        tck = 4 * bench.cycle
        return first + max(0, (tck - first) // interval + 1) * interval

    await bench.until(lambda: max(bench.model.debts(sc, rank, 4 * bench.cycle)) >= 5,
                      8 * t_refi // 4, "debt 5")
    assert max(bench.model.debts(sc, rank, 4 * bench.cycle)) == 5
    lead = rng.randrange(2, 8)
    await bench.until(lambda: next_due() - 4 * bench.cycle <= 4 * lead, t_refi // 4 + 10,
                      "the cycles before the next due point")
    assert max(bench.model.debts(sc, rank, 4 * bench.cycle)) == 5, "refreshed before the commit"
    lowered = bench.cycle
    bench.settings["postpone"] = 1
    bench.apply()

    # Back to back until the debt is at most the new POSTPONE, noting the debt after each due
    # point on the way
    rfc = (LIMITS["T_RFC1"] + 3) // 4
    at_due = []
    for _ in range(6 * (rfc + 8)):
        due = next_due()
        await bench.run(1)
        debt = max(bench.model.debts(sc, rank, 4 * bench.cycle))
        if next_due() != due:
            at_due.append(debt)
        if debt <= 1:
            break
    else:
        raise AssertionError(f"debt still above the new POSTPONE at cycle {bench.cycle}")
    paid_down = bench.cycle
    refabs = [entry[0] for entry in bench.log
              if entry[1:4] == (sc, rank, "REFAB") and entry[0] >= lowered]
    gaps = [b - a for a, b in zip(refabs, refabs[1:])]
    assert len(refabs) >= 5 and max(gaps) <= rfc + 8, f"REFab at {refabs} after {lowered}"
    # The case the old limit is for: a due point while the debt is still above 2
    assert any(debt > 2 for debt in at_due), \
        f"debts {at_due} after the due points between cycles {lowered} and {paid_down}"
    dut._log.info("REF_TREFI %d, POSTPONE 1 at cycle %d, REFab at %s, debts %s after due "
                  "points, debt 1 at cycle %d", t_refi, lowered, refabs, at_due, paid_down)

    # The new limit holds from then on
    bench.peak_over.clear()
    await bench.run(3 * t_refi // 4)
    assert max(bench.peak_over.values()) <= 0, bench.peak_over


# Memory cycles that the test allows for the offer and issue of one command
ISSUE_CYCLES = 8


def change_bounds(bench, debt, leaving):
    """Bounds in tCK of a mode change of a rank that owes debt at the commit: from the commit
    to the debt paid down to at most 0, and from then on to the MRW. The rank is refreshed in
    its old mode until its MRW, so T_RFC is T_RFC2 when it leaves 2x mode and T_RFC1 when it
    enters it. The REFab that pay the debt down come T_RFC plus the issue apart and pay one
    each, while a due point adds one every interval. Before the first of them a refresh may
    be under way and the banks are closed. After the debt is paid down, a refresh under way
    and one due point that passed before the rank began its change can cost a REFab each. Leaving 2x mode, the extra
    refreshes (one REFab, or REFsb T_RRD_SB apart and T_RFCSB before the MRW) and the MRW
    follow, each waiting its limit once. Entering 2x mode, a due point before the MRW sends
    the rank back to paying, which can cost one more interval."""
    lim = bench.checker.limits
    rfc = lim["T_RFC2"] if leaving else lim["T_RFC1"]
    issue = 4 * ISSUE_CYCLES
    interval = bench.settings["t_refi"] // 2 if leaving else bench.settings["t_refi"]
    assert interval > rfc + issue, f"interval {interval} tCK too short to pay the debt down"
    close = lim["T_RAS"] + lim["T_RP"]
    count = -(-(max(debt, 0) + 1) * interval // (interval - rfc - issue))
    paid = rfc + close + issue + count * (rfc + issue)
    after = close + 2 * (rfc + issue)
    if leaving:
        after += rfc + 3 * lim["T_RRD_SB"] + lim["T_RFCSB"] + 4 * issue
    else:
        after += interval + 2 * (rfc + issue)
    return paid, after


async def change_mode(bench, mode_2x, what):
    """Commit a refresh mode and wait for the MRW of every rank within the bounds of
    change_bounds. Returns per rank the debt at the commit, the cycles to the MRW and the
    debt carried over it."""
    want = int(mode_2x)
    leaving = not mode_2x
    commit = 4 * bench.cycle
    bounds = {key: change_bounds(bench, max(bench.model.debts(*key, commit)), leaving)
              for key in bench.rank_mode}
    owed = {key: max(bench.model.debts(*key, commit)) for key in bench.rank_mode}
    bench.settings["mode_2x"] = mode_2x
    bench.apply()
    pending = set(bench.rank_mode)
    done = {}
    while pending:
        await bench.run(1)
        tck = 4 * bench.cycle
        for key in sorted(pending):
            paid, after = bounds[key]
            if bench.rank_mode[key] == want:
                pending.discard(key)
                carried = max(-paid_ba for paid_ba in bench.model.paid[key])
                done[key] = (owed[key], bench.cycle - commit // 4, carried)
            elif key not in bench.paid_down:
                assert tck <= commit + paid, \
                    f"{what}: sc{key[0]} rank{key[1]} owing {owed[key]} at the commit still " \
                    f"owes {bench.model.debts(*key, tck)} {tck - commit} tCK later, bound {paid}"
            else:
                assert tck <= bench.paid_down[key] + after, \
                    f"{what}: sc{key[0]} rank{key[1]} without MRW {tck - bench.paid_down[key]} " \
                    f"tCK after its debt was paid down, bound {after}"
    bench.checker.refresh["SAME_BANK"] = int(mode_2x and bench.settings["same_bank"])
    return done


async def next_round(bench, settings):
    """Settings drawn for a round: REF_TREFI, POSTPONE, PULLIN and same-bank refresh."""
    bench.settings["same_bank"] = settings[3]
    bench.checker.refresh["SAME_BANK"] = int(settings[3])
    await new_refresh_settings(bench, *settings[:3])


async def new_refresh_settings(bench, t_refi, postpone, pullin):
    """Traffic stopped and started again with other refresh settings."""
    bench.enable(False)
    await bench.run(bench.rng.randrange(3, 20))
    bench.settings.update(t_refi=t_refi, postpone=postpone, pullin=pullin)
    bench.model.t_refi, bench.model.postpone, bench.model.pullin = t_refi, postpone, pullin
    bench.checker.refresh.update(REF_TREFI=t_refi, POSTPONE=postpone, PULLIN=pullin)
    bench.postpone_held.clear()
    bench.apply()
    await bench.run(2)
    bench.enable(True)


async def leave_2x(dut, seed, t_refi, postpone, pullin, same_bank, rounds):
    """Rounds of busy ranks in 2x mode with the reset timing set, a change to 1x mode and
    back, each round with REF_TREFI, POSTPONE and PULLIN drawn from the ranges given. Every
    rank gets its MRW within the bounds of change_bounds, and the refresh model and the DDR5
    checker follow every command."""
    rng = random.Random(seed)

    def draw():
        return rng.randrange(*t_refi), rng.randrange(*postpone), rng.randrange(*pullin)

    settings = draw()
    bench = await start(dut, seed, t_refi=settings[0], postpone=settings[1], pullin=settings[2],
                        mode_2x=True, same_bank=same_bank, limits=RESET_TIMING)
    bench.act_rate = 0.5
    for step in range(rounds):
        if step:
            settings = draw()
            await new_refresh_settings(bench, *settings)
        interval = settings[0] // 2
        await bench.run(rng.randrange(4 * interval, 8 * interval) // 4)
        odd = {key: sum(bench.parity[key]) for key in sorted(bench.parity)}
        left = await change_mode(bench, False, f"round {step} to 1x")
        dut._log.info("REF_TREFI %d POSTPONE %d PULLIN %d, odd 2x counts %s, to 1x (debt at "
                      "the commit, cycles, debt carried) %s", *settings, list(odd.values()),
                      [left[key] for key in sorted(left)])
        await bench.run(rng.randrange(settings[0], 3 * settings[0]) // 4)
        entered = await change_mode(bench, True, f"round {step} to 2x")
        dut._log.info("to 2x %s", [entered[key] for key in sorted(entered)])
    await bench.run(settings[0] // 4)
    # One MRW per rank in the rank setup, then two per rank and round
    assert bench.issued.get("MRW", 0) == (1 + 2 * rounds) * NUM_SC * NUM_RANKS


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def leave_2x_all_bank(dut):
    """REF_TREFI 2,608 to 2,636, where a 2x interval takes two T_RFC1 and a little more."""
    await leave_2x(dut, SEEDS["leave_2x"], t_refi=(2608, 2637), postpone=(1, 5), pullin=(0, 5),
                   same_bank=False, rounds=4)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def leave_2x_same_bank(dut):
    """The same with same-bank refresh, so that the 2x counts are mixed at the commit."""
    await leave_2x(dut, SEEDS["leave_2x"] + 1, t_refi=(2608, 2637), postpone=(1, 5),
                   pullin=(0, 5), same_bank=True, rounds=4)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def leave_2x_shorter(dut):
    """REF_TREFI 2,540 to 2,590, a 2x interval a little shorter than two T_RFC1 and the
    issue of the refreshes and the MRW."""
    await leave_2x(dut, SEEDS["leave_2x"] + 2, t_refi=(2540, 2591), postpone=(1, 5),
                   pullin=(0, 5), same_bank=False, rounds=4)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def leave_2x_near_rfc(dut):
    """REF_TREFI 1,370 to 1,400, a 2x interval 35 to 50 tCK longer than T_RFC1. POSTPONE
    stays at 1 or 2, because the REFab that pay the debt down gain little more than one in 20
    on the due points and would take most of the run with a larger debt."""
    await leave_2x(dut, SEEDS["leave_2x"] + 3, t_refi=(1370, 1401), postpone=(1, 3),
                   pullin=(0, 5), same_bank=False, rounds=3)


# Memory cycles from a commit of the refresh mode to its answer on rank_stat_o under full load
COMMIT_CYCLES = 5000


async def loaded_commit(bench, mode_2x, what):
    """Commit a refresh mode as soon as some rank owes POSTPONE, and check the change: every
    rank gets its MRW within the bounds of change_bounds and exactly one MRW, and rank_stat_o
    shows the new mode on both sub-channels within COMMIT_CYCLES."""
    postpone = bench.settings["postpone"]
    interval = bench.settings["t_refi"] // (2 if bench.settings["mode_2x"] else 1)
    await bench.until(lambda: any(max(bench.model.debts(*key, 4 * bench.cycle)) >= postpone
                                  for key in bench.rank_mode),
                      (postpone + 3) * interval // 4, f"{what}: a rank owing {postpone}")
    commit = bench.cycle
    first = len(bench.log)
    done = await change_mode(bench, mode_2x, what)
    want = 3 * int(mode_2x)
    await bench.until(lambda: bench.rank_stat["ref_2x"] == want,
                      max(1, COMMIT_CYCLES - (bench.cycle - commit)),
                      f"{what}: rank_stat_o.ref_2x {want} within {COMMIT_CYCLES} cycles of the commit")
    answered = bench.cycle - commit
    for key in sorted(bench.rank_mode):
        writes = [entry[0] for entry in bench.log[first:] if entry[1:3] == key and entry[3] == "MRW"]
        assert len(writes) == 1, f"{what}: sc{key[0]} rank{key[1]} MRW in cycles {writes}"
    return done, answered


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def short_interval_changes(dut):
    """Busy ranks with the reset timing set and REF_TREFI 1,000 to 1,340, so that the 2x
    interval (500 to 670 tCK) is shorter than T_RFC1 and longer than T_RFC2. In each of four
    rounds, with REF_TREFI, POSTPONE 1 to 4, PULLIN and all-bank or same-bank refresh drawn
    anew, 1x mode is committed while some rank owes POSTPONE in 2x mode, and then 2x mode
    while some rank owes POSTPONE in 1x mode. A rank leaving 2x mode pays at T_RFC2 and one
    entering it at T_RFC1, which both beat the due points. No debt may pass POSTPONE + 1, and
    rank_stat_o must show the new mode within COMMIT_CYCLES."""
    seed = SEEDS["short_interval"]
    rng = random.Random(seed)

    def draw():
        return (rng.randrange(1000, 1341), rng.randrange(1, 5), rng.randrange(5),
                rng.random() < 0.5)

    settings = draw()
    bench = await start(dut, seed, t_refi=settings[0], postpone=settings[1], pullin=settings[2],
                        mode_2x=True, same_bank=settings[3], limits=RESET_TIMING)
    bench.act_rate = 0.5
    rounds = 4
    for step in range(rounds):
        if step:
            settings = draw()
            await next_round(bench, settings)
        await bench.run(rng.randrange(2 * settings[0], 4 * settings[0]) // 4)
        left, answered = await loaded_commit(bench, False, f"round {step} to 1x")
        dut._log.info("REF_TREFI %d POSTPONE %d PULLIN %d same-bank %d, to 1x in %d cycles (debt "
                      "at the commit, cycles to the MRW, debt carried) %s", *settings, answered,
                      [left[key] for key in sorted(left)])
        await bench.run(rng.randrange(settings[0], 3 * settings[0]) // 4)
        entered, answered = await loaded_commit(bench, True, f"round {step} to 2x")
        dut._log.info("to 2x in %d cycles %s", answered, [entered[key] for key in sorted(entered)])
    await bench.run(settings[0] // 4)
    assert bench.issued.get("MRW", 0) == (1 + 2 * rounds) * NUM_SC * NUM_RANKS


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def leave_2x_revoked(dut):
    """Rounds of busy ranks in 2x mode with the reset timing set and a commit of 1x mode, then
    2x mode committed again once a rank has paid its debt down and a due point has passed, but
    before its MRW. Such a rank writes its MRW with no debt left, since it keeps its mode and
    nothing is carried. REF_TREFI, POSTPONE, PULLIN and all-bank or same-bank refresh are drawn
    every round. A round in which no rank is caught in that state goes back to 2x mode once
    every rank is in 1x mode, and at least one round must catch a rank."""
    seed = SEEDS["leave_2x_revoked"]
    rng = random.Random(seed)
    rounds = 8

    def draw():
        return (rng.randrange(2600, 2641), rng.randrange(2), rng.randrange(5),
                rng.random() < 0.5)

    settings = draw()
    bench = await start(dut, seed, t_refi=settings[0], postpone=settings[1], pullin=settings[2],
                        mode_2x=True, same_bank=settings[3], limits=RESET_TIMING)
    bench.act_rate = 0.5
    caught = []
    for step in range(rounds):
        if step:
            settings = draw()
            await next_round(bench, settings)
        interval = settings[0] // 2
        await bench.run(rng.randrange(4 * interval, 8 * interval) // 4)

        # Commit 1x mode
        bench.settings["mode_2x"] = False
        bench.apply()
        first = len(bench.log)
        window = []
        for _ in range(12 * interval // 4):
            await bench.run(1)
            tck = 4 * bench.cycle
            window = [key for key in sorted(bench.paid_down)
                      if bench.rank_mode[key] and max(bench.model.debts(*key, tck)) >= 1]
            # An MRW offered for 1x mode may still be granted after the commit, and the rank
            # then takes the newly committed mode, not the one it wrote. The commit waits
            # while a rank in 2x mode has an MRW on offer.
            if any(bench.rank_mode[key] and bench.offered.get(key) == "MRW"
                   for key in bench.rank_mode) or "MRW" in bench.offer_now:
                window = []
            if window or not any(bench.rank_mode.values()):
                break
        else:
            raise AssertionError(f"round {step}: ranks {bench.rank_mode} not in 1x mode within "
                                 f"12 intervals")

        if not window:
            dut._log.info("REF_TREFI %d POSTPONE %d PULLIN %d same-bank %d: no rank caught "
                          "before its MRW", *settings)
            await change_mode(bench, True, f"round {step} back to 2x")
            continue

        # Commit 2x mode again
        bench.settings["mode_2x"] = True
        bench.old_mode_until = bench.cycle + 3
        bench.apply()
        revoked = bench.cycle

        def written(key):
            return [entry for entry in bench.log[first:]
                    if entry[1:3] == key and entry[3] == "MRW"]

        await bench.until(lambda: all(bench.rank_mode.values()) and
                          all(written(key) for key in window), 8 * interval // 4,
                          f"round {step}: MRW of the ranks {window}")
        kept = [key for key in window if written(key)[0][0] > bench.old_mode_until]
        caught += kept
        dut._log.info("REF_TREFI %d POSTPONE %d PULLIN %d same-bank %d: ranks %s caught at "
                      "cycle %d, %s kept 2x mode", *settings, window, revoked, kept)
        await bench.run(2 * interval // 4)
        bench.checker.refresh["SAME_BANK"] = int(settings[3])
    await bench.run(settings[0] // 4)
    assert caught, f"no rank kept 2x mode at its MRW after paying down and a due point, " \
                   f"in {rounds} rounds"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_in_self_refresh_flagged(dut):
    """A REFab on cmd_i to a rank in self-refresh trips the refresh assertion."""
    bench = await start(dut, 1, t_refi=4000, postpone=4, pullin=1)
    bench.busy = [[False, False], [False, False]]
    bench.set_retired(0b0010)
    await bench.until(lambda: (0, 1) in bench.asleep, 100, "SRE")
    await bench.run(5)
    await FallingEdge(dut.clk_i)
    await Timer(2, unit="ps")
    dut.cmd_i.value = L.pack(L.DRAM_CMD, {"cmd": L.CMD_CODES["REFAB"], "rank": 1})
    await bench.run(3)


# Groups, so that the groups run in parallel and each results file name stays short
GROUPS = {
    "refresh": ["lazy_1x", "policies_1x", "no_postpone_no_pullin", "traffic_restart",
                "same_bank_2x"],
    "modes": ["mode_change_all_bank", "mode_change_same_bank", "setup_after_reset",
              "zq_calibration"],
    "sleep": ["retire_and_return_1x", "retire_and_return_2x",
              "power_down_and_idle_self_refresh", "power_down_after_read_data", "scrub_walker"],
    "returns": ["power_down_after_write_data", "return_after_mode_change"],
    "asleep": ["sleep_through_rate_change_all_bank", "sleep_through_rate_change_same_bank",
               "retire_sleeping_rank"],
    "limits": ["postpone_lowered"],
    "leave_2x": ["leave_2x_all_bank", "leave_2x_same_bank"],
    "leave_2x_rates": ["leave_2x_shorter", "leave_2x_near_rfc"],
    "leave_2x_revoked": ["leave_2x_revoked"],
    "short_interval": ["short_interval_changes"],
}


def run(testcase):
    run_sim(name="unit_refresh", toplevel="lmb_refresh", test_module="test_refresh",
            test_dir=Path(__file__).parent, filelists=["refresh.f"], testcase=testcase)


@pytest.mark.parametrize("group", list(GROUPS))
def test_refresh(group):
    run(GROUPS[group])


def test_refresh_flagged(capfd):
    capfd.readouterr()
    with pytest.raises((AssertionError, RuntimeError)):
        run("refresh_in_self_refresh_flagged")
    out = capfd.readouterr()
    assert "RefreshNoneInSelfRefresh" in out.out + out.err
