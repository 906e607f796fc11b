"""DDR5 device model per rank and sub-channel, with the PHY read-return model."""

from collections import deque

from lmb_format import ECC_CLEAN, ecc_decode, ecc_encode
from lmb_ref import pattern_word

TIMING_NAMES = (
    "T_RCD", "T_RP", "T_RAS", "T_RC", "T_RRD_S", "T_RRD_L", "T_FAW", "T_CCD_S", "T_CCD_L",
    "T_CCD_L_WR", "T_WTR_S", "T_WTR_L", "T_RTP", "T_WR", "T_RTW", "T_RTR_RANK", "T_WTW_RANK",
    "T_WTR_RANK", "T_PPD", "T_RFC1", "T_RFC2", "T_RFCSB", "T_RRD_SB", "T_XP", "T_CPDED", "T_XS",
    "T_MRD")

TIMING_RESET = dict(zip(TIMING_NAMES, (
    36, 36, 71, 107, 8, 11, 32, 8, 11, 44, 48, 64, 17, 108, 14, 10, 10, 10, 2, 650, 353, 254, 66,
    17, 11, 672, 31)))

NUM_BANKS = 32
NEVER = -(1 << 40)

# refresh mode bit of the DRAM (MR4 OP[4], 1 for the 2x rate)
REF_MODE_MR = 4
REF_MODE_BIT = 4

# tCK either side of a due point in which the device model cannot tell whether the block has
# counted it yet
DUE_WINDOW = 16

# a pair further apart than this meets every limit, so older swaps can be dropped
SWAP_HORIZON = 1 << 14

# command names
ACT, RD, WR, MRW, PRE, PRESB, PREAB, REFAB, REFSB, SRE, PDE, MPC, NOP = (
    "ACT", "RD", "WR", "MRW", "PRE", "PREsb", "PREab", "REFab", "REFsb", "SRE", "PDE", "MPC", "NOP")
TWO_CYCLE = (ACT, RD, WR, MRW)


def _bits(value, low, count):
    return (value >> low) & ((1 << count) - 1)


def encode_command(name, bank_group=0, bank=0, row=0, column=0, burst16=True, auto_precharge=False,
                   address=0, operand=0):
    """CA words of one command, one per tCK, for directed sequences."""
    def ca04(text):
        return sum(1 << i for i, level in enumerate(text.split()) if level == "H")

    bank_bits = bank << 6 | bank_group << 8
    if name == ACT:
        first = (row & 7) << 2 | (row >> 3 & 1) << 5 | bank_bits
        second = (row >> 4) & 0x1FFF | (row >> 17 & 1) << 13
        return [first, second]
    if name in (RD, WR):
        first = ca04("H L H H H" if name == RD else "H L H H L") | int(burst16) << 5 | bank_bits
        second = ((column >> 3) & 0xFF) << 1 | (0 if auto_precharge else 1) << 10
        if name == WR:
            second |= 1 << 11
        else:
            second |= (column >> 2) & 1
        return [first, second]
    if name == MRW:
        return [ca04("H L H L L") | (address & 0xFF) << 5, operand & 0xFF]
    if name == PRE:
        return [ca04("H H L H H") | bank_bits]
    if name == PRESB:
        return [ca04("H H L H L") | bank << 6 | 1 << 10]
    if name == PREAB:
        return [ca04("H H L H L")]
    if name == REFAB:
        return [ca04("H H L L H")]
    if name == REFSB:
        return [ca04("H H L L H") | bank << 6 | 1 << 10]
    if name == SRE:
        return [ca04("H H H L H") | 1 << 9]
    if name == PDE:
        return [ca04("H H H L H") | 1 << 10]
    if name == MPC:
        return [ca04("H H H H L") | (operand & 0xFF) << 5]
    if name == NOP:
        return [ca04("H H H H H")]
    raise ValueError(name)


def decode_first(ca):
    """Name of the command whose first tCK carries ca."""
    low = ca & 0x1F
    if low & 3 == 0:
        return ACT
    table = {0b01101: WR, 0b11101: RD, 0b00101: MRW, 0b11011: PRE, 0b11111: NOP, 0b01111: MPC}
    # CA0 is bit 0, so "H L H H L" reads as 0b01101
    if low in table:
        return table[low]
    if low == 0b01011:
        return PRESB if ca >> 10 & 1 else PREAB
    if low == 0b10011:
        return REFSB if ca >> 10 & 1 else REFAB
    if low == 0b10111:
        return SRE if ca >> 9 & 1 else PDE
    return None


def carried_debt(debt, mode_2x):
    """Debt that a rank keeps across the MRW of a new refresh mode when it wakes from
    self-refresh or leaves 2x mode: none if it was paid up, else doubled into 2x mode and
    halved, rounded up, into 1x mode."""
    if debt <= 0:
        return 0
    return debt * 2 if mode_2x else (debt + 1) // 2


def extra_pays(debts, pullin, name, bank=None):
    """Whether an extra refresh of an awake rank leaving 2x mode pays, given the debt of every
    bank index at its tCK: a REFab when some index owes and none is at the pull-in limit, a
    REFsb when its own index owes."""
    if name == REFAB:
        return max(debts) > 0 and min(debts) > -pullin
    return debts[bank] > 0


class Violation(Exception):
    pass


class Wake:
    """How far a rank has come in its exit sequence after SRX."""

    __slots__ = ("extras", "written", "open_refab", "after_open", "awake_debt_ok")

    def __init__(self):
        # extra refreshes that pair the 2x counts before the MRW that leaves 2x mode
        self.extras = 0
        self.written = False
        # A REFab in 2x mode with every bank index odd and no MRW yet is the extra refresh
        # if the MRW leaving 2x mode follows, and the exit refresh otherwise
        self.open_refab = False
        # An MRW right after such a REFab is that of an awake rank if no REFab follows it,
        # and then it must have met the check of an awake rank
        self.after_open = False
        self.awake_debt_ok = True


class Limit(int):
    """A constraint value that remembers the registers it was read from."""

    def __new__(cls, value, names):
        limit = super().__new__(cls, value)
        limit.names = names
        return limit

    def __add__(self, other):
        if isinstance(other, Limit):
            return Limit(int(self) + int(other), self.names + other.names)
        return int(self) + other

    def __radd__(self, other):
        return int(self) + other


class TimingSet(dict):
    """Register values of one timing set; a lookup returns a Limit."""

    def __getitem__(self, name):
        return Limit(dict.__getitem__(self, name), (name,))


class Swap:
    """One timing-set swap whose instant is only known to lie in [earliest, latest]."""

    def __init__(self, old, earliest, latest):
        self.old = old
        self.earliest = earliest
        self.latest = latest


class Bank:
    __slots__ = ("row", "act", "closed_at", "last_rd", "last_wr", "auto_pre_at", "closed_by")

    def __init__(self):
        self.row = None
        self.act = NEVER
        self.closed_at = NEVER
        self.last_rd = NEVER
        self.last_wr = NEVER
        self.auto_pre_at = None
        # (column tCK, tRTP or tWR, ACT tCK) of the auto-precharge that closed the bank
        self.closed_by = None


