"""Self-tests of the maintenance checks of the device model, run without a simulator."""

import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from lmb_ddr5 import (ACT, MPC, MPC_ZQCAL_LATCH, MPC_ZQCAL_START, MRW, NOP, PDE, PREAB, RD,  # noqa: E402
                      REFAB, REFSB, SRE, TIMING_RESET, MaintSubChannel, encode_command)
from lmb_format import ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE, ecc_encode  # noqa: E402

TIMING = dict(TIMING_RESET, T_RFC1=100, T_RFC2=60, T_RFCSB=40, T_XS=120)


def run(sequence, cycles=None, timing=None, **options):
    """sequence is a list of (tck, rank, name, fields); the debt is checked every cycle."""
    options.setdefault("refresh_tolerance", 0)
    options.setdefault("ref_offsets", (0, 0))
    change_to = options.pop("mode_change_to", None)
    device = MaintSubChannel(0, timing or TIMING, **options)
    device.mode_change_to = change_to
    device.set_dram_reset(1, 0)
    by_cycle = {}
    for tck, rank, name, fields in sequence:
        for offset, word in enumerate(encode_command(name, **fields)):
            slot = by_cycle.setdefault((tck + offset) // 4, ([0] * 4, [3] * 4))
            slot[0][(tck + offset) % 4] = word
            if offset == 0:
                slot[1][(tck + offset) % 4] = 3 & ~(1 << rank)
    last = cycles if cycles is not None else max(by_cycle) + 40
    for cycle in range(last):
        ca, cs = by_cycle.get(cycle, ([0] * 4, [3] * 4))
        device.cycle(cycle, ca, cs)
        device.check_refresh_debt(cycle * 4)
    return device


def same_bank_rounds(interval, rounds, skip_index=None, ranks=(0, 1)):
    sequence = []
    for k in range(1, rounds + 1):
        for rank in ranks:
            for index in range(4):
                if index != skip_index:
                    sequence.append((interval * k + 40 * index + 20 * rank, rank, REFSB, {"bank": index}))
    return sorted(sequence)


def test_same_bank_every_index_paid():
    device = run(same_bank_rounds(400, 8), cycles=900, ref_trefi=800, ref_mode_2x=True, postpone=2)
    assert device.violations == [], device.violations


def test_same_bank_missing_index_flagged():
    device = run(same_bank_rounds(400, 8, skip_index=2), cycles=900, ref_trefi=800, ref_mode_2x=True,
                 postpone=2)
    assert any("bank index 2" in v and "postponement" in v for v in device.violations), device.violations


def test_same_bank_pull_in_flagged():
    sequence = [(40 * n, 0, REFSB, {"bank": 1}) for n in range(1, 7)]
    device = run(sequence, ref_trefi=800, ref_mode_2x=True, pullin=4)
    assert any("bank index 1 pulled in" in v for v in device.violations), device.violations


def test_stagger_offset_moves_due_points():
    # rank 1 falls due 200 tCK after rank 0, so its refreshes may come that much later
    sequence = sorted([(400 * k + 8, 0, REFAB, {}) for k in range(1, 9)]
                      + [(400 * k + 590, 1, REFAB, {}) for k in range(1, 8)])
    device = run(sequence, cycles=900, ref_trefi=400, postpone=0, ref_offsets=(0, 200))
    assert device.violations == [], device.violations
    device = run(sequence, cycles=900, ref_trefi=400, postpone=0, ref_offsets=(0, 0))
    assert any("r1" in v and "postponement" in v for v in device.violations), device.violations


@pytest.mark.parametrize("case,expected", [
    ("trfcsb", "tRFCSB"), ("trrd_sb", "tRRD_SB"), ("refsb_1x", "1x"),
    ("tpd", "minimum power-down"), ("txp", "power-state exit"), ("in_pd", "in power-down"),
    ("tcpded", "tCPDED"), ("ref_in_sr", "in self-refresh"), ("txs", "power-state exit"),
    ("sre_trp", "SRE r0 bank"), ("tzqcal", "tZQCAL"), ("tzqlat", "tZQLAT"),
    ("latch_alone", "without a ZQCal Start"), ("pde_data", "still due"),
    ("exit_refresh", "before the exit REFab"), ("mpc_open", "with a bank open")])
def test_maintenance_violation_flagged(case, expected):
    b = {"bank_group": 0, "bank": 1}
    start = {"operand": MPC_ZQCAL_START}
    latch = {"operand": MPC_ZQCAL_LATCH}
    power = {"T_PD": 20, "T_ZQCAL": 400, "T_ZQLAT": 40}
    sequence = {
        "trfcsb": [(0, 0, REFSB, {"bank": 1}), (20, 0, ACT, b)],
        "trrd_sb": [(0, 0, REFSB, {"bank": 1}), (20, 0, ACT, {"bank_group": 0, "bank": 2})],
        "refsb_1x": [(0, 0, REFSB, {"bank": 0})],
        "tpd": [(0, 0, PDE, {}), (12, 0, NOP, {})],
        "txp": [(0, 0, PDE, {}), (24, 0, NOP, {}), (30, 0, ACT, b)],
        "in_pd": [(0, 0, PDE, {}), (16, 0, ACT, b)],
        "tcpded": [(0, 0, PDE, {}), (4, 0, NOP, {}), (8, 0, ACT, b)],
        "ref_in_sr": [(0, 0, SRE, {}), (40, 0, REFAB, {})],
        "txs": [(0, 0, SRE, {}), (100, 0, NOP, {}), (160, 0, ACT, b)],
        "sre_trp": [(0, 0, ACT, b), (100, 0, PREAB, {}), (110, 0, SRE, {})],
        "tzqcal": [(0, 0, MPC, start), (200, 0, MPC, latch)],
        "tzqlat": [(0, 0, MPC, start), (400, 0, MPC, latch), (420, 0, ACT, b)],
        "latch_alone": [(0, 0, MPC, latch)],
        "pde_data": [(0, 0, ACT, b), (40, 0, RD, b), (60, 0, PDE, {})],
        "exit_refresh": [(0, 0, SRE, {}), (100, 0, NOP, {}), (240, 0, MPC, start)],
        "mpc_open": [(0, 0, ACT, b), (40, 0, MPC, start)],
    }[case]
    device = run(sequence, power_timing=power, ref_trefi=100000, ref_mode_2x=case in ("trfcsb", "trrd_sb"))
    assert any(expected in v for v in device.violations), device.violations


def test_maintenance_legal_sequence():
    b = {"bank_group": 0, "bank": 1}
    power = {"T_PD": 20, "T_ZQCAL": 400, "T_ZQLAT": 40}
    sequence = [
        (0, 0, REFSB, {"bank": 1}), (TIMING["T_RRD_SB"], 0, ACT, {"bank_group": 0, "bank": 2}),
        (TIMING["T_RFCSB"] + 4, 0, ACT, b),
        (0, 1, MPC, {"operand": MPC_ZQCAL_START}), (400, 1, MPC, {"operand": MPC_ZQCAL_LATCH}),
        (440, 1, PDE, {}), (460, 1, NOP, {}), (460 + TIMING["T_XP"] + 1, 1, ACT, b),
        (1000, 0, PREAB, {}), (1000 + TIMING["T_RP"], 0, SRE, {}), (1200, 0, NOP, {}),
        (1200 + TIMING["T_XS"], 0, REFAB, {}), (1200 + TIMING["T_XS"] + TIMING["T_RFC1"], 0, ACT, b)]
    device = run(sorted(sequence), power_timing=power, ref_trefi=100000, ref_mode_2x=True)
    assert device.violations == [], device.violations
    assert [name for _, _, name in device.power_log] == ["PDE", "PDX", "SRE", "SRX"]
    assert [kind for _, _, kind in device.zq_log] == ["start", "latch"]


# Initialization table of about 3,000 tCK after the DRAM left reset, then the setup writes
TABLE = [(100, 0, MRW, {"address": 0, "operand": 0x08}), (140, 1, MRW, {"address": 0, "operand": 0x08}),
         (280, 0, MRW, {"address": 8, "operand": 0x11}), (320, 1, MRW, {"address": 8, "operand": 0x11}),
         (400, 0, MPC, {"operand": MPC_ZQCAL_START}), (440, 1, MPC, {"operand": MPC_ZQCAL_START}),
         (2700, 0, MPC, {"operand": MPC_ZQCAL_LATCH}), (2740, 1, MPC, {"operand": MPC_ZQCAL_LATCH})]
SETUP = [(3000, 0, MRW, {"address": 4, "operand": 0}), (3040, 1, MRW, {"address": 4, "operand": 0})]


def after_setup(rounds, skip=None):
    """A REFab to each rank shortly after each due point counted from the last setup write."""
    return [(3040 + 1032 * k + 40 * (rank + 1), rank, REFAB, {}) for k in range(1, rounds + 1)
            for rank in range(2) if (rank, k) != skip]


def test_table_owes_no_refresh_before_the_setup_write():
    device = run(TABLE + SETUP + after_setup(5), cycles=2200, ref_trefi=1032, postpone=0, pullin=2)
    assert device.violations == [], device.violations
    assert device.max_debt == [1, 1]


def test_missing_refresh_after_the_setup_write_flagged():
    device = run(TABLE + SETUP + after_setup(5, skip=(0, 3)), cycles=2200, ref_trefi=1032, postpone=0,
                 pullin=2)
    assert [v for v in device.violations if "r0 bank index" in v and "postponement limit 0 + 1" in v
            and int(v.split("tCK ")[1].split(":")[0]) >= 3040 + 4 * 1032], device.violations
    assert not any("r1" in v for v in device.violations), device.violations


def test_traffic_without_a_setup_write_counts_from_its_first_command():
    device = run(TABLE + [(3000, 0, ACT, {"bank_group": 0, "bank": 1})], cycles=1400, ref_trefi=1032, postpone=0)
    flagged = [int(v.split("tCK ")[1].split(":")[0]) for v in device.violations if "postponement" in v]
    assert flagged and min(flagged) == 3000 + 2 * 1032, device.violations


@pytest.mark.parametrize("policy", ["keep", "clear"])
def test_no_refresh_owed_in_self_refresh(policy):
    # rank 1 sleeps through ten intervals, then refreshes on time again
    sequence = [(400 * k + 8, 0, REFAB, {}) for k in range(1, 16)]
    sequence += [(400 + 8, 1, REFAB, {}), (520, 1, SRE, {}), (4500, 1, NOP, {})]
    sequence += [(400 * k + 28, 1, REFAB, {}) for k in range(12, 16)]
    device = run(sorted(sequence), cycles=1700, ref_trefi=400, postpone=1, self_refresh_debt=policy)
    assert device.violations == [], device.violations


def test_exit_refresh_pays_nothing():
    # pulled in to the limit before the SRE, so an exit REFab that paid would pass the floor
    sequence = [(40 * n, 1, REFAB, {}) for n in range(1, 5)] + [(400, 1, SRE, {}), (800, 1, NOP, {}),
                                                                  (800 + TIMING["T_XS"], 1, REFAB, {})]
    device = run(sequence, ref_trefi=4000, pullin=4, timing=dict(TIMING, T_RFC1=36))
    assert device.violations == [], device.violations


# Exit from self-refresh into the 1x mode

LEAVE_2X = {"address": 4, "operand": 0x00}
STAY_2X = {"address": 4, "operand": 0x10}


def sleep_with_odd_counts():
    """Rank 0 in 2x mode with bank indexes 0, 2 and 3 odd, asleep from tCK 200 to its SRX at 400."""
    return [(0, 0, REFAB, {}), (100, 0, REFSB, {"bank": 1}), (200, 0, SRE, {}), (400, 0, NOP, {})]


def test_exit_pairs_the_2x_counts_before_the_mode_write():
    after = [(520, 0, REFSB, {"bank": 0}), (560, 0, REFSB, {"bank": 2}), (600, 0, REFSB, {"bank": 3}),
             (640, 0, MRW, LEAVE_2X), (680, 0, REFAB, {}), (780, 0, ACT, {"bank_group": 0, "bank": 1})]
    device = run(sleep_with_odd_counts() + after, ref_trefi=100000, ref_mode_2x=True)
    assert device.violations == [], device.violations
    assert not device.ranks[0].mode_2x


def test_exit_with_every_index_odd():
    # a REFab with every index odd is the extra refresh if the MRW leaving 2x follows, and
    # the exit refresh otherwise
    base = [(0, 0, REFAB, {}), (200, 0, SRE, {}), (400, 0, NOP, {}), (520, 0, REFAB, {})]
    leave = [(580, 0, MRW, LEAVE_2X), (620, 0, REFAB, {}), (720, 0, ACT, {"bank_group": 0, "bank": 1})]
    stay = [(580, 0, ACT, {"bank_group": 0, "bank": 1})]
    for after in (leave, stay):
        device = run(base + after, ref_trefi=100000, ref_mode_2x=True)
        assert device.violations == [], device.violations


@pytest.mark.parametrize("case,expected", [
    ("exit_before_write", "no MRW that leaves 2x mode"), ("even_index", "no extra refresh"),
    ("write_unpaired", "odd number of 2x refreshes"), ("write_same_mode", "does not change the refresh mode"),
    ("write_in_trfcsb", "MRW r0 after REFsb, tRFCSB"), ("refsb_after_write", "1x refresh mode"),
    ("act_after_write", "before the exit REFab")])
def test_exit_order_flagged(case, expected):
    extras = [(520, 0, REFSB, {"bank": 0}), (560, 0, REFSB, {"bank": 2}), (600, 0, REFSB, {"bank": 3})]
    after = {
        "exit_before_write": extras + [(640, 0, REFAB, {})],
        "even_index": [(520, 0, REFSB, {"bank": 1})],
        "write_unpaired": [(520, 0, MRW, LEAVE_2X), (560, 0, REFAB, {})],
        "write_same_mode": [(520, 0, MRW, STAY_2X), (560, 0, REFAB, {})],
        "write_in_trfcsb": extras + [(620, 0, MRW, LEAVE_2X)],
        "refsb_after_write": extras[:2] + [(600, 0, MRW, LEAVE_2X), (640, 0, REFSB, {"bank": 3})],
        "act_after_write": extras + [(640, 0, MRW, LEAVE_2X), (680, 0, ACT, {"bank_group": 0, "bank": 1})],
    }[case]
    device = run(sleep_with_odd_counts() + after, ref_trefi=100000, ref_mode_2x=True)
    assert any(expected in v for v in device.violations), device.violations


def test_exit_extras_pay_nothing():
    # index 0 pulled in to the limit of 1 before the SRE, so an extra REFsb that paid would
    # pass it, and likewise an extra REFab with every index there
    refsb = [(40, 0, REFSB, {"bank": 0}), (200, 0, SRE, {}), (400, 0, NOP, {}), (520, 0, REFSB, {"bank": 0}),
             (560, 0, MRW, LEAVE_2X), (600, 0, REFAB, {})]
    refab = [(40, 0, REFAB, {}), (200, 0, SRE, {}), (400, 0, NOP, {}), (520, 0, REFAB, {}),
             (580, 0, MRW, LEAVE_2X), (620, 0, REFAB, {})]
    for sequence in (refsb, refab):
        device = run(sequence, ref_trefi=4000, pullin=1, ref_mode_2x=True)
        assert device.violations == [], device.violations
        assert device.debts(0, 700) == [0] * 4


def test_debt_kept_over_self_refresh():
    # rank 1 enters with two refreshes owed and must not postpone past the limit afterwards
    sequence = [(400 * k + 8, 0, REFAB, {}) for k in range(1, 12)]
    sequence += [(850, 1, SRE, {}), (2050, 1, NOP, {})]
    keep = run(sorted(sequence), cycles=1150, ref_trefi=400, postpone=1, self_refresh_debt="keep")
    assert any("r1" in v and "postponement" in v for v in keep.violations), keep.violations


def test_due_points_in_the_cycles_of_sre_and_srx_are_owed():
    # Due points at 402, 802 and 1202. The first falls in the memory cycle of the SRE at 400
    # and the last in that of the SRX at 1200, so only the one at 802 is not owed.
    sequence = [(400, 0, SRE, {}), (1200, 0, NOP, {})]
    device = run(sequence, cycles=304, ref_trefi=400, ref_offsets=(2, 0))
    assert device.debts(0, 1203) == [2] * 4


def test_read_log_and_injection():
    rng = random.Random(3)
    device = MaintSubChannel(0, TIMING)
    device.set_dram_reset(1, 0)
    bits = device.inject(rng, 1, 2, 3, 44, 0x45, 1)
    assert device.outcome(1, 2, 3, 44, 0x45) == ECC_CORRECTED and len(bits) == 1
    device.inject(rng, 1, 2, 3, 44, 0x46, 2)
    assert device.outcome(1, 2, 3, 44, 0x46) == ECC_UNCORRECTABLE
    with pytest.raises(ValueError):
        device.inject(rng, 1, 2, 3, 44, 0x46, 1)
    b = {"bank_group": 2, "bank": 3}
    plan = {0: (ACT, dict(b, row=44)), 40: (RD, dict(b, column=0x40))}
    for cycle in range(80):
        ca, cs = [0] * 4, [3] * 4
        for phase in range(4):
            tck = cycle * 4 + phase
            for begin, (name, fields) in plan.items():
                words = encode_command(name, **fields)
                if begin <= tck < begin + len(words):
                    ca[phase] = words[tck - begin]
                    if tck == begin:
                        cs[phase] = 0b01
        device.cycle(cycle, ca, cs)
        rd_en = sum(1 << beat for (c, beat) in device.read_beats if c == cycle)
        device.data_cycle(cycle, rd_en, 0, 0, [0] * 8)
    assert device.violations == [], device.violations
    assert len(device.read_log) == 1
    burst = device.read_log[0]
    assert burst.key() == (1, 2, 3, 44, 0x40, True) and len(burst.values) == 16
    outcomes = burst.outcomes()
    assert outcomes[0x45] == ECC_CORRECTED and outcomes[0x46] == ECC_UNCORRECTABLE
    assert sum(1 for o in outcomes.values() if o == ECC_CLEAN) == 14
    assert burst.values[0x40] == device.beat(1, 2, 3, 44, 0x40) and ecc_encode(0) != burst.values[0x40]


def test_ecc_ledger_host_and_scrub():
    from lmb_ddr5 import ReadBurst
    from lmb_format import RESP_DATA, STATUS_OK, STATUS_POISONED
    from lmb_ref import AddressMap, EccLedger, Expected, bursts_of

    amap = AddressMap()
    devices = [MaintSubChannel(sc, TIMING) for sc in range(2)]
    now = [0]
    ledger = EccLedger(amap, devices, lambda: now[0])
    data = bytes(range(64))

    def served(unit, tck, flips):
        sc, key, _ = bursts_of(amap, unit, 64)[0]
        burst = ReadBurst(tck, *key)
        for beat in range(16):
            word = int.from_bytes(data[4 * beat:4 * beat + 4], "little")
            value = ecc_encode(word)
            for bit in flips.get(beat, ()):
                value ^= 1 << bit
            burst.values[key[4] + beat] = value
        devices[sc].read_log.append(burst)
        return burst

    # host read with one corrected beat in sector 0 and an uncorrectable one in sector 1
    served(0x100, 50, {2: [5], 12: [1, 33]})
    expected = Expected(1, RESP_DATA, STATUS_OK, 1, data=data, address=0x100, sent_tck=10)
    now[0] = 200
    raw = bytearray(data)
    raw[48] ^= 1 << 1
    errors = ledger.expect(expected, {"rid": 1, "status": STATUS_POISONED}, bytes(raw))
    assert errors == [] and expected.status == STATUS_POISONED and expected.data == bytes(raw)
    assert ledger.host_ce == [1, 1] and ledger.host_ue == [1, 1]

    # status OK although the DRAM returned an uncorrectable beat
    served(0x200, 250, {0: [3, 4]})
    expected = Expected(2, RESP_DATA, STATUS_OK, 1, data=data, address=0x200, sent_tck=210)
    now[0] = 400
    assert ledger.expect(expected, {"rid": 2, "status": STATUS_OK}, data)

    # a scrub read of one block and a scrub read racing a host read of another
    scrubbed = served(0x300, 500, {7: [2]})
    served(0x400, 610, {})
    served(0x400, 620, {1: [6]})
    expected = Expected(3, RESP_DATA, STATUS_OK, 1, data=data, address=0x400, sent_tck=600)
    now[0] = 700
    assert ledger.expect(expected, {"rid": 3, "status": STATUS_OK}, data) == []
    assert ledger.ambiguous == 1 and ledger.host_ce == [1, 2]
    ranges = ledger.scrub_events()
    assert ranges["ce"] == (1, 2) and ranges["ue"] == (0, 0)
    sc, burst, kind = ledger.last_scrub_event()
    assert kind == "ce" and burst.tck in (scrubbed.tck, 620)
    sc, burst, uncorrectable = ledger.last_host_event()
    assert burst.tck == 250 and uncorrectable


def test_ecc_ledger_read_forwarded_from_write_back():
    from lmb_ddr5 import ReadBurst, WriteBurst
    from lmb_format import RESP_DATA, STATUS_OK
    from lmb_ref import AddressMap, EccLedger, Expected, bursts_of

    amap = AddressMap()
    devices = [MaintSubChannel(sc, TIMING) for sc in range(2)]
    now = [0]
    ledger = EccLedger(amap, devices, lambda: now[0])
    data = bytes(range(64))

    def served(unit, tck, flips):
        sc, key, _ = bursts_of(amap, unit, 64)[0]
        burst = ReadBurst(tck, *key)
        for beat in range(16):
            value = ecc_encode(int.from_bytes(data[4 * beat:4 * beat + 4], "little"))
            for bit in flips.get(beat, ()):
                value ^= 1 << bit
            burst.values[key[4] + beat] = value
        devices[sc].read_log.append(burst)
        return sc, key

    def written(sc, key, tck):
        devices[sc].write_log.append(WriteBurst(tck, *key))

    # Scrub reads the block with a corrected beat while the host read is on its way, and the
    # host read is admitted after the write-back and forwarded from it, so the only RD in
    # its window is the scrub's. The write-back's WR comes after the response.
    sc, key = served(0x100, 620, {3: [5]})
    expected = Expected(1, RESP_DATA, STATUS_OK, 1, data=data, address=0x100, sent_tck=600)
    now[0] = 700
    assert ledger.expect(expected, {"rid": 1, "status": STATUS_OK}, data) == []
    assert ledger.host_counts() == ([1, 1], [0, 0])
    written(sc, key, 760)
    assert ledger.host_counts() == ([0, 1], [0, 0])
    assert ledger.scrub_events() == {"ce": (0, 1), "ue": (0, 0)}
    assert [burst.tck for burst in ledger.uncertain_bursts()] == [620]

    # a block last written before the read was sent was read from DRAM by the host
    sc, key = served(0x200, 930, {9: [2]})
    written(sc, key, 880)
    expected = Expected(2, RESP_DATA, STATUS_OK, 1, data=data, address=0x200, sent_tck=900)
    now[0] = 1000
    assert ledger.expect(expected, {"rid": 2, "status": STATUS_OK}, data) == []
    assert ledger.host_counts() == ([1, 2], [0, 0])

    # a write of one sector after the read cannot have served both
    sc, key = served(0x300, 1130, {0: [7]})
    written(sc, (*key[:4], key[4] + 8, False), 1150)
    expected = Expected(3, RESP_DATA, STATUS_OK, 1, data=data, address=0x300, sent_tck=1100)
    now[0] = 1200
    assert ledger.expect(expected, {"rid": 3, "status": STATUS_OK}, data) == []
    assert ledger.host_counts() == ([2, 3], [0, 0])

    # scrub reads are BL16, so the BL8 RD of a 32-byte read was the host's own
    sc, key, _ = bursts_of(amap, 0x400, 32)[0]
    burst = ReadBurst(1330, *key)
    for beat in range(8):
        burst.values[key[4] + beat] = ecc_encode(beat) ^ (1 << 4 if beat == 6 else 0)
    devices[sc].read_log.append(burst)
    written(sc, key, 1350)
    expected = Expected(4, RESP_DATA, STATUS_OK, 1, data=bytes(range(0, 32)), address=0x400, sent_tck=1300)
    now[0] = 1400
    ledger.expect(expected, {"rid": 4, "status": STATUS_OK}, None)
    assert ledger.host_counts() == ([3, 4], [0, 0])


def test_entering_2x_needs_every_index_paid():
    two_x = {"address": 4, "operand": 0x10}
    owing = [(8, 0, REFAB, {}), (2000, 0, MRW, two_x)]
    device = run(owing, ref_trefi=800, postpone=4)
    assert any("bank index debts [1, 1, 1, 1]" in v for v in device.violations), device.violations
    paid = [(8, 0, REFAB, {}), (810, 0, REFAB, {}), (1000, 0, MRW, two_x)]
    device = run(paid, ref_trefi=800, postpone=4)
    assert device.violations == [], device.violations
    assert device.debts(0, 1000 + 399) == [0] * 4 and device.debts(0, 1000 + 400) == [1] * 4


def test_leaving_2x_carries_an_index_debt():
    # 2x from the start, index 3 owes one at the write and the others are pulled in by one
    one_x = {"address": 4, "operand": 0}
    sequence = [(100 * (index + 1), 0, REFSB, {"bank": index}) for index in range(3)]
    sequence += [(440 + 40 * index, 0, REFSB, {"bank": index}) for index in range(3)]
    device = run(sequence + [(600, 0, MRW, one_x)], cycles=200, ref_trefi=800, ref_mode_2x=True,
                 postpone=4, mode_change_to=False)
    assert device.violations == [], device.violations
    assert device.debts(0, 700) == [0, 0, 0, 1]
    assert device.debts(0, 600 + 800) == [1, 1, 1, 2]


def test_leaving_2x_carries_half_the_debt():
    # two REFab pay the first 2x due point, the second due point is owed at the write and
    # carried as one 1x refresh, and a third 2x due point would be carried as one as well
    base = [(8, 0, REFAB, {}), (440, 0, REFAB, {})]
    for write, carried in ((900, 1), (1300, 1), (1700, 2)):
        device = run(base + [(write, 0, MRW, LEAVE_2X)], ref_trefi=800, ref_mode_2x=True, postpone=4,
                     mode_change_to=False)
        assert device.violations == [], device.violations
        assert device.debts(0, write + 4) == [carried] * 4
    # With POSTPONE 1 the carried one leaves room for one more due point, and the next one
    # breaks the limit unless a refresh comes between
    late = [violation for violation in run(base + [(900, 0, MRW, LEAVE_2X)], cycles=700, ref_trefi=800,
                                           ref_mode_2x=True, postpone=1, mode_change_to=False).violations
            if "r0" in violation]
    assert any("refresh debt 3" in violation for violation in late), late
    paying = base + [(900, 0, MRW, LEAVE_2X), (1720, 0, REFAB, {})]
    late = [violation for violation in run(paying, cycles=700, ref_trefi=800, ref_mode_2x=True, postpone=1,
                                           mode_change_to=False).violations if "r0" in violation]
    assert late == [], late


def test_extra_refab_pays_what_is_owed():
    # At the extra REFab every index is odd, index 0 is at the pull-in limit of 1 and the
    # others owe one, so it pays nothing; one that paid would pull index 0 in too far
    sequence = [(410, 0, REFAB, {}), (480, 0, REFSB, {"bank": 0}), (810, 0, REFSB, {"bank": 0}),
                (850, 0, REFAB, {}), (920, 0, MRW, LEAVE_2X)]
    device = run(sequence, ref_trefi=800, ref_mode_2x=True, pullin=1, mode_change_to=False)
    assert device.violations == [], device.violations
    assert device.debts(0, 924) == [0, 1, 1, 1]
    # with every index owing two it pays one of each, and the one left is carried
    sequence = [(410, 0, REFAB, {}), (1210, 0, REFAB, {}), (1290, 0, MRW, LEAVE_2X)]
    device = run(sequence, ref_trefi=800, ref_mode_2x=True, pullin=1, mode_change_to=False)
    assert device.violations == [], device.violations
    assert device.debts(0, 1294) == [1] * 4


def test_extra_refsb_pays_its_own_index_when_owed():
    # The REFsb of index 1 at 530 evens its count with nothing owed and pays nothing, those of
    # indexes 2 and 3 come after a due point and pay one each
    sequence = [(410, 0, REFAB, {}), (480, 0, REFSB, {"bank": 0}), (530, 0, REFSB, {"bank": 1}),
                (810, 0, REFSB, {"bank": 2}), (850, 0, REFSB, {"bank": 3}), (900, 0, MRW, LEAVE_2X)]
    device = run(sequence, ref_trefi=800, ref_mode_2x=True, pullin=1, mode_change_to=False)
    assert device.violations == [], device.violations
    assert device.debts(0, 904) == [0, 1, 0, 0]
    # outside a change of mode every REFsb pays
    device = run(sequence[:3], cycles=140, ref_trefi=800, ref_mode_2x=True, pullin=1)
    assert device.debts(0, 540) == [-1, -1, 0, 0]


def test_due_window_keeps_both_carries():
    # The write at 804 falls 4 tCK after a 2x due point, inside a due window of 16, so a
    # carry of 0 and of 1 are both kept until the later refreshes tell them apart
    base = [(410, 0, REFAB, {}), (480, 0, REFAB, {}), (804, 0, MRW, LEAVE_2X)]

    def rank_0(sequence, window, cycles=700, **limits):
        device = run(sequence, cycles=cycles, ref_trefi=800, ref_mode_2x=True, mode_change_to=False,
                     due_window=window, **limits)
        return [violation for violation in device.violations if "r0" in violation]

    # no refresh for two 1x intervals: only a carry of 0 keeps the debt within POSTPONE 1 + 1
    assert rank_0(base, 16, postpone=1) == []
    assert any("refresh debt 3" in violation for violation in rank_0(base, 0, postpone=1))
    # one REFab right after the write: only a carry of 1 keeps it within PULLIN 0
    assert rank_0(base + [(840, 0, REFAB, {})], 16, cycles=260, pullin=0) == []
    late = rank_0(base + [(840, 0, REFAB, {}), (960, 0, REFAB, {})], 16, cycles=260, pullin=0)
    assert any("pulled in past the limit 0" in violation for violation in late), late
    # Both together break both carries
    both = rank_0(base + [(840, 0, REFAB, {})], 16, cycles=900, postpone=1, pullin=0)
    assert any("refresh debt" in violation for violation in both), both
