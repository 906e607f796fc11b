// Queues and scheduler with the timing unit or a testbench timing model
module tb_sched #(
    parameter bit USE_TIMING_RTL = 1'b0
) (
    input logic clk_i,
    input logic clk_link_i,
    input logic rst_ni,
    input logic traffic_en_i,
    input logic setup_i,
    input logic [1:0] page_policy_i,
    input logic [7:0] page_idle_i,
    input logic [5:0] wm_low_i,
    input logic [5:0] wm_high_i,
    input logic [7:0] qos_map_i,
    input logic [lmb_pkg::NUM_SC*lmb_pkg::NUM_RANKS-1:0] retired_i,
    input lmb_pkg::timing_set_t timing_i,
    input logic ref_2x_i,
    input logic ref_sb_i,
    input logic [3:0] ref_postpone_i,
    input logic [3:0] ref_pullin_i,
    input logic [15:0] t_refi_i,
    input logic pd_en_i,
    input logic [11:0] pd_idle_i,
    input logic sr_en_i,
    input logic [15:0] sr_idle_i,
    input logic [7:0] t_pd_i,
    input logic zq_en_i,
    input logic [15:0] zq_interval_i,
    input logic [11:0] t_zqcal_i,
    input logic [7:0] t_zqlat_i,
    input logic [lmb_pkg::NUM_SC-1:0] rdq_push_valid_i,
    output logic [lmb_pkg::NUM_SC-1:0] rdq_push_ready_o,
    input lmb_pkg::rdq_entry_t [lmb_pkg::NUM_SC-1:0] rdq_push_i,
    input logic [lmb_pkg::NUM_SC-1:0] wrq_push_valid_i,
    output logic [lmb_pkg::NUM_SC-1:0] wrq_push_ready_o,
    input lmb_pkg::wrq_entry_t [lmb_pkg::NUM_SC-1:0] wrq_push_i,
    input logic [lmb_pkg::NUM_SLOTS-1:0][lmb_pkg::SECTORS-1:0] slot_mask_i,
    input logic [lmb_pkg::NUM_SLOTS-1:0] slot_ready_i,
    input logic [lmb_pkg::NUM_SLOTS-1:0] slot_urgent_i,
    input logic [lmb_pkg::NUM_SC-1:0] slot_starved_i,
    input logic scrub_hold_i,
    input lmb_pkg::timing_ok_pair_t [lmb_pkg::NUM_SC-1:0] timing_ok_i,
    input lmb_pkg::timing_ok_pair_t [lmb_pkg::NUM_SC-1:0] timing_ahead_i,
    output lmb_pkg::rank_stat_t rank_stat_o,
    output lmb_pkg::maint_req_t [lmb_pkg::NUM_SC-1:0] maint_o,
    output lmb_pkg::cmd_pair_t [lmb_pkg::NUM_SC-1:0] cmd_o,
    output logic idle_o
);

  import lmb_pkg::*;

  mem_cfg_t cfg;
  lmb_sched_pkg::q2s_t [NUM_SC-1:0] q2s;
  lmb_sched_pkg::s2q_t [NUM_SC-1:0] s2q;
  timing_ok_pair_t [NUM_SC-1:0] timing_ok, timing_ahead;
  dec_req_t [RREQ_LANES-1:0] rreq_none;
  dec_req_t wreq_none;
  wdata_entry_t wdat_none;

  always_comb begin
    cfg         = '0;
    cfg.retired = retired_i;
    cfg.cl      = 8'd36;
    cfg.cwl     = 8'd34;
    cfg.power.pd_en       = pd_en_i;
    cfg.power.pd_idle     = pd_idle_i;
    cfg.power.sr_en       = sr_en_i;
    cfg.power.sr_idle     = sr_idle_i;
    cfg.power.t_pd        = t_pd_i;
    cfg.power.zq_en       = zq_en_i;
    cfg.power.zq_interval = zq_interval_i;
    cfg.power.t_zqcal     = t_zqcal_i;
    cfg.power.t_zqlat     = t_zqlat_i;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      cfg.sc[sc].page_policy  = page_policy_e'(page_policy_i);
      cfg.sc[sc].page_idle    = page_idle_i;
      cfg.sc[sc].wm_low       = wm_low_i;
      cfg.sc[sc].wm_high      = wm_high_i;
      cfg.sc[sc].qos_class    = qos_map_i;
      cfg.sc[sc].ref_2x       = ref_2x_i;
      cfg.sc[sc].ref_sb       = ref_sb_i;
      cfg.sc[sc].ref_postpone = ref_postpone_i;
      cfg.sc[sc].ref_pullin   = ref_pullin_i;
      cfg.sc[sc].t_refi       = t_refi_i;
      cfg.sc[sc].timing       = timing_i;
      cfg.sc[sc].timing_prev  = timing_i;
    end
  end

  sched_stat_t [NUM_SC-1:0] sched_stat;
  maint_req_t [NUM_SC-1:0] maint;
  logic [NUM_SC-1:0][NUM_RANKS-1:0] rank_2x;
  scrub_req_t scrub_req;
  logic scrub_valid;

  assign maint_o = maint;

  lmb_refresh u_refresh (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .traffic_en_i (traffic_en_i),
      .setup_i      (setup_i),
      .stat_i       (sched_stat),
      .timing_ok_i  (timing_ok),
      .cmd_i        (cmd_o),
      .maint_o      (maint),
      .rank_stat_o  (rank_stat_o),
      .rank_2x_o    (rank_2x),
      .scrub_valid_o(scrub_valid),
      .scrub_ready_i(1'b0),
      .scrub_o      (scrub_req)
  );

  assign rreq_none = '0;
  assign wreq_none = '0;
  assign wdat_none = '0;

  lmb_queues u_queues (
      .clk_link_i      (clk_link_i),
      .rst_link_ni     (rst_ni),
      .clk_mem_i       (clk_i),
      .rst_mem_ni      (rst_ni),
      .rreq_valid_i    ('0),
      .rreq_ready_o    (),
      .rreq_i          (rreq_none),
      .wreq_valid_i    (1'b0),
      .wreq_ready_o    (),
      .wreq_i          (wreq_none),
      .wdat_valid_i    (1'b0),
      .wdat_ready_o    (),
      .wdat_i          (wdat_none),
      .rreq_valid_o    (),
      .rreq_ready_i    (1'b0),
      .rreq_o          (),
      .wreq_valid_o    (),
      .wreq_ready_i    (1'b0),
      .wreq_o          (),
      .wdat_valid_o    (),
      .wdat_ready_i    (1'b0),
      .wdat_o          (),
      .rdq_push_valid_i(rdq_push_valid_i),
      .rdq_push_ready_o(rdq_push_ready_o),
      .rdq_push_i      (rdq_push_i),
      .wrq_push_valid_i(wrq_push_valid_i),
      .wrq_push_ready_o(wrq_push_ready_o),
      .wrq_push_i      (wrq_push_i),
      .cmd_i           (cmd_o),
      .q2s_o           (q2s),
      .s2q_i           (s2q)
  );

  lmb_sched u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .traffic_en_i  (traffic_en_i),
      .setup_i       (setup_i),
      .q2s_i         (q2s),
      .s2q_o         (s2q),
      .slot_mask_i   (slot_mask_i),
      .slot_ready_i  (slot_ready_i),
      .slot_urgent_i (slot_urgent_i),
      .slot_starved_i(slot_starved_i),
      .scrub_hold_i  (scrub_hold_i),
      .timing_ok_i   (timing_ok),
      .timing_ahead_i(timing_ahead),
      .maint_i       (maint),
      .stat_o        (sched_stat),
      .cmd_o         (cmd_o),
      .idle_o        (idle_o)
  );

  if (USE_TIMING_RTL) begin : g_timing
    lmb_timing u_timing (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .cfg_i     (cfg),
        .rank_2x_i (rank_2x),
        .cmd_i     (cmd_o),
        .ok_o      (timing_ok),
        .ok_ahead_o(timing_ahead)
    );
  end else begin : g_model
    assign timing_ok    = timing_ok_i;
    assign timing_ahead = timing_ahead_i;
  end

endmodule
