"""Unit tests of lmb_pktdec against the reference decoder in pktdec_model."""

import json
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from pktdec_model import (MODE_DELTA8, MODE_DELTA16, MODE_FULL, MODE_RSVD, PKT_READ, PKT_RESP,
                          PKT_WRITE, ST_ADDR, ST_OK, Msg, Packet, Request, build_packet, decode,
                          frame, head_word)

DEST = 0x5A
LANES = int(os.environ.get("PKTDEC_LANES", "4"))
REQ_W = 67
CLK_PS = 1740
CASES = Path(os.environ.get("PKTDEC_SEEDS",
                            Path(__file__).resolve().parents[2] / "tests" / "cases" / "pktdec_seeds.json"))


def seed_for(name):
    return json.loads(CASES.read_text())[name]


def flit_value(flit):
    return (flit.head_offset << 448) | int.from_bytes(flit.payload, "little")


def unpack_req(v):
    return Request(write=(v >> 66) & 1, id=(v >> 56) & 0x3FF, addr=(v >> 24) & 0xFFFFFFFF,
                   size_m1=(v >> 21) & 7, prio=(v >> 19) & 3, thread=(v >> 11) & 0xFF,
                   timeout=(v >> 3) & 0xFF, status=v & 7)


class Bench:
    def __init__(self, dut, seed, rready=1.0, wready=1.0, dready=1.0, gap=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rready, self.wready, self.dready, self.gap = rready, wready, dready, gap
        self.rreqs, self.wreqs, self.wdata = [], [], []
        self.lane_log = []
        self.accepted = []
        self.wreq_log = []
        self.faults = 0
        self.errs = 0
        self.cycle = 0
        self.next_id = 0

    def new_id(self):
        self.next_id = (self.next_id + 1) % 1024
        return self.next_id

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.cfg_i.value = DEST << 12
        dut.link_up_i.value = 1
        dut.rd_valid_i.value = 0
        dut.wr_valid_i.value = 0
        dut.rd_flit_i.value = 0
        dut.wr_flit_i.value = 0
        dut.rreq_ready_i.value = 0
        dut.wreq_ready_i.value = 0
        dut.wdat_ready_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLK_PS, unit="ps").start())
        await ClockCycles(dut.clk_i, 4)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            dut.rreq_ready_i.value = int(self.rng.random() < self.rready)
            dut.wreq_ready_i.value = int(self.rng.random() < self.wready)
            dut.wdat_ready_i.value = int(self.rng.random() < self.dready)
            await ReadOnly()
            self.cycle += 1
            valid = dut.rreq_valid_o.value.to_unsigned()
            if valid and dut.rreq_ready_i.value == 1:
                lanes = dut.rreq_o.value.to_unsigned()
                n = 0
                for k in range(LANES):
                    if valid >> k & 1:
                        self.rreqs.append(unpack_req(lanes >> (REQ_W * k) & ((1 << REQ_W) - 1)))
                        n += 1
                self.lane_log.append((self.cycle, n))
            if dut.wreq_valid_o.value == 1 and dut.wreq_ready_i.value == 1:
                self.wreqs.append(unpack_req(dut.wreq_o.value.to_unsigned()))
                self.wreq_log.append(self.cycle)
            if dut.wdat_valid_o.value == 1 and dut.wdat_ready_i.value == 1:
                v = dut.wdat_o.value.to_unsigned()
                self.wdata.append(((v & ((1 << 512) - 1)).to_bytes(64, "little"), v >> 512 & 1))
            evt = dut.evt_o.value.to_unsigned()
            self.faults += evt >> 1 & 1
            self.errs += evt & 1

    async def drive(self, cls, flits, gap=None):
        dut = self.dut
        valid = dut.rd_valid_i if cls == "read" else dut.wr_valid_i
        ready = dut.rd_ready_o if cls == "read" else dut.wr_ready_o
        data = dut.rd_flit_i if cls == "read" else dut.wr_flit_i
        gap = self.gap if gap is None else gap
        for flit in flits:
            while self.rng.random() < gap:
                valid.value = 0
                await RisingEdge(dut.clk_i)
            valid.value = 1
            data.value = flit_value(flit)
            waited = 0
            while True:
                waited += 1
                assert waited < 5000, f"{cls} flit not taken for 5000 cycles"
                await ReadOnly()
                took = ready.value == 1
                if took:
                    self.accepted.append((cls, self.cycle))
                await RisingEdge(dut.clk_i)
                if took:
                    break
        valid.value = 0

    async def wait_for(self, nr, nw, nd, limit, settle=64):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if len(self.rreqs) >= nr and len(self.wreqs) >= nw and len(self.wdata) >= nd:
                break
        else:
            raise AssertionError(f"watchdog after {limit} cycles: {len(self.rreqs)}/{nr} read, "
                                 f"{len(self.wreqs)}/{nw} write requests, {len(self.wdata)}/{nd} data")
        await ClockCycles(self.dut.clk_i, settle)


