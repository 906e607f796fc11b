// Types shared by the queues and the scheduler
package lmb_sched_pkg;

  import lmb_pkg::*;

  // Each user takes some of these
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned QDEPTH = RDQ_DEPTH;  // read entries, and write slots per sub-channel
  localparam int unsigned QIDX_W = $clog2(QDEPTH);
  localparam int unsigned HALVES = SECTORS / 2;  // 64-byte halves of a block
  localparam int unsigned BANK_IDX_W = RANK_W + BANK_W;  // rank * 32 + bank group * 4 + bank
  localparam int unsigned TIMER_W = TIMEOUT_W + 1;
  localparam int unsigned IDLE_W = 8;
  /* verilator lint_on UNUSEDPARAM */

  // One queued read or write slot as the scheduler sees it
  typedef struct packed {
    logic [TAG_W-1:0]    tag;        // read tag, or {1'b0, slot}
    logic [RANK_W-1:0]   rank;
    logic [BG_W-1:0]     bg;
    logic [BA_W-1:0]     ba;
    logic [ROW_W-1:0]    row;
    logic [MAPCOL_W-1:0] col_block;  // C9:C6
    logic [SECTORS-1:0]  mask;
    logic [HALVES-1:0]   done;       // halves already issued
    logic [PRIO_W-1:0]   prio;
    logic                scrub;      // patrol scrub read, lowest priority
  } q_entry_t;

  // One class of one sub-channel. win and more_hits are the registered stage-one
  // results, every other vector is the current state. The write side leaves
  // ready, overdue and the masks at zero, and the scheduler fills them in from
  // the slot levels.
  typedef struct packed {
    logic [QDEPTH-1:0]             valid;
    logic [QDEPTH-1:0]             ready;
    logic [QDEPTH-1:0]             overdue;    // timeout expired (reads), urgent (writes)
    logic [QDEPTH-1:0]             open;       // bank of the entry is open
    logic [QDEPTH-1:0]             hit;        // bank is open on the entry's row
    logic [QDEPTH-1:0]             win;
    logic [QDEPTH-1:0]             more_hits;
    logic [QDEPTH-1:0][QDEPTH-1:0] older;      // older[i][j]: entry j is older than entry i
    q_entry_t [QDEPTH-1:0]         entry;
    logic [QIDX_W:0]               count;
  } q_side_t;

  typedef struct packed {
    q_side_t rd;
    q_side_t wr;
    logic    busy;  // an entry is queued or a push is waiting
  } q2s_t;

  // Decisions of the commands on cmd_o now, and the bank table and slot levels the
  // queues need. Every field is registered except the slot levels.
  typedef struct packed {
    logic                               col_valid;
    logic                               col_write;
    logic [QIDX_W-1:0]                  col_index;
    logic                               col_last;
    logic                               col_ap;
    logic [BANK_IDX_W-1:0]              col_bank;
    logic                               row_valid;
    cmd_e                               row_cmd;
    logic [BANK_IDX_W-1:0]              row_bank;
    logic [ROW_W-1:0]                   row_row;
    logic [BANKS_PER_SC-1:0]            bank_open;
    logic [BANKS_PER_SC-1:0][ROW_W-1:0] bank_row;
    logic [NUM_SLOTS-1:0]               slot_ready;
    logic [NUM_SLOTS-1:0]               slot_urgent;
    logic [NUM_SLOTS-1:0][SECTORS-1:0]  slot_mask;
  } s2q_t;

  // The helpers take whole structs and use a few fields of them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_IDX_W-1:0] bank_index(q_entry_t e);
    return {e.rank, e.bg, e.ba};
  endfunction

  // Halves of a block that still need a burst
  function automatic logic [HALVES-1:0] halves_left(logic [SECTORS-1:0] mask,
                                                    logic [HALVES-1:0] done);
    logic [HALVES-1:0] used;
    for (int h = 0; h < HALVES; h++) used[h] = |mask[2*h+:2];
    return used & ~done;
  endfunction

  function automatic logic [HALVES-1:0] lowest_bit(logic [HALVES-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  // Bank state of an entry after this cycle's decisions
  function automatic logic [1:0] track_bank(logic open, logic hit, logic [BANK_IDX_W-1:0] bank,
                                            logic [ROW_W-1:0] row, s2q_t s2q);
    logic open_next, hit_next;
    open_next = open;
    hit_next  = hit;
    if (s2q.col_valid && s2q.col_ap && s2q.col_bank == bank) begin
      open_next = 1'b0;
      hit_next  = 1'b0;
    end
    if (s2q.row_valid) begin
      if (s2q.row_cmd == CMD_ACT && s2q.row_bank == bank) begin
        open_next = 1'b1;
        hit_next  = (s2q.row_row == row);
      end
      if ((s2q.row_cmd == CMD_PRE && s2q.row_bank == bank) ||
          (s2q.row_cmd == CMD_PREAB && s2q.row_bank[BANK_IDX_W-1-:RANK_W] == bank[BANK_IDX_W-1-:RANK_W]) ||
          (s2q.row_cmd == CMD_PRESB && s2q.row_bank[BANK_IDX_W-1-:RANK_W] == bank[BANK_IDX_W-1-:RANK_W] &&
           s2q.row_bank[BA_W-1:0] == bank[BA_W-1:0])) begin
        open_next = 1'b0;
        hit_next  = 1'b0;
      end
    end
    return {open_next, hit_next};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Rank level of a candidate, lowest first: a scrub read, then QoS classes 0 to 3, then
  // the same four classes overdue
  localparam int unsigned CLASSES = 4;
  localparam int unsigned LEVEL_W = 4;

  function automatic logic [LEVEL_W-1:0] rank_level(logic scrub, logic overdue,
                                                    logic [1:0] class_index);
    logic [LEVEL_W-1:0] level;
    level = LEVEL_W'(1) + LEVEL_W'(class_index) + (overdue ? LEVEL_W'(CLASSES) : '0);
    if (scrub) level = '0;
    return level;
  endfunction

  // Commands on cmd_o now, as the stages of the scheduler look them up
  typedef struct packed {
    logic                    col;        // RD or WR
    logic                    col_write;
    logic                    col_slot;
    logic [RANK_W-1:0]       col_rank;
    logic [BG_W-1:0]         col_bg;
    logic                    act_any;
    logic                    act_slot;
    logic [RANK_W-1:0]       act_rank;
    logic [BG_W-1:0]         act_bg;
    logic [NUM_RANKS-1:0]    act;        // per rank
    logic [NUM_RANKS-1:0]    pre;
    logic [NUM_RANKS-1:0]    rank;       // any command
    logic [NUM_RANKS-1:0]    rank_cmd;   // rank-level command
    logic [BANKS_PER_SC-1:0] bank;       // any command that covers the bank
  } cmd_now_t;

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

endpackage
