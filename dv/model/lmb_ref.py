"""Transaction-level reference model of one Lucena-MBC instance."""

from dataclasses import dataclass, field

from lmb_format import (
    ECC_CORRECTED, ECC_UNCORRECTABLE, MAX_LENGTH_WORDS, MESSAGE_BYTES, MIN_LENGTH_WORDS, MODE_FULL,
    RESP_DATA, RESP_ERROR, RESP_WRITE_DONE, STATUS_ADDRESS, STATUS_DEST, STATUS_FORMAT, STATUS_OK,
    STATUS_POISONED, STATUS_RETIRED, TYPE_READ, TYPE_WRITE, ceil8, ecc_decode, ecc_error_site,
    unpack_head, unpack_message)

SECTOR_BYTES = 32
BLOCK_SECTORS = 8


@dataclass
class AddressMap:
    sc_bit: int = 8
    rank_bit: int = 9
    bg_bits: tuple = (10, 11, 12)
    ba_bits: tuple = (13, 14)
    col_bits: tuple = (15, 16, 17, 18)
    row_base: int = 19
    capacity: int = 0x200000

    def locate(self, byte_address):
        """Physical place of the beat holding this byte."""
        def bit(n):
            return (byte_address >> n) & 1
        bank_group = sum(bit(b) << i for i, b in enumerate(self.bg_bits))
        bank = sum(bit(b) << i for i, b in enumerate(self.ba_bits))
        high_column = sum(bit(b) << i for i, b in enumerate(self.col_bits))
        column = high_column << 6 | ((byte_address >> 5) & 7) << 3 | ((byte_address >> 2) & 7)
        row = (byte_address >> self.row_base) & 0x3FFFF
        return bit(self.sc_bit), bit(self.rank_bit), bank_group, bank, row, column

    def registers(self):
        return {
            0x020: self.sc_bit | self.rank_bit << 8,
            0x024: self.bg_bits[0] | self.bg_bits[1] << 8 | self.bg_bits[2] << 16,
            0x028: self.ba_bits[0] | self.ba_bits[1] << 8,
            0x02C: (self.col_bits[0] | self.col_bits[1] << 8 | self.col_bits[2] << 16
                    | self.col_bits[3] << 24),
            0x030: self.row_base,
            0x034: self.capacity,
        }


def pattern_word(seed, sc, rank, bank_group, bank, row, column):
    """Initial DRAM content of one beat, shared by the device model and the reference model."""
    value = (seed * 0x9E3779B1 ^ sc << 61 ^ rank << 60 ^ bank_group << 56 ^ bank << 54
             ^ row << 30 ^ column << 8) & ((1 << 64) - 1)
    value = (value ^ (value >> 31)) * 0xBF58476D1CE4E5B9 & ((1 << 64) - 1)
    value = (value ^ (value >> 29)) * 0x94D049BB133111EB & ((1 << 64) - 1)
    return (value ^ (value >> 32)) & 0xFFFFFFFF


@dataclass
class Expected:
    rid: int
    kind: int
    status: int
    size_field: int
    data: bytes = None
    # byte positions whose value the model cannot know (after a datapath reset)
    unknown: frozenset = frozenset()
    cls: int = 0
    address: int = None
    op: int = 0
    note: str = ""
    sent_tck: int = None
    # order of admission, counted over all requests
    position: int = 0
    # RankWindow while the request may get status 5 or be served, and once answered, whether
    # it got status 5
    window: object = None
    got_retired: bool = None
    # a read: (sector index, write) for each sector last written by a write whose outcome
    # was open when the read was sent
    sources: tuple = ()
    # a write whose outcome was open when it was sent: its data, whether it executed, and
    # what served reads said about it as (ID, executed)
    write_data: bytes = None
    executed: bool = None
    implied: list = field(default_factory=list)