def compare(label, got, exp):
    gk = [r.key() for r in got]
    ek = [r.key() for r in exp]
    for i, (g, e) in enumerate(zip(gk, ek)):
        assert g == e, f"{label} request {i}: got {got[i]}, expected {exp[i]}"
    assert len(gk) == len(ek), f"{label}: {len(gk)} requests, expected {len(ek)}"


def check(bench, rd=None, wr=None):
    faults = errs = 0
    if rd is not None:
        compare("read class", bench.rreqs, rd.reqs)
        faults += rd.faults
        errs += rd.err_pkts
    if wr is not None:
        compare("write class", bench.wreqs, wr.reqs)
        assert len(bench.wdata) == len(wr.wdata), \
            f"{len(bench.wdata)} data entries, expected {len(wr.wdata)}"
        for i, (g, e) in enumerate(zip(bench.wdata, wr.wdata)):
            assert g == (e[0], int(e[1])), f"data entry {i} differs"
        faults += wr.faults
        errs += wr.err_pkts
    assert bench.faults == faults, f"{bench.faults} fault events, expected {faults}"
    assert bench.errs == errs, f"{bench.errs} error-response events, expected {errs}"


# Request generation

def valid_place(rng, size_m1):
    sectors = [s for s in range(8) if s + size_m1 <= 7 and (size_m1 == 0 or s % 2 == 0)]
    return rng.choice(sectors)


def rand_msgs(bench, n, write_prob=0.0, bad_prob=0.0):
    rng = bench.rng
    spread = rng.choice([10, 3000, 1 << 29])
    center = rng.randrange(1 << 28, (1 << 32) - (1 << 28)) >> 3
    msgs = []
    for _ in range(n):
        size_m1 = rng.randrange(8)
        block = center + rng.randrange(-spread, spread + 1)
        sector = valid_place(rng, size_m1)
        if rng.random() < bad_prob:
            # Crosses its block or is misaligned
            sector = rng.choice([s for s in range(8) if s + size_m1 > 7 or (size_m1 and s % 2)]
                                or [7])
            if size_m1 == 0:
                size_m1 = 1
        write = int(rng.random() < write_prob)
        data = bytes(rng.randrange(256) for _ in range((size_m1 + 1) * 32)) if write else b""
        msgs.append(Msg(write, bench.new_id(), size_m1, (block << 3 | sector) & 0xFFFFFFFF,
                        rng.randrange(4), rng.randrange(256), rng.randrange(256), data))
    return msgs


def rand_read_packet(bench, n=None, bad_prob=0.0):
    n = n or bench.rng.randint(1, 16)
    return build_packet(PKT_READ, DEST, rand_msgs(bench, n, bad_prob=bad_prob))


def rand_write_packet(bench, n=None, bad_prob=0.0):
    n = n or bench.rng.randint(1, 16)
    return build_packet(PKT_WRITE, DEST, rand_msgs(bench, n, write_prob=0.7, bad_prob=bad_prob))


def junk(rng, n):
    return bytes(rng.randrange(1, 256) for _ in range(n))


# Tests

