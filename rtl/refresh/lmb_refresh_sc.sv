// Maintenance of one sub-channel. Each rank has its own due-point counter, rank 1 half an
// interval behind rank 0, and every due point adds one to the refresh debt of each bank
// index of the rank. The rank sequencers turn the debt levels, the settings and the
// scheduler state into registered rank-level offers, and one of them at a time is shown to
// the scheduler. It keeps its place until it is withdrawn or only the other rank's command is
// permitted.
`include "lmb_assert.svh"

module lmb_refresh_sc
  import lmb_pkg::*;
  import lmb_refresh_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Only the refresh settings are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  sc_cfg_t                         cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  power_cfg_t                      power_i,
    input  logic            [          7:0] cl_i,
    input  logic            [NUM_RANKS-1:0] retired_i,
    input  logic                            traffic_en_i,
    input  logic                            setup_i,
    input  logic                            restart_i,
    input  sched_stat_t                     stat_i,
    input  timing_ok_pair_t                 timing_ok_i,
    // Only the command and rank fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_pair_t                       cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output maint_req_t                      maint_o,
    output logic            [NUM_RANKS-1:0] asleep_o,
    output logic            [NUM_RANKS-1:0] out_o,
    output logic            [NUM_RANKS-1:0] mode_2x_o,
    output logic            [NUM_RANKS-1:0] setup_done_o,
    output debt_t           [  INDEXES-1:0] debt_o
);

  localparam int unsigned RANK_BANKS = BANKS_PER_RANK;

  // Due points per rank, at the interval of the mode the rank is in
  logic [NUM_RANKS-1:0] mode_2x, mode_written, written_2x, interval_short;
  logic [NUM_RANKS-1:0][LEFT_W-1:0] interval, interval_new, left_q, left_d;
  logic [NUM_RANKS-1:0] due, due_soon;

  // A due point falls in this cycle when fewer than four tCK are left, and the next one
  // is an interval after it. A mode write starts the interval of the new mode.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      interval[r] = mode_2x[r] ? LEFT_W'(cfg_i.t_refi >> 1) : LEFT_W'(cfg_i.t_refi);
      interval_new[r] = written_2x[r] ? LEFT_W'(cfg_i.t_refi >> 1) : LEFT_W'(cfg_i.t_refi);
      interval_short[r] = interval[r] < LEFT_W'(PHASES);
      due[r] = traffic_en_i && (left_q[r] < LEFT_W'(PHASES));
      due_soon[r] = left_q[r] < LEFT_W'(3 * PHASES);
      if (!traffic_en_i) begin
        left_d[r] = (r == 0) ? interval[r] : interval[r] + (interval[r] >> 1);
      end else if (mode_written[r]) begin
        left_d[r] = interval_new[r];
      end else if (due[r]) begin
        left_d[r] = interval[r] - LEFT_W'(PHASES) + LEFT_W'(left_q[r][1:0]);
      end else begin
        left_d[r] = left_q[r] - LEFT_W'(PHASES);
      end
    end
  end

  // Data still due on the bus. A PDE must wait CL + 9 tCK after the rank's last RD and
  // T_WR + 1 tCK after its last WR. We count whole memory cycles from the cycle the command
  // is on cmd_i and allow two tCK for its slot, which leaves the three cycles of the offer
  // pipeline as margin.
  localparam int unsigned QUIET_W = TCK_W;
  logic [QUIET_W-1:0] rd_quiet_q, wr_quiet_q;
  logic [NUM_RANKS-1:0][QUIET_W-1:0] quiet_q, quiet_d;
  logic [NUM_RANKS-1:0] data_due;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      logic [QUIET_W-1:0] left;
      left = (quiet_q[r] != '0) ? quiet_q[r] - 1'b1 : '0;
      for (int slot = 0; slot < CMD_SLOTS; slot++) begin
        if (cmd_i[slot].rank == RANK_W'(r)) begin
          if (cmd_i[slot].cmd == CMD_RD && rd_quiet_q > left) left = rd_quiet_q;
          if (cmd_i[slot].cmd == CMD_WR && wr_quiet_q > left) left = wr_quiet_q;
        end
      end
      quiet_d[r]  = left;
      data_due[r] = quiet_q[r] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_quiet_q <= '0;
      wr_quiet_q <= '0;
      quiet_q    <= '0;
    end else begin
      logic [TCK_W:0] t_wr;
      t_wr = (TCK_W + 1)'(cfg_i.timing.t_wr);
      if (cfg_i.timing_prev.t_wr > cfg_i.timing.t_wr) t_wr = (TCK_W + 1)'(cfg_i.timing_prev.t_wr);
      rd_quiet_q <= QUIET_W'(((TCK_W + 1)'(cl_i) + (TCK_W + 1)'(9 + 2 + PHASES - 1)) >> 2);
      wr_quiet_q <= QUIET_W'((t_wr + (TCK_W + 1)'(1 + 2 + PHASES - 1)) >> 2);
      quiet_q    <= quiet_d;
    end
  end

  // Rank sequencers
  levels_t [NUM_RANKS-1:0] levels_q, levels_d;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] index_want_q, index_must_q, index_want_d, index_must_d;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] index_over_q, index_over_d;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] parity_q, index_open, bank_hold, index_paid, refreshed;
  offer_t [NUM_RANKS-1:0] offer;
  logic [NUM_RANKS-1:0] hold, paid, frozen, granted, any_open;
  logic [NUM_RANKS-1:0][CMD_SLOTS-1:0] offer_slots;
  logic [RANK_W-1:0] chosen;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    assign any_open[r] = |stat_i.bank_open[r*RANK_BANKS+:RANK_BANKS];
    assign granted[r]  = stat_i.grant && (chosen == RANK_W'(r));

    always_comb begin
      index_open[r] = '0;
      for (int b = 0; b < RANK_BANKS; b++) begin
        if (stat_i.bank_open[r*RANK_BANKS+b]) index_open[r][b%NUM_BA] = 1'b1;
      end
    end

    lmb_refresh_rank u_rank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .active_i      (traffic_en_i),
        .setup_i       (setup_i),
        .restart_i     (restart_i),
        .retired_i     (retired_i[r]),
        .ref_2x_i      (cfg_i.ref_2x),
        .same_bank_i   (cfg_i.ref_sb),
        .power_i       (power_i),
        .levels_i      (levels_q[r]),
        .index_want_i  (index_want_q[r]),
        .index_must_i  (index_must_q[r]),
        .index_over_i  (index_over_q[r]),
        .parity_i      (parity_q[r]),
        .busy_i        (stat_i.rank_busy[r]),
        .data_due_i    (data_due[r]),
        .any_open_i    (any_open[r]),
        .index_open_i  (index_open[r]),
        .due_soon_i    (due_soon[r]),
        .postpone_i    (cfg_i.ref_postpone != '0),
        .granted_i     (granted[r]),
        .offer_o       (offer[r]),
        .hold_o        (hold[r]),
        .bank_hold_o   (bank_hold[r]),
        .paid_o        (paid[r]),
        .index_paid_o  (index_paid[r]),
        .mode_written_o(mode_written[r]),
        .written_2x_o  (written_2x[r]),
        .mode_2x_o     (mode_2x[r]),
        .refreshed_o   (refreshed[r]),
        .frozen_o      (frozen[r]),
        .asleep_o      (asleep_o[r]),
        .out_o         (out_o[r]),
        .setup_done_o  (setup_done_o[r])
    );

    for (genvar s = 0; s < CMD_SLOTS; s++) begin : g_slot
      assign offer_slots[r][s] = offer[r].valid && offer_ok(timing_ok_i[s], offer[r], RANK_W'(r));
    end
  end

  assign mode_2x_o = mode_2x;

  // Offer choice. The offer shown keeps its place until it is withdrawn, which a grant does
  // for a cycle, or until only the other rank's command is permitted, so that the yield the
  // scheduler registered for it is not lost. A free place goes to the first rank whose
  // command is permitted, else to the first rank with an offer.
  logic [RANK_W-1:0] shown_q, first;
  logic permitted, shown_ok;

  assign shown_ok = offer_slots[shown_q] != '0;

  always_comb begin
    first = '0;
    permitted = 1'b0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (offer[r].valid) first = RANK_W'(r);
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (offer_slots[r] != '0 && !permitted) begin
        first     = RANK_W'(r);
        permitted = 1'b1;
      end
    end
    chosen = first;
    if (offer[shown_q].valid && (shown_ok || !permitted)) chosen = shown_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shown_q <= '0;
    else shown_q <= chosen;
  end

  always_comb begin
    maint_o           = '0;
    maint_o.valid     = offer[chosen].valid;
    maint_o.ok        = offer_slots[chosen];
    maint_o.cmd.cmd   = offer[chosen].valid ? offer[chosen].cmd : CMD_NOP;
    maint_o.cmd.rank  = chosen;
    maint_o.cmd.ba    = offer[chosen].ba;
    maint_o.cmd.op    = offer[chosen].op;
    maint_o.rank_hold = hold;
    maint_o.bank_hold = bank_hold;
  end

  // Debt across a mode write. A debt of at most 0 restarts at 0, and a positive one counts
  // twice in 2x mode and half, rounded up, in 1x mode.
  function automatic debt_t carried(debt_t debt, logic to_2x);
    debt_t result;
    if (debt <= 0) result = '0;
    else if (!to_2x) result = (debt + debt_t'(1)) >>> 1;
    else if (debt > (DEBT_MAX >>> 1)) result = DEBT_MAX;
    else result = debt <<< 1;
    return result;
  endfunction

  function automatic index_levels_t levels_of(debt_t debt, debt_t floor_level, debt_t must_level);
    index_levels_t result;
    result.may  = debt > floor_level;
    result.want = debt >= debt_t'(1);
    result.must = debt >= must_level;
    result.over = debt > must_level;
    return result;
  endfunction

  // Debt per bank index, paid when the scheduler takes a REFab or a REFsb. The grant comes
  // back from the scheduler in the cycle of our own offer, so the debt and its levels are
  // formed for every outcome first and the grant only picks one of them.
  debt_t [INDEXES-1:0] debt_q, debt_d;
  index_levels_t [INDEXES-1:0] index_levels;
  logic [INDEXES-1:0] added, paying;
  debt_t floor_level, must_level;

  assign floor_level = -debt_t'({1'b0, cfg_i.ref_pullin});
  assign must_level = (cfg_i.ref_postpone == '0) ? debt_t'(1) : debt_t'({1'b0, cfg_i.ref_postpone});

  always_comb begin
    for (int index = 0; index < INDEXES; index++) begin
      logic add, pay;
      logic [RANK_W-1:0] r;
      logic [  BA_W-1:0] ba;
      debt_t kept, spent, carry;
      r = RANK_W'(index / NUM_BA);
      ba = BA_W'(index % NUM_BA);
      add = due[r] && !frozen[r];
      pay = paid[r] || index_paid[r][ba];
      added[index] = add && traffic_en_i && !mode_written[r];
      paying[index] = pay && traffic_en_i && !mode_written[r];

      // Outcomes
      kept = (add && debt_q[index] == DEBT_MAX) ? DEBT_MAX : debt_q[index] + debt_t'(add);
      spent = debt_q[index] + debt_t'(add) - debt_t'(1);
      carry = carried(debt_q[index], written_2x[r]);

      if (!traffic_en_i) begin
        debt_d[index] = '0;
        index_levels[index] = '0;
      end else if (mode_written[r]) begin
        debt_d[index] = carry;
        index_levels[index] = levels_of(carry, floor_level, must_level);
      end else if (pay) begin
        debt_d[index] = spent;
        index_levels[index] = levels_of(spent, floor_level, must_level);
      end else begin
        debt_d[index] = kept;
        index_levels[index] = levels_of(kept, floor_level, must_level);
      end
    end

    for (int r = 0; r < NUM_RANKS; r++) begin
      levels_d[r].may  = traffic_en_i;
      levels_d[r].want = 1'b0;
      levels_d[r].must = 1'b0;
      for (int ba = 0; ba < NUM_BA; ba++) begin
        index_want_d[r][ba] = index_levels[r*NUM_BA+ba].want;
        index_must_d[r][ba] = index_levels[r*NUM_BA+ba].must;
        index_over_d[r][ba] = index_levels[r*NUM_BA+ba].over;
        levels_d[r].may &= index_levels[r*NUM_BA+ba].may;
        levels_d[r].want |= index_levels[r*NUM_BA+ba].want;
        levels_d[r].must |= index_levels[r*NUM_BA+ba].must;
      end
    end
  end

  // Parity of the refreshes in 2x mode per index since the last mode write
  logic [NUM_RANKS-1:0][NUM_BA-1:0] parity_d;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      parity_d[r] = parity_q[r];
      if (mode_written[r] || restart_i) begin
        parity_d[r] = '0;
      end else if (mode_2x[r]) begin
        parity_d[r] = parity_q[r] ^ refreshed[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q       <= '0;
      debt_q       <= '0;
      levels_q     <= '0;
      index_want_q <= '0;
      index_must_q <= '0;
      index_over_q <= '0;
      parity_q     <= '0;
    end else begin
      left_q       <= left_d;
      debt_q       <= debt_d;
      levels_q     <= levels_d;
      index_want_q <= index_want_d;
      index_must_q <= index_must_d;
      index_over_q <= index_over_d;
      parity_q     <= parity_d;
    end
  end

  assign debt_o = debt_q;

  // A permitted offer that is not granted is shown again while it stays permitted
  logic offer_waits;

  assign offer_waits = maint_o.valid && maint_o.ok != '0 && !stat_i.grant;

`ifndef SYNTHESIS
  // Refresh rule. A commit that narrows the limits does not undo refreshes already issued,
  // so the limits are checked where a due point raises the debt and a refresh lowers it.
  // When a commit lowers POSTPONE below the debt of an index, the larger of the old and new
  // value stays in force for it until the debt is down to the new one. Each REFab takes
  // T_RFC, so the new limit alone cannot be met at the next due point.
  logic over_limit, under_limit;
  logic [INDEXES-1:0][3:0] postpone_held_q, postpone_held_d;

  always_comb begin
    for (int index = 0; index < INDEXES; index++) begin
      postpone_held_d[index] = cfg_i.ref_postpone;
      if (traffic_en_i && debt_q[index] > debt_t'({1'b0, cfg_i.ref_postpone}) &&
          postpone_held_q[index] > cfg_i.ref_postpone) begin
        postpone_held_d[index] = postpone_held_q[index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) postpone_held_q <= '0;
    else postpone_held_q <= postpone_held_d;
  end

  always_comb begin
    over_limit  = 1'b0;
    under_limit = 1'b0;
    for (int index = 0; index < INDEXES; index++) begin
      over_limit |= added[index] && !paying[index] &&
          debt_d[index] > debt_t'({1'b0, postpone_held_d[index]}) + debt_t'(1);
      under_limit |= paying[index] && !added[index] && debt_d[index] < floor_level;
    end
  end

  `LMB_ASSERT(RefreshDebtBelowLimit, !over_limit, clk_i, rst_ni)
  `LMB_ASSERT(RefreshDebtAboveFloor, !under_limit, clk_i, rst_ni)
`endif

  `LMB_ASSERT(RefreshIntervalLong, !traffic_en_i || interval_short == '0, clk_i, rst_ni)
  `LMB_ASSERT(MaintOfferPermitted, !maint_o.valid || maint_o.ok == offer_slots[chosen], clk_i,
              rst_ni)
  `LMB_ASSERT(MaintOfferKept, offer_waits |=> !shown_ok || maint_o.cmd.rank == shown_q, clk_i,
              rst_ni)
  `LMB_COVER(CoverMust, levels_q[0].must, clk_i, rst_ni)
  `LMB_COVER(CoverOfferKept, permitted && shown_ok && shown_q != first, clk_i, rst_ni)

endmodule
