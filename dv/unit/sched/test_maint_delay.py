"""Delay of each maintenance command from the first memory cycle in which the DDR5 timing
allows it to the cycle in which it is on cmd_o, under host traffic."""

import json
import os
from collections import Counter
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge

import lmb_layout as L
from ddr5_timing import MPC_ZQCAL_LATCH, MPC_ZQCAL_START, Ddr5TimingChecker
from lmb_runner import ROOT, run_sim
from sched_bench import Read, SchedBench, Write
from test_sched import report, sources

SEEDS = json.loads((ROOT / "dv" / "tests" / "cases" / "sched_seeds.json").read_text())
MAINT_COMMANDS = ("PREAB", "REFAB", "PRESB", "REFSB", "MRW", "MPC", "PDE", "PDX", "SRE", "SRX")
KINDS = ("PREAB", "REFAB", "PRESB", "REFSB", "MRW", "ZQCAL_START", "ZQCAL_LATCH", "PDE", "PDX",
         "SRE", "SRX")
# PDX and SRX are granted without the yield
NO_YIELD = ("PDX", "SRX")
# Cycles that an offer passed over by the other rank's can wait for its place (Command scheduler,
# Maintenance commands)
PLACE_WAIT = 3
POWER = {"pd_en": 1, "pd_idle": 16, "sr_en": 0, "sr_idle": 0, "t_pd": 17, "zq_en": 1,
         "zq_interval": 1, "t_zqcal": 200, "t_zqlat": 66}
# Ranks with traffic in each window of WINDOW cycles, in turn. Sub-channel 1 runs three
# windows ahead of sub-channel 0.
ACTIVE = ((0, 1), (0,), (1,), (0, 1), (), (1,), (0,))
WINDOW = 250
ROWS = (0x0100, 0x0240, 0x1234)
# Retirements, as (sub-channel, rank, cycle of the retirement, cycles asleep after the SRE)
RETIRE = ((0, 0, 1300, 250), (1, 1, 2600, 250))
TO_2X, TO_1X, END = 5000, 9000, 12000
# REF_TREFI from the change to 2x mode on
T_REFI_2X = 2400


def kind_of(c):
    if c["name"] != "MPC":
        return c["name"]
    op = c["op"] & 0xFF
    return {MPC_ZQCAL_START: "ZQCAL_START", MPC_ZQCAL_LATCH: "ZQCAL_LATCH"}.get(op, f"MPC_{op:02x}")


# Offer of one rank sequencer (lmb_refresh_pkg::offer_t), read from lmb_refresh_sc
OFFER = [("valid", 1), ("cmd", 4), ("ba", 2), ("op", 16), ("pays", 1)]


def key_of(c):
    index = c["ba"] if c["name"] in ("PRESB", "REFSB") else 0
    return (c["rank"], kind_of(c), index)


class Waiting:
    """An offer from the cycle in which its rank's sequencer first made it."""

    def __init__(self, made):
        self.made = made
        self.allowed = None  # first memory cycle in which the reference permits it
        self.behind = False  # the other rank's offer showed in its place meanwhile
        # The other rank's offer held the place in the cycle before the first permitted one
        self.passed = False
        self.ok_shown = []  # cycles in which it showed with an ok bit set


class DelayBench(SchedBench):
    """The scheduler bench with a mode change. The bench's refresh model knows one mode only,
    so its debt check stops at the first change."""

    debt_checked = True

    def ref_debt(self, sc, rank, tck, low=False):
        if not self.debt_checked:
            return 0
        return super().ref_debt(sc, rank, tck, low)

    def _refresh_model(self, cmds):
        if self.debt_checked:
            super()._refresh_model(cmds)


