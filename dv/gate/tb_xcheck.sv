// Reset from X of the synthesized lmb_top in Icarus
`timescale 1ps / 1ps

module tb_xcheck;

  localparam int unsigned LinkPeriod = 1739;
  localparam int unsigned MemPeriod = 1818;
  localparam int unsigned RegPeriod = 1818;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned SettleCycles = 16;
  localparam int unsigned CheckCycles = 256;
  localparam int unsigned ReportLimit = 20;

  localparam int unsigned NumSc = 2;
  localparam int unsigned Phases = 4;
  localparam int unsigned Beats = 8;
  localparam int unsigned FlitWidth = 512;

  // Inputs
  logic clk_link, clk_mem, pclk;
  logic rst_link_n, rst_mem_n, presetn;
  logic rx_valid, tx_ready;
  logic [FlitWidth-1:0] rx_flit;
  logic [NumSc*Beats-1:0] phy_rd_valid;
  logic [NumSc*Beats*40-1:0] phy_rd_data;
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;

  // Outputs
  logic rx_ready, tx_valid, link_up;
  logic [FlitWidth-1:0] tx_flit;
  logic [NumSc*Phases*14-1:0] phy_ca;
  logic [NumSc*Phases*2-1:0] phy_cs_n;
  logic [NumSc*Beats-1:0] phy_wr_en, phy_wr_mask, phy_rd_en;
  logic [NumSc*Beats*40-1:0] phy_wr_data;
  logic dram_reset_n;
  logic [31:0] prdata;
  logic pready, pslverr, irq;

  lmb_top dut (
      .clk_link_i    (clk_link),
      .rst_link_ni   (rst_link_n),
      .clk_mem_i     (clk_mem),
      .rst_mem_ni    (rst_mem_n),
      .pclk_i        (pclk),
      .presetn_i     (presetn),
      .rx_valid_i    (rx_valid),
      .rx_ready_o    (rx_ready),
      .rx_flit_i     (rx_flit),
      .tx_valid_o    (tx_valid),
      .tx_ready_i    (tx_ready),
      .tx_flit_o     (tx_flit),
      .link_up_o     (link_up),
      .phy_ca_o      (phy_ca),
      .phy_cs_n_o    (phy_cs_n),
      .phy_wr_en_o   (phy_wr_en),
      .phy_wr_data_o (phy_wr_data),
      .phy_wr_mask_o (phy_wr_mask),
      .phy_rd_en_o   (phy_rd_en),
      .phy_rd_valid_i(phy_rd_valid),
      .phy_rd_data_i (phy_rd_data),
      .dram_reset_n_o(dram_reset_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .irq_o         (irq)
  );

  // Clocks
  logic clocks_on = 1'b0;

  always begin
    wait (clocks_on);
    #(LinkPeriod / 2) clk_link = 1'b1;
    #(LinkPeriod - LinkPeriod / 2) clk_link = 1'b0;
  end

  always begin
    wait (clocks_on);
    #(MemPeriod / 2) clk_mem = 1'b1;
    #(MemPeriod - MemPeriod / 2) clk_mem = 1'b0;
  end

  always begin
    wait (clocks_on);
    #(RegPeriod / 2) pclk = 1'b1;
    #(RegPeriod - RegPeriod / 2) pclk = 1'b0;
  end

  // Checks
  logic checking = 1'b0;
  int unsigned failures = 0;
  int unsigned samples = 0;

  task automatic unknown(input string name, input string value);
    failures++;
    if (failures <= ReportLimit) $display("xcheck: %0t ps: %s unknown (%s)", $time, name, value);
  endtask

  always @(negedge clk_link) begin
    if (checking) begin
      samples++;
      if ($isunknown(rx_ready)) unknown("rx_ready_o", $sformatf("%h", rx_ready));
      if ($isunknown(tx_valid)) unknown("tx_valid_o", $sformatf("%h", tx_valid));
      if ($isunknown(link_up)) unknown("link_up_o", $sformatf("%h", link_up));
      if (tx_valid === 1'b1 && $isunknown(tx_flit[31:0]))
        unknown("tx_flit_o[31:0]", $sformatf("%h", tx_flit[31:0]));
    end
  end

  always @(negedge clk_mem) begin
    if (checking) begin
      samples++;
      if ($isunknown(phy_ca)) unknown("phy_ca_o", $sformatf("%h", phy_ca));
      if ($isunknown(phy_cs_n)) unknown("phy_cs_n_o", $sformatf("%h", phy_cs_n));
      if ($isunknown(phy_wr_en)) unknown("phy_wr_en_o", $sformatf("%h", phy_wr_en));
      if ($isunknown(phy_rd_en)) unknown("phy_rd_en_o", $sformatf("%h", phy_rd_en));
      if ($isunknown(phy_wr_mask & phy_wr_en))
        unknown("phy_wr_mask_o", $sformatf("%h", phy_wr_mask));
      if ($isunknown(dram_reset_n)) unknown("dram_reset_n_o", $sformatf("%h", dram_reset_n));
    end
  end

  always @(negedge pclk) begin
    if (checking) begin
      samples++;
      if ($isunknown(pready)) unknown("pready_o", $sformatf("%h", pready));
      if ($isunknown(pslverr)) unknown("pslverr_o", $sformatf("%h", pslverr));
      if ($isunknown(irq)) unknown("irq_o", $sformatf("%h", irq));
    end
  end

  // APB read, with the data checked at the completing edge
  task automatic apb_read(input logic [11:0] address);
    int unsigned waited = 0;
    @(negedge pclk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = address;
    @(negedge pclk);
    penable = 1'b1;
    @(posedge pclk);
    while (pready !== 1'b1 && waited < 16) begin
      waited++;
      @(posedge pclk);
    end
    if (pready !== 1'b1) begin
      failures++;
      $display("xcheck: %0t ps: read of %h not ready after 16 cycles (pready_o %b)", $time,
               address, pready);
    end else if ($isunknown(prdata))
      unknown($sformatf("prdata_o reading %h", address), $sformatf("%h", prdata));
    else $display("xcheck: register %h reads %h", address, prdata);
    @(negedge pclk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  function automatic int unsigned unknown_outputs();
    logic [511:0] controls;
    controls = {
      rx_ready,
      tx_valid,
      link_up,
      phy_ca,
      phy_cs_n,
      phy_wr_en,
      phy_rd_en,
      dram_reset_n,
      pready,
      pslverr,
      irq
    };
    unknown_outputs = 0;
    for (int i = 0; i < $bits(controls); i++)
    if (controls[i] !== 1'b0 && controls[i] !== 1'b1) unknown_outputs++;
  endfunction

  // Sequence
  int unsigned at_start;

  initial begin
    // Nothing is driven before this point, so flops, RAMs and inputs are all X
    #100;
    at_start = unknown_outputs();
    $display("xcheck: %0d control output bits unknown before reset", at_start);

    clk_link = 1'b0;
    clk_mem = 1'b0;
    pclk = 1'b0;
    rst_link_n = 1'b0;
    rst_mem_n = 1'b0;
    presetn = 1'b0;
    rx_valid = 1'b0;
    rx_flit = '0;
    tx_ready = 1'b1;
    phy_rd_valid = '0;
    phy_rd_data = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    #100;
    clocks_on = 1'b1;

    repeat (ResetCycles) @(posedge pclk);
    @(negedge pclk);
    presetn = 1'b1;
    rst_link_n = 1'b1;
    rst_mem_n = 1'b1;
    $display("xcheck: %0t ps: resets released", $time);

    repeat (SettleCycles) @(posedge clk_mem);
    checking = 1'b1;
    repeat (CheckCycles / 2) @(posedge clk_mem);
    apb_read(12'h000);
    apb_read(12'h004);
    repeat (CheckCycles / 2) @(posedge clk_mem);
    checking = 1'b0;

    $display(
        "xcheck: %0d unknown samples in %0d checked clock cycles, %0d memory cycles after reset",
        failures, samples, SettleCycles + CheckCycles);
    if (at_start == 0) $display("xcheck: FAIL, every control output was known before reset");
    else if (failures != 0) $display("xcheck: FAIL");
    else $display("xcheck: PASS");
    $finish;
  end

endmodule
