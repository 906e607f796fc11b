"""Self-tests of the testbench models, run without a simulator."""

import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from lmb_ddr5 import (ACT, MPC, MRW, NOP, PRE, PREAB, RD, REFAB, REFSB, TIMING_RESET, WR,  # noqa: E402
                      Ddr5SubChannel, decode_first, encode_command)
from lmb_format import (KIND_READ, KIND_RESP, KIND_WRITE, MODE_DELTA8, MODE_DELTA16, MODE_FULL,  # noqa: E402
                        RESP_DATA, RESP_ERROR, RESP_WRITE_DONE, STATUS_ADDRESS, STATUS_DEST,
                        STATUS_FORMAT, STATUS_OK, STATUS_RETIRED, TYPE_READ, TYPE_WRITE, ECC_CLEAN, ECC_CORRECTED,
                        ECC_UNCORRECTABLE, ecc_decode, ecc_encode, unpack_head)
from lmb_link_host import (LinkEndpoint, Request, build_packet, build_response_packet,  # noqa: E402
                           choose_mode, group_requests, parse_response_packet)
from lmb_ref import AddressMap, ReferenceModel  # noqa: E402


# Reference model, hand-worked examples

def test_ecc_hand_worked():
    # d[0] has column 7, so c[2:0] = 1 and the overall parity bit is 0
    assert ecc_encode(1) == 1 | 0x07 << 32
    # d[31] has column 98 = 0b1100010
    assert ecc_encode(1 << 31) == 1 << 31 | 0x62 << 32
    assert ecc_encode(0) == 0
    # two data bits with columns 7 and 11 give c = 0b1100 and even parity
    assert ecc_encode(3) == 3 | 0x0C << 32


def test_ecc_single_and_double():
    rng = random.Random(5)
    for _ in range(200):
        data = rng.getrandbits(32)
        beat = ecc_encode(data)
        assert ecc_decode(beat) == (data, ECC_CLEAN)
        bit = rng.randrange(40)
        assert ecc_decode(beat ^ 1 << bit) == (data, ECC_CORRECTED)
        other = (bit + rng.randrange(1, 40)) % 40
        assert ecc_decode(beat ^ 1 << bit ^ 1 << other)[1] == ECC_UNCORRECTABLE


def test_address_map_hand_worked():
    amap = AddressMap()
    # bit 8 sub-channel, 9 rank, 12:10 bank group, 14:13 bank, 18:15 C9:C6, row from bit 19
    address = 1 << 8 | 0b101 << 10 | 0b10 << 13 | 0b0011 << 15 | 0x2A << 19 | 0b110 << 5 | 0b011 << 2
    assert amap.locate(address) == (1, 0, 5, 2, 0x2A, 0b0011 << 6 | 0b110 << 3 | 0b011)


def test_reference_read_packet():
    model = ReferenceModel(dest_id=7)
    requests = [Request(0, 3, 64, 0x1000), Request(0, 4, 32, 0x1003)]
    raw = build_packet(TYPE_READ, requests, 7)
    head = unpack_head(raw)
    # two 5-byte messages after the head make 18 bytes, padded to 24
    assert head["mode"] == MODE_DELTA8 and head["length"] == 3 and len(raw) == 24
    outcome = model.packet(1, raw)
    assert [(e.rid, e.kind, e.status) for e in outcome.responses] == [(3, RESP_DATA, 0), (4, RESP_DATA, 0)]
    assert len(outcome.responses[0].data) == 64


def test_reference_same_class_order():
    model = ReferenceModel(dest_id=1)
    data_a = bytes(range(64))
    data_b = bytes(range(100, 132))
    requests = [Request(1, 1, 64, 0x40, data_a), Request(0, 2, 64, 0x40),
                Request(1, 3, 32, 0x41, data_b), Request(0, 4, 64, 0x40)]
    outcome = model.packet(2, build_packet(TYPE_WRITE, requests, 1))
    by_id = {e.rid: e for e in outcome.responses}
    assert by_id[1].kind == RESP_WRITE_DONE
    assert by_id[2].data == data_a
    assert by_id[4].data == data_a[:32] + data_b