class DelayWatch:
    """Times every maintenance command against Ddr5TimingChecker with the T_RFC rule of the
    timing unit, which also checks the whole command stream. The checker follows the refresh
    mode of each rank from its MRW. The offers of both rank sequencers are read inside lmb_refresh_sc, so that
    an offer that waits while the other rank's is shown is timed too. An offer made in cycle n
    can go on cmd_o in cycle n + 1 at the earliest, so its start is the first cycle after that
    in which the checker permits it in either slot, against the commands of the cycles
    before."""

    def __init__(self, b, maint, offers):
        self.b, self.maint, self.offers = b, maint, offers
        self.checkers = [Ddr5TimingChecker(
            {name.upper(): value for name, value in b.limits.items()},
            {"MODE_2X": int(b.mode_2x), "SAME_BANK": int(b.same_bank)},
            power={"T_PD": POWER["t_pd"], "T_ZQCAL": POWER["t_zqcal"], "T_ZQLAT": POWER["t_zqlat"]},
            rfc_current_mode=True)
            for _ in range(2)]
        self.width = L.width(L.MAINT_REQ)
        self.waiting = [{}, {}]
        self.last_rank = [None, None]  # rank of the offer shown in the cycle before
        self.seen = [0, 0]  # commands of cmd_log taken so far, per sub-channel
        self.rank_cycles = [{}, {}]  # cycle -> ranks with a command on cmd_o
        # (kind, delay, rank busy, behind, waited for the timing, sc, rank, made, permitted, issued,
        # passed over, cycles waited for the place)
        self.delays = []
        self.unoffered = []
        self.strange = []  # shown offers that differ from their rank's offer
        self.started = False
        self.mode_2x = b.mode_2x
        self.owing = [set(), set()]  # ranks that still owe the MRW of a mode change
        b.hooks.append(self.step)

    def start_mode_change(self, mode_2x):
        b = self.b
        b.debt_checked = False
        # While the ranks change, REFsb may go to a rank still or already in 2x mode, and the
        # bench's own checks, which know one mode per sub-channel, take T_RFC2 for every rank
        b.mode_2x = True
        self.mode_2x = mode_2x
        for sc in range(2):
            b.models[sc].mode_2x = mode_2x
            b.checks[sc].mode_2x = True
            self.owing[sc] = {rank for rank in range(2) if (sc, rank) not in b.asleep}

    def end_mode_change(self, sc):
        self.b.checks[sc].mode_2x = self.mode_2x
        if not any(self.owing):
            self.b.mode_2x = self.mode_2x

    def permitted(self, sc, key, cycle):
        rank, kind, index = key
        name = "MPC" if kind.startswith("ZQCAL") else kind
        op = {"ZQCAL_START": MPC_ZQCAL_START, "ZQCAL_LATCH": MPC_ZQCAL_LATCH}.get(kind, 0)
        return any(self.checkers[sc].allowed(4 * cycle + 2 * slot, sc, rank, name, ba=index, op=op)
                   for slot in range(2))

    def record(self, tck, sc, c):
        self.checkers[sc].command(tck, sc, c["rank"], c["name"], c["bg"], c["ba"], ap=bool(c["ap"]),
                             op=c["op"])

    def step(self, b):
        cycle = b.cycle
        if not self.started:
            self.started = True
            for sc in range(2):
                for setup_cycle, slot, c in b.setup_log[sc]:
                    self.record(4 * setup_cycle + 2 * slot, sc, c)
        # Permissions of this cycle, from the commands of the cycles before
        for sc in range(2):
            for key, wait in self.waiting[sc].items():
                if wait.allowed is None and cycle > wait.made and self.permitted(sc, key, cycle):
                    wait.allowed = cycle
                    wait.passed = self.last_rank[sc] not in (None, key[0])
        # Commands of this cycle
        for sc in range(2):
            log = b.cmd_log[sc]
            new, self.seen[sc] = log[self.seen[sc]:], len(log)
            for c_cycle, slot, c in new:
                self.rank_cycles[sc].setdefault(c_cycle, set()).add(c["rank"])
            for c_cycle, slot, c in new:
                if c["name"] in MAINT_COMMANDS:
                    self.issued(sc, c_cycle, c)
                self.record(4 * c_cycle + 2 * slot, sc, c)
                if c["name"] == "MRW" and c["rank"] in self.owing[sc]:
                    self.owing[sc].discard(c["rank"])
                    if not self.owing[sc]:
                        self.end_mode_change(sc)
        # Offers of this cycle
        flat = self.maint.value.to_unsigned()
        for sc in range(2):
            offer = L.unpack(L.MAINT_REQ, flat >> (sc * self.width))
            waiting = self.waiting[sc]
            standing = {}
            ranks = L.unpack([OFFER] * 2, self.offers[sc].value.to_unsigned())
            for rank, made in enumerate(ranks):
                if made["valid"]:
                    standing[rank] = key_of(dict(name=L.CMD_NAMES[made["cmd"]], rank=rank,
                                                 ba=made["ba"], op=made["op"]))
            shown = None
            if offer["valid"]:
                shown = key_of(dict(offer["cmd"], name=L.CMD_NAMES[offer["cmd"]["cmd"]]))
                if standing.get(shown[0]) != shown:
                    self.strange.append((sc, cycle, shown, standing.get(shown[0])))
            for key in list(waiting):
                if standing.get(key[0]) != key:
                    del waiting[key]
            for key in standing.values():
                wait = waiting.setdefault(key, Waiting(cycle))
                if shown is not None and shown[0] != key[0]:
                    wait.behind = True
                if key == shown and offer["ok"]:
                    wait.ok_shown.append(cycle)
            self.last_rank[sc] = None if shown is None else shown[0]

    def issued(self, sc, cycle, c):
        key = key_of(c)
        wait = self.waiting[sc].pop(key, None)
        if wait is None or wait.allowed is None:
            self.unoffered.append((sc, cycle, key))
            return
        rank = c["rank"]
        # The offer has its place in the first cycle in which it shows with an ok bit set, from
        # the cycle before its first permitted one on. That is the cycle before the first
        # permitted one unless the other rank's offer held the place then.
        placed = min((n for n in wait.ok_shown if n >= wait.allowed - 1), default=cycle)
        # The grant waits a cycle behind a command of its rank on cmd_o in the cycle the
        # document names: the cycle after the offer has its place, or that cycle itself for
        # PDX and SRX
        look = placed if key[1] in NO_YIELD else placed + 1
        busy = rank in self.rank_cycles[sc].get(look, ())
        self.delays.append((key[1], cycle - placed - 1, busy, wait.behind,
                            wait.allowed > wait.made + 1, sc, rank, wait.made, wait.allowed, cycle,
                            wait.passed, placed - (wait.allowed - 1)))

    def bound(self, kind, busy):
        return (0 if kind in NO_YIELD else 1) + int(busy)

    @staticmethod
    def placed_in_time(row):
        return row[11] == 0 or (row[10] and 0 < row[11] <= PLACE_WAIT)