@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_reads_random(dut):
    """Random read packets in every address mode, fill words, gaps and backpressure."""
    bench = Bench(dut, seed_for("reads_random"), rready=0.7, gap=0.2)
    await bench.start()
    packets = [rand_read_packet(bench, bad_prob=0.05) for _ in range(200)]
    modes = {p.raw[0] >> 2 & 3 for p in packets}
    assert modes == {MODE_FULL, MODE_DELTA16, MODE_DELTA8}, f"modes {modes}"
    flits = frame(packets, bench.rng, fill_prob=0.1, prefix=junk(bench.rng, 16))
    exp = decode(flits, "read", DEST)
    assert len(exp.reqs) > 1000
    await bench.drive("read", flits)
    await bench.wait_for(len(exp.reqs), 0, 0, 20000)
    check(bench, rd=exp)
    assert any(n < LANES for _, n in bench.lane_log) and any(n == LANES for _, n in bench.lane_log)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_writes_random(dut):
    """Random write packets mixing reads and writes, with backpressure on both outputs."""
    bench = Bench(dut, seed_for("writes_random"), wready=0.6, dready=0.7, gap=0.2)
    await bench.start()
    packets = [rand_write_packet(bench, bad_prob=0.05) for _ in range(80)]
    flits = frame(packets, bench.rng, fill_prob=0.1)
    exp = decode(flits, "write", DEST)
    assert sum(r.write for r in exp.reqs) > 300 and sum(1 - r.write for r in exp.reqs) > 100
    await bench.drive("write", flits)
    await bench.wait_for(0, len(exp.reqs), len(exp.wdata), 60000)
    check(bench, wr=exp)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_both_classes(dut):
    """Both classes at once at full rate, with error packets in both, so that events
    of the two classes meet in one cycle."""
    bench = Bench(dut, seed_for("both_classes"))
    await bench.start()
    rpackets, wpackets = [], []
    for _ in range(30):
        rpackets += [rand_read_packet(bench) for _ in range(2)]
        rpackets.append(build_packet(PKT_READ, DEST ^ 1, rand_msgs(bench, 2)))
        wpackets.append(rand_write_packet(bench))
        wpackets.append(build_packet(PKT_WRITE, DEST ^ 2, rand_msgs(bench, 1)))
    rflits = frame(rpackets, bench.rng, 0.05)
    wflits = frame(wpackets, bench.rng, 0.05)
    rexp = decode(rflits, "read", DEST)
    wexp = decode(wflits, "write", DEST)
    assert rexp.err_pkts == 30 and wexp.err_pkts == 30
    cocotb.start_soon(bench.drive("read", rflits))
    await bench.drive("write", wflits)
    await bench.wait_for(len(rexp.reqs), len(wexp.reqs), len(wexp.wdata), 40000)
    check(bench, rd=rexp, wr=wexp)


