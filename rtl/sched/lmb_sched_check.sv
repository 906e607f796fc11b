// Checks on the commands that one sub-channel decides for the next cycle
`include "lmb_assert.svh"

module lmb_sched_check
  import lmb_pkg::*;
  import lmb_sched_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          active_i,     // traffic or setup
    input cmd_pair_t                                     cmd_d_i,
    input cmd_pair_t                                     cmd_q_i,
    input timing_ok_pair_t                               timing_ok_i,
    input logic            [BANKS_PER_SC-1:0]            bank_open_i,
    input logic            [BANKS_PER_SC-1:0][ROW_W-1:0] bank_row_i,
    input maint_req_t                                    maint_i,
    input logic                                          grant_i
);

`ifndef SYNTHESIS
  localparam int unsigned RANK_BANKS = BANKS_PER_RANK;

  // Only the command and address fields matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_col(cmd_e cmd);
    return cmd == CMD_RD || cmd == CMD_WR;
  endfunction

  function automatic logic is_bank_cmd(cmd_e cmd);
    return cmd == CMD_ACT || cmd == CMD_RD || cmd == CMD_WR || cmd == CMD_PRE;
  endfunction

  function automatic logic [BANK_IDX_W-1:0] cmd_bank(dram_cmd_t c);
    return {c.rank, c.bg, c.ba};
  endfunction

  function automatic logic cmd_allowed(dram_cmd_t c, timing_ok_t ok);
    logic allowed;
    unique case (c.cmd)
      CMD_NOP:   allowed = 1'b1;
      CMD_ACT:   allowed = ok.act[cmd_bank(c)];
      CMD_RD:    allowed = ok.rd[cmd_bank(c)];
      CMD_WR:    allowed = ok.wr[cmd_bank(c)];
      CMD_PRE:   allowed = ok.pre[cmd_bank(c)];
      CMD_PREAB: allowed = ok.pre_ab[c.rank];
      CMD_PRESB: allowed = ok.pre_sb[{c.rank, c.ba}];
      CMD_REFAB: allowed = ok.ref_ab[c.rank];
      CMD_REFSB: allowed = ok.ref_sb[{c.rank, c.ba}];
      CMD_SRE:   allowed = ok.sre[c.rank];
      CMD_SRX:   allowed = ok.srx[c.rank];
      CMD_PDE:   allowed = ok.pde[c.rank];
      CMD_PDX:   allowed = ok.pdx[c.rank];
      CMD_MRW:   allowed = ok.mrw[c.rank];
      CMD_MPC:   allowed = ok.mpc[c.rank];
      default:   allowed = 1'b0;
    endcase
    return allowed;
  endfunction

  function automatic logic bank_state_allows(dram_cmd_t c, logic [BANKS_PER_SC-1:0] open,
                                             logic [BANKS_PER_SC-1:0][ROW_W-1:0] rows);
    logic [BANKS_PER_SC-1:0] index_banks;
    logic allowed;
    index_banks = '0;
    for (int bg = 0; bg < NUM_BG; bg++) index_banks[{c.rank, BG_W'(bg), c.ba}] = 1'b1;
    unique case (c.cmd)
      CMD_ACT: allowed = !open[cmd_bank(c)];
      CMD_RD, CMD_WR: allowed = open[cmd_bank(c)] && rows[cmd_bank(c)] == c.row;
      CMD_PRE: allowed = open[cmd_bank(c)];
      CMD_REFAB, CMD_SRE, CMD_MRW, CMD_MPC: allowed = open[c.rank*RANK_BANKS+:RANK_BANKS] == '0;
      CMD_REFSB: allowed = (open & index_banks) == '0;
      default: allowed = 1'b1;
    endcase
    return allowed;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Commands on cmd_o now
  logic col_now;
  logic [NUM_RANKS-1:0] act_now, rank_now, pre_now;
  logic [BANKS_PER_SC-1:0] bank_now;

  always_comb begin
    col_now  = 1'b0;
    act_now  = '0;
    pre_now  = '0;
    rank_now = '0;
    bank_now = '0;
    for (int s = 0; s < CMD_SLOTS; s++) begin
      if (cmd_q_i[s].cmd != CMD_NOP) begin
        rank_now[cmd_q_i[s].rank] = 1'b1;
        if (is_bank_cmd(cmd_q_i[s].cmd)) bank_now[cmd_bank(cmd_q_i[s])] = 1'b1;
        else bank_now[cmd_q_i[s].rank*RANK_BANKS+:RANK_BANKS] = '1;
        if (cmd_q_i[s].cmd == CMD_ACT) act_now[cmd_q_i[s].rank] = 1'b1;
        if (cmd_q_i[s].cmd == CMD_PRE) pre_now[cmd_q_i[s].rank] = 1'b1;
        if (is_col(cmd_q_i[s].cmd)) col_now = 1'b1;
      end
    end
  end

  // Ranks in self-refresh or power-down, from the decided commands
  logic [NUM_RANKS-1:0] asleep_q, down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asleep_q <= '0;
      down_q   <= '0;
    end else begin
      for (int s = 0; s < CMD_SLOTS; s++) begin
        if (cmd_d_i[s].cmd == CMD_SRE) asleep_q[cmd_d_i[s].rank] <= 1'b1;
        if (cmd_d_i[s].cmd == CMD_SRX) asleep_q[cmd_d_i[s].rank] <= 1'b0;
        if (cmd_d_i[s].cmd == CMD_PDE) down_q[cmd_d_i[s].rank] <= 1'b1;
        if (cmd_d_i[s].cmd == CMD_PDX) down_q[cmd_d_i[s].rank] <= 1'b0;
      end
    end
  end

  logic one_col, two_per_bank, two_act, rank_alone;
  logic bypass_ok, timing_respected, state_respected, sleepers_quiet, held_respected;

  assign one_col = !(is_col(cmd_d_i[0].cmd) && is_col(cmd_d_i[1].cmd));
  assign two_per_bank = is_bank_cmd(
      cmd_d_i[0].cmd
  ) && is_bank_cmd(
      cmd_d_i[1].cmd
  ) && cmd_bank(
      cmd_d_i[0]
  ) == cmd_bank(
      cmd_d_i[1]
  );
  assign two_act = cmd_d_i[0].cmd == CMD_ACT && cmd_d_i[1].cmd == CMD_ACT &&
                   cmd_d_i[0].rank == cmd_d_i[1].rank;
  assign rank_alone = (cmd_d_i[0].cmd == CMD_NOP) || (cmd_d_i[1].cmd == CMD_NOP) ||
                      (cmd_d_i[0].rank != cmd_d_i[1].rank) ||
                      (is_bank_cmd(
      cmd_d_i[0].cmd
  ) && is_bank_cmd(
      cmd_d_i[1].cmd
  ));

  always_comb begin
    bypass_ok        = 1'b1;
    timing_respected = 1'b1;
    state_respected  = 1'b1;
    sleepers_quiet   = 1'b1;
    held_respected   = 1'b1;
    for (int s = 0; s < CMD_SLOTS; s++) begin
      dram_cmd_t c;
      c = cmd_d_i[s];
      if (c.cmd != CMD_NOP) begin
        if (asleep_q[c.rank] && c.cmd != CMD_SRX) sleepers_quiet = 1'b0;
        if (down_q[c.rank] && c.cmd != CMD_PDX) sleepers_quiet = 1'b0;
        if ((c.cmd == CMD_ACT || is_col(
                c.cmd
            )) && (maint_i.rank_hold[c.rank] || maint_i.bank_hold[{c.rank, c.ba}])) begin
          held_respected = 1'b0;
        end
        if (is_col(c.cmd) && col_now) bypass_ok = 1'b0;
        if (c.cmd == CMD_ACT && act_now[c.rank]) bypass_ok = 1'b0;
        if (c.cmd == CMD_PRE && pre_now[c.rank]) bypass_ok = 1'b0;
        if (is_bank_cmd(c.cmd) && bank_now[cmd_bank(c)]) bypass_ok = 1'b0;
        if (!is_bank_cmd(c.cmd) && rank_now[c.rank]) bypass_ok = 1'b0;
        if (!cmd_allowed(c, timing_ok_i[s])) timing_respected = 1'b0;
        if (!bank_state_allows(c, bank_open_i, bank_row_i)) state_respected = 1'b0;
      end
    end
  end

  // A maintenance command goes out only as offered
  logic maint_as_offered;

  always_comb begin
    maint_as_offered = 1'b1;
    if (grant_i) begin
      maint_as_offered = maint_i.valid && (cmd_d_i[0] == maint_i.cmd && maint_i.ok[0] ||
                                           cmd_d_i[1] == maint_i.cmd && maint_i.ok[1]);
    end
    for (int s = 0; s < CMD_SLOTS; s++) begin
      if (cmd_d_i[s].cmd != CMD_NOP && !is_bank_cmd(cmd_d_i[s].cmd) && !grant_i) begin
        maint_as_offered = 1'b0;
      end
    end
  end

  `LMB_ASSERT(a_one_column, one_col, clk_i, rst_ni)
  `LMB_ASSERT(a_one_command_per_bank, !two_per_bank, clk_i, rst_ni)
  `LMB_ASSERT(a_one_act_per_rank, !two_act, clk_i, rst_ni)
  `LMB_ASSERT(a_rank_command_alone, rank_alone, clk_i, rst_ni)
  `LMB_ASSERT(a_bypass_rules, bypass_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_timing_respected, timing_respected, clk_i, rst_ni)
  `LMB_ASSERT(a_bank_state, state_respected, clk_i, rst_ni)
  `LMB_ASSERT(a_holds_respected, held_respected, clk_i, rst_ni)
  `LMB_ASSERT(a_quiet_when_inactive, active_i || cmd_d_i == '0, clk_i, rst_ni)
  `LMB_ASSERT(a_issued_one_column, !(is_col(cmd_q_i[0].cmd) && is_col(cmd_q_i[1].cmd)), clk_i,
              rst_ni)
  `LMB_ASSERT(a_quiet_while_asleep, sleepers_quiet, clk_i, rst_ni)
  `LMB_ASSERT(a_maint_as_offered, maint_as_offered, clk_i, rst_ni)
  `LMB_COVER(c_maint_grant, grant_i, clk_i, rst_ni)
`else
  // Nothing to check in synthesis
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk_i, rst_ni, active_i, cmd_d_i, cmd_q_i, timing_ok_i, bank_open_i,
                    bank_row_i, maint_i, grant_i};
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
