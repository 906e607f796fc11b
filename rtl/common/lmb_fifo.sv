// Flop FIFO, one clock, valid/ready on both sides
`include "lmb_assert.svh"

module lmb_fifo #(
    parameter  int unsigned WIDTH          = 8,
    parameter  int unsigned DEPTH          = 4,
    parameter  bit          POP_MAKES_ROOM = 1'b0,
    localparam int unsigned CNT_W          = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o,
    output logic [CNT_W-1:0] count_o
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [PTR_W-1:0] wr_ptr_q, rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic push, pop, full;

  assign full = (count_q == CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;
  assign pop = out_valid_o && out_ready_i;

  // A full FIFO that pops may take a push in the same cycle. The push is then
  // not gated, so that it waits on nothing of the read side, and a writer that
  // pushes without room is caught by the overflow check only.
  if (POP_MAKES_ROOM) begin : g_pop_makes_room
    assign in_ready_o = !full || pop;
    assign push = in_valid_i;
  end else begin : g_full_refuses
    assign in_ready_o = !full;
    assign push = in_valid_i && in_ready_o;
  end

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Storage needs no reset, occupancy guards every read
  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_ptr_q] <= in_data_i;
  end

  `LMB_ASSERT(a_no_overflow, in_valid_i |-> (in_ready_o || !push), clk_i, rst_ni)
  `LMB_ASSERT(a_count_range, count_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  `LMB_ASSERT_STABLE(a_out_stable, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)

endmodule
