// Read-class packet decoder
//
// The decode stage walks the read stream in groups of up to four message
// positions per cycle, the first group together with the packet head, so a packet
// of eight reads takes two cycles. The next stage expands the deltas and checks
// each request. Groups then wait in a FIFO until the last group of their packet has
// set its verdict, and leave on the four lanes with the packet error, if any, in
// place of every lane status.
`include "lmb_assert.svh"

module lmb_pktdec_rd
  import lmb_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [    DEST_W-1:0] dest_id_i,
    input  logic                         link_up_i,
    input  logic                         flit_valid_i,
    output logic                         flit_ready_o,
    input  class_flit_t                  flit_i,
    output logic        [RREQ_LANES-1:0] rreq_valid_o,
    input  logic                         rreq_ready_i,
    output dec_req_t    [RREQ_LANES-1:0] rreq_o,
    output logic                         fault_o,
    output logic                         err_rsp_o
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  // Twice the lanes, eight words at full size. A group needs one word more than
  // it has lanes, so a build with fewer lanes gets a shorter window and aligner.
  localparam int unsigned WIN_WORDS = 2 * RREQ_LANES;
  localparam int unsigned WIN_IDX_W = $clog2(WIN_WORDS);
  localparam int unsigned AVAIL_W = $clog2(WIN_WORDS + 1);
  localparam int unsigned BYTE_POS_W = $clog2(WORD_BYTES * WIN_WORDS);
  localparam int unsigned OFFSET_W = $clog2(WORD_BYTES);
  // A group is the lane count times 5, 6 or 8 bytes long, so within its word it
  // starts at a multiple of the lowest set bit of the lane count, byte 0 or 4 at
  // full size and any even byte at two lanes. The offset bits below that are zero.
  localparam int unsigned OFFSET_STEP = RREQ_LANES & ~(RREQ_LANES - 1);
  localparam logic [OFFSET_W-1:0] OFFSET_MASK = OFFSET_W'(~(OFFSET_STEP - 1));
  localparam int unsigned POS_W = COUNT_W + 1;
  localparam int unsigned GROUP_DEPTH = 8;
  localparam int unsigned MSG_FIXED_W = 32;
  localparam int unsigned SUM_W = ADDR_W + 1;
  localparam int unsigned LANE_W = $clog2(RREQ_LANES + 1);
  localparam int unsigned MSG_BYTES_W = POS_W + 4;

  typedef enum logic [2:0] {
    RD_FETCH,
    RD_HEAD,
    RD_BODY,
    RD_SKIP,
    RD_ABORT,
    RD_DISCARD
  } rd_state_e;

  typedef enum logic [1:0] {
    VERDICT_OK,
    VERDICT_DEST,
    VERDICT_FORMAT,
    VERDICT_DROP
  } verdict_e;

  typedef struct packed {
    req_msg_t          msg;
    logic [ADDR_W-1:0] field;
  } lane_raw_t;

  typedef struct packed {
    logic [RREQ_LANES-1:0]      lane_valid;
    lane_raw_t [RREQ_LANES-1:0] lane;
    addr_mode_e                 mode;
    logic [ADDR_W-1:0]          base;
    logic [COUNT_W-1:0]         count_m1;
    logic [LEN_W-1:0]           length;
    logic                       dest_ok;
    logic                       last;
    logic                       aborted;
  } group_raw_t;

  typedef struct packed {
    logic [RREQ_LANES-1:0]     lane_valid;
    dec_req_t [RREQ_LANES-1:0] req;
    logic                      last;
  } group_t;

  localparam int unsigned GROUP_W = $bits(group_t);
  localparam int unsigned VERDICT_W = $bits(verdict_e);

  // Message length in bytes for an address mode
  function automatic logic [3:0] msg_bytes(addr_mode_e mode);
    unique case (mode)
      AMODE_DELTA16: return 4'd6;
      AMODE_DELTA8: return 4'd5;
      default: return 4'd8;
    endcase
  endfunction

  // Byte of the window where lane k starts, for a group that starts at byte start
  function automatic logic [BYTE_POS_W-1:0] lane_start(
      addr_mode_e mode, logic [BYTE_POS_W-1:0] start, logic [LANE_W-1:0] k);
    return start + BYTE_POS_W'(k) * BYTE_POS_W'(msg_bytes(mode));
  endfunction

  // Words of the window that lane k needs, which is also the packet length it needs left
  function automatic logic [AVAIL_W-1:0] lane_words(addr_mode_e mode, logic [BYTE_POS_W-1:0] start,
                                                    logic [LANE_W-1:0] k);
    return AVAIL_W'((lane_start(mode, start, k) + BYTE_POS_W'(msg_bytes(mode)) +
                     BYTE_POS_W'(WORD_BYTES - 1)) >> 3);
  endfunction

  // Whole words taken by a full group
  function automatic logic [AVAIL_W-1:0] group_words(addr_mode_e mode,
                                                     logic [BYTE_POS_W-1:0] start);
    return AVAIL_W'(lane_start(mode, start, LANE_W'(RREQ_LANES)) >> 3);
  endfunction

  // Byte where the next group starts in its word
  function automatic logic [OFFSET_W-1:0] group_offset(addr_mode_e mode,
                                                       logic [BYTE_POS_W-1:0] start);
    return OFFSET_W'(lane_start(mode, start, LANE_W'(RREQ_LANES))) & OFFSET_MASK;
  endfunction

  // The 16 messages of a packet must fit the group FIFO. A full aligner may show
  // only one word more than a flit, which a group after the head needs with as
  // many lanes as a flit has words.
  if (RREQ_LANES < 2 || RREQ_LANES > PAYLOAD_WORDS) begin : g_bad_lanes
    $error("lmb_pktdec_rd supports 2 to 7 read lanes");
  end

  // Aligner
  logic [WIN_WORDS-1:0][WORD_W-1:0] window;
  logic [AVAIL_W-1:0] avail;
  logic [AVAIL_W-1:0] consume;
  logic skip;
  logic seek;
  logic flush;
  logic flit_present;
  logic [HEAD_OFS_W-1:0] head_offset;

  lmb_pktdec_align #(
      .WIN_WORDS(WIN_WORDS)
  ) u_align (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flit_valid_i  (flit_valid_i),
      .flit_ready_o  (flit_ready_o),
      .flit_i        (flit_i),
      .consume_i     (consume),
      .skip_i        (skip),
      .seek_i        (seek),
      .flush_i       (flush),
      .window_o      (window),
      .avail_o       (avail),
      .flit_present_o(flit_present),
      .head_offset_o (head_offset)
  );

  // Decode stage state
  rd_state_e state_q, state_d;
  // Reserved head bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_head_t head_q, head_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_fill_q, head_fill_d;
  logic head_bad_q, head_bad_d;
  logic dest_ok_q, dest_ok_d;
  logic [POS_W-1:0] pos_left_q, pos_left_d;
  logic [LEN_W-1:0] remain_q, remain_d;
  logic [OFFSET_W-1:0] offset_q, offset_d;
  logic fault_q, fault_d;

  group_raw_t raw_q, raw_d;
  logic raw_valid_q, raw_valid_d;

  logic [WIN_WORDS*WORD_W-1:0] window_bits;
  logic in_head;
  logic [BYTE_POS_W-1:0] start;
  logic [LEN_W-1:0] cur_remain;
  logic [POS_W-1:0] cur_pos_left;
  logic [RREQ_LANES-1:0] lane_valid;
  logic [AVAIL_W-1:0] need;
  logic more;
  logic [AVAIL_W-1:0] tail_take;
  logic raw_ready;
  logic group_ready;
  logic [AVAIL_W-1:0] capture_at;
  logic capture;

  assign window_bits = window;

  // The next head is parsed in the cycle that ends the packet before it, so a
  // group decision never waits for a head word taken from the window.
  always_comb begin
    head_d = head_q;
    head_fill_d = head_fill_q;
    head_bad_d = head_bad_q;
    dest_ok_d = dest_ok_q;
    if (capture) begin
      head_d = pkt_head_t'(window[capture_at[WIN_IDX_W-1:0]]);
      head_fill_d = (head_d == '0);
      head_bad_d = (head_d.ptype != PKT_READ) || (head_d.mode == AMODE_RSVD) ||
          (head_d.length < LEN_W'(PKT_MIN_WORDS)) || (head_d.length > LEN_W'(PKT_MAX_WORDS));
      dest_ok_d = (head_d.dest == dest_id_i);
    end
  end

  // Group geometry
  assign in_head = (state_q == RD_HEAD);
  assign start = in_head ? BYTE_POS_W'(WORD_BYTES) : BYTE_POS_W'(offset_q & OFFSET_MASK);
  assign cur_remain = in_head ? head_q.length : remain_q;
  assign cur_pos_left = in_head ? POS_W'(head_q.count_m1) + POS_W'(1) : pos_left_q;

  always_comb begin
    for (int k = 0; k < RREQ_LANES; k++) begin
      lane_valid[k] = (cur_pos_left > POS_W'(k)) &&
          (cur_remain >= LEN_W'(lane_words(head_q.mode, start, LANE_W'(k))));
    end
    need = AVAIL_W'(start != '0);
    for (int k = 0; k < RREQ_LANES; k++) begin
      if (lane_valid[k]) need = lane_words(head_q.mode, start, LANE_W'(k));
    end
  end

  assign more = lane_valid[RREQ_LANES-1] && (cur_pos_left > POS_W'(RREQ_LANES));

  // Last group and skip take what is left of the packet, up to the window
  always_comb begin
    tail_take = avail;
    if (cur_remain < LEN_W'(avail)) tail_take = AVAIL_W'(cur_remain);
  end

  // Lane extraction
  always_comb begin
    raw_d = raw_q;
    for (int k = 0; k < RREQ_LANES; k++) begin
      logic [BYTE_POS_W-1:0] first;
      logic [2*MSG_FIXED_W-1:0] bytes;
      first = lane_start(head_q.mode, start, LANE_W'(k));
      bytes = window_bits[8*first+:2*MSG_FIXED_W];
      raw_d.lane[k].msg = req_msg_t'(bytes[MSG_FIXED_W-1:0]);
      unique case (head_q.mode)
        AMODE_DELTA16: raw_d.lane[k].field = {16'b0, bytes[MSG_FIXED_W+:16]};
        AMODE_DELTA8: raw_d.lane[k].field = {24'b0, bytes[MSG_FIXED_W+:8]};
        default: raw_d.lane[k].field = bytes[MSG_FIXED_W+:ADDR_W];
      endcase
    end
    raw_d.lane_valid = lane_valid;
    raw_d.mode = head_q.mode;
    raw_d.base = head_q.base;
    raw_d.count_m1 = head_q.count_m1;
    raw_d.length = head_q.length;
    raw_d.dest_ok = dest_ok_q;
    raw_d.last = !more;
    raw_d.aborted = 1'b0;
    if (state_q == RD_ABORT) begin
      raw_d.lane_valid = '0;
      raw_d.last = 1'b1;
      raw_d.aborted = 1'b1;
    end
  end

  assign raw_ready = !raw_valid_q || group_ready;

  // Decode control
  always_comb begin
    state_d = state_q;
    pos_left_d = pos_left_q;
    remain_d = remain_q;
    offset_d = offset_q;
    fault_d = 1'b0;
    raw_valid_d = raw_valid_q && !group_ready;
    consume = '0;
    skip = 1'b0;
    seek = 1'b0;
    flush = !link_up_i;
    capture = 1'b0;
    capture_at = '0;

    if (!link_up_i) begin
      // A packet with groups already out needs a closing group to drop them
      state_d = (state_q == RD_BODY || state_q == RD_ABORT) ? RD_ABORT : RD_DISCARD;
      if (state_q == RD_ABORT && raw_ready) begin
        raw_valid_d = 1'b1;
        state_d = RD_DISCARD;
      end
    end else begin
      unique case (state_q)
        RD_FETCH: begin
          if (avail != '0) begin
            capture = 1'b1;
            state_d = RD_HEAD;
          end
        end
        RD_HEAD, RD_BODY: begin
          if (in_head && head_fill_q) begin
            skip = 1'b1;
            state_d = RD_FETCH;
          end else if (in_head && head_bad_q) begin
            skip = 1'b1;
            fault_d = 1'b1;
            state_d = RD_DISCARD;
          end else if (avail != '0 && avail >= need && raw_ready) begin
            raw_valid_d = 1'b1;
            if (more) begin
              pos_left_d = cur_pos_left - POS_W'(RREQ_LANES);
              consume = group_words(head_q.mode, start);
              offset_d = group_offset(head_q.mode, start);
              remain_d = cur_remain - LEN_W'(group_words(head_q.mode, start));
              state_d = RD_BODY;
            end else begin
              consume  = tail_take;
              offset_d = '0;
              remain_d = cur_remain - LEN_W'(tail_take);
              state_d  = RD_SKIP;
              if (cur_remain == LEN_W'(tail_take)) begin
                capture = (avail > tail_take);
                capture_at = tail_take;
                state_d = capture ? RD_HEAD : RD_FETCH;
              end
            end
          end
        end
        RD_SKIP: begin
          consume  = tail_take;
          remain_d = remain_q - LEN_W'(tail_take);
          if (remain_q == LEN_W'(tail_take)) begin
            capture = (avail > tail_take);
            capture_at = tail_take;
            state_d = capture ? RD_HEAD : RD_FETCH;
          end
        end
        RD_ABORT: begin
          if (raw_ready) begin
            raw_valid_d = 1'b1;
            state_d = RD_DISCARD;
          end
        end
        RD_DISCARD: begin
          if (flit_present && head_offset == HEAD_OFS_NONE) begin
            skip = 1'b1;
          end else if (flit_present) begin
            seek = 1'b1;
            state_d = RD_FETCH;
          end
        end
        default: state_d = RD_DISCARD;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RD_DISCARD;
      head_q <= '0;
      head_fill_q <= 1'b0;
      head_bad_q <= 1'b0;
      dest_ok_q <= 1'b0;
      pos_left_q <= '0;
      remain_q <= '0;
      offset_q <= '0;
      fault_q <= 1'b0;
      raw_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      head_q <= head_d;
      head_fill_q <= head_fill_d;
      head_bad_q <= head_bad_d;
      dest_ok_q <= dest_ok_d;
      pos_left_q <= pos_left_d;
      remain_q <= remain_d;
      offset_q <= offset_d;
      fault_q <= fault_d;
      raw_valid_q <= raw_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (raw_ready) raw_q <= raw_d;
  end

  // Expand and check
  group_t group;
  logic write_seen_q, write_seen_d;
  logic group_write;
  logic [MSG_BYTES_W-1:0] list_bytes;
  logic [LEN_W-1:0] expected_length;
  logic length_bad;
  verdict_e verdict;
  logic group_push;
  logic verdict_push;
  logic verdict_ready;
  logic err_rsp_q, err_rsp_d;

  always_comb begin
    group.lane_valid = raw_q.lane_valid;
    group.last = raw_q.last;
    group_write = 1'b0;
    for (int k = 0; k < RREQ_LANES; k++) begin
      logic [SUM_W-1:0] delta;
      logic [SUM_W-1:0] sum;
      logic [SECT_W:0] span_end;
      logic bad_addr;
      unique case (raw_q.mode)
        AMODE_DELTA16: delta = SUM_W'($signed(raw_q.lane[k].field[15:0]));
        AMODE_DELTA8: delta = SUM_W'($signed(raw_q.lane[k].field[7:0]));
        default: delta = '0;
      endcase
      if (raw_q.mode == AMODE_FULL) sum = {1'b0, raw_q.lane[k].field};
      else sum = {1'b0, raw_q.base} + delta;
      span_end = {1'b0, sum[SECT_W-1:0]} + {1'b0, raw_q.lane[k].msg.size_m1};
      bad_addr = sum[ADDR_W] || span_end[SECT_W] || ((raw_q.lane[k].msg.size_m1 != '0) && sum[0]);
      group.req[k].write = raw_q.lane[k].msg.write;
      group.req[k].id = raw_q.lane[k].msg.id;
      group.req[k].addr = sum[ADDR_W-1:0];
      group.req[k].size_m1 = raw_q.lane[k].msg.size_m1;
      group.req[k].prio = raw_q.lane[k].msg.prio;
      group.req[k].thread = raw_q.lane[k].msg.thread;
      group.req[k].timeout = raw_q.lane[k].msg.timeout;
      group.req[k].status = bad_addr ? ST_ADDR : ST_OK;
      if (raw_q.lane_valid[k] && raw_q.lane[k].msg.write) group_write = 1'b1;
    end
  end

  // A read packet holds ceil8(8 + n * m) bytes
  assign list_bytes = (MSG_BYTES_W'(raw_q.count_m1) + MSG_BYTES_W'(1)) * MSG_BYTES_W'(msg_bytes(
      raw_q.mode
  ));
  assign expected_length = LEN_W'((list_bytes + MSG_BYTES_W'(7)) >> 3) + LEN_W'(1);
  assign length_bad = (raw_q.length != expected_length);

  always_comb begin
    if (raw_q.aborted) verdict = VERDICT_DROP;
    else if (!raw_q.dest_ok) verdict = VERDICT_DEST;
    else if (length_bad || write_seen_q || group_write) verdict = VERDICT_FORMAT;
    else verdict = VERDICT_OK;
  end

  // Every packet has at most eight groups (four at full size) and the FIFO holds
  // eight, so the oldest packet in a full FIFO is always complete and can leave.
  assign group_push   = raw_valid_q && group_ready;
  assign verdict_push = group_push && raw_q.last;

  always_comb begin
    write_seen_d = write_seen_q;
    if (group_push) write_seen_d = raw_q.last ? 1'b0 : (write_seen_q || group_write);
    err_rsp_d = verdict_push && (verdict == VERDICT_DEST || verdict == VERDICT_FORMAT);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_seen_q <= 1'b0;
      err_rsp_q <= 1'b0;
    end else begin
      write_seen_q <= write_seen_d;
      err_rsp_q <= err_rsp_d;
    end
  end

  // Packet FIFOs
  logic group_out_valid;
  logic group_out_ready;
  group_t group_out;
  logic verdict_out_valid;
  logic verdict_out_ready;
  verdict_e verdict_out;
  logic [GROUP_W-1:0] group_out_bits;
  logic [VERDICT_W-1:0] verdict_out_bits;
  logic [$clog2(GROUP_DEPTH+1)-1:0] group_count;
  logic [$clog2(GROUP_DEPTH+1)-1:0] verdict_count;

  lmb_fifo #(
      .WIDTH(GROUP_W),
      .DEPTH(GROUP_DEPTH)
  ) u_group_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (raw_valid_q),
      .in_ready_o (group_ready),
      .in_data_i  (group),
      .out_valid_o(group_out_valid),
      .out_ready_i(group_out_ready),
      .out_data_o (group_out_bits),
      .count_o    (group_count)
  );

  lmb_fifo #(
      .WIDTH(VERDICT_W),
      .DEPTH(GROUP_DEPTH)
  ) u_verdict_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (verdict_push),
      .in_ready_o (verdict_ready),
      .in_data_i  (verdict),
      .out_valid_o(verdict_out_valid),
      .out_ready_i(verdict_out_ready),
      .out_data_o (verdict_out_bits),
      .count_o    (verdict_count)
  );

  assign group_out   = group_t'(group_out_bits);
  assign verdict_out = verdict_e'(verdict_out_bits);

  // Lanes
  logic release_group;
  logic emit;

  assign release_group = group_out_valid && verdict_out_valid;
  assign emit = release_group && (verdict_out != VERDICT_DROP) && (group_out.lane_valid != '0);
  assign group_out_ready = release_group && (!emit || rreq_ready_i);
  assign verdict_out_ready = group_out_ready && group_out.last;
  assign rreq_valid_o = emit ? group_out.lane_valid : '0;

  always_comb begin
    for (int k = 0; k < RREQ_LANES; k++) begin
      rreq_o[k] = group_out.req[k];
      if (verdict_out == VERDICT_DEST) rreq_o[k].status = ST_DEST;
      if (verdict_out == VERDICT_FORMAT) rreq_o[k].status = ST_FORMAT;
    end
  end

  assign fault_o   = fault_q;
  assign err_rsp_o = err_rsp_q;

  // Valid lanes fill from lane 0 up
  function automatic logic low_lanes(logic [RREQ_LANES-1:0] lanes);
    return (lanes & (lanes + RREQ_LANES'(1))) == '0;
  endfunction

  `LMB_ASSERT(a_lanes_contiguous, low_lanes(rreq_valid_o), clk_i, rst_ni)
  `LMB_ASSERT(a_group_lanes_contiguous, !raw_valid_q || low_lanes(raw_q.lane_valid), clk_i, rst_ni)
  `LMB_ASSERT(a_verdict_per_packet, verdict_count <= group_count, clk_i, rst_ni)
  `LMB_ASSERT(a_verdict_room, verdict_push |-> verdict_ready, clk_i, rst_ni)
  `LMB_ASSERT(a_capture_in_window, capture |-> (capture_at < avail), clk_i, rst_ni)
  `LMB_ASSERT(a_need_in_packet, (state_q == RD_BODY) |-> (remain_q != '0), clk_i, rst_ni)
  `LMB_ASSERT_STABLE(a_rreq_stable, rreq_valid_o != '0, rreq_ready_i, {rreq_valid_o, rreq_o},
                     clk_i, rst_ni)
  `LMB_ASSERT_KNOWN(a_rreq_valid_known, rreq_valid_o, clk_i, rst_ni)
  `LMB_ASSERT_KNOWN(a_rreq_ready_known, rreq_ready_i, clk_i, rst_ni)
  `LMB_COVER(c_all_lanes, (&rreq_valid_o) && rreq_ready_i, clk_i, rst_ni)
  `LMB_COVER(c_mid_word, state_q == RD_BODY && offset_q != '0, clk_i, rst_ni)

endmodule
