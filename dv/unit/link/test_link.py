"""Unit tests of lmb_link against a host model written from the interface
specification."""

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from link_host import (KIND_READ, KIND_RESP, KIND_WRITE, HostLink, crc_ok,
                       parse_flit)

CLK_PS = 1740
PAYLOAD_BITS = 448
CASES = Path(__file__).resolve().parents[2] / "tests" / "cases" / "link"


def seed_of(name):
    """Fixed seeds live in dv/tests/cases/link/seeds.txt, one 'test seed' a line."""
    for line in (CASES / "seeds.txt").read_text().splitlines():
        parts = line.split("#")[0].split()
        if len(parts) == 2 and parts[0] == name:
            return int(parts[1])
    raise KeyError(f"no seed for {name}")


class Env:
    """Drives lmb_link from the host model, a packer stand-in on rsp_* and a
    decoder stand-in on rd_*/wr_*. Every signal is read and driven at the
    falling edge, so a transfer seen there happens at the next rising edge."""

    def __init__(self, dut, rng, host=None, replay_timeout=512):
        self.dut = dut
        self.rng = rng
        self.host = host or HostLink()
        self.cycle = 0
        self.replay_timeout = replay_timeout
        # Knobs
        self.rx_gap = 0.1
        self.tx_ready_p = 0.9
        self.dec_ready_p = 0.8
        self.rsp_valid_p = 0.7
        self.rsp_free_p = 0.9
        self.to_dut_corrupt = 0.0
        self.to_dut_drop = 0.0
        self.to_host_corrupt = 0.0
        self.to_host_drop = 0.0
        self.mem_ready = 1
        # Streams
        self.rsp_pending = []
        self.rsp_offered = []     # response payloads taken by the block, in order
        self.rsp_current = None
        self.decoded = {KIND_READ: [], KIND_WRITE: []}
        self.evt = {"crc_error": 0, "seq_error": 0, "replay": 0, "dup_drop": 0}
        self.injected = {"to_dut_corrupt": 0, "to_dut_drop": 0, "to_host_corrupt": 0,
                         "to_host_drop": 0}
        self.in_reset = False
        self.next_index = 1

    def payload(self):
        """Random payload with a unique index in its first four bytes."""
        index = self.next_index
        self.next_index += 1
        return (self.rng.getrandbits(PAYLOAD_BITS - 32) << 32) | index

    def queue_requests(self, count):
        for _ in range(count):
            kind = self.rng.choice((KIND_READ, KIND_WRITE))
            self.host.pending[kind].append((self.rng.randrange(8), self.payload()))

    def queue_responses(self, count):
        for _ in range(count):
            self.rsp_pending.append((self.rng.randrange(8), self.payload()))

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLK_PS, unit="ps").start())
        dut.cfg_i.value = (0x5A << 12) | self.replay_timeout
        dut.mem_ready_i.value = 0
        dut.rx_valid_i.value = 0
        dut.rx_flit_i.value = 0
        dut.tx_ready_i.value = 0
        dut.rd_ready_i.value = 0
        dut.wr_ready_i.value = 0
        dut.rsp_valid_i.value = 0
        dut.rsp_flit_i.value = 0
        await self.reset(4)

    async def reset(self, cycles):
        dut = self.dut
        self.in_reset = True
        dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            assert int(dut.rx_ready_o.value) == 0, "rx_ready_o high in reset"
            assert int(dut.tx_valid_o.value) == 0, "tx_valid_o high in reset"
            assert int(dut.rsp_ready_o.value) == 0, "rsp_ready_o high in reset"
        dut.rst_ni.value = 1
        self.in_reset = False
        # The packer of the block restarts too, so an offer in progress is gone
        self.rsp_current = None
        dut.rsp_valid_i.value = 0

    def link_up(self):
        return int(self.dut.link_up_o.value) == 1 and self.host.state == "up"

    async def step(self):
        dut, rng, host = self.dut, self.rng, self.host
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        dut.mem_ready_i.value = self.mem_ready

        # Events
        evt = int(dut.evt_o.value)
        for bit, name in ((3, "crc_error"), (2, "seq_error"), (1, "replay"), (0, "dup_drop")):
            if (evt >> bit) & 1:
                self.evt[name] += 1

        # Block to host
        tx_ready = int(rng.random() < self.tx_ready_p)
        dut.tx_ready_i.value = tx_ready
        if int(dut.tx_valid_o.value) and tx_ready:
            flit = int(dut.tx_flit_o.value)
            assert crc_ok(flit), f"cycle {self.cycle}: bad CRC from the block"
            if host.state == "up" and rng.random() < self.to_host_drop:
                self.injected["to_host_drop"] += 1
            else:
                if host.state == "up" and rng.random() < self.to_host_corrupt:
                    flit ^= 1 << rng.randrange(512)
                    self.injected["to_host_corrupt"] += 1
                host.receive(flit)
        if rng.random() < self.rsp_free_p:
            host.free_response()
        host.tick()

        # Host to block
        rx_ready = int(dut.rx_ready_o.value)
        if rng.random() < self.rx_gap:
            dut.rx_valid_i.value = 0
        else:
            flit = host.next_flit(rng)
            drop = host.state == "up" and rng.random() < self.to_dut_drop
            if not drop and host.state == "up" and rng.random() < self.to_dut_corrupt:
                flit ^= 1 << rng.randrange(512)
                self.injected["to_dut_corrupt"] += 1
            if drop:
                self.injected["to_dut_drop"] += 1
            dut.rx_valid_i.value = int(not drop)
            dut.rx_flit_i.value = flit
            assert rx_ready or self.in_reset, "rx_ready_o low out of reset"

        # Decoder stand-in
        for kind, valid, ready, data in ((KIND_READ, dut.rd_valid_o, dut.rd_ready_i, dut.rd_flit_o),
                                         (KIND_WRITE, dut.wr_valid_o, dut.wr_ready_i, dut.wr_flit_o)):
            take = int(rng.random() < self.dec_ready_p)
            ready.value = take
            if int(valid.value) and take:
                value = int(data.value)
                self.decoded[kind].append((value >> PAYLOAD_BITS, value & ((1 << PAYLOAD_BITS) - 1)))

        # Packer stand-in, holds an offer until it is taken
        if self.rsp_current is None and self.rsp_pending and rng.random() < self.rsp_valid_p:
            self.rsp_current = self.rsp_pending.pop(0)
        if self.rsp_current is not None:
            dut.rsp_valid_i.value = 1
            dut.rsp_flit_i.value = (self.rsp_current[0] << PAYLOAD_BITS) | self.rsp_current[1]
        else:
            dut.rsp_valid_i.value = 0
        if self.rsp_current is not None and int(dut.rsp_ready_o.value):
            self.rsp_offered.append(self.rsp_current)
            self.rsp_current = None

    async def run(self, limit, until=None):
        """Step until `until()` holds, failing when the cycle limit (the
        watchdog) is reached first."""
        for _ in range(limit):
            await self.step()
            if until is not None and until():
                return
        if until is not None:
            raise AssertionError(f"watchdog: condition not reached in {limit} cycles "
                                 f"(cycle {self.cycle})")

    async def bring_up(self, limit=200):
        await self.run(limit, until=self.link_up)

    def check_streams(self):
        """Exactly once and in order, both directions."""
        host = self.host
        for kind in (KIND_READ, KIND_WRITE):
            got = [payload for _, payload in self.decoded[kind]]
            assert got == host.sent[kind], (
                f"class {kind}: block delivered {len(got)} flits, host sent "
                f"{len(host.sent[kind])}; first mismatch at "
                f"{next((i for i, (a, b) in enumerate(zip(got, host.sent[kind])) if a != b), None)}")
        got = host.responses
        assert got == self.rsp_offered, (
            f"responses: host accepted {len(got)}, packer handed over {len(self.rsp_offered)}")


