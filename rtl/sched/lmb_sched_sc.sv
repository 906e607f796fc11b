// Command scheduler of one sub-channel. The read or write mode is registered a cycle ahead,
// then stage two of the pick runs over three cycles. The candidate stage registers, per
// entry of the class being served, whether it can take a column command or an ACT or PRE,
// its bank and which other entries outrank it. The pick stage chooses one column and one
// row candidate on the permissions of the cycle before, and the issue stage checks the two
// picks against the permissions of their own slot and the commands on cmd_o, adds the
// maintenance offer or an idle precharge and registers the commands.
`include "lmb_assert.svh"

module lmb_sched_sc
  import lmb_pkg::*;
  import lmb_sched_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Refresh settings and both timing sets belong to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  sc_cfg_t                                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [NUM_RANKS-1:0]              retire_i,
    input  logic                                         traffic_en_i,
    input  logic                                         setup_i,
    input  q2s_t                                         q2s_i,
    output s2q_t                                         s2q_o,
    input  logic            [NUM_SLOTS-1:0][SECTORS-1:0] slot_mask_i,
    input  logic            [NUM_SLOTS-1:0]              slot_ready_i,
    input  logic            [NUM_SLOTS-1:0]              slot_urgent_i,
    input  logic                                         slot_starved_i,
    input  logic                                         scrub_hold_i,
    input  timing_ok_pair_t                              timing_ok_i,
    input  timing_ok_pair_t                              timing_ahead_i,
    input  maint_req_t                                   maint_i,
    output sched_stat_t                                  stat_o,
    output cmd_pair_t                                    cmd_o,
    output logic                                         idle_o
);

  localparam int unsigned RANK_BANKS = BANKS_PER_RANK;

  // Requests admitted just before a retirement can still wait in the push buffers of
  // admission (four reads and four write slots per sub-channel). Reads leave them only
  // while the read queue has room, so a rank counts as busy for eight such cycles after
  // its retirement. A retirement seen before the rank setup has ended comes from the commit
  // that follows a datapath reset, when nothing of the rank can have been admitted, so it
  // does not count.
  localparam int unsigned SETTLE = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  // Decisions of the issue stage that the queues and the bank table take a cycle later
  typedef struct packed {
    logic                  col_valid;
    logic                  col_write;
    logic [QIDX_W-1:0]     col_index;
    logic                  col_last;
    logic                  col_ap;
    logic [BANK_IDX_W-1:0] col_bank;
    logic [SECTORS-1:0]    col_mask;
    logic                  row_valid;
    dram_cmd_t             row_cmd;
  } decision_t;

  typedef enum logic [1:0] {
    OTHER_NONE,
    OTHER_MAINT,
    OTHER_ROW,
    OTHER_IDLE
  } other_e;

  cmd_pair_t cmd_q, cmd_d;
  logic drain_q, drain_d;
  logic [NUM_RANKS-1:0] retire_q;
  logic setup_seen_q;
  logic [NUM_RANKS-1:0][SETTLE_W-1:0] settle_q;

  // Commands on cmd_o now. A PRE also holds off the next cycle's PREs to its rank, because
  // two PREs in adjacent command slots are only 2 tCK apart and T_PPD may be longer.
  logic col_now, col_write_now, col_slot_now, act_any_now, act_slot_now;
  logic [RANK_W-1:0] col_rank_now, act_rank_now;
  logic [BG_W-1:0] col_bg_now, act_bg_now;
  logic [NUM_RANKS-1:0] act_now, rank_now, pre_now, rank_cmd_now;
  logic [BANKS_PER_SC-1:0] bank_now;

  always_comb begin
    col_now       = 1'b0;
    col_write_now = 1'b0;
    act_now       = '0;
    pre_now       = '0;
    rank_now      = '0;
    rank_cmd_now  = '0;
    bank_now      = '0;
    col_slot_now  = 1'b0;
    col_rank_now  = '0;
    col_bg_now    = '0;
    act_any_now   = 1'b0;
    act_slot_now  = 1'b0;
    act_rank_now  = '0;
    act_bg_now    = '0;
    for (int s = 0; s < CMD_SLOTS; s++) begin
      unique case (cmd_q[s].cmd)
        CMD_NOP: ;
        CMD_ACT, CMD_RD, CMD_WR, CMD_PRE: begin
          bank_now[{cmd_q[s].rank, cmd_q[s].bg, cmd_q[s].ba}] = 1'b1;
          rank_now[cmd_q[s].rank] = 1'b1;
          if (cmd_q[s].cmd == CMD_ACT) begin
            act_now[cmd_q[s].rank] = 1'b1;
            act_any_now = 1'b1;
            act_slot_now = 1'(s);
            act_rank_now = cmd_q[s].rank;
            act_bg_now = cmd_q[s].bg;
          end
          if (cmd_q[s].cmd == CMD_PRE) pre_now[cmd_q[s].rank] = 1'b1;
          if (cmd_q[s].cmd == CMD_RD || cmd_q[s].cmd == CMD_WR) begin
            col_now = 1'b1;
            col_write_now = (cmd_q[s].cmd == CMD_WR);
            col_slot_now = 1'(s);
            col_rank_now = cmd_q[s].rank;
            col_bg_now = cmd_q[s].bg;
          end
        end
        default: begin
          bank_now[cmd_q[s].rank*RANK_BANKS+:RANK_BANKS] = '1;
          rank_now[cmd_q[s].rank] = 1'b1;
          rank_cmd_now[cmd_q[s].rank] = 1'b1;
        end
      endcase
    end
  end

  // Banks that maintenance holds
  logic [BANKS_PER_SC-1:0] bank_held;

  always_comb begin
    for (int b = 0; b < BANKS_PER_SC; b++) begin
      logic [RANK_W-1:0] rank;
      logic [  BA_W-1:0] ba;
      rank = RANK_W'(b / RANK_BANKS);
      ba = BA_W'(b % NUM_BA);
      bank_held[b] = maint_i.rank_hold[rank] || maint_i.bank_hold[{rank, ba}];
    end
  end

  // Maintenance yield. A permitted offer keeps requests off its rank from the next cycle
  // on, and the offer issues only once that has taken effect, so the offer's permission
  // bits never reach the pick. A rank-level command needs its rank free in its own cycle
  // and the one before, and under same-bank refresh the other bank indexes keep serving,
  // so their stream would otherwise hold a REFsb off for good.
  logic maint_active, grant;
  logic [NUM_RANKS-1:0] yield_q, yield_d;

  assign maint_active = (traffic_en_i || setup_i) && maint_i.valid;

  always_comb begin
    yield_d = '0;
    yield_d[maint_i.cmd.rank] = maint_active && (maint_i.ok != '0) && !grant;
  end

  // Write slot i is entry i of the write queue, so the slot vectors are indexed by entry
  if (QDEPTH != NUM_SLOTS) begin : g_bad_depth
    $error("lmb_sched_sc needs one write queue entry per write slot");
  end

  // Write slots with their admission levels. The count is taken from q2s_i.
  /* verilator lint_off UNUSEDSIGNAL */
  q_side_t writes;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    writes         = q2s_i.wr;
    writes.ready   = slot_ready_i;
    writes.overdue = slot_urgent_i & q2s_i.wr.valid;
    writes.win     = q2s_i.wr.win & slot_ready_i;
    for (int i = 0; i < QDEPTH; i++) writes.entry[i].mask = slot_mask_i[i];
  end

  // Mode stage. Entries of held banks do not count, so that a drain does not hold the other
  // rank's reads for a whole refresh.
  logic [QDEPTH-1:0] read_unblocked, write_unblocked;
  logic read_ready_any, write_ready_any, urgent_any, write_mode, use_write;

  always_comb begin
    for (int i = 0; i < QDEPTH; i++) begin
      read_unblocked[i]  = !bank_held[bank_index(q2s_i.rd.entry[i])];
      write_unblocked[i] = !bank_held[bank_index(q2s_i.wr.entry[i])];
    end
  end

  assign read_ready_any  = |(q2s_i.rd.valid & q2s_i.rd.ready & read_unblocked);
  assign write_ready_any = |(writes.valid & writes.ready & write_unblocked);
  assign urgent_any      = |writes.overdue;

  always_comb begin
    if (drain_q) drain_d = (q2s_i.wr.count > (QIDX_W + 1)'(cfg_i.wm_low));
    else drain_d = (q2s_i.wr.count >= (QIDX_W + 1)'(cfg_i.wm_high));
  end

  // A drain whose writes all wait, for example on older reads of their blocks, lets reads
  // through so that it never deadlocks.
  assign write_mode = drain_q || slot_starved_i || urgent_any || !read_ready_any;
  assign use_write  = write_mode && write_ready_any;

  // The mode is held once per entry in each stage, so that no single register drives every
  // candidate, and once per bank for the permission lookups of the pick stage. The keep
  // attribute stops synthesis from merging the copies again.
  logic [QDEPTH-1:0] mode_q, cand_write_q;
  logic [BANKS_PER_SC-1:0] bank_mode_q, bank_write_q;

  for (genvar i = 0; i < QDEPTH; i++) begin : g_mode
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mode_q[i]       <= 1'b0;
        cand_write_q[i] <= 1'b0;
      end else begin
        mode_q[i]       <= use_write;
        cand_write_q[i] <= mode_q[i];
      end
    end
  end

  for (genvar b = 0; b < BANKS_PER_SC; b++) begin : g_bank_mode
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_mode_q[b]  <= 1'b0;
        bank_write_q[b] <= 1'b0;
      end else begin
        bank_mode_q[b]  <= use_write;
        bank_write_q[b] <= bank_mode_q[b];
      end
    end
  end

  // Picks waiting in the issue stage, one-hot per class
  logic [QDEPTH-1:0] pend_col_rd_q, pend_col_wr_q, pend_row_rd_q, pend_row_wr_q;
  logic pend_col_any, pend_row_any;
  q_entry_t pick_entry, row_entry;
  // The priority is not used past the pick
  /* verilator lint_off UNUSEDSIGNAL */
  q_entry_t col_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BANK_IDX_W-1:0] col_bank, pick_bank, row_bank;
  logic row_open;

  // Burst chain of the issue stage: an entry whose first burst has issued and whose next one
  // waits for its spacing limit, with the halves issued so far
  logic chain_q, chain_write_q;
  logic [QIDX_W-1:0] chain_index_q;
  q_entry_t chain_entry_q;
  logic [BANK_IDX_W-1:0] chain_bank;

  assign chain_bank   = bank_index(chain_entry_q);

  assign pend_col_any = (pend_col_rd_q != '0) || (pend_col_wr_q != '0);
  assign pend_row_any = (pend_row_rd_q != '0) || (pend_row_wr_q != '0);

  // Candidate stage. Queue state counts the commands up to the previous cycle, so entries
  // of a bank with a command on cmd_o now or waiting in the issue stage are left out.
  logic [QDEPTH-1:0] col_cand, row_cand, cand_scrub, cand_open;
  logic [QDEPTH-1:0][BANK_IDX_W-1:0] cand_bank;
  logic [QDEPTH-1:0][LEVEL_W-1:0] level;
  logic [QDEPTH-1:0][QDEPTH-1:0] older, beaten;

  always_comb begin
    for (int i = 0; i < QDEPTH; i++) begin
      q_entry_t entry;
      logic valid, win, hit, overdue, scrub, busy, base;
      entry = mode_q[i] ? writes.entry[i] : q2s_i.rd.entry[i];
      valid = mode_q[i] ? writes.valid[i] : q2s_i.rd.valid[i];
      win = mode_q[i] ? writes.win[i] : q2s_i.rd.win[i];
      hit = mode_q[i] ? writes.hit[i] : q2s_i.rd.hit[i];
      overdue = mode_q[i] ? writes.overdue[i] : q2s_i.rd.overdue[i];
      older[i] = mode_q[i] ? writes.older[i] : q2s_i.rd.older[i];
      cand_open[i] = mode_q[i] ? writes.open[i] : q2s_i.rd.open[i];
      cand_bank[i] = bank_index(entry);
      scrub = !mode_q[i] && entry.scrub;
      busy = bank_now[cand_bank[i]] || (pend_col_any && cand_bank[i] == pick_bank) ||
          (chain_q && cand_bank[i] == chain_bank) || (pend_row_any && cand_bank[i] == row_bank);
      base = traffic_en_i && valid && win && !bank_held[cand_bank[i]] && !busy;
      col_cand[i] = base && hit;
      row_cand[i] = base && !hit;
      cand_scrub[i] = scrub;
      level[i] = rank_level(scrub, overdue && !scrub, cfg_i.qos_class[entry.prio]);
    end
  end

  // Order of the candidates, the highest level first and then the oldest. One block per
  // row keeps each loop under the unroll limit of the synthesis front end.
  for (genvar i = 0; i < QDEPTH; i++) begin : g_order
    always_comb begin
      for (int j = 0; j < QDEPTH; j++) begin
        beaten[i][j] = (i != j) &&
            ((level[j] > level[i]) || ((level[j] == level[i]) && older[i][j]));
      end
    end
  end

  logic [QDEPTH-1:0] col_cand_q, row_cand_q, cand_scrub_q, cand_open_q;
  logic [QDEPTH-1:0][BANK_IDX_W-1:0] read_bank_q, write_bank_q;
  logic [QDEPTH-1:0][QDEPTH-1:0] beaten_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_cand_q   <= '0;
      row_cand_q   <= '0;
      cand_scrub_q <= '0;
      cand_open_q  <= '0;
      read_bank_q  <= '0;
      write_bank_q <= '0;
      beaten_q     <= '0;
    end else begin
      col_cand_q   <= col_cand;
      row_cand_q   <= row_cand;
      cand_scrub_q <= cand_scrub;
      cand_open_q  <= cand_open;
      for (int i = 0; i < QDEPTH; i++) begin
        read_bank_q[i]  <= bank_index(q2s_i.rd.entry[i]);
        write_bank_q[i] <= bank_index(q2s_i.wr.entry[i]);
      end
      beaten_q <= beaten;
    end
  end

  // Bank table and idle precharge
  logic [BANKS_PER_SC-1:0] bank_open, bank_open_next, idle_allowed;
  logic [BANKS_PER_SC-1:0][ROW_W-1:0] bank_row, bank_row_next;
  logic [BANK_IDX_W-1:0] idle_bank;
  logic idle_valid;
  decision_t dec_q, dec_d;

  always_comb begin
    for (int b = 0; b < BANKS_PER_SC; b++) begin
      idle_allowed[b] = traffic_en_i && !bank_now[b] && !maint_i.rank_hold[b/RANK_BANKS] &&
                        (timing_ok_i[0].pre[b] || timing_ok_i[1].pre[b]);
    end
  end

  lmb_sched_bank u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .idle_close_i  (cfg_i.page_policy != PAGE_OPEN),
      .page_idle_i   (cfg_i.page_idle),
      .idle_allowed_i(idle_allowed),
      .col_valid_i   (dec_q.col_valid),
      .col_ap_i      (dec_q.col_ap),
      .col_bank_i    (dec_q.col_bank),
      .other_valid_i (dec_q.row_valid),
      .other_cmd_i   (dec_q.row_cmd),
      .open_o        (bank_open),
      .row_o         (bank_row),
      .open_next_o   (bank_open_next),
      .row_next_o    (bank_row_next),
      .idle_valid_o  (idle_valid),
      .idle_bank_o   (idle_bank)
  );

  // Limits that a command on cmd_o in slot e leaves met for the later slot of the cycle
  // after next, 10 - 2e tCK on. The set before a swap is left out, because these only keep
  // the pick stage from picks that the issue stage would refuse.
  logic [CMD_SLOTS-1:0] ccd_s_met, rrd_s_met, rrd_l_met;
  logic [CMD_SLOTS-1:0] wtr_rank_met, wtr_s_met, wtr_l_met, rtw_met;
  logic [CMD_SLOTS-1:0][1:0] ccd_l_met, rank_turn_met;  // by direction, 1 for writes

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ccd_s_met     <= '0;
      rrd_s_met     <= '0;
      rrd_l_met     <= '0;
      wtr_rank_met  <= '0;
      wtr_s_met     <= '0;
      wtr_l_met     <= '0;
      rtw_met       <= '0;
      ccd_l_met     <= '0;
      rank_turn_met <= '0;
    end else begin
      for (int e = 0; e < CMD_SLOTS; e++) begin
        logic [TCK_W-1:0] gap;
        gap = TCK_W'(10 - 2 * e);
        ccd_s_met[e]     <= cfg_i.timing.t_ccd_s <= gap;
        rrd_s_met[e]     <= cfg_i.timing.t_rrd_s <= gap;
        rrd_l_met[e]     <= cfg_i.timing.t_rrd_l <= gap;
        wtr_rank_met[e]  <= cfg_i.timing.t_wtr_rank <= gap;
        wtr_s_met[e]     <= cfg_i.timing.t_wtr_s <= gap;
        wtr_l_met[e]     <= cfg_i.timing.t_wtr_l <= gap;
        rtw_met[e]       <= cfg_i.timing.t_rtw <= gap;
        ccd_l_met[e]     <= {cfg_i.timing.t_ccd_l_wr <= gap, cfg_i.timing.t_ccd_l <= gap};
        rank_turn_met[e] <= {cfg_i.timing.t_wtw_rank <= gap, cfg_i.timing.t_rtr_rank <= gap};
      end
    end
  end

  // Turnaround limits met behind the column on cmd_o, for a candidate of the other direction
  logic [CMD_SLOTS-1:0] turn_met_rank, turn_met_group, turn_met_bank_group;

  always_comb begin
    for (int e = 0; e < CMD_SLOTS; e++) begin
      turn_met_rank[e]       = col_write_now ? wtr_rank_met[e] : rtw_met[e];
      turn_met_group[e]      = col_write_now ? wtr_s_met[e] : rtw_met[e];
      turn_met_bank_group[e] = col_write_now ? wtr_l_met[e] : rtw_met[e];
    end
  end

  // Pick stage. The permissions of timing_ahead_i are for the cycle in which the pick issues,
  // but they count neither the commands on cmd_o now nor those of the issue stage. The issue
  // stage rules on the picks exactly. Here we only keep out the picks that it would
  // certainly refuse: the bypass rules against the issue stage, and a column or ACT that a
  // column or ACT on cmd_o now holds off for both slots of the cycle after next.
  logic [BANKS_PER_SC-1:0] col_early, row_early;

  always_comb begin
    for (int b = 0; b < BANKS_PER_SC; b++) begin
      logic [RANK_W-1:0] rank;
      logic [  BG_W-1:0] bg;
      logic free, write, col_clear, act_clear;
      rank = RANK_W'(b / RANK_BANKS);
      bg = BG_W'((b / NUM_BA) % NUM_BG);
      write = bank_write_q[b];
      if (!col_now) col_clear = 1'b1;
      else if (col_write_now != write) begin
        if (col_rank_now != rank) col_clear = turn_met_rank[col_slot_now];
        else if (col_bg_now != bg) col_clear = turn_met_group[col_slot_now];
        else col_clear = turn_met_bank_group[col_slot_now];
      end else if (col_rank_now != rank) col_clear = rank_turn_met[col_slot_now][write];
      else if (col_bg_now != bg) col_clear = ccd_s_met[col_slot_now];
      else col_clear = ccd_l_met[col_slot_now][write];
      if (!act_any_now || act_rank_now != rank) act_clear = 1'b1;
      else if (act_bg_now != bg) act_clear = rrd_s_met[act_slot_now];
      else act_clear = rrd_l_met[act_slot_now];
      free = traffic_en_i && !bank_now[b] && !bank_held[b] && !yield_q[rank] && !rank_cmd_now[rank];
      col_early[b] = free && col_clear &&
          (write ? (timing_ahead_i[0].wr[b] || timing_ahead_i[1].wr[b]) :
                   (timing_ahead_i[0].rd[b] || timing_ahead_i[1].rd[b]));
      row_early[b] = free && (bank_open[b] ? (timing_ahead_i[0].pre[b] || timing_ahead_i[1].pre[b]) :
          ((timing_ahead_i[0].act[b] || timing_ahead_i[1].act[b]) &&
           act_clear));
    end
  end

  logic [QDEPTH-1:0] col_go, row_go;

  always_comb begin
    for (int i = 0; i < QDEPTH; i++) begin
      logic [BANK_IDX_W-1:0] bank;
      logic ready, clash, rank_clash;
      bank = cand_write_q[i] ? write_bank_q[i] : read_bank_q[i];
      ready = !cand_write_q[i] || slot_ready_i[i];
      clash = (pend_col_any && bank == pick_bank) || (chain_q && bank == chain_bank) ||
          (pend_row_any && bank == row_bank);
      rank_clash = pend_row_any && bank[BANK_IDX_W-1-:RANK_W] == row_bank[BANK_IDX_W-1-:RANK_W] &&
          row_open == cand_open_q[i];
      col_go[i] = col_cand_q[i] && ready && col_early[bank] && !clash && !pend_col_any &&
          !(scrub_hold_i && cand_scrub_q[i]);
      row_go[i] = row_cand_q[i] && ready && row_early[bank] && !clash && !rank_clash;
    end
  end

  logic [QDEPTH-1:0] col_pick, row_pick;

  lmb_sched_pick u_col_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cand_i  (col_go),
      .beaten_i(beaten_q),
      .pick_o  (col_pick)
  );

  lmb_sched_pick u_row_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cand_i  (row_go),
      .beaten_i(beaten_q),
      .pick_o  (row_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_col_rd_q <= '0;
      pend_col_wr_q <= '0;
      pend_row_rd_q <= '0;
      pend_row_wr_q <= '0;
    end else begin
      pend_col_rd_q <= col_pick & ~cand_write_q;
      pend_col_wr_q <= col_pick & cand_write_q;
      pend_row_rd_q <= row_pick & ~cand_write_q;
      pend_row_wr_q <= row_pick & cand_write_q;
    end
  end

  // Issue stage. Picked entries, read from the queues as they are now. Their banks come
  // from the registers of the candidate stage, which hold the same requests, so that the
  // permission lookups do not wait for the queue outputs.
  logic [QIDX_W-1:0] pick_index, col_index;
  logic pick_write, pick_more, pick_ready, col_write, col_more;

  always_comb begin
    pick_entry = '0;
    pick_index = '0;
    pick_more  = 1'b0;
    pick_ready = 1'b0;
    pick_bank  = '0;
    row_entry  = '0;
    row_open   = 1'b0;
    row_bank   = '0;
    for (int i = 0; i < QDEPTH; i++) begin
      if (pend_col_rd_q[i]) begin
        pick_entry = pick_entry | q2s_i.rd.entry[i];
        pick_bank  = pick_bank | read_bank_q[i];
        pick_more  = pick_more | q2s_i.rd.more_hits[i];
        pick_ready = 1'b1;
      end
      if (pend_col_wr_q[i]) begin
        pick_entry = pick_entry | writes.entry[i];
        pick_bank  = pick_bank | write_bank_q[i];
        pick_more  = pick_more | writes.more_hits[i];
        pick_ready = pick_ready | slot_ready_i[i];
      end
      if (pend_col_rd_q[i] || pend_col_wr_q[i]) pick_index = pick_index | QIDX_W'(i);
      if (pend_row_rd_q[i]) begin
        row_entry = row_entry | q2s_i.rd.entry[i];
        row_bank  = row_bank | read_bank_q[i];
        row_open  = row_open | q2s_i.rd.open[i];
      end
      if (pend_row_wr_q[i]) begin
        row_entry = row_entry | writes.entry[i];
        row_bank  = row_bank | write_bank_q[i];
        row_open  = row_open | writes.open[i];
      end
    end
  end

  assign pick_write = (pend_col_wr_q != '0);

  // Permissions per bank for the slots of the next cycle, with the commands on cmd_o now
  // and the holds and yield of maintenance folded in
  logic [CMD_SLOTS-1:0][BANKS_PER_SC-1:0] rd_perm, wr_perm, row_perm, idle_perm;

  always_comb begin
    for (int s = 0; s < CMD_SLOTS; s++) begin
      for (int b = 0; b < BANKS_PER_SC; b++) begin
        logic [RANK_W-1:0] rank;
        logic free;
        rank = RANK_W'(b / RANK_BANKS);
        free = traffic_en_i && !bank_now[b] && !bank_held[b] && !yield_q[rank];
        rd_perm[s][b] = free && !col_now && timing_ok_i[s].rd[b];
        wr_perm[s][b] = free && !col_now && timing_ok_i[s].wr[b];
        row_perm[s][b] = free && (bank_open[b] ? (timing_ok_i[s].pre[b] && !pre_now[rank]) :
                                                 (timing_ok_i[s].act[b] && !act_now[rank]));
        idle_perm[s][b] = traffic_en_i && !bank_now[b] && !maint_i.rank_hold[rank] &&
            !yield_q[rank] && !pre_now[rank] && timing_ok_i[s].pre[b];
      end
    end
  end

  logic [CMD_SLOTS-1:0] pick_ok, chain_ok, col_ok, row_ok;

  always_comb begin
    for (int s = 0; s < CMD_SLOTS; s++) begin
      pick_ok[s]  = pick_write ? wr_perm[s][pick_bank] : rd_perm[s][pick_bank];
      chain_ok[s] = chain_write_q ? wr_perm[s][chain_bank] : rd_perm[s][chain_bank];
      row_ok[s]   = row_perm[s][row_bank];
    end
  end

  // Scrub hold of the issue stage, a cycle after the pick stage saw it
  logic scrub_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) scrub_hold_q <= 1'b0;
    else scrub_hold_q <= scrub_hold_i;
  end

  // A chain stops when a hold, the yield or the scrub hold reaches its bank, or its slot
  // loses the ready level. The entry is then served through the pick again.
  logic chain_ready, chain_more, chain_stop, chain_go, pick_valid, col_valid, row_valid;

  assign chain_ready = chain_write_q ? slot_ready_i[chain_index_q] : 1'b1;
  assign chain_more  = chain_write_q ? writes.more_hits[chain_index_q] :
                                       q2s_i.rd.more_hits[chain_index_q];
  assign chain_stop  = !traffic_en_i || !chain_ready || bank_held[chain_bank] ||
      yield_q[chain_entry_q.rank] || (scrub_hold_q && !chain_write_q && chain_entry_q.scrub);
  assign chain_go = chain_q && !chain_stop && (chain_ok != '0);
  assign pick_valid  = pend_col_any && pick_ready && (pick_ok != '0) &&
                       !(scrub_hold_q && !pick_write && pick_entry.scrub);

  // The chain goes first when its burst may issue, and a pick beside it is dropped. While
  // the chain waits for its spacing, a pick of another bank may use the column slot.
  always_comb begin
    if (chain_go) begin
      col_entry = chain_entry_q;
      col_index = chain_index_q;
      col_write = chain_write_q;
      col_more  = chain_more;
      col_bank  = chain_bank;
    end else begin
      col_entry = pick_entry;
      col_index = pick_index;
      col_write = pick_write;
      col_more  = pick_more;
      col_bank  = pick_bank;
    end
  end

  assign col_ok    = chain_go ? chain_ok : pick_ok;
  assign col_valid = chain_go || pick_valid;
  assign row_valid = pend_row_any && (row_ok != '0);

  logic [HALVES-1:0] col_left, col_half_bit;
  logic [1:0] col_half;
  logic [1:0] col_pair;
  logic [SECT_W-1:0] col_sect;
  logic col_last, col_ap, col_bc8;

  assign col_left     = halves_left(col_entry.mask, col_entry.done);
  assign col_half_bit = lowest_bit(col_left);

  always_comb begin
    col_half = '0;
    for (int h = 0; h < HALVES; h++) begin
      if (col_half_bit[h]) col_half = 2'(h);
    end
  end

  // A half with only its upper sector is a BC8 burst with C3 set
  assign col_pair = col_entry.mask[{col_half, 1'b0}+:2];
  assign col_bc8  = (col_pair != 2'b11);
  assign col_sect = {col_half, (col_pair == 2'b10)};
  assign col_last = ((col_left & ~col_half_bit) == '0);
  assign col_ap   = (cfg_i.page_policy == PAGE_CLOSED) && col_last && !col_more;

  // The maintenance command goes first, into slot 0 when it may. PDX and SRX need no yield,
  // because a rank in power-down or self-refresh has no other permission.
  logic maint_go, maint_slot;

  assign maint_go = maint_active && (maint_i.ok != '0) && !rank_now[maint_i.cmd.rank] &&
                    (yield_q[maint_i.cmd.rank] || maint_i.cmd.cmd inside {CMD_PDX, CMD_SRX});
  assign maint_slot = !maint_i.ok[0];

  // The column command takes slot 0 when it may and the offer leaves it free, else slot 1.
  // Beside a granted offer it is dropped when its slot is taken, and picked again later.
  logic col_slot, col_issue;

  always_comb begin
    if (maint_go) begin
      col_slot  = !maint_slot;
      col_issue = col_valid && col_ok[!maint_slot];
    end else begin
      col_slot  = !col_ok[0];
      col_issue = col_valid;
    end
  end

  // Second command. Maintenance goes first, then the row pick, then an idle precharge.
  logic other_ok, other_slot;
  other_e other;
  dram_cmd_t other_cmd;
  logic [CMD_SLOTS-1:0] slot_free;

  assign slot_free = col_issue ? (col_slot ? 2'b01 : 2'b10) : 2'b11;

  always_comb begin
    logic [CMD_SLOTS-1:0] ok_row, ok_idle;
    logic idle_go;
    idle_go = idle_valid && !(col_issue && col_bank == idle_bank) &&
        !(chain_q && chain_bank == idle_bank);
    for (int s = 0; s < CMD_SLOTS; s++) ok_idle[s] = idle_perm[s][idle_bank];
    ok_row    = row_valid ? (row_ok & slot_free) : '0;
    ok_idle   = idle_go ? (ok_idle & slot_free) : '0;

    other     = OTHER_NONE;
    other_ok  = 1'b0;
    other_cmd = '0;
    if (maint_go) begin
      other     = OTHER_MAINT;
      other_ok  = 1'b1;
      other_cmd = maint_i.cmd;
    end else if (ok_row != '0) begin
      other          = OTHER_ROW;
      other_ok       = 1'b1;
      other_cmd.cmd  = row_open ? CMD_PRE : CMD_ACT;
      other_cmd.rank = row_entry.rank;
      other_cmd.bg   = row_entry.bg;
      other_cmd.ba   = row_entry.ba;
      other_cmd.row  = row_open ? '0 : row_entry.row;
    end else if (ok_idle != '0) begin
      other = OTHER_IDLE;
      other_ok = 1'b1;
      other_cmd.cmd = CMD_PRE;
      {other_cmd.rank, other_cmd.bg, other_cmd.ba} = idle_bank;
    end
    unique case (other)
      OTHER_MAINT: other_slot = maint_slot;
      OTHER_ROW:   other_slot = !ok_row[0];
      OTHER_IDLE:  other_slot = !ok_idle[0];
      default:     other_slot = 1'b0;
    endcase
  end

  assign grant = maint_go;

  // Commands of the next cycle
  always_comb begin
    cmd_d = '0;
    if (col_issue) begin
      cmd_d[col_slot].cmd   = col_write ? CMD_WR : CMD_RD;
      cmd_d[col_slot].rank  = col_entry.rank;
      cmd_d[col_slot].bg    = col_entry.bg;
      cmd_d[col_slot].ba    = col_entry.ba;
      cmd_d[col_slot].row   = col_entry.row;
      cmd_d[col_slot].col   = {col_entry.col_block, col_sect};
      cmd_d[col_slot].ap    = col_ap;
      cmd_d[col_slot].bc8   = col_bc8;
      cmd_d[col_slot].tag   = col_entry.tag;
      cmd_d[col_slot].sect  = col_sect;
      cmd_d[col_slot].last  = col_last;
      cmd_d[col_slot].scrub = !col_write && col_entry.scrub;
    end
    if (other_ok) cmd_d[other_slot] = other_cmd;
  end

  // Chain state. A pick whose burst issues and is not its entry's last starts a chain unless
  // one is running. The queue takes the halves of the bursts a cycle after cmd_o, so the
  // chain keeps its own copy of them.
  logic chain_d, chain_write_d;
  logic [QIDX_W-1:0] chain_index_d;
  q_entry_t chain_entry_d;

  always_comb begin
    chain_d       = chain_q;
    chain_write_d = chain_write_q;
    chain_index_d = chain_index_q;
    chain_entry_d = chain_entry_q;
    if (col_issue && chain_go) begin
      chain_d = !col_last;
      chain_entry_d.done = chain_entry_q.done | col_half_bit;
    end else if (col_issue && !chain_q && !col_last) begin
      chain_d            = 1'b1;
      chain_write_d      = pick_write;
      chain_index_d      = pick_index;
      chain_entry_d      = pick_entry;
      chain_entry_d.done = pick_entry.done | col_half_bit;
    end else if (chain_stop) begin
      chain_d = 1'b0;
    end
  end

  // Decisions for the queues, registered with the commands
  always_comb begin
    dec_d.col_valid = col_issue;
    dec_d.col_write = col_write;
    dec_d.col_index = col_index;
    dec_d.col_last  = col_last;
    dec_d.col_ap    = col_ap;
    dec_d.col_bank  = col_bank;
    dec_d.col_mask  = col_entry.mask;
    dec_d.row_valid = other_ok;
    dec_d.row_cmd   = other_cmd;
  end

  // Ranks with requests queued or, after a retirement, maybe still on their way
  logic [NUM_RANKS-1:0] rank_queued, rank_settling, retire_rise;

  always_comb begin
    rank_queued = '0;
    for (int i = 0; i < QDEPTH; i++) begin
      if (q2s_i.rd.valid[i]) rank_queued[q2s_i.rd.entry[i].rank] = 1'b1;
      if (q2s_i.wr.valid[i]) rank_queued[q2s_i.wr.entry[i].rank] = 1'b1;
    end
    // The cycle in which the bit rises counts as well, before the count restarts
    for (int r = 0; r < NUM_RANKS; r++) begin
      retire_rise[r]   = setup_seen_q && !setup_i && retire_i[r] && !retire_q[r];
      rank_settling[r] = (settle_q[r] != SETTLE_W'(SETTLE)) || retire_rise[r];
    end
  end

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q         <= '0;
      dec_q         <= '0;
      chain_q       <= 1'b0;
      chain_write_q <= 1'b0;
      chain_index_q <= '0;
      chain_entry_q <= '0;
      yield_q       <= '0;
      drain_q       <= 1'b0;
      retire_q      <= '0;
      settle_q      <= {NUM_RANKS{SETTLE_W'(SETTLE)}};
      setup_seen_q  <= 1'b0;
    end else begin
      cmd_q         <= cmd_d;
      dec_q         <= dec_d;
      chain_q       <= chain_d;
      chain_write_q <= chain_write_d;
      chain_index_q <= chain_index_d;
      chain_entry_q <= chain_entry_d;
      yield_q       <= yield_d;
      drain_q       <= drain_d;
      retire_q      <= retire_i;
      setup_seen_q  <= setup_seen_q || setup_i;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (retire_rise[r]) settle_q[r] <= '0;
        else if (rank_settling[r] && q2s_i.rd.count != (QIDX_W + 1)'(QDEPTH)) begin
          settle_q[r] <= settle_q[r] + 1'b1;
        end
      end
    end
  end

  assign cmd_o = cmd_q;
  assign idle_o = !q2s_i.busy && (cmd_q == '0) && !col_issue && !other_ok && !pend_col_any &&
                  !chain_q && !pend_row_any && (col_cand_q == '0) && (row_cand_q == '0);

  // The table handed to maintenance already includes the commands on cmd_o now
  always_comb begin
    stat_o           = '0;
    stat_o.grant     = grant;
    stat_o.rank_busy = rank_queued | rank_settling;
    stat_o.bank_open = bank_open_next;
  end

  // Reports to the queues, one cycle after the decision, with the commands on cmd_o. A
  // slot may drop its ready level and mask once its last WR is on cmd_o, so the slot of a
  // WR reported now shows the levels it was decided with.
  always_comb begin
    s2q_o             = '0;
    s2q_o.col_valid   = dec_q.col_valid;
    s2q_o.col_write   = dec_q.col_write;
    s2q_o.col_index   = dec_q.col_index;
    s2q_o.col_last    = dec_q.col_last;
    s2q_o.col_ap      = dec_q.col_ap;
    s2q_o.col_bank    = dec_q.col_bank;
    s2q_o.row_valid   = dec_q.row_valid;
    s2q_o.row_cmd     = dec_q.row_cmd.cmd;
    s2q_o.row_bank    = {dec_q.row_cmd.rank, dec_q.row_cmd.bg, dec_q.row_cmd.ba};
    s2q_o.row_row     = dec_q.row_cmd.row;
    s2q_o.bank_open   = bank_open;
    s2q_o.bank_row    = bank_row;
    s2q_o.slot_ready  = slot_ready_i;
    s2q_o.slot_urgent = slot_urgent_i;
    s2q_o.slot_mask   = slot_mask_i;
    if (dec_q.col_valid && dec_q.col_write) begin
      s2q_o.slot_ready[dec_q.col_index] = 1'b1;
      s2q_o.slot_mask[dec_q.col_index]  = dec_q.col_mask;
    end
  end

  lmb_sched_check u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .active_i   (traffic_en_i || setup_i),
      .cmd_d_i    (cmd_d),
      .cmd_q_i    (cmd_q),
      .timing_ok_i(timing_ok_i),
      .bank_open_i(bank_open_next),
      .bank_row_i (bank_row_next),
      .maint_i    (maint_i),
      .grant_i    (grant)
  );

  `LMB_ASSERT_ONEHOT0(a_pending_column, pend_col_rd_q | pend_col_wr_q, clk_i, rst_ni)
  `LMB_ASSERT(a_pending_one_class, (pend_col_rd_q == '0) || (pend_col_wr_q == '0), clk_i, rst_ni)
  `LMB_ASSERT(a_no_column_to_held_bank, !col_issue || !bank_held[col_bank], clk_i, rst_ni)
  `LMB_ASSERT(a_grant_offered, !grant || maint_i.valid, clk_i, rst_ni)
  `LMB_ASSERT(a_grant_rank_clear, !grant || !col_issue || col_entry.rank != maint_i.cmd.rank,
              clk_i, rst_ni)
  `LMB_ASSERT(a_decision_on_cmd,
              !dec_q.row_valid || (cmd_q[0] == dec_q.row_cmd) || (cmd_q[1] == dec_q.row_cmd),
              clk_i, rst_ni)
  `LMB_ASSERT(a_chain_apart, !chain_q || !pend_col_any || pick_bank != chain_bank, clk_i, rst_ni)
  `LMB_ASSERT(
      a_chain_queued,
      !chain_q || (chain_write_q ? q2s_i.wr.valid[chain_index_q] : q2s_i.rd.valid[chain_index_q]),
      clk_i, rst_ni)
  `LMB_ASSERT(a_chain_not_done, !chain_q || halves_left(chain_entry_q.mask, chain_entry_q.done
              ) != '0, clk_i, rst_ni)
  `LMB_COVER(c_chain_burst, col_issue && chain_go, clk_i, rst_ni)
  `LMB_COVER(c_chain_stopped, chain_q && chain_stop && !(col_issue && chain_go), clk_i, rst_ni)
  `LMB_COVER(c_pick_beside_chain, col_issue && chain_q && !chain_go, clk_i, rst_ni)
  `LMB_COVER(c_scrub_read, cmd_d[0].scrub || cmd_d[1].scrub, clk_i, rst_ni)
  `LMB_COVER(c_column_waits_for_offer, maint_go && col_valid && !col_issue, clk_i, rst_ni)
  `LMB_COVER(c_column_dropped, pend_col_any && !col_issue, clk_i, rst_ni)

endmodule