class RankWindow:
    """Requests to one rank while a commit retires it or returns it to service.

    Admission switches the rank's outcome once and takes the requests of a class in order,
    so the answers of one class are a run of the old outcome followed by a run of the new."""

    def __init__(self, bit, returning):
        self.bit = bit
        self.returning = returning
        self.served = {}
        self.retired = {}
        self.counts = {"retired": 0, "served": 0}

    def answer(self, expected, retired):
        """Record one answer and return the order errors it shows."""
        self.counts["retired" if retired else "served"] += 1
        cls = expected.cls
        (self.retired if retired else self.served).setdefault(cls, []).append(expected.position)
        old, new = (self.retired, self.served) if self.returning else (self.served, self.retired)
        names = {True: "got status 5", False: "was served"}
        if retired != self.returning:
            clash = any(position > expected.position for position in old.get(cls, ()))
            other, when = names[self.returning], "after"
        else:
            clash = any(position < expected.position for position in new.get(cls, ()))
            other, when = names[not self.returning], "before"
        if clash:
            return [f"ID {expected.rid} to rank bit {self.bit} {names[retired]}, although a request "
                    f"sent {when} it in class {cls} {other}"]
        return []


@dataclass
class PacketOutcome:
    responses: list = field(default_factory=list)
    dropped_ids: list = field(default_factory=list)
    fault: bool = False
    decoder_error: bool = False
    executed: list = field(default_factory=list)


