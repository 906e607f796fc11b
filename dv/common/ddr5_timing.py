"""DDR5 command-stream checker for the timing constraints and the refresh rule."""

# Reset values of the timing set, in tCK
RESET_LIMITS = {
    "T_RCD": 36,
    "T_RP": 36,
    "T_RAS": 71,
    "T_RC": 107,
    "T_RRD_S": 8,
    "T_RRD_L": 11,
    "T_FAW": 32,
    "T_CCD_S": 8,
    "T_CCD_L": 11,
    "T_CCD_L_WR": 44,
    "T_WTR_S": 48,
    "T_WTR_L": 64,
    "T_RTP": 17,
    "T_WR": 108,
    "T_RTW": 14,
    "T_RTR_RANK": 10,
    "T_WTW_RANK": 10,
    "T_WTR_RANK": 10,
    "T_PPD": 2,
    "T_RFC1": 650,
    "T_RFC2": 353,
    "T_RFCSB": 254,
    "T_RRD_SB": 66,
    "T_XP": 17,
    "T_CPDED": 11,
    "T_XS": 672,
    "T_MRD": 31,
}
LIMIT_NAMES = list(RESET_LIMITS)

# REF_CTRL and REF_TREFI reset values
RESET_REFRESH = {"MODE_2X": 0, "SAME_BANK": 0, "POSTPONE": 4, "PULLIN": 4, "REF_TREFI": 8580}

# Command codes of the RTL command enum
CMD_CODES = {
    "NOP": 0, "ACT": 1, "RD": 2, "WR": 3, "PRE": 4, "PREAB": 5, "REFAB": 6, "REFSB": 7,
    "MRW": 8, "MPC": 9, "SRE": 10, "SRX": 11, "PDE": 12, "PDX": 13, "PRESB": 14,
}
CMD_NAMES = {code: name for name, code in CMD_CODES.items()}

# Limits that the block uses as at least 8 tCK, whatever is programmed
COLUMN_SPACINGS = ("T_CCD_S", "T_CCD_L", "T_CCD_L_WR", "T_RTR_RANK", "T_WTW_RANK")
COLUMN_SPACING_MIN = 8

# MPC opcodes of ZQ calibration
MPC_ZQCAL_START = 0x05
MPC_ZQCAL_LATCH = 0x04

# MRW operand: mode register address in bits 15:8, value in bits 7:0. MR4 OP[4] selects the
# 2x refresh mode.
MR4 = 4
MR4_REFRESH_2X = 1 << 4

# Commands that hold CA for two tCK
TWO_CYCLE = {"ACT", "RD", "WR", "MRW"}

NUM_BG = 8
NUM_BA = 4


class TimingViolation(AssertionError):
    """A command broke a timing constraint or the refresh rule."""


class _Bank:
    __slots__ = ("open", "auto", "t_act", "t_pre", "t_rd", "t_wr")

    def __init__(self):
        self.open = False
        self.auto = False  # closed by auto-precharge, no PRE since
        self.t_act = None
        self.t_pre = None
        self.t_rd = None  # last RD since the ACT
        self.t_wr = None


class _Rank:
    def __init__(self):
        self.banks = [[_Bank() for _ in range(NUM_BA)] for _ in range(NUM_BG)]
        self.power = "active"
        self.acts = []  # last four ACT times
        self.t_act_bg = [None] * NUM_BG
        self.t_rd_bg = [None] * NUM_BG
        self.t_wr_bg = [None] * NUM_BG
        self.t_rd = None
        self.t_wr = None
        self.t_pre = None  # any PRE, PREsb or PREab
        self.t_refab = None
        self.t_refsb = [None] * NUM_BA
        self.t_mrw = None
        self.t_pde = None
        self.t_pdx = None
        self.t_srx = None
        self.t_zq_start = None
        self.t_zq_latch = None
        self.zq_open = False  # a ZQCal Start not latched yet
        self.paid = [0] * NUM_BA  # refreshes issued per bank index
        self.mode_2x = False  # refresh mode of the last MRW of MR4
        self.refab_2x = False  # refresh mode of the last REFab