async def traffic_done(env, limit):
    host = env.host

    def done():
        return (not host.pending[KIND_READ] and not host.pending[KIND_WRITE]
                and host.stored_count() == 0 and host.send_ptr == host.next_seq
                and len(env.decoded[KIND_READ]) == len(host.sent[KIND_READ])
                and len(env.decoded[KIND_WRITE]) == len(host.sent[KIND_WRITE])
                and not env.rsp_pending and env.rsp_current is None
                and len(host.responses) == len(env.rsp_offered))
    await env.run(limit, until=done)


async def new_env(dut, name, **kwargs):
    env = Env(dut, random.Random(seed_of(name)), **kwargs)
    await env.start()
    return env


@cocotb.test()
async def test_bringup(dut):
    """Block held down while the memory side initializes, then both ends come up."""
    env = await new_env(dut, "bringup")
    env.mem_ready = 0
    host = env.host
    seen = set()
    for _ in range(60):
        await env.step()
        assert int(dut.link_up_o.value) == 0
        if int(dut.tx_valid_o.value):
            f = parse_flit(int(dut.tx_flit_o.value))
            seen.add((f["kind"], f["seq"]))
    assert seen == {(0, 1)}, f"block sent {seen} while down, expected INIT only"
    assert host.state == "sync", "host did not see INIT"
    env.mem_ready = 1
    await env.bring_up()
    # Credits after bring-up: 64 of each class
    await env.run(20)
    assert host.credits(KIND_READ) == 64 and host.credits(KIND_WRITE) == 64
    assert int(dut.rd_valid_o.value) == 0 and int(dut.wr_valid_o.value) == 0