def read_fault_cases(bench):
    """Malformed read packets, each with a note."""
    rng = bench.rng

    def msgs(n, **kw):
        return rand_msgs(bench, n, **kw)

    cases = []
    m = msgs(4)
    cases.append(("delta below zero", build_packet(PKT_READ, DEST, m, base=3, mode=MODE_DELTA8,
                                                   fields=[0xF0, 0x02, 0x80, 0x7C])))
    cases.append(("delta above 2^32", build_packet(PKT_READ, DEST, msgs(3), base=0xFFFFFFF0,
                                                   mode=MODE_DELTA16,
                                                   fields=[0x0100, 0x0008, 0xFFF8])))
    m = msgs(3)
    m[1].addr = m[0].addr + 300
    cases.append(("delta wider than its field",
                  build_packet(PKT_READ, DEST, m, base=m[0].addr, mode=MODE_DELTA8)))
    m = msgs(4)
    m[0].sector_note = None
    m[0].addr = (m[0].addr & ~7) | 6
    m[0].size_m1 = 3
    m[1].addr = (m[1].addr & ~7) | 3
    m[1].size_m1 = 1
    cases.append(("crossing and misaligned", build_packet(PKT_READ, DEST, m)))
    cases.append(("count above length", build_packet(PKT_READ, DEST, msgs(8), mode=MODE_DELTA16,
                                                     base=None, length=5)))
    cases.append(("count below length", build_packet(PKT_READ, DEST, msgs(3), mode=MODE_DELTA16,
                                                     length=7, junk=junk(rng, 64))))
    cases.append(("length below two", build_packet(PKT_READ, DEST, msgs(2), length=1)))
    cases.append(("length above maximum", build_packet(PKT_READ, DEST, msgs(2), length=600)))
    cases.append(("write type in read class", build_packet(PKT_WRITE, DEST, msgs(2))))
    cases.append(("response type", build_packet(PKT_RESP, DEST, msgs(2))))
    cases.append(("reserved address mode", build_packet(PKT_READ, DEST, msgs(2), mode=MODE_RSVD,
                                                        fields=[0, 0])))
    cases.append(("destination mismatch", build_packet(PKT_READ, DEST ^ 0x11, msgs(5))))
    m = msgs(5)
    m[2].write = 1
    cases.append(("write message in read packet", build_packet(PKT_READ, DEST, m)))
    return cases


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_read_faults(dut):
    """Every malformed read packet, each followed by valid packets."""
    bench = Bench(dut, seed_for("read_faults"), rready=0.8, gap=0.1)
    await bench.start()
    packets = []
    sentinels = []
    for note, bad in read_fault_cases(bench):
        packets.append(bad)
        after = [rand_read_packet(bench) for _ in range(4)]
        packets += after
        sentinels.append((note, after[-1]))
    flits = frame(packets, bench.rng, fill_prob=0.05)
    exp = decode(flits, "read", DEST)
    assert exp.faults == 5 and exp.err_pkts == 4, (exp.faults, exp.err_pkts)
    # The last packet after every case lies beyond the next marked head
    ids = {r.id for r in exp.reqs}
    for note, pkt in sentinels:
        first_id = int.from_bytes(pkt.raw[8:12], "little") >> 1 & 0x3FF
        assert first_id in ids, f"packets after '{note}' are not all decoded"
    await bench.drive("read", flits)
    await bench.wait_for(len(exp.reqs), 0, 0, 20000)
    check(bench, rd=exp)
    assert any(r.status == ST_ADDR for r in bench.rreqs)


