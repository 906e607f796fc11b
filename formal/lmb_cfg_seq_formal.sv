// Commit-boundary rules of lmb_cfg_seq, checked at its ports
`include "lmb_assert.svh"

module lmb_cfg_seq_formal
  import lmb_pkg::*;
  import lmb_cfg_pkg::*;
#(
    parameter int unsigned WAIT_CYCLES = COMMIT_WAIT_RESET,
    // Largest timing limit the neighbours use, in tCK
    parameter int unsigned LIMIT_MAX   = (1 << TCK_W) - 1
) (
    input  logic                           clk_i,
    // Sampled by the assertions as well
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           reg_rst_ni,
    input  logic                           xfer_valid_i,
    input  cfg_xfer_t                      xfer_i,
    output logic                           full_req_o,
    output logic                           done_valid_o,
    input  logic                           done_ready_i,
    output answer_t                        answer_o,
    output mem_cfg_t                       mem_cfg_o,
    output init_entry_t [INIT_ENTRIES-1:0] init_table_o,
    output logic                           link_valid_o,
    input  logic                           link_ready_i,
    output link_cfg_t                      link_cfg_o,
    output logic                           init_start_o,
    input  logic                           init_done_i,
    output logic                           setup_o,
    input  rank_stat_t                     rank_stat_i,
    output logic                           traffic_en_o
);

  // Longest commit, from the image to its answer: settle, one cycle per step,
  // the longest window and both waits
  localparam int unsigned WINDOW_MAX = (LIMIT_MAX + PHASES - 1) / PHASES + WINDOW_LAG;
  localparam int unsigned ANSWER_BOUND = SETTLE_CYCLES + 8 + WINDOW_MAX + 2 * WAIT_CYCLES;
  localparam int unsigned AGE_W = $clog2(ANSWER_BOUND + 2);
  localparam int unsigned RUN_W = $clog2(WAIT_CYCLES + 1);
  localparam int unsigned OPEN_W = $clog2(WINDOW_MAX + 2);

  typedef init_entry_t [INIT_ENTRIES-1:0] table_t;
  typedef logic [NUM_TIMING-1:0][TCK_W-1:0] limits_t;

  // Stage of each group in the commit order
  typedef enum logic [2:0] {
    STAGE_NONE,
    STAGE_TIMING,
    STAGE_REFRESH,
    STAGE_SCHED,
    STAGE_SCRUB,
    STAGE_RETIRE,
    STAGE_LINK
  } stage_e;

  // Every field is moved whole, so one free bit per field is enough to show
  // a wrong or partial move. Timing limits keep three bits, and two table
  // entries stay free.
`ifdef FORMAL
  function automatic cfg_xfer_t free_bits();
    cfg_xfer_t mask;
    mask = '0;
    mask.full = 1'b1;
    mask.ticket = 1'b1;
    mask.sc_mask = '1;
    mask.groups = '1;
    mask.init_count = '1;
    mask.init_table[0] = 32'h0000_0001;
    mask.init_table[1] = 32'h0000_0001;
    mask.link.dest_id = 1;
    mask.link.replay_timeout = 1;
    mask.mem.map.row_base = 1;
    mask.mem.capacity = 1;
    mask.mem.retired = '1;
    mask.mem.scrub_rate = 1;
    mask.mem.power.pd_en = 1'b1;
    mask.mem.power.zq_interval = 1;
    mask.mem.cl = 1;
    mask.mem.cwl = 1;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      limits_t limits;
      for (int i = 0; i < NUM_TIMING; i++) limits[i] = TCK_W'(LIMIT_MAX);
      mask.mem.sc[sc].timing = timing_set_t'(limits);
      mask.mem.sc[sc].page_policy = page_policy_e'(2'b01);
      mask.mem.sc[sc].wm_high = 1;
      mask.mem.sc[sc].qos_class = 1;
      mask.mem.sc[sc].ref_2x = 1'b1;
      mask.mem.sc[sc].t_refi = 1;
    end
    return mask;
  endfunction
`endif

  cfg_xfer_t xfer;

  // Every image carries the harness's rank-wait limit
  always_comb begin
`ifdef FORMAL
    xfer = cfg_xfer_t'(xfer_i & free_bits());
