// Mode and candidate stages of one sub-channel. The mode stage decides whether reads or
// writes are served and registers that once per entry and once per bank. The candidate stage
// registers, per entry of the class being served that is its bank's winner, whether it can
// take a column command or an ACT or PRE, its bank and which other entries outrank it.
`include "lmb_assert.svh"

module lmb_sched_cand
  import lmb_pkg::*;
  import lmb_sched_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Only the water marks and the QoS map are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  sc_cfg_t                                     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        traffic_en_i,
    input  logic                                        slot_starved_i,
    // Read side of the queues and the write side with the slot levels filled in
    /* verilator lint_off UNUSEDSIGNAL */
    input  q_side_t                                     reads_i,
    input  q_side_t                                     writes_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Each stage reads its own fields of the commands now
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_now_t                                    now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [BANKS_PER_SC-1:0]                 bank_held_i,
    input  logic     [BANKS_PER_SC-1:0]                 bank_fresh_i,
    // Banks of the picks in the issue stage and of its burst chain
    input  logic                                        pick_valid_i,
    input  logic     [  BANK_IDX_W-1:0]                 pick_bank_i,
    input  logic                                        chain_valid_i,
    input  logic     [  BANK_IDX_W-1:0]                 chain_bank_i,
    input  logic                                        row_valid_i,
    input  logic     [  BANK_IDX_W-1:0]                 row_bank_i,
    // Registered results, one per entry unless named per bank
    output logic     [      QDEPTH-1:0]                 write_o,
    output logic     [BANKS_PER_SC-1:0]                 bank_write_o,
    output logic                                        serve_write_o,   // for the burst chain
    output logic     [      QDEPTH-1:0]                 col_cand_o,
    output logic     [      QDEPTH-1:0]                 row_cand_o,
    output logic     [      QDEPTH-1:0]                 scrub_o,
    output logic     [      QDEPTH-1:0]                 open_o,
    output logic     [      QDEPTH-1:0][BANK_IDX_W-1:0] read_bank_o,
    output logic     [      QDEPTH-1:0][BANK_IDX_W-1:0] write_bank_o,
    output logic     [      QDEPTH-1:0][    QDEPTH-1:0] beaten_o,
    output logic     [BANKS_PER_SC-1:0]                 hit_waiting_o
);

  function automatic logic [QIDX_W:0] slot_mark(logic [5:0] mark);
    return (int'(mark) > QDEPTH) ? (QIDX_W + 1)'(QDEPTH) : (QIDX_W + 1)'(mark);
  endfunction

  // Row hits that won their bank, per bank and class. A scrub read does not count, because
  // it waits for the scrub rate and every other read, not only for its column timing.
  logic [BANKS_PER_SC-1:0] read_hit_bank, write_hit_bank, read_hit_bank_q, write_hit_bank_q;

  always_comb begin
    read_hit_bank  = '0;
    write_hit_bank = '0;
    for (int i = 0; i < QDEPTH; i++) begin
      if (reads_i.valid[i] && reads_i.win[i] && reads_i.hit[i] && !reads_i.entry[i].scrub) begin
        read_hit_bank[bank_index(reads_i.entry[i])] = 1'b1;
      end
      if (writes_i.valid[i] && writes_i.win[i] && writes_i.hit[i]) begin
        write_hit_bank[bank_index(writes_i.entry[i])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hit_bank_q  <= '0;
      write_hit_bank_q <= '0;
    end else begin
      read_hit_bank_q  <= read_hit_bank;
      write_hit_bank_q <= write_hit_bank;
    end
  end

  // Mode stage. Entries of held banks do not count, so that a drain does not hold the other
  // rank's reads for a whole refresh. Nor do the misses of a bank whose fresh row is kept
  // for a hit of the other class, because they cannot go before that hit. Without this, a
  // class that must be served (an urgent slot, say) could wait for good on a PRE that waits
  // for a column command of the class it keeps out.
  logic drain_q, drain_d;
  logic [QDEPTH-1:0] read_unblocked, write_unblocked, read_behind, write_behind;
  logic [BANKS_PER_SC-1:0] read_kept, write_kept;
  logic read_ready_any, write_ready_any, read_behind_any, write_behind_any;
  logic urgent_any, write_mode, base_write, finish, use_write;

  assign read_kept  = bank_fresh_i & write_hit_bank_q;
  assign write_kept = bank_fresh_i & read_hit_bank_q;

  always_comb begin
    for (int i = 0; i < QDEPTH; i++) begin
      logic [BANK_IDX_W-1:0] read_bank, write_bank;
      read_bank = bank_index(reads_i.entry[i]);
      write_bank = bank_index(writes_i.entry[i]);
      read_behind[i] = !bank_held_i[read_bank] && read_kept[read_bank] && !reads_i.hit[i];
      write_behind[i] = !bank_held_i[write_bank] && write_kept[write_bank] && !writes_i.hit[i];
      read_unblocked[i] = !bank_held_i[read_bank] && !read_behind[i];
      write_unblocked[i] = !bank_held_i[write_bank] && !write_behind[i];
    end
  end

  assign read_ready_any   = |(reads_i.valid & reads_i.ready & read_unblocked);
  assign write_ready_any  = |(writes_i.valid & writes_i.ready & write_unblocked);
  assign read_behind_any  = |(reads_i.valid & reads_i.ready & read_behind);
  assign write_behind_any = |(writes_i.valid & writes_i.ready & write_behind);
  assign urgent_any       = |writes_i.overdue;

  // Water marks above the slot count act as the slot count. A drain ends at the low mark,
  // or one slot below the high mark when the marks meet or cross, and a drain neither ends
  // nor starts until the drain state has been kept for DRAIN_STRETCH cycles. With marks that
  // meet, the drain would otherwise end and start again in alternate cycles.
  localparam int unsigned DRAIN_STRETCH = 16;
  localparam int unsigned STRETCH_W = $clog2(DRAIN_STRETCH + 1);

  logic [QIDX_W:0] low_mark, high_mark;
  logic drain_start, drain_end;
  logic [STRETCH_W-1:0] stretch_q;

  assign low_mark    = slot_mark(cfg_i.wm_low);
  assign high_mark   = slot_mark(cfg_i.wm_high);
  assign drain_start = (writes_i.count >= high_mark);
  assign drain_end   = (writes_i.count <= low_mark) && (writes_i.count < high_mark);

  always_comb begin
    drain_d = drain_q;
    if (stretch_q == STRETCH_W'(DRAIN_STRETCH)) drain_d = drain_q ? !drain_end : drain_start;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q   <= 1'b0;
      stretch_q <= STRETCH_W'(DRAIN_STRETCH);
    end else begin
      drain_q <= drain_d;
      if (drain_d != drain_q) stretch_q <= '0;
      else if (stretch_q != STRETCH_W'(DRAIN_STRETCH)) stretch_q <= stretch_q + 1'b1;
    end
  end

  // A drain whose writes all wait, for example on older reads of their blocks, lets reads
  // through so that it never deadlocks.
  assign write_mode = drain_q || slot_starved_i || urgent_any || !read_ready_any;
  assign base_write = write_mode && write_ready_any;

  // While misses of the class chosen wait behind rows kept for the other class, we serve
  // that class instead, with column commands only, until its kept hits have gone. A row
  // left kept at the end of a drain would otherwise hold the reads of its bank until the
  // next drain, and new ACTs would only keep more rows.
  assign finish    = base_write ? write_behind_any : read_behind_any;
  assign use_write = base_write != finish;

  // The mode is held once per entry in each stage, so that no single register drives every
  // candidate, and once per bank for the permission lookups of the pick stage. The keep
  // attribute stops synthesis from merging the copies again.
  logic [QDEPTH-1:0] mode_q, finish_q, cand_write_q;
  logic [BANKS_PER_SC-1:0] bank_mode_q, bank_write_q;
  logic serve_mode_q, serve_write_q;

  for (genvar i = 0; i < QDEPTH; i++) begin : g_mode
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mode_q[i]       <= 1'b0;
        finish_q[i]     <= 1'b0;
        cand_write_q[i] <= 1'b0;
      end else begin
        mode_q[i]       <= use_write;
        finish_q[i]     <= finish;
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

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serve_mode_q  <= 1'b0;
      serve_write_q <= 1'b0;
    end else begin
      serve_mode_q  <= use_write;
      serve_write_q <= serve_mode_q;
    end
  end

  // Candidate stage. Queue state counts the commands up to the previous cycle, so entries
  // of a bank with a command on cmd_o now, a pick in the issue stage or a burst chain are
  // left out.
  logic [QDEPTH-1:0] col_cand, row_cand, cand_scrub, cand_open;
  logic [QDEPTH-1:0][BANK_IDX_W-1:0] cand_bank;
  logic [QDEPTH-1:0][LEVEL_W-1:0] level;
  logic [QDEPTH-1:0][QDEPTH-1:0] older, beaten;

  always_comb begin
    for (int i = 0; i < QDEPTH; i++) begin
      q_entry_t entry;
      logic valid, win, hit, overdue, scrub, busy, base;
      entry = mode_q[i] ? writes_i.entry[i] : reads_i.entry[i];
      valid = mode_q[i] ? writes_i.valid[i] : reads_i.valid[i];
      win = mode_q[i] ? writes_i.win[i] : reads_i.win[i];
      hit = mode_q[i] ? writes_i.hit[i] : reads_i.hit[i];
      overdue = mode_q[i] ? writes_i.overdue[i] : reads_i.overdue[i];
      older[i] = mode_q[i] ? writes_i.older[i] : reads_i.older[i];
      cand_open[i] = mode_q[i] ? writes_i.open[i] : reads_i.open[i];
      cand_bank[i] = bank_index(entry);
      scrub = !mode_q[i] && entry.scrub;
      busy = now_i.bank[cand_bank[i]] || (pick_valid_i && cand_bank[i] == pick_bank_i) ||
          (chain_valid_i && cand_bank[i] == chain_bank_i) ||
          (row_valid_i && cand_bank[i] == row_bank_i);
      base = traffic_en_i && valid && win && !bank_held_i[cand_bank[i]] && !busy;
      col_cand[i] = base && hit;
      row_cand[i] = base && !hit && !finish_q[i];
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
        read_bank_q[i]  <= bank_index(reads_i.entry[i]);
        write_bank_q[i] <= bank_index(writes_i.entry[i]);
      end
      beaten_q <= beaten;
    end
  end

  assign write_o       = cand_write_q;
  assign bank_write_o  = bank_write_q;
  assign serve_write_o = serve_write_q;
  assign col_cand_o    = col_cand_q;
  assign row_cand_o    = row_cand_q;
  assign scrub_o       = cand_scrub_q;
  assign open_o        = cand_open_q;
  assign read_bank_o   = read_bank_q;
  assign write_bank_o  = write_bank_q;
  assign beaten_o      = beaten_q;
  assign hit_waiting_o = read_hit_bank_q | write_hit_bank_q;

  `LMB_ASSERT(a_candidate_one_kind, (col_cand & row_cand) == '0, clk_i, rst_ni)
  logic copies_equal;

  assign copies_equal = (cand_write_q == '0 || cand_write_q == '1) &&
      (finish_q == '0 || finish_q == '1) &&
      (bank_write_q == {BANKS_PER_SC{cand_write_q[0]}}) && (serve_write_q == cand_write_q[0]);

  `LMB_ASSERT(a_mode_copies_equal, copies_equal, clk_i, rst_ni)
  `LMB_COVER(c_drain, drain_q, clk_i, rst_ni)
  `LMB_COVER(c_drain_meets, drain_q && (low_mark >= high_mark) && drain_end, clk_i, rst_ni)
  `LMB_COVER(c_finish_reads, finish && !base_write, clk_i, rst_ni)
  `LMB_COVER(c_finish_writes, finish && base_write, clk_i, rst_ni)

endmodule