def write_fault_cases(bench):
    rng = bench.rng

    def msgs(n, **kw):
        return rand_msgs(bench, n, write_prob=0.7, **kw)

    def natural(m, **kw):
        return len(build_packet(PKT_WRITE, DEST, m, **kw).raw) // 8

    cases = []
    m = msgs(4)
    cases.append(("sizes below length", build_packet(PKT_WRITE, DEST, m, length=natural(m) + 4,
                                                     junk=junk(rng, 32))))
    m = msgs(4)
    m[0].write = 1
    m[0].data = m[0].data or bytes((m[0].size_m1 + 1) * 32)
    cases.append(("sizes above length", build_packet(PKT_WRITE, DEST, m, length=natural(m) - 4)))
    m = msgs(3)
    cases.append(("count above length", build_packet(PKT_WRITE, DEST, m, count_m1=9)))
    m = msgs(5)
    cases.append(("count below length", build_packet(PKT_WRITE, DEST, m, count_m1=2)))
    m = msgs(3)
    cases.append(("list beyond length", build_packet(PKT_WRITE, DEST, m, mode=MODE_FULL,
                                                     count_m1=15, length=4)))
    cases.append(("destination mismatch", build_packet(PKT_WRITE, DEST ^ 0x80, msgs(4))))
    cases.append(("read type in write class", build_packet(PKT_READ, DEST, msgs(2, ))))
    cases.append(("length zero", build_packet(PKT_WRITE, DEST, msgs(2), length=0)))
    cases.append(("length above maximum", build_packet(PKT_WRITE, DEST, msgs(2), length=530)))
    cases.append(("reserved address mode", build_packet(PKT_WRITE, DEST, msgs(1), mode=MODE_RSVD,
                                                        fields=[0])))
    m = msgs(4)
    for x in m:
        x.write = 1
        x.data = x.data or bytes(range(32)) * (x.size_m1 + 1)
    cases.append(("writes out of range", build_packet(PKT_WRITE, DEST, m, base=0x10,
                                                      mode=MODE_DELTA8,
                                                      fields=[0xE0, 0x08, 0x81, 0x20])))
    m = msgs(4, bad_prob=1.0)
    cases.append(("writes crossing or misaligned", build_packet(PKT_WRITE, DEST, m)))
    return cases


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_write_faults(dut):
    """Every malformed write packet, each followed by valid packets."""
    bench = Bench(dut, seed_for("write_faults"), wready=0.8, dready=0.8, gap=0.1)
    await bench.start()
    packets = []
    for note, bad in write_fault_cases(bench):
        packets.append(bad)
        packets += [rand_write_packet(bench, n=bench.rng.randint(1, 6)) for _ in range(4)]
    flits = frame(packets, bench.rng, fill_prob=0.05)
    exp = decode(flits, "write", DEST)
    assert exp.faults == 4 and exp.err_pkts == 6, (exp.faults, exp.err_pkts)
    assert sum(r.status == ST_ADDR for r in exp.reqs) >= 6
    await bench.drive("write", flits)
    await bench.wait_for(0, len(exp.reqs), len(exp.wdata), 40000)
    check(bench, wr=exp)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_read_counts(dut):
    """Read packets of 1 to 16 messages in each address mode, so that groups start at every
    byte of a word that the lane count reaches, with gaps and backpressure."""
    bench = Bench(dut, seed_for("read_counts"), rready=0.6, gap=0.1)
    await bench.start()
    rng = bench.rng
    packets = []
    for mode, blocks in ((MODE_DELTA8, 15), (MODE_DELTA16, 4000), (MODE_FULL, 1 << 20)):
        for n in range(1, 17):
            m = rand_msgs(bench, n)
            # Same sectors, blocks near the first, so every delta fits its field
            m[0].addr = rng.randrange(1 << 24, (1 << 32) - (1 << 24)) & ~7 | m[0].addr & 7
            for x in m[1:]:
                x.addr = (m[0].addr & ~7) + 8 * rng.randint(-blocks, blocks) + (x.addr & 7)
            packets.append(build_packet(PKT_READ, DEST, m, mode=mode))
    flits = frame(packets, rng, fill_prob=0.05)
    exp = decode(flits, "read", DEST)
    assert len(exp.reqs) == 3 * 136 and all(r.status == ST_OK for r in exp.reqs)
    await bench.drive("read", flits)
    await bench.wait_for(len(exp.reqs), 0, 0, 5000)
    check(bench, rd=exp)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_read_throughput(dut):
    """Back-to-back one-flit packets of eight reads leave at one read per lane and cycle,
    four per cycle at full size."""
    bench = Bench(dut, seed_for("read_throughput"))
    await bench.start()
    packets = []
    for _ in range(64):
        m = rand_msgs(bench, 8)
        base = m[0].addr
        for x in m:
            x.addr = (base + bench.rng.randrange(-4000, 4000)) & ~7
            x.size_m1 = 1
        packets.append(build_packet(PKT_READ, DEST, m, mode=MODE_DELTA16))
    assert all(len(p.raw) == 56 for p in packets)
    flits = frame(packets)
    assert len(flits) == 64
    exp = decode(flits, "read", DEST)
    await bench.drive("read", flits)
    await bench.wait_for(len(exp.reqs), 0, 0, 2000)
    check(bench, rd=exp)
    first = bench.lane_log[0][0]
    last = bench.lane_log[-1][0]
    span = last - first + 1
    rate = len(bench.rreqs) / span
    dut._log.info(f"512 reads in {span} cycles, {rate:.2f} per cycle")
    groups = len(packets) * -(-8 // LANES)
    assert span <= groups + 1, f"512 reads took {span} cycles, {groups} groups"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_latency(dut):
    """Unloaded latency from the flit taken to the first request valid."""
    bench = Bench(dut, seed_for("latency"))
    await bench.start()
    rpkt = frame([rand_read_packet(bench, n=1)])
    m = rand_msgs(bench, 1, write_prob=1.0)
    wpkt = frame([build_packet(PKT_WRITE, DEST, m)])
    await bench.drive("read", rpkt)
    await bench.wait_for(1, 0, 0, 100, settle=4)
    read_latency = bench.lane_log[0][0] - bench.accepted[-1][1]
    await bench.drive("write", wpkt)
    await bench.wait_for(1, 1, len(decode(wpkt, "write", DEST).wdata), 100, settle=4)
    write_latency = bench.wreq_log[0] - bench.accepted[-1][1]
    dut._log.info(f"read packet: {read_latency} cycles, write packet: {write_latency} cycles")
    assert read_latency <= 8, f"read latency {read_latency}"
    assert write_latency <= 12, f"write latency {write_latency}"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_link_down(dut):
    """A link drop discards partial packets, and decoding restarts at a marked head."""
    bench = Bench(dut, seed_for("link_down"), rready=0.9, wready=0.9, dready=0.9)
    await bench.start()
    clk = dut.clk_i

    # Reads: a whole packet, then a packet of three flits without its last flit
    whole = rand_read_packet(bench, n=5)
    big = build_packet(PKT_READ, DEST, rand_msgs(bench, 16), mode=MODE_FULL)
    rflits = frame([whole, big])
    assert len(rflits) >= 3
    rexp = decode(frame([whole]), "read", DEST)

    # Writes: a whole packet, then a packet cut inside its message list
    wwhole = rand_write_packet(bench, n=3)
    wcut = build_packet(PKT_WRITE, DEST, rand_msgs(bench, 16, write_prob=0.5), mode=MODE_FULL)
    wflits = frame([wwhole, wcut])
    sent = -(-(len(wwhole.raw) + 48) // 56)
    assert sent * 56 < len(wwhole.raw) + 136
    wexp = decode(frame([wwhole]), "write", DEST)

    cocotb.start_soon(bench.drive("write", wflits[:sent]))
    await bench.drive("read", rflits[:-1])
    await ClockCycles(clk, 40)
    dut.link_up_i.value = 0
    await ClockCycles(clk, 6)
    dut.link_up_i.value = 1
    await ClockCycles(clk, 2)

    # Fresh packets after the link is back, the first head marked mid-flit
    rafter = frame([rand_read_packet(bench) for _ in range(10)], prefix=junk(bench.rng, 24))
    wafter = frame([rand_write_packet(bench) for _ in range(6)], prefix=junk(bench.rng, 8))
    ra = decode(rafter, "read", DEST)
    wa = decode(wafter, "write", DEST)
    assert ra.reqs and wa.reqs
    cocotb.start_soon(bench.drive("write", wafter))
    await bench.drive("read", rafter)
    rexp.reqs += ra.reqs
    wexp.reqs += wa.reqs
    wexp.wdata += wa.wdata
    await bench.wait_for(len(rexp.reqs), len(wexp.reqs), len(wexp.wdata), 20000)
    check(bench, rd=rexp, wr=wexp)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_link_down_in_data(dut):
    """A link drop while write data streams keeps every request paired with its data,
    with the drop inside a write's data and between two writes."""
    bench = Bench(dut, seed_for("link_down_in_data"), wready=1.0, dready=0.5)
    await bench.start()
    clk = dut.clk_i
    # Seven 256-byte writes, data from byte 64. Six flits end 16 bytes into the
    # second write, which has not started; fourteen end in the middle of the fourth.
    for cut, started in ((14, True), (6, False)):
        m = rand_msgs(bench, 7, write_prob=1.0)
        for x in m:
            x.addr &= ~7
            x.size_m1 = 7
            x.data = bytes(bench.rng.randrange(256) for _ in range(256))
        flits = frame([build_packet(PKT_WRITE, DEST, m, mode=MODE_FULL)])
        bench.wreqs, bench.wdata = [], []
        await bench.drive("write", flits[:cut])
        await ClockCycles(clk, 30)
        dut.link_up_i.value = 0
        await ClockCycles(clk, 4)
        dut.link_up_i.value = 1
        await ClockCycles(clk, 100)
        whole = (cut * 56 - 64) // 256
        emitted = list(bench.wreqs)
        assert len(emitted) == whole + int(started), f"{len(emitted)} requests after the drop"
        assert all(r.id == x.id and r.status == ST_OK for r, x in zip(emitted, m))
        assert len(bench.wdata) == 4 * len(emitted)
        assert sum(last for _, last in bench.wdata) == len(emitted)
        for i in range(whole):
            assert b"".join(d for d, _ in bench.wdata[4 * i:4 * i + 4]) == m[i].data
        if started:
            # Entries the drop cut off are padded with zero bytes
            received = cut * 56 - 64 - whole * 256
            for k, (chunk, _) in enumerate(bench.wdata[4 * whole:4 * whole + 4]):
                want = m[whole].data[64 * k:64 * k + 64] if 64 * (k + 1) <= received else bytes(64)
                assert chunk == want, f"entry {k} of the started write: {chunk.hex()}"
        after = frame([rand_write_packet(bench) for _ in range(4)])
        exp = decode(after, "write", DEST)
        bench.wreqs, bench.wdata = [], []
        await bench.drive("write", after)
        await bench.wait_for(0, len(exp.reqs), len(exp.wdata), 20000)
        check(bench, wr=exp)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_link_down_in_dropped_data(dut):
    """A link drop inside the dropped data of a write with an address error ends the
    packet there, and decoding resumes once the link is back."""
    bench = Bench(dut, seed_for("link_down_in_dropped_data"), wready=1.0, dready=0.5)
    await bench.start()
    clk = dut.clk_i
    # Seven 256-byte writes, data from byte 64, the third one crossing its block.
    # Fourteen flits end 208 bytes into the data of the third write.
    m = rand_msgs(bench, 7, write_prob=1.0)
    for x in m:
        x.addr &= ~7
        x.size_m1 = 7
        x.data = bytes(bench.rng.randrange(256) for _ in range(256))
    m[2].addr |= 1
    flits = frame([build_packet(PKT_WRITE, DEST, m, mode=MODE_FULL)])
    await bench.drive("write", flits[:14])
    await ClockCycles(clk, 30)
    dut.link_up_i.value = 0
    await ClockCycles(clk, 4)
    dut.link_up_i.value = 1
    await ClockCycles(clk, 100)

    # Two whole writes with their data and the error request, nothing after them
    got = [(r.id, r.status) for r in bench.wreqs]
    assert got == [(m[0].id, ST_OK), (m[1].id, ST_OK), (m[2].id, ST_ADDR)], f"requests {got}"
    assert len(bench.wdata) == 8, f"{len(bench.wdata)} data entries, expected 8"
    assert b"".join(d for d, _ in bench.wdata) == m[0].data + m[1].data
    assert [last for _, last in bench.wdata] == [0, 0, 0, 1] * 2

    after = frame([rand_write_packet(bench) for _ in range(4)])
    exp = decode(after, "write", DEST)
    bench.wreqs, bench.wdata = [], []
    await bench.drive("write", after)
    await bench.wait_for(0, len(exp.reqs), len(exp.wdata), 20000)
    check(bench, wr=exp)


def test_pktdec():
    from lmb_runner import run_sim
    run_sim(name="unit_pktdec", toplevel="lmb_pktdec", test_module="test_pktdec",
            test_dir=Path(__file__).parent, filelists=["pktdec.f"])


def test_pktdec_link_drop():
    from lmb_runner import run_sim
    run_sim(name="unit_pktdec", toplevel="lmb_pktdec", test_module="test_pktdec",
            test_dir=Path(__file__).parent, filelists=["pktdec.f"],
            testcase=["test_link_down_in_data", "test_link_down_in_dropped_data"])


# The two-lane build that make pnr lays out, where DELTA8 groups start at every even byte
def test_pktdec_two_lanes():
    from lmb_runner import run_sim
    run_sim(name="unit_pktdec_two_lanes", toplevel="lmb_pktdec", test_module="test_pktdec",
            test_dir=Path(__file__).parent, filelists=["pktdec.f"],
            defines={"LMB_LAYOUT_READ_LANES": "2"}, extra_env={"PKTDEC_LANES": "2"})
