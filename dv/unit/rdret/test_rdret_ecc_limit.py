"""Read return path: ECC events beyond the 4,095 that can be pending."""

import json
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "secded"))

from secded_model import CORRECTED, UNCORRECTABLE, decode  # noqa: E402
from test_rdret import BASE, Bench, play, reset, start_clocks  # noqa: E402

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases" / "rdret_ecc_limit_seeds.json"
PENDING_LIMIT = 4095
# An event reaches the register block at most 64 register cycles after its burst while fewer
# than 32 events wait, and the register clock is no faster than the memory clock
EVENT_LATENCY = 64

# BL16 reads back to back on both sub-channels, every response taken
STORM = dict(BASE, sizes=[2, 4, 8], read_rate=0.9, fwd_rate=0.0, cpl_rate=0.0, issue_rate=1.0,
             rsp_ready_rate=1.0, cl=30, max_wait_cycles=4000)


def seed_for(name):
    return json.loads(CASES.read_text())[name]


class EccBench(Bench):
    """The bench of test_rdret, which also notes per memory cycle the events that the
    sectors completed in that cycle bring, the latest burst of each kind, and every event
    on ecc_evt_o."""

    def __init__(self, dut, seed, cfg):
        super().__init__(dut, seed, cfg)
        self.read_addr = {}         # response ID -> address of its bursts as events carry it
        self.sector_outcomes = [[], []]
        self.arrivals = []          # (memory cycle, corrected beats, uncorrectable sectors)
        self.latest = {"ce": None, "ue": None}
        self.events = []            # (memory cycle, kind, address)

    def new_read(self):
        info = super().new_read()
        if info is not None:
            rsp_id = info >> 6 & 0x3FF
            for sc in range(2):
                for item in self.rd_queue[sc][-4:]:
                    if item[5] == rsp_id:
                        self.read_addr[rsp_id] = (sc,) + item[3]
        return info

    def mem_drive(self):
        # The beats of this cycle, before the bench takes them off its schedule. A sector is
        # complete with its eighth beat, and the sectors of sub-channel 1 count after those
        # of sub-channel 0 of the same cycle.
        ce = ue = 0
        for sc in range(2):
            for b in range(8):
                entry = self.beat_schedule[sc].get(8 * self.mem_cycle + b)
                if entry is None:
                    continue
                self.sector_outcomes[sc].append(decode(entry[0])[1])
                if len(self.sector_outcomes[sc]) < 8:
                    continue
                assert entry[1] is not None, "test error: a sector ends on a beat without its read"
                corrected = self.sector_outcomes[sc].count(CORRECTED)
                bad = UNCORRECTABLE in self.sector_outcomes[sc]
                self.sector_outcomes[sc] = []
                ce += corrected
                ue += int(bad)
                if corrected:
                    self.latest["ce"] = self.read_addr[entry[1]]
                if bad:
                    self.latest["ue"] = self.read_addr[entry[1]]
        if ce or ue:
            self.arrivals.append((self.mem_cycle, ce, ue))
        super().mem_drive()

    def mem_observe(self):
        super().mem_observe()
        value = int(self.dut.ecc_evt_o.value)
        ce, ue, daddr = value >> 33 & 1, value >> 32 & 1, value & 0xFFFFFFFF
        assert not (ce and ue), f"memory cycle {self.mem_cycle}: two events in one cycle"
        if ce or ue:
            fields = (daddr >> 31, daddr >> 30 & 1, daddr >> 27 & 7, daddr >> 25 & 3,
                      daddr >> 7 & 0x3FFFF, daddr & 0x7F)
            self.events.append((self.mem_cycle, "ce" if ce else "ue", fields))


def pending_model(arrivals, kind):
    """Events of one kind sent with counters of 12 bits that saturate at 4,095, one event per
    memory cycle, the other kind absent. Whether a cycle's arrivals meet the limit before or
    after that cycle's event leaves is not specified, so both orders are run. Returns the
    smallest and largest count of events sent, and whether any arrival met the limit."""
    column = 1 if kind == "ce" else 2
    totals, limited = [], False
    for send_first in (True, False):
        pending = sent = 0
        cycle = arrivals[0][0]
        queue = list(arrivals)
        while queue or pending:
            added = queue.pop(0)[column] if queue and queue[0][0] == cycle else 0
            if send_first:
                send = int(pending > 0)
                pending = pending - send + added
            else:
                pending += added
                send = int(pending > 0)
            limited |= pending > PENDING_LIMIT
            pending = min(pending, PENDING_LIMIT)
            if not send_first:
                pending -= send
            sent += send
            cycle += 1
        totals.append(sent)
    return min(totals), max(totals), limited


async def storm(dut, name, kind, cycles):
    """Every beat of every host read carries a single-bit error (kind ce) or a double-bit
    error (kind ue) for the given memory cycles, so that more events arrive than the one per
    cycle that leaves, then the backlog drains."""
    cfg = dict(STORM, single_rate=1.0 if kind == "ce" else 0.0,
               double_rate=1.0 if kind == "ue" else 0.0)
    await start_clocks(dut)
    await reset(dut)
    bench = EccBench(dut, seed_for(name), cfg)
    await play(dut, bench, cycles)
    last_arrival = bench.arrivals[-1][0]
    while bench.mem_cycle < last_arrival + PENDING_LIMIT + EVENT_LATENCY + 200:
        await RisingEdge(dut.clk_mem_i)

    arrived = sum(entry[1 if kind == "ce" else 2] for entry in bench.arrivals)
    low, high, limited = pending_model(bench.arrivals, kind)
    sent = [event for event in bench.events if event[1] == kind]
    other = len(bench.events) - len(sent)
    dut._log.info("%s: %d events arrived in %d memory cycles, %d sent, model %d to %d, "
                  "first event in cycle %d, last arrival in %d, last event in %d",
                  kind, arrived, last_arrival - bench.arrivals[0][0] + 1, len(sent), low, high,
                  sent[0][0] if sent else -1, last_arrival, sent[-1][0] if sent else -1)
    assert limited, "test error: the pending events never passed the limit"
    assert other == 0, f"{other} events of the other kind"
    assert low <= len(sent) <= high, \
        f"{len(sent)} {kind} events sent of {arrived}, expected {low} to {high} with saturation at 4,095"

    # One event per cycle from the first until the backlog is empty
    gaps = [(a[0], b[0]) for a, b in zip(sent, sent[1:]) if b[0] != a[0] + 1]
    assert not gaps, f"cycles without an event while events were pending: {gaps[:4]}"
    # The backlog at the last arrival is at the limit, and no more than that is sent after it
    tail = sent[-1][0] - last_arrival
    assert PENDING_LIMIT - 1 <= tail <= PENDING_LIMIT + EVENT_LATENCY, \
        f"{tail} cycles of events after the last arrival, expected a backlog of 4,095"
    assert sent[-1][2] == bench.latest[kind], \
        f"last event names {sent[-1][2]}, the latest burst with an error is {bench.latest[kind]}"
    return bench


@cocotb.test()
async def corrected_beyond_limit(dut):
    await storm(dut, "corrected_beyond_limit", "ce", 700)


@cocotb.test()
async def uncorrectable_beyond_limit(dut):
    await storm(dut, "uncorrectable_beyond_limit", "ue", 5600)


def test_rdret_ecc_limit():
    from lmb_runner import run_sim
    run_sim(name="unit_rdret", toplevel="lmb_rdret", test_module="test_rdret_ecc_limit",
            test_dir=Path(__file__).parent, filelists=["sim_models.f", "rdret.f"])