@cocotb.test()
async def test_bringup_host_late(dut):
    """Host silent at first, then up through INIT from the block."""
    env = await new_env(dut, "bringup_host_late")
    env.rx_gap = 1.0
    await env.run(40)
    assert int(dut.link_up_o.value) == 0
    env.rx_gap = 0.0
    await env.bring_up()
    env.queue_requests(20)
    env.queue_responses(20)
    await traffic_done(env, 2000)
    env.check_streams()


@cocotb.test()
async def test_random_traffic(dut):
    """Both directions with random stalls, past the sequence wrap."""
    env = await new_env(dut, "random_traffic")
    await env.bring_up()
    env.queue_requests(700)
    env.queue_responses(600)
    await traffic_done(env, 12000)
    env.check_streams()
    assert env.evt == {"crc_error": 0, "seq_error": 0, "replay": 0, "dup_drop": 0}, env.evt
    assert env.host.replays == 0 and env.host.dups == 0


@cocotb.test()
async def test_errors_both_ways(dut):
    """Bit errors and lost flits in both directions, recovered by replay."""
    env = await new_env(dut, "errors_both_ways", replay_timeout=150)
    env.host.replay_timeout = 150
    await env.bring_up()
    env.to_dut_corrupt = env.to_dut_drop = 0.01
    env.to_host_corrupt = env.to_host_drop = 0.01
    env.queue_requests(400)
    env.queue_responses(400)
    await env.run(3000)
    env.to_dut_corrupt = env.to_dut_drop = 0.0
    env.to_host_corrupt = env.to_host_drop = 0.0
    await traffic_done(env, 20000)
    env.check_streams()
    assert env.injected["to_dut_corrupt"] > 0 and env.injected["to_host_corrupt"] > 0
    assert env.evt["crc_error"] == env.injected["to_dut_corrupt"], (env.evt, env.injected)
    assert env.evt["replay"] > 0 and env.host.replays > 0
    assert env.host.naks_sent > 0


