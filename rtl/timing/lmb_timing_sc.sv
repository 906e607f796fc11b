// Timing permissions of one sub-channel. Each command on cmd_i updates age counters per bank,
// bank group and rank. In the cycle after, each counter is compared with its limits for both
// command slots three cycles ahead, and the results are kept as flags. The permissions are
// then the AND of the flags, corrected for the commands of the current cycle, and are
// registered, so ok_o during cycle t covers every command up to cycle t-1 for an issue in
// cycle t+1. A second set of flags and permissions, compared one cycle further on, gives
// ok_ahead_o for an issue in cycle t+2.
module lmb_timing_sc
  import lmb_pkg::*;
  import lmb_timing_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input bounds_t bounds_i,  // limits in force, registered here
    input age_t [NUM_RANKS-1:0] rfc_i,  // T_RFC bound of each rank, replacing LIM_RFC
    input logic [NUM_RANKS-1:0] rank_2x_i,
    input cmd_pair_t cmd_i,
    output timing_ok_pair_t ok_o,
    output timing_ok_pair_t ok_ahead_o
);

  `include "lmb_assert.svh"

  localparam int unsigned BANK_IDX_W = RANK_W + BANK_W;

  // Decoded events per slot
  logic [CMD_SLOTS-1:0][BANKS_PER_SC-1:0] act_event, rd_event, wr_event, pre_event;
  logic [CMD_SLOTS-1:0] ap_event;
  logic [NUM_RANKS-1:0][CMD_SLOTS-1:0][NUM_BG-1:0] rank_act_event, rank_rd_event, rank_wr_event;
  logic [NUM_RANKS-1:0][CMD_SLOTS-1:0][NUM_BA-1:0] rank_refsb_event;
  logic [NUM_RANKS-1:0][CMD_SLOTS-1:0] rank_pre_event, rank_refab_event, rank_mrw_event;
  logic [NUM_RANKS-1:0][CMD_SLOTS-1:0] rank_zq_start_event, rank_zq_latch_event;
  logic [NUM_RANKS-1:0][CMD_SLOTS-1:0]
      rank_pde_event, rank_pdx_event, rank_sre_event, rank_srx_event;

  always_comb begin
    act_event = '0;
    rd_event = '0;
    wr_event = '0;
    pre_event = '0;
    rank_act_event = '0;
    rank_rd_event = '0;
    rank_wr_event = '0;
    rank_refsb_event = '0;
    rank_pre_event = '0;
    rank_refab_event = '0;
    rank_mrw_event = '0;
    rank_zq_start_event = '0;
    rank_zq_latch_event = '0;
    rank_pde_event = '0;
    rank_pdx_event = '0;
    rank_sre_event = '0;
    rank_srx_event = '0;
    for (int slot = 0; slot < CMD_SLOTS; slot++) begin
      dram_cmd_t cmd;
      logic [BANK_IDX_W-1:0] bank;
      cmd = cmd_i[slot];
      bank = bank_index(cmd);
      ap_event[slot] = cmd.ap;
      case (cmd.cmd)
        CMD_ACT: begin
          act_event[slot][bank] = 1'b1;
          rank_act_event[cmd.rank][slot][cmd.bg] = 1'b1;
        end
        CMD_RD: begin
          rd_event[slot][bank] = 1'b1;
          rank_rd_event[cmd.rank][slot][cmd.bg] = 1'b1;
        end
        CMD_WR: begin
          wr_event[slot][bank] = 1'b1;
          rank_wr_event[cmd.rank][slot][cmd.bg] = 1'b1;
        end
        CMD_PRE: begin
          pre_event[slot][bank] = 1'b1;
          rank_pre_event[cmd.rank][slot] = 1'b1;
        end
        CMD_PREAB: begin
          for (int b = 0; b < BANKS_PER_RANK; b++) begin
            pre_event[slot][{cmd.rank, BANK_W'(b)}] = 1'b1;
          end
          rank_pre_event[cmd.rank][slot] = 1'b1;
        end
        CMD_PRESB: begin
          for (int bg = 0; bg < NUM_BG; bg++) begin
            pre_event[slot][{cmd.rank, BG_W'(bg), cmd.ba}] = 1'b1;
          end
          rank_pre_event[cmd.rank][slot] = 1'b1;
        end
        CMD_REFAB: rank_refab_event[cmd.rank][slot] = 1'b1;
        CMD_REFSB: rank_refsb_event[cmd.rank][slot][cmd.ba] = 1'b1;
        CMD_MRW:   rank_mrw_event[cmd.rank][slot] = 1'b1;
        CMD_MPC: begin
          if (cmd.op[7:0] == MPC_ZQCAL_START) rank_zq_start_event[cmd.rank][slot] = 1'b1;
          if (cmd.op[7:0] == MPC_ZQCAL_LATCH) rank_zq_latch_event[cmd.rank][slot] = 1'b1;
        end
        CMD_PDE:   rank_pde_event[cmd.rank][slot] = 1'b1;
        CMD_PDX:   rank_pdx_event[cmd.rank][slot] = 1'b1;
        CMD_SRE:   rank_sre_event[cmd.rank][slot] = 1'b1;
        CMD_SRX:   rank_srx_event[cmd.rank][slot] = 1'b1;
        default:   ;
      endcase
    end
  end

  // Bounds and their small-limit bits for the ranks. The bank limits of these registers
  // feed only the change check of the look-ahead view.
  localparam bounds_t BOUNDS_RESET = bounds_of('1, '1, '1, '1);
  localparam age_t RFC_RESET = rfc_bound_of('1, 1'b0);

  bounds_t rank_bounds_q, rank_bounds_last_q;
  closes_t flag_close_d, rank_flag_close_q, rank_ok_close_q, rank_ahead_close_q;
  view_closes_t rank_flag_close, rank_ok_close;
  age_t [NUM_RANKS-1:0] rfc_q, rfc_last_q;
  close_t [NUM_RANKS-1:0] rfc_flag_close_q, rfc_ok_close_q, rfc_ahead_close_q;
  logic [NUM_RANKS-1:0] rank_2x_q, rank_2x_late_q;

  always_comb begin
    for (int limit = 0; limit < NUM_LIMITS; limit++) begin
      flag_close_d[limit] = close_of(bounds_i[limit], FLAG_STEPS);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_bounds_q      <= BOUNDS_RESET;
      rank_bounds_last_q <= BOUNDS_RESET;
      rank_flag_close_q  <= '0;
      rank_ok_close_q    <= '0;
      rank_ahead_close_q <= '0;
      rfc_q              <= {NUM_RANKS{RFC_RESET}};
      rfc_last_q         <= {NUM_RANKS{RFC_RESET}};
      rfc_flag_close_q   <= '0;
      rfc_ok_close_q     <= '0;
      rfc_ahead_close_q  <= '0;
      rank_2x_q          <= '0;
      rank_2x_late_q     <= '0;
    end else begin
      rank_bounds_q      <= bounds_i;
      rank_bounds_last_q <= rank_bounds_q;
      rank_flag_close_q  <= flag_close_d;
      for (int limit = 0; limit < NUM_LIMITS; limit++) begin
        rank_ok_close_q[limit] <= close_of(rank_bounds_q[limit], OK_STEPS);
      end
      rank_ahead_close_q <= rank_flag_close_q;
      for (int r = 0; r < NUM_RANKS; r++) begin
        rfc_q[r]             <= rfc_i[r];
        rfc_last_q[r]        <= rfc_q[r];
        rfc_flag_close_q[r]  <= close_of(rfc_i[r], FLAG_STEPS);
        rfc_ok_close_q[r]    <= close_of(rfc_q[r], OK_STEPS);
        rfc_ahead_close_q[r] <= rfc_flag_close_q[r];
      end
      rank_2x_q          <= rank_2x_i;
      rank_2x_late_q     <= rank_2x_q;
    end
  end

  // Small-limit bits of the look-ahead view. Its flag stage reads the bounds one cycle
  // after the flag stage of ok_o did, and its permission stage uses the flag-stage bits of
  // those bounds.
  always_comb begin
    for (int limit = 0; limit < NUM_LIMITS; limit++) begin
      rank_flag_close[VIEW_AHEAD][limit] = close_of(rank_bounds_q[limit], FLAG_STEPS + CYCLE_STEPS);
    end
    rank_flag_close[VIEW_NEXT] = rank_flag_close_q;
    rank_ok_close[VIEW_NEXT]   = rank_ok_close_q;
    rank_ok_close[VIEW_AHEAD]  = rank_ahead_close_q;
  end

  // T_RFC of each rank in place of the shared LIM_RFC
  bounds_t [NUM_RANKS-1:0] rank_bounds;
  view_closes_t [NUM_RANKS-1:0] rank_flag_closes, rank_ok_closes;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_bounds[r] = rank_bounds_q;
      rank_bounds[r][LIM_RFC] = rfc_q[r];
      rank_flag_closes[r] = rank_flag_close;
      rank_flag_closes[r][VIEW_NEXT][LIM_RFC] = rfc_flag_close_q[r];
      rank_flag_closes[r][VIEW_AHEAD][LIM_RFC] = close_of(rfc_q[r], FLAG_STEPS + CYCLE_STEPS);
      rank_ok_closes[r] = rank_ok_close;
      rank_ok_closes[r][VIEW_NEXT][LIM_RFC] = rfc_ok_close_q[r];
      rank_ok_closes[r][VIEW_AHEAD][LIM_RFC] = rfc_ahead_close_q[r];
    end
  end

  // The look-ahead view uses the limits of one cycle earlier than the ok_o value it stands
  // for. In the cycle after a change it permits nothing, so that it is never looser.
  logic limits_changed;
  assign limits_changed = (rank_bounds_q != rank_bounds_last_q) || (rfc_q != rfc_last_q)
      || (rank_2x_q != rank_2x_late_q);

  // Banks
  localparam logic [NUM_LIMITS-1:0] BANK_LIMITS = NUM_LIMITS'(
      (64'(1) << LIM_RCD) | (64'(1) << LIM_RP) | (64'(1) << LIM_RAS) | (64'(1) << LIM_RC)
      | (64'(1) << LIM_RTP) | (64'(1) << LIM_WR) | (64'(1) << LIM_RAS_RP)
      | (64'(1) << LIM_RTP_RP) | (64'(1) << LIM_WR_RP));
  localparam int unsigned GROUPS = NUM_RANKS * NUM_BG;

  view_slots_t [BANKS_PER_SC-1:0] bank_act_ok, bank_idle_ok, bank_col_ok;
  view_slots_t [BANKS_PER_SC-1:0] bank_pre_ok, bank_drain_ok;
  logic [BANKS_PER_SC-1:0] bank_open;

  // Each rank and bank group has its own copy of the bank limits, so that a register bit
  // drives four banks rather than 64
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    bounds_t bounds;
    view_closes_t flag_close, ok_close;

    for (genvar limit = 0; limit < NUM_LIMITS; limit++) begin : g_limit
      if (BANK_LIMITS[limit]) begin : g_copy
        age_t bound_q;
        close_t flag_close_q, ok_close_q, ahead_close_q;

        // Synthesis merges registers with the same inputs, which would give the fanout
        // back, so the copies are kept
        (* keep *)
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            bound_q       <= BOUNDS_RESET[limit];
            flag_close_q  <= '0;
            ok_close_q    <= '0;
            ahead_close_q <= '0;
          end else begin
            bound_q       <= bounds_i[limit];
            flag_close_q  <= flag_close_d[limit];
            ok_close_q    <= close_of(bound_q, OK_STEPS);
            ahead_close_q <= flag_close_q;
          end
        end

        assign bounds[limit] = bound_q;
        assign flag_close[VIEW_NEXT][limit] = flag_close_q;
        assign flag_close[VIEW_AHEAD][limit] = close_of(bound_q, FLAG_STEPS + CYCLE_STEPS);
        assign ok_close[VIEW_NEXT][limit] = ok_close_q;
        assign ok_close[VIEW_AHEAD][limit] = ahead_close_q;
      end else begin : g_none
        assign bounds[limit] = '0;
        for (genvar view = 0; view < NUM_VIEWS; view++) begin : g_view
          assign flag_close[view][limit] = '0;
          assign ok_close[view][limit]   = '0;
        end
      end
    end

    for (genvar ba = 0; ba < NUM_BA; ba++) begin : g_bank
      localparam int unsigned BANK = group * NUM_BA + ba;
      logic [CMD_SLOTS-1:0] act, rd, wr, pre;

      for (genvar slot = 0; slot < CMD_SLOTS; slot++) begin : g_slot
        assign act[slot] = act_event[slot][BANK];
        assign rd[slot]  = rd_event[slot][BANK];
        assign wr[slot]  = wr_event[slot][BANK];
        assign pre[slot] = pre_event[slot][BANK];
      end

      lmb_timing_bank u_bank (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .bounds_i    (bounds),
          .flag_close_i(flag_close),
          .ok_close_i  (ok_close),
          .act_i       (act),
          .rd_i        (rd),
          .wr_i        (wr),
          .pre_i       (pre),
          .ap_i        (ap_event),
          .act_ok_o    (bank_act_ok[BANK]),
          .idle_ok_o   (bank_idle_ok[BANK]),
          .col_ok_o    (bank_col_ok[BANK]),
          .pre_ok_o    (bank_pre_ok[BANK]),
          .drain_ok_o  (bank_drain_ok[BANK]),
          .open_o      (bank_open[BANK])
      );
    end
  end

  // Ranks
  logic [NUM_RANKS-1:0][NUM_VIEWS-1:0][CMD_SLOTS-1:0][NUM_BG-1:0] act_bg_ok, rd_bg_ok, wr_bg_ok;
  logic [NUM_RANKS-1:0][NUM_VIEWS-1:0][CMD_SLOTS-1:0][NUM_BA-1:0] act_ba_ok, refsb_ok;
  view_slots_t [NUM_RANKS-1:0] rd_after_ok, wr_after_ok, rtw_ok, ppd_ok, common_ok;
  view_slots_t [NUM_RANKS-1:0] mpc_ok, pd_ok;
  power_e [NUM_RANKS-1:0] power, power_next;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    lmb_timing_rank u_rank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .bounds_i     (rank_bounds[r]),
        .flag_close_i (rank_flag_closes[r]),
        .ok_close_i   (rank_ok_closes[r]),
        .act_i        (rank_act_event[r]),
        .rd_i         (rank_rd_event[r]),
        .wr_i         (rank_wr_event[r]),
        .pre_i        (rank_pre_event[r]),
        .refab_i      (rank_refab_event[r]),
        .refsb_i      (rank_refsb_event[r]),
        .mrw_i        (rank_mrw_event[r]),
        .zq_start_i   (rank_zq_start_event[r]),
        .zq_latch_i   (rank_zq_latch_event[r]),
        .pde_i        (rank_pde_event[r]),
        .pdx_i        (rank_pdx_event[r]),
        .sre_i        (rank_sre_event[r]),
        .srx_i        (rank_srx_event[r]),
        .act_bg_ok_o  (act_bg_ok[r]),
        .act_ba_ok_o  (act_ba_ok[r]),
        .rd_bg_ok_o   (rd_bg_ok[r]),
        .wr_bg_ok_o   (wr_bg_ok[r]),
        .rd_after_ok_o(rd_after_ok[r]),
        .wr_after_ok_o(wr_after_ok[r]),
        .rtw_ok_o     (rtw_ok[r]),
        .ppd_ok_o     (ppd_ok[r]),
        .refsb_ok_o   (refsb_ok[r]),
        .common_ok_o  (common_ok[r]),
        .mpc_ok_o     (mpc_ok[r]),
        .pd_ok_o      (pd_ok[r]),
        .power_o      (power[r]),
        .power_next_o (power_next[r])
    );
  end

  // Permission vectors
  timing_ok_pair_t [NUM_VIEWS-1:0] ok_d, ok_q;

  always_comb begin
    for (int view = 0; view < NUM_VIEWS; view++) begin
      for (int issue = 0; issue < CMD_SLOTS; issue++) begin
        logic [NUM_RANKS-1:0] rank_common;
        logic [NUM_RANKS-1:0] rank_ready;
        logic [NUM_RANKS-1:0] rank_idle;
        logic [NUM_RANKS-1:0] rank_drained;
        logic [NUM_RANKS-1:0][NUM_BA-1:0] index_idle, index_drained;
        logic rtw_all;
        timing_ok_t ok;

        rtw_all = 1'b1;
        for (int r = 0; r < NUM_RANKS; r++) begin
          rtw_all &= rtw_ok[r][view][issue];
        end

        for (int r = 0; r < NUM_RANKS; r++) begin
          rank_common[r] = common_ok[r][view][issue] && !(view == VIEW_AHEAD && limits_changed);
          rank_ready[r] = rank_common[r] && (power_next[r] == POWER_ACTIVE);
          rank_idle[r] = 1'b1;
          rank_drained[r] = 1'b1;
          index_idle[r] = '1;
          index_drained[r] = '1;
          for (int b = 0; b < BANKS_PER_RANK; b++) begin
            rank_idle[r] &= bank_idle_ok[r*BANKS_PER_RANK+b][view][issue];
            rank_drained[r] &= bank_drain_ok[r*BANKS_PER_RANK+b][view][issue];
            index_idle[r][b%NUM_BA] &= bank_idle_ok[r*BANKS_PER_RANK+b][view][issue];
            index_drained[r][b%NUM_BA] &= bank_drain_ok[r*BANKS_PER_RANK+b][view][issue];
          end
        end

        for (int b = 0; b < BANKS_PER_SC; b++) begin
          logic [RANK_W-1:0] r;
          logic [  BG_W-1:0] bg;
          logic [  BA_W-1:0] ba;
          logic other_rd, other_wr;
          {r, bg, ba} = BANK_IDX_W'(b);
          other_rd = 1'b1;
          other_wr = 1'b1;
          for (int other = 0; other < NUM_RANKS; other++) begin
            if (RANK_W'(other) != r) begin
              other_rd &= rd_after_ok[other][view][issue];
              other_wr &= wr_after_ok[other][view][issue];
            end
          end
          ok.act[b] = bank_act_ok[b][view][issue] && act_bg_ok[r][view][issue][bg]
              && act_ba_ok[r][view][issue][ba] && rank_ready[r];
          ok.rd[b] = bank_col_ok[b][view][issue] && rd_bg_ok[r][view][issue][bg] && other_rd
              && rank_ready[r];
          ok.wr[b] = bank_col_ok[b][view][issue] && wr_bg_ok[r][view][issue][bg] && other_wr
              && rtw_all && rank_ready[r];
          ok.pre[b] = bank_pre_ok[b][view][issue] && ppd_ok[r][view][issue] && rank_ready[r];
        end

        for (int r = 0; r < NUM_RANKS; r++) begin
          logic refsb_all;
          refsb_all = &refsb_ok[r][view][issue];
          ok.pre_ab[r] = rank_drained[r] && ppd_ok[r][view][issue] && rank_ready[r];
          ok.ref_ab[r] = rank_idle[r] && refsb_all && rank_ready[r];
          ok.sre[r] = rank_idle[r] && refsb_all && rank_ready[r];
          ok.pde[r] = rank_ready[r];
          ok.srx[r] = rank_common[r] && (power_next[r] == POWER_SELF);
          ok.pdx[r] = rank_common[r] && pd_ok[r][view][issue] && (power_next[r] == POWER_DOWN);
          ok.mrw[r] = rank_idle[r] && refsb_all && rank_ready[r];
          ok.mpc[r] = rank_idle[r] && refsb_all && mpc_ok[r][view][issue] && rank_ready[r];
          for (int ba = 0; ba < NUM_BA; ba++) begin
            ok.ref_sb[r*NUM_BA+ba] = rank_2x_late_q[r] && index_idle[r][ba]
                && refsb_ok[r][view][issue][ba] && rank_ready[r];
            ok.pre_sb[r*NUM_BA+ba] = index_drained[r][ba] && ppd_ok[r][view][issue]
                && rank_ready[r];
          end
        end
        ok_d[view][issue] = ok;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_q <= '0;
    end else begin
      ok_q <= ok_d;
    end
  end

  assign ok_o = ok_q[VIEW_NEXT];
  assign ok_ahead_o = ok_q[VIEW_AHEAD];

`ifndef SYNTHESIS
  // Issue checks against the previous ok_o and the same-cycle rules
  timing_ok_pair_t ok_prev_q;
  dram_cmd_t [CMD_SLOTS-1:0] cmd_prev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_prev_q  <= '0;
      cmd_prev_q <= '0;
    end else begin
      ok_prev_q  <= ok_o;
      cmd_prev_q <= cmd_i;
    end
  end

  // A rank-level command must also stay clear of any command to its rank in the cycle before
  function automatic logic bypass_clash(dram_cmd_t earlier, dram_cmd_t later);
    logic clash;
    if (earlier.cmd == CMD_NOP || later.cmd == CMD_NOP) clash = 1'b0;
    else if (is_column(earlier.cmd) && is_column(later.cmd)) clash = 1'b1;
    else if (earlier.rank != later.rank) clash = 1'b0;
    else if (earlier.cmd == CMD_ACT && later.cmd == CMD_ACT) clash = 1'b1;
    else if (is_rank_level(earlier.cmd) || is_rank_level(later.cmd)) clash = 1'b1;
    else begin
      clash = is_bank_level(earlier.cmd) && is_bank_level(later.cmd) &&
          bank_index(earlier) == bank_index(later);
    end
    return clash;
  endfunction

  logic [CMD_SLOTS-1:0] issue_denied;
  logic pair_clash;
  logic [CMD_SLOTS-1:0][CMD_SLOTS-1:0] bypass_missed;
  logic [NUM_RANKS-1:0] self_refresh_open;
  always_comb begin
    pair_clash = bypass_clash(cmd_i[0], cmd_i[1]);
    for (int slot = 0; slot < CMD_SLOTS; slot++) begin
      issue_denied[slot] = !permitted(ok_prev_q[slot], cmd_i[slot]);
      for (int prev = 0; prev < CMD_SLOTS; prev++) begin
        bypass_missed[slot][prev] = bypass_clash(cmd_prev_q[prev], cmd_i[slot]);
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      self_refresh_open[r] = (power[r] == POWER_SELF)
          && (|bank_open[r*BANKS_PER_RANK+:BANKS_PER_RANK]);
    end
  end

  `LMB_ASSERT_KNOWN(CmdKnown, {cmd_i[1].cmd, cmd_i[0].cmd}, clk_i, rst_ni)
  `LMB_ASSERT(IssueSlot0Permitted, !issue_denied[0], clk_i, rst_ni)
  `LMB_ASSERT(IssueSlot1Permitted, !issue_denied[1], clk_i, rst_ni)
  `LMB_ASSERT(IssueSameCycle, !pair_clash, clk_i, rst_ni)
  `LMB_ASSERT(IssueAfterPrevious, bypass_missed == '0, clk_i, rst_ni)
  `LMB_ASSERT(SelfRefreshBanksClosed, self_refresh_open == '0, clk_i, rst_ni)
  `LMB_COVER(CoverActDenied, cmd_i[0].cmd == CMD_NOP && ok_o[0].act == '0, clk_i, rst_ni)

  // Look-ahead against the ok_o of the cycle after. Without a command in between the two are
  // equal, unless the limits changed and the look-ahead permitted nothing. A command can only
  // deny more, except on its own rank, where it may open or close banks or change the power
  // state.
  timing_ok_pair_t ahead_prev_q;
  logic ahead_guard_q, ahead_guard_prev_q;
  logic ahead_live_q, ahead_prev_live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_prev_q       <= '0;
      ahead_guard_q      <= 1'b0;
      ahead_guard_prev_q <= 1'b0;
      ahead_live_q       <= 1'b0;
      ahead_prev_live_q  <= 1'b0;
    end else begin
      ahead_prev_q       <= ok_ahead_o;
      ahead_guard_q      <= limits_changed;
      ahead_guard_prev_q <= ahead_guard_q;
      ahead_live_q       <= 1'b1;
      ahead_prev_live_q  <= ahead_live_q;
    end
  end

  function automatic timing_ok_t rank_bits(logic [NUM_RANKS-1:0] ranks);
    timing_ok_t bits;
    bits = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (ranks[r]) begin
        bits.act[r*BANKS_PER_RANK+:BANKS_PER_RANK] = '1;
        bits.pre[r*BANKS_PER_RANK+:BANKS_PER_RANK] = '1;
        bits.rd[r*BANKS_PER_RANK+:BANKS_PER_RANK] = '1;
        bits.wr[r*BANKS_PER_RANK+:BANKS_PER_RANK] = '1;
        bits.ref_sb[r*NUM_BA+:NUM_BA] = '1;
        bits.pre_sb[r*NUM_BA+:NUM_BA] = '1;
        bits.pre_ab[r] = 1'b1;
        bits.ref_ab[r] = 1'b1;
        bits.sre[r] = 1'b1;
        bits.srx[r] = 1'b1;
        bits.pde[r] = 1'b1;
        bits.pdx[r] = 1'b1;
        bits.mrw[r] = 1'b1;
        bits.mpc[r] = 1'b1;
      end
    end
    return bits;
  endfunction

  logic [NUM_RANKS-1:0] ranks_prev;
  logic quiet_prev;
  timing_ok_pair_t ahead_missed, ahead_extra;
  always_comb begin
    ranks_prev = '0;
    for (int slot = 0; slot < CMD_SLOTS; slot++) begin
      if (cmd_prev_q[slot].cmd != CMD_NOP) ranks_prev[cmd_prev_q[slot].rank] = 1'b1;
    end
    quiet_prev   = ranks_prev == '0;
    ahead_extra  = ahead_prev_q & ~ok_o;
    ahead_missed = ok_o & ~ahead_prev_q & ~timing_ok_pair_t'({CMD_SLOTS{rank_bits(ranks_prev)}});
  end

  `LMB_ASSERT(AheadMatchesNext,
              !ahead_prev_live_q || !quiet_prev || ahead_guard_prev_q || (ahead_prev_q == ok_o),
              clk_i, rst_ni)
  `LMB_ASSERT(AheadNoLooser, !ahead_prev_live_q || !quiet_prev || (ahead_extra == '0), clk_i,
              rst_ni)
  `LMB_ASSERT(AheadCoversNext, !ahead_prev_live_q || ahead_guard_prev_q || (ahead_missed == '0),
              clk_i, rst_ni)
  `LMB_COVER(CoverAheadGuard, ahead_guard_q, clk_i, rst_ni)
`endif

endmodule