def test_reference_errors():
    model = ReferenceModel(dest_id=1)
    # destination mismatch answers every message with status 3
    outcome = model.packet(1, build_packet(TYPE_READ, [Request(0, 10, 32, 8), Request(0, 11, 32, 9)], 2))
    assert [(e.rid, e.status) for e in outcome.responses] == [(10, STATUS_DEST), (11, STATUS_DEST)]
    # count 3 but room for two messages in a 3-word packet
    raw = build_packet(TYPE_READ, [Request(0, 12, 32, 8), Request(0, 13, 32, 9)], 1, mode=MODE_FULL,
                       count=3, length=3)
    outcome = model.packet(1, raw)
    assert [(e.rid, e.status) for e in outcome.responses] == [(12, STATUS_FORMAT), (13, STATUS_FORMAT)]
    # misaligned 64-byte read, a read crossing its block, a read past the capacity
    model.map.capacity = 1
    raw = build_packet(TYPE_READ, [Request(0, 14, 64, 1), Request(0, 15, 128, 6), Request(0, 16, 32, 7),
                                   Request(0, 17, 32, 2048)], 1)
    outcome = model.packet(1, raw)
    assert [e.status for e in outcome.responses] == [STATUS_ADDRESS, STATUS_ADDRESS, 0, STATUS_ADDRESS]
    # an ID that is in flight is dropped
    outcome = model.packet(1, build_packet(TYPE_READ, [Request(0, 16, 32, 3)], 1))
    assert outcome.dropped_ids == [16] and not outcome.responses
    # write message in a read packet
    raw = build_packet(TYPE_READ, [Request(1, 20, 32, 3, bytes(32))], 1)
    outcome = model.packet(1, raw)
    assert [(e.rid, e.kind, e.status) for e in outcome.responses] == [(20, RESP_ERROR, STATUS_FORMAT)]
    # address mode 3 is a fault with no response
    raw = bytearray(build_packet(TYPE_READ, [Request(0, 21, 32, 3)], 1))
    raw[0] |= 3 << 2
    assert model.packet(1, bytes(raw)).fault


def answer(rid, kind, status=STATUS_OK, size_field=1):
    return {"rid": rid, "status": status, "size_field": size_field, "kind": kind, "reserved": 0}


# unit 0x48 lies on sub-channel 1, rank 0 under the reset map, so on rank bit 2
WINDOW_UNIT = 0x48
WINDOW_BIT = 2


def test_reference_return_window():
    model = ReferenceModel(dest_id=1, retire_mask=1 << WINDOW_BIT)
    assert model.rank_of(WINDOW_UNIT)[1] == WINDOW_BIT
    old = model.read_bytes(WINDOW_UNIT, 64)[0]
    outcome = model.packet(1, build_packet(TYPE_READ, [Request(0, 1, 64, WINDOW_UNIT)], 1))
    assert outcome.responses[0].status == STATUS_RETIRED

    # while the return is committed: a write, a read of it and a second write, in one class
    model.open_window(WINDOW_BIT)
    first, second = bytes(range(64)), bytes(range(64, 128))
    model.packet(2, build_packet(TYPE_WRITE, [Request(1, 2, 64, WINDOW_UNIT, first), Request(0, 3, 64, WINDOW_UNIT),
                                              Request(1, 4, 64, WINDOW_UNIT, second)], 1))
    model.close_window(WINDOW_BIT, retired=False)
    model.packet(2, build_packet(TYPE_WRITE, [Request(0, 5, 64, WINDOW_UNIT)], 1))
    assert model.check_response(answer(1, RESP_ERROR, STATUS_RETIRED), None) == []

    # the first write got status 5, so the read that was served sees the data from before it
    assert model.check_response(answer(2, RESP_ERROR, STATUS_RETIRED), None) == []
    assert model.check_response(answer(3, RESP_DATA), old) == []
    assert model.check_response(answer(4, RESP_WRITE_DONE), None) == []
    assert model.check_response(answer(5, RESP_DATA), second) == []
    assert model.read_bytes(WINDOW_UNIT, 64)[0] == second and not model.open_writes


