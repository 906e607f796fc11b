// Beat placement for one sub-channel. Every column command marks its data
// beats in a timeline of future memory cycles, counted from the command's own
// cycle at the programmed latency. Read commands only raise read enables.
// Write commands also pull their encoded sectors, which lmb_wdata delivers in
// command order ahead of time, out of a beat queue onto the marked beats in
// order. The oldest sectors of the queue wait in registers, of which only the
// first two feed the marked beats, and the rest in a RAM.
`include "lmb_assert.svh"

module lmb_phyif_beats
  import lmb_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic       [      7:0]             cl_i,
    input  logic       [      7:0]             cwl_i,
    input  cmd_pair_t                          cmd_i,
    input  logic                               wr_valid_i,
    input  wr_sector_t                         wr_data_i,
    output logic       [BEATS-1:0]             wr_en_o,
    output logic       [BEATS-1:0][BEAT_W-1:0] wr_data_o,
    output logic       [BEATS-1:0]             wr_mask_o,
    output logic       [BEATS-1:0]             rd_en_o
);

  // Latencies up to 120 tCK reach 32 cycles ahead; keep a few cycles spare
  localparam int unsigned HORIZON = 36;
  localparam int unsigned TL_W = HORIZON * BEATS;
  localparam int unsigned POS_W = $clog2(TL_W);
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS);

  logic [TL_W-1:0] wr_tl_q, rd_tl_q, wr_mark, rd_mark;
  logic [POS_W-1:0] start_beat;
  logic [15:0] burst_ones;
  logic column_is_wr, column_is_rd;
  logic [$clog2(CMD_SLOTS)-1:0] column_slot;
  // Only the burst length of the column command matters here
  /* verilator lint_off UNUSEDSIGNAL */
  dram_cmd_t column_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  // Column command of this cycle
  always_comb begin
    column_is_wr = 1'b0;
    column_is_rd = 1'b0;
    column_slot  = '0;
    for (int slot = CMD_SLOTS - 1; slot >= 0; slot--) begin
      if (cmd_i[slot].cmd == CMD_WR || cmd_i[slot].cmd == CMD_RD) begin
        column_slot  = slot[$clog2(CMD_SLOTS)-1:0];
        column_is_wr = (cmd_i[slot].cmd == CMD_WR);
        column_is_rd = (cmd_i[slot].cmd == CMD_RD);
      end
    end
    column_cmd = cmd_i[column_slot];
  end

  // First beat is 2 * (tCK phase + latency) beats after the start of this cycle
  always_comb begin
    start_beat = POS_W'({column_slot, 2'b00}) + POS_W'({(column_is_wr ? cwl_i : cl_i), 1'b0});
    burst_ones = column_cmd.bc8 ? 16'h00FF : 16'hFFFF;
    wr_mark = '0;
    rd_mark = '0;
    if (column_is_wr) wr_mark = TL_W'(burst_ones) << start_beat;
    if (column_is_rd) rd_mark = TL_W'(burst_ones) << start_beat;
  end

  // Timelines advance one memory cycle per clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_tl_q <= '0;
      rd_tl_q <= '0;
    end else begin
      wr_tl_q <= (wr_tl_q >> BEATS) | (wr_mark >> BEATS);
      rd_tl_q <= (rd_tl_q >> BEATS) | (rd_mark >> BEATS);
    end
  end

  // Beat queue of encoded write sectors
  // A sector waits at most from WR_DATA_EARLIEST cycles after its WR to the
  // cycle of its last beat, which is latest for a WR in tCK phase 2 at
  // CWL_MAX, and at most one sector arrives per cycle (PHY interface, Beat queue).
  localparam int unsigned BEATS_PER_TCK = BEATS / PHASES;
  localparam int unsigned LAST_SLOT_TCK = (CMD_SLOTS - 1) * (PHASES / CMD_SLOTS);
  localparam int unsigned SECTOR_LAST_CYCLE =
      (BEATS_PER_TCK * (LAST_SLOT_TCK + CWL_MAX) + BEATS - 1) / BEATS;
  localparam int unsigned SECTOR_WAIT = SECTOR_LAST_CYCLE - WR_DATA_EARLIEST;

  // A sector on wr_valid_i is in a head register two cycles later, so the last sector that
  // lmb_wdata may send must still make the first beat of a WR at CWL_MIN in tCK phase 0
  localparam int unsigned ARRIVAL_TO_HEAD = 2;
  localparam int unsigned FIRST_BEAT_CYCLE_MIN = (BEATS_PER_TCK * CWL_MIN) / BEATS;
  if (WR_DATA_LEAD + ARRIVAL_TO_HEAD > FIRST_BEAT_CYCLE_MIN) begin : g_bad_lead
    $error("lmb_phyif_beats needs WR_DATA_LEAD + 2 cycles to the first beat at CWL_MIN");
  end
  localparam int unsigned QUEUE_SECTORS = SECTOR_WAIT;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_SECTORS + 1);
  localparam int unsigned WINDOW_SECTORS = 2;
  localparam int unsigned HEAD_SECTORS = WINDOW_SECTORS + 1;
  localparam int unsigned HEAD_CNT_W = $clog2(HEAD_SECTORS + 1);
  // Rows are a power of two above the most the backlog holds, so that the
  // pointers wrap by themselves and a read never meets a write of its row
  localparam int unsigned BACKLOG_ROWS = 1 << $clog2(QUEUE_SECTORS);
  localparam int unsigned BACKLOG_ROW_W = $clog2(BACKLOG_ROWS);
  localparam int unsigned BACKLOG_CNT_W = $clog2(BACKLOG_ROWS + 1);

  // Arriving sectors are registered, then the oldest sit in three head
  // registers, of which the first two are the window, and the rest in the
  // backlog RAM
  wr_sector_t arrival_q;
  logic arrival_valid_q;
  wr_sector_t [HEAD_SECTORS-1:0] head_q, head_d;
  logic [HEAD_CNT_W-1:0] head_count_q, head_left;
  logic [HEAD_CNT_W:0] head_rest, head_held;
  logic read_pending_q;
  logic [BACKLOG_ROW_W-1:0] row_wr_q, row_rd_q;
  logic [BACKLOG_CNT_W-1:0] backlog_count_q;
  logic [$bits(wr_sector_t)-1:0] backlog_rdata;
  logic backlog_read, backlog_write, input_to_head;
  logic [QUEUE_CNT_W-1:0] queue_count;
  logic [HEAD_CNT_W+BEAT_IDX_W-1:0] window_beats;
  logic [BEAT_IDX_W-1:0] beat_ofs_q;
  logic [2*BEATS-1:0][BEAT_W-1:0] window_data;
  logic [2*BEATS-1:0] window_mask;
  logic [BEATS-1:0] wr_now;
  logic [BEAT_IDX_W:0] beats_taken;
  logic [BEAT_IDX_W:0] beat_sum;
  logic sector_done;
  logic [BEATS-1:0][BEAT_W-1:0] wr_data_d;
  logic [BEATS-1:0] wr_mask_d;

  assign wr_now = wr_tl_q[BEATS-1:0];

  always_comb begin
    for (int beat = 0; beat < BEATS; beat++) begin
      window_data[beat] = head_q[0].beats[beat];
      window_data[BEATS+beat] = head_q[1].beats[beat];
      window_mask[beat] = head_q[0].mask[beat];
      window_mask[BEATS+beat] = head_q[1].mask[beat];
    end
  end

  // Marked beats take queued beats in order
  always_comb begin
    logic [BEAT_IDX_W:0] rank;
    rank = '0;
    wr_data_d = '0;
    wr_mask_d = '0;
    for (int beat = 0; beat < BEATS; beat++) begin
      if (wr_now[beat]) begin
        wr_data_d[beat] = window_data[beat_ofs_q+rank];
        wr_mask_d[beat] = window_mask[beat_ofs_q+rank];
        rank = rank + 1'b1;
      end
    end
    beats_taken = rank;
  end

  // A cycle has BEATS beats, so at most one sector is used up per cycle
  assign beat_sum = {1'b0, beat_ofs_q} + beats_taken;
  assign sector_done = beat_sum >= (BEAT_IDX_W + 1)'(BEATS);

  // While the backlog holds sectors, the head registers and the read in
  // flight hold three, so a used-up sector is replaced by a backlog read.
  // The read data joins the head a cycle later, behind the sectors left.
  assign head_left = head_count_q - HEAD_CNT_W'(sector_done);
  assign head_rest = {1'b0, head_left} + (HEAD_CNT_W + 1)'(read_pending_q);
  assign backlog_read = (backlog_count_q != '0) && sector_done;
  assign input_to_head = arrival_valid_q && (backlog_count_q == '0) &&
      (head_rest < (HEAD_CNT_W + 1)'(HEAD_SECTORS));
  assign backlog_write = arrival_valid_q && !input_to_head;

  always_comb begin
    head_d = head_q;
    if (sector_done) begin
      for (int entry = 0; entry < HEAD_SECTORS - 1; entry++) head_d[entry] = head_q[entry+1];
    end
    for (int entry = 0; entry < HEAD_SECTORS; entry++) begin
      if (read_pending_q && head_left == HEAD_CNT_W'(entry)) begin
        head_d[entry] = wr_sector_t'(backlog_rdata);
      end
      if (input_to_head && head_rest == (HEAD_CNT_W + 1)'(entry)) head_d[entry] = arrival_q;
    end
  end

  // At the fastest WR rate a backlog sector joins the head in the very cycle its first beat
  // is placed. That rests on one cycle of read latency, and a register on the read data or
  // on sector_done would need a fourth head register.
  lmb_ram_1r1w #(
      .DEPTH(BACKLOG_ROWS),
      .WIDTH($bits(wr_sector_t))
  ) u_backlog (
      .clk_i  (clk_i),
      .we_i   (backlog_write),
      .waddr_i(row_wr_q),
      .wdata_i(arrival_q),
      .re_i   (backlog_read),
      .raddr_i(row_rd_q),
      .rdata_o(backlog_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_valid_q <= 1'b0;
      head_count_q    <= '0;
      read_pending_q  <= 1'b0;
      row_wr_q        <= '0;
      row_rd_q        <= '0;
      backlog_count_q <= '0;
      beat_ofs_q      <= '0;
    end else begin
      arrival_valid_q <= wr_valid_i;
      head_count_q <= HEAD_CNT_W'(head_rest + (HEAD_CNT_W + 1)'(input_to_head));
      read_pending_q <= backlog_read;
      row_wr_q <= row_wr_q + BACKLOG_ROW_W'(backlog_write);
      row_rd_q <= row_rd_q + BACKLOG_ROW_W'(backlog_read);
      backlog_count_q <= backlog_count_q + BACKLOG_CNT_W'(backlog_write)
          - BACKLOG_CNT_W'(backlog_read);
      beat_ofs_q <= beat_sum[BEAT_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) arrival_q <= wr_data_i;
    head_q <= head_d;
  end

  assign head_held = {1'b0, head_count_q} + (HEAD_CNT_W + 1)'(read_pending_q);
  assign queue_count = QUEUE_CNT_W'(arrival_valid_q) + QUEUE_CNT_W'(head_count_q)
      + QUEUE_CNT_W'(read_pending_q) + QUEUE_CNT_W'(backlog_count_q);
  assign window_beats = (head_count_q >= HEAD_CNT_W'(WINDOW_SECTORS)) ?
      (HEAD_CNT_W + BEAT_IDX_W)'(WINDOW_SECTORS * BEATS) : {head_count_q, BEAT_IDX_W'(0)};

  // PHY outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_o   <= '0;
      wr_data_o <= '0;
      wr_mask_o <= '0;
      rd_en_o   <= '0;
    end else begin
      wr_en_o   <= wr_now;
      wr_data_o <= wr_data_d;
      wr_mask_o <= wr_mask_d;
      rd_en_o   <= rd_tl_q[BEATS-1:0];
    end
  end

  `LMB_ASSERT(
      a_queue_no_overflow,
      wr_valid_i |-> (queue_count - QUEUE_CNT_W'(sector_done) < QUEUE_CNT_W'(QUEUE_SECTORS)),
      clk_i, rst_ni)
  `LMB_ASSERT(a_data_in_time,
              (beats_taken != '0) |-> (window_beats >= (HEAD_CNT_W + BEAT_IDX_W)'(beat_sum)),
              clk_i, rst_ni)
  `LMB_ASSERT(a_head_full_first,
              (backlog_count_q != '0) |-> (head_held == (HEAD_CNT_W + 1)'(HEAD_SECTORS)), clk_i,
              rst_ni)
  `LMB_ASSERT(a_head_room,
              head_rest + (HEAD_CNT_W + 1)'(input_to_head) <= (HEAD_CNT_W + 1)'(HEAD_SECTORS),
              clk_i, rst_ni)
  `LMB_COVER(c_queue_full, queue_count == QUEUE_CNT_W'(QUEUE_SECTORS), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Backlog sector placed in the cycle it joins the head
  logic joined_valid_q;
  logic [HEAD_CNT_W-1:0] joined_entry_q;
  logic joined_placed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joined_valid_q <= 1'b0;
      joined_entry_q <= '0;
    end else begin
      joined_valid_q <= read_pending_q;
      joined_entry_q <= head_left;
    end
  end

  assign joined_placed = joined_valid_q && (beats_taken != '0) &&
      ((HEAD_CNT_W + BEAT_IDX_W)'(beat_sum) > {joined_entry_q, BEAT_IDX_W'(0)});
  `LMB_COVER(c_backlog_just_in_time, joined_placed, clk_i, rst_ni)

  // Latencies stay put while any beat or sector is pending
  logic latency_busy;
  assign latency_busy = (|wr_tl_q) || (|rd_tl_q) || (queue_count != '0);
  `LMB_ASSERT(a_latency_stable, latency_busy |-> ($stable(cl_i) && $stable(cwl_i)), clk_i, rst_ni)
`endif
  `LMB_ASSERT(a_no_wr_overlap, !(|(wr_tl_q & wr_mark)), clk_i, rst_ni)
  `LMB_ASSERT(a_no_rd_overlap, !(|(rd_tl_q & rd_mark)), clk_i, rst_ni)
  `LMB_ASSERT(a_one_column_per_cycle,
              !((cmd_i[0].cmd inside {CMD_RD, CMD_WR}) && (cmd_i[1].cmd inside {CMD_RD, CMD_WR})),
              clk_i, rst_ni)

endmodule
