// Single-port RAM wrapper, tiled from fakeram7_64x256. A depth below 64 uses
// the low rows of each macro.
module lmb_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 256,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  if (DEPTH > MACRO_DEPTH || DEPTH < 2) begin : g_bad_depth
    $error("lmb_ram_sp supports depths of 2 to 64 only");
  end

  logic [COLS*MACRO_WIDTH-1:0] wdata_pad, rdata_pad;

  assign wdata_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata_i};
  assign rdata_o   = rdata_pad[WIDTH-1:0];

  for (genvar col = 0; col < COLS; col++) begin : g_col
    fakeram7_64x256 u_macro (
        .rd_out (rdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
        .addr_in(MACRO_AW'(addr_i)),
        .we_in  (we_i),
        .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end

endmodule