class Ddr5TimingChecker:
    """Checks a DDR5 command stream, one call per command in tCK order.

    limits holds the timing set by register name (T_RCD ...); missing names take
    their reset values. Refresh settings use the field names MODE_2X, SAME_BANK,
    POSTPONE, PULLIN and REF_TREFI. Every check compares the time since the
    earlier command with the limit active at the later command.

    Each rank has its own refresh mode. It starts as MODE_2X and follows every MRW of
    MR4 that the rank gets, or set_rank_mode for a bench that drives the mode without
    MRW. REFsb is legal only to a rank in 2x mode, and T_RFC after a REFab is that of
    the mode the REFab was issued in, as DDR5 has it. With rfc_current_mode it is that
    of the rank's mode at the later command instead, the stricter rule of the timing
    unit (Timing unit, Limits). The refresh count of refresh_start uses the interval of
    MODE_2X for every rank.
    """

    def __init__(self, limits=None, refresh=None, num_sc=2, num_ranks=2, power=None,
                 rfc_current_mode=False):
        self.limits = dict(RESET_LIMITS)
        self.limits.update(limits or {})
        # Power-down and ZQ limits of POWER_CTRL and ZQ_CTRL, in tCK; 0 leaves them out
        self.power = {"T_PD": 0, "T_ZQCAL": 0, "T_ZQLAT": 0}
        self.power.update(power or {})
        self.rfc_current_mode = rfc_current_mode
        self.refresh = dict(RESET_REFRESH)
        self.refresh.update(refresh or {})
        self.num_sc = num_sc
        self.num_ranks = num_ranks
        self.ranks = [[_Rank() for _ in range(num_ranks)] for _ in range(num_sc)]
        for sc_ranks in self.ranks:
            for state in sc_ranks:
                state.mode_2x = bool(self.refresh["MODE_2X"])
        self.last_tck = [None] * num_sc
        self.last_width = [1] * num_sc
        self.ref_start = None
        self.ref_checked = None
        self.commands = 0

    # Settings

    def set_limits(self, limits):
        """Change limits from the next call on; earlier commands are measured against them."""
        unknown = set(limits) - set(LIMIT_NAMES)
        if unknown:
            raise KeyError(f"unknown limits {sorted(unknown)}")
        self.limits.update(limits)

    def set_rank_mode(self, sc, rank, mode_2x):
        """Refresh mode of one rank from the next call on, as an MRW of MR4 would set it."""
        self.ranks[sc][rank].mode_2x = bool(mode_2x)

    def rank_mode(self, sc, rank):
        return self.ranks[sc][rank].mode_2x

    def refresh_cycle(self, sc, rank, lim):
        """T_RFC in tCK from the last REFab of the rank, with the limits lim."""
        state = self.ranks[sc][rank]
        mode_2x = state.mode_2x if self.rfc_current_mode else state.refab_2x
        return lim["T_RFC2"] if mode_2x else lim["T_RFC1"]

    def refresh_start(self, tck, refresh=None):
        """Start counting refreshes due for every rank at tCK tck."""
        self.refresh.update(refresh or {})
        self.ref_start = tck
        self.ref_checked = tck
        for sc_ranks in self.ranks:
            for rank in sc_ranks:
                rank.paid = [0] * NUM_BA

    def refresh_interval(self):
        trefi = self.refresh["REF_TREFI"]
        return trefi // 2 if self.refresh["MODE_2X"] else trefi

    def refresh_due(self, tck):
        """Refreshes due per rank (per bank index in same-bank mode) up to tCK tck."""
        if self.ref_start is None or tck < self.ref_start:
            return 0
        return (tck - self.ref_start) // self.refresh_interval()

    def debt(self, tck, sc, rank, ba=0):
        return self.refresh_due(tck) - self.ranks[sc][rank].paid[ba]

    def refresh_check(self, tck):
        """Raise if any debt exceeded POSTPONE + 1 at a tCK before tck."""
        if self.ref_start is None or self.ref_checked is None or tck <= self.ref_checked:
            return
        limit = self.refresh["POSTPONE"] + 1
        for sc in range(self.num_sc):
            for rank in range(self.num_ranks):
                for ba in range(NUM_BA):
                    debt = self.debt(tck - 1, sc, rank, ba)
                    if debt > limit:
                        first = self.ref_start + (self.ranks[sc][rank].paid[ba] + limit + 1) \
                            * self.refresh_interval()
                        raise TimingViolation(
                            f"sc{sc} rank{rank} index {ba}: refresh debt {debt} above "
                            f"POSTPONE + 1 = {limit} (first at tCK {first})")
        self.ref_checked = tck

    # Bank state checks

    def _precharge_point(self, bank):
        """tCK from which T_RP runs, or None for a bank never precharged."""
        lim = self.limits
        if bank.auto:
            # A stream that breaks the rules may auto-precharge a bank it never opened
            point = bank.t_act + lim["T_RAS"] if bank.t_act is not None else -(1 << 30)
            if bank.t_rd is not None:
                point = max(point, bank.t_rd + lim["T_RTP"])
            if bank.t_wr is not None:
                point = max(point, bank.t_wr + lim["T_WR"])
            return point
        return bank.t_pre

    def _idle_errors(self, tck, bank, where):
        if bank.open:
            return [f"{where}: bank open"]
        point = self._precharge_point(bank)
        if point is not None and tck - point < self.limits["T_RP"]:
            return [f"{where}: T_RP from precharge at tCK {point}"]
        return []

    def _drain_errors(self, tck, bank, where):
        lim = self.limits
        errors = []
        if bank.t_act is not None and tck - bank.t_act < lim["T_RAS"]:
            errors.append(f"{where}: T_RAS")
        if bank.t_rd is not None and tck - bank.t_rd < lim["T_RTP"]:
            errors.append(f"{where}: T_RTP")
        if bank.t_wr is not None and tck - bank.t_wr < lim["T_WR"]:
            errors.append(f"{where}: T_WR")
        return errors

    @staticmethod
    def _short(tck, earlier, limit):
        return earlier is not None and tck - earlier < limit

    # Checks

    def violations(self, tck, sc, rank, cmd, bg=0, ba=0, ap=False, op=0):
        """Every constraint that cmd at tck would break, without recording it."""
        if isinstance(cmd, int):
            cmd = CMD_NAMES[cmd]
        if cmd == "NOP":
            return []
        lim = dict(self.limits)
        # Column spacings are used as at least one BL16 burst (8 tCK)
        for name in COLUMN_SPACINGS:
            lim[name] = max(lim[name], COLUMN_SPACING_MIN)
        state = self.ranks[sc][rank]
        short = self._short
        errors = []

        # Rank-wide limits and power state
        if short(tck, state.t_refab, self.refresh_cycle(sc, rank, lim)):
            errors.append("T_RFC")
        if short(tck, state.t_mrw, lim["T_MRD"]):
            errors.append("T_MRD")
        if short(tck, state.t_pde, lim["T_CPDED"]):
            errors.append("T_CPDED")
        if short(tck, state.t_pdx, lim["T_XP"]):
            errors.append("T_XP")
        if short(tck, state.t_srx, lim["T_XS"]):
            errors.append("T_XS")
        if short(tck, state.t_zq_latch, self.power["T_ZQLAT"]):
            errors.append("T_ZQLAT")
        if cmd == "PDX" and short(tck, state.t_pde, self.power["T_PD"]):
            errors.append("T_PD")
        need = {"PDX": "pd", "SRX": "sr"}.get(cmd, "active")
        if state.power != need:
            errors.append(f"{cmd} in power state {state.power}")

        if cmd == "ACT":
            bank = state.banks[bg][ba]
            errors += self._idle_errors(tck, bank, "ACT")
            if short(tck, bank.t_act, lim["T_RC"]):
                errors.append("T_RC")
            for other in range(NUM_BG):
                limit = lim["T_RRD_L"] if other == bg else lim["T_RRD_S"]
                if short(tck, state.t_act_bg[other], limit):
                    errors.append(f"T_RRD from bg{other}")
            if len(state.acts) >= 4 and tck - state.acts[-4] < lim["T_FAW"]:
                errors.append("T_FAW")
            for index in range(NUM_BA):
                limit = lim["T_RFCSB"] if index == ba else lim["T_RRD_SB"]
                if short(tck, state.t_refsb[index], limit):
                    errors.append(f"REFsb of index {index}")
        elif cmd in ("RD", "WR"):
            bank = state.banks[bg][ba]
            if not bank.open:
                errors.append(f"{cmd}: bank closed")
            elif short(tck, bank.t_act, lim["T_RCD"]):
                errors.append("T_RCD")
            for other in range(NUM_BG):
                same = other == bg
                if cmd == "RD":
                    if short(tck, state.t_rd_bg[other], lim["T_CCD_L"] if same else lim["T_CCD_S"]):
                        errors.append(f"T_CCD from RD bg{other}")
                    if short(tck, state.t_wr_bg[other], lim["T_WTR_L"] if same else lim["T_WTR_S"]):
                        errors.append(f"T_WTR from WR bg{other}")
                else:
                    if short(tck, state.t_wr_bg[other],
                             lim["T_CCD_L_WR"] if same else lim["T_CCD_S"]):
                        errors.append(f"T_CCD from WR bg{other}")
            for index, other in enumerate(self.ranks[sc]):
                if cmd == "WR" and short(tck, other.t_rd, lim["T_RTW"]):
                    errors.append(f"T_RTW from rank{index}")
                if index == rank:
                    continue
                if cmd == "RD":
                    if short(tck, other.t_rd, lim["T_RTR_RANK"]):
                        errors.append("T_RTR_RANK")
                    if short(tck, other.t_wr, lim["T_WTR_RANK"]):
                        errors.append("T_WTR_RANK")
                elif short(tck, other.t_wr, lim["T_WTW_RANK"]):
                    errors.append("T_WTW_RANK")
        elif cmd in ("PRE", "PREAB", "PRESB"):
            if short(tck, state.t_pre, lim["T_PPD"]):
                errors.append("T_PPD")
            if cmd == "PRE":
                bank = state.banks[bg][ba]
                if not bank.open:
                    errors.append("PRE: bank closed")
                errors += self._drain_errors(tck, bank, "PRE")
            else:
                for g in range(NUM_BG):
                    for a in range(NUM_BA):
                        if cmd == "PREAB" or a == ba:
                            errors += self._drain_errors(tck, state.banks[g][a], f"{cmd} bg{g} ba{a}")
        elif cmd in ("REFAB", "SRE", "MRW", "MPC"):
            for g in range(NUM_BG):
                for a in range(NUM_BA):
                    errors += self._idle_errors(tck, state.banks[g][a], f"{cmd} bg{g} ba{a}")
            for index in range(NUM_BA):
                if short(tck, state.t_refsb[index], lim["T_RFCSB"]):
                    errors.append(f"T_RFCSB from REFsb of index {index}")
            if cmd == "MPC" and state.zq_open and short(tck, state.t_zq_start,
                                                        self.power["T_ZQCAL"]):
                errors.append("T_ZQCAL")
        elif cmd == "REFSB":
            if not state.mode_2x:
                errors.append("REFsb in 1x mode")

            for g in range(NUM_BG):
                errors += self._idle_errors(tck, state.banks[g][ba], f"REFSB bg{g}")
            if short(tck, state.t_refsb[ba], lim["T_RFCSB"]):
                errors.append("T_RFCSB")
        return errors

    def allowed(self, tck, sc, rank, cmd, bg=0, ba=0, ap=False, op=0):
        return not self.violations(tck, sc, rank, cmd, bg, ba, ap, op)

    def command(self, tck, sc, rank, cmd, bg=0, ba=0, row=0, ap=False, col=0, bc8=False, op=0):
        """Check one command and record it; raise TimingViolation on any violation."""
        del row, col, bc8
        if isinstance(cmd, int):
            cmd = CMD_NAMES[cmd]
        if cmd == "NOP":
            return
        if self.last_tck[sc] is not None and tck < self.last_tck[sc] + self.last_width[sc]:
            raise TimingViolation(f"tCK {tck} sc{sc}: {cmd} overlaps the command at tCK "
                                  f"{self.last_tck[sc]}")
        self.refresh_check(tck)
        errors = self.violations(tck, sc, rank, cmd, bg, ba, ap, op)
        if errors:
            raise TimingViolation(f"tCK {tck} sc{sc} rank{rank} {cmd} bg{bg} ba{ba}: "
                                  + ", ".join(errors))
        self._record(tck, sc, rank, cmd, bg, ba, ap, op)
        self.last_tck[sc] = tck
        self.last_width[sc] = 2 if cmd in TWO_CYCLE else 1
        self.commands += 1

    def check_stream(self, records):
        """Check (tck, sc, rank, cmd, bg, ba, row, col, ap, bc8) tuples in tCK order."""
        for tck, sc, rank, cmd, bg, ba, row, col, ap, bc8 in records:
            self.command(tck, sc, rank, cmd, bg, ba, row=row, ap=ap, col=col, bc8=bc8)

    def record(self, tck, sc, rank, cmd, bg=0, ba=0, ap=False, op=0):
        """Record a command without checking it, for streams that break rules on purpose."""
        if isinstance(cmd, int):
            cmd = CMD_NAMES[cmd]
        if cmd != "NOP":
            self._record(tck, sc, rank, cmd, bg, ba, ap, op)

    def _record(self, tck, sc, rank, cmd, bg, ba, ap, op=0):
        state = self.ranks[sc][rank]
        if cmd == "ACT":
            bank = state.banks[bg][ba]
            bank.open, bank.auto = True, False
            bank.t_act, bank.t_rd, bank.t_wr = tck, None, None
            state.acts = (state.acts + [tck])[-4:]
            state.t_act_bg[bg] = tck
        elif cmd in ("RD", "WR"):
            bank = state.banks[bg][ba]
            if cmd == "RD":
                bank.t_rd = tck
                state.t_rd_bg[bg] = tck
                state.t_rd = tck
            else:
                bank.t_wr = tck
                state.t_wr_bg[bg] = tck
                state.t_wr = tck
            if ap:
                bank.open, bank.auto = False, True
        elif cmd in ("PRE", "PREAB", "PRESB"):
            state.t_pre = tck
            for g in range(NUM_BG):
                for a in range(NUM_BA):
                    if cmd == "PREAB" or (cmd == "PRESB" and a == ba) or (g == bg and a == ba):
                        bank = state.banks[g][a]
                        bank.open, bank.auto, bank.t_pre = False, False, tck
        elif cmd == "REFAB":
            state.t_refab = tck
            state.refab_2x = state.mode_2x
            state.paid = [paid + 1 for paid in state.paid]
            self._refresh_floor(tck, sc, rank)
        elif cmd == "REFSB":
            state.t_refsb[ba] = tck
            if self.refresh["SAME_BANK"]:
                state.paid[ba] += 1
                self._refresh_floor(tck, sc, rank)
        elif cmd == "MRW":
            state.t_mrw = tck
            if op >> 8 == MR4:
                state.mode_2x = bool(op & MR4_REFRESH_2X)
        elif cmd == "MPC":
            if op & 0xFF == MPC_ZQCAL_START:
                state.t_zq_start, state.zq_open = tck, True
            elif op & 0xFF == MPC_ZQCAL_LATCH:
                state.t_zq_latch, state.zq_open = tck, False
        elif cmd == "PDE":
            state.power, state.t_pde = "pd", tck
        elif cmd == "PDX":
            state.power, state.t_pdx = "active", tck
        elif cmd == "SRE":
            state.power = "sr"
        elif cmd == "SRX":
            state.power, state.t_srx = "active", tck

    def _refresh_floor(self, tck, sc, rank):
        if self.ref_start is None:
            return
        floor = -self.refresh["PULLIN"]
        for ba in range(NUM_BA):
            debt = self.debt(tck, sc, rank, ba)
            if debt < floor:
                raise TimingViolation(f"tCK {tck} sc{sc} rank{rank} index {ba}: refresh debt "
                                      f"{debt} below -PULLIN = {floor}")
