// Timing permissions for both sub-channels. The limits in force are turned into compare
// bounds, which each sub-channel registers for its flag stage, so a limit change on cfg_i
// reaches ok_o and ok_ahead_o two cycles later than a command on cmd_i does.
module lmb_timing (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the timing set and the power limits are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lmb_pkg::mem_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [lmb_pkg::NUM_SC-1:0][lmb_pkg::NUM_RANKS-1:0] rank_2x_i,  // refresh mode per rank
    input lmb_pkg::cmd_pair_t [lmb_pkg::NUM_SC-1:0] cmd_i,
    output lmb_pkg::timing_ok_pair_t [lmb_pkg::NUM_SC-1:0] ok_o,
    output lmb_pkg::timing_ok_pair_t [lmb_pkg::NUM_SC-1:0] ok_ahead_o
);

  import lmb_pkg::*;
  import lmb_timing_pkg::*;

  // Bounds in force, registered in each sub-channel. While the window of a timing swap is
  // open, each limit is the larger of the old and new value. The set, the T_RFC choice and
  // the three sums share one stage, because a second stage here would delay a limit change
  // by one more cycle. T_RFC follows the mode each rank is set to, because the ranks of a
  // sub-channel change mode one after the other.
  bounds_t [NUM_SC-1:0] bounds;
  age_t [NUM_SC-1:0][NUM_RANKS-1:0] rfc_bounds;

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      timing_set_t set;
      set = cfg_i.sc[sc].timing_window ? larger_set(cfg_i.sc[sc].timing_prev, cfg_i.sc[sc].timing)
                                       : cfg_i.sc[sc].timing;
      bounds[sc] = bounds_of(set, cfg_i.power.t_zqcal, cfg_i.power.t_zqlat, cfg_i.power.t_pd);
      for (int r = 0; r < NUM_RANKS; r++) rfc_bounds[sc][r] = rfc_bound_of(set, rank_2x_i[sc][r]);
    end
  end

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    lmb_timing_sc u_sc (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .bounds_i  (bounds[sc]),
        .rfc_i     (rfc_bounds[sc]),
        .rank_2x_i (rank_2x_i[sc]),
        .cmd_i     (cmd_i[sc]),
        .ok_o      (ok_o[sc]),
        .ok_ahead_o(ok_ahead_o[sc])
    );
  end

endmodule
