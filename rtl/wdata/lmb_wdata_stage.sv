// Write-data staging of one sub-channel. The sectors of a WR are read from the write buffer in
// the first cycle at or after the command that belongs to this sub-channel, and the SRAM output
// is registered before it is encoded. The first sector leaves for the PHY interface three cycles
// after the WR and the second four cycles after it, whether the read was early or late.
`include "lmb_assert.svh"

module lmb_wdata_stage
  import lmb_pkg::*;
#(
    parameter logic SC = 1'b0
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input cmd_pair_t cmd_i,
    input logic      phase_i, // this sub-channel owns the banks in cycles where phase_i == SC

    // Bank read, always granted
    output logic              req_valid_o,
    output logic [SLOT_W-1:0] req_slot_o,
    output logic [SECT_W-1:0] req_sect_o,
    output logic              req_two_o,

    input logic [SECTORS-1:0][SECTOR_W-1:0] bank_rdata_i,

    output logic       wr_valid_o,
    output wr_sector_t wr_data_o,
    output slot_evt_t  slot_read_done_o
);

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [SECT_W-1:0] sect;
    logic              two;
    logic              last;
  } wr_entry_t;

  // WR of this cycle
  wr_entry_t cmd_entry;

  always_comb begin
    cmd_entry = '0;
    for (int s = 0; s < CMD_SLOTS; s++) begin
      if (cmd_i[s].cmd == CMD_WR) begin
        cmd_entry.valid = 1'b1;
        cmd_entry.slot  = cmd_i[s].tag[SLOT_W-1:0];
        cmd_entry.sect  = cmd_i[s].sect;
        cmd_entry.two   = !cmd_i[s].bc8;
        cmd_entry.last  = cmd_i[s].last;
      end
    end
  end

  // Bank read in the first owned cycle at or after the WR. A read in the WR's own cycle is
  // addressed straight from cmd_i, which the scheduler drives from a register.
  wr_entry_t defer_q, read_q;
  logic own, read_new, read_defer;

  assign own = (phase_i == SC);
  assign read_new = cmd_entry.valid && own;
  assign read_defer = defer_q.valid;

  always_comb begin
    req_valid_o = read_new || read_defer;
    if (read_defer) begin
      req_slot_o = defer_q.slot;
      req_sect_o = defer_q.sect;
      req_two_o  = defer_q.two;
    end else begin
      req_slot_o = cmd_entry.slot;
      req_sect_o = cmd_entry.sect;
      req_two_o  = cmd_entry.two;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_q <= '0;
      read_q  <= '0;
    end else begin
      defer_q <= cmd_entry.valid && !own ? cmd_entry : '0;
      read_q  <= read_defer ? defer_q : (read_new ? cmd_entry : '0);
    end
  end

  assign slot_read_done_o.valid = read_q.valid && read_q.last;
  assign slot_read_done_o.slot  = read_q.slot;

  // Sectors read last cycle
  logic [1:0][SECTOR_W-1:0] sector_q;
  logic sector_two_q;
  logic [SECT_W-1:0] upper_sect;

  assign upper_sect = read_q.sect + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sector_two_q <= 1'b0;
    else if (read_q.valid) sector_two_q <= read_q.two;
  end

  always_ff @(posedge clk_i) begin
    if (read_q.valid) begin
      sector_q[0] <= bank_rdata_i[read_q.sect];
      sector_q[1] <= bank_rdata_i[upper_sect];
    end
  end

  // Send times
  localparam int unsigned FIRST_SEND = WR_DATA_EARLIEST;

  logic [FIRST_SEND-1:0] age_valid_q;
  logic send_first;
  logic after_valid_q;
  logic [SECTOR_W-1:0] after_q;

  assign send_first = age_valid_q[FIRST_SEND-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_valid_q   <= '0;
      after_valid_q <= 1'b0;
    end else begin
      age_valid_q   <= {age_valid_q[FIRST_SEND-2:0], cmd_entry.valid};
      after_valid_q <= send_first && sector_two_q;
    end
  end

  // An early read holds its sectors for a cycle in sector_q, so the second sector moves to
  // after_q when the first leaves, before the next WR's read can overwrite sector_q.
  always_ff @(posedge clk_i) begin
    if (send_first) after_q <= sector_q[1];
  end

  // Encoder
  logic [SECTOR_W-1:0] raw;

  assign raw = send_first ? sector_q[0] : after_q;
  assign wr_valid_o = send_first || after_valid_q;
  assign wr_data_o.mask = '0;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
    lmb_secded_enc u_enc (
        .data_i(raw[beat*BEAT_DATA_W+:BEAT_DATA_W]),
        .beat_o(wr_data_o.beats[beat])
    );
  end

  // Checks
  logic sector_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sector_held_q <= 1'b0;
    else if (read_q.valid) sector_held_q <= 1'b1;
    else if (send_first) sector_held_q <= 1'b0;
  end

  `LMB_ASSERT(a_one_wr_per_cycle, !(cmd_i[0].cmd == CMD_WR && cmd_i[1].cmd == CMD_WR), clk_i,
              rst_ni)
  `LMB_ASSERT(a_wr_spacing, !(age_valid_q[0] && cmd_entry.valid), clk_i, rst_ni)
  `LMB_ASSERT(a_one_read, !(read_new && read_defer), clk_i, rst_ni)
  `LMB_ASSERT(a_read_owned, req_valid_o |-> own, clk_i, rst_ni)
  `LMB_ASSERT(a_sector_ready, send_first |-> sector_held_q, clk_i, rst_ni)
  `LMB_ASSERT(a_no_overrun, read_q.valid |-> (!sector_held_q || send_first), clk_i, rst_ni)
  `LMB_ASSERT(a_bl16_even, (cmd_entry.valid && cmd_entry.two) |-> !cmd_entry.sect[0], clk_i, rst_ni)

endmodule