def random_request(b, sc, rank):
    rng = b.rng
    bg, ba, row, col = rng.randrange(8), rng.randrange(4), rng.choice(ROWS), rng.randrange(16)
    if rng.random() < 1 / 3:
        sector = 2 * rng.randrange(4)
        return Write(sc, rank, bg, ba, row, col, 0x3 << sector)
    return Read(sc, rank, bg, ba, row, col, 2 * rng.randrange(4), 1)


def feeder(b, active):
    """Requests to the ranks of each window of active, about one per three cycles per
    sub-channel, and none to a rank that is retired or asleep."""

    def feed(bench_):
        for sc in range(2):
            window = bench_.cycle // WINDOW + 3 * sc
            ranks = [r for r in active[window % len(active)]
                     if not bench_.retired >> (2 * sc + r) & 1 and (sc, r) not in bench_.asleep]
            queued = len(bench_.rd_todo[sc]) + len(bench_.wr_todo[sc])
            if ranks and queued < 2 and bench_.rng.random() < 0.35:
                request = random_request(bench_, sc, bench_.rng.choice(ranks))
                todo = bench_.wr_todo if isinstance(request, Write) else bench_.rd_todo
                todo[sc].append(request)

    b.hooks.append(feed)


def retirements(b):
    """Retire each rank of RETIRE at its cycle and return it to service once it has slept."""
    state = {}

    def step(bench_):
        for sc, rank, at, asleep in RETIRE:
            bit = 1 << (2 * sc + rank)
            key = (sc, rank)
            if bench_.cycle == at:
                bench_.retired |= bit
                # Admission answers later requests of the rank itself
                bench_.rd_todo[sc] = type(bench_.rd_todo[sc])(
                    r for r in bench_.rd_todo[sc] if r.rank != rank)
                bench_.wr_todo[sc] = type(bench_.wr_todo[sc])(
                    w for w in bench_.wr_todo[sc] if w.rank != rank)
                state[key] = "retired"
            elif state.get(key) == "retired" and key in bench_.sre_cycle \
                    and bench_.cycle == bench_.sre_cycle[key] + asleep:
                bench_.retired &= ~bit
                state[key] = "returned"

    b.hooks.append(step)
    return state


def distribution(delays):
    counts = Counter(delays)
    return ", ".join(f"{delay}: {counts[delay]}" for delay in sorted(counts)) or "none"


