// Lucena-MBC top level. One host link in, one DDR5 channel of two
// sub-channels out. The link and memory datapaths share one reset: either
// reset input holds both domains in reset, and both are released through
// their own synchronizers once both inputs are high. The register domain
// resets alone and leaves traffic running on the active settings.
`include "lmb_assert.svh"

module lmb_top
  import lmb_pkg::*;
(
    // Clocks and resets
    input logic clk_link_i,
    input logic rst_link_ni,
    input logic clk_mem_i,
    input logic rst_mem_ni,
    input logic pclk_i,
    input logic presetn_i,

    // Host link, receive
    input  logic              rx_valid_i,
    output logic              rx_ready_o,
    input  logic [FLIT_W-1:0] rx_flit_i,

    // Host link, transmit
    output logic              tx_valid_o,
    input  logic              tx_ready_i,
    output logic [FLIT_W-1:0] tx_flit_o,
    output logic              link_up_o,

    // DDR5 PHY, per sub-channel
    output logic [NUM_SC-1:0][PHASES-1:0][     CA_W-1:0] phy_ca_o,
    output logic [NUM_SC-1:0][PHASES-1:0][NUM_RANKS-1:0] phy_cs_n_o,
    output logic [NUM_SC-1:0][ BEATS-1:0]                phy_wr_en_o,
    output logic [NUM_SC-1:0][ BEATS-1:0][   BEAT_W-1:0] phy_wr_data_o,
    output logic [NUM_SC-1:0][ BEATS-1:0]                phy_wr_mask_o,
    output logic [NUM_SC-1:0][ BEATS-1:0]                phy_rd_en_o,
    input  logic [NUM_SC-1:0][ BEATS-1:0]                phy_rd_valid_i,
    input  logic [NUM_SC-1:0][ BEATS-1:0][   BEAT_W-1:0] phy_rd_data_i,
    output logic                                         dram_reset_n_o,

    // APB
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [          31:0] pwdata_i,
    output logic [          31:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o
);

  // Reset escalation
  logic dp_rst_n;
  logic rst_link_n, rst_mem_n, rst_reg_n;

  assign dp_rst_n = rst_link_ni & rst_mem_ni;

  lmb_rst_sync u_rst_link (
      .clk_i (clk_link_i),
      .rst_ni(dp_rst_n),
      .rst_no(rst_link_n)
  );

  lmb_rst_sync u_rst_mem (
      .clk_i (clk_mem_i),
      .rst_ni(dp_rst_n),
      .rst_no(rst_mem_n)
  );

  lmb_rst_sync u_rst_reg (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .rst_no(rst_reg_n)
  );

  // Settings and status
  mem_cfg_t mem_cfg;
  link_cfg_t link_cfg;
  init_entry_t [INIT_ENTRIES-1:0] init_table;
  logic init_start, init_done, traffic_en, link_enable, sched_idle, link_up;
  link_evt_t link_evt;
  pkt_evt_t pkt_evt;
  id_evt_t drop_evt;
  ecc_count_evt_t ecc_evt;

  // Link to packet decoder and packer
  logic rd_flit_valid, rd_flit_ready, wr_flit_valid, wr_flit_ready;
  logic rsp_flit_valid, rsp_flit_ready;
  class_flit_t rd_flit, wr_flit, rsp_flit;
  flit_t rx_flit, tx_flit;

  // Decoded requests and write data, link side
  logic [RREQ_LANES-1:0] dec_rreq_valid;
  logic dec_rreq_ready;
  dec_req_t [RREQ_LANES-1:0] dec_rreq;
  logic dec_wreq_valid, dec_wreq_ready;
  dec_req_t dec_wreq;
  logic dec_wdat_valid, dec_wdat_ready;
  wdata_entry_t dec_wdat;

  // Memory side of the crossings
  logic adm_rreq_valid, adm_rreq_ready, adm_wreq_valid, adm_wreq_ready;
  dec_req_t adm_rreq, adm_wreq;
  logic mem_wdat_valid, mem_wdat_ready;
  wdata_entry_t mem_wdat;

  // Admission to queues, scheduler and buffers
  logic [NUM_SC-1:0] rdq_push_valid, rdq_push_ready, wrq_push_valid, wrq_push_ready;
  rdq_entry_t [NUM_SC-1:0] rdq_push;
  wrq_entry_t [NUM_SC-1:0] wrq_push;
  logic [NUM_SLOTS-1:0][SECTORS-1:0] slot_mask;
  logic [NUM_SLOTS-1:0] slot_ready, slot_urgent;
  logic [NUM_SC-1:0] slot_starved;
  logic fill_valid, fill_ready, fwd_valid, fwd_ready;
  fill_t fill;
  fwd_t  fwd;
  slot_evt_t fill_done, fwd_done;
  slot_evt_t [NUM_SC-1:0] slot_read_done;
  logic tag_info_valid;
  tag_info_t tag_info;
  logic cpl_valid, cpl_ready;
  cpl_t cpl;
  tag_evt_t tag_free;

  // Scheduling
  lmb_sched_pkg::q2s_t [NUM_SC-1:0] q2s;
  lmb_sched_pkg::s2q_t [NUM_SC-1:0] s2q;
  timing_ok_pair_t [NUM_SC-1:0] timing_ok, timing_ahead;
  cmd_pair_t [NUM_SC-1:0] cmd;

  // Rank maintenance, rank state and patrol scrub
  maint_req_t [NUM_SC-1:0] maint;
  sched_stat_t [NUM_SC-1:0] sched_stat;
  logic setup;
  rank_stat_t rank_stat;
  logic [NUM_SC-1:0][NUM_RANKS-1:0] rank_2x;
  logic scrub_valid, scrub_ready;
  scrub_req_t scrub_req;
  scrub_done_t scrub_done;
  logic scrub_hold;
  logic scrub_data_valid;
  logic [WDATA_ENTRY_W-1:0] scrub_data;
  ecc_evt_t scrub_evt;

  // Data paths
  logic fwd_data_valid, fwd_data_ready;
  rd_sector_t fwd_data;
  logic [NUM_SC-1:0] wr_sector_valid;
  wr_sector_t [NUM_SC-1:0] wr_sector;
  rd_beats_t [NUM_SC-1:0] rd_beats;

  assign rx_flit   = flit_t'(rx_flit_i);
  assign tx_flit_o = tx_flit;
  assign link_up_o = link_up;

  lmb_link u_link (
      .clk_i      (clk_link_i),
      .rst_ni     (rst_link_n),
      .cfg_i      (link_cfg),
      .mem_ready_i(link_enable),
      .link_up_o  (link_up),
      .rx_valid_i (rx_valid_i),
      .rx_ready_o (rx_ready_o),
      .rx_flit_i  (rx_flit),
      .tx_valid_o (tx_valid_o),
      .tx_ready_i (tx_ready_i),
      .tx_flit_o  (tx_flit),
      .rd_valid_o (rd_flit_valid),
      .rd_ready_i (rd_flit_ready),
      .rd_flit_o  (rd_flit),
      .wr_valid_o (wr_flit_valid),
      .wr_ready_i (wr_flit_ready),
      .wr_flit_o  (wr_flit),
      .rsp_valid_i(rsp_flit_valid),
      .rsp_ready_o(rsp_flit_ready),
      .rsp_flit_i (rsp_flit),
      .evt_o      (link_evt)
  );

  lmb_pktdec u_pktdec (
      .clk_i       (clk_link_i),
      .rst_ni      (rst_link_n),
      .cfg_i       (link_cfg),
      .link_up_i   (link_up),
      .rd_valid_i  (rd_flit_valid),
      .rd_ready_o  (rd_flit_ready),
      .rd_flit_i   (rd_flit),
      .wr_valid_i  (wr_flit_valid),
      .wr_ready_o  (wr_flit_ready),
      .wr_flit_i   (wr_flit),
      .rreq_valid_o(dec_rreq_valid),
      .rreq_ready_i(dec_rreq_ready),
      .rreq_o      (dec_rreq),
      .wreq_valid_o(dec_wreq_valid),
      .wreq_ready_i(dec_wreq_ready),
      .wreq_o      (dec_wreq),
      .wdat_valid_o(dec_wdat_valid),
      .wdat_ready_i(dec_wdat_ready),
      .wdat_o      (dec_wdat),
      .evt_o       (pkt_evt)
  );

  lmb_queues u_queues (
      .clk_link_i      (clk_link_i),
      .rst_link_ni     (rst_link_n),
      .clk_mem_i       (clk_mem_i),
      .rst_mem_ni      (rst_mem_n),
      .rreq_valid_i    (dec_rreq_valid),
      .rreq_ready_o    (dec_rreq_ready),
      .rreq_i          (dec_rreq),
      .wreq_valid_i    (dec_wreq_valid),
      .wreq_ready_o    (dec_wreq_ready),
      .wreq_i          (dec_wreq),
      .wdat_valid_i    (dec_wdat_valid),
      .wdat_ready_o    (dec_wdat_ready),
      .wdat_i          (dec_wdat),
      .rreq_valid_o    (adm_rreq_valid),
      .rreq_ready_i    (adm_rreq_ready),
      .rreq_o          (adm_rreq),
      .wreq_valid_o    (adm_wreq_valid),
      .wreq_ready_i    (adm_wreq_ready),
      .wreq_o          (adm_wreq),
      .wdat_valid_o    (mem_wdat_valid),
      .wdat_ready_i    (mem_wdat_ready),
      .wdat_o          (mem_wdat),
      .rdq_push_valid_i(rdq_push_valid),
      .rdq_push_ready_o(rdq_push_ready),
      .rdq_push_i      (rdq_push),
      .wrq_push_valid_i(wrq_push_valid),
      .wrq_push_ready_o(wrq_push_ready),
      .wrq_push_i      (wrq_push),
      .cmd_i           (cmd),
      .q2s_o           (q2s),
      .s2q_i           (s2q)
  );

  lmb_admit u_admit (
      .clk_i           (clk_mem_i),
      .rst_ni          (rst_mem_n),
      .cfg_i           (mem_cfg),
      .rank_stat_i     (rank_stat),
      .traffic_en_i    (traffic_en),
      .scrub_valid_i   (scrub_valid),
      .scrub_ready_o   (scrub_ready),
      .scrub_req_i     (scrub_req),
      .scrub_done_i    (scrub_done),
      .scrub_hold_o    (scrub_hold),
      .rreq_valid_i    (adm_rreq_valid),
      .rreq_ready_o    (adm_rreq_ready),
      .rreq_i          (adm_rreq),
      .wreq_valid_i    (adm_wreq_valid),
      .wreq_ready_o    (adm_wreq_ready),
      .wreq_i          (adm_wreq),
      .rdq_push_valid_o(rdq_push_valid),
      .rdq_push_ready_i(rdq_push_ready),
      .rdq_push_o      (rdq_push),
      .wrq_push_valid_o(wrq_push_valid),
      .wrq_push_ready_i(wrq_push_ready),
      .wrq_push_o      (wrq_push),
      .slot_mask_o     (slot_mask),
      .slot_ready_o    (slot_ready),
      .slot_urgent_o   (slot_urgent),
      .slot_starved_o  (slot_starved),
      .cmd_i           (cmd),
      .fill_valid_o    (fill_valid),
      .fill_ready_i    (fill_ready),
      .fill_o          (fill),
      .fill_done_i     (fill_done),
      .fwd_valid_o     (fwd_valid),
      .fwd_ready_i     (fwd_ready),
      .fwd_o           (fwd),
      .fwd_done_i      (fwd_done),
      .slot_read_done_i(slot_read_done),
      .tag_info_valid_o(tag_info_valid),
      .tag_info_o      (tag_info),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready),
      .cpl_o           (cpl),
      .tag_free_i      (tag_free),
      .drop_evt_o      (drop_evt)
  );

  lmb_sched u_sched (
      .clk_i         (clk_mem_i),
      .rst_ni        (rst_mem_n),
      .cfg_i         (mem_cfg),
      .traffic_en_i  (traffic_en),
      .setup_i       (setup),
      .q2s_i         (q2s),
      .s2q_o         (s2q),
      .slot_mask_i   (slot_mask),
      .slot_ready_i  (slot_ready),
      .slot_urgent_i (slot_urgent),
      .slot_starved_i(slot_starved),
      .scrub_hold_i  (scrub_hold),
      .timing_ok_i   (timing_ok),
      .timing_ahead_i(timing_ahead),
      .maint_i       (maint),
      .stat_o        (sched_stat),
      .cmd_o         (cmd),
      .idle_o        (sched_idle)
  );

  lmb_timing u_timing (
      .clk_i     (clk_mem_i),
      .rst_ni    (rst_mem_n),
      .cfg_i     (mem_cfg),
      .rank_2x_i (rank_2x),
      .cmd_i     (cmd),
      .ok_o      (timing_ok),
      .ok_ahead_o(timing_ahead)
  );

  lmb_refresh u_refresh (
      .clk_i        (clk_mem_i),
      .rst_ni       (rst_mem_n),
      .cfg_i        (mem_cfg),
      .traffic_en_i (traffic_en),
      .setup_i      (setup),
      .stat_i       (sched_stat),
      .timing_ok_i  (timing_ok),
      .cmd_i        (cmd),
      .maint_o      (maint),
      .rank_stat_o  (rank_stat),
      .rank_2x_o    (rank_2x),
      .scrub_valid_o(scrub_valid),
      .scrub_ready_i(scrub_ready),
      .scrub_o      (scrub_req)
  );

  lmb_wdata u_wdata (
      .clk_i             (clk_mem_i),
      .rst_ni            (rst_mem_n),
      .cfg_i             (mem_cfg),
      .wdat_valid_i      (mem_wdat_valid),
      .wdat_ready_o      (mem_wdat_ready),
      .wdat_i            (mem_wdat),
      .fill_valid_i      (fill_valid),
      .fill_ready_o      (fill_ready),
      .fill_i            (fill),
      .fill_done_o       (fill_done),
      .scrub_data_valid_i(scrub_data_valid),
      .scrub_data_i      (scrub_data),
      .fwd_valid_i       (fwd_valid),
      .fwd_ready_o       (fwd_ready),
      .fwd_i             (fwd),
      .fwd_done_o        (fwd_done),
      .fwd_data_valid_o  (fwd_data_valid),
      .fwd_data_ready_i  (fwd_data_ready),
      .fwd_data_o        (fwd_data),
      .cmd_i             (cmd),
      .wr_valid_o        (wr_sector_valid),
      .wr_data_o         (wr_sector),
      .slot_read_done_o  (slot_read_done)
  );

  lmb_rdret u_rdret (
      .clk_mem_i         (clk_mem_i),
      .rst_mem_ni        (rst_mem_n),
      .clk_link_i        (clk_link_i),
      .rst_link_ni       (rst_link_n),
      .cfg_i             (mem_cfg),
      .link_cfg_i        (link_cfg),
      .cmd_i             (cmd),
      .rd_beats_i        (rd_beats),
      .fwd_data_valid_i  (fwd_data_valid),
      .fwd_data_ready_o  (fwd_data_ready),
      .fwd_data_i        (fwd_data),
      .tag_info_valid_i  (tag_info_valid),
      .tag_info_i        (tag_info),
      .cpl_valid_i       (cpl_valid),
      .cpl_ready_o       (cpl_ready),
      .cpl_i             (cpl),
      .tag_free_o        (tag_free),
      .ecc_evt_o         (ecc_evt),
      .scrub_done_o      (scrub_done),
      .scrub_evt_o       (scrub_evt),
      .scrub_data_valid_o(scrub_data_valid),
      .scrub_data_o      (scrub_data),
      .rsp_valid_o       (rsp_flit_valid),
      .rsp_ready_i       (rsp_flit_ready),
      .rsp_flit_o        (rsp_flit)
  );

  lmb_phyif u_phyif (
      .clk_i         (clk_mem_i),
      .rst_ni        (rst_mem_n),
      .cfg_i         (mem_cfg),
      .init_table_i  (init_table),
      .init_start_i  (init_start),
      .init_done_o   (init_done),
      .cmd_i         (cmd),
      .wr_valid_i    (wr_sector_valid),
      .wr_data_i     (wr_sector),
      .rd_beats_o    (rd_beats),
      .phy_ca_o      (phy_ca_o),
      .phy_cs_n_o    (phy_cs_n_o),
      .phy_wr_en_o   (phy_wr_en_o),
      .phy_wr_data_o (phy_wr_data_o),
      .phy_wr_mask_o (phy_wr_mask_o),
      .phy_rd_en_o   (phy_rd_en_o),
      .phy_rd_valid_i(phy_rd_valid_i),
      .phy_rd_data_i (phy_rd_data_i),
      .dram_reset_n_o(dram_reset_n_o)
  );

  lmb_cfg u_cfg (
      .pclk_i       (pclk_i),
      .presetn_i    (rst_reg_n),
      .clk_mem_i    (clk_mem_i),
      .rst_mem_ni   (rst_mem_n),
      .clk_link_i   (clk_link_i),
      .rst_link_ni  (rst_link_n),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .irq_o        (irq_o),
      .mem_cfg_o    (mem_cfg),
      .link_cfg_o   (link_cfg),
      .init_table_o (init_table),
      .init_start_o (init_start),
      .init_done_i  (init_done),
      .setup_o      (setup),
      .rank_stat_i  (rank_stat),
      .traffic_en_o (traffic_en),
      .link_enable_o(link_enable),
      .sched_idle_i (sched_idle),
      .link_up_i    (link_up),
      .link_evt_i   (link_evt),
      .pkt_evt_i    (pkt_evt),
      .drop_evt_i   (drop_evt),
      .ecc_evt_i    (ecc_evt),
      .scrub_evt_i  (scrub_evt)
  );


  `LMB_ASSERT(a_no_rx_ready_in_reset, !rst_link_n |-> !rx_ready_o, clk_link_i, 1'b1)
  `LMB_ASSERT(a_no_tx_valid_in_reset, !rst_link_n |-> !tx_valid_o, clk_link_i, 1'b1)

endmodule
