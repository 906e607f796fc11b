"""Host end of the link: packets, flits, bring-up, replay and credits."""

import random
from collections import deque

from lmb_format import (
    CODE_INIT, CODE_INIT_ACK, CODE_PLAIN, CREDIT_NONE, CREDIT_READ, CREDIT_RESP, CREDIT_WRITE,
    KIND_IDLE, KIND_READ, KIND_RESP, KIND_WRITE, MESSAGE_BYTES, MODE_DELTA8, MODE_DELTA16,
    MODE_FULL, NO_HEAD, PAYLOAD_BYTES, RESP_DATA, TYPE_RESP, ceil8,
    crc_ok, make_flit, pack_head, pack_link_header, pack_message, unpack_head,
    unpack_link_header, unpack_response)

CREDIT_OF_KIND = {KIND_READ: CREDIT_READ, KIND_WRITE: CREDIT_WRITE, KIND_RESP: CREDIT_RESP}
REPLAY_DEPTH = 64

DOWN = "down"
SYNC = "sync"
UP = "up"


# Packet building

class Request:
    __slots__ = ("op", "rid", "size", "address", "data", "priority", "thread", "timeout")

    def __init__(self, op, rid, size, address, data=None, priority=0, thread=0, timeout=0):
        self.op = op
        self.rid = rid
        self.size = size
        self.address = address
        self.data = data
        self.priority = priority
        self.thread = thread
        self.timeout = timeout

    def __repr__(self):
        return f"{'W' if self.op else 'R'}(id={self.rid}, unit={self.address:#x}, size={self.size})"


def choose_mode(addresses):
    """Narrowest address mode and base that reach every address, in 32-byte units."""
    low, high = min(addresses), max(addresses)
    for mode, half in ((MODE_DELTA8, 128), (MODE_DELTA16, 32768)):
        base = (low + high + 1) // 2
        if high - base < half and low - base >= -half and 0 <= base < 1 << 32:
            return mode, base
    return MODE_FULL, 0


def build_packet(ptype, requests, dest, mode=None, base=None, length=None, count=None):
    """Bytes of one read or write packet. mode, base, length and count override the
    values the builder would choose, for hand-built faults."""
    if mode is None:
        mode, chosen_base = choose_mode([r.address for r in requests])
        if base is None:
            base = chosen_base
    if base is None:
        base = 0
    width = MESSAGE_BYTES[mode]
    body = bytearray()
    for request in requests:
        field = request.address if mode == MODE_FULL else request.address - base
        body += pack_message(request.op, request.rid, request.size, request.priority,
                             request.thread, request.timeout, mode, field)
    body += bytes(ceil8(8 + len(body)) - 8 - len(body))
    for request in requests:
        if request.op == 1:
            body += request.data
    words = (8 + len(body)) // 8
    head = pack_head(ptype, mode, count if count is not None else len(requests), dest,
                     length if length is not None else words, base)
    raw = head + body
    if length is not None and length * 8 > len(raw):
        raw += bytes(length * 8 - len(raw))
    return bytes(raw)


def group_requests(requests, limit=16):
    """Split requests into packets of at most limit messages that share a delta mode."""
    groups = []
    current = []
    for request in requests:
        trial = current + [request]
        if current and (len(trial) > limit or choose_mode([r.address for r in trial])[0] == MODE_FULL
                        and choose_mode([r.address for r in current])[0] != MODE_FULL):
            groups.append(current)
            current = [request]
        else:
            current = trial
    if current:
        groups.append(current)
    return groups