def test_reference_return_window_order():
    model = ReferenceModel(dest_id=1, retire_mask=1 << WINDOW_BIT)
    model.open_window(WINDOW_BIT)
    data = bytes(range(64))
    model.packet(2, build_packet(TYPE_WRITE, [Request(1, 1, 64, WINDOW_UNIT, data), Request(0, 2, 64, WINDOW_UNIT)], 1))
    model.packet(1, build_packet(TYPE_READ, [Request(0, 3, 64, WINDOW_UNIT + 32)], 1))

    # a read served before the write's completion arrives says that the write executed
    assert model.check_response(answer(2, RESP_DATA), data) == []
    errors = model.check_response(answer(1, RESP_ERROR, STATUS_RETIRED), None)
    assert len(errors) == 1 and "showed that write ID 1 executed" in errors[0]
    # the read class has its own order
    assert model.check_response(answer(3, RESP_ERROR, STATUS_RETIRED), None) == []

    # status 5 after a request of the same class was served
    model.packet(2, build_packet(TYPE_WRITE, [Request(1, 4, 64, WINDOW_UNIT, data), Request(0, 5, 64, WINDOW_UNIT)], 1))
    assert model.check_response(answer(4, RESP_WRITE_DONE), None) == []
    errors = model.check_response(answer(5, RESP_ERROR, STATUS_RETIRED), None)
    assert len(errors) == 1 and "sent before it in class 2 was served" in errors[0]


def test_reference_retire_window():
    model = ReferenceModel(dest_id=1)
    model.open_window(WINDOW_BIT)
    data = bytes(range(64))
    model.packet(2, build_packet(TYPE_WRITE, [Request(1, 1, 64, WINDOW_UNIT, data), Request(0, 2, 64, WINDOW_UNIT),
                                              Request(0, 3, 32, WINDOW_UNIT)], 1))
    model.close_window(WINDOW_BIT, retired=True)
    assert model.check_response(answer(1, RESP_WRITE_DONE), None) == []
    assert model.check_response(answer(2, RESP_ERROR, STATUS_RETIRED), None) == []
    # served after a request that got status 5 in the same class
    assert model.check_response(answer(3, RESP_DATA, size_field=0), data[:32])
    outcome = model.packet(1, build_packet(TYPE_READ, [Request(0, 4, 64, WINDOW_UNIT)], 1))
    assert outcome.responses[0].status == STATUS_RETIRED


def test_delta_modes():
    assert choose_mode([100, 200]) == (MODE_DELTA8, 150)
    assert choose_mode([0, 2047])[0] == MODE_DELTA16
    assert choose_mode([0, 1 << 20])[0] == MODE_FULL
    groups = group_requests([Request(0, i, 64, i * 2048 * 32) for i in range(4)])
    assert all(len(g) == 1 for g in groups)
    # eight 64-byte reads in a 64 KB window fill one flit exactly
    raw = build_packet(TYPE_READ, [Request(0, i, 64, 0x800 * 7 + i * 250) for i in range(8)], 0)
    assert len(raw) == 56


def test_hand_built_narrow_delta():
    model = ReferenceModel(dest_id=0)
    # the intended unit is base + 200, but an 8-bit field holds 200 - 256
    raw = build_packet(TYPE_READ, [Request(0, 5, 32, 1000 + 200)], 0, mode=MODE_DELTA8, base=1000)
    outcome = model.packet(1, raw)
    assert outcome.responses[0].address == 1000 - 56


# Host link against a loopback of itself

