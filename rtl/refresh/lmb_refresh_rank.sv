// Maintenance sequencer of one rank. It decides which rank-level command the rank needs next
// (refresh, refresh-mode write, ZQ calibration, power-down, self-refresh for retirement or on
// idle, and the exit from each) and holds the rank or one bank index against ACT and column
// commands while a sequence needs it. The offer is registered, and the scheduler reports its
// issue on granted_i in the cycle the registered offer is shown.
`include "lmb_assert.svh"

module lmb_refresh_rank
  import lmb_pkg::*;
  import lmb_refresh_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    active_i,        // traffic enabled
    input  logic                    setup_i,         // rank setup after initialization
    input  logic                    restart_i,       // traffic stopped, DRAM initialized again
    input  logic                    retired_i,
    input  logic                    ref_2x_i,        // committed refresh mode
    input  logic                    same_bank_i,     // same-bank refresh selected
    // Only the power-down, self-refresh and ZQ fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  power_cfg_t              power_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  levels_t                 levels_i,
    input  logic       [NUM_BA-1:0] index_want_i,
    input  logic       [NUM_BA-1:0] index_must_i,
    input  logic       [NUM_BA-1:0] index_over_i,    // above the must level
    input  logic       [NUM_BA-1:0] parity_i,        // odd count of 2x refreshes per index
    input  logic                    busy_i,          // requests queued or on their way
    input  logic                    data_due_i,      // read or write data of the rank on its way
    input  logic                    any_open_i,
    input  logic       [NUM_BA-1:0] index_open_i,
    input  logic                    due_soon_i,      // a due point in the next three cycles
    input  logic                    postpone_i,      // POSTPONE is not 0
    input  logic                    granted_i,
    output offer_t                  offer_o,
    output logic                    hold_o,
    output logic       [NUM_BA-1:0] bank_hold_o,
    output logic                    paid_o,          // the granted REFab pays debt
    output logic       [NUM_BA-1:0] index_paid_o,    // the granted REFsb pays its index
    output logic                    mode_written_o,  // the granted MRW sets the mode
    output logic                    written_2x_o,    // mode that the granted MRW writes
    output logic                    mode_2x_o,
    output logic       [NUM_BA-1:0] refreshed_o,     // indexes of a granted refresh
    output logic                    frozen_o,
    output logic                    asleep_o,
    output logic                    out_o,
    output logic                    setup_done_o
);

  // After a retirement the scheduler reports the rank busy for at least nine cycles, because
  // requests admitted just before it may still be on their way. A rank asleep when its bit
  // arrives wakes only if it is still busy after WAKE_WAIT cycles, so an idle rank stays asleep.
  localparam int unsigned WAKE_WAIT = 16;
  localparam int unsigned WAKE_WAIT_W = $clog2(WAKE_WAIT + 1);

  rank_state_e state_q, state_d;
  offer_t offer_q, offer_d, offer_now;
  logic mode_q;
  logic out_q;
  logic slept_q;
  logic done_q;
  logic [BA_W-1:0] index_q, index_d, turn_q;
  logic [IDLE_COUNT_W-1:0] idle_q;
  logic [ZQ_TICK_W-1:0] zq_tick_q;
  logic [ZQ_COUNT_W-1:0] zq_count_q;
  logic [ZQ_WAIT_W-1:0] zq_wait_q;
  logic zq_open_q;
  logic [WAKE_WAIT_W-1:0] wake_wait_q;
  logic mode_paid_q, leaving, leaving_paid, index_pays;

  // Reasons to act
  logic same_bank, mode_wrong, zq_due, zq_latch_due, refresh_room;
  logic pd_due, sr_due, pd_leave, wake_retired, out_now;
  logic [BA_W-1:0] must_index, odd_index, pay_index;

  assign same_bank = same_bank_i && mode_q && ref_2x_i;
  assign mode_wrong = mode_q != ref_2x_i;
  assign zq_due       = power_i.zq_en && !zq_open_q && (power_i.zq_interval != '0) &&
                        (zq_count_q >= power_i.zq_interval);
  assign zq_latch_due = zq_open_q && (zq_wait_q == '0);
  // A due ZQCal Start goes ahead of a refresh at the limit as long as no index is above
  // POSTPONE, because the refresh then still has a whole interval in hand
  assign refresh_room = !(|index_over_i) && postpone_i;
  assign pd_due = power_i.pd_en && !busy_i && !data_due_i &&
                  (idle_q >= IDLE_COUNT_W'(power_i.pd_idle));
  assign sr_due = power_i.sr_en && !busy_i && (idle_q >= power_i.sr_idle);
  assign pd_leave = busy_i || levels_i.want || zq_due || zq_latch_due || mode_wrong ||
                    retired_i || sr_due || !power_i.pd_en;
  assign wake_retired = retired_i && busy_i && (wake_wait_q == WAKE_WAIT_W'(WAKE_WAIT));

  // Indexes in turn, those above the must level first, so that none falls behind
  assign must_index = index_in_turn((index_over_i != '0) ? index_over_i : index_must_i, turn_q);
  assign odd_index = index_in_turn(parity_i, turn_q);

  // Leaving 2x mode, the debt has been paid down once in this change
  assign leaving = mode_q && !ref_2x_i;
  assign leaving_paid = leaving && (mode_paid_q || !levels_i.want);

  // Leaving 2x mode, a REFab pays only while every index owes, and otherwise the owing indexes
  // are paid by REFsb, those with an odd count first, which the REFsb also pairs. A REFab
  // waits T_RFCSB after the last REFsb and flips every count, and with same-bank refresh at
  // a short interval the wait, or the pairing REFsb and T_RFCSB after it, let a second due
  // point pass before the MRW.
  assign index_pays = leaving && !(&index_want_i);
  assign pay_index = index_in_turn(
      (leaving && (|(index_want_i & parity_i))) ? (index_want_i & parity_i) : index_want_i, turn_q
  );

  // Extra refreshes that pair the 2x counts before the mode write that leaves 2x mode
  offer_t pair_offer;

  always_comb begin
    pair_offer = '0;
    pair_offer.valid = 1'b1;
    if (leaving && (&parity_i)) pair_offer.cmd = CMD_REFAB;
    else if (leaving && (|parity_i)) begin
      pair_offer.cmd = CMD_REFSB;
      pair_offer.ba  = odd_index;
    end else pair_offer.cmd = CMD_MRW;
  end

  // Command the current state needs
  always_comb begin
    offer_now = '0;
    unique case (state_q)
      RANK_REFRESH: begin
        offer_now.valid = any_open_i || levels_i.may;
        offer_now.cmd   = any_open_i ? CMD_PREAB : CMD_REFAB;
        offer_now.pays  = 1'b1;
      end
      RANK_SB_REFRESH: begin
        offer_now.valid = 1'b1;
        offer_now.cmd   = index_open_i[index_q] ? CMD_PRESB : CMD_REFSB;
        offer_now.ba    = index_q;
        offer_now.pays  = 1'b1;
      end
      RANK_MODE: begin
        // Debt is paid first, by REFsb where a REFab would pass the pull-in limit or, leaving
        // 2x mode, where not every index owes. Leaving 2x mode, every index with an odd 2x
        // count then gets one extra refresh, all four with a REFab when all are odd.
        offer_now.valid = 1'b1;
        if (levels_i.want && !leaving_paid && index_pays) begin
          // An owing index is closed and paid on its own, as in same-bank refresh, because
          // closing every bank first can delay the last index of a round past a due point
          offer_now.cmd  = index_open_i[pay_index] ? CMD_PRESB : CMD_REFSB;
          offer_now.ba   = pay_index;
          offer_now.pays = 1'b1;
        end else if (any_open_i) offer_now.cmd = CMD_PREAB;
        else if (levels_i.want && !leaving_paid && !levels_i.may) begin
          offer_now.cmd  = CMD_REFSB;
          offer_now.ba   = pay_index;
          offer_now.pays = 1'b1;
        end else if (levels_i.want && !leaving_paid) begin
          offer_now.cmd  = CMD_REFAB;
          offer_now.pays = 1'b1;
        end else begin
          // A paying REFab would flip every 2x count again, so a due point that passes
          // after the debt was paid is paid by the extra refreshes or carried over the MRW
          offer_now = pair_offer;
          if (pair_offer.cmd == CMD_REFAB) offer_now.pays = levels_i.want && levels_i.may;
          if (pair_offer.cmd == CMD_REFSB) offer_now.pays = index_want_i[odd_index];
        end
      end
      RANK_ZQ_START, RANK_ZQ_LATCH: begin
        offer_now.valid = 1'b1;
        offer_now.cmd   = any_open_i ? CMD_PREAB : CMD_MPC;
      end
      RANK_PD_ENTER: begin
        offer_now.valid = 1'b1;
        offer_now.cmd   = CMD_PDE;
      end
      RANK_POWER_DOWN: begin
        // PDX is offered from power-down itself, which saves a cycle of wake-up
        offer_now.valid = pd_leave;
        offer_now.cmd   = CMD_PDX;
      end
      RANK_ENTER: begin
        // Refreshes owed are paid before the SRE, because after the SRX the rank waits
        // T_XS and the exit refresh before it can pay again
        offer_now.valid = 1'b1;
        if (any_open_i) offer_now.cmd = CMD_PREAB;
        else if (levels_i.want && levels_i.may) begin
          offer_now.cmd  = CMD_REFAB;
          offer_now.pays = 1'b1;
        end else offer_now.cmd = CMD_SRE;
      end
      RANK_EXIT: begin
        offer_now.valid = 1'b1;
        offer_now.cmd   = CMD_SRX;
      end
      // After the SRX every bank is closed and the debt is carried into the new mode, so
      // only the pairing comes before the mode write
      RANK_EXIT_MODE: offer_now = pair_offer;
      RANK_SETUP: begin
        offer_now.valid = 1'b1;
        offer_now.cmd   = CMD_MRW;
      end
      RANK_EXIT_REFRESH: begin
        offer_now.valid = 1'b1;
        offer_now.cmd   = CMD_REFAB;
      end
      default: ;
    endcase
    // A mode write, and the extra refreshes before it, wait out a due point, which would
    // otherwise raise the debt between the look at it and the issue
    if (offer_now.cmd == CMD_MRW ||
        (state_q == RANK_MODE && !offer_now.pays && offer_now.cmd inside {CMD_REFAB, CMD_REFSB})) begin
      if (due_soon_i && active_i) offer_now.valid = 1'b0;
    end
    if (offer_now.cmd == CMD_MRW) begin
      offer_now.op = {MR_REFRESH, 8'(ref_2x_i) << MR_REFRESH_2X_BIT};
    end
    if (offer_now.cmd == CMD_MPC) begin
      offer_now.op = {8'h00, (state_q == RANK_ZQ_LATCH) ? MPC_ZQCAL_LATCH : MPC_ZQCAL_START};
    end
  end

  // The registered offer is what the scheduler sees and what a grant refers to
  logic took, took_refab, took_refsb, took_mrw, took_mpc, took_sre;

  assign took       = granted_i && offer_q.valid;
  assign took_refab = took && offer_q.cmd == CMD_REFAB;
  assign took_refsb = took && offer_q.cmd == CMD_REFSB;
  assign took_mrw   = took && offer_q.cmd == CMD_MRW;
  assign took_mpc   = took && offer_q.cmd == CMD_MPC;
  assign took_sre   = took && offer_q.cmd == CMD_SRE;

  // Next state. In RUN the first reason that applies wins, in this order.
  always_comb begin
    state_d = state_q;
    index_d = index_q;
    unique case (state_q)
      RANK_RUN: begin
        if (setup_i && !active_i && !done_q) begin
          state_d = RANK_SETUP;
        end else if (active_i) begin
          if (retired_i && !busy_i) state_d = RANK_ENTER;
          else if (mode_wrong) state_d = RANK_MODE;
          else if (zq_due && refresh_room) state_d = RANK_ZQ_START;
          else if (same_bank && (|index_must_i)) begin
            state_d = RANK_SB_REFRESH;
            index_d = must_index;
          end else if (!same_bank && levels_i.must) state_d = RANK_REFRESH;
          else if (zq_latch_due) state_d = RANK_ZQ_LATCH;
          else if (zq_due) state_d = RANK_ZQ_START;
          else if (levels_i.may && !busy_i && !retired_i) state_d = RANK_REFRESH;
          else if (sr_due && !retired_i) state_d = RANK_ENTER;
          else if (pd_due && !retired_i) state_d = RANK_PD_ENTER;
        end
      end
      RANK_REFRESH: begin
        // A REFab needs may, so a sequence whose request has gone away ends. An early
        // refresh also gives way to requests that arrive for the rank and to a due Start.
        if (took_refab || !offer_now.valid) state_d = RANK_RUN;
        else if (!took && (busy_i || zq_due) && (same_bank || !levels_i.must)) state_d = RANK_RUN;
      end
      RANK_SB_REFRESH: if (took_refsb) state_d = RANK_RUN;
      RANK_MODE: if (took_mrw) state_d = RANK_RUN;
      RANK_ZQ_START, RANK_ZQ_LATCH: if (took_mpc) state_d = RANK_RUN;
      RANK_PD_ENTER: begin
        if (took) state_d = RANK_POWER_DOWN;
        else if (!pd_due || pd_leave) state_d = RANK_RUN;
      end
      RANK_POWER_DOWN: if (took) state_d = RANK_RUN;
      RANK_ENTER: begin
        // Rank setup runs with nothing queued, so busy is only looked at with traffic on
        if (took_sre) state_d = RANK_ASLEEP;
        else if (!took && active_i && (busy_i || (!retired_i && !power_i.sr_en))) begin
          state_d = RANK_RUN;
        end
      end
      RANK_ASLEEP: begin
        if (active_i && !retired_i && (out_q || busy_i || !power_i.sr_en)) state_d = RANK_EXIT;
        else if (active_i && wake_retired) state_d = RANK_EXIT;
      end
      RANK_EXIT: if (took) state_d = mode_wrong ? RANK_EXIT_MODE : RANK_EXIT_REFRESH;
      RANK_EXIT_MODE: if (took_mrw) state_d = RANK_EXIT_REFRESH;
      RANK_EXIT_REFRESH: if (took_refab) state_d = RANK_RUN;
      RANK_SETUP: begin
        if (took_mrw) state_d = retired_i ? RANK_ENTER : RANK_READY;
        else if (!setup_i) state_d = RANK_RUN;
      end
      RANK_READY: if (active_i || !setup_i) state_d = RANK_RUN;
      default: state_d = RANK_RUN;
    endcase
    if (restart_i) state_d = RANK_RUN;
  end

  // Out of service only asleep with nothing of the rank queued
  assign out_now = state_d == RANK_ASLEEP && retired_i && !(busy_i && active_i);

  // An offer stands only while its state stays, and is withdrawn for the cycle after
  // its grant, when the next one is formed from the new state
  always_comb begin
    offer_d = offer_now;
    if (took || state_d != state_q || index_d != index_q) offer_d.valid = 1'b0;
  end

  // Idle time and ZQ timers
  logic [ZQ_WAIT_W-1:0] zq_wait_cycles;

  assign zq_wait_cycles = ZQ_WAIT_W'((power_i.t_zqcal + 12'd3) >> 2) + ZQ_WAIT_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= RANK_RUN;
      offer_q     <= '0;
      index_q     <= '0;
      turn_q      <= '0;
      mode_q      <= 1'b0;
      out_q       <= 1'b0;
      slept_q     <= 1'b0;
      done_q      <= 1'b0;
      idle_q      <= '0;
      zq_tick_q   <= '0;
      zq_count_q  <= '0;
      zq_wait_q   <= '0;
      zq_open_q   <= 1'b0;
      wake_wait_q <= '0;
      mode_paid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      mode_paid_q <= (state_q == RANK_MODE) && (state_d == RANK_MODE) && leaving_paid;
      offer_q <= offer_d;
      index_q <= index_d;
      slept_q <= asleep_o;

      if (took_refsb) turn_q <= offer_q.ba + 1'b1;

      // The mode written, which a commit in the cycle of the grant may already contradict
      if (took_mrw) mode_q <= offer_q.op[MR_REFRESH_2X_BIT];

      if (out_now) out_q <= 1'b1;
      else if (state_d == RANK_RUN) out_q <= 1'b0;

      if (state_q == RANK_ASLEEP && retired_i && busy_i && active_i) begin
        if (wake_wait_q != WAKE_WAIT_W'(WAKE_WAIT)) wake_wait_q <= wake_wait_q + 1'b1;
      end else wake_wait_q <= '0;

      if (restart_i) done_q <= 1'b0;
      else if ((took_mrw && state_q == RANK_SETUP && !retired_i) || (took_sre && setup_i)) begin
        done_q <= 1'b1;
      end

      if (busy_i || !active_i) idle_q <= '0;
      else if (idle_q != '1) idle_q <= idle_q + 1'b1;

      // The interval counts in units of 1,024 cycles from the last ZQCal Start
      if (took_mpc && state_q == RANK_ZQ_START) begin
        zq_tick_q  <= '0;
        zq_count_q <= '0;
        zq_wait_q  <= zq_wait_cycles;
        zq_open_q  <= 1'b1;
      end else begin
        zq_tick_q <= zq_tick_q + 1'b1;
        if (zq_tick_q == '1 && zq_count_q != '1) zq_count_q <= zq_count_q + 1'b1;
        if (zq_wait_q != '0) zq_wait_q <= zq_wait_q - 1'b1;
        if (took_mpc) zq_open_q <= 1'b0;
      end
      if (restart_i) begin
        zq_open_q  <= 1'b0;
        zq_tick_q  <= '0;
        zq_count_q <= '0;
      end
    end
  end

  always_comb begin
    bank_hold_o = '0;
    if (state_q == RANK_SB_REFRESH) bank_hold_o[index_q] = 1'b1;
    index_paid_o = '0;
    if (took_refsb && offer_q.pays) index_paid_o[offer_q.ba] = 1'b1;
    refreshed_o = '0;
    if (took_refsb) refreshed_o[offer_q.ba] = 1'b1;
    if (took_refab) refreshed_o = '1;
  end

  assign offer_o = offer_q;
  assign hold_o = !(state_q inside {RANK_RUN, RANK_SB_REFRESH, RANK_READY});
  assign paid_o = took_refab && offer_q.pays;
  assign mode_written_o = took_mrw;
  assign written_2x_o = offer_q.op[MR_REFRESH_2X_BIT];
  assign mode_2x_o = mode_q;
  assign asleep_o = (state_q == RANK_ASLEEP) || (state_q == RANK_EXIT);
  // The cycle of the SRE on cmd_o still counts, and so does the cycle of the SRX
  assign frozen_o = asleep_o && slept_q;
  assign out_o = out_q;
  assign setup_done_o = done_q;

  `LMB_ASSERT(a_granted_offer, !granted_i || offer_q.valid, clk_i, rst_ni)
  `LMB_ASSERT(a_refresh_allowed, !paid_o || levels_i.may, clk_i, rst_ni)
  `LMB_ASSERT(a_out_drained, !(out_q && retired_i && active_i && state_q == RANK_ASLEEP) || !busy_i,
              clk_i, rst_ni)
  `LMB_ASSERT(a_refsb_in_2x, !took_refsb || mode_q, clk_i, rst_ni)
  `LMB_ASSERT(a_no_refresh_asleep, !(asleep_o && (took_refab || took_refsb)), clk_i, rst_ni)
  `LMB_ASSERT(a_offer_of_state, !offer_q.valid || hold_o || state_q == RANK_SB_REFRESH, clk_i,
              rst_ni)
  `LMB_COVER(c_return_to_service, state_q == RANK_EXIT_REFRESH && took_refab, clk_i, rst_ni)
  `LMB_COVER(c_mode_change, state_q == RANK_MODE && took_mrw, clk_i, rst_ni)
  `LMB_COVER(c_mode_carried, state_q == RANK_MODE && took_mrw && mode_q && levels_i.want, clk_i,
             rst_ni)
  `LMB_COVER(c_exit_pairing, state_q == RANK_EXIT_MODE && (took_refab || took_refsb), clk_i, rst_ni)
  `LMB_COVER(c_wake_retired, state_q == RANK_ASLEEP && state_d == RANK_EXIT && retired_i, clk_i,
             rst_ni)
  `LMB_COVER(c_power_down, state_q == RANK_POWER_DOWN, clk_i, rst_ni)
  `LMB_COVER(c_same_bank, took_refsb, clk_i, rst_ni)

endmodule
