// Rank-scope constraints of one rank: activates, column turnarounds, refresh and power state
module lmb_timing_rank
  import lmb_pkg::*;
  import lmb_timing_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Each level uses only the limits of its own scope
    /* verilator lint_off UNUSEDSIGNAL */
    input bounds_t bounds_i,
    input view_closes_t flag_close_i,
    input view_closes_t ok_close_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CMD_SLOTS-1:0][NUM_BG-1:0] act_i,
    input logic [CMD_SLOTS-1:0][NUM_BG-1:0] rd_i,
    input logic [CMD_SLOTS-1:0][NUM_BG-1:0] wr_i,
    input slots_t pre_i,
    input slots_t refab_i,
    input logic [CMD_SLOTS-1:0][NUM_BA-1:0] refsb_i,
    input slots_t mrw_i,
    input slots_t zq_start_i,
    input slots_t zq_latch_i,
    input slots_t pde_i,
    input slots_t pdx_i,
    input slots_t sre_i,
    input slots_t srx_i,
    output logic [NUM_VIEWS-1:0][CMD_SLOTS-1:0][NUM_BG-1:0] act_bg_ok_o,
    output logic [NUM_VIEWS-1:0][CMD_SLOTS-1:0][NUM_BA-1:0] act_ba_ok_o,
    output logic [NUM_VIEWS-1:0][CMD_SLOTS-1:0][NUM_BG-1:0] rd_bg_ok_o,
    output logic [NUM_VIEWS-1:0][CMD_SLOTS-1:0][NUM_BG-1:0] wr_bg_ok_o,
    output view_slots_t rd_after_ok_o,
    output view_slots_t wr_after_ok_o,
    output view_slots_t rtw_ok_o,
    output view_slots_t ppd_ok_o,
    output logic [NUM_VIEWS-1:0][CMD_SLOTS-1:0][NUM_BA-1:0] refsb_ok_o,
    output view_slots_t common_ok_o,
    output view_slots_t mpc_ok_o,  // T_ZQCAL since a ZQCal Start not latched yet
    output view_slots_t pd_ok_o,  // power-down long enough to leave
    output power_e power_o,
    output power_e power_next_o
);

  `include "lmb_assert.svh"

  localparam int unsigned FAW_DEPTH = 4;

  // Per bank group
  age_t [NUM_BG-1:0] act_bg_q, act_bg_d;
  age_t [NUM_BG-1:0] rd_bg_q, rd_bg_d;
  age_t [NUM_BG-1:0] wr_bg_q, wr_bg_d;
  slots_t [NUM_BG-1:0] act_bg_events;
  slots_t [NUM_BG-1:0] rd_bg_events;
  slots_t [NUM_BG-1:0] wr_bg_events;

  // Per rank
  age_t rd_q, rd_d;
  age_t wr_q, wr_d;
  age_t pre_q, pre_d;
  age_t refab_q, refab_d;
  age_t mrw_q, mrw_d;
  age_t pde_q, pde_d;
  age_t pdx_q, pdx_d;
  age_t srx_q, srx_d;
  age_t zq_start_q, zq_start_d;
  age_t zq_latch_q, zq_latch_d;
  logic zq_open_q, zq_open_d;
  age_t [NUM_BA-1:0] refsb_q, refsb_d;
  slots_t [NUM_BA-1:0] refsb_events;
  slots_t rd_events;
  slots_t wr_events;
  slots_t act_events;

  // Last four ACT, newest first
  age_t [FAW_DEPTH-1:0] faw_q, faw_d;

  power_e power_q, power_d;

  // Event vectors per counter
  always_comb begin
    for (int slot = 0; slot < CMD_SLOTS; slot++) begin
      for (int bg = 0; bg < NUM_BG; bg++) begin
        act_bg_events[bg][slot] = act_i[slot][bg];
        rd_bg_events[bg][slot]  = rd_i[slot][bg];
        wr_bg_events[bg][slot]  = wr_i[slot][bg];
      end
      for (int ba = 0; ba < NUM_BA; ba++) begin
        refsb_events[ba][slot] = refsb_i[slot][ba];
      end
      act_events[slot] = |act_i[slot];
      rd_events[slot]  = |rd_i[slot];
      wr_events[slot]  = |wr_i[slot];
    end
  end

  // Counter updates
  always_comb begin
    for (int bg = 0; bg < NUM_BG; bg++) begin
      act_bg_d[bg] = age_next(act_bg_q[bg], act_bg_events[bg]);
      rd_bg_d[bg]  = age_next(rd_bg_q[bg], rd_bg_events[bg]);
      wr_bg_d[bg]  = age_next(wr_bg_q[bg], wr_bg_events[bg]);
    end
    for (int ba = 0; ba < NUM_BA; ba++) begin
      refsb_d[ba] = age_next(refsb_q[ba], refsb_events[ba]);
    end
    rd_d       = age_next(rd_q, rd_events);
    wr_d       = age_next(wr_q, wr_events);
    pre_d      = age_next(pre_q, pre_i);
    refab_d    = age_next(refab_q, refab_i);
    mrw_d      = age_next(mrw_q, mrw_i);
    pde_d      = age_next(pde_q, pde_i);
    pdx_d      = age_next(pdx_q, pdx_i);
    srx_d      = age_next(srx_q, srx_i);
    zq_start_d = age_next(zq_start_q, zq_start_i);
    zq_latch_d = age_next(zq_latch_q, zq_latch_i);
    zq_open_d  = zq_open_q;
    if (|zq_start_i) zq_open_d = 1'b1;
    if (|zq_latch_i) zq_open_d = 1'b0;
  end

  // Activate window
  always_comb begin
    faw_d = faw_q;
    if (|act_events) begin
      faw_d[0] = age_next(faw_q[0], act_events);
      for (int depth = 1; depth < FAW_DEPTH; depth++) begin
        faw_d[depth] = age_next(faw_q[depth-1], '0);
      end
    end else begin
      for (int depth = 0; depth < FAW_DEPTH; depth++) begin
        faw_d[depth] = age_next(faw_q[depth], '0);
      end
    end
  end

  // Power state
  always_comb begin
    power_d = power_q;
    for (int slot = 0; slot < CMD_SLOTS; slot++) begin
      if (pde_i[slot]) power_d = POWER_DOWN;
      if (sre_i[slot]) power_d = POWER_SELF;
      if (pdx_i[slot] || srx_i[slot]) power_d = POWER_ACTIVE;
    end
  end

  // Flags for the cycle after next and the one after
  view_slots_t [NUM_BG-1:0] rrd_l_d, rrd_s_d, ccd_l_d, ccd_s_rd_d, ccd_l_wr_d, ccd_s_wr_d;
  view_slots_t [NUM_BG-1:0] wtr_l_d, wtr_s_d;
  view_slots_t [NUM_BG-1:0] rrd_l_q, rrd_s_q, ccd_l_q, ccd_s_rd_q, ccd_l_wr_q, ccd_s_wr_q;
  view_slots_t [NUM_BG-1:0] wtr_l_q, wtr_s_q;
  view_slots_t [NUM_BA-1:0] rfcsb_d, rrd_sb_d, rfcsb_q, rrd_sb_q;
  view_slots_t rtr_rank_d, wtr_rank_d, wtw_rank_d, rtw_d, ppd_d, rfc_d, mrd_d, cpded_d, xp_d, xs_d;
  view_slots_t rtr_rank_q, wtr_rank_q, wtw_rank_q, rtw_q, ppd_q, rfc_q, mrd_q, cpded_q, xp_q, xs_q;
  view_slots_t zqlat_d, zqcal_d, pd_d, faw_third_d, faw_fourth_d;
  view_slots_t zqlat_q, zqcal_q, pd_q, faw_third_q, faw_fourth_q;

  always_comb begin
    for (int view = 0; view < NUM_VIEWS; view++) begin
      // Only the limits of rank scope are read
      /* verilator lint_off UNUSEDSIGNAL */
      closes_t close;
      /* verilator lint_on UNUSEDSIGNAL */
      age_t act_age, rd_age, wr_age, refsb_age, pde_age, zq_start_age, zq_latch_age;
      age_t [FAW_DEPTH-1:0] faw_age;
      slots_t act, rd, wr, refsb;
      close = flag_close_i[view];
      for (int bg = 0; bg < NUM_BG; bg++) begin
        act_age = view_age(act_bg_q[bg], view);
        rd_age = view_age(rd_bg_q[bg], view);
        wr_age = view_age(wr_bg_q[bg], view);
        act = act_bg_events[bg];
        rd = rd_bg_events[bg];
        wr = wr_bg_events[bg];
        rrd_l_d[bg][view] = flag_of(act_age, act, bounds_i[LIM_RRD_L], close[LIM_RRD_L]);
        rrd_s_d[bg][view] = flag_of(act_age, act, bounds_i[LIM_RRD_S], close[LIM_RRD_S]);
        ccd_l_d[bg][view] = flag_of(rd_age, rd, bounds_i[LIM_CCD_L], close[LIM_CCD_L]);
        ccd_s_rd_d[bg][view] = flag_of(rd_age, rd, bounds_i[LIM_CCD_S], close[LIM_CCD_S]);
        ccd_l_wr_d[bg][view] = flag_of(wr_age, wr, bounds_i[LIM_CCD_L_WR], close[LIM_CCD_L_WR]);
        ccd_s_wr_d[bg][view] = flag_of(wr_age, wr, bounds_i[LIM_CCD_S], close[LIM_CCD_S]);
        wtr_l_d[bg][view] = flag_of(wr_age, wr, bounds_i[LIM_WTR_L], close[LIM_WTR_L]);
        wtr_s_d[bg][view] = flag_of(wr_age, wr, bounds_i[LIM_WTR_S], close[LIM_WTR_S]);
      end
      for (int ba = 0; ba < NUM_BA; ba++) begin
        refsb_age = view_age(refsb_q[ba], view);
        refsb = refsb_events[ba];
        rfcsb_d[ba][view] = flag_of(refsb_age, refsb, bounds_i[LIM_RFCSB], close[LIM_RFCSB]);
        rrd_sb_d[ba][view] = flag_of(refsb_age, refsb, bounds_i[LIM_RRD_SB], close[LIM_RRD_SB]);
      end
      rd_age = view_age(rd_q, view);
      wr_age = view_age(wr_q, view);
      rtr_rank_d[view] = flag_of(rd_age, rd_events, bounds_i[LIM_RTR_RANK], close[LIM_RTR_RANK]);
      rtw_d[view] = flag_of(rd_age, rd_events, bounds_i[LIM_RTW], close[LIM_RTW]);
      wtr_rank_d[view] = flag_of(wr_age, wr_events, bounds_i[LIM_WTR_RANK], close[LIM_WTR_RANK]);
      wtw_rank_d[view] = flag_of(wr_age, wr_events, bounds_i[LIM_WTW_RANK], close[LIM_WTW_RANK]);
      ppd_d[view] = flag_of(view_age(pre_q, view), pre_i, bounds_i[LIM_PPD], close[LIM_PPD]);
      rfc_d[view] = flag_of(view_age(refab_q, view), refab_i, bounds_i[LIM_RFC], close[LIM_RFC]);
      mrd_d[view] = flag_of(view_age(mrw_q, view), mrw_i, bounds_i[LIM_MRD], close[LIM_MRD]);
      pde_age = view_age(pde_q, view);
      cpded_d[view] = flag_of(pde_age, pde_i, bounds_i[LIM_CPDED], close[LIM_CPDED]);
      pd_d[view] = flag_of(pde_age, pde_i, bounds_i[LIM_PD], close[LIM_PD]);
      xp_d[view] = flag_of(view_age(pdx_q, view), pdx_i, bounds_i[LIM_XP], close[LIM_XP]);
      xs_d[view] = flag_of(view_age(srx_q, view), srx_i, bounds_i[LIM_XS], close[LIM_XS]);
      zq_start_age = view_age(zq_start_q, view);
      zq_latch_age = view_age(zq_latch_q, view);
      zqcal_d[view] = flag_of(zq_start_age, zq_start_i, bounds_i[LIM_ZQCAL], close[LIM_ZQCAL]);
      zqlat_d[view] = flag_of(zq_latch_age, zq_latch_i, bounds_i[LIM_ZQLAT], close[LIM_ZQLAT]);

      // Third and fourth newest ACT of the next cycle, which an ACT now shifts by one. The
      // window never holds an ACT of this cycle in those places.
      for (int depth = 0; depth < FAW_DEPTH; depth++) faw_age[depth] = view_age(faw_q[depth], view);
      if (|act_events) begin
        faw_third_d[view]  = flag_of(faw_age[FAW_DEPTH-3], '0, bounds_i[LIM_FAW], close[LIM_FAW]);
        faw_fourth_d[view] = flag_of(faw_age[FAW_DEPTH-2], '0, bounds_i[LIM_FAW], close[LIM_FAW]);
      end else begin
        faw_third_d[view]  = flag_of(faw_age[FAW_DEPTH-2], '0, bounds_i[LIM_FAW], close[LIM_FAW]);
        faw_fourth_d[view] = flag_of(faw_age[FAW_DEPTH-1], '0, bounds_i[LIM_FAW], close[LIM_FAW]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_bg_q     <= {NUM_BG{AGE_MAX}};
      rd_bg_q      <= {NUM_BG{AGE_MAX}};
      wr_bg_q      <= {NUM_BG{AGE_MAX}};
      refsb_q      <= {NUM_BA{AGE_MAX}};
      faw_q        <= {FAW_DEPTH{AGE_MAX}};
      rd_q         <= AGE_MAX;
      wr_q         <= AGE_MAX;
      pre_q        <= AGE_MAX;
      refab_q      <= AGE_MAX;
      mrw_q        <= AGE_MAX;
      pde_q        <= AGE_MAX;
      pdx_q        <= AGE_MAX;
      srx_q        <= AGE_MAX;
      zq_start_q   <= AGE_MAX;
      zq_latch_q   <= AGE_MAX;
      zq_open_q    <= 1'b0;
      power_q      <= POWER_ACTIVE;
      rrd_l_q      <= '1;
      rrd_s_q      <= '1;
      ccd_l_q      <= '1;
      ccd_s_rd_q   <= '1;
      ccd_l_wr_q   <= '1;
      ccd_s_wr_q   <= '1;
      wtr_l_q      <= '1;
      wtr_s_q      <= '1;
      rfcsb_q      <= '1;
      rrd_sb_q     <= '1;
      rtr_rank_q   <= '1;
      rtw_q        <= '1;
      wtr_rank_q   <= '1;
      wtw_rank_q   <= '1;
      ppd_q        <= '1;
      rfc_q        <= '1;
      mrd_q        <= '1;
      cpded_q      <= '1;
      pd_q         <= '1;
      xp_q         <= '1;
      xs_q         <= '1;
      zqcal_q      <= '1;
      zqlat_q      <= '1;
      faw_third_q  <= '1;
      faw_fourth_q <= '1;
    end else begin
      act_bg_q     <= act_bg_d;
      rd_bg_q      <= rd_bg_d;
      wr_bg_q      <= wr_bg_d;
      refsb_q      <= refsb_d;
      faw_q        <= faw_d;
      rd_q         <= rd_d;
      wr_q         <= wr_d;
      pre_q        <= pre_d;
      refab_q      <= refab_d;
      mrw_q        <= mrw_d;
      pde_q        <= pde_d;
      pdx_q        <= pdx_d;
      srx_q        <= srx_d;
      zq_start_q   <= zq_start_d;
      zq_latch_q   <= zq_latch_d;
      zq_open_q    <= zq_open_d;
      power_q      <= power_d;
      rrd_l_q      <= rrd_l_d;
      rrd_s_q      <= rrd_s_d;
      ccd_l_q      <= ccd_l_d;
      ccd_s_rd_q   <= ccd_s_rd_d;
      ccd_l_wr_q   <= ccd_l_wr_d;
      ccd_s_wr_q   <= ccd_s_wr_d;
      wtr_l_q      <= wtr_l_d;
      wtr_s_q      <= wtr_s_d;
      rfcsb_q      <= rfcsb_d;
      rrd_sb_q     <= rrd_sb_d;
      rtr_rank_q   <= rtr_rank_d;
      rtw_q        <= rtw_d;
      wtr_rank_q   <= wtr_rank_d;
      wtw_rank_q   <= wtw_rank_d;
      ppd_q        <= ppd_d;
      rfc_q        <= rfc_d;
      mrd_q        <= mrd_d;
      cpded_q      <= cpded_d;
      pd_q         <= pd_d;
      xp_q         <= xp_d;
      xs_q         <= xs_d;
      zqcal_q      <= zqcal_d;
      zqlat_q      <= zqlat_d;
      faw_third_q  <= faw_third_d;
      faw_fourth_q <= faw_fourth_d;
    end
  end

  // Permissions per view and issue slot
  always_comb begin
    for (int view = 0; view < NUM_VIEWS; view++) begin
      // Only the limits of rank scope are read
      /* verilator lint_off UNUSEDSIGNAL */
      closes_t close;
      /* verilator lint_on UNUSEDSIGNAL */
      close = ok_close_i[view];
      for (int issue = 0; issue < CMD_SLOTS; issue++) begin
        logic [NUM_BG-1:0] act_l_met, act_s_met;
        logic [NUM_BG-1:0] rd_l_met, rd_s_met;
        logic [NUM_BG-1:0] wr_l_met, wr_s_met;
        logic [NUM_BG-1:0] wtr_l_met, wtr_s_met;
        logic [NUM_BA-1:0] rfcsb_met, rrd_sb_met;
        logic faw_met;
        logic rfc_met, mrd_met, cpded_met, xp_met, xs_met, zqlat_met;

        for (int bg = 0; bg < NUM_BG; bg++) begin
          act_l_met[bg] = met(rrd_l_q[bg][view], act_bg_events[bg], close[LIM_RRD_L], issue);
          act_s_met[bg] = met(rrd_s_q[bg][view], act_bg_events[bg], close[LIM_RRD_S], issue);
          rd_l_met[bg]  = met(ccd_l_q[bg][view], rd_bg_events[bg], close[LIM_CCD_L], issue);
          rd_s_met[bg]  = met(ccd_s_rd_q[bg][view], rd_bg_events[bg], close[LIM_CCD_S], issue);
          wr_l_met[bg]  = met(ccd_l_wr_q[bg][view], wr_bg_events[bg], close[LIM_CCD_L_WR], issue);
          wr_s_met[bg]  = met(ccd_s_wr_q[bg][view], wr_bg_events[bg], close[LIM_CCD_S], issue);
          wtr_l_met[bg] = met(wtr_l_q[bg][view], wr_bg_events[bg], close[LIM_WTR_L], issue);
          wtr_s_met[bg] = met(wtr_s_q[bg][view], wr_bg_events[bg], close[LIM_WTR_S], issue);
        end
        for (int ba = 0; ba < NUM_BA; ba++) begin
          rfcsb_met[ba]  = met(rfcsb_q[ba][view], refsb_events[ba], close[LIM_RFCSB], issue);
          rrd_sb_met[ba] = met(rrd_sb_q[ba][view], refsb_events[ba], close[LIM_RRD_SB], issue);
        end

        // An ACT now pushes the fourth newest out of the window
        faw_met = (|act_events) ? faw_third_q[view][issue] : faw_fourth_q[view][issue];

        for (int bg = 0; bg < NUM_BG; bg++) begin
          act_bg_ok_o[view][issue][bg] = faw_met;
          rd_bg_ok_o[view][issue][bg]  = 1'b1;
          wr_bg_ok_o[view][issue][bg]  = 1'b1;
          for (int other = 0; other < NUM_BG; other++) begin
            if (other == bg) begin
              act_bg_ok_o[view][issue][bg] &= act_l_met[other];
              rd_bg_ok_o[view][issue][bg] &= rd_l_met[other] && wtr_l_met[other];
              wr_bg_ok_o[view][issue][bg] &= wr_l_met[other];
            end else begin
              act_bg_ok_o[view][issue][bg] &= act_s_met[other];
              rd_bg_ok_o[view][issue][bg] &= rd_s_met[other] && wtr_s_met[other];
              wr_bg_ok_o[view][issue][bg] &= wr_s_met[other];
            end
          end
        end

        for (int ba = 0; ba < NUM_BA; ba++) begin
          act_ba_ok_o[view][issue][ba] = 1'b1;
          for (int other = 0; other < NUM_BA; other++) begin
            if (other == ba) begin
              act_ba_ok_o[view][issue][ba] &= rfcsb_met[other];
            end else begin
              act_ba_ok_o[view][issue][ba] &= rrd_sb_met[other];
            end
          end
        end
        refsb_ok_o[view][issue] = rfcsb_met;

        rd_after_ok_o[view][issue] = met(rtr_rank_q[view], rd_events, close[LIM_RTR_RANK], issue) &&
            met(wtr_rank_q[view], wr_events, close[LIM_WTR_RANK], issue);
        wr_after_ok_o[view][issue] = met(wtw_rank_q[view], wr_events, close[LIM_WTW_RANK], issue);
        rtw_ok_o[view][issue] = met(rtw_q[view], rd_events, close[LIM_RTW], issue);
        ppd_ok_o[view][issue] = met(ppd_q[view], pre_i, close[LIM_PPD], issue);
        rfc_met = met(rfc_q[view], refab_i, close[LIM_RFC], issue);
        mrd_met = met(mrd_q[view], mrw_i, close[LIM_MRD], issue);
        cpded_met = met(cpded_q[view], pde_i, close[LIM_CPDED], issue);
        xp_met = met(xp_q[view], pdx_i, close[LIM_XP], issue);
        xs_met = met(xs_q[view], srx_i, close[LIM_XS], issue);
        zqlat_met = met(zqlat_q[view], zq_latch_i, close[LIM_ZQLAT], issue);
        common_ok_o[view][issue] = rfc_met && mrd_met && cpded_met && xp_met && xs_met && zqlat_met;
        mpc_ok_o[view][issue] = !(zq_open_q || (|zq_start_i)) ||
            met(zqcal_q[view], zq_start_i, close[LIM_ZQCAL], issue);
        pd_ok_o[view][issue] = met(pd_q[view], pde_i, close[LIM_PD], issue);
      end
    end
  end

  assign power_o = power_q;
  assign power_next_o = power_d;

  // Invariants
  `LMB_ASSERT(RankPowerKnown, power_q inside {POWER_ACTIVE, POWER_DOWN, POWER_SELF}, clk_i, rst_ni)
  `LMB_ASSERT(RankFawOrdered,
              (faw_q[0] <= faw_q[1]) && (faw_q[1] <= faw_q[2]) && (faw_q[2] <= faw_q[3]), clk_i,
              rst_ni)
  `LMB_ASSERT(RankRefabSaturates, (refab_d >= refab_q) || (|refab_i), clk_i, rst_ni)
  `LMB_ASSERT(RankOneActivate, $onehot0(act_i), clk_i, rst_ni)

endmodule
