// DDR5 command scheduler of both sub-channels
module lmb_sched (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Each sub-channel takes its own live settings and retired bits
    /* verilator lint_off UNUSEDSIGNAL */
    input lmb_pkg::mem_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic traffic_en_i,
    input logic setup_i,
    input lmb_sched_pkg::q2s_t [lmb_pkg::NUM_SC-1:0] q2s_i,
    output lmb_sched_pkg::s2q_t [lmb_pkg::NUM_SC-1:0] s2q_o,
    input logic [lmb_pkg::NUM_SLOTS-1:0][lmb_pkg::SECTORS-1:0] slot_mask_i,
    input logic [lmb_pkg::NUM_SLOTS-1:0] slot_ready_i,
    input logic [lmb_pkg::NUM_SLOTS-1:0] slot_urgent_i,
    input logic [lmb_pkg::NUM_SC-1:0] slot_starved_i,
    input logic scrub_hold_i,
    input lmb_pkg::timing_ok_pair_t [lmb_pkg::NUM_SC-1:0] timing_ok_i,
    input lmb_pkg::timing_ok_pair_t [lmb_pkg::NUM_SC-1:0] timing_ahead_i,
    input lmb_pkg::maint_req_t [lmb_pkg::NUM_SC-1:0] maint_i,
    output lmb_pkg::sched_stat_t [lmb_pkg::NUM_SC-1:0] stat_o,
    output lmb_pkg::cmd_pair_t [lmb_pkg::NUM_SC-1:0] cmd_o,
    output logic idle_o
);

  import lmb_pkg::*;

  logic [NUM_SC-1:0] sc_idle;
  logic idle_q;

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    lmb_sched_sc u_sc (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .cfg_i         (cfg_i.sc[sc]),
        .retire_i      (cfg_i.retired[sc*NUM_RANKS+:NUM_RANKS]),
        .traffic_en_i  (traffic_en_i),
        .setup_i       (setup_i),
        .q2s_i         (q2s_i[sc]),
        .s2q_o         (s2q_o[sc]),
        .slot_mask_i   (slot_mask_i),
        .slot_ready_i  (slot_ready_i),
        .slot_urgent_i (slot_urgent_i),
        .slot_starved_i(slot_starved_i[sc]),
        .scrub_hold_i  (scrub_hold_i),
        .timing_ok_i   (timing_ok_i[sc]),
        .timing_ahead_i(timing_ahead_i[sc]),
        .maint_i       (maint_i[sc]),
        .stat_o        (stat_o[sc]),
        .cmd_o         (cmd_o[sc]),
        .idle_o        (sc_idle[sc])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) idle_q <= 1'b0;
    else idle_q <= &sc_idle;
  end

  assign idle_o = idle_q;

endmodule
