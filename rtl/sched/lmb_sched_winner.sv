// Stage two of the pick across banks: the candidate that no other candidate outranks
`include "lmb_assert.svh"

module lmb_sched_winner
  import lmb_sched_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [QDEPTH-1:0]             cand_i,
    input  logic [QDEPTH-1:0][QDEPTH-1:0] beaten_i,  // beaten_i[i][j]: entry j outranks entry i
    output logic [QDEPTH-1:0]             pick_o
);

  always_comb begin
    for (int i = 0; i < QDEPTH; i++) begin
      pick_o[i] = cand_i[i] && !(|(cand_i & beaten_i[i]));
    end
  end

  `LMB_ASSERT_ONEHOT0(a_pick_onehot, pick_o, clk_i, rst_ni)
  `LMB_ASSERT(a_pick_found, (cand_i == '0) || (pick_o != '0), clk_i, rst_ni)

endmodule
