// Memory-side check of patrol scrub bursts
//
// A scrub burst never goes to reassembly. When it has corrected beats and no uncorrectable one,
// its 64 corrected bytes go to the scrub buffer of the write buffer and admission is told to
// write them back. A burst with an uncorrectable beat is only reported, because re-encoding it
// would give wrong data a valid check byte.
`include "lmb_assert.svh"

module lmb_rdret_scrub
  import lmb_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NUM_SC-1:0] burst_valid_i,
    input logic [NUM_SC-1:0] burst_two_i,
    input logic [NUM_SC-1:0] burst_ce_i,
    input logic [NUM_SC-1:0] burst_ue_i,
    input dram_addr_t [NUM_SC-1:0] burst_daddr_i,
    input logic [NUM_SC-1:0][1:0][SECTOR_W-1:0] burst_data_i,

    output scrub_done_t done_o,
    output ecc_evt_t evt_o,
    output logic data_valid_o,
    output logic [WDATA_ENTRY_W-1:0] data_o
);

  // One scrub is in flight, so at most one sub-channel returns a scrub burst
  logic sc;
  logic any, ce, ue;

  if (NUM_SC > 1) begin : g_pick
    assign sc = burst_valid_i[1];
  end else begin : g_single
    assign sc = 1'b0;
  end

  assign any = |burst_valid_i;
  assign ue  = burst_ue_i[sc];
  assign ce  = burst_ce_i[sc] && !ue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o       <= '0;
      evt_o        <= '0;
      data_valid_o <= 1'b0;
    end else begin
      done_o.valid <= any;
      done_o.ce    <= any && ce;
      done_o.ue    <= any && ue;
      evt_o.ce     <= any && ce;
      evt_o.ue     <= any && ue;
      evt_o.daddr  <= burst_daddr_i[sc];
      data_valid_o <= any && ce;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any && ce) data_o <= burst_data_i[sc];
  end

  `LMB_ASSERT_ONEHOT0(a_one_scrub, burst_valid_i, clk_i, rst_ni)
  `LMB_ASSERT(a_scrub_bl16, any |-> burst_two_i[sc], clk_i, rst_ni)

endmodule
