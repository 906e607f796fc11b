// Four-phase handshake that carries a held word across clock domains
`include "lmb_assert.svh"

module lmb_cdc_hold #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_valid_i,
    output logic             src_ready_o,
    input  logic [WIDTH-1:0] src_data_i,

    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    output logic [WIDTH-1:0] dst_data_o
);

  logic req_q, ack_in_src, req_in_dst, ack_q, req_seen_q, take;
  logic [WIDTH-1:0] hold_q;

  assign take = !req_q && !ack_in_src && src_valid_i;
  assign src_ready_o = !req_q && !ack_in_src;

  // Source holds the word until the request has been answered
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      req_q <= 1'b0;
    end else if (take) begin
      req_q <= 1'b1;
    end else if (req_q && ack_in_src) begin
      req_q <= 1'b0;
    end
  end

  // The word keeps no reset. A source reset under a request can still let the
  // destination see its valid cycle, and the word must not change under it.
  always_ff @(posedge src_clk_i) begin
    if (take) hold_q <= src_data_i;
  end

  lmb_sync #(
      .WIDTH(1)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (ack_q),
      .q_o   (ack_in_src)
  );

  lmb_sync #(
      .WIDTH(1)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (req_q),
      .q_o   (req_in_dst)
  );

  // Destination sees one valid cycle per word; hold_q is stable while the request is up
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      ack_q      <= 1'b0;
      req_seen_q <= 1'b0;
    end else begin
      ack_q      <= req_in_dst;
      req_seen_q <= req_in_dst;
    end
  end

  assign dst_valid_o = req_in_dst && !req_seen_q;
  assign dst_data_o  = hold_q;

  `LMB_ASSERT(a_hold_stable, req_q |=> (!req_q || $stable(hold_q)), src_clk_i, src_rst_ni)

endmodule
