// Free-running counter for the simulated-time bound tests of dv/common
module lmb_bound_probe (
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic [7:0] count_o
);

  logic [7:0] count_d;
  logic [7:0] count_q;

  assign count_d = count_q + 8'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

endmodule
