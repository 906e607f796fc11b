// Link-side reassembly of read data. Each cycle we take the burst at the
// head of each sub-channel lane and the forwarded sector whose sector banks
// do not overlap, and write them by tag into eight sector banks. Each tag
// counts its sectors against the size from its tag record, in either
// arrival order, and a complete tag is offered to the packer by a rotating
// pick over all 128 tags. The picked tag's count and record are cleared one
// cycle after the pick, from the registered tag.
`include "lmb_assert.svh"

module lmb_rdret_reasm
  import lmb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // DRAM bursts of one or two sectors, one lane per sub-channel
    input  logic [NUM_SC-1:0]                           lane_valid_i,
    output logic [NUM_SC-1:0]                           lane_ready_o,
    input  logic [NUM_SC-1:0][ TAG_W-1:0]               lane_tag_i,
    input  logic [NUM_SC-1:0][SECT_W-1:0]               lane_sect_i,
    input  logic [NUM_SC-1:0]                           lane_two_i,
    input  logic [NUM_SC-1:0]                           lane_poison_i,
    input  logic [NUM_SC-1:0][       1:0][SECTOR_W-1:0] lane_data_i,

    input  logic       fwd_valid_i,
    output logic       fwd_ready_o,
    input  rd_sector_t fwd_i,

    input logic      info_valid_i,
    input tag_info_t info_i,

    // Complete reads towards the packer
    output logic              done_valid_o,
    input  logic              done_ready_i,
    output logic [ TAG_W-1:0] done_tag_o,
    output logic [  ID_W-1:0] done_id_o,
    output logic [SECT_W-1:0] done_sect_o,
    output logic [SIZE_W-1:0] done_size_m1_o,
    output logic              done_poison_o,

    // Read ports of the sector banks
    input  logic [SECTORS-1:0]               re_i,
    input  logic [SECTORS-1:0][   TAG_W-1:0] raddr_i,
    output logic [SECTORS-1:0][SECTOR_W-1:0] rdata_o
);

  localparam int unsigned CNT_W = 4;

  // Take the lanes whose banks do not overlap, the lane that lost last time first
  logic [NUM_SC-1:0][SECTORS-1:0] lane_banks;
  logic [SECTORS-1:0] fwd_banks, taken;

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      lane_banks[sc] = '0;
      lane_banks[sc][lane_sect_i[sc]] = lane_valid_i[sc];
      lane_banks[sc][lane_sect_i[sc]+1'b1] = lane_valid_i[sc] && lane_two_i[sc];
    end
    fwd_banks = '0;
    fwd_banks[fwd_i.sect] = fwd_valid_i;
  end

  always_comb begin
    taken = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (lane_ready_o[sc]) taken |= lane_banks[sc];
    end
    fwd_ready_o = fwd_valid_i && !(|(taken & fwd_banks));
  end

  if (NUM_SC == 1) begin : g_one_lane
    assign lane_ready_o = lane_valid_i;
  end else begin : g_two_lanes
    logic turn_q;
    logic first;

    always_comb begin
      first = turn_q;
      lane_ready_o = '0;
      lane_ready_o[first] = lane_valid_i[first];
      lane_ready_o[!first] = lane_valid_i[!first] &&
          !(lane_valid_i[first] && |(lane_banks[first] & lane_banks[!first]));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) turn_q <= 1'b0;
      else if (lane_valid_i[turn_q] && lane_valid_i[!turn_q] && !lane_ready_o[!turn_q])
        turn_q <= !turn_q;
    end

    `LMB_ASSERT(a_lane_banks_disjoint,
                !(lane_ready_o[0] && lane_ready_o[1] && |(lane_banks[0] & lane_banks[1])), clk_i,
                rst_ni)
  end

  // Sector banks
  for (genvar b = 0; b < SECTORS; b++) begin : g_bank
    logic we;
    logic [TAG_W-1:0] waddr;
    logic [SECTOR_W-1:0] wdata;

    always_comb begin
      we = 1'b0;
      waddr = fwd_i.tag;
      wdata = fwd_i.data;
      if (fwd_ready_o && fwd_i.sect == SECT_W'(b)) we = 1'b1;
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (lane_ready_o[sc] && lane_banks[sc][b]) begin
          we = 1'b1;
          waddr = lane_tag_i[sc];
          wdata = lane_data_i[sc][lane_sect_i[sc]!=SECT_W'(b)];
        end
      end
    end

    lmb_ram_1r1w #(
        .DEPTH(NUM_TAGS),
        .WIDTH(SECTOR_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re_i[b]),
        .raddr_i(raddr_i[b]),
        .rdata_o(rdata_o[b])
    );
  end

  // Tag records and sector counts
  logic [NUM_TAGS-1:0] info_q, poison_q, complete_q;
  logic [NUM_TAGS-1:0][CNT_W-1:0] count_q;
  logic [NUM_TAGS-1:0][ID_W-1:0] id_q;
  logic [NUM_TAGS-1:0][SECT_W-1:0] sect_q;
  logic [NUM_TAGS-1:0][SIZE_W-1:0] size_q;

  logic pick_valid_q;
  logic [TAG_W-1:0] pick_tag_q;
  logic [TAG_W-1:0] rotate_q;
  logic pick_take;
  logic [TAG_W-1:0] pick_tag;
  logic pick_found;
  logic done_take;
  logic clear_q;
  logic [NUM_TAGS-1:0] candidate;

  assign done_take = done_valid_o && done_ready_i;
  assign pick_take = pick_found && (!pick_valid_q || done_take);

  logic [NUM_TAGS-1:0] info_d, poison_d, complete_d, lane_hit;
  logic [NUM_TAGS-1:0][CNT_W-1:0] count_d;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic hit_fwd, clear, record, lane_poison;
      logic [SIZE_W-1:0] size;
      logic [ CNT_W-1:0] count;
      count = count_q[t];
      lane_hit[t] = 1'b0;
      lane_poison = 1'b0;
      for (int sc = 0; sc < NUM_SC; sc++) begin
        logic hit;
        hit   = lane_ready_o[sc] && (lane_tag_i[sc] == TAG_W'(t));
        count = count + (hit ? (lane_two_i[sc] ? 4'd2 : 4'd1) : 4'd0);
        lane_hit[t] |= hit;
        lane_poison |= hit && lane_poison_i[sc];
      end
      hit_fwd = fwd_ready_o && (fwd_i.tag == TAG_W'(t));
      clear = clear_q && (pick_tag_q == TAG_W'(t));
      record = info_valid_i && (info_i.tag == TAG_W'(t));
      size = record ? info_i.size_m1 : size_q[t];
      count_d[t] = clear ? '0 : count + CNT_W'(hit_fwd);
      info_d[t] = !clear && (info_q[t] || record);
      complete_d[t] = info_d[t] && (count_d[t] == ({1'b0, size} + 1'b1));
      if (lane_poison) poison_d[t] = 1'b1;
      else if (done_take && pick_tag_q == TAG_W'(t)) poison_d[t] = 1'b0;
      else poison_d[t] = poison_q[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q     <= '0;
      poison_q   <= '0;
      complete_q <= '0;
      count_q    <= '0;
    end else begin
      info_q     <= info_d;
      poison_q   <= poison_d;
      complete_q <= complete_d;
      count_q    <= count_d;
    end
  end

  // Records need no reset, a tag is read only after its record is written
  always_ff @(posedge clk_i) begin
    if (info_valid_i) begin
      id_q[info_i.tag]   <= info_i.id;
      sect_q[info_i.tag] <= info_i.sect;
      size_q[info_i.tag] <= info_i.size_m1;
    end
  end

  // A tag picked last cycle still shows complete until its clear lands, so we
  // leave it out of this cycle's pick. This keeps the pick tree out of the
  // count and complete update of every tag.
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      candidate[t] = complete_q[t] && !(clear_q && pick_tag_q == TAG_W'(t));
    end
  end

  // Lowest set bit, as a tree of two-way picks. A loop that lets the last hit win maps
  // to a chain through all 128 tags.
  function automatic logic [TAG_W:0] lowest_set(input logic [NUM_TAGS-1:0] bits);
    logic [TAG_W:0][NUM_TAGS-1:0] found;
    logic [TAG_W:0][NUM_TAGS-1:0][TAG_W-1:0] index;
    found = '0;
    index = '0;
    found[0] = bits;
    for (int level = 0; level < TAG_W; level++) begin
      for (int node = 0; node < (NUM_TAGS >> (level + 1)); node++) begin
        found[level+1][node] = found[level][2*node] || found[level][2*node+1];
        index[level+1][node] = found[level][2*node] ? index[level][2*node] :
            (index[level][2*node+1] | TAG_W'(1 << level));
      end
    end
    return {found[TAG_W][0], index[TAG_W][0]};
  endfunction

  // Rotating pick: the first complete tag at or above the pointer, else the first overall
  always_comb begin
    logic [NUM_TAGS-1:0] upper;
    logic upper_found;
    logic [TAG_W-1:0] upper_tag, any_tag;
    for (int t = 0; t < NUM_TAGS; t++) upper[t] = candidate[t] && (TAG_W'(t) >= rotate_q);
    {upper_found, upper_tag} = lowest_set(upper);
    {pick_found, any_tag} = lowest_set(candidate);
    pick_tag = upper_found ? upper_tag : any_tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_tag_q   <= '0;
      rotate_q     <= '0;
      clear_q      <= 1'b0;
    end else begin
      clear_q <= pick_take;
      if (pick_take) begin
        pick_valid_q <= 1'b1;
        pick_tag_q   <= pick_tag;
        rotate_q     <= pick_tag + 1'b1;
      end else if (done_take) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  assign done_valid_o   = pick_valid_q;
  assign done_tag_o     = pick_tag_q;
  assign done_id_o      = id_q[pick_tag_q];
  assign done_sect_o    = sect_q[pick_tag_q];
  assign done_size_m1_o = size_q[pick_tag_q];
  assign done_poison_o  = poison_q[pick_tag_q];

  // Checks
  `LMB_ASSERT_STABLE(a_done_stable, done_valid_o, done_ready_i, {
                     done_tag_o, done_id_o, done_sect_o, done_size_m1_o, done_poison_o}, clk_i,
                     rst_ni)
  `LMB_ASSERT(a_one_lane_moves, |lane_valid_i |-> |lane_ready_o, clk_i, rst_ni)
  `LMB_ASSERT(a_fwd_clean, fwd_valid_i |-> !fwd_i.poison, clk_i, rst_ni)
  `LMB_ASSERT(a_pick_fresh, (pick_take && pick_valid_q) |-> (pick_tag != pick_tag_q), clk_i, rst_ni)

  `LMB_COVER(c_data_before_record,
             (lane_ready_o[0] && !info_q[lane_tag_i[0]]) || (fwd_ready_o && !info_q[fwd_i.tag]),
             clk_i, rst_ni)

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag_check
    `LMB_ASSERT(a_count_bound, info_q[t] |-> (count_q[t] <= {1'b0, size_q[t]} + 1'b1), clk_i,
                rst_ni)
    `LMB_ASSERT(a_count_max, count_q[t] <= CNT_W'(SECTORS), clk_i, rst_ni)
    `LMB_ASSERT(a_info_once, (info_valid_i && info_i.tag == TAG_W'(t)) |-> !info_q[t], clk_i,
                rst_ni)
    `LMB_ASSERT(a_no_sector_when_picked,
                (pick_valid_q && pick_tag_q == TAG_W'(t)) |->
                !(lane_hit[t] || (fwd_ready_o && fwd_i.tag == TAG_W'(t))),
                clk_i, rst_ni)
  end

endmodule
