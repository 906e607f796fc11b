// Bank state and bank-scope constraints of one DRAM bank
module lmb_timing_bank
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
    input slots_t act_i,
    input slots_t rd_i,
    input slots_t wr_i,
    input slots_t pre_i,
    input slots_t ap_i,
    output view_slots_t act_ok_o,
    output view_slots_t idle_ok_o,
    output view_slots_t col_ok_o,
    output view_slots_t pre_ok_o,
    output view_slots_t drain_ok_o,
    output logic open_o
);

  `include "lmb_assert.svh"

  logic open_q, open_d;
  logic auto_q, auto_d;
  age_t act_q, act_d;
  age_t pre_q, pre_d;
  age_t rd_q, rd_d;
  age_t wr_q, wr_d;
  logic activated;

  // Next state, slot 0 before slot 1
  always_comb begin
    open_d = open_q;
    auto_d = auto_q;
    act_d  = age_next(act_q, act_i);
    pre_d  = age_next(pre_q, pre_i);
    rd_d   = age_next(rd_q, rd_i);
    wr_d   = age_next(wr_q, wr_i);
    for (int slot = 0; slot < CMD_SLOTS; slot++) begin
      if (act_i[slot]) begin
        open_d = 1'b1;
        auto_d = 1'b0;
        rd_d   = AGE_MAX;
        wr_d   = AGE_MAX;
      end
      if ((rd_i[slot] || wr_i[slot]) && ap_i[slot]) begin
        open_d = 1'b0;
        auto_d = 1'b1;
      end
      if (pre_i[slot]) begin
        open_d = 1'b0;
        auto_d = 1'b0;
      end
    end
  end

  // An ACT starts a new row, so older RD and WR no longer count
  assign activated = |act_i;

  // Flags for the cycle after next and the one after, one compare each
  view_slots_t rcd_d, ras_d, rc_d, ras_rp_d, rp_d, rtp_d, rtp_rp_d, wr_lim_d, wr_rp_d;
  view_slots_t rcd_q, ras_q, rc_q, ras_rp_q, rp_q, rtp_q, rtp_rp_q, wr_lim_q, wr_rp_q;

  always_comb begin
    for (int view = 0; view < NUM_VIEWS; view++) begin
      age_t act_age, pre_age, rd_age, wr_age;
      act_age = view_age(act_q, view);
      pre_age = view_age(pre_q, view);
      rd_age = view_age(rd_q, view);
      wr_age = view_age(wr_q, view);
      rcd_d[view] = flag_of(act_age, act_i, bounds_i[LIM_RCD], flag_close_i[view][LIM_RCD]);
      ras_d[view] = flag_of(act_age, act_i, bounds_i[LIM_RAS], flag_close_i[view][LIM_RAS]);
      rc_d[view] = flag_of(act_age, act_i, bounds_i[LIM_RC], flag_close_i[view][LIM_RC]);
      ras_rp_d[view] =
          flag_of(act_age, act_i, bounds_i[LIM_RAS_RP], flag_close_i[view][LIM_RAS_RP]);
      rp_d[view] = flag_of(pre_age, pre_i, bounds_i[LIM_RP], flag_close_i[view][LIM_RP]);
      rtp_d[view] = flag_of(rd_age, rd_i, bounds_i[LIM_RTP], flag_close_i[view][LIM_RTP]);
      rtp_rp_d[view] = flag_of(rd_age, rd_i, bounds_i[LIM_RTP_RP], flag_close_i[view][LIM_RTP_RP]);
      wr_lim_d[view] = flag_of(wr_age, wr_i, bounds_i[LIM_WR], flag_close_i[view][LIM_WR]);
      wr_rp_d[view] = flag_of(wr_age, wr_i, bounds_i[LIM_WR_RP], flag_close_i[view][LIM_WR_RP]);
      if (activated) begin
        rtp_d[view] = '1;
        rtp_rp_d[view] = '1;
        wr_lim_d[view] = '1;
        wr_rp_d[view] = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      auto_q   <= 1'b0;
      act_q    <= AGE_MAX;
      pre_q    <= AGE_MAX;
      rd_q     <= AGE_MAX;
      wr_q     <= AGE_MAX;
      rcd_q    <= '1;
      ras_q    <= '1;
      rc_q     <= '1;
      ras_rp_q <= '1;
      rp_q     <= '1;
      rtp_q    <= '1;
      rtp_rp_q <= '1;
      wr_lim_q <= '1;
      wr_rp_q  <= '1;
    end else begin
      open_q   <= open_d;
      auto_q   <= auto_d;
      act_q    <= act_d;
      pre_q    <= pre_d;
      rd_q     <= rd_d;
      wr_q     <= wr_d;
      rcd_q    <= rcd_d;
      ras_q    <= ras_d;
      rc_q     <= rc_d;
      ras_rp_q <= ras_rp_d;
      rp_q     <= rp_d;
      rtp_q    <= rtp_d;
      rtp_rp_q <= rtp_rp_d;
      wr_lim_q <= wr_lim_d;
      wr_rp_q  <= wr_rp_d;
    end
  end

  // Permissions per view and issue slot
  always_comb begin
    for (int view = 0; view < NUM_VIEWS; view++) begin
      for (int issue = 0; issue < CMD_SLOTS; issue++) begin
        logic rp_met;
        logic rc_met;
        logic auto_met;
        logic drain_met;
        rp_met = met(rp_q[view], pre_i, ok_close_i[view][LIM_RP], issue);
        rc_met = met(rc_q[view], act_i, ok_close_i[view][LIM_RC], issue);
        auto_met = met(ras_rp_q[view], act_i, ok_close_i[view][LIM_RAS_RP], issue) &&
            (activated || met(rtp_rp_q[view], rd_i, ok_close_i[view][LIM_RTP_RP], issue)) &&
            (activated || met(wr_rp_q[view], wr_i, ok_close_i[view][LIM_WR_RP], issue));
        drain_met = met(ras_q[view], act_i, ok_close_i[view][LIM_RAS], issue) &&
            (activated || met(rtp_q[view], rd_i, ok_close_i[view][LIM_RTP], issue)) &&
            (activated || met(wr_lim_q[view], wr_i, ok_close_i[view][LIM_WR], issue));
        idle_ok_o[view][issue] = !open_d && (auto_d ? auto_met : rp_met);
        act_ok_o[view][issue] = idle_ok_o[view][issue] && rc_met;
        col_ok_o[view][issue] = open_d && met(rcd_q[view], act_i, ok_close_i[view][LIM_RCD], issue);
        drain_ok_o[view][issue] = drain_met;
        pre_ok_o[view][issue] = open_d && drain_met;
      end
    end
  end

  assign open_o = open_q;

`ifndef SYNTHESIS
  // Invariants, one property per bank to keep the simulation build small
  logic consistent;
  assign consistent = !(open_q && auto_q) && ((act_d >= act_q) || (|act_i))
      && ((pre_d >= pre_q) || (|pre_i)) && ((rd_d >= rd_q) || (|rd_i) || activated)
      && ((wr_d >= wr_q) || (|wr_i) || activated) && $onehot0(
      {act_i, rd_i, wr_i, pre_i}
  );
  `LMB_ASSERT(BankConsistent, consistent, clk_i, rst_ni)
`endif

endmodule