`else
    xfer = xfer_i;
`endif
    xfer.wait_limit = WAIT_LIMIT_W'(WAIT_CYCLES);
  end

  lmb_cfg_seq u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_rst_ni  (reg_rst_ni),
      .xfer_valid_i(xfer_valid_i),
      .xfer_i      (xfer),
      .full_req_o  (full_req_o),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .answer_o    (answer_o),
      .mem_cfg_o   (mem_cfg_o),
      .init_table_o(init_table_o),
      .link_valid_o(link_valid_o),
      .link_ready_i(link_ready_i),
      .link_cfg_o  (link_cfg_o),
      .init_start_o(init_start_o),
      .init_done_i (init_done_i),
      .setup_o     (setup_o),
      .rank_stat_i (rank_stat_i),
      .traffic_en_o(traffic_en_o)
  );

  // The checks read the settings through the same mask as the image, so the
  // solver carries only the free bits
  mem_cfg_t cfg_view;
  link_cfg_t link_view;
  table_t table_view;

`ifdef FORMAL
  function automatic mem_cfg_t cfg_bits();
    mem_cfg_t mask;
    mask = free_bits().mem;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      mask.sc[sc].timing_prev   = mask.sc[sc].timing;
      mask.sc[sc].timing_window = 1'b1;
    end
    return mask;
  endfunction

  assign cfg_view   = mem_cfg_o & cfg_bits();
  assign link_view  = link_cfg_o & free_bits().link;
  assign table_view = init_table_o & table_t'(free_bits().init_table);
`else
  assign cfg_view   = mem_cfg_o;
  assign link_view  = link_cfg_o;
  assign table_view = init_table_o;
