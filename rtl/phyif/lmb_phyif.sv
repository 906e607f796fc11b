// PHY interface. Commands from the scheduler, or from the initialization
// sequencer before traffic starts, are encoded onto CA and chip select per
// tCK phase. Write data and read enables are placed on the beats given by
// CWL and CL after each column command, and returned read beats are
// registered on their way to read capture.
`include "lmb_assert.svh"

module lmb_phyif
  import lmb_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Only the latencies and T_MRD are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_cfg_t                                                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  init_entry_t [INIT_ENTRIES-1:0]                            init_table_i,
    input  logic                                                      init_start_i,
    output logic                                                      init_done_o,
    input  cmd_pair_t   [      NUM_SC-1:0]                            cmd_i,
    input  logic        [      NUM_SC-1:0]                            wr_valid_i,
    input  wr_sector_t  [      NUM_SC-1:0]                            wr_data_i,
    output rd_beats_t   [      NUM_SC-1:0]                            rd_beats_o,
    output logic        [      NUM_SC-1:0][PHASES-1:0][     CA_W-1:0] phy_ca_o,
    output logic        [      NUM_SC-1:0][PHASES-1:0][NUM_RANKS-1:0] phy_cs_n_o,
    output logic        [      NUM_SC-1:0][ BEATS-1:0]                phy_wr_en_o,
    output logic        [      NUM_SC-1:0][ BEATS-1:0][   BEAT_W-1:0] phy_wr_data_o,
    output logic        [      NUM_SC-1:0][ BEATS-1:0]                phy_wr_mask_o,
    output logic        [      NUM_SC-1:0][ BEATS-1:0]                phy_rd_en_o,
    input  logic        [      NUM_SC-1:0][ BEATS-1:0]                phy_rd_valid_i,
    input  logic        [      NUM_SC-1:0][ BEATS-1:0][   BEAT_W-1:0] phy_rd_data_i,
    output logic                                                      dram_reset_n_o
);

  cmd_pair_t [NUM_SC-1:0] init_cmd, bus_cmd;

  lmb_phyif_init u_init (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .table_i       (init_table_i),
      .t_mrd_i       (cfg_i.sc[0].timing.t_mrd),
      .start_i       (init_start_i),
      .done_o        (init_done_o),
      .cmd_o         (init_cmd),
      .dram_reset_n_o(dram_reset_n_o)
  );

  // The scheduler stays quiet until initialization is done
  assign bus_cmd = init_done_o ? cmd_i : init_cmd;

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    lmb_phyif_ca u_ca (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .cmd_i (bus_cmd[sc]),
        .ca_o  (phy_ca_o[sc]),
        .cs_n_o(phy_cs_n_o[sc])
    );

    lmb_phyif_beats u_beats (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .cl_i      (cfg_i.cl),
        .cwl_i     (cfg_i.cwl),
        .cmd_i     (bus_cmd[sc]),
        .wr_valid_i(wr_valid_i[sc]),
        .wr_data_i (wr_data_i[sc]),
        .wr_en_o   (phy_wr_en_o[sc]),
        .wr_data_o (phy_wr_data_o[sc]),
        .wr_mask_o (phy_wr_mask_o[sc]),
        .rd_en_o   (phy_rd_en_o[sc])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_beats_o[sc] <= '0;
      end else begin
        rd_beats_o[sc].valid <= phy_rd_valid_i[sc];
        rd_beats_o[sc].beats <= phy_rd_data_i[sc];
      end
    end
  end

  `LMB_ASSERT(a_no_traffic_before_init, !init_done_o |-> (cmd_i == '0), clk_i, rst_ni)
  `LMB_ASSERT(
      a_latency_range,
      init_done_o |-> (cfg_i.cl <= 8'(CL_MAX) && cfg_i.cwl >= 8'(CWL_MIN) && cfg_i.cwl <= 8'(CWL_MAX)),
      clk_i, rst_ni)

endmodule