class RankState:
    def __init__(self):
        self.banks = [Bank() for _ in range(NUM_BANKS)]
        self.last_act_bg = [NEVER] * 8
        self.acts = deque(maxlen=4)
        self.last_rd_bg = [NEVER] * 8
        self.last_wr_bg = [NEVER] * 8
        self.last_rd = NEVER
        self.last_wr = NEVER
        self.last_pre = NEVER
        self.last_refab = NEVER
        self.refab_mode_2x = False
        self.last_refsb = [NEVER] * 4
        self.last_refsb_any = NEVER
        self.last_refsb_index = None
        self.last_mrw = NEVER
        self.exit_at = NEVER
        self.exit_limit = 0
        self.pde_at = NEVER
        self.power_state = "active"
        self.refreshes = [0] * 4
        self.mode_2x = False
        self.ref_origin = None
        # due points not owed because they fell inside self-refresh
        self.skipped = 0
        self.asleep_at = None
        # exit sequence after SRX, or None once the exit refresh has issued
        self.waking = None
        # refreshes of allowance for the grid of a rank whose refresh rate just changed
        self.grid_slack = 0
        # refreshes per bank index in 2x mode since the last mode write
        self.refreshes_2x = [0] * 4


class Ddr5SubChannel:
    """Two ranks of one sub-channel: command decode, bank state, timing and data.

    Refresh is counted from the start of traffic, which the ports do not show. We count from
    the release of DRAM RESET_n and move the start to every MRW or MPC up to the first
    refresh, which places it within the tolerance. An MRW or MPC ahead of the first setup
    write (the MRW of MR4 that every rank gets after the initialization table, just before
    traffic) is a command of the table, so nothing is owed from it until the setup write, or
    an ACT or refresh if none comes, which starts the count again."""

    def __init__(self, sc, timing, cl=36, cwl=34, ref_trefi=8580, ref_mode_2x=False, postpone=4,
                 pullin=4, pattern_seed=1, refresh_tolerance=None, due_window=None, log=None):
        self.sc = sc
        self.timing = dict(timing)
        self.cl = cl
        self.cwl = cwl
        self.ref_trefi = ref_trefi
        self.ref_mode_2x = ref_mode_2x
        self.postpone = postpone
        self.pullin = pullin
        self.pattern_seed = pattern_seed
        self.tolerance = refresh_tolerance if refresh_tolerance is not None else timing["T_MRD"] + 256
        self.due_window = due_window if due_window is not None else min(self.tolerance, DUE_WINDOW)
        self.log = log
        self.violations = []
        self.commands = []
        self.record_commands = False
        self.counts = {}
        self.storage = {}
        self.in_reset = True
        if not hasattr(self, "exempt_ranks"):
            self.exempt_ranks = set()
        self.reset_all()

    # State

    def reset_all(self):
        self.ranks = [RankState(), RankState()]
        for state in self.ranks:
            state.mode_2x = self.ref_mode_2x
        self.pending = None
        self.read_beats = {}
        self.write_beats = {}
        self.last_rd_sc = NEVER
        self.refresh_start = None
        self.refresh_deadline = None
        # no ACT or refresh yet since the DRAM left reset, so the setup step is still running
        self.traffic_seen = False
        # ranks that got the MRW of MR4 since the DRAM left reset
        self.mode_written = set()
        # the initialization table is running, so no refresh is owed
        self.table_running = False
        # refresh mode that a commit in progress moves the ranks to, or None
        self.mode_change_to = None
        self.last_refab_extra = False
        # whether the last REFab or REFsb paid debt, and whether it was an extra refresh of an
        # awake rank leaving 2x mode
        self.refresh_paid = True
        self.refresh_extra = False

    @property
    def timing(self):
        return self._timing

    @timing.setter
    def timing(self, values):
        """A set taken at once, for every pair, with no swap window."""
        self._timing = TimingSet(values)
        self.swaps = []

    def violation(self, text):
        message = f"sc{self.sc}: {text}"
        self.violations.append(message)
        if self.log:
            self.log.error("DDR5 violation: %s", message)

    def set_dram_reset(self, level, tck):
        if level == 0:
            if not self.in_reset:
                self.reset_all()
            self.in_reset = True
        elif self.in_reset:
            self.in_reset = False
            self.refresh_start = tck
            self.update_deadline()

    # Stored beats

    def beat(self, rank, bank_group, bank, row, column):
        key = (rank, bank_group, bank, row, column)
        if key not in self.storage:
            word = pattern_word(self.pattern_seed, self.sc, rank, bank_group, bank, row, column)
            self.storage[key] = ecc_encode(word)
        return self.storage[key]

    def flip(self, rank, bank_group, bank, row, column, bits):
        value = self.beat(rank, bank_group, bank, row, column)
        for bit in bits:
            value ^= 1 << bit
        self.storage[(rank, bank_group, bank, row, column)] = value

    # Decode of one memory cycle

    def cycle(self, memory_cycle, ca_words, cs_words):
        """ca_words[phase] is CA[13:0], cs_words[phase] the two chip selects (bit r is rank r)."""
        for phase in range(4):
            tck = memory_cycle * 4 + phase
            cs = cs_words[phase]
            ca = ca_words[phase]
            if self.pending is not None:
                name, rank, first, start = self.pending
                self.pending = None
                if cs != 0b11:
                    self.violation(f"tCK {tck}: chip select low in the second tCK of {name}")
                self.execute(name, rank, first, ca, start)
                continue
            if cs == 0b11:
                if ca != 0:
                    self.violation(f"tCK {tck}: CA {ca:#x} is not 0 with no command")
                continue
            if cs == 0b00:
                self.violation(f"tCK {tck}: both ranks selected")
                continue
            rank = 0 if cs == 0b10 else 1
            if self.in_reset:
                self.violation(f"tCK {tck}: command while DRAM RESET_n is low")
            if phase & 1:
                self.violation(f"tCK {tck}: command in odd tCK phase {phase}")
            name = decode_first(ca)
            if name is None:
                self.violation(f"tCK {tck}: unknown command CA {ca:#06x}")
                continue
            if name in TWO_CYCLE:
                self.pending = (name, rank, ca, tck)
            else:
                self.execute(name, rank, ca, 0, tck)

    # Command checks

    def need(self, tck, since, minimum, text):
        if isinstance(minimum, Limit) and self.swaps and tck - since < SWAP_HORIZON:
            minimum, note = self.swap_limit(minimum.names, since, tck)
            if tck - since < minimum:
                self.violation(f"tCK {tck}: {text} ({tck - since} < {minimum}, {note})")
            return
        if tck - since < minimum:
            self.violation(f"tCK {tck}: {text} ({tck - since} < {minimum})")

    # Timing-set swaps

    def declare_swap(self, new_timing, earliest, latest):
        """The set in force becomes new_timing at one tCK in [earliest, latest].

        A pair of commands on one side of the swap is checked against the set of that side,
        and a pair straddling it against the larger of the two. The instant is not seen at
        the ports, so every pair narrows the range of instants under which it is legal, and
        a pair that no remaining instant makes legal is a violation."""
        if self.swaps:
            earliest = max(earliest, self.swaps[-1].latest)
        latest = max(latest, earliest)
        self.swaps.append(Swap(self._timing, earliest, latest))
        self._timing = TimingSet(new_timing)

    def bound_swap(self, latest):
        """The latest swap took effect at or before tCK latest."""
        if not self.swaps:
            return
        swap = self.swaps[-1]
        if latest < swap.earliest:
            self.violation(f"tCK {latest}: the commands seen need the timing swap after tCK "
                           f"{swap.earliest}, later than the commit allows")
            swap.earliest = latest
        swap.latest = min(swap.latest, latest)

    def swap_window(self):
        """Range of instants still possible for the latest swap, or None."""
        if not self.swaps:
            return None
        return self.swaps[-1].earliest, self.swaps[-1].latest

    def swap_limit(self, names, since, tck):
        """Smallest limit of a pair (since, tck) that some order of the pending swaps allows."""
        while self.swaps and self.swaps[0].latest + SWAP_HORIZON < tck:
            self.swaps.pop(0)
        sets = [swap.old for swap in self.swaps] + [self._timing]

        def value(index):
            return sum(dict.__getitem__(sets[index], name) for name in names)

        def required(first, last):
            return max(value(index) for index in range(first, last + 1))

        # regime of a command: the number of swaps at or before its tCK
        first_low = sum(1 for swap in self.swaps if swap.latest <= since)
        first_high = sum(1 for swap in self.swaps if swap.earliest <= since)
        last_low = sum(1 for swap in self.swaps if swap.latest <= tck)
        gap = tck - since
        uncertain = [index for index, swap in enumerate(self.swaps)
                     if swap.earliest <= tck and swap.latest > since
                     and not (swap.earliest > since and swap.latest <= tck)]
        if len(uncertain) != 1:
            best = min(required(first, max(first, last_low)) for first in range(first_low, first_high + 1))
            latest = self.swaps[-1] if self.swaps else None
            return best, (f"timing swap in tCK {latest.earliest} to {latest.latest}" if latest else "")

        # one swap undecided: keep only the instants that make this pair legal
        index = uncertain[0]
        swap = self.swaps[index]
        others = [other for number, other in enumerate(self.swaps) if number != index]
        before_since = sum(1 for other in others if other.latest <= since)
        before_tck = sum(1 for other in others if other.latest <= tck)
        options = []
        if swap.earliest <= since:
            options.append((required(before_since + 1, before_tck + 1), swap.earliest, since))
        if swap.latest > since and swap.earliest <= tck:
            options.append((required(before_since, before_tck + 1), max(swap.earliest, since + 1),
                            min(swap.latest, tck)))
        if swap.latest > tck:
            options.append((required(before_since, before_tck), tck + 1, swap.latest))
        legal = [(low, high) for limit, low, high in options if gap >= limit]
        if not legal:
            return min(limit for limit, _, _ in options), \
                f"no swap instant in tCK {swap.earliest} to {swap.latest} makes it legal"
        swap.earliest = min(low for low, _ in legal)
        swap.latest = max(high for _, high in legal)
        return 0, ""

    def origin(self, rank):
        """tCK from which refreshes of the rank are counted. Rank 1 falls due half an
        interval after rank 0 until its first mode write, from which it counts alone."""
        state = self.ranks[rank]
        if state.ref_origin is not None:
            return state.ref_origin
        return self.refresh_start + rank * (self.interval(rank) // 2)

    def interval(self, rank):
        """REFab interval of the mode the rank's DRAM is in."""
        return self.ref_trefi // 2 if self.ranks[rank].mode_2x else self.ref_trefi

    def due_points(self, rank, tck):
        return max(0, (tck - self.origin(rank)) // self.interval(rank))

    def refresh_debt(self, rank, tck):
        """Refreshes due minus issued for the rank, or None before counting starts."""
        if self.refresh_start is None:
            return None
        state = self.ranks[rank]
        return self.due_points(rank, tck) - state.skipped - min(state.refreshes)

    def index_debts(self, rank, tck):
        state = self.ranks[rank]
        due = self.due_points(rank, tck) - state.skipped
        return [due - count for count in state.refreshes]

    def leaving_extra(self, state, name, bank, wake_step):
        """Whether a refresh is one of the extra refreshes that even the 2x counts of an awake
        rank before the MRW that leaves 2x mode."""
        if wake_step or self.refresh_start is None or not state.mode_2x or self.mode_change_to is not False:
            return False
        odd = [index for index, count in enumerate(state.refreshes_2x) if count % 2]
        if name == REFAB:
            return len(odd) == len(state.refreshes_2x)
        return bank in odd and len(odd) < len(state.refreshes_2x)

    def update_deadline(self):
        if self.refresh_start is None:
            self.refresh_deadline = None
            return
        deadlines = []
        for rank, state in enumerate(self.ranks):
            # a rank in self-refresh refreshes itself
            if state.power_state == "self-refresh" or rank in self.exempt_ranks:
                continue
            owed = min(state.refreshes) + state.skipped + self.postpone + 2
            deadlines.append(self.origin(rank) + owed * self.interval(rank) + self.tolerance)
        self.refresh_deadline = min(deadlines) if deadlines else None

    def check_refresh_debt(self, tck):
        if self.refresh_deadline is not None and tck >= self.refresh_deadline:
            self.violation(f"tCK {tck}: refresh debt above the postponement limit {self.postpone} + 1")
            self.refresh_start = None
            self.refresh_deadline = None

    def execute(self, name, rank, first, second, tck):
        self.counts[name] = self.counts.get(name, 0) + 1
        if self.record_commands:
            self.commands.append((tck, name, rank, first, second))
        t = self.timing
        state = self.ranks[rank]
        other = self.ranks[1 - rank]
        bank_group = _bits(first, 8, 3)
        bank = _bits(first, 6, 2)
        index = bank_group * 4 + bank

        # every command but NOP
        if name != NOP:
            rfc = t["T_RFC2"] if state.refab_mode_2x else t["T_RFC1"]
            self.need(tck, state.last_refab, rfc, f"{name} r{rank} after REFab, tRFC")
            self.need(tck, state.last_mrw, t["T_MRD"], f"{name} r{rank} after MRW, tMRD")
            self.need(tck, state.pde_at, t["T_CPDED"], f"{name} r{rank} after PDE, tCPDED")
            self.need(tck, state.exit_at, state.exit_limit, f"{name} r{rank} after power-state exit")
            if state.power_state != "active":
                self.violation(f"tCK {tck}: {name} to r{rank} in {state.power_state}")
        elif state.power_state == "power-down":
            self.need(tck, state.pde_at, t["T_CPDED"], f"PDX r{rank} after PDE, tCPDED")
        if name in (SRE, MRW, MPC):
            for bank_index in range(4):
                self.need(tck, state.last_refsb[bank_index], t["T_RFCSB"], f"{name} r{rank} after REFsb, tRFCSB")
        wake_step = None
        if name != NOP and state.waking is not None and state.power_state == "active":
            wake_step = self.wake_order(state, name, rank, first, second, tck)
        self.settle_auto_precharge(state, tck)
        if name in (ACT, REFAB, REFSB):
            if self.table_running:
                # traffic with no setup write still starts the count
                self.table_running = False
                self.refresh_start = tck
                self.update_deadline()
            self.traffic_seen = True

        if name == ACT:
            row = _bits(first, 2, 3) | _bits(first, 5, 1) << 3 | _bits(second, 0, 13) << 4 | _bits(second, 13, 1) << 17
            target = state.banks[index]
            if target.row is not None or target.auto_pre_at is not None:
                self.violation(f"tCK {tck}: ACT r{rank} bg{bank_group} ba{bank} to an open bank")
            self.need_closed(target, tck, f"ACT r{rank} bg{bank_group} ba{bank} tRP")
            self.need(tck, target.act, t["T_RC"], f"ACT r{rank} bg{bank_group} ba{bank} tRC")
            for group in range(8):
                if group == bank_group:
                    self.need(tck, state.last_act_bg[group], t["T_RRD_L"], f"ACT r{rank} bg{group} tRRD_L")
                else:
                    self.need(tck, state.last_act_bg[group], t["T_RRD_S"], f"ACT r{rank} tRRD_S from bg{group}")
            if len(state.acts) == 4:
                self.need(tck, state.acts[0], t["T_FAW"], f"ACT r{rank} tFAW")
            self.need(tck, state.last_refsb[bank], t["T_RFCSB"], f"ACT r{rank} ba{bank} tRFCSB")
            if state.last_refsb_index is not None and state.last_refsb_index != bank:
                self.need(tck, state.last_refsb_any, t["T_RRD_SB"], f"ACT r{rank} tRRD_SB")
            target.row = row
            target.act = tck
            target.last_rd = NEVER
            target.last_wr = NEVER
            state.last_act_bg[bank_group] = tck
            state.acts.append(tck)
            return

        if name in (RD, WR):
            burst16 = bool(first >> 5 & 1)
            auto_precharge = not (second >> 10 & 1)
            column = _bits(second, 1, 8) << 3
            if name == RD:
                column |= (second & 1) << 2
            target = state.banks[index]
            label = f"{name} r{rank} bg{bank_group} ba{bank}"
            if target.row is None or target.auto_pre_at is not None:
                self.violation(f"tCK {tck}: {label} to a closed or precharging bank")
                return
            self.need(tck, target.act, t["T_RCD"], f"{label} tRCD")
            if name == WR and not second >> 11 & 1:
                self.violation(f"tCK {tck}: {label} with CA11 low in the second tCK")
            if name == RD:
                for group in range(8):
                    limit = t["T_CCD_L"] if group == bank_group else t["T_CCD_S"]
                    self.need(tck, state.last_rd_bg[group], limit, f"{label} tCCD from RD bg{group}")
                    limit = t["T_WTR_L"] if group == bank_group else t["T_WTR_S"]
                    self.need(tck, state.last_wr_bg[group], limit, f"{label} tWTR from WR bg{group}")
                self.need(tck, other.last_rd, t["T_RTR_RANK"], f"{label} tRTR_RANK")
                self.need(tck, other.last_wr, t["T_WTR_RANK"], f"{label} tWTR_RANK")
                state.last_rd_bg[bank_group] = tck
                state.last_rd = tck
                target.last_rd = tck
                self.last_rd_sc = tck
            else:
                for group in range(8):
                    limit = t["T_CCD_L_WR"] if group == bank_group else t["T_CCD_S"]
                    self.need(tck, state.last_wr_bg[group], limit, f"{label} tCCD from WR bg{group}")
                self.need(tck, self.last_rd_sc, t["T_RTW"], f"{label} tRTW")
                self.need(tck, other.last_wr, t["T_WTW_RANK"], f"{label} tWTW_RANK")
                state.last_wr_bg[bank_group] = tck
                state.last_wr = tck
                target.last_wr = tck
            if auto_precharge:
                limit = t["T_RTP"] if name == RD else t["T_WR"]
                target.auto_pre_at = max(tck + self.earliest(limit), target.act + self.earliest(t["T_RAS"]))
                target.closed_by = (tck, limit, target.act)
            self.schedule_data(name, tck, rank, bank_group, bank, target.row, column, burst16)
            return

        if name in (PRE, PRESB, PREAB):
            self.need(tck, state.last_pre, t["T_PPD"], f"{name} r{rank} tPPD")
            state.last_pre = tck
            if name == PRE:
                targets = [index]
            elif name == PRESB:
                targets = [group * 4 + bank for group in range(8)]
            else:
                targets = range(NUM_BANKS)
            for number in targets:
                target = state.banks[number]
                if target.auto_pre_at is not None:
                    self.violation(f"tCK {tck}: {name} r{rank} to bank {number} with auto-precharge pending")
                    continue
                if target.row is None:
                    continue
                self.need(tck, target.act, t["T_RAS"], f"{name} r{rank} bank {number} tRAS")
                self.need(tck, target.last_rd, t["T_RTP"], f"{name} r{rank} bank {number} tRTP")
                self.need(tck, target.last_wr, t["T_WR"], f"{name} r{rank} bank {number} tWR")
                target.row = None
                target.closed_at = tck
                target.closed_by = None
            return

        if name == REFAB:
            for number, target in enumerate(state.banks):
                if target.row is not None or target.auto_pre_at is not None:
                    self.violation(f"tCK {tck}: REFab r{rank} with bank {number} open")
                else:
                    self.need_closed(target, tck, f"REFab r{rank} bank {number} tRP")
            for bank_index in range(4):
                self.need(tck, state.last_refsb[bank_index], t["T_RFCSB"], f"REFab r{rank} after REFsb")
            state.last_refab = tck
            state.refab_mode_2x = state.mode_2x
            # Leaving 2x mode, a REFab with every bank index odd is the extra refresh that
            # evens the count, and it pays only what is owed
            self.refresh_extra = self.leaving_extra(state, REFAB, None, wake_step)
            self.last_refab_extra = self.refresh_extra and not extra_pays(self.index_debts(rank, tck),
                                                                          self.pullin, REFAB)
            if state.mode_2x:
                state.refreshes_2x = [count + 1 for count in state.refreshes_2x]
            self.refresh_paid = not (wake_step or self.last_refab_extra)
            if not self.refresh_paid:
                # the exit refresh after SRX covers the DRAM's own exit and pays no debt
                self.update_deadline()
                return
            state.refreshes = [count + 1 for count in state.refreshes]
            self.check_pull_in(rank, tck)
            self.update_deadline()
            return

        if name == REFSB:
            if not state.mode_2x:
                self.violation(f"tCK {tck}: REFsb r{rank} in 1x refresh mode")
            for group in range(8):
                target = state.banks[group * 4 + bank]
                if target.row is not None or target.auto_pre_at is not None:
                    self.violation(f"tCK {tck}: REFsb r{rank} ba{bank} with bg{group} open")
                else:
                    self.need_closed(target, tck, f"REFsb r{rank} bg{group} ba{bank} tRP")
            self.need(tck, state.last_refsb[bank], t["T_RFCSB"], f"REFsb r{rank} ba{bank} tRFCSB")
            state.last_refsb[bank] = tck
            state.last_refsb_any = tck
            self.refresh_extra = self.leaving_extra(state, REFSB, bank, wake_step)
            unpaid = self.refresh_extra and not extra_pays(self.index_debts(rank, tck), self.pullin, REFSB, bank)
            state.refreshes_2x[bank] += 1
            state.last_refsb_index = bank
            self.refresh_paid = not (wake_step or unpaid)
            if not self.refresh_paid:
                return
            state.refreshes[bank] += 1
            self.check_pull_in(rank, tck)
            self.update_deadline()
            return

        if name == MRW:
            state.last_mrw = tck
            setup = _bits(first, 5, 8) == REF_MODE_MR and self.setup_write(rank)
            if not setup:
                self.hold_for_table()
            if _bits(first, 5, 8) == REF_MODE_MR:
                self.refresh_mode_write(rank, bool(second >> REF_MODE_BIT & 1), tck)
                self.mode_written.add(rank)
            if setup and self.table_running:
                self.table_running = False
                self.refresh_start = tck
                self.update_deadline()
            if self.refresh_start is not None and state.refreshes == [0] * 4 and self.counting_from_start():
                self.refresh_start = tck
                self.update_deadline()
            return

        # A periodic ZQCal Start after the setup step can come before the first refresh, and it
        # is no command of the table, so it leaves the start of the count where it is
        if name == MPC:
            self.hold_for_table()
            setup_done = len(self.mode_written) == len(self.ranks)
            if (self.refresh_start is not None and state.refreshes == [0] * 4 and self.counting_from_start()
                    and not setup_done):
                self.refresh_start = tck
                self.update_deadline()
            return

        if name in (SRE, PDE):
            if name == SRE and any(b.row is not None for b in state.banks):
                self.violation(f"tCK {tck}: SRE r{rank} with a bank open")
            state.power_state = "self-refresh" if name == SRE else "power-down"
            if name == PDE:
                state.pde_at = tck
            else:
                for number, target in enumerate(state.banks):
                    self.need_closed(target, tck, f"SRE r{rank} bank {number} tRP")
                state.asleep_at = tck
                self.update_deadline()
            return

        if name == NOP:
            if state.power_state != "active":
                state.exit_limit = t["T_XS"] if state.power_state == "self-refresh" else t["T_XP"]
                state.exit_at = tck
                if state.power_state == "self-refresh" and self.refresh_start is not None:
                    # due points strictly inside self-refresh are not owed, earlier debt still is
                    if state.asleep_at is not None:
                        last = tck // 4 * 4 - 1
                        first = state.asleep_at // 4 * 4 + 3
                        state.skipped += max(0, self.due_points(rank, last) - self.due_points(rank, first))
                        state.asleep_at = None
                if state.power_state == "self-refresh":
                    state.waking = Wake()
                state.power_state = "active"
                self.update_deadline()

    def wake_order(self, state, name, rank, first, second, tck):
        """Step of the exit sequence that a command after SRX takes: "extra" for a refresh that
        pairs the 2x counts, "exit" for the exit refresh, "write" for the MRW of the new mode,
        or None once the sequence is over. Any other order is a violation."""
        wake = state.waking
        if wake.after_open and name != REFAB:
            state.waking = None
            if not wake.awake_debt_ok:
                self.violation(f"tCK {tck}: {name} r{rank} after SRX before the exit REFab, or a refresh mode "
                               "change of the awake rank with refreshes owed")
            return None
        bank = _bits(first, 6, 2)
        odd = [index for index, count in enumerate(state.refreshes_2x) if count % 2]
        mode_write = name == MRW and _bits(first, 5, 8) == REF_MODE_MR
        leaves_2x = mode_write and state.mode_2x and not second >> REF_MODE_BIT & 1
        if wake.open_refab:
            wake.open_refab = False
            if not leaves_2x:
                # that REFab was the exit refresh
                state.waking = None
                return None
            wake.extras += 1
            wake.after_open = True
        if name == REFSB:
            if wake.written or not state.mode_2x or bank not in odd or len(odd) == len(state.refreshes_2x):
                self.violation(f"tCK {tck}: REFsb r{rank} ba{bank} after SRX is no extra refresh of the 2x "
                               f"pairing (2x refreshes per bank index {state.refreshes_2x})")
                state.waking = None
                return None
            wake.extras += 1
            return "extra"
        if name == REFAB:
            if not wake.written and state.mode_2x and len(odd) == len(state.refreshes_2x):
                wake.open_refab = True
                return "extra"
            if wake.extras and not wake.written:
                self.violation(f"tCK {tck}: exit REFab r{rank} after {wake.extras} extra refreshes and no MRW "
                               "that leaves 2x mode")
            state.waking = None
            return "exit"
        if mode_write:
            mode_2x = bool(second >> REF_MODE_BIT & 1)
            if wake.written or mode_2x == state.mode_2x:
                self.violation(f"tCK {tck}: MRW of MR4 r{rank} after SRX that does not change the refresh mode")
            wake.written = True
            return "write"
        self.violation(f"tCK {tck}: {name} r{rank} after SRX before the exit REFab")
        state.waking = None
        return None

    def earliest(self, limit):
        """The shortest value a limit can have while a swap is pending."""
        if not self.swaps:
            return int(limit)
        sets = [swap.old for swap in self.swaps] + [self._timing]
        return min(sum(dict.__getitem__(values, name) for name in limit.names) for values in sets)

    def need_closed(self, target, tck, text):
        """tRP from the precharge of a closed bank. The point of an auto-precharge moves with
        a timing swap, so it is checked as the sum of its parts from the column command and
        from the ACT."""
        t = self.timing
        if target.closed_by is None:
            self.need(tck, target.closed_at, t["T_RP"], text)
            return
        column, limit, act = target.closed_by
        self.need(tck, column, limit + t["T_RP"], text + " after auto-precharge")
        self.need(tck, act, t["T_RAS"] + t["T_RP"], text + " after auto-precharge, tRAS")

    def settle_auto_precharge(self, state, tck):
        for target in state.banks:
            if target.auto_pre_at is not None and tck >= target.auto_pre_at:
                target.row = None
                target.closed_at = target.auto_pre_at
                target.auto_pre_at = None

    def refresh_mode_write(self, rank, mode_2x, tck):
        """A change of the refresh rate: an awake rank entering 2x mode must have paid the
        debt of the old rate, a rank leaving 2x mode must have had an even number of 2x
        refreshes per bank index since the last mode write and carries its debt, and the new
        interval counts from the memory cycle of the write. A write of the mode the rank is
        already in restarts the interval the same way."""
        state = self.ranks[rank]
        if self.setup_write(rank):
            # the mode written in setup holds from the start of the refresh count
            state.mode_2x = mode_2x
            return
        if mode_2x == state.mode_2x:
            self.restart_count(rank, tck)
            return
        odd = [index for index, count in enumerate(state.refreshes_2x) if count % 2]
        state.refreshes_2x = [0] * 4
        # A rank that slept through the change gets the write after its SRX and before the
        # exit refresh, and carries its debt into the new mode. Its 2x counts are paired all
        # the same, by the extra refreshes after the SRX.
        waking = state.waking is not None
        if state.mode_2x and odd and state.power_state != "self-refresh":
            self.violation(f"tCK {tck}: r{rank} left 2x refresh mode after an odd number of 2x "
                           f"refreshes of bank index {odd} since the last mode write")
        debt = self.refresh_debt(rank, tck)
        awake = not waking and state.power_state != "self-refresh"
        leaving = state.mode_2x and awake
        if debt is not None and debt > 1 and awake and not state.mode_2x:
            self.violation(f"tCK {tck}: refresh mode of r{rank} changed with {debt} refreshes owed")
        if waking:
            state.waking.awake_debt_ok = debt is None or debt <= 1 or state.mode_2x
        # An awake rank carries the smaller debt of the due window, because this model's
        # later checks allow one refresh of slack on the early side only
        carried = self.refresh_debt(rank, tck - self.due_window) if leaving else debt
        state.mode_2x = mode_2x
        if self.refresh_start is not None:
            # the block's next due point is one new interval after the write's memory cycle
            state.ref_origin = tck // 4 * 4
            state.refreshes = [0] * 4
            state.skipped = -carried_debt(carried, mode_2x) if (waking or leaving) and carried is not None else 0
            state.grid_slack = 1
            self.update_deadline()

    def restart_count(self, rank, tck):
        """A write of the mode an awake rank is in, after a commit that restored it, comes with
        the debt paid and starts the rank's next interval like any mode write."""
        state = self.ranks[rank]
        state.refreshes_2x = [0] * 4
        if self.refresh_start is None or state.waking is not None or state.power_state == "self-refresh":
            return
        debt = self.refresh_debt(rank, tck)
        if debt > 1:
            self.violation(f"tCK {tck}: refresh mode of r{rank} written again with {debt} refreshes owed")
        state.ref_origin = tck // 4 * 4
        state.refreshes = [0] * 4
        state.skipped = -max(debt, 0)
        state.grid_slack = 1
        self.update_deadline()

    def setup_write(self, rank):
        """Whether a mode write is the setup step's. A commit can change the mode before any ACT
        or refresh, so a second write to a rank after the DRAM left reset is a change."""
        return not self.traffic_seen and rank not in self.mode_written

    def hold_for_table(self):
        """A command of the initialization table stops the count until the setup write."""
        if self.traffic_seen or self.mode_written or self.table_running:
            return
        self.table_running = True
        self.refresh_start = None
        self.update_deadline()

    def counting_from_start(self):
        """No rank has restarted its refresh count since initialization."""
        return all(state.ref_origin is None for state in self.ranks)

    def check_pull_in(self, rank, tck):
        if self.refresh_start is None:
            return
        interval = self.interval(rank)
        state = self.ranks[rank]
        due = max(0, (tck + self.tolerance - self.origin(rank)) // interval) - state.skipped
        issued = max(state.refreshes)
        if due - issued < -self.pullin - state.grid_slack:
            self.violation(f"tCK {tck}: refresh r{rank} pulled in past the limit {self.pullin} "
                           f"(due {due}, issued {issued})")

    # Data beats

    def schedule_data(self, name, tck, rank, bank_group, bank, row, column, burst16):
        count = 16 if burst16 else 8
        latency = self.cl if name == RD else self.cwl
        first_beat = 2 * (tck + latency)
        if burst16:
            base = column & ~15
            offset = column & 15
        else:
            base = column & ~7
            offset = 0
        span = 16 if burst16 else 8
        for index in range(count):
            beat_number = first_beat + index
            column_here = base + (offset + index) % span
            slot = (beat_number // 8, beat_number % 8)
            if slot in self.read_beats or slot in self.write_beats:
                self.violation(f"tCK {tck}: {name} data beat {beat_number} collides on the bus")
            key = (rank, bank_group, bank, row, column_here)
            if name == RD:
                self.read_beats[slot] = key
            else:
                self.write_beats[slot] = key

    def beats_due(self, memory_cycle):
        """Read keys and write keys due on the beats of this memory cycle."""
        reads = {}
        writes = {}
        for beat in range(8):
            key = self.read_beats.pop((memory_cycle, beat), None)
            if key is not None:
                reads[beat] = key
            key = self.write_beats.pop((memory_cycle, beat), None)
            if key is not None:
                writes[beat] = key
        return reads, writes

    def data_cycle(self, memory_cycle, rd_en, wr_en, wr_mask, wr_beats):
        """Check the enables of one memory cycle, store write beats, and return read beats."""
        reads, writes = self.beats_due(memory_cycle)
        expected_rd = sum(1 << beat for beat in reads)
        expected_wr = sum(1 << beat for beat in writes)
        if rd_en != expected_rd:
            self.violation(f"cycle {memory_cycle}: phy_rd_en {rd_en:08b}, expected {expected_rd:08b}")
        if wr_en != expected_wr:
            self.violation(f"cycle {memory_cycle}: phy_wr_en {wr_en:08b}, expected {expected_wr:08b}")
        for beat, key in writes.items():
            if wr_mask >> beat & 1:
                continue
            value = wr_beats[beat]
            _, outcome = ecc_decode(value)
            if outcome != ECC_CLEAN:
                self.violation(f"cycle {memory_cycle}: write beat {beat} has bad check bits {value:#012x}")
            self.storage[key] = value
        return {beat: self.beat(*key) for beat, key in reads.items()}


# Maintenance checks

MPC_ZQCAL_START = 0x05
MPC_ZQCAL_LATCH = 0x04

# minimum power-down time, ZQ calibration and ZQ latch, in tCK
POWER_TIMING_RESET = {"T_PD": 17, "T_ZQCAL": 2200, "T_ZQLAT": 66}


class WriteBurst:
    """One WR as the DRAM took it: where, when, and the raw beats it stored."""

    __slots__ = ("tck", "rank", "bank_group", "bank", "row", "base", "burst16", "values")

    def __init__(self, tck, rank, bank_group, bank, row, base, burst16):
        self.tck = tck
        self.rank = rank
        self.bank_group = bank_group
        self.bank = bank
        self.row = row
        self.base = base
        self.burst16 = burst16
        self.values = {}


class ReadBurst(WriteBurst):
    """One RD as the DRAM served it: where, when, and the raw beats it returned."""

    __slots__ = ()

    def key(self):
        return (self.rank, self.bank_group, self.bank, self.row, self.base, self.burst16)

    def outcomes(self):
        """Decode outcome per column of every beat returned so far."""
        return {column: ecc_decode(value)[1] for column, value in self.values.items()}


class MaintSubChannel(Ddr5SubChannel):
    """Device model with the maintenance checks.

    On top of the base checks it keeps the refresh debt of every rank and bank index at
    every tCK against the postponement and pull-in limits, with each rank's due points
    shifted by its stagger offset and none owed while the rank is in self-refresh. The start
    of traffic is seen at the ports only within the tolerance, so until a rank's first mode
    write its limits are checked with that much slack, and from the write on exactly, with a
    due point counted after the refreshes of its memory cycle. Where an extra refresh or the
    MRW of a rank leaving 2x mode falls within the due window of a due point, it keeps each
    way of counting that point, and the later refreshes of the rank drop the ways that they
    break. It checks the minimum power-down time, PDE with data still due, SRE before tRP, ZQ
    calibration and latch, and logs every read and write burst with its raw beats."""

    def __init__(self, sc, timing, power_timing=None, ref_offsets=None, self_refresh_debt="keep",
                 **options):
        self.power_timing = dict(POWER_TIMING_RESET, **(power_timing or {}))
        # ranks staggered by half an interval unless told otherwise
        self.ref_offsets = tuple(ref_offsets) if ref_offsets is not None else None
        # "keep": debt held over self-refresh, "clear": every bank index owes 0 after SRX
        self.self_refresh_debt = self_refresh_debt
        self.read_log = []
        self.write_log = []
        self.power_log = []
        self.zq_log = []
        self.exempt_ranks = set()
        super().__init__(sc, timing, **options)

    def reset_all(self):
        super().reset_all()
        self.skipped = [0, 0]
        self.paid = [[0] * 4, [0] * 4]
        # further ways of counting the paid refreshes of a rank, for a due point in the due
        # window of an extra refresh or a mode write
        self.paid_others = [[], []]
        self.max_debt = [0, 0]
        self.asleep_at = [None, None]
        self.debt_failed = [False, False]
        self.zq_started = [None, None]
        self.zq_latched = [NEVER, NEVER]
        # tCK from which a rank counts alone after a change of its refresh mode
        self.mode_origin = [None, None]
        self.burst_of_slot = {}
        self.due_reads = {}
        self.due_writes = {}

    # Refresh debt per bank index

    def ref_interval(self, rank):
        mode_2x = getattr(self.ranks[rank], "mode_2x", self.ref_mode_2x)
        return self.ref_trefi // 2 if mode_2x else self.ref_trefi

    def grid(self, rank, tck):
        """Due points of the rank from the start of counting up to tck."""
        if self.refresh_start is None:
            return 0
        interval = self.ref_interval(rank)
        if self.mode_origin[rank] is not None:
            return max(0, (tck - self.mode_origin[rank]) // interval)
        offset = self.ref_offsets[rank] if self.ref_offsets is not None else rank * (interval // 2)
        return max(0, (tck - self.refresh_start - offset) // interval)

    def due(self, rank, tck):
        return self.grid(rank, tck) - self.skipped[rank]

    def debts(self, rank, tck, paid=None):
        due = self.due(rank, tck)
        return [due - count for count in (paid or self.paid[rank])]

    def paid_choices(self, rank):
        return [self.paid[rank]] + self.paid_others[rank]

    def keep_choices(self, rank, choices):
        """The first choice becomes the rank's count, the others are kept beside it."""
        unique = list(dict.fromkeys(tuple(paid) for paid in choices))
        self.paid[rank] = list(unique[0])
        self.paid_others[rank] = [list(paid) for paid in unique[1:]]

    def window_choices(self, rank, tck, paid, outcome):
        """outcome(debts) for the debts at tck and at either end of the due window."""
        return [outcome(self.debts(rank, at, paid)) for at in (tck, tck - self.due_window, tck + self.due_window)]

    def sleeping(self, rank):
        return rank in self.exempt_ranks or self.ranks[rank].power_state == "self-refresh"

    def exact(self, rank):
        """Whether the rank counts from its own mode write. Until then its due points run from
        the start of traffic, which the ports show only within the tolerance."""
        return self.mode_origin[rank] is not None

    def settled(self, rank, tck):
        """tCK up to which the due points of a rank must have been met at tck."""
        return tck if self.exact(rank) else tck - self.tolerance

    def update_deadline(self):
        # the per-index check below replaces the base deadline
        self.refresh_deadline = None

    def check_refresh_debt(self, tck):
        if self.refresh_start is None:
            return
        for rank in range(2):
            if self.sleeping(rank) or self.debt_failed[rank]:
                continue
            self.max_debt[rank] = max(self.max_debt[rank], max(self.debts(rank, tck)))
            # The block counts a due point after the refreshes of its memory cycle, so the
            # debt of an exact rank is taken at the cycle's last tCK
            at = tck | 3 if self.exact(rank) else tck - self.tolerance
            choices = self.paid_choices(rank)
            kept = [paid for paid in choices if max(self.debts(rank, at, paid)) <= self.postpone + 1]
            if kept:
                if len(kept) < len(choices):
                    self.keep_choices(rank, kept)
                continue
            debts = self.debts(rank, at)
            worst = max(debts)
            if worst > self.postpone + 1:
                index = debts.index(worst)
                self.violation(f"tCK {tck}: r{rank} bank index {index} refresh debt {worst} above the "
                               f"postponement limit {self.postpone} + 1{self.since_due(rank, at)}")
                self.debt_failed[rank] = True

    def since_due(self, rank, tck):
        """Where the last due point of an exact rank up to tck fell, for a message."""
        if not self.exact(rank):
            return ""
        interval = self.ref_interval(rank)
        return f" since its due point at tCK {self.mode_origin[rank] + self.grid(rank, tck) * interval}"

    def check_pull_in(self, rank, tck):
        # paid indices are checked in execute, once the bank index is known
        pass

    def check_paid(self, rank, indices, tck):
        if self.refresh_start is None:
            return
        choices = self.paid_choices(rank)
        ahead = tck if self.exact(rank) else tck + self.tolerance
        kept = [paid for paid in choices
                if min(self.debts(rank, ahead, paid)[index] for index in indices) >= -self.pullin]
        if kept:
            if len(kept) < len(choices):
                self.keep_choices(rank, kept)
            return
        debts = self.debts(rank, ahead)
        for index in indices:
            if debts[index] < -self.pullin:
                self.violation(f"tCK {tck}: refresh r{rank} bank index {index} pulled in past the limit "
                               f"{self.pullin} (debt {debts[index]})")

    def refresh_mode_write(self, rank, mode_2x, tck):
        """Every bank index of an awake rank entering 2x mode, or written the mode it is
        already in, must be paid up, and its debt then restarts at 0 with the first due point
        one new interval after the write's memory cycle. A rank waking from self-refresh or
        leaving 2x mode carries its debt instead."""
        changing = mode_2x != self.ranks[rank].mode_2x and not self.setup_write(rank)
        waking = self.ranks[rank].waking is not None
        leaving = self.ranks[rank].mode_2x and not waking
        counting = self.refresh_start is not None
        restoring = (mode_2x == self.ranks[rank].mode_2x and not self.setup_write(rank) and not waking
                     and not self.sleeping(rank) and counting)
        if restoring:
            self.restore_write(rank, tck)
            super().refresh_mode_write(rank, mode_2x, tck)
            return
        # A due point up to the write's own tCK is carried in full, and only the paid-up check
        # of an awake rank that still counts from the start of traffic allows the tolerance
        if changing and counting and not self.sleeping(rank) and not waking and not leaving:
            owing = [self.debts(rank, self.settled(rank, tck), paid) for paid in self.paid_choices(rank)]
            if all(max(debts) > 0 for debts in owing):
                self.violation(f"tCK {tck}: refresh mode of r{rank} changed with bank index debts {owing[0]}")
        awake_debts = self.debts(rank, self.settled(rank, tck)) if counting else [0]
        choices = [[0] * 4]
        if counting and waking:
            choices = [[-carried_debt(debt, mode_2x) for debt in self.debts(rank, tck, paid)]
                       for paid in self.paid_choices(rank)]
        elif counting and leaving:
            choices = [[-carried_debt(debt, mode_2x) for debt in debts] for paid in self.paid_choices(rank)
                       for debts in self.window_choices(rank, tck, paid, list)]
        super().refresh_mode_write(rank, mode_2x, tck)
        if changing and waking:
            self.ranks[rank].waking.awake_debt_ok = leaving or max(awake_debts) <= 0
        if changing and counting:
            self.mode_origin[rank] = tck // 4 * 4
            self.skipped[rank] = 0
            self.keep_choices(rank, choices)

    def restore_write(self, rank, tck):
        """The write of the mode an awake rank is in, after a commit that restored it: every
        bank index paid up, and a debt of at most 0 restarts at 0 from the write's memory cycle."""
        owing = [self.debts(rank, self.settled(rank, tck), paid) for paid in self.paid_choices(rank)]
        if all(max(debts) > 0 for debts in owing):
            self.violation(f"tCK {tck}: refresh mode of r{rank} written again with bank index debts {owing[0]}")
        choices = [[-max(debt, 0) for debt in self.debts(rank, tck, paid)] for paid in self.paid_choices(rank)]
        self.mode_origin[rank] = tck // 4 * 4
        self.skipped[rank] = 0
        self.keep_choices(rank, choices)

    def pay_extra(self, rank, name, indices, tck):
        """An extra refresh of an awake rank leaving 2x mode pays what is owed at its tCK, by
        the per-index debts of this model rather than the base count."""
        bank = indices[0]
        choices = []
        for paid in self.paid_choices(rank):
            for pays in self.window_choices(rank, tck, paid, lambda debts: extra_pays(debts, self.pullin, name, bank)):
                choices.append([count + (pays and index in indices) for index, count in enumerate(paid)])
        self.keep_choices(rank, choices)
        self.check_paid(rank, indices, tck)

    def enter_sleep(self, rank, tck):
        self.asleep_at[rank] = tck

    def leave_sleep(self, rank, tck):
        entered = self.asleep_at[rank]
        self.asleep_at[rank] = None
        if entered is None:
            return
        # due points in the memory cycles of the SRE and the SRX are owed
        slept = self.grid(rank, tck // 4 * 4 - 1) - self.grid(rank, entered // 4 * 4 + 3)
        self.skipped[rank] += max(0, slept)
        if self.self_refresh_debt == "clear":
            self.keep_choices(rank, [[self.due(rank, tck)] * 4])

    # Commands

    def execute(self, name, rank, first, second, tck):
        state = self.ranks[rank]
        before = state.power_state
        if name == NOP and before == "power-down":
            self.need(tck, state.pde_at, self.power_timing["T_PD"], f"power-down exit r{rank}, minimum power-down time")
        if name != NOP:
            self.need(tck, self.zq_latched[rank], self.power_timing["T_ZQLAT"], f"{name} r{rank} after ZQCal Latch, tZQLAT")
            self.settle_auto_precharge(state, tck)
            if name in (MRW, MPC) and any(b.row is not None or b.auto_pre_at is not None for b in state.banks):
                self.violation(f"tCK {tck}: {name} r{rank} with a bank open")
        if name == SRE:
            for number, target in enumerate(state.banks):
                if target.auto_pre_at is not None:
                    self.violation(f"tCK {tck}: SRE r{rank} with auto-precharge pending on bank {number}")
                elif target.row is None:
                    self.need(tck, target.closed_at, self.timing["T_RP"], f"SRE r{rank} bank {number} tRP")
        if name == PDE:
            due = [slot for slot, key in list(self.read_beats.items()) + list(self.write_beats.items())
                   if key[0] == rank]
            if due:
                self.violation(f"tCK {tck}: PDE r{rank} with {len(due)} data beats of r{rank} still due")
        if name == MPC and before == "active":
            opcode = _bits(first, 5, 8)
            if opcode == MPC_ZQCAL_START:
                self.zq_started[rank] = tck
                self.zq_log.append((tck, rank, "start"))
            elif opcode == MPC_ZQCAL_LATCH:
                if self.zq_started[rank] is None:
                    self.violation(f"tCK {tck}: ZQCal Latch r{rank} without a ZQCal Start")
                else:
                    self.need(tck, self.zq_started[rank], self.power_timing["T_ZQCAL"], f"ZQCal Latch r{rank} tZQCAL")
                self.zq_started[rank] = None
                self.zq_latched[rank] = tck
                self.zq_log.append((tck, rank, "latch"))

        super().execute(name, rank, first, second, tck)

        indices = range(4) if name == REFAB else [_bits(first, 6, 2)]
        if name in (REFAB, REFSB) and before == "active" and self.refresh_extra:
            self.pay_extra(rank, name, indices, tck)
        elif name in (REFAB, REFSB) and before == "active" and not self.refresh_paid:
            # the exit refresh and the extra refreshes after SRX pay no debt
            pass
        elif name in (REFAB, REFSB) and before == "active":
            self.keep_choices(rank, [[count + (index in indices) for index, count in enumerate(paid)]
                                     for paid in self.paid_choices(rank)])
            self.check_paid(rank, indices, tck)
        elif name in (SRE, PDE) and before == "active":
            self.power_log.append((tck, rank, name))
            if name == SRE:
                self.enter_sleep(rank, tck)
        elif name == NOP and before != "active":
            self.power_log.append((tck, rank, "SRX" if before == "self-refresh" else "PDX"))
            if before == "self-refresh":
                self.leave_sleep(rank, tck)
        if name in (REFAB, REFSB):
            self.debt_failed[rank] = False

    # Burst log

    def schedule_data(self, name, tck, rank, bank_group, bank, row, column, burst16):
        base = column & ~15 if burst16 else column & ~7
        burst = (ReadBurst if name == RD else WriteBurst)(tck, rank, bank_group, bank, row, base, burst16)
        (self.read_log if name == RD else self.write_log).append(burst)
        first_beat = 2 * (tck + (self.cl if name == RD else self.cwl))
        for index in range(16 if burst16 else 8):
            beat_number = first_beat + index
            self.burst_of_slot[(name, beat_number // 8, beat_number % 8)] = burst
        super().schedule_data(name, tck, rank, bank_group, bank, row, column, burst16)

    def beats_due(self, memory_cycle):
        reads, writes = super().beats_due(memory_cycle)
        self.due_reads = reads
        self.due_writes = writes
        return reads, writes

    def data_cycle(self, memory_cycle, rd_en, wr_en, wr_mask, wr_beats):
        self.due_reads = {}
        self.due_writes = {}
        out = super().data_cycle(memory_cycle, rd_en, wr_en, wr_mask, wr_beats)
        for beat, key in self.due_reads.items():
            burst = self.burst_of_slot.pop((RD, memory_cycle, beat), None)
            if burst is not None:
                burst.values[key[4]] = out[beat]
        for beat, key in self.due_writes.items():
            burst = self.burst_of_slot.pop((WR, memory_cycle, beat), None)
            if burst is not None and not wr_mask >> beat & 1:
                burst.values[key[4]] = wr_beats[beat]
        return out

    # Injection

    def outcome(self, rank, bank_group, bank, row, column):
        return ecc_decode(self.beat(rank, bank_group, bank, row, column))[1]

    def inject(self, rng, rank, bank_group, bank, row, column, count):
        """Flip count distinct random bits, data or check, of a clean beat; return the bits."""
        if self.outcome(rank, bank_group, bank, row, column) != ECC_CLEAN:
            raise ValueError("a beat is only flipped while it is clean")
        bits = sorted(rng.sample(range(40), count))
        self.flip(rank, bank_group, bank, row, column, bits)
        return bits


class PhyReturn:
    """Fixed-delay return of read beats on phy_rd_data_i, delay memory cycles after their
    cycle on phy_rd_en_o."""

    def __init__(self, delay=2):
        # the beats of a cycle are pushed after that cycle's pop, so they need one cycle
        if delay < 1:
            raise ValueError(f"PHY read delay of {delay} memory cycles, at least 1 is needed")
        self.delay = delay
        self.queue = {}
        # memory cycle and sub-channel of every beat returned since the last clear, and of
        # every write beat on phy_wr_en_o
        self.record = False
        self.returned = []
        self.written = []
        self.cleared_at = 0

    def push(self, memory_cycle, beats):
        if beats:
            self.queue[memory_cycle + self.delay] = beats

    def note_writes(self, memory_cycle, sc, enables):
        if self.record:
            self.written += [(memory_cycle, sc)] * bin(enables).count("1")

    def pop(self, memory_cycle):
        beats = self.queue.pop(memory_cycle, {})
        if self.record:
            self.returned += [(memory_cycle, sc) for sc, _ in sorted(beats)]
        return beats

    def clear(self, memory_cycle):
        """Datapath reset: beats still on their way are lost."""
        self.queue.clear()
        self.returned.clear()
        self.written.clear()
        self.cleared_at = memory_cycle
