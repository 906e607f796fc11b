// Rank maintenance of both sub-channels. Per sub-channel, lmb_refresh_sc counts the refresh
// debt and runs one sequencer per rank, which offers rank-level commands to the scheduler on
// maint_o. The patrol scrub walker offers block addresses to admission. The commands that the
// scheduler issues come back on cmd_i and are checked here.
module lmb_refresh (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Refresh settings and retired bits are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lmb_pkg::mem_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic traffic_en_i,
    input logic setup_i,
    input lmb_pkg::sched_stat_t [lmb_pkg::NUM_SC-1:0] stat_i,
    input lmb_pkg::timing_ok_pair_t [lmb_pkg::NUM_SC-1:0] timing_ok_i,
    input lmb_pkg::cmd_pair_t [lmb_pkg::NUM_SC-1:0] cmd_i,
    output lmb_pkg::maint_req_t [lmb_pkg::NUM_SC-1:0] maint_o,
    output lmb_pkg::rank_stat_t rank_stat_o,
    output logic [lmb_pkg::NUM_SC-1:0][lmb_pkg::NUM_RANKS-1:0] rank_2x_o,  // mode each rank is set to
    output logic scrub_valid_o,
    input logic scrub_ready_i,
    output lmb_pkg::scrub_req_t scrub_o
);

  import lmb_pkg::*;
  import lmb_refresh_pkg::*;

  `include "lmb_assert.svh"

  // Traffic stopped: the DRAM is initialized again before it restarts
  logic traffic_q, restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) traffic_q <= 1'b0;
    else traffic_q <= traffic_en_i;
  end

  assign restart = traffic_q && !traffic_en_i;

  logic [NUM_SC-1:0][NUM_RANKS-1:0] asleep, out, mode_2x, setup_done;
  debt_t [NUM_SC-1:0][INDEXES-1:0] debt;

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    lmb_refresh_sc u_sc (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cfg_i       (cfg_i.sc[sc]),
        .power_i     (cfg_i.power),
        .cl_i        (cfg_i.cl),
        .retired_i   (cfg_i.retired[sc*NUM_RANKS+:NUM_RANKS]),
        .traffic_en_i(traffic_en_i),
        .setup_i     (setup_i),
        .restart_i   (restart),
        .stat_i      (stat_i[sc]),
        .timing_ok_i (timing_ok_i[sc]),
        .cmd_i       (cmd_i[sc]),
        .maint_o     (maint_o[sc]),
        .asleep_o    (asleep[sc]),
        .out_o       (out[sc]),
        .mode_2x_o   (mode_2x[sc]),
        .setup_done_o(setup_done[sc]),
        .debt_o      (debt[sc])
    );
  end

  // The DRAM rate of a sub-channel changes once every rank that is awake has its mode
  // written. A rank in self-refresh gets its mode written when it leaves.
  always_comb begin
    rank_stat_o = '0;
    rank_stat_o.out = out;
    rank_stat_o.asleep = asleep;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      logic all_set;
      all_set = 1'b1;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!asleep[sc][r] && mode_2x[sc][r] != cfg_i.sc[sc].ref_2x) all_set = 1'b0;
      end
      rank_stat_o.ref_2x[sc] = all_set ? cfg_i.sc[sc].ref_2x : !cfg_i.sc[sc].ref_2x;
    end
    rank_stat_o.setup_done = setup_i && (&setup_done);
  end

  assign rank_2x_o = mode_2x;

  lmb_refresh_scrub u_scrub (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .traffic_en_i(traffic_en_i),
      .rate_i      (cfg_i.scrub_rate),
      .capacity_i  (cfg_i.capacity),
      .valid_o     (scrub_valid_o),
      .ready_i     (scrub_ready_i),
      .req_o       (scrub_o)
  );

  // Issued commands against the sequencers
  function automatic logic is_refresh(cmd_e cmd);
    return cmd == CMD_REFAB || cmd == CMD_REFSB;
  endfunction

  logic asleep_refresh, double_refresh;

  always_comb begin
    asleep_refresh = 1'b0;
    double_refresh = 1'b0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      double_refresh |= is_refresh(
          cmd_i[sc][0].cmd
      ) && is_refresh(
          cmd_i[sc][1].cmd
      ) && cmd_i[sc][0].rank == cmd_i[sc][1].rank;
      for (int slot = 0; slot < CMD_SLOTS; slot++) begin
        asleep_refresh |= is_refresh(cmd_i[sc][slot].cmd) && asleep[sc][cmd_i[sc][slot].rank];
      end
    end
  end

  `LMB_ASSERT(RefreshNoneInSelfRefresh, !asleep_refresh, clk_i, rst_ni)
  `LMB_ASSERT(RefreshOnePerRank, !double_refresh, clk_i, rst_ni)

  // The debts are kept for the testbench and for waveforms
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^debt;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
