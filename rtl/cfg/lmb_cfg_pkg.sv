// Register map and the settings image carried from the register domain
package lmb_cfg_pkg;

  import lmb_pkg::*;

  localparam int unsigned NUM_TIMING = 27;
  localparam int unsigned NUM_GROUPS = 8;

  // Memory cycles an image settles before it is used; longer than the
  // register reset synchronizer, so a reset under the handshake is seen first
  localparam int unsigned SETTLE_CYCLES = 4;

  // Timing window: pipeline stages of its length, and the cycles added for the
  // timing unit to take new limits and for a command of the last old cycle
  localparam int unsigned WINDOW_STAGES = 4;
  localparam int unsigned WINDOW_LAG = 2;
  localparam int unsigned WINDOW_W = 11;

  // Bound on a commit step's wait for the rank states (COMMIT_WAIT), in memory cycles
  localparam int unsigned WAIT_LIMIT_W = 17;

  // Number of a request for the committed copy. A stale image is at most a few
  // requests old, far from a wrap of the count.
  localparam int unsigned COPY_SEQ_W = 4;
  localparam logic [WAIT_LIMIT_W-1:0] COMMIT_WAIT_RESET = 17'h1_0000;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_DEST_ID = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_REPLAY_TIMEOUT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT_WAIT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_MAP_SC_RANK = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_MAP_BG = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_MAP_BA = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_MAP_COL = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_MAP_ROW_BASE = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_CAPACITY = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_PAGE_POLICY = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_WATERMARK = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_QOS_MAP = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_RETIRE = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_REF_CTRL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_REF_TREFI = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_RATE = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_LAT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_COUNT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_PWR_CTRL = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_PWR_IDLE = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_ZQ_CTRL = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_ZQ_TIME = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING_SELECT = 12'h0F0;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING_A = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING_B = 12'h180;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_TABLE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LINK_CRC = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_PKT_FAULT = 12'h304;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_PKT_ERRRSP = 12'h308;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_DROPPED_ID = 12'h30C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ECC_CE = 12'h310;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ECC_UE = 12'h314;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_SCRUB_CE = 12'h318;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_SCRUB_UE = 12'h31C;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DROPPED_ID = 12'h320;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_ECC_ADDR = 12'h324;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_SCRUB_ADDR = 12'h328;

  localparam logic [31:0] ID_VALUE = 32'h4C4D_4201;

  // Commit groups
  localparam int unsigned GRP_TIMING = 0;
  localparam int unsigned GRP_REFRESH = 1;
  localparam int unsigned GRP_SCHED = 2;
  localparam int unsigned GRP_SCRUB = 3;
  localparam int unsigned GRP_RETIRE = 4;
  localparam int unsigned GRP_MAP = 5;
  localparam int unsigned GRP_INIT = 6;
  localparam int unsigned GRP_LINK = 7;

  // Interrupt bits
  localparam int unsigned INT_LINK_CRC = 0;
  localparam int unsigned INT_PKT_FAULT = 1;
  localparam int unsigned INT_PKT_ERRRSP = 2;
  localparam int unsigned INT_DROPPED_ID = 3;
  localparam int unsigned INT_ECC_CE = 4;
  localparam int unsigned INT_ECC_UE = 5;
  localparam int unsigned INT_COMMIT_DONE = 6;
  localparam int unsigned INT_INIT_DONE = 7;
  localparam int unsigned INT_SCRUB_UE = 8;
  localparam int unsigned INT_COMMIT_TIMEOUT = 9;
  localparam int unsigned INT_W = 10;

  typedef enum logic [1:0] {
    COMMIT_NONE    = 2'd0,
    COMMIT_APPLIED = 2'd1,
    COMMIT_ABORTED = 2'd2,
    COMMIT_TIMEOUT = 2'd3
  } commit_result_e;

  typedef logic [NUM_TIMING-1:0][TCK_W-1:0] timing_regs_t;

  // Committed settings, sent whole to the memory domain. The ticket tells the
  // answer of this image from the answer of an earlier one, and copy_seq is the
  // latest request for the committed copy that the register domain had taken
  // when it built the image.
  typedef struct packed {
    mem_cfg_t                      mem;
    link_cfg_t                     link;
    logic [INIT_ENTRIES-1:0][31:0] init_table;
    logic [5:0]                    init_count;
    logic [NUM_GROUPS-1:0]         groups;
    logic [NUM_SC-1:0]             sc_mask;
    logic [WAIT_LIMIT_W-1:0]       wait_limit;
    logic                          ticket;
    logic [COPY_SEQ_W-1:0]         copy_seq;
    logic                          full;
    logic                          unanswered;  // a full image holding a commit not yet answered
  } cfg_xfer_t;

  typedef struct packed {
    logic           ticket;
    commit_result_e result;
  } answer_t;

  localparam timing_regs_t TIMING_RESET = '{
      31,
      672,
      11,
      17,
      66,
      254,
      353,
      650,
      2,
      10,
      10,
      10,
      14,
      108,
      17,
      64,
      48,
      44,
      11,
      8,
      32,
      11,
      8,
      107,
      71,
      36,
      36
  };

  // Register index i of a timing set is field i of timing_set_t, counted from the top
  function automatic timing_set_t to_timing_set(timing_regs_t regs);
    logic [NUM_TIMING*TCK_W-1:0] flat;
    for (int i = 0; i < NUM_TIMING; i++) begin
      flat[(NUM_TIMING-1-i)*TCK_W+:TCK_W] = regs[i];
    end
    return timing_set_t'(flat);
  endfunction

endpackage