`endif

  // Group fields
  function automatic logic [29:0] refresh_of(sc_cfg_t cfg);
    return {cfg.ref_2x, cfg.ref_sb, cfg.ref_postpone, cfg.ref_pullin, cfg.t_refi};
  endfunction

  function automatic logic [29:0] sched_of(sc_cfg_t cfg);
    return {cfg.page_policy, cfg.page_idle, cfg.wm_low, cfg.wm_high, cfg.qos_class};
  endfunction

  function automatic logic [$bits(addr_map_t)+37:0] fixed_of(mem_cfg_t cfg);
    return {cfg.map, cfg.capacity, cfg.cl, cfg.cwl};
  endfunction

  // Entries from the count on read as END
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic table_t table_of(cfg_xfer_t image);
    table_t entries;
    for (int i = 0; i < INIT_ENTRIES; i++) begin
      entries[i] = (i < int'(image.init_count)) ? init_entry_t'(image.init_table[i]) : '0;
    end
    return entries;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The first image is applied whole, with the window closed
  function automatic mem_cfg_t whole_of(mem_cfg_t image);
    mem_cfg_t cfg;
    cfg = image;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      cfg.sc[sc].timing_prev   = image.sc[sc].timing;
      cfg.sc[sc].timing_window = 1'b0;
    end
    return cfg;
  endfunction

  // Largest limit of two sets
  function automatic logic [TCK_W-1:0] largest_limit(timing_set_t set_a, timing_set_t set_b);
    limits_t limits_a, limits_b;
    logic [TCK_W-1:0] largest;
    limits_a = limits_t'(set_a);
    limits_b = limits_t'(set_b);
    largest  = '0;
    for (int i = 0; i < NUM_TIMING; i++) begin
      if (limits_a[i] > largest) largest = limits_a[i];
      if (limits_b[i] > largest) largest = limits_b[i];
    end
    return largest;
  endfunction

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
`endif

  // Commit in progress, as seen from the ports
  logic pending_q, whole_q, run_q, aborted_q;
  cfg_xfer_t image_q;
  mem_cfg_t before_q, prev_cfg_q;
  link_cfg_t before_link_q, prev_link_q;
  table_t prev_table_q;
  logic [AGE_W-1:0] age_q;
  stage_e stage_q;
  logic rate_wait_q, retire_wait_q;
  logic [RUN_W-1:0] rate_off_q, out_off_q;
  logic [NUM_SC-1:0][OPEN_W-1:0] open_q;
  logic [NUM_SC-1:0] window_was_q;
  logic prev_link_valid_q, prev_done_q, prev_take_q;
  answer_t prev_answer_q, last_answer_q;
  logic answered_q, resend_ok_q, resend_due_q, prev_reg_up_q;
  logic init_started_q, init_done_seen_q, setup_seen_q, started_q;

  logic take_image, new_answer, settling;
  logic [NUM_SC-1:0] named;
  logic [NUM_SC*NUM_RANKS-1:0] named_ranks;
  logic rate_match, out_match;
  logic [WINDOW_W-1:0] window_length;

  assign take_image = xfer_valid_i && !pending_q;
  assign new_answer = done_valid_o && (!prev_done_q || prev_take_q);
  assign named = (image_q.sc_mask == '0) ? '1 : image_q.sc_mask;
  assign settling = pending_q && (age_q <= AGE_W'(SETTLE_CYCLES + 1));

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      named_ranks[sc*NUM_RANKS+:NUM_RANKS] = {NUM_RANKS{named[sc]}};
    end
  end

  always_comb begin
    rate_match = 1'b1;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (named[sc] && (rank_stat_i.ref_2x[sc] != cfg_view.sc[sc].ref_2x)) rate_match = 1'b0;
    end
  end

  assign out_match = ((rank_stat_i.out ^ cfg_view.retired) & named_ranks) == '0;

  // Window rule: ceil(L / 4) + 2 memory cycles, L the largest limit of the set
  // in force at the image and of the image's set, over the named sub-channels
  always_comb begin
    logic [TCK_W-1:0] largest;
    largest = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      logic [TCK_W-1:0] limit;
      limit = largest_limit(before_q.sc[sc].timing, image_q.mem.sc[sc].timing);
      if (named[sc] && (limit > largest)) largest = limit;
    end
    window_length = WINDOW_W'(((32'(largest) + PHASES - 1) >> $clog2(PHASES)) + WINDOW_LAG);
  end

  // Changes against the previous cycle, by group
  logic change_timing, change_refresh, change_sched, change_scrub, change_retire, change_link;
  logic change_fixed, change_any, window_open;
  logic [6:1] changes;

  always_comb begin
    change_timing  = 1'b0;
    change_refresh = cfg_view.power != prev_cfg_q.power;
    change_sched   = 1'b0;
    window_open    = 1'b0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      change_timing |= {cfg_view.sc[sc].timing_window, cfg_view.sc[sc].timing_prev,
                        cfg_view.sc[sc].timing} != {prev_cfg_q.sc[sc].timing_window,
                        prev_cfg_q.sc[sc].timing_prev, prev_cfg_q.sc[sc].timing};
      change_refresh |= refresh_of(cfg_view.sc[sc]) != refresh_of(prev_cfg_q.sc[sc]);
      change_sched |= sched_of(cfg_view.sc[sc]) != sched_of(prev_cfg_q.sc[sc]);
      window_open |= cfg_view.sc[sc].timing_window;
    end
  end

  assign change_scrub  = cfg_view.scrub_rate != prev_cfg_q.scrub_rate;
  assign change_retire = cfg_view.retired != prev_cfg_q.retired;
  assign change_link   = (link_view != prev_link_q) || (link_valid_o && !prev_link_valid_q);
  logic [$bits(addr_map_t)+37:0] fixed_now, fixed_prev, fixed_before;

  assign fixed_now = fixed_of(cfg_view);
  assign fixed_prev = fixed_of(prev_cfg_q);
  assign fixed_before = fixed_of(before_q);
  assign change_fixed = (fixed_now != fixed_prev) || (table_view != prev_table_q);
  assign changes = {
    change_link, change_retire, change_scrub, change_sched, change_refresh, change_timing
  };
  assign change_any = (changes != '0) || change_fixed;

  // Lowest and highest stage changed in this cycle
  stage_e change_low, change_high;

  always_comb begin
    change_low  = STAGE_NONE;
    change_high = STAGE_NONE;
    for (int stage = 6; stage >= 1; stage--) begin
      if (changes[stage]) change_low = stage_e'(stage);
    end
    for (int stage = 1; stage <= 6; stage++) begin
      if (changes[stage]) change_high = stage_e'(stage);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q         <= 1'b0;
      whole_q           <= 1'b0;
      run_q             <= 1'b0;
      aborted_q         <= 1'b0;
      image_q           <= '0;
      before_q          <= '0;
      before_link_q     <= '0;
      prev_cfg_q        <= '0;
      prev_link_q       <= '0;
      prev_table_q      <= '0;
      age_q             <= '0;
      stage_q           <= STAGE_NONE;
      rate_wait_q       <= 1'b0;
      retire_wait_q     <= 1'b0;
      rate_off_q        <= '0;
      out_off_q         <= '0;
      open_q            <= '0;
      window_was_q      <= '0;
      prev_link_valid_q <= 1'b0;
      prev_done_q       <= 1'b0;
      prev_take_q       <= 1'b0;
      prev_answer_q     <= '0;
      last_answer_q     <= '0;
      answered_q        <= 1'b0;
      resend_ok_q       <= 1'b0;
      resend_due_q      <= 1'b0;
      prev_reg_up_q     <= 1'b1;
      init_started_q    <= 1'b0;
      init_done_seen_q  <= 1'b0;
      setup_seen_q      <= 1'b0;
      started_q         <= 1'b0;
    end else begin
      // Image and the settings in force when it arrived
      if (take_image) begin
        pending_q     <= 1'b1;
        whole_q       <= full_req_o;
        run_q         <= traffic_en_o;
        aborted_q     <= !reg_rst_ni;
        image_q       <= xfer;
        before_q      <= cfg_view;
        before_link_q <= link_view;
        age_q         <= AGE_W'(1);
        stage_q       <= STAGE_NONE;
        rate_wait_q   <= 1'b0;
        retire_wait_q <= 1'b0;
      end else if (pending_q) begin
        if (new_answer) pending_q <= 1'b0;
        if (age_q != '1) age_q <= age_q + 1'b1;
        if (!reg_rst_ni && (age_q <= AGE_W'(SETTLE_CYCLES))) aborted_q <= 1'b1;
        if (change_high > stage_q) stage_q <= change_high;
        rate_wait_q   <= (rate_wait_q || change_refresh) && !rate_match;
        retire_wait_q <= (retire_wait_q || change_retire) && !out_match;
      end

      // Consecutive cycles with the ranks away from the settings
      // counted from the image or the group's change, whichever is later
      if (rate_match || take_image) rate_off_q <= '0;
      else if (change_refresh) rate_off_q <= RUN_W'(1);
      else if (rate_off_q != RUN_W'(WAIT_CYCLES)) rate_off_q <= rate_off_q + 1'b1;
      if (out_match || take_image) out_off_q <= '0;
      else if (change_retire) out_off_q <= RUN_W'(1);
      else if (out_off_q != RUN_W'(WAIT_CYCLES)) out_off_q <= out_off_q + 1'b1;

      for (int sc = 0; sc < NUM_SC; sc++) begin
        window_was_q[sc] <= cfg_view.sc[sc].timing_window;
        if (!cfg_view.sc[sc].timing_window) open_q[sc] <= '0;
        else if (open_q[sc] != '1) open_q[sc] <= open_q[sc] + 1'b1;
      end

      prev_cfg_q        <= cfg_view;
      prev_link_q       <= link_view;
      prev_table_q      <= table_view;
      prev_link_valid_q <= link_valid_o;
      prev_done_q       <= done_valid_o;
      prev_take_q       <= done_valid_o && done_ready_i;
      prev_answer_q     <= answer_o;

      // Answers, and the one due again after a register-domain reset
      if (new_answer) begin
        last_answer_q <= answer_o;
        answered_q    <= 1'b1;
      end
      if (!reg_rst_ni || !prev_reg_up_q) resend_ok_q <= 1'b1;
      else if (new_answer) resend_ok_q <= 1'b0;
      prev_reg_up_q <= reg_rst_ni;
      resend_due_q <= reg_rst_ni && !prev_reg_up_q && !pending_q && !xfer_valid_i &&
          (answered_q || new_answer);

      // Bring-up
      started_q <= 1'b1;
      if (init_start_o) init_started_q <= 1'b1;
      if (init_done_i && init_started_q) init_done_seen_q <= 1'b1;
      if (setup_o && rank_stat_i.setup_done) setup_seen_q <= 1'b1;
    end
  end

  // Neighbour rules
  // Some are read only by the formal branch
  /* verilator lint_off UNUSEDSIGNAL */
  logic xfer_legal, init_legal;

  assign xfer_legal = !xfer_valid_i ||
      (!pending_q && !done_valid_o && (!xfer_i.full || full_req_o));
  assign init_legal = (!init_done_i || init_started_q) && (!init_done_seen_q || init_done_i);

  // Nothing changes between commits, nor while an image settles
  logic quiet_ok, settle_ok;

  assign quiet_ok = pending_q || !change_any;
  assign settle_ok = !settling || (cfg_view == before_q && link_view == before_link_q &&
                                   table_view == prev_table_q);

  // An aborted image changes nothing
  logic abort_ok;

  assign abort_ok = !(pending_q && aborted_q) ||
      (cfg_view == before_q && link_view == before_link_q && !change_any);

  // A live commit changes one group per cycle, in the fixed order, each after
  // the one before is complete, and only to the image's values on the named
  // sub-channels
  logic order_ok, one_group_ok, after_wait_ok, fixed_ok;
  logic [NUM_SC-1:0] group_sc;
  logic group_ok;

  assign order_ok = whole_q || !pending_q || change_low == STAGE_NONE || (change_low >= stage_q);
  assign one_group_ok = whole_q || !pending_q || ((changes & (changes - 1'b1)) == '0);
  assign after_wait_ok = whole_q || !pending_q ||
      ((!(change_refresh || change_sched || change_scrub || change_retire || change_link) ||
        (window_was_q == '0)) &&
       (!(change_sched || change_scrub || change_retire || change_link) || !rate_wait_q) &&
       (!change_link || !retire_wait_q));
  assign fixed_ok = whole_q || !change_fixed;

  logic [NUM_SC-1:0] refresh_sc, sched_sc, timing_sc;

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      logic allowed;
      allowed = named[sc] && pending_q && !whole_q;
      refresh_sc[sc] = (allowed && image_q.groups[GRP_REFRESH]) ?
          refresh_of(cfg_view.sc[sc]) == refresh_of(image_q.mem.sc[sc]) : 1'b0;
      refresh_sc[sc] |= refresh_of(cfg_view.sc[sc]) == refresh_of(prev_cfg_q.sc[sc]);
      sched_sc[sc] = (allowed && image_q.groups[GRP_SCHED]) ?
          sched_of(cfg_view.sc[sc]) == sched_of(image_q.mem.sc[sc]) : 1'b0;
      sched_sc[sc] |= sched_of(cfg_view.sc[sc]) == sched_of(prev_cfg_q.sc[sc]);
      timing_sc[sc] = (allowed && image_q.groups[GRP_TIMING]) ?
          cfg_view.sc[sc].timing == image_q.mem.sc[sc].timing : 1'b0;
      timing_sc[sc] |= cfg_view.sc[sc].timing == prev_cfg_q.sc[sc].timing;
      group_sc[sc] = refresh_sc[sc] && sched_sc[sc] && timing_sc[sc];
    end
  end

  assign group_ok = whole_q || (group_sc == '1 &&
      (cfg_view.power == prev_cfg_q.power ||
       (pending_q && image_q.groups[GRP_REFRESH] && cfg_view.power == image_q.mem.power)) &&
      (cfg_view.scrub_rate == prev_cfg_q.scrub_rate ||
       (pending_q && image_q.groups[GRP_SCRUB] && cfg_view.scrub_rate == image_q.mem.scrub_rate)) &&
      (cfg_view.retired == prev_cfg_q.retired ||
       (pending_q && image_q.groups[GRP_RETIRE] &&
        cfg_view.retired == ((prev_cfg_q.retired & ~named_ranks) |
                              (image_q.mem.retired & named_ranks)))) &&
      (link_view == prev_link_q ||
       (pending_q && image_q.groups[GRP_LINK] && link_view == image_q.link)));

  // Timing window: opens with the image's set in force and the set of the
  // image's arrival as the previous one, holds both, closes after exactly the
  // window length, and leaves both sets equal
  logic [NUM_SC-1:0] window_rise_sc, window_hold_sc, window_length_sc, window_closed_sc;
  logic window_rise_ok, window_hold_ok, window_length_ok, window_closed_ok;

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      window_rise_sc[sc] = !(cfg_view.sc[sc].timing_window && !window_was_q[sc]) ||
          (pending_q && !whole_q && named[sc] && image_q.groups[GRP_TIMING] &&
           cfg_view.sc[sc].timing == image_q.mem.sc[sc].timing &&
           cfg_view.sc[sc].timing_prev == before_q.sc[sc].timing);
      window_hold_sc[sc] = !(cfg_view.sc[sc].timing_window && window_was_q[sc]) ||
          (cfg_view.sc[sc].timing == prev_cfg_q.sc[sc].timing &&
           cfg_view.sc[sc].timing_prev == prev_cfg_q.sc[sc].timing_prev);
      window_length_sc[sc] = !(window_was_q[sc] && !cfg_view.sc[sc].timing_window) ||
          (32'(open_q[sc]) == 32'(window_length));
      window_closed_sc[sc] = cfg_view.sc[sc].timing_window ||
          cfg_view.sc[sc].timing_prev == cfg_view.sc[sc].timing;
    end
  end

  assign window_rise_ok   = window_rise_sc == '1;
  assign window_hold_ok   = window_hold_sc == '1;
  assign window_length_ok = window_length_sc == '1;
  assign window_closed_ok = window_closed_sc == '1;

  // Answers: exactly one per image with its ticket, aborted exactly when a
  // register-domain reset came within the settle time, timed out only after
  // a full wait, and otherwise applied with every named group in force.
  // Another answer only repeats the last one after a register-domain reset.
  logic answer_ok, applied_ok, timeout_ok, resend_ok, resend_due_ok, stable_ok, bound_ok;
  logic [NUM_SC-1:0] applied_sc;

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      logic take;
      take = named[sc];
      applied_sc[sc] = !cfg_view.sc[sc].timing_window &&
          (cfg_view.sc[sc].timing ==
           ((take && image_q.groups[GRP_TIMING]) ? image_q.mem.sc[sc].timing :
                                                     before_q.sc[sc].timing)) &&
          (refresh_of(cfg_view.sc[sc]) == refresh_of((take && image_q.groups[GRP_REFRESH]) ?
                                                     image_q.mem.sc[sc] : before_q.sc[sc])) &&
          (sched_of(cfg_view.sc[sc]) ==
           sched_of((take && image_q.groups[GRP_SCHED]) ? image_q.mem.sc[sc] : before_q.sc[sc]));
    end
  end

  assign answer_ok = !(new_answer && pending_q) ||
      (answer_o.ticket == image_q.ticket && answer_o.result != COMMIT_NONE &&
       ((answer_o.result == COMMIT_ABORTED) == aborted_q));
  logic applied_whole, applied_channel;
  logic [NUM_SC*NUM_RANKS-1:0] retired_new;

  assign retired_new = (before_q.retired & ~named_ranks) | (image_q.mem.retired & named_ranks);
  mem_cfg_t whole_cfg;
  table_t   whole_table;

  assign whole_cfg = whole_of(image_q.mem);
  assign whole_table = table_of(image_q);
  assign applied_whole = cfg_view == whole_cfg && link_view == image_q.link &&
      table_view == whole_table;
  assign applied_channel = fixed_now == fixed_before &&
      cfg_view.power == (image_q.groups[GRP_REFRESH] ? image_q.mem.power : before_q.power) &&
      cfg_view.scrub_rate ==
      (image_q.groups[GRP_SCRUB] ? image_q.mem.scrub_rate : before_q.scrub_rate) &&
      cfg_view.retired == (image_q.groups[GRP_RETIRE] ? retired_new : before_q.retired) &&
      link_view == (image_q.groups[GRP_LINK] ? image_q.link : before_link_q);
  assign applied_ok = !(new_answer && pending_q && answer_o.result == COMMIT_APPLIED) ||
      (whole_q ? applied_whole : (applied_sc == '1 && applied_channel));
  assign timeout_ok = !(new_answer && pending_q && answer_o.result == COMMIT_TIMEOUT) ||
      (!whole_q && !change_link && link_view == before_link_q &&
       ((image_q.groups[GRP_REFRESH] && 32'(rate_off_q) >= WAIT_CYCLES) ||
        (image_q.groups[GRP_RETIRE] && 32'(out_off_q) >= WAIT_CYCLES)));
  assign resend_ok = !(new_answer && !pending_q) ||
      (answered_q && resend_ok_q && answer_o == last_answer_q);
  assign resend_due_ok = !resend_due_q || done_valid_o;
  assign stable_ok = !(prev_done_q && !prev_take_q) || (done_valid_o && answer_o == prev_answer_q);
  assign bound_ok = !(pending_q && run_q) || (32'(age_q) <= ANSWER_BOUND);

  // Bring-up: the table only after the first image and the link settings,
  // setup only after the table, traffic only after both
  logic traffic_ok, setup_ok, init_ok;

  assign traffic_ok = !traffic_en_o || (init_done_seen_q && setup_seen_q);
  assign setup_ok = !setup_o || init_done_seen_q;
  assign init_ok = !init_start_o || (started_q && !link_valid_o && !full_req_o);
  /* verilator lint_on UNUSEDSIGNAL */

`ifdef FORMAL

  always_comb assume (rst_ni == !init_q);

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      m_xfer : assume (xfer_legal);
      m_init : assume (init_legal);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      a_quiet : assert (quiet_ok);
      a_settle : assert (settle_ok);
      a_abort : assert (abort_ok);
      a_order : assert (order_ok);
      a_one_group : assert (one_group_ok);
      a_after_wait : assert (after_wait_ok);
      a_fixed : assert (fixed_ok);
      a_group : assert (group_ok);
      a_window_rise : assert (window_rise_ok);
      a_window_hold : assert (window_hold_ok);
      a_window_length : assert (window_length_ok);
      a_window_closed : assert (window_closed_ok);
      a_answer : assert (answer_ok);
      a_applied : assert (applied_ok);
      a_timeout : assert (timeout_ok);
      a_resend : assert (resend_ok);
      a_resend_due : assert (resend_due_ok);
      a_stable : assert (stable_ok);
      a_bound : assert (bound_ok);
      a_traffic : assert (traffic_ok);
      a_setup : assert (setup_ok);
      a_init : assert (init_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      c_window : cover (window_was_q[0] && !cfg_view.sc[0].timing_window && open_q[0] > 3);
      c_one_sc : cover (cfg_view.sc[1].timing_window && !cfg_view.sc[0].timing_window);
      c_aborted : cover (new_answer && pending_q && answer_o.result == COMMIT_ABORTED);
      c_timeout : cover (new_answer && pending_q && answer_o.result == COMMIT_TIMEOUT);
      c_retired :
      cover (new_answer && pending_q && run_q && image_q.groups[GRP_RETIRE] &&
                         answer_o.result == COMMIT_APPLIED && cfg_view.retired != '0);
      c_resend : cover (new_answer && !pending_q && traffic_en_o);
    end
  end

`else

  `LMB_ASSUME(m_xfer, xfer_legal, clk_i, rst_ni)
  `LMB_ASSUME(m_init, init_legal, clk_i, rst_ni)

  `LMB_ASSERT(a_quiet, !pending_q |-> !change_any, clk_i, rst_ni)
  `LMB_ASSERT(a_settle, settle_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_abort, pending_q && aborted_q |-> abort_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_order, order_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_one_group, pending_q && !whole_q |-> $onehot0(changes) && one_group_ok, clk_i,
              rst_ni)
  `LMB_ASSERT(a_after_wait, after_wait_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_fixed, !whole_q |-> !change_fixed, clk_i, rst_ni)
  `LMB_ASSERT(a_group, group_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_window_rise, window_rise_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_window_hold, window_hold_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_window_length, window_length_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_window_closed, window_closed_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_answer, new_answer && pending_q |-> answer_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_applied, applied_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_timeout, timeout_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_resend, new_answer && !pending_q |-> resend_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_resend_due, resend_due_q |-> done_valid_o, clk_i, rst_ni)
  `LMB_ASSERT(a_stable, done_valid_o && !done_ready_i |=> done_valid_o && $stable(answer_o), clk_i,
              rst_ni)
  `LMB_ASSERT(a_bound, pending_q && run_q |-> bound_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_traffic, traffic_en_o |-> traffic_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_setup, setup_o |-> setup_ok, clk_i, rst_ni)
  `LMB_ASSERT(a_init, init_start_o |-> init_ok, clk_i, rst_ni)

`endif

endmodule