class ReferenceModel:
    """Expected responses and data, in the order requests are admitted in their class."""

    def __init__(self, dest_id=0, address_map=None, retire_mask=0, pattern_seed=1):
        self.dest_id = dest_id
        self.map = address_map or AddressMap()
        self.retire_mask = retire_mask
        self.pattern_seed = pattern_seed
        self.image = {}
        self.unknown_sectors = set()
        # sector -> writes whose outcome was open, in the order they were sent
        self.open_writes = {}
        self.windows = {}
        self.retired_answers = []
        self.admitted = 0
        self.in_flight = {}
        self.dropped = []
        self.fault_packets = 0
        self.error_packets = 0
        # set by a test that injects ECC errors: the ledger and the tCK of the DRAM
        self.ecc = None
        self.clock = None

    # Memory image

    def initial_sector(self, unit):
        out = bytearray()
        for beat in range(8):
            byte_address = unit * SECTOR_BYTES + beat * 4
            word = pattern_word(self.pattern_seed, *self.map.locate(byte_address))
            out += word.to_bytes(4, "little")
        return out

    def sector(self, unit):
        if unit not in self.image:
            self.image[unit] = self.initial_sector(unit)
        return self.image[unit]

    def read_bytes(self, unit, size):
        data = bytearray()
        unknown = set()
        for index in range(size // SECTOR_BYTES):
            if unit + index in self.unknown_sectors:
                unknown.update(range(index * SECTOR_BYTES, (index + 1) * SECTOR_BYTES))
            data += self.sector(unit + index)
        return bytes(data), frozenset(unknown)

    def write_bytes(self, unit, data):
        for index in range(len(data) // SECTOR_BYTES):
            self.image[unit + index] = bytearray(data[index * SECTOR_BYTES:(index + 1) * SECTOR_BYTES])
            self.unknown_sectors.discard(unit + index)
            self.open_writes.pop(unit + index, None)

    def forget_written(self):
        """After a datapath reset, written data may or may not have reached DRAM."""
        self.unknown_sectors.update(self.image.keys())
        self.unknown_sectors.update(self.open_writes.keys())
        self.open_writes.clear()

    def datapath_reset(self):
        self.in_flight.clear()
        self.forget_written()

    # Writes whose outcome is open

    def hold_write(self, write, data):
        write.write_data = bytes(data)
        for index in range(len(data) // SECTOR_BYTES):
            self.open_writes.setdefault(write.address + index, []).append(write)

    def sources_of(self, unit, size):
        return tuple((index, self.open_writes[unit + index][-1]) for index in range(size // SECTOR_BYTES)
                     if unit + index in self.open_writes)

    def settle_write(self, write, executed):
        """The write's answer says whether it executed. The sector then holds the last write
        that executed, or what it held before the open writes."""
        write.executed = executed
        errors = [f"ID {rid}: its read data showed that write ID {write.rid} "
                  f"{'executed' if implied else 'did not execute'}, but the write was "
                  f"{'completed' if executed else 'answered with status 5'}"
                  for rid, implied in write.implied if implied != executed]
        for index in range(len(write.write_data) // SECTOR_BYTES):
            unit = write.address + index
            chain = self.open_writes.get(unit, [])
            place = next((number for number, item in enumerate(chain) if item is write), None)
            if place is None:
                continue
            if executed:
                self.image[unit] = bytearray(write.write_data[index * SECTOR_BYTES:(index + 1) * SECTOR_BYTES])
                self.unknown_sectors.discard(unit)
                del chain[:place + 1]
            else:
                del chain[place]
            if not chain:
                del self.open_writes[unit]
        return errors

    def pick_sources(self, read, data):
        """Expected bytes of each sector of a served read that an open write may have changed.
        A write already answered decides it, and otherwise the data tells which way it went."""
        expected = bytearray(read.data)
        for index, write in read.sources:
            start = index * SECTOR_BYTES
            offset = (read.address + index - write.address) * SECTOR_BYTES
            before = bytes(expected[start:start + SECTOR_BYTES])
            after = write.write_data[offset:offset + SECTOR_BYTES]
            if write.executed is not None:
                expected[start:start + SECTOR_BYTES] = after if write.executed else before
                continue
            got = data[start:start + SECTOR_BYTES]
            known = [i for i in range(SECTOR_BYTES) if start + i not in read.unknown]
            match_after = sum(got[i] == after[i] for i in known)
            match_before = sum(got[i] == before[i] for i in known)
            implied = (read.rid, match_after == len(known))
            if match_after != match_before and len(known) in (match_after, match_before) \
                    and implied not in write.implied:
                write.implied.append(implied)
            if match_after > match_before:
                expected[start:start + SECTOR_BYTES] = after
        read.data = bytes(expected)

    # Retirement and return to service

    def open_window(self, bit, outstanding=True):
        """From now on a request to the rank may get status 5 or be served, until close_window.
        With outstanding set, so may every request to it in flight that expects to be served,
        because the host cannot tell whether it has been admitted. A write among those has
        already been applied, so status 5 leaves its sectors unknown."""
        window = RankWindow(bit, bool(self.retire_mask >> bit & 1))
        self.windows[bit] = window
        if outstanding:
            for expected in self.in_flight.values():
                if expected.address is not None and expected.status == STATUS_OK \
                        and self.rank_of(expected.address)[1] == bit:
                    expected.window = window
        return window

    def close_window(self, bit, retired):
        """The commit has been answered, so later requests get the new outcome alone."""
        window = self.windows.pop(bit, None)
        if retired:
            self.retire_mask |= 1 << bit
        else:
            self.retire_mask &= ~(1 << bit)
        return window

    # Request checks

    def address_status(self, unit, size):
        if unit < 0 or unit >= 1 << 32:
            return STATUS_ADDRESS
        sectors = size // SECTOR_BYTES
        if unit % BLOCK_SECTORS + sectors > BLOCK_SECTORS:
            return STATUS_ADDRESS
        if size >= 64 and unit % 2:
            return STATUS_ADDRESS
        if unit * SECTOR_BYTES >= self.map.capacity * 65536:
            return STATUS_ADDRESS
        _, rank_sc = self.rank_of(unit)
        if self.retire_mask >> rank_sc & 1 and rank_sc not in self.windows:
            return STATUS_RETIRED
        return STATUS_OK

    def rank_of(self, unit):
        sc, rank, *_ = self.map.locate(unit * SECTOR_BYTES)
        return (sc, rank), 2 * sc + rank

    def admit(self, outcome, expected):
        if expected.rid in self.in_flight:
            outcome.dropped_ids.append(expected.rid)
            self.dropped.append(expected.rid)
            return False
        self.in_flight[expected.rid] = expected
        self.admitted += 1
        expected.position = self.admitted
        if self.clock is not None:
            expected.sent_tck = self.clock()
        outcome.responses.append(expected)
        return True

    # Packet decode

    def packet(self, cls, raw):
        """Apply one packet of class cls (1 read, 2 write) as the block must."""
        outcome = PacketOutcome()
        head = unpack_head(raw)
        allowed = TYPE_READ if cls == 1 else TYPE_WRITE
        if (head["type"] != allowed or head["mode"] == 3 or head["length"] < MIN_LENGTH_WORDS
                or head["length"] > MAX_LENGTH_WORDS):
            outcome.fault = True
            self.fault_packets += 1
            return outcome
        mode = head["mode"]
        width = MESSAGE_BYTES[mode]
        length = head["length"] * 8
        messages = []
        for index in range(head["count"]):
            start = 8 + index * width
            if start + width > min(length, len(raw)):
                break
            messages.append(unpack_message(raw[start:start + width], mode))
        whole = len(messages) == head["count"]
        expected_length = ceil8(8 + head["count"] * width)
        if whole:
            expected_length += sum(m["size"] for m in messages if m["op"] == 1)
        format_error = (not whole or length != expected_length
                        or (cls == 1 and any(m["op"] == 1 for m in messages)))

        if head["dest"] != self.dest_id or format_error:
            status = STATUS_DEST if head["dest"] != self.dest_id else STATUS_FORMAT
            outcome.decoder_error = True
            self.error_packets += 1
            for message in messages:
                self.admit(outcome, Expected(message["rid"], RESP_ERROR, status,
                                             message["size_field"], cls=cls, op=message["op"],
                                             note="decoder error"))
            return outcome

        data_offset = ceil8(8 + head["count"] * width)
        for message in messages:
            if mode == MODE_FULL:
                unit = message["field"]
            else:
                unit = head["base"] + message["field"]
            size = message["size"]
            write_data = None
            if message["op"] == 1:
                write_data = raw[data_offset:data_offset + size]
                data_offset += size
            status = self.address_status(unit, size)
            if status != STATUS_OK:
                self.admit(outcome, Expected(message["rid"], RESP_ERROR, status,
                                             message["size_field"], cls=cls, op=message["op"],
                                             address=unit, note="address"))
                continue
            window = self.windows.get(self.rank_of(unit)[1])
            if message["op"] == 1:
                expected = Expected(message["rid"], RESP_WRITE_DONE, STATUS_OK, message["size_field"],
                                    cls=cls, op=1, address=unit, window=window)
                if self.admit(outcome, expected):
                    if window is None:
                        self.write_bytes(unit, write_data)
                    else:
                        self.hold_write(expected, write_data)
                    outcome.executed.append(("W", unit, size))
            else:
                data, unknown = self.read_bytes(unit, size)
                if self.admit(outcome, Expected(message["rid"], RESP_DATA, STATUS_OK,
                                                message["size_field"], data=data, unknown=unknown,
                                                cls=cls, op=0, address=unit, window=window,
                                                sources=self.sources_of(unit, size))):
                    outcome.executed.append(("R", unit, size))
        return outcome

    # Responses

    def check_response(self, response, data):
        """Compare one received response; return a list of mismatch strings."""
        rid = response["rid"]
        expected = self.in_flight.pop(rid, None)
        if expected is None:
            return [f"response for ID {rid} that is not in flight (duplicate or unknown)"]
        errors = []

        # a request whose rank was being retired or returned: status 5 means not executed
        if expected.window is not None:
            retired = response["kind"] == RESP_ERROR and response["status"] == STATUS_RETIRED
            expected.got_retired = retired
            errors += expected.window.answer(expected, retired)
            if retired:
                self.retired_answers.append(rid)
                if expected.op == 1 and expected.write_data is not None:
                    errors += self.settle_write(expected, False)
                elif expected.op == 1:
                    self.unknown_sectors.update(range(expected.address, expected.address + expected.size_field + 1))
                if response["size_field"] != expected.size_field:
                    errors.append(f"ID {rid}: size field {response['size_field']}, expected {expected.size_field}")
                return errors
        if expected.write_data is not None:
            executed = response["kind"] == RESP_WRITE_DONE and response["status"] == STATUS_OK
            errors += self.settle_write(expected, executed)
        if expected.sources and response["kind"] == RESP_DATA and data is not None \
                and len(data) == len(expected.data):
            self.pick_sources(expected, data)

        if self.ecc is not None and expected.kind == RESP_DATA and response["kind"] == RESP_DATA:
            errors += self.ecc.expect(expected, response, data)
        if response["kind"] != expected.kind:
            errors.append(f"ID {rid}: kind {response['kind']}, expected {expected.kind} ({expected.note})")
        if response["status"] != expected.status:
            errors.append(f"ID {rid}: status {response['status']}, expected {expected.status} ({expected.note})")
        if response["size_field"] != expected.size_field:
            errors.append(f"ID {rid}: size field {response['size_field']}, expected {expected.size_field}")
        if response["reserved"]:
            errors.append(f"ID {rid}: reserved response bits set")
        if expected.kind == RESP_DATA and response["kind"] == RESP_DATA and data is not None:
            if len(data) != len(expected.data):
                errors.append(f"ID {rid}: {len(data)} data bytes, expected {len(expected.data)}")
            else:
                bad = [i for i in range(len(data))
                       if i not in expected.unknown and data[i] != expected.data[i]]
                if bad:
                    errors.append(
                        f"ID {rid}: data differs in {len(bad)} bytes from byte {bad[0]} "
                        f"(address unit {expected.address:#x}, got {data[bad[0]]:#04x}, "
                        f"expected {expected.data[bad[0]]:#04x})")
        return errors

    def outstanding(self):
        return sorted(self.in_flight)


# ECC outcomes

def bursts_of(address_map, unit, size):
    """DRAM bursts serving a request: (sc, (rank, bank group, bank, row, first column, BL16), sectors)."""
    if size == SECTOR_BYTES:
        sc, rank, bank_group, bank, row, column = address_map.locate(unit * SECTOR_BYTES)
        return [(sc, (rank, bank_group, bank, row, column & ~7, False), [unit])]
    out = []
    for half in range(size // 64):
        start = unit + 2 * half
        sc, rank, bank_group, bank, row, column = address_map.locate(start * SECTOR_BYTES)
        out.append((sc, (rank, bank_group, bank, row, column & ~15, True), [start, start + 1]))
    return out


def sector_columns(key, sector_unit):
    """Columns of the eight beats of one sector inside its burst."""
    first = key[4] if not key[5] else key[4] + 8 * (sector_unit & 1)
    return range(first, first + 8)


class EccLedger:
    """Expected ECC outcome of host reads, from the bursts that the DRAM served.

    A host read is matched to the RD of each of its bursts issued between its admission
    and its response. No RD means it was served from the write buffer. A burst that the
    DRAM served twice in that window was also read by scrub; if the two reads differ in
    their outcome the read is ambiguous, and the counters are held to a range. Every RD
    left unmatched once the host is idle was a scrub read.

    A read that a write slot served can still find one RD of its burst in its window, that
    of a scrub read of the block whose write-back slot the read was then forwarded from
    (interface specification, Scrub and host traffic). The ports do not show which, so a
    read whose sectors were all written at or after it was sent may have counted nothing,
    and its matched bursts may have been scrub reads."""

    def __init__(self, address_map, devices, clock):
        self.map = address_map
        self.devices = devices
        self.clock = clock
        self.seen = [0] * len(devices)
        self.by_key = [{} for _ in devices]
        self.claimed = set()
        self.host_ce = [0, 0]
        self.host_ue = [0, 0]
        self.host_events = []
        self.ambiguous = 0
        self.ambiguous_sets = []
        self.poisoned = 0
        self.checked_beats = 0
        # corrected beats of unambiguous host reads by flipped part and by sector outcome
        self.corrected_sites = {}
        # sent tck, sectors as (sc, key, unit), lower counts, matched bursts and the bursts
        # taken as the host's of every host read with an ECC event
        self.event_reads = []

    def catch_up(self):
        for sc, device in enumerate(self.devices):
            log = device.read_log
            for burst in log[self.seen[sc]:]:
                self.by_key[sc].setdefault(burst.key(), []).append(burst)
            self.seen[sc] = len(log)

    def candidates(self, sc, key, since, until):
        # a burst whose beats are still on their way is a scrub read issued after the host's own
        return [burst for burst in self.by_key[sc].get(key, ())
                if since <= burst.tck <= until and id(burst) not in self.claimed
                and len(burst.values) == (16 if burst.burst16 else 8)]

    @staticmethod
    def counts(burst):
        outcomes = [ecc_decode(value)[1] for value in burst.values.values()]
        return outcomes.count(ECC_CORRECTED), outcomes

    def expect(self, expected, response, data):
        """Check one read response against the DRAM's bursts; return mismatch strings."""
        self.catch_up()
        now = self.clock()
        since = expected.sent_tck if expected.sent_tck is not None else 0
        errors = []
        poison_possible = False
        poison_certain = False
        raw_options = {}
        ce_low = ce_high = ue_low = ue_high = 0
        placed = []
        matched = []
        claimed = []
        for sc, key, sectors in bursts_of(self.map, expected.address, len(expected.data)):
            placed += [(sc, key, sector) for sector in sectors]
            found = self.candidates(sc, key, since, now)
            if not found:
                continue
            matched += found
            shapes = {tuple(ecc_decode(b.values[c])[1] for c in sorted(b.values)) for b in found}
            if len(shapes) > 1:
                self.ambiguous += 1
                self.ambiguous_sets.append(found)
            else:
                self.claimed.add(id(found[0]))
            ue_per = []
            ce_per = []
            for burst in found:
                corrected, _ = self.counts(burst)
                bad = 0
                for sector in sectors:
                    columns = sector_columns(key, sector)
                    broken = [c for c in columns if ecc_decode(burst.values[c])[1] == ECC_UNCORRECTABLE]
                    if broken:
                        bad += 1
                    # only the uncorrectable beats come back as read, the others corrected
                    for column in broken:
                        offset = (sector - expected.address) * SECTOR_BYTES + (column & 7) * 4
                        raw_options.setdefault(offset, set()).add(burst.values[column] & 0xFFFFFFFF)
                ue_per.append(bad)
                ce_per.append(corrected)
                if len(shapes) == 1 and burst is found[0]:
                    self.note_sites(burst, key, sectors)
                if len(shapes) == 1 and burst is found[0] and (corrected or bad):
                    self.host_events.append((burst.tck, sc, burst, bad > 0))
                    claimed.append(burst)
            ce_low += min(ce_per)
            ce_high += max(ce_per)
            ue_low += min(ue_per)
            ue_high += max(ue_per)
            poison_possible |= max(ue_per) > 0
            poison_certain |= min(ue_per) > 0
        if ce_high or ue_high:
            self.event_reads.append((since, placed, (ce_low, ue_low), matched, claimed))
        self.host_ce[0] += ce_low
        self.host_ce[1] += ce_high
        self.host_ue[0] += ue_low
        self.host_ue[1] += ue_high
        rid = expected.rid
        status = response["status"]
        if status == STATUS_POISONED:
            self.poisoned += 1
            if not poison_possible:
                errors.append(f"ID {rid}: poisoned, but no burst read for it had an uncorrectable beat")
            expected.status = STATUS_POISONED
            # uncorrectable beats of a poisoned sector come back as read
            if data is not None and len(data) == len(expected.data):
                patched = bytearray(expected.data)
                for offset, options in raw_options.items():
                    word = int.from_bytes(data[offset:offset + 4], "little")
                    if word in options:
                        patched[offset:offset + 4] = data[offset:offset + 4]
                expected.data = bytes(patched)
        elif poison_certain:
            errors.append(f"ID {rid}: status {status}, but the DRAM returned an uncorrectable beat for it")
        if data is not None:
            self.checked_beats += len(data) // 4
        return errors

    def last_writes(self):
        """Tck of the last WR of every sector written, by (sc, rank, bank group, bank, row,
        first column)."""
        last = {}
        for sc, device in enumerate(self.devices):
            for burst in device.write_log:
                for first in range(burst.base, burst.base + (16 if burst.burst16 else 8), 8):
                    place = (sc, burst.rank, burst.bank_group, burst.bank, burst.row, first)
                    last[place] = max(last.get(place, burst.tck), burst.tck)
        return last

    def perhaps_forwarded(self):
        """(lower counts, bursts taken as the host's) of the host reads with an event that a
        write slot could have served whole while scrub read their bursts. Such a slot holds
        every sector of the read and issues its last WR after the read is admitted, so each
        sector was written again after the read was sent, and scrub reads are BL16."""
        last = self.last_writes()
        reads = []
        for since, placed, counts, matched, claimed in self.event_reads:
            if all(burst.burst16 for burst in matched) and all(
                    last.get((sc, *key[:4], sector_columns(key, sector)[0]), -1) >= since
                    for sc, key, sector in placed):
                reads.append((counts, claimed))
        return reads

    def host_counts(self):
        """Ranges of ERR_ECC_CE and ERR_ECC_UE, from none for a read that may have been
        forwarded."""
        ce, ue = list(self.host_ce), list(self.host_ue)
        for (ce_low, ue_low), _ in self.perhaps_forwarded():
            ce[0] -= ce_low
            ue[0] -= ue_low
        return ce, ue

    def uncertain_bursts(self):
        """Bursts matched to a host read that were perhaps scrub reads."""
        return [burst for _, claimed in self.perhaps_forwarded() for burst in claimed]

    def note_sites(self, burst, key, sectors):
        for sector in sectors:
            columns = sector_columns(key, sector)
            outcomes = [ecc_decode(burst.values[c])[1] for c in columns]
            poisoned = ECC_UNCORRECTABLE in outcomes
            for column, outcome in zip(columns, outcomes):
                if outcome == ECC_CORRECTED:
                    site = (ecc_error_site(burst.values[column]), "poisoned" if poisoned else "clean")
                    self.corrected_sites[site] = self.corrected_sites.get(site, 0) + 1

    def last_host_event(self):
        """(sc, burst, uncorrectable) of the latest host read with a CE or UE, or None."""
        if not self.host_events:
            return None
        return max(self.host_events, key=lambda event: (event[0], event[1]))[1:]

    def scrub_bursts(self):
        """RD bursts that no host read claimed, per sub-channel."""
        self.catch_up()
        return [[burst for burst in device.read_log if id(burst) not in self.claimed]
                for device in self.devices]

    @staticmethod
    def scrub_kind(burst):
        """Scrub event of one burst: None, "ce" or "ue"."""
        outcomes = [ecc_decode(value)[1] for value in burst.values.values()]
        if ECC_UNCORRECTABLE in outcomes:
            return "ue"
        return "ce" if ECC_CORRECTED in outcomes else None

    def scrub_events(self):
        """Ranges of scrub CE and UE events. One burst of each ambiguous set was the host's,
        and a burst matched to a read that was perhaps forwarded may have been a scrub read."""
        bursts = [burst for per_sc in self.scrub_bursts() for burst in per_sc]
        ranges = {}
        for kind in ("ce", "ue"):
            total = sum(1 for burst in bursts if self.scrub_kind(burst) == kind)
            every = sum(1 for group in self.ambiguous_sets if all(self.scrub_kind(b) == kind for b in group))
            some = sum(1 for group in self.ambiguous_sets if any(self.scrub_kind(b) == kind for b in group))
            perhaps = sum(1 for burst in self.uncertain_bursts() if self.scrub_kind(burst) == kind)
            ranges[kind] = (total - some, total - every + perhaps)
        return ranges

    def last_scrub_event(self):
        """(sc, burst, kind) of the latest scrub read with an error, or None."""
        latest = None
        for sc, per_sc in enumerate(self.scrub_bursts()):
            for burst in per_sc:
                kind = self.scrub_kind(burst)
                if kind and (latest is None or (burst.tck, sc) > (latest[1].tck, latest[0])):
                    latest = (sc, burst, kind)
        return latest


def log_word(sc, rank, bank_group, bank, row, uncorrectable):
    """LOG_ECC_ADDR layout of one event."""
    return sc | rank << 1 | bank_group << 2 | bank << 5 | row << 7 | int(uncorrectable) << 31