def build_response_packet(responses, dest):
    """Response packet from (rid, status, size_field, kind, data) tuples, for the loopback peer."""
    body = bytearray()
    for rid, status, size_field, kind, _ in responses:
        word = rid | status << 10 | size_field << 13 | kind << 16
        body += word.to_bytes(4, "little")
    body += bytes(ceil8(8 + len(body)) - 8 - len(body))
    for rid, status, size_field, kind, data in responses:
        if kind == RESP_DATA:
            body += data
    return pack_head(TYPE_RESP, MODE_FULL, len(responses), dest, (8 + len(body)) // 8, 0) + bytes(body)


def parse_response_packet(raw, dest):
    """List of (response fields, data) and a list of format complaints."""
    head = unpack_head(raw)
    problems = []
    if head["type"] != TYPE_RESP or head["mode"] != MODE_FULL or head["base"] != 0:
        problems.append(f"response head type {head['type']} mode {head['mode']} base {head['base']:#x}")
    if head["dest"] != dest:
        problems.append(f"response head destination {head['dest']}, expected {dest}")
    if (int.from_bytes(raw[0:8], "little") >> 26) & 0x3F:
        problems.append("response head reserved bits set")
    count = head["count"]
    responses = [unpack_response(raw[8 + 4 * i:12 + 4 * i]) for i in range(count)]
    offset = ceil8(8 + 4 * count)
    out = []
    for response in responses:
        data = None
        if response["kind"] == RESP_DATA:
            data = bytes(raw[offset:offset + response["size"]])
            offset += response["size"]
        out.append((response, data))
    if offset != head["length"] * 8:
        problems.append(f"response packet length {head['length']} words, contents need {offset // 8}")
    return out, problems


class StreamParser:
    """Packets of one class stream, rebuilt from flit payloads."""

    def __init__(self):
        self.partial = None
        self.remaining = 0
        self.problems = []

    def clear(self):
        self.partial = None
        self.remaining = 0

    def feed(self, payload, head_offset):
        packets = []
        position = 0
        first_head = None
        if self.remaining:
            take = min(self.remaining, PAYLOAD_BYTES)
            self.partial += payload[:take]
            self.remaining -= take
            position = take
            if self.remaining == 0:
                packets.append(bytes(self.partial))
                self.partial = None
        while position < PAYLOAD_BYTES:
            word = payload[position:position + 8]
            if not any(word):
                break
            head = unpack_head(word)
            if first_head is None:
                first_head = position // 8
            length = head["length"] * 8
            if length < 16:
                self.problems.append(f"packet head with length {head['length']} words")
                break
            take = min(length, PAYLOAD_BYTES - position)
            self.partial = bytearray(payload[position:position + take])
            self.remaining = length - take
            position += take
            if self.remaining == 0:
                packets.append(bytes(self.partial))
                self.partial = None
        marked = NO_HEAD if first_head is None else first_head
        if marked != head_offset:
            self.problems.append(f"flit head offset {head_offset}, first head at word {marked}")
        return packets


class ClassStream:
    """Outgoing packets of one class, cut into flit payloads."""

    def __init__(self):
        self.packets = deque()
        self.current = None
        self.offset = 0

    def clear(self):
        self.packets.clear()
        self.current = None
        self.offset = 0

    def pending(self):
        return self.current is not None or bool(self.packets)

    def push(self, raw, isolate=False):
        self.packets.append((raw, isolate))

    def next_payload(self):
        payload = bytearray()
        head_offset = NO_HEAD
        while len(payload) < PAYLOAD_BYTES:
            if self.current is None:
                if not self.packets:
                    break
                raw, isolate = self.packets[0]
                if isolate and payload:
                    break
                self.packets.popleft()
                self.current = (raw, isolate)
                self.offset = 0
                if head_offset == NO_HEAD:
                    head_offset = len(payload) // 8
            raw, isolate = self.current
            take = min(PAYLOAD_BYTES - len(payload), len(raw) - self.offset)
            payload += raw[self.offset:self.offset + take]
            self.offset += take
            if self.offset == len(raw):
                self.current = None
                if isolate:
                    break
        payload += bytes(PAYLOAD_BYTES - len(payload))
        return bytes(payload), head_offset


class LinkEndpoint:
    """One end of the link, stepped one flit slot at a time.

    The host uses send_kinds (read, write) and grants the response class. The loopback
    peer of the self-test sends responses and grants read and write credits."""

    def __init__(self, name, send_kinds, receive_kinds, grant_kinds, receive_buffer,
                 replay_timeout=1024, rng=None, release_delay=(0, 0), on_packet=None,
                 on_link_lost=None):
        self.name = name
        self.send_kinds = list(send_kinds)
        self.receive_kinds = list(receive_kinds)
        self.grant_kinds = list(grant_kinds)
        self.receive_buffer = receive_buffer
        self.replay_timeout = replay_timeout
        self.rng = rng or random.Random(1)
        self.release_delay = release_delay
        self.on_packet = on_packet
        self.on_link_lost = on_link_lost
        self.streams = {kind: ClassStream() for kind in self.send_kinds}
        self.parsers = {kind: StreamParser() for kind in self.receive_kinds}
        self.problems = []
        self.stats = {"crc_errors": 0, "duplicates": 0, "ahead": 0, "naks_sent": 0,
                      "naks_received": 0, "replays": 0, "timer_replays": 0, "class_flits": 0,
                      "replayed_flits": 0, "bring_ups": 0, "inits_seen_up": 0,
                      "credits_exhausted": 0}
        self.sent_per_kind = {kind: 0 for kind in self.send_kinds}
        self.now = 0
        self.state = DOWN
        self.hold_down = False
        self.clear_link_state()

    # Link state

    def clear_link_state(self):
        self.next_seq = 0
        self.expected_seq = 0
        self.replay = deque()
        self.replay_index = None
        self.ack_timer = 0
        self.nak_pending = False
        self.nak_sent = False
        self.credit_limit = {kind: 0 for kind in self.send_kinds}
        self.credit_used = {kind: 0 for kind in self.send_kinds}
        self.granted = {kind: self.receive_buffer for kind in self.grant_kinds}
        self.accepted_new = {kind: 0 for kind in self.receive_kinds}
        self.releases = deque()
        self.grant_turn = 0
        self.send_turn = 0
        for stream in self.streams.values():
            stream.clear()
        for parser in self.parsers.values():
            parser.clear()

    def restart(self):
        """Back to down, as after a reset of this end."""
        self.state = DOWN
        self.clear_link_state()

    def credits(self, kind):
        return (self.credit_limit[kind] - self.credit_used[kind]) & 0xFF

    def idle(self):
        return not self.replay and not any(stream.pending() for stream in self.streams.values())

    # Receive

    def receive(self, flit):
        if not crc_ok(flit):
            if self.state == UP:
                self.stats["crc_errors"] += 1
                if not self.nak_sent:
                    self.nak_pending = True
            return
        header = unpack_link_header(int.from_bytes(flit[0:4], "little"))
        kind = header["kind"]
        if kind == KIND_IDLE:
            code = header["seq"]
            if code == CODE_INIT:
                if self.state == UP:
                    self.stats["inits_seen_up"] += 1
                    if self.on_link_lost:
                        self.on_link_lost()
                self.clear_link_state()
                self.state = SYNC
                return
            if code == CODE_INIT_ACK:
                if self.state == DOWN:
                    if self.hold_down:
                        return
                    self.clear_link_state()
                    self.go_up()
                elif self.state == UP:
                    return
            elif code != CODE_PLAIN:
                self.problems.append(f"idle flit with control code {code}")
        if self.state == DOWN:
            return
        if self.state == SYNC:
            self.go_up()
        self.link_fields(header)
        if kind == KIND_IDLE:
            return
        if kind not in self.receive_kinds:
            self.problems.append(f"class flit of kind {kind} received")
            return
        seq = header["seq"]
        behind = (self.expected_seq - seq) & 0xFF
        if seq == self.expected_seq:
            self.expected_seq = (seq + 1) & 0xFF
            self.nak_sent = False
            self.nak_pending = False
            self.accepted_new[kind] += 1
            if kind in self.granted and self.accepted_new[kind] > self.granted[kind]:
                self.problems.append(f"{self.name}: kind {kind} flit {seq} sent without a credit")
            elif kind in self.granted and self.accepted_new[kind] == self.granted[kind]:
                self.stats["credits_exhausted"] += 1
            low, high = self.release_delay
            self.releases.append((self.now + self.rng.randint(low, high), kind))
            for packet in self.parsers[kind].feed(flit[4:60], header["head_offset"]):
                if self.on_packet:
                    self.on_packet(kind, packet)
        elif 1 <= behind <= 128:
            self.stats["duplicates"] += 1
        else:
            self.stats["ahead"] += 1
            if not self.nak_sent:
                self.nak_pending = True

    def go_up(self):
        self.state = UP
        self.stats["bring_ups"] += 1

    def link_fields(self, header):
        ack = header["ack"]
        if self.replay:
            distance = (ack - self.replay[0][0]) & 0xFF
            if distance < len(self.replay):
                for _ in range(distance + 1):
                    self.replay.popleft()
                self.ack_timer = 0
                if self.replay_index is not None:
                    self.replay_index = max(0, self.replay_index - distance - 1)
                    if self.replay_index >= len(self.replay):
                        self.replay_index = None
        if header["nak"]:
            self.stats["naks_received"] += 1
            if self.replay:
                self.replay_index = 0
                self.stats["replays"] += 1
        credit_class = header["credit_class"]
        for kind in self.send_kinds:
            if CREDIT_OF_KIND[kind] == credit_class:
                self.credit_limit[kind] = header["credit_count"]

    # Transmit

    def tick(self):
        """Advance one link cycle: timers and receive-buffer releases."""
        self.now += 1
        while self.releases and self.releases[0][0] <= self.now:
            _, kind = self.releases.popleft()
            if kind in self.granted:
                self.granted[kind] += 1
        if self.state == UP and self.replay:
            self.ack_timer += 1
            if self.ack_timer >= self.replay_timeout:
                self.ack_timer = 0
                self.replay_index = 0
                self.stats["timer_replays"] += 1

    def transmit(self):
        if self.state == DOWN:
            return self.control_flit(CODE_INIT)
        if self.state == SYNC:
            return self.control_flit(CODE_INIT_ACK)
        if self.replay_index is not None:
            seq, kind, payload, head_offset = self.replay[self.replay_index]
            self.replay_index += 1
            if self.replay_index >= len(self.replay):
                self.replay_index = None
            self.stats["replayed_flits"] += 1
            return self.class_flit(kind, seq, payload, head_offset)
        if len(self.replay) < REPLAY_DEPTH:
            for step in range(len(self.send_kinds)):
                kind = self.send_kinds[(self.send_turn + step) % len(self.send_kinds)]
                if self.streams[kind].pending() and self.credits(kind) > 0:
                    self.send_turn = (self.send_turn + step + 1) % len(self.send_kinds)
                    payload, head_offset = self.streams[kind].next_payload()
                    seq = self.next_seq
                    self.next_seq = (seq + 1) & 0xFF
                    self.credit_used[kind] = (self.credit_used[kind] + 1) & 0xFF
                    if not self.replay:
                        self.ack_timer = 0
                    self.replay.append((seq, kind, payload, head_offset))
                    self.stats["class_flits"] += 1
                    self.sent_per_kind[kind] += 1
                    return self.class_flit(kind, seq, payload, head_offset)
        return self.control_flit(CODE_PLAIN)

    def credit_field(self):
        if not self.grant_kinds:
            return CREDIT_NONE, 0
        kind = self.grant_kinds[self.grant_turn % len(self.grant_kinds)]
        self.grant_turn += 1
        return CREDIT_OF_KIND[kind], self.granted[kind] & 0xFF

    def link_word(self, kind, seq, head_offset):
        credit_class, credit_count = self.credit_field()
        nak = 0
        if self.state == UP and self.nak_pending:
            nak = 1
            self.nak_pending = False
            self.nak_sent = True
            self.stats["naks_sent"] += 1
        ack = (self.expected_seq - 1) & 0xFF
        return pack_link_header(kind, seq, ack, nak, credit_class, credit_count, head_offset)

    def control_flit(self, code):
        if self.state != UP:
            header = pack_link_header(KIND_IDLE, code, (self.expected_seq - 1) & 0xFF, 0,
                                      CREDIT_NONE, 0, NO_HEAD)
            return make_flit(header, bytes(PAYLOAD_BYTES))
        return make_flit(self.link_word(KIND_IDLE, code, NO_HEAD), bytes(PAYLOAD_BYTES))

    def class_flit(self, kind, seq, payload, head_offset):
        return make_flit(self.link_word(kind, seq, head_offset), payload)

    # Packets

    def send(self, kind, raw, isolate=False):
        self.streams[kind].push(raw, isolate)
