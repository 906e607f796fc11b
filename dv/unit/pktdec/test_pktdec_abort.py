"""Unit tests of lmb_pktdec: link drops after the data of a write has begun."""

import json
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from pktdec_model import MODE_FULL, PKT_WRITE, ST_OK, Msg, build_packet, decode, frame
from test_pktdec import DEST, Bench, check, compare, junk, rand_write_packet, valid_place

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases" / "pktdec_abort_seeds.json"
PAYLOAD_BYTES = 56
ENTRY_BYTES = 64


def seed_for(name):
    return json.loads(CASES.read_text())[name]


def ceil8(n):
    return (n + 7) // 8 * 8


def write_messages(bench, ops):
    """Messages of one packet in full address mode, a write of the given size in bytes or a
    read ("r"), every address inside its block and aligned."""
    rng = bench.rng
    msgs = []
    for op in ops:
        size_m1 = rng.randrange(8) if op == "r" else op // 32 - 1
        block = rng.randrange(1 << 29)
        addr = block << 3 | valid_place(rng, size_m1)
        write = int(op != "r")
        data = bytes(rng.randrange(256) for _ in range(32 * (size_m1 + 1))) if write else b""
        msgs.append(Msg(write, bench.new_id(), size_m1, addr, rng.randrange(4),
                        rng.randrange(256), rng.randrange(256), data))
    return msgs


def after_drop(packet, msgs, received):
    """Requests and data entries that a write packet leaves when the link drops after its
    first received bytes, all of them taken by the decoder before the drop. Every request
    before the first write whose data has not started leaves as decoded. A write whose data
    has started is completed with zero bytes and its request is sent, and nothing after it
    leaves. Returns the requests, the entries, and the number of padded entries."""
    whole = decode(frame([packet]), "write", DEST)
    assert len(whole.reqs) == len(msgs) and all(r.status == ST_OK for r in whole.reqs)
    list_bytes = ceil8(8 + 8 * len(msgs))
    assert received >= list_bytes, "test error: the drop falls inside the message list"
    at = list_bytes
    entry = 0
    reqs, entries, padded = [], [], 0
    for msg, req in zip(msgs, whole.reqs):
        if not msg.write:
            reqs.append(req)
            continue
        length = len(msg.data)
        got = max(0, min(length, received - at))
        if got == 0:
            break
        for start in range(0, length, ENTRY_BYTES):
            end = min(start + ENTRY_BYTES, length)
            data, last = whole.wdata[entry]
            entry += 1
            if end <= got:
                entries.append((data, int(last)))
            else:
                assert start >= got, "test error: the drop falls inside a data entry"
                entries.append((bytes(ENTRY_BYTES), int(last)))
                padded += 1
        reqs.append(req)
        at += length
        if got < length:
            break
    return reqs, entries, padded


def cut_packet(bench, before, after, padded):
    """A write packet in full address mode with the writes of before, a 256-byte write, the
    writes of after and reads spread among them, and the flit count after which the 256-byte
    write has received all but padded of its entries. The number of reads sets the length of
    the message list so that this cut falls at the end of a flit."""
    rng = bench.rng
    writes = len(before) + 1 + len(after)
    start = 8 + 8 * writes + sum(before) + ENTRY_BYTES * (4 - padded)
    reads = next(n for n in range(7) if (start + 8 * n) % PAYLOAD_BYTES == 0)
    ops = list(before) + [256] + list(after)
    for _ in range(reads):
        ops.insert(rng.randrange(len(ops) + 1), "r")
    assert len(ops) <= 16
    msgs = write_messages(bench, ops)
    packet = build_packet(PKT_WRITE, DEST, msgs, mode=MODE_FULL)
    cut = (start + 8 * reads) // PAYLOAD_BYTES
    assert after_drop(packet, msgs, cut * PAYLOAD_BYTES)[2] == padded
    return packet, msgs, cut


async def drop_link(bench):
    """Link down for four cycles once the decoder has taken every word it received."""
    clk = bench.dut.clk_i
    await ClockCycles(clk, 30)
    bench.dut.link_up_i.value = 0
    await ClockCycles(clk, 4)
    bench.dut.link_up_i.value = 1


def check_cut(bench, reqs, entries, note):
    compare(f"{note}: write class", bench.wreqs, reqs)
    assert len(bench.wdata) == len(entries), \
        f"{note}: {len(bench.wdata)} data entries, expected {len(entries)}"
    for i, (got, want) in enumerate(zip(bench.wdata, entries)):
        assert got == want, f"{note}: data entry {i} differs: got {got[0].hex()} last {got[1]}"
    assert bench.faults == 0 and bench.errs == 0, f"{note}: {bench.faults} faults, {bench.errs} errors"


def fresh_packets(bench):
    """Write packets for after the drop, the first head marked in mid-flit, and what the
    reference decoder makes of them."""
    after = frame([rand_write_packet(bench) for _ in range(4)], prefix=junk(bench.rng, 16))
    exp = decode(after, "write", DEST)
    assert exp.reqs, "test error: nothing to decode after the drop"
    return after, exp