@cocotb.test()
async def test_replay_full_buffer(dut):
    """Acks held back until 64 response flits are stored, then a nak replays all 64."""
    env = await new_env(dut, "replay_full_buffer", replay_timeout=4095)
    host = env.host
    host.rsp_buffer = 120
    env.rsp_free_p = 1.0
    await env.bring_up()
    await env.run(10)
    host.hold_ack = True
    env.queue_responses(100)
    await env.run(400)
    assert len(env.rsp_offered) == 64, f"block took {len(env.rsp_offered)} responses with acks held"
    assert int(dut.rsp_ready_o.value) == 0
    # Nak with the held ack, so all 64 stored flits are sent again
    replays = env.evt["replay"]
    dups = host.dups
    host.nak_owed = True
    await env.run(200)
    assert env.evt["replay"] == replays + 1, env.evt
    assert host.dups - dups == 64, f"{host.dups - dups} duplicates after a full replay"
    host.hold_ack = False
    await traffic_done(env, 3000)
    env.check_streams()


@cocotb.test()
async def test_replay_timer(dut):
    """Lost acks: the block replays when the timer runs out."""
    env = await new_env(dut, "replay_timer", replay_timeout=100)
    host = env.host
    await env.bring_up()
    host.hold_ack = True
    env.queue_responses(10)
    await env.run(60)
    start = env.evt["replay"]
    await env.run(300)
    assert env.evt["replay"] >= start + 2, "no timer replay with acks held"
    assert host.dups > 0
    host.hold_ack = False
    await traffic_done(env, 2000)
    env.check_streams()


@cocotb.test()
async def test_credit_exhaustion(dut):
    """Few response credits and a stalled decoder: no class is sent beyond its
    credits, and traffic resumes when credits return."""
    env = await new_env(dut, "credit_exhaustion")
    host = env.host
    host.rsp_buffer = 3
    env.rsp_free_p = 0.0
    env.dec_ready_p = 0.0
    await env.bring_up()
    env.queue_requests(300)
    env.queue_responses(40)
    await env.run(600)
    assert len(host.responses) == 3, f"{len(host.responses)} responses with 3 credits"
    assert env.rsp_current is not None and int(dut.rsp_ready_o.value) == 0, \
        "no response waits for a credit"
    assert host.credits(KIND_READ) == 0 and host.credits(KIND_WRITE) == 0
    assert len(host.sent[KIND_READ]) == 64 and len(host.sent[KIND_WRITE]) == 64
    assert env.evt["seq_error"] == 0
    env.rsp_free_p = 0.3
    env.dec_ready_p = 0.5
    await traffic_done(env, 8000)
    env.check_streams()


