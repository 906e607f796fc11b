// Request admission and same-block hazards
//
// We take one request per memory cycle from the read or the write class, alternating when both
// can go, and only when every resource the request may need is already reserved, so the two
// pipeline stages behind the take never stall. The compare stage matches the request's block
// against the write-slot directory and the pending DRAM reads and checks its ID and address.
// The decision stage picks drop, error, forward, DRAM read, merge or new slot, with the previous
// decision and this cycle's commands bypassed in, and updates the tables in the same cycle.
// Patrol scrub reads and their write-backs take the same pipeline as internal requests that
// have no ID, tag or response.
`include "lmb_assert.svh"

module lmb_admit (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the address map, capacity, retired ranks and scrub rate are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lmb_pkg::mem_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the out and asleep bits are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lmb_pkg::rank_stat_t rank_stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic traffic_en_i,
    input logic scrub_valid_i,
    output logic scrub_ready_o,
    input lmb_pkg::scrub_req_t scrub_req_i,
    input lmb_pkg::scrub_done_t scrub_done_i,
    output logic scrub_hold_o,
    input logic rreq_valid_i,
    output logic rreq_ready_o,
    input lmb_pkg::dec_req_t rreq_i,
    input logic wreq_valid_i,
    output logic wreq_ready_o,
    input lmb_pkg::dec_req_t wreq_i,
    output logic [lmb_pkg::NUM_SC-1:0] rdq_push_valid_o,
    input logic [lmb_pkg::NUM_SC-1:0] rdq_push_ready_i,
    output lmb_pkg::rdq_entry_t [lmb_pkg::NUM_SC-1:0] rdq_push_o,
    output logic [lmb_pkg::NUM_SC-1:0] wrq_push_valid_o,
    input logic [lmb_pkg::NUM_SC-1:0] wrq_push_ready_i,
    output lmb_pkg::wrq_entry_t [lmb_pkg::NUM_SC-1:0] wrq_push_o,
    output logic [lmb_pkg::NUM_SLOTS-1:0][lmb_pkg::SECTORS-1:0] slot_mask_o,
    output logic [lmb_pkg::NUM_SLOTS-1:0] slot_ready_o,
    output logic [lmb_pkg::NUM_SLOTS-1:0] slot_urgent_o,
    output logic [lmb_pkg::NUM_SC-1:0] slot_starved_o,
    input lmb_pkg::cmd_pair_t [lmb_pkg::NUM_SC-1:0] cmd_i,
    output logic fill_valid_o,
    input logic fill_ready_i,
    output lmb_pkg::fill_t fill_o,
    input lmb_pkg::slot_evt_t fill_done_i,
    output logic fwd_valid_o,
    input logic fwd_ready_i,
    output lmb_pkg::fwd_t fwd_o,
    input lmb_pkg::slot_evt_t fwd_done_i,
    input lmb_pkg::slot_evt_t [lmb_pkg::NUM_SC-1:0] slot_read_done_i,
    output logic tag_info_valid_o,
    output lmb_pkg::tag_info_t tag_info_o,
    output logic cpl_valid_o,
    input logic cpl_ready_i,
    output lmb_pkg::cpl_t cpl_o,
    input lmb_pkg::tag_evt_t tag_free_i,
    output lmb_pkg::id_evt_t drop_evt_o
);
  import lmb_pkg::*;

  localparam int unsigned RDBUF_DEPTH = 4;
  localparam int unsigned WRBUF_DEPTH = 4;
  localparam int unsigned FILL_DEPTH = 4;
  localparam int unsigned FWD_DEPTH = 4;
  localparam int unsigned CPL_DEPTH = 8;
  localparam int unsigned FILL_LIMIT = 24;  // keeps the per-slot fill counters narrow
  localparam int unsigned CW = 8;  // width of the reservation sums
  localparam int unsigned RDBUF_CNT_W = $clog2(RDBUF_DEPTH + 1);
  localparam int unsigned WRBUF_CNT_W = $clog2(WRBUF_DEPTH + 1);
  localparam int unsigned FILL_CNT_W = $clog2(FILL_DEPTH + 1);
  localparam int unsigned FWD_CNT_W = $clog2(FWD_DEPTH + 1);
  localparam int unsigned CPL_CNT_W = $clog2(CPL_DEPTH + 1);
  localparam int unsigned SLOT_CNT_W = $clog2(NUM_SLOTS + 1);
  localparam int unsigned TAG_CNT_W = $clog2(NUM_TAGS + 1);
  localparam int unsigned ID_CNT_W = $clog2(NUM_IDS + 1);

  // Commands seen this cycle
  logic [NUM_SLOTS-1:0] wr_start_vec, wr_last_vec;
  slot_evt_t [NUM_SC*CMD_SLOTS-1:0] wr_last_evt;
  logic [NUM_TAGS-1:0] rd_last_vec;
  tag_evt_t [NUM_SC-1:0] rd_last_evt;
  logic scrub_issued;

  always_comb begin
    scrub_issued = 1'b0;
    wr_start_vec = '0;
    wr_last_vec  = '0;
    wr_last_evt  = '0;
    rd_last_vec  = '0;
    rd_last_evt  = '0;
    for (int c = 0; c < NUM_SC; c++) begin
      for (int k = 0; k < CMD_SLOTS; k++) begin
        if (cmd_i[c][k].cmd == CMD_WR) begin
          wr_start_vec[cmd_i[c][k].tag[SLOT_W-1:0]] = 1'b1;
          if (cmd_i[c][k].last) wr_last_vec[cmd_i[c][k].tag[SLOT_W-1:0]] = 1'b1;
          wr_last_evt[c*CMD_SLOTS+k].valid = cmd_i[c][k].last;
          wr_last_evt[c*CMD_SLOTS+k].slot  = cmd_i[c][k].tag[SLOT_W-1:0];
        end
        // Scrub reads have no tag
        if (cmd_i[c][k].cmd == CMD_RD && cmd_i[c][k].scrub) scrub_issued = 1'b1;
        if (cmd_i[c][k].cmd == CMD_RD && cmd_i[c][k].last && !cmd_i[c][k].scrub) begin
          rd_last_vec[cmd_i[c][k].tag] = 1'b1;
          rd_last_evt[c].valid = 1'b1;
          rd_last_evt[c].tag = cmd_i[c][k].tag;
        end
      end
    end
  end

  // Pipeline registers
  logic s1_valid_q, s1_write_q, s1_scrub_q;
  dec_req_t s1_req_q;
  logic s2_valid_q, s2_write_q, s2_scrub_q;
  // The operation is kept in s2_write_q and the thread is not used
  /* verilator lint_off UNUSEDSIGNAL */
  dec_req_t s2_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  dram_addr_t s2_daddr_q;
  logic [SECTORS-1:0] s2_mask_q;
  logic s2_id_busy_q, s2_cap_err_q, s2_retired_q, s2_asleep_q, s2_same_prev_q, s2_scrub_same_q;
  logic [NUM_SLOTS-1:0] s2_slot_match_q;
  logic [NUM_TAGS-1:0] s2_tag_match_q;
  logic [SLOT_W-1:0] s2_slot_cand_q;
  logic [TAG_W-1:0] s2_tag_cand_q;
  logic prev_slot_valid_q, prev_tag_valid_q;
  logic [SLOT_W-1:0] prev_slot_q;
  logic [TAG_W-1:0] prev_tag_q;
  logic last_write_q;
  logic [CW-1:0] fill_out_q;

  // Table views
  logic [NUM_SLOTS-1:0] slot_cmp_match, slot_valid, slot_newest, slot_open, slot_started;
  logic [NUM_SLOTS-1:0] slot_lastwr, slot_filled, slot_hold;
  logic [NUM_SLOTS-1:0][SECTORS-1:0] slot_mask;
  logic slot_cand_valid;
  logic [SLOT_W-1:0] slot_cand;
  logic [SLOT_CNT_W-1:0] slot_free_count;
  logic [NUM_SC-1:0][SLOT_CNT_W-1:0] slot_sc_count;
  slot_evt_t slot_free_evt;
  logic [NUM_TAGS-1:0] tag_cmp_match, tag_pend, tag_blocked, tag_busy;
  logic [NUM_TAGS-1:0][SLOT_W-1:0] tag_blocker;
  logic tag_cand_valid;
  logic [TAG_W-1:0] tag_cand;
  logic [TAG_CNT_W-1:0] tag_free_count;
  slot_evt_t [NUM_SC-1:0] rwait_dec;
  id_evt_t tag_id_free;
  logic [ID_CNT_W-1:0] id_count;

  // Output buffer levels
  logic [NUM_SC-1:0][RDBUF_CNT_W-1:0] rdbuf_count;
  logic [NUM_SC-1:0][WRBUF_CNT_W-1:0] wrbuf_count;
  logic [FILL_CNT_W-1:0] fill_count;
  logic [FWD_CNT_W-1:0] fwd_count;
  logic [CPL_CNT_W-1:0] cpl_count;

  // Take stage
  logic take_read, take_write, take_scrub, take_wb, slot_ok;
  logic scrub_open, wb_want, scrub_hit;
  logic [ADDR_W-1:0] scrub_addr;
  dec_req_t scrub_req;

  lmb_admit_take #(
      .RDBUF_DEPTH(RDBUF_DEPTH),
      .WRBUF_DEPTH(WRBUF_DEPTH),
      .FILL_DEPTH (FILL_DEPTH),
      .FWD_DEPTH  (FWD_DEPTH),
      .CPL_DEPTH  (CPL_DEPTH),
      .FILL_LIMIT (FILL_LIMIT),
      .CW         (CW)
  ) u_take (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sc_sel_i     (cfg_i.map.sc_sel),
      .traffic_en_i (traffic_en_i),
      .rreq_valid_i (rreq_valid_i),
      .rreq_addr_i  (rreq_i.addr),
      .wreq_valid_i (wreq_valid_i),
      .wreq_write_i (wreq_i.write),
      .wreq_addr_i  (wreq_i.addr),
      .scrub_valid_i(scrub_valid_i),
      .scrub_open_i (scrub_open),
      .scrub_addr_i (scrub_req_i.addr),
      .wb_want_i    (wb_want),
      .wb_addr_i    (scrub_addr),
      .s1_valid_i   (s1_valid_q),
      .s1_write_i   (s1_write_q),
      .s2_valid_i   (s2_valid_q),
      .s2_write_i   (s2_write_q),
      .last_write_i (last_write_q),
      .tag_free_i   (tag_free_count),
      .slot_free_i  (slot_free_count),
      .rdbuf_count_i(rdbuf_count),
      .wrbuf_count_i(wrbuf_count),
      .fill_count_i (fill_count),
      .fill_out_i   (fill_out_q),
      .fwd_count_i  (fwd_count),
      .cpl_count_i  (cpl_count),
      .take_read_o  (take_read),
      .take_write_o (take_write),
      .take_scrub_o (take_scrub),
      .take_wb_o    (take_wb),
      .slot_ok_o    (slot_ok)
  );

  // A scrub read or write-back enters as a 64-byte request with no ID
  always_comb begin
    scrub_req         = '0;
    scrub_req.write   = take_wb;
    scrub_req.addr    = take_wb ? scrub_addr : scrub_req_i.addr;
    scrub_req.size_m1 = SIZE_W'(1);
    scrub_req.status  = ST_OK;
  end

  assign scrub_ready_o = take_scrub;
  assign rreq_ready_o  = take_read;
  assign wreq_ready_o  = take_write;

  // Compare stage
  logic [BLOCK_W-1:0] s1_block, s2_block;
  dram_addr_t s1_daddr;
  logic [SECTORS-1:0] s1_mask;
  logic s1_cap_err, s1_retired, s1_asleep, s1_id_raw, s1_id_busy, s2_takes_id;

  assign s1_block = s1_req_q.addr[ADDR_W-1:SECT_W];
  assign s2_block = s2_req_q.addr[ADDR_W-1:SECT_W];

  lmb_admit_map u_map (
      .map_i      (cfg_i.map),
      .capacity_i (cfg_i.capacity),
      .retired_i  (cfg_i.retired | rank_stat_i.out),
      .addr_i     (s1_req_q.addr),
      .size_m1_i  (s1_req_q.size_m1),
      .daddr_o    (s1_daddr),
      .sect_mask_o(s1_mask),
      .cap_err_o  (s1_cap_err),
      .retired_o  (s1_retired)
  );

  assign s1_asleep   = rank_stat_i.asleep[{s1_daddr.sc, s1_daddr.rank}];
  assign s2_takes_id = s2_valid_q && !s2_scrub_q && !s2_id_busy_q;
  assign s1_id_busy  = s1_id_raw || (s2_takes_id && (s2_req_q.id == s1_req_q.id));
  assign slot_hold   = (s1_valid_q && s1_write_q) ? slot_cmp_match : '0;

  // Decision stage
  logic [NUM_SLOTS-1:0] slot_match, newest_vec, slot_covers;
  logic [NUM_TAGS-1:0] tag_match, block_vec, pend_match;
  logic prev_tag_hit;
  logic [NUM_SC-1:0] last_hit;
  logic [TAG_W:0] pend_count;
  logic [SLOT_W-1:0] newest;
  logic has_newest, unwritten, covers, mergeable;
  logic drop, ok, err, rd_fwd, rd_wait, rd_dram, wr_merge, wr_new, rd_ok, wr_ok;
  logic host, scrub_rd, scrub_wb, any_slot, scrub_push, wb_open;
  rsp_status_e status;
  logic [TAG_W:0] rwait_count;

  lmb_admit_popcount #(
      .N(NUM_TAGS)
  ) u_rwait_count (
      .bits_i (pend_match),
      .count_o(pend_count)
  );

  always_comb begin
    slot_match = s2_slot_match_q;
    if (s2_same_prev_q && prev_slot_valid_q) slot_match[prev_slot_q] = 1'b1;
    slot_match = slot_match & slot_valid;
    tag_match  = s2_tag_match_q;
    if (s2_same_prev_q && prev_tag_valid_q) tag_match[prev_tag_q] = 1'b1;
    tag_match = tag_match & tag_pend;

    // Per-slot terms are reduced with the one-hot newest vector, which keeps the encoder off
    // the decision path
    newest_vec = slot_match & slot_newest;
    has_newest = |newest_vec;
    newest = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (newest_vec[s]) newest = SLOT_W'(s);
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_covers[s] = (s2_mask_q & ~slot_mask[s]) == '0;
    end
    unwritten = |(newest_vec & ~slot_lastwr & ~wr_last_vec);
    covers = |(newest_vec & slot_covers);
    mergeable = |(newest_vec & slot_open & ~slot_started & ~wr_start_vec);

    block_vec = tag_match & ~tag_blocked & ~rd_last_vec;

    // Reads a new slot waits for. The population count only sees registered state, and the
    // late command decode and the previous decision's tag are applied after it, so that the
    // tree and cmd_i never share a path.
    pend_match = s2_tag_match_q & tag_pend & ~tag_blocked;
    prev_tag_hit = s2_same_prev_q && prev_tag_valid_q;
    for (int c = 0; c < NUM_SC; c++) begin
      last_hit[c] = rd_last_evt[c].valid && pend_match[rd_last_evt[c].tag];
    end
    rwait_count = pend_count + (TAG_W + 1)'(prev_tag_hit) - (TAG_W + 1)'(last_hit[0]) -
        (TAG_W + 1)'(last_hit[1]);

    // Checks in order: request ID, decoder status, capacity, retired rank
    if (s2_req_q.status != ST_OK) status = s2_req_q.status;
    else if (s2_cap_err_q) status = ST_ADDR;
    else if (s2_retired_q) status = ST_RETIRED;
    else status = ST_OK;

    host = s2_valid_q && !s2_scrub_q;
    drop = host && s2_id_busy_q;
    err = host && !s2_id_busy_q && (status != ST_OK);
    ok = host && !s2_id_busy_q && (status == ST_OK);
    rd_ok = ok && !s2_write_q;
    wr_ok = ok && s2_write_q;
    rd_fwd = rd_ok && unwritten && covers;
    rd_wait = rd_ok && unwritten && !covers;
    rd_dram = rd_ok && !rd_fwd;
    wr_merge = wr_ok && mergeable;

    // Scrub reads skip blocks with a slot, and so does the write-back, which must also not
    // follow a host write admitted since the read
    scrub_rd = s2_valid_q && s2_scrub_q && !s2_write_q;
    scrub_wb = s2_valid_q && s2_scrub_q && s2_write_q;
    any_slot = |slot_match;
    scrub_push = scrub_rd && !(s2_cap_err_q || s2_retired_q || s2_asleep_q || any_slot);
    wb_open = scrub_wb && !(s2_cap_err_q || s2_retired_q || scrub_hit || any_slot);
    wr_new = (wr_ok && !mergeable) || wb_open;
  end

  // Pushes into the output buffers
  logic fill_push, cpl_push, fwd_push;
  logic [NUM_SC-1:0] rdbuf_push, wrbuf_push;
  fill_t fill_entry;
  cpl_t cpl_entry;
  fwd_t fwd_entry;
  rdq_entry_t rdq_entry;
  wrq_entry_t wrq_entry;

  always_comb begin
    // Errored writes never sent data, so only a write with good decoder status gets a fill
    fill_push = (host && s2_write_q && (s2_req_q.status == ST_OK)) || wb_open;
    fill_entry.slot = wr_merge ? newest : (wr_new ? s2_slot_cand_q : '0);
    fill_entry.sect = s2_req_q.addr[SECT_W-1:0];
    fill_entry.size_m1 = s2_req_q.size_m1;
    fill_entry.discard = !wr_ok && !wb_open;
    fill_entry.scrub = wb_open;

    cpl_push = err || wr_ok;
    cpl_entry.id = s2_req_q.id;
    cpl_entry.kind = err ? RSP_ERROR : RSP_WRITE;
    cpl_entry.status = status;
    cpl_entry.size_m1 = s2_req_q.size_m1;

    fwd_push = rd_fwd;
    fwd_entry.slot = newest;
    fwd_entry.tag = s2_tag_cand_q;
    fwd_entry.sect = s2_req_q.addr[SECT_W-1:0];
    fwd_entry.size_m1 = s2_req_q.size_m1;

    rdq_entry.tag = s2_scrub_q ? '0 : s2_tag_cand_q;
    rdq_entry.daddr = s2_daddr_q;
    rdq_entry.size_m1 = s2_req_q.size_m1;
    rdq_entry.prio = s2_req_q.prio;
    rdq_entry.timeout = s2_req_q.timeout;
    rdq_entry.wait_valid = rd_wait;
    rdq_entry.wait_slot = rd_wait ? newest : '0;
    rdq_entry.scrub = s2_scrub_q;

    wrq_entry.slot = s2_slot_cand_q;
    wrq_entry.daddr = s2_daddr_q;
    wrq_entry.daddr.col[SECT_W-1:0] = '0;

    for (int c = 0; c < NUM_SC; c++) begin
      rdbuf_push[c] = (rd_dram || scrub_push) && (s2_daddr_q.sc == SC_W'(c));
      wrbuf_push[c] = wr_new && (s2_daddr_q.sc == SC_W'(c));
    end
  end

  // Patrol scrub
  lmb_admit_scrub u_scrub (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rate_i        (cfg_i.scrub_rate),
      .take_scrub_i  (take_scrub),
      .take_addr_i   (scrub_req_i.addr),
      .read_issued_i (scrub_issued),
      .open_o        (scrub_open),
      .hold_o        (scrub_hold_o),
      .addr_o        (scrub_addr),
      .read_decided_i(scrub_rd),
      .read_skipped_i(!scrub_push),
      .host_write_i  (wr_ok && s2_scrub_same_q),
      .take_wb_i     (take_wb),
      .wb_decided_i  (scrub_wb),
      .wb_opened_i   (wb_open),
      .wb_slot_i     (s2_slot_cand_q),
      .fill_done_i   (fill_done_i),
      .done_i        (scrub_done_i),
      .wb_want_o     (wb_want),
      .hit_o         (scrub_hit)
  );

  // Tables
  lmb_admit_idtab u_idtab (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lookup_id_i  (s1_req_q.id),
      .lookup_busy_o(s1_id_raw),
      .set_i        (s2_takes_id),
      .set_id_i     (s2_req_q.id),
      .clear_a_i    (cpl_valid_o && cpl_ready_i),
      .clear_a_id_i (cpl_o.id),
      .clear_b_i    (tag_id_free.valid),
      .clear_b_id_i (tag_id_free.id),
      .count_o      (id_count)
  );

  lmb_admit_slots u_slots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmp_block_i       (s1_block),
      .cmp_match_o       (slot_cmp_match),
      .hold_i            (slot_hold),
      .cand_excl_valid_i (s2_valid_q && s2_write_q),
      .cand_excl_i       (s2_slot_cand_q),
      .cand_valid_o      (slot_cand_valid),
      .cand_o            (slot_cand),
      .valid_o           (slot_valid),
      .newest_o          (slot_newest),
      .open_o            (slot_open),
      .started_o         (slot_started),
      .lastwr_o          (slot_lastwr),
      .mask_o            (slot_mask),
      .filled_o          (slot_filled),
      .alloc_i           (wr_new),
      .alloc_slot_i      (s2_slot_cand_q),
      .alloc_block_i     (s2_block),
      .alloc_sc_i        (s2_daddr_q.sc),
      .alloc_mask_i      (s2_mask_q),
      .alloc_pred_valid_i(unwritten),
      .alloc_pred_i      (newest),
      .alloc_rwait_i     (rwait_count),
      .supersede_i       (wr_new && has_newest),
      .supersede_slot_i  (newest),
      .merge_i           (wr_merge),
      .merge_slot_i      (newest),
      .merge_mask_i      (s2_mask_q),
      .close_i           (rd_fwd || rd_wait),
      .close_slot_i      (newest),
      .urgent_set_i      (rd_wait ? slot_match : '0),
      .fwd_inc_i         (rd_fwd),
      .fwd_inc_slot_i    (newest),
      .fill_done_i       (fill_done_i),
      .fwd_done_i        (fwd_done_i),
      .read_done_i       (slot_read_done_i),
      .rwait_dec_i       (rwait_dec),
      .wr_start_i        (wr_start_vec),
      .wr_last_i         (wr_last_vec),
      .ready_o           (slot_ready_o),
      .urgent_o          (slot_urgent_o),
      .free_count_o      (slot_free_count),
      .sc_count_o        (slot_sc_count),
      .free_o            (slot_free_evt)
  );

  lmb_admit_tags u_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmp_block_i      (s1_block),
      .cmp_match_o      (tag_cmp_match),
      .cand_excl_valid_i(host && !s2_write_q),
      .cand_excl_i      (s2_tag_cand_q),
      .cand_valid_o     (tag_cand_valid),
      .cand_o           (tag_cand),
      .pend_o           (tag_pend),
      .blocked_o        (tag_blocked),
      .alloc_i          (rd_ok),
      .alloc_tag_i      (s2_tag_cand_q),
      .alloc_id_i       (s2_req_q.id),
      .alloc_block_i    (s2_block),
      .alloc_dram_i     (rd_dram),
      .block_set_i      (wr_new ? block_vec : '0),
      .block_slot_i     (s2_slot_cand_q),
      .rd_last_i        (rd_last_evt),
      .tag_free_i       (tag_free_i),
      .rwait_dec_o      (rwait_dec),
      .id_free_o        (tag_id_free),
      .free_count_o     (tag_free_count),
      .busy_o           (tag_busy),
      .block_slot_o     (tag_blocker)
  );

  assign slot_mask_o = slot_mask;

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q        <= 1'b0;
      s1_write_q        <= 1'b0;
      s1_scrub_q        <= 1'b0;
      s1_req_q          <= '0;
      s2_valid_q        <= 1'b0;
      s2_write_q        <= 1'b0;
      s2_scrub_q        <= 1'b0;
      s2_req_q          <= '0;
      s2_daddr_q        <= '0;
      s2_mask_q         <= '0;
      s2_id_busy_q      <= 1'b0;
      s2_cap_err_q      <= 1'b0;
      s2_retired_q      <= 1'b0;
      s2_asleep_q       <= 1'b0;
      s2_same_prev_q    <= 1'b0;
      s2_scrub_same_q   <= 1'b0;
      s2_slot_match_q   <= '0;
      s2_tag_match_q    <= '0;
      s2_slot_cand_q    <= '0;
      s2_tag_cand_q     <= '0;
      prev_slot_valid_q <= 1'b0;
      prev_slot_q       <= '0;
      prev_tag_valid_q  <= 1'b0;
      prev_tag_q        <= '0;
      last_write_q      <= 1'b0;
      fill_out_q        <= '0;
      slot_starved_o    <= '0;
      tag_info_valid_o  <= 1'b0;
      tag_info_o        <= '0;
      drop_evt_o        <= '0;
    end else begin
      s1_valid_q <= take_read || take_write || take_scrub || take_wb;
      if (take_read || take_write || take_scrub || take_wb) begin
        s1_write_q <= (take_write && wreq_i.write) || take_wb;
        s1_scrub_q <= take_scrub || take_wb;
      end
      if (take_read) s1_req_q <= rreq_i;
      else if (take_write) s1_req_q <= wreq_i;
      else if (take_scrub || take_wb) s1_req_q <= scrub_req;
      if (take_read || take_write) last_write_q <= take_write;  // class, not operation

      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_write_q      <= s1_write_q;
        s2_scrub_q      <= s1_scrub_q;
        s2_req_q        <= s1_req_q;
        s2_daddr_q      <= s1_daddr;
        s2_mask_q       <= s1_mask;
        s2_id_busy_q    <= s1_id_busy;
        s2_cap_err_q    <= s1_cap_err;
        s2_retired_q    <= s1_retired;
        s2_asleep_q     <= s1_asleep;
        s2_scrub_same_q <= s1_block == scrub_addr[ADDR_W-1:SECT_W];
        s2_same_prev_q  <= s2_valid_q && (s2_block == s1_block);
        s2_slot_match_q <= slot_cmp_match;
        s2_tag_match_q  <= tag_cmp_match;
        s2_slot_cand_q  <= slot_cand;
        s2_tag_cand_q   <= tag_cand;
      end

      prev_slot_valid_q <= wr_new;
      prev_slot_q <= s2_slot_cand_q;
      prev_tag_valid_q <= rd_dram;
      prev_tag_q <= s2_tag_cand_q;

      fill_out_q <= fill_out_q + CW'(fill_push && !fill_entry.discard) - CW'(fill_done_i.valid);

      for (int c = 0; c < NUM_SC; c++) begin
        slot_starved_o[c] <= traffic_en_i && wreq_valid_i && wreq_i.write && !slot_ok &&
            (slot_sc_count[c] >= slot_sc_count[NUM_SC-1-c]);
      end

      tag_info_valid_o <= rd_ok;
      tag_info_o.tag <= s2_tag_cand_q;
      tag_info_o.id <= s2_req_q.id;
      tag_info_o.sect <= s2_req_q.addr[SECT_W-1:0];
      tag_info_o.size_m1 <= s2_req_q.size_m1;

      drop_evt_o.valid <= drop;
      drop_evt_o.id <= s2_req_q.id;
    end
  end

  // Output buffers
  lmb_admit_out #(
      .RDBUF_DEPTH(RDBUF_DEPTH),
      .WRBUF_DEPTH(WRBUF_DEPTH),
      .FILL_DEPTH (FILL_DEPTH),
      .FWD_DEPTH  (FWD_DEPTH),
      .CPL_DEPTH  (CPL_DEPTH)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rdbuf_push_i    (rdbuf_push),
      .rdq_entry_i     (rdq_entry),
      .wrbuf_push_i    (wrbuf_push),
      .wrq_entry_i     (wrq_entry),
      .fill_push_i     (fill_push),
      .fill_entry_i    (fill_entry),
      .fwd_push_i      (fwd_push),
      .fwd_entry_i     (fwd_entry),
      .cpl_push_i      (cpl_push),
      .cpl_entry_i     (cpl_entry),
      .wr_last_i       (wr_last_vec),
      .wr_last_evt_i   (wr_last_evt),
      .slot_filled_i   (slot_filled),
      .rdq_push_valid_o(rdq_push_valid_o),
      .rdq_push_ready_i(rdq_push_ready_i),
      .rdq_push_o      (rdq_push_o),
      .wrq_push_valid_o(wrq_push_valid_o),
      .wrq_push_ready_i(wrq_push_ready_i),
      .wrq_push_o      (wrq_push_o),
      .fill_valid_o    (fill_valid_o),
      .fill_ready_i    (fill_ready_i),
      .fill_o          (fill_o),
      .fwd_valid_o     (fwd_valid_o),
      .fwd_ready_i     (fwd_ready_i),
      .fwd_o           (fwd_o),
      .cpl_valid_o     (cpl_valid_o),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_o           (cpl_o),
      .rdbuf_count_o   (rdbuf_count),
      .wrbuf_count_o   (wrbuf_count),
      .fill_count_o    (fill_count),
      .fwd_count_o     (fwd_count),
      .cpl_count_o     (cpl_count)
  );

  // Handshakes
  `LMB_ASSERT(a_one_take, !(rreq_ready_o && wreq_ready_o), clk_i, rst_ni)
  `LMB_ASSERT(a_no_take_off, !traffic_en_i |-> !rreq_ready_o && !wreq_ready_o, clk_i, rst_ni)
  `LMB_ASSERT_KNOWN(a_valids_known, {rreq_ready_o, wreq_ready_o, rdq_push_valid_o,
                                     wrq_push_valid_o, fill_valid_o, fwd_valid_o, cpl_valid_o,
                                     tag_info_valid_o, drop_evt_o.valid}, clk_i, rst_ni)

  // Resources reserved at the take are there at the decision
  `LMB_ASSERT(a_slot_cand_free, wr_new |-> !slot_valid[s2_slot_cand_q], clk_i, rst_ni)
  `LMB_ASSERT(a_tag_cand_free, rd_ok |-> !tag_busy[s2_tag_cand_q], clk_i, rst_ni)
  `LMB_ASSERT(a_tag_cand_seen, s1_valid_q && !s1_write_q && !s1_scrub_q |-> tag_cand_valid, clk_i,
              rst_ni)
  `LMB_ASSERT(a_slot_cand_seen, s1_valid_q && s1_write_q |-> slot_cand_valid, clk_i, rst_ni)

  // Directory invariants
  `LMB_ASSERT_ONEHOT0(a_one_newest, newest_vec, clk_i, rst_ni)
  `LMB_ASSERT(a_rwait_count, rwait_count == (TAG_W + 1)'($countones(block_vec)), clk_i, rst_ni)
  `LMB_ASSERT(a_prev_tag_fresh,
              prev_tag_hit |-> !pend_match[prev_tag_q] && !rd_last_vec[prev_tag_q], clk_i, rst_ni)
  `LMB_ASSERT(a_merge_only_open, wr_merge |-> slot_open[newest] && !slot_started[newest], clk_i,
              rst_ni)
  `LMB_ASSERT(a_id_count,
              ID_CNT_W'(id_count) == ID_CNT_W'(NUM_TAGS - tag_free_count) + ID_CNT_W'(cpl_count),
              clk_i, rst_ni)
  `LMB_ASSERT(
      a_free_slot_unblocked, slot_free_evt.valid |-> !(|(tag_blocked & tag_pend & blocker_is(
                             slot_free_evt.slot))), clk_i, rst_ni)
  `LMB_ASSERT(a_fill_limit, fill_out_q <= CW'(FILL_LIMIT), clk_i, rst_ni)

  function automatic logic [NUM_TAGS-1:0] blocker_is(logic [SLOT_W-1:0] slot);
    logic [NUM_TAGS-1:0] hit;
    for (int t = 0; t < NUM_TAGS; t++) hit[t] = tag_blocker[t] == slot;
    return hit;
  endfunction

endmodule