class LoopbackPeer:
    """A block stand-in that answers every request through the reference model."""

    def __init__(self, dest, rng):
        self.model = ReferenceModel(dest_id=dest)
        self.dest = dest
        self.link = LinkEndpoint("peer", [KIND_RESP], [KIND_READ, KIND_WRITE], [KIND_READ, KIND_WRITE], 64,
                                 replay_timeout=300, rng=rng, release_delay=(0, 6), on_packet=self.on_packet)
        self.queue = []

    def on_packet(self, kind, raw):
        outcome = self.model.packet(1 if kind == KIND_READ else 2, raw)
        for expected in outcome.responses:
            self.model.in_flight.pop(expected.rid)
            self.queue.append((expected.rid, expected.status, expected.size_field, expected.kind, expected.data))
        while self.queue:
            count = min(len(self.queue), random.Random(len(self.queue)).randint(1, 5))
            batch, self.queue = self.queue[:count], self.queue[count:]
            self.link.send(KIND_RESP, build_response_packet(batch, self.dest))


def run_loopback(seed, error_rate, drop_rate, cycles=30000):
    rng = random.Random(seed)
    dest = 9
    peer = LoopbackPeer(dest, random.Random(seed + 1))
    host_model = ReferenceModel(dest_id=dest)
    failures = []

    def on_response(kind, raw):
        entries, problems = parse_response_packet(raw, dest)
        failures.extend(problems)
        for response, data in entries:
            failures.extend(host_model.check_response(response, data))

    host = LinkEndpoint("host", [KIND_READ, KIND_WRITE], [KIND_RESP], [KIND_RESP], 8, replay_timeout=250,
                        rng=random.Random(seed + 2), release_delay=(0, 20), on_packet=on_response)
    lines = {"down": [], "up": []}
    latency = 5
    sent = 0
    rid = 0
    for now in range(cycles):
        for name, receiver in (("down", peer.link), ("up", host)):
            arrived = [f for t, f in lines[name] if t <= now]
            lines[name] = [(t, f) for t, f in lines[name] if t > now]
            for flit in arrived:
                receiver.receive(flit)
        host.tick()
        peer.link.tick()
        if now < cycles - 8000 and host.state == "up" and rng.random() < 0.3 and len(host_model.in_flight) < 200:
            cls = rng.choice((1, 2))
            requests = []
            for _ in range(rng.randint(1, 8)):
                size = rng.choice((32, 64, 128, 256))
                unit = rng.randrange(0, 1 << 12) & ~(size // 32 - 1) if size >= 64 else rng.randrange(0, 1 << 12)
                unit = unit - unit % 8 + min(unit % 8, 8 - size // 32)
                # reads of the read class stay below the region that writes use
                unit = unit % (1 << 11) + (0 if cls == 1 else 1 << 11)
                op = 1 if cls == 2 and rng.random() < 0.6 else 0
                data = bytes(rng.getrandbits(8) for _ in range(size)) if op else None
                requests.append(Request(op, rid, size, unit, data))
                rid = (rid + 1) & 0x3FF
            for group in group_requests(requests):
                raw = build_packet(TYPE_READ if cls == 1 else TYPE_WRITE, group, dest)
                host_model.packet(cls, raw)
                host.send(KIND_READ if cls == 1 else KIND_WRITE, raw)
                sent += len(group)
        for name, sender in (("down", host), ("up", peer.link)):
            flit = sender.transmit()
            draw = rng.random()
            if draw < drop_rate:
                continue
            if draw < drop_rate + error_rate:
                flit = bytearray(flit)
                flit[rng.randrange(64)] ^= 1 << rng.randrange(8)
                flit = bytes(flit)
            lines[name].append((now + latency, flit))
    return sent, host, peer, host_model, failures


@pytest.mark.parametrize("error_rate,drop_rate", [(0.0, 0.0), (0.02, 0.0), (0.01, 0.01)])
def test_link_loopback(error_rate, drop_rate):
    sent, host, peer, host_model, failures = run_loopback(11, error_rate, drop_rate)
    failures += host.problems + peer.link.problems
    for endpoint in (host, peer.link):
        for parser in endpoint.parsers.values():
            failures += parser.problems
    assert sent > 500
    assert not failures, failures[:5]
    assert not host_model.in_flight, sorted(host_model.in_flight)[:10]
    if error_rate or drop_rate:
        assert host.stats["naks_sent"] + peer.link.stats["naks_sent"] > 0
        assert host.stats["duplicates"] + peer.link.stats["duplicates"] + host.stats["timer_replays"] \
            + peer.link.stats["timer_replays"] + host.stats["replays"] > 0


# Device model against directed command sequences

def run_commands(sequence, timing=None, **options):
    """sequence is a list of (tck, rank, name, fields). Returns the device after the run."""
    device = Ddr5SubChannel(0, timing or TIMING_RESET, **options)
    device.set_dram_reset(1, 0)
    by_cycle = {}
    for tck, rank, name, fields in sequence:
        words = encode_command(name, **fields)
        for offset, word in enumerate(words):
            slot = by_cycle.setdefault((tck + offset) // 4, ([0] * 4, [3] * 4))
            slot[0][(tck + offset) % 4] = word
            if offset == 0:
                slot[1][(tck + offset) % 4] = 3 & ~(1 << rank)
    last = max(by_cycle) + 40
    for cycle in range(last):
        ca, cs = by_cycle.get(cycle, ([0] * 4, [3] * 4))
        device.cycle(cycle, ca, cs)
    return device


def test_decode_round_trip():
    for name in (ACT, RD, WR, MRW, PRE, PREAB, REFAB, REFSB, MPC, NOP):
        assert decode_first(encode_command(name)[0]) == name


def legal_sequence():
    t = TIMING_RESET
    seq = [(0, 0, ACT, {"bank_group": 1, "bank": 2, "row": 77})]
    seq.append((t["T_RCD"], 0, RD, {"bank_group": 1, "bank": 2, "column": 64}))
    # a different bank group after tRRD_S, then four more ACTs spread past tFAW
    seq.append((8, 0, ACT, {"bank_group": 2, "bank": 0, "row": 5}))
    seq.append((16, 0, ACT, {"bank_group": 3, "bank": 0, "row": 5}))
    seq.append((24, 0, ACT, {"bank_group": 4, "bank": 0, "row": 5}))
    seq.append((32, 0, ACT, {"bank_group": 5, "bank": 0, "row": 5}))
    seq.append((200, 0, PREAB, {}))
    seq.append((200 + t["T_RP"], 0, REFAB, {}))
    return seq


def test_device_legal_sequence():
    device = run_commands(legal_sequence())
    assert device.violations == [], device.violations


@pytest.mark.parametrize("case,expected", [
    ("trcd", "tRCD"), ("tfaw", "tFAW"), ("trrd_l", "tRRD_L"), ("tccd_l", "tCCD"),
    ("trtw", "tRTW"), ("trfc", "tRFC"), ("closed", "closed"), ("odd", "odd tCK"),
    ("tras", "tRAS"), ("refsb_1x", "1x"), ("twr", "tWR"), ("tppd", "tPPD"), ("tmrd", "tMRD")])
def test_device_flags_violation(case, expected):
    t = TIMING_RESET
    b = {"bank_group": 0, "bank": 0}
    seq = {
        "trcd": [(0, 0, ACT, b), (t["T_RCD"] - 2, 0, RD, b)],
        "tfaw": [(i * 8, 0, ACT, {"bank_group": i, "bank": 0}) for i in range(5)],
        "trrd_l": [(0, 0, ACT, b), (8, 0, ACT, {"bank_group": 0, "bank": 1})],
        "tccd_l": [(0, 0, ACT, b), (40, 0, RD, b), (48, 0, RD, b)],
        "trtw": [(0, 0, ACT, b), (40, 0, RD, b), (48, 0, WR, {"bank_group": 0, "bank": 0})],
        "trfc": [(0, 0, REFAB, {}), (100, 0, ACT, b)],
        "closed": [(0, 0, RD, b)],
        "odd": [(1, 0, PRE, b)],
        "tras": [(0, 0, ACT, b), (40, 0, PRE, b)],
        "refsb_1x": [(0, 0, REFSB, {"bank": 1})],
        "twr": [(0, 0, ACT, b), (40, 0, WR, b), (120, 0, PRE, b)],
        "tppd": [],
        "tmrd": [(0, 0, MRW, {"address": 8, "operand": 1}), (20, 0, MPC, {"operand": 5})],
    }[case]
    if case == "tfaw":
        # four ACTs at tRRD_S spacing end exactly at the reset tFAW, so widen the window
        timing = dict(t)
        timing["T_FAW"] = 40
        device = run_commands(seq, timing)
    elif case == "tppd":
        # two PREs one tCK apart would sit in an odd phase, so use a set with tPPD of 4
        timing = dict(t)
        timing["T_PPD"] = 4
        device = run_commands([(0, 0, PRE, b), (2, 0, PRE, {"bank_group": 1, "bank": 0})], timing)
    else:
        device = run_commands(seq)
    assert any(expected in v for v in device.violations), device.violations


def test_device_data_and_injection():
    t = TIMING_RESET
    device = Ddr5SubChannel(0, t, cl=36, cwl=34)
    device.set_dram_reset(1, 0)
    b = {"bank_group": 2, "bank": 1}
    plan = {0: (ACT, dict(b, row=9)), 40: (WR, dict(b, column=0x40)), 400: (RD, dict(b, column=0x40))}
    written = [ecc_encode(0x1000 + i) for i in range(16)]
    reads = {}
    for cycle in range(200):
        ca, cs = [0] * 4, [3] * 4
        for phase in range(4):
            tck = cycle * 4 + phase
            for start, (name, fields) in plan.items():
                words = encode_command(name, **fields)
                if start <= tck < start + len(words):
                    ca[phase] = words[tck - start]
                    if tck == start:
                        cs[phase] = 0b10
        device.cycle(cycle, ca, cs)
        wr_due = [beat for (c, beat) in device.write_beats if c == cycle]
        rd_due = [beat for (c, beat) in device.read_beats if c == cycle]
        wr_en = sum(1 << beat for beat in wr_due)
        rd_en = sum(1 << beat for beat in rd_due)
        beats = [0] * 8
        for beat in wr_due:
            index = (cycle * 8 + beat) - 2 * (40 + 34)
            beats[beat] = written[index]
        out = device.data_cycle(cycle, rd_en, wr_en, 0, beats)
        for beat, value in out.items():
            reads[(cycle * 8 + beat) - 2 * (400 + 36)] = value
    assert device.violations == []
    assert [reads[i] for i in range(16)] == written
    device.flip(0, 2, 1, 9, 0x40 + 3, [5])
    assert ecc_decode(device.beat(0, 2, 1, 9, 0x43)) == (0x1003, ECC_CORRECTED)
    device.flip(0, 2, 1, 9, 0x40 + 4, [5, 33])
    assert ecc_decode(device.beat(0, 2, 1, 9, 0x44))[1] == ECC_UNCORRECTABLE


def test_device_refresh_debt():
    t = TIMING_RESET
    # no refresh at all: the debt passes the postponement limit after about six intervals
    device = Ddr5SubChannel(0, t, ref_trefi=400, postpone=4, refresh_tolerance=0)
    device.set_dram_reset(1, 0)
    for cycle in range(700):
        device.cycle(cycle, [0] * 4, [3] * 4)
        device.check_refresh_debt(cycle * 4)
    assert any("refresh debt" in v for v in device.violations)
    # one REFab per interval keeps the debt at zero
    timing = dict(t)
    timing["T_RFC1"] = 100
    seq = [(400 * k + 8, 0, REFAB, {}) for k in range(1, 7)] + [(400 * k + 12, 1, REFAB, {}) for k in range(1, 7)]
    device = run_commands(sorted(seq), timing, ref_trefi=400, postpone=4, refresh_tolerance=0)
    assert device.violations == [], device.violations
