// Word aligner of one class stream for the packet decoders
//
// We keep up to three flit payloads in a ring and show the next WIN_WORDS 8-byte
// words of the class stream (eight at full size), from the word pointer onwards, as one
// window. The decoder consumes up to a window of words per cycle, skips the rest of the
// current flit on a fill word, or seeks to the marked head of the current flit after a fault.
`include "lmb_assert.svh"

module lmb_pktdec_align
  import lmb_pkg::*;
#(
    parameter int unsigned WIN_WORDS = 8,
    localparam int unsigned SLOTS = 3,
    localparam int unsigned WORD_W = 64,
    localparam int unsigned PTR_W = 3,
    localparam int unsigned AVAIL_W = $clog2(WIN_WORDS + 1),
    localparam int unsigned SLOT_COUNT_W = 2
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flit_valid_i,
    output logic                                     flit_ready_o,
    input  class_flit_t                              flit_i,
    input  logic        [   AVAIL_W-1:0]             consume_i,
    input  logic                                     skip_i,
    input  logic                                     seek_i,
    input  logic                                     flush_i,
    output logic        [ WIN_WORDS-1:0][WORD_W-1:0] window_o,
    output logic        [   AVAIL_W-1:0]             avail_o,
    output logic                                     flit_present_o,
    output logic        [HEAD_OFS_W-1:0]             head_offset_o
);

  localparam int unsigned RING_WORDS = SLOTS * PAYLOAD_WORDS;
  localparam int unsigned RING_W = $clog2(RING_WORDS);
  localparam int unsigned SLOT_IDX_W = 2;
  localparam int unsigned SUM_W = PTR_W + 2;

  // Flits stay where they were written, so taking words only moves pointers
  class_flit_t [SLOTS-1:0] slot_q;
  logic [SLOT_COUNT_W-1:0] count_q, count_d;
  logic [SLOT_IDX_W-1:0] rd_slot_q, rd_slot_d;
  logic [SLOT_IDX_W-1:0] wr_slot_q, wr_slot_d;
  logic [PTR_W-1:0] ptr_q, ptr_d;
  logic [RING_W-1:0] ring_pos_q, ring_pos_d;

  logic [RING_WORDS-1:0][WORD_W-1:0] ring;
  logic [SUM_W-1:0] ptr_sum;
  logic [SLOT_COUNT_W-1:0] pops;
  logic [AVAIL_W:0] avail_full;
  logic push;

  function automatic logic [SLOT_IDX_W-1:0] slot_step(logic [SLOT_IDX_W-1:0] slot,
                                                      logic [SLOT_COUNT_W-1:0] step);
    logic [SLOT_IDX_W:0] next;
    next = (SLOT_IDX_W + 1)'(slot) + (SLOT_IDX_W + 1)'(step);
    if (next >= (SLOT_IDX_W + 1)'(SLOTS)) next = next - (SLOT_IDX_W + 1)'(SLOTS);
    return SLOT_IDX_W'(next);
  endfunction

  function automatic logic [RING_W-1:0] ring_index(logic [RING_W-1:0] pos, logic [PTR_W:0] offset);
    logic [RING_W:0] next;
    next = (RING_W + 1)'(pos) + (RING_W + 1)'(offset);
    return (next >= (RING_W + 1)'(RING_WORDS)) ? RING_W'(next - (RING_W + 1)'(RING_WORDS)) :
        RING_W'(next);
  endfunction

  // Window
  always_comb begin
    for (int s = 0; s < SLOTS; s++) ring[s*PAYLOAD_WORDS+:PAYLOAD_WORDS] = slot_q[s].data;
    for (int i = 0; i < WIN_WORDS; i++) window_o[i] = ring[ring_index(ring_pos_q, (PTR_W+1)'(i))];
  end

  always_comb begin
    avail_full = '0;
    if (count_q >= SLOT_COUNT_W'(1))
      avail_full = (AVAIL_W + 1)'(PAYLOAD_WORDS) - (AVAIL_W + 1)'(ptr_q);
    if (count_q >= SLOT_COUNT_W'(2)) avail_full = avail_full + (AVAIL_W + 1)'(PAYLOAD_WORDS);
  end

  assign avail_o = (avail_full > (AVAIL_W + 1)'(WIN_WORDS)) ? AVAIL_W'(WIN_WORDS) :
      avail_full[AVAIL_W-1:0];
  assign flit_present_o = (count_q != '0);
  assign head_offset_o = slot_q[rd_slot_q].head_offset;
  assign flit_ready_o = (count_q != SLOT_COUNT_W'(SLOTS));
  assign push = flit_valid_i && flit_ready_o;

  // Pointers
  always_comb begin
    ptr_sum = SUM_W'(ptr_q) + SUM_W'(consume_i);
    pops = '0;
    ptr_d = ptr_q;
    if (skip_i) begin
      pops  = SLOT_COUNT_W'(1);
      ptr_d = '0;
    end else if (seek_i) begin
      ptr_d = head_offset_o;
    end else if (ptr_sum >= SUM_W'(2 * PAYLOAD_WORDS)) begin
      pops  = SLOT_COUNT_W'(2);
      ptr_d = PTR_W'(ptr_sum - SUM_W'(2 * PAYLOAD_WORDS));
    end else if (ptr_sum >= SUM_W'(PAYLOAD_WORDS)) begin
      pops  = SLOT_COUNT_W'(1);
      ptr_d = PTR_W'(ptr_sum - SUM_W'(PAYLOAD_WORDS));
    end else begin
      ptr_d = PTR_W'(ptr_sum);
    end
    rd_slot_d = slot_step(rd_slot_q, pops);
    wr_slot_d = slot_step(wr_slot_q, SLOT_COUNT_W'(push));
    count_d = count_q - pops + SLOT_COUNT_W'(push);
    ring_pos_d = RING_W'(rd_slot_d) * RING_W'(PAYLOAD_WORDS) + RING_W'(ptr_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      rd_slot_q <= '0;
      wr_slot_q <= '0;
      ptr_q <= '0;
      ring_pos_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
      rd_slot_q <= '0;
      wr_slot_q <= '0;
      ptr_q <= '0;
      ring_pos_q <= '0;
    end else begin
      count_q <= count_d;
      rd_slot_q <= rd_slot_d;
      wr_slot_q <= wr_slot_d;
      ptr_q <= ptr_d;
      ring_pos_q <= ring_pos_d;
    end
  end

  // Payload needs no reset, the count guards every use
  always_ff @(posedge clk_i) begin
    if (push) slot_q[wr_slot_q] <= flit_i;
  end

  `LMB_ASSERT(a_consume_avail, consume_i <= avail_o, clk_i, rst_ni)
  `LMB_ASSERT(a_skip_present, (skip_i || seek_i) |-> flit_present_o, clk_i, rst_ni)
  `LMB_ASSERT(a_one_command, $onehot0({skip_i, seek_i, consume_i != '0}), clk_i, rst_ni)
  `LMB_ASSERT(a_seek_marked, seek_i |-> (head_offset_o != HEAD_OFS_NONE), clk_i, rst_ni)
  `LMB_ASSERT(a_ring_pos,
              ring_pos_q == RING_W'(rd_slot_q) * RING_W'(PAYLOAD_WORDS) + RING_W'(ptr_q), clk_i,
              rst_ni)
  `LMB_ASSERT(a_slots_agree, slot_step(rd_slot_q, count_q) == wr_slot_q, clk_i, rst_ni)
  `LMB_ASSERT(a_ptr_range, ptr_q < PTR_W'(PAYLOAD_WORDS), clk_i, rst_ni)
  // The link withdraws an untaken flit when it goes down, which flushes us too
  `LMB_ASSERT(a_flit_stable,
              (flit_valid_i && !flit_ready_o) |=> (flush_i || (flit_valid_i && $stable(flit_i))),
              clk_i, rst_ni)
  `LMB_ASSERT_KNOWN(a_flit_valid_known, flit_valid_i, clk_i, rst_ni)

endmodule