@cocotb.test()
async def test_duplicates(dut):
    """The host replays flits the block already accepted; they are dropped,
    counted and never reach the decoder twice."""
    env = await new_env(dut, "duplicates")
    host = env.host
    await env.bring_up()
    await env.run(20)
    env.queue_requests(50)
    env.to_host_drop = 1.0
    await env.run(80)
    assert len(host.sent[KIND_READ]) + len(host.sent[KIND_WRITE]) == 50
    assert host.stored_count() == 50
    host.send_ptr = host.una
    await env.run(200, until=lambda: host.send_ptr == host.next_seq)
    await env.run(20)
    env.to_host_drop = 0.0
    await traffic_done(env, 3000)
    env.check_streams()
    assert env.evt["dup_drop"] == 50, env.evt
    assert env.evt["seq_error"] == 0


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset of the block in mid-traffic, bring-up again, traffic resumes."""
    env = await new_env(dut, "reset_mid_traffic")
    host = env.host
    await env.bring_up()
    env.queue_requests(200)
    env.queue_responses(200)
    await env.run(500)
    before = {k: len(env.decoded[k]) for k in (KIND_READ, KIND_WRITE)}
    # Requests and responses outstanding at the reset are lost
    env.rsp_pending.clear()
    for kind in (KIND_READ, KIND_WRITE):
        host.pending[kind].clear()
    await env.reset(5)
    env.mem_ready = 0
    await env.run(100)
    assert int(dut.link_up_o.value) == 0
    env.mem_ready = 1
    await env.bring_up(400)
    assert host.inits_seen_up == 1, "host did not see INIT from the block"
    await env.run(20)
    assert host.credits(KIND_READ) == 64 and host.credits(KIND_WRITE) == 64
    env.rsp_offered.clear()
    host.responses.clear()
    for kind in (KIND_READ, KIND_WRITE):
        env.decoded[kind].clear()
        host.sent[kind].clear()
    env.queue_responses(100)
    env.queue_requests(100)
    await traffic_done(env, 6000)
    env.check_streams()
    assert sum(before.values()) > 0


@cocotb.test()
async def test_host_reset(dut):
    """The host restarts while up: the block clears its link state, drops what
    it holds and comes up again with fresh credits."""
    env = await new_env(dut, "host_reset")
    host = env.host
    await env.bring_up()
    env.dec_ready_p = 0.0
    env.queue_requests(100)
    await env.run(200)
    assert int(dut.rd_valid_o.value) or int(dut.wr_valid_o.value)
    host.reset()
    for kind in (KIND_READ, KIND_WRITE):
        host.pending[kind].clear()
    await env.run(3)
    await env.run(50, until=lambda: int(dut.link_up_o.value) == 0)
    assert int(dut.rd_valid_o.value) == 0 and int(dut.wr_valid_o.value) == 0
    await env.bring_up(400)
    await env.run(20)
    assert host.credits(KIND_READ) == 64 and host.credits(KIND_WRITE) == 64
    env.dec_ready_p = 0.8
    for kind in (KIND_READ, KIND_WRITE):
        env.decoded[kind].clear()
        host.sent[kind].clear()
    env.queue_requests(100)
    env.queue_responses(50)
    await traffic_done(env, 4000)
    env.check_streams()


@cocotb.test()
async def test_model_host_reset_stale_init_ack(dut):
    """Model counterexample 1: the host restarts right after it came up, while
    INIT_ACKs of the old handshake are still on their way. A down host that
    took one of them would come up without the block clearing its state. The
    host marks its INIT with a new epoch bit and the block must echo it."""
    env = await new_env(dut, "model_host_reset_stale_init_ack")
    host = env.host
    env.rx_gap = 0.0
    env.tx_ready_p = 1.0
    env.queue_responses(30)
    await env.run(200, until=lambda: host.state == "up")
    host.reset()
    await env.run(1)
    assert host.state == "down"
    await env.bring_up(400)
    assert host.stale_init_acks > 0, "no stale INIT_ACK reached the host"
    assert 0x82 in host.init_ack_codes, f"INIT_ACK codes seen: {host.init_ack_codes}"
    env.rsp_offered.clear()
    host.responses.clear()
    env.queue_requests(100)
    env.queue_responses(60)
    await traffic_done(env, 4000)
    env.check_streams()


@cocotb.test()
async def test_model_block_reset_in_sync(dut):
    """Model counterexample 2: the block restarts while the host is still
    synchronizing and sends INIT_ACKs that answer the block's old INIT. The
    block ignores every flit until the memory side is ready, which takes
    longer than a link round trip, so those INIT_ACKs are drained."""
    env = await new_env(dut, "model_block_reset_in_sync")
    host = env.host
    env.rx_gap = 0.0
    await env.run(200, until=lambda: host.state == "sync")
    await env.reset(3)
    env.mem_ready = 0
    await env.run(100)
    assert int(dut.link_up_o.value) == 0
    env.mem_ready = 1
    await env.bring_up(400)
    env.queue_requests(100)
    env.queue_responses(60)
    await traffic_done(env, 4000)
    env.check_streams()
    assert env.evt == {"crc_error": 0, "seq_error": 0, "replay": 0, "dup_drop": 0}, env.evt


def test_link():
    from lmb_runner import run_sim
    run_sim(name="unit_link", toplevel="lmb_link", test_module="test_link",
            test_dir=Path(__file__).parent, filelists=["sim_models.f", "link.f"])
