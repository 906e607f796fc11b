// Two-port register file wrapper (one read, one write port), tiled from
// fakeregfile_64x64 or fakeregfile_128x64 by depth. A depth below 64 uses the
// low rows of the smaller macro.
module lmb_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  logic [COLS*MACRO_WIDTH-1:0] wdata_pad;
  // Padding of the last column is not read back
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COLS*MACRO_WIDTH-1:0] rdata_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wdata_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata_i};
  assign rdata_o   = rdata_pad[WIDTH-1:0];

  for (genvar col = 0; col < COLS; col++) begin : g_col
    if (DEPTH <= 64) begin : g_64
      fakeregfile_64x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (6'(waddr_i)),
          .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (6'(raddr_i)),
          .rdata_out(rdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end else if (DEPTH == 128) begin : g_128
      fakeregfile_128x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end else begin : g_bad_depth
      $error("lmb_ram_1r1w supports depths of 2 to 64 and 128 only");
    end
  end

endmodule
