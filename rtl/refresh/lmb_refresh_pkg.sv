// States and helpers of the maintenance unit
package lmb_refresh_pkg;

  import lmb_pkg::*;

  localparam int unsigned LEFT_W = 17;  // tCK to the next due point
  localparam int unsigned DEBT_W = 6;
  localparam int unsigned INDEXES = NUM_RANKS * NUM_BA;
  localparam int unsigned IDLE_COUNT_W = 16;
  localparam int unsigned ZQ_TICK_W = 10;  // 1,024 memory cycles per ZQ interval unit
  localparam int unsigned ZQ_COUNT_W = 16;
  localparam int unsigned ZQ_WAIT_W = 11;

  typedef logic signed [DEBT_W-1:0] debt_t;

  localparam debt_t DEBT_MAX = debt_t'((1 << (DEBT_W - 1)) - 1);

  typedef enum logic [3:0] {
    RANK_RUN,           // traffic, waiting for a reason to act
    RANK_REFRESH,       // rank held, PREab if a bank is open, then REFab
    RANK_SB_REFRESH,    // one bank index held, PREsb if one of its banks is open, then REFsb
    RANK_MODE,          // rank held, debt paid, PREab, then MRW of the refresh mode
    RANK_ZQ_START,      // rank held, PREab, then MPC ZQCal Start
    RANK_ZQ_LATCH,      // rank held, PREab, then MPC ZQCal Latch
    RANK_PD_ENTER,      // PDE
    RANK_POWER_DOWN,    // power-down, PDX once a reason to leave comes up
    RANK_ENTER,         // rank held, PREab, then SRE
    RANK_ASLEEP,        // self-refresh
    RANK_EXIT,          // SRX
    RANK_EXIT_MODE,     // MRW of the refresh mode, when it changed during self-refresh
    RANK_EXIT_REFRESH,  // the REFab that self-refresh exit needs
    RANK_SETUP,         // MRW of the refresh mode after initialization
    RANK_READY          // set up, waiting for traffic
  } rank_state_e;

  // Request levels of one rank
  typedef struct packed {
    logic may;   // one more REFab keeps the pull-in limit
    logic want;  // a refresh is owed
    logic must;  // at the postponement limit
  } levels_t;

  // Levels of one bank index
  typedef struct packed {
    logic may;   // above the pull-in floor
    logic want;  // at least 1
    logic must;  // at the must level
    logic over;  // above the must level
  } index_levels_t;

  // Offer of one rank
  typedef struct packed {
    logic            valid;
    cmd_e            cmd;
    logic [BA_W-1:0] ba;
    logic [15:0]     op;
    logic            pays;   // a REFab that pays debt
  } offer_t;

  // Only the permission fields of the rank or bank index are read. The function returns
  // once, at the end, because Verilator loses the coverage count of a case item that returns.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic offer_ok(timing_ok_t ok, offer_t offer, logic [RANK_W-1:0] rank);
    logic result;
    unique case (offer.cmd)
      CMD_PREAB: result = ok.pre_ab[rank];
      CMD_PRESB: result = ok.pre_sb[{rank, offer.ba}];
      CMD_REFAB: result = ok.ref_ab[rank];
      CMD_REFSB: result = ok.ref_sb[{rank, offer.ba}];
      CMD_SRE:   result = ok.sre[rank];
      CMD_SRX:   result = ok.srx[rank];
      CMD_PDE:   result = ok.pde[rank];
      CMD_PDX:   result = ok.pdx[rank];
      CMD_MRW:   result = ok.mrw[rank];
      CMD_MPC:   result = ok.mpc[rank];
      default:   result = 1'b0;
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // First index at or after turn, going round
  function automatic logic [BA_W-1:0] index_in_turn(logic [NUM_BA-1:0] bits, logic [BA_W-1:0] turn);
    logic [BA_W-1:0] index;
    logic found;
    index = turn;
    found = 1'b0;
    for (int step = 0; step < NUM_BA; step++) begin
      logic [BA_W-1:0] candidate;
      candidate = turn + BA_W'(step);
      if (bits[candidate] && !found) begin
        index = candidate;
        found = 1'b1;
      end
    end
    return index;
  endfunction

endpackage
