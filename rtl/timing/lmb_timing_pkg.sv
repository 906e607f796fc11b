// Age counters, limit bounds and command decode of the timing unit
package lmb_timing_pkg;

  import lmb_pkg::*;

  // Ages are kept in units of 2 tCK, because commands only start on even tCK
  localparam int unsigned AGE_W = 12;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int unsigned SUM_W = TCK_W + 1;

  // A counter holds the elapsed time plus this offset, so that the flag stage compares it
  // with the limit bound directly. The flag formed from the age in cycle n is read for an
  // issue in cycle n+3, 12 or 14 tCK after the age was taken.
  localparam int unsigned AGE_OFFSET = 6;

  typedef logic [AGE_W-1:0] age_t;

  // Limits by name
  typedef enum int unsigned {
    LIM_RCD,
    LIM_RP,
    LIM_RAS,
    LIM_RC,
    LIM_RRD_S,
    LIM_RRD_L,
    LIM_FAW,
    LIM_CCD_S,
    LIM_CCD_L,
    LIM_CCD_L_WR,
    LIM_WTR_S,
    LIM_WTR_L,
    LIM_RTP,
    LIM_WR,
    LIM_RTW,
    LIM_RTR_RANK,
    LIM_WTW_RANK,
    LIM_WTR_RANK,
    LIM_PPD,
    LIM_RFC,
    LIM_RFCSB,
    LIM_RRD_SB,
    LIM_XP,
    LIM_CPDED,
    LIM_XS,
    LIM_MRD,
    LIM_ZQCAL,
    LIM_ZQLAT,
    LIM_PD,
    LIM_RAS_RP,  // auto-precharge point to ACT, from the ACT
    LIM_RTP_RP,  // from the last RD
    LIM_WR_RP,  // from the last WR
    NUM_LIMITS
  } limit_e;

  // Bound of a limit L in tCK, ceil(L / 2) - 1 and never below zero. A counter of age g
  // meets L at slot 1 when bound <= g and at slot 0 when bound < g.
  typedef age_t [NUM_LIMITS-1:0] bounds_t;

  // Limit met by an event of the same cycle or the one before, indexed [issue slot][event slot]
  typedef logic [CMD_SLOTS-1:0][CMD_SLOTS-1:0] close_t;
  typedef close_t [NUM_LIMITS-1:0] closes_t;

  // Pair of flags for the two issue slots
  typedef logic [CMD_SLOTS-1:0] slots_t;

  typedef enum logic [1:0] {
    POWER_ACTIVE = 2'd0,
    POWER_DOWN   = 2'd1,
    POWER_SELF   = 2'd2
  } power_e;

  function automatic age_t bound_of(logic [SUM_W-1:0] tck);
    logic [SUM_W-1:0] less;
    less = tck - SUM_W'(1);
    return (tck == '0) ? '0 : AGE_W'(less >> 1);
  endfunction

  // Limits of at most 2 * steps tCK, for an event whose flag was not formed from its age.
  // An event in the cycle of the flag lies 12 + 2 * issue - 2 * event tCK before the issue,
  // one in the cycle after 8 + 2 * issue - 2 * event.
  function automatic close_t close_of(age_t bound, int unsigned steps);
    close_t result;
    for (int issue = 0; issue < CMD_SLOTS; issue++) begin
      for (int ev = 0; ev < CMD_SLOTS; ev++) begin
        result[issue][ev] = bound < AGE_W'(steps + issue - ev);
      end
    end
    return result;
  endfunction

  localparam int unsigned FLAG_STEPS = 6;
  localparam int unsigned OK_STEPS = 4;

  // Two permission sets are formed: ok_o for an issue in the cycle after next, and ok_ahead_o
  // one cycle further. The look-ahead set compares every age one memory cycle (2 steps)
  // further on.
  localparam int unsigned NUM_VIEWS = 2;
  localparam int unsigned VIEW_NEXT = 0;
  localparam int unsigned VIEW_AHEAD = 1;
  localparam int unsigned CYCLE_STEPS = 2;

  typedef slots_t [NUM_VIEWS-1:0] view_slots_t;
  typedef closes_t [NUM_VIEWS-1:0] view_closes_t;

  // The write buffer and the read return path take column commands of a sub-channel at most
  // one BL16 burst apart, so the column spacings are used as at least 8 tCK
  localparam int unsigned COLUMN_SPACING_MIN = 8;

  function automatic logic [TCK_W-1:0] at_least_burst(logic [TCK_W-1:0] tck);
    return (tck < TCK_W'(COLUMN_SPACING_MIN)) ? TCK_W'(COLUMN_SPACING_MIN) : tck;
  endfunction

  // Field by field maximum of two timing sets
  function automatic timing_set_t larger_set(timing_set_t a, timing_set_t b);
    logic [$bits(timing_set_t)/TCK_W-1:0][TCK_W-1:0] fa, fb, fr;
    fa = a;
    fb = b;
    for (int i = 0; i < $bits(timing_set_t) / TCK_W; i++) fr[i] = (fa[i] > fb[i]) ? fa[i] : fb[i];
    return timing_set_t'(fr);
  endfunction

  // T_RFC depends on the mode of each rank, so its bound comes from rfc_bound_of and
  // LIM_RFC is left at zero here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bounds_t bounds_of(timing_set_t set, logic [11:0] t_zqcal,
                                        logic [7:0] t_zqlat, logic [7:0] t_pd);
  /* verilator lint_on UNUSEDSIGNAL */
    bounds_t result;
    result[LIM_RCD] = bound_of(SUM_W'(set.t_rcd));
    result[LIM_RP] = bound_of(SUM_W'(set.t_rp));
    result[LIM_RAS] = bound_of(SUM_W'(set.t_ras));
    result[LIM_RC] = bound_of(SUM_W'(set.t_rc));
    result[LIM_RRD_S] = bound_of(SUM_W'(set.t_rrd_s));
    result[LIM_RRD_L] = bound_of(SUM_W'(set.t_rrd_l));
    result[LIM_FAW] = bound_of(SUM_W'(set.t_faw));
    result[LIM_CCD_S] = bound_of(SUM_W'(at_least_burst(set.t_ccd_s)));
    result[LIM_CCD_L] = bound_of(SUM_W'(at_least_burst(set.t_ccd_l)));
    result[LIM_CCD_L_WR] = bound_of(SUM_W'(at_least_burst(set.t_ccd_l_wr)));
    result[LIM_WTR_S] = bound_of(SUM_W'(set.t_wtr_s));
    result[LIM_WTR_L] = bound_of(SUM_W'(set.t_wtr_l));
    result[LIM_RTP] = bound_of(SUM_W'(set.t_rtp));
    result[LIM_WR] = bound_of(SUM_W'(set.t_wr));
    result[LIM_RTW] = bound_of(SUM_W'(set.t_rtw));
    result[LIM_RTR_RANK] = bound_of(SUM_W'(at_least_burst(set.t_rtr_rank)));
    result[LIM_WTW_RANK] = bound_of(SUM_W'(at_least_burst(set.t_wtw_rank)));
    result[LIM_WTR_RANK] = bound_of(SUM_W'(set.t_wtr_rank));
    result[LIM_PPD] = bound_of(SUM_W'(set.t_ppd));
    result[LIM_RFC] = '0;
    result[LIM_RFCSB] = bound_of(SUM_W'(set.t_rfcsb));
    result[LIM_RRD_SB] = bound_of(SUM_W'(set.t_rrd_sb));
    result[LIM_XP] = bound_of(SUM_W'(set.t_xp));
    result[LIM_CPDED] = bound_of(SUM_W'(set.t_cpded));
    result[LIM_XS] = bound_of(SUM_W'(set.t_xs));
    result[LIM_MRD] = bound_of(SUM_W'(set.t_mrd));
    result[LIM_ZQCAL] = bound_of(SUM_W'(t_zqcal));
    result[LIM_ZQLAT] = bound_of(SUM_W'(t_zqlat));
    result[LIM_PD] = bound_of(SUM_W'(t_pd));
    result[LIM_RAS_RP] = bound_of(SUM_W'(set.t_ras) + SUM_W'(set.t_rp));
    result[LIM_RTP_RP] = bound_of(SUM_W'(set.t_rtp) + SUM_W'(set.t_rp));
    result[LIM_WR_RP] = bound_of(SUM_W'(set.t_wr) + SUM_W'(set.t_rp));
    return result;
  endfunction

  // Bound of T_RFC for a rank set to 2x mode or not
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic age_t rfc_bound_of(timing_set_t set, logic rank_2x);
  /* verilator lint_on UNUSEDSIGNAL */
    return bound_of(SUM_W'(rank_2x ? set.t_rfc2 : set.t_rfc1));
  endfunction

  // The functions below return once, at the end, because Verilator loses the coverage count
  // of a branch or case item that returns early

  // Counter after one cycle without events. Ages step by 2, so only the upper bits count,
  // and their carry saturates the counter at 4095 whatever its lowest bit.
  function automatic age_t age_step(age_t age);
    logic [AGE_W-1:1] step;
    logic carry;
    {carry, step} = {1'b0, age[AGE_W-1:1]} + AGE_W'(1);
    return carry ? AGE_MAX : {step, age[0]};
  endfunction

  // Counter after one cycle, events in slot order
  function automatic age_t age_next(age_t age, slots_t events);
    age_t result;
    if (events[1]) result = AGE_W'(AGE_OFFSET + 1);
    else if (events[0]) result = AGE_W'(AGE_OFFSET + 2);
    else result = age_step(age);
    return result;
  endfunction

  // Age a view compares, the look-ahead view that of the cycle after
  function automatic age_t view_age(age_t age, int unsigned view);
    return (view == VIEW_AHEAD) ? age_step(age) : age;
  endfunction

  // Limit met at an issue slot of cycle n+2, given the flag and the events of cycle n
  function automatic logic met(slots_t flag, slots_t events, close_t close, int issue);
    logic result;
    if (events[1]) result = close[issue][1];
    else if (events[0]) result = close[issue][0];
    else result = flag[issue];
    return result;
  endfunction

  // Limit met at both issue slots of cycle n+3, given the age of cycle n and its events
  function automatic slots_t flag_of(age_t age, slots_t events, age_t bound, close_t close);
    slots_t aged, result;
    aged = {bound <= age, bound < age};
    for (int issue = 0; issue < CMD_SLOTS; issue++) result[issue] = met(aged, events, close, issue);
    return result;
  endfunction

  // Only the address fields matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W+RANK_W-1:0] bank_index(dram_cmd_t cmd);
    return {cmd.rank, cmd.bg, cmd.ba};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_column(cmd_e cmd);
    return cmd == CMD_RD || cmd == CMD_WR;
  endfunction

  function automatic logic is_rank_level(cmd_e cmd);
    return cmd inside {CMD_PREAB, CMD_PRESB, CMD_REFAB, CMD_REFSB, CMD_MRW, CMD_MPC, CMD_SRE, CMD_PDE, CMD_SRX,
                       CMD_PDX};
  endfunction

  function automatic logic is_bank_level(cmd_e cmd);
    return cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_PRE};
  endfunction

  // Permission of one command under one ok_o value
  function automatic logic permitted(timing_ok_t ok, dram_cmd_t cmd);
    logic [BANK_W+RANK_W-1:0] bank;
    logic result;
    bank = bank_index(cmd);
    case (cmd.cmd)
      CMD_ACT:   result = ok.act[bank];
      CMD_RD:    result = ok.rd[bank];
      CMD_WR:    result = ok.wr[bank];
      CMD_PRE:   result = ok.pre[bank];
      CMD_PREAB: result = ok.pre_ab[cmd.rank];
      CMD_REFAB: result = ok.ref_ab[cmd.rank];
      CMD_REFSB: result = ok.ref_sb[{cmd.rank, cmd.ba}];
      CMD_SRE:   result = ok.sre[cmd.rank];
      CMD_SRX:   result = ok.srx[cmd.rank];
      CMD_PDE:   result = ok.pde[cmd.rank];
      CMD_PDX:   result = ok.pdx[cmd.rank];
      CMD_PRESB: result = ok.pre_sb[{cmd.rank, cmd.ba}];
      CMD_MRW:   result = ok.mrw[cmd.rank];
      CMD_MPC:   result = ok.mpc[cmd.rank];
      default:   result = 1'b1;
    endcase
    return result;
  endfunction

endpackage