async def resume(bench):
    after, exp = fresh_packets(bench)
    bench.wreqs, bench.wdata = [], []
    await bench.drive("write", after)
    await bench.wait_for(0, len(exp.reqs), len(exp.wdata), 20000)
    check(bench, wr=exp)


async def drop_cases(dut, name, before, after, hold_data):
    """One drop for each count of padded entries. With hold_data, write data is refused from
    before the drop until the packets after it have been sent, so the padded entries wait at
    the output in front of the data of those packets."""
    bench = Bench(dut, seed_for(name), wready=1.0, dready=1.0)
    await bench.start()
    clk = dut.clk_i
    for padded in (1, 2, 3):
        packet, msgs, cut = cut_packet(bench, before, after, padded)
        reqs, entries, _ = after_drop(packet, msgs, cut * PAYLOAD_BYTES)
        note = f"{padded} padded entries, cut after flit {cut}"
        dut._log.info(f"{note}: {len(reqs)} requests and {len(entries)} entries expected")
        bench.wreqs, bench.wdata, bench.faults, bench.errs = [], [], 0, 0
        await bench.drive("write", frame([packet])[:cut])
        if not hold_data:
            await drop_link(bench)
            await ClockCycles(clk, 100)
            check_cut(bench, reqs, entries, note)
            await resume(bench)
            continue
        await ClockCycles(clk, 27)
        bench.dready = 0.0
        await drop_link(bench)
        fresh, exp = fresh_packets(bench)
        sending = cocotb.start_soon(bench.drive("write", fresh))
        await ClockCycles(clk, 60)
        bench.dready = 1.0
        await sending
        await bench.wait_for(0, len(reqs) + len(exp.reqs), len(entries) + len(exp.wdata), 20000)
        exp.reqs = reqs + exp.reqs
        exp.wdata = entries + exp.wdata
        check(bench, wr=exp)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_drop_in_write_data(dut):
    """A drop one, two and three entries before the end of a write's data: the write gets
    zero entries and its request, the requests after it are lost, and decoding resumes."""
    await drop_cases(dut, "drop_in_write_data", [256, 128], [64, 256], False)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_drop_in_write_data_held(dut):
    """The same with the write data refused across the drop, so the padded entries are
    offered only after the link is back and before the packets that follow."""
    await drop_cases(dut, "drop_in_write_data_held", [96, 256, 32], [192], True)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_drop_while_streaming(dut):
    """A drop in the cycle after the last flit, while the write's data is still being taken.
    The words that the decoder has not taken are lost with the aligner, so the request of
    every write whose data has started leaves, each such write has all its entries with the
    last one marked, and every entry after the first padded one is zero."""
    bench = Bench(dut, seed_for("drop_while_streaming"), wready=1.0, dready=1.0)
    await bench.start()
    clk = dut.clk_i
    padded = 0
    for cut in (6, 9, 13):
        msgs = write_messages(bench, [256] * 7)
        packet = build_packet(PKT_WRITE, DEST, msgs, mode=MODE_FULL)
        whole = decode(frame([packet]), "write", DEST)
        bench.wreqs, bench.wdata, bench.faults, bench.errs = [], [], 0, 0
        await bench.drive("write", frame([packet])[:cut])
        dut.link_up_i.value = 0
        await ClockCycles(clk, 4)
        dut.link_up_i.value = 1
        await ClockCycles(clk, 100)
        note = f"drop after flit {cut}"
        sent = len(bench.wreqs)
        received = cut * PAYLOAD_BYTES - 64
        assert sent <= -(-received // 256), f"{note}: {sent} write requests"
        compare(note, bench.wreqs, whole.reqs[:sent])
        assert len(bench.wdata) == 4 * sent, f"{note}: {len(bench.wdata)} entries for {sent} writes"
        assert [last for _, last in bench.wdata] == [0, 0, 0, 1] * sent, f"{note}: last flags"
        zero = False
        for i, (chunk, _) in enumerate(bench.wdata):
            real = whole.wdata[i][0]
            if chunk != real:
                assert chunk == bytes(ENTRY_BYTES), f"{note}: entry {i} is neither data nor zero"
                zero = True
            else:
                assert not zero, f"{note}: entry {i} holds data after a padded entry"
        zeros = sum(chunk == bytes(ENTRY_BYTES) for chunk, _ in bench.wdata)
        dut._log.info(f"{note}: {sent} writes, {zeros} zero entries")
        padded += zeros
        await resume(bench)
    assert padded, "test error: no drop fell inside the data of a write"


def test_pktdec_abort():
    from lmb_runner import run_sim
    run_sim(name="unit_pktdec", toplevel="lmb_pktdec", test_module="test_pktdec_abort",
            test_dir=Path(__file__).parent, filelists=["pktdec.f"])