def judge(dut, watch, name, kinds, contended):
    """Report the delays per kind and check them against the bound of the scheduler document,
    for offers that showed alone or, with contended, for every offer. Each delay is counted
    from the cycle after the one in which the offer has its place, and that is the cycle before
    its first permitted cycle unless the other rank's offer held the place then."""
    assert not watch.unoffered, f"maintenance commands without a permitted offer: {watch.unoffered[:6]}"
    assert not watch.strange, f"shown offers that are not their rank's offer: {watch.strange[:6]}"
    lines, late, missing = [], [], []
    for kind in kinds:
        rows = [row for row in watch.delays if row[0] == kind]
        if len(rows) < 2:
            missing.append(f"{kind} {len(rows)}")
        alone = [row for row in rows if not row[3]]
        behind = [row for row in rows if row[3]]
        passed = [row for row in rows if row[10]]
        lines.append(f"{kind} {len(rows)}: alone {distribution(row[1] for row in alone)} (rank busy "
                     f"{sum(row[2] for row in alone)}, waited for the timing "
                     f"{sum(row[4] for row in alone)})"
                     + (f", behind the other rank's offer {distribution(row[1] for row in behind)}"
                        if behind else "")
                     + (f", passed over {len(passed)} (place after "
                        f"{distribution(row[11] for row in passed)})" if passed else ""))
        late += [row for row in (rows if contended else alone)
                 if row[1] != watch.bound(kind, row[2]) or not watch.placed_in_time(row)]
    report(name, "; ".join(lines))
    for line in lines:
        dut._log.info("%s", line)
    assert not missing, f"too few maintenance commands of some kinds: {missing}"
    if contended:
        assert any(row[3] for row in watch.delays), "no offer showed behind the other rank's"
        assert any(row[10] for row in watch.delays), "no offer was passed over by the other rank's"
    assert not late, f"{BOUND_MISSED} (kind, delay, rank busy, behind the other rank, waited " \
        f"for the timing, sc, rank, made, permitted, issued, passed over, cycles to the place): " \
        f"{late[:6]}"


BOUND_MISSED = "delays off the bound of the scheduler document"


@cocotb.test()
async def delay_under_traffic(dut):
    """Open page, REF_TREFI 1200, POSTPONE 1, power-down after 16 idle cycles and ZQ
    calibration every 1,024 cycles, with reads and writes to the ranks of each window. Two
    ranks are retired and returned, then the refresh mode turns to 2x with same-bank refresh
    and back. Every maintenance command must be on cmd_o one cycle after the first cycle
    the DDR5 reference permits it, or two behind a command of its rank in that cycle. PDX
    and SRX take no cycle, or one behind a command of the rank in the cycle before. An offer
    whose command is first permitted while the other rank's offer holds the place must get the
    place within three cycles and is then timed from there in the same way. With
    DELAY_OFFERS=alone only the offers that never had the other rank's offer shown in their
    place are checked."""
    b = DelayBench(dut, seed=SEEDS["maint_delay"], page="open", t_refi=1200, postpone=1,
                   pullin=1, model_timing=False)
    b.power = dict(POWER)
    watch = DelayWatch(b, dut.maint_o, [dut.u_refresh.g_sc[sc].u_sc.offer for sc in range(2)])
    feeder(b, ACTIVE)
    state = retirements(b)
    await b.start()
    while b.cycle < END:
        await FallingEdge(dut.clk_i)
        if b.cycle in (TO_2X, TO_1X):
            mode_2x = b.cycle == TO_2X
            dut.ref_2x_i.value = int(mode_2x)
            dut.ref_sb_i.value = int(mode_2x)
            if mode_2x:
                dut.t_refi_i.value = T_REFI_2X
            watch.start_mode_change(mode_2x)
    assert all(value == "returned" for value in state.values()) and len(state) == len(RETIRE), \
        f"retirements {state}"
    assert not any(watch.owing), f"ranks without the MRW of the last mode change: {watch.owing}"
    contended = os.environ.get("DELAY_OFFERS", "all") == "all"
    judge(dut, watch, "maintenance delay from the first permitted cycle"
          + ("" if contended else ", offers alone"), KINDS, contended)


class BoundMissed(AssertionError):
    """The simulation stopped on the delay bound and on nothing else."""


# Cases that fail on the block as it is, with the reason seen
FAILING = {}


def cases():
    for offers in ("alone", "all"):
        marks = [pytest.mark.xfail(strict=True, raises=BoundMissed, reason=FAILING[offers])] \
            if offers in FAILING else []
        yield pytest.param(offers, marks=marks)


@pytest.mark.parametrize("offers", list(cases()))
def test_maint_delay(offers, capfd):
    try:
        run_sim(name="unit_sched/rtl", toplevel="tb_sched", test_module="test_maint_delay",
                test_dir=Path(__file__).parent, sources=sources(),
                parameters={"USE_TIMING_RTL": 1}, testcase="delay_under_traffic",
                extra_env={"SCHED_TIMING": "rtl", "DELAY_OFFERS": offers})
    # cocotb's runner ends a failed simulation with SystemExit
    except (AssertionError, SystemExit) as failure:
        out = capfd.readouterr()
        if BOUND_MISSED in out.out + out.err:
            raise BoundMissed(str(failure)) from failure
        raise
