module tb_reset_known #(
    parameter int N_SECTORS    = 4,
    parameter int N_CRYSTALS   = 512,
    parameter int RESET_CYCLES = 4,
    parameter int RUN_CLOCKS   = 600
);

  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_tb_pkg::*;

  // clock and reset
  logic clk;
  logic rst_n;

  pcp_tb_clk #(
      .MAX_CYCLES  (RESET_CYCLES + RUN_CLOCKS + 100),
      .RESET_CYCLES(RESET_CYCLES)
  ) clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  // design ports
  logic                              irq;
  logic [ N_SECTORS-1:0]             sector_tvalid = '0;
  logic [ N_SECTORS-1:0]             sector_tready;
  logic [ N_SECTORS-1:0][BEAT_W-1:0] sector_tdata = '0;
  logic [  AXI_ID_W-1:0]             awid;
  logic [AXI_ADDR_W-1:0]             awaddr;
  logic [           7:0]             awlen;
  logic [           2:0]             awsize;
  logic [           1:0]             awburst;
  logic                              awlock;
  logic [           3:0]             awcache;
  logic [           2:0]             awprot;
  logic [           3:0]             awqos;
  logic                              awvalid;
  logic [AXI_DATA_W-1:0]             wdata;
  logic [AXI_STRB_W-1:0]             wstrb;
  logic                              wlast;
  logic                              wvalid;
  logic                              bready;
  logic                              psel = 1'b0;
  logic                              penable = 1'b0;
  logic                              pwrite = 1'b0;
  logic [APB_ADDR_W-1:0]             paddr = '0;
  logic [APB_DATA_W-1:0]             pwdata = '0;
  logic [           3:0]             pstrb = 4'hF;
  logic [APB_DATA_W-1:0]             prdata;
  logic                              pready;
  logic                              pslverr;
  logic                              ecg_sclk;
  logic                              ecg_cs_n;
  logic                              ecg_mosi;

  pcp_top #(
      .N_SECTORS (N_SECTORS),
      .N_CRYSTALS(N_CRYSTALS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_irq          (irq),
      .i_sector_tvalid(sector_tvalid),
      .o_sector_tready(sector_tready),
      .i_sector_tdata (sector_tdata),
      .o_axi_awid     (awid),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_awsize   (awsize),
      .o_axi_awburst  (awburst),
      .o_axi_awlock   (awlock),
      .o_axi_awcache  (awcache),
      .o_axi_awprot   (awprot),
      .o_axi_awqos    (awqos),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (1'b1),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (1'b1),
      .i_axi_bid      ('0),
      .i_axi_bresp    (2'b00),
      .i_axi_bvalid   (1'b0),
      .o_axi_bready   (bready),
      .i_apb_psel     (psel),
      .i_apb_penable  (penable),
      .i_apb_pwrite   (pwrite),
      .i_apb_paddr    (paddr),
      .i_apb_pwdata   (pwdata),
      .i_apb_pstrb    (pstrb),
      .i_apb_pprot    (3'b000),
      .o_apb_prdata   (prdata),
      .o_apb_pready   (pready),
      .o_apb_pslverr  (pslverr),
      .o_ecg_sclk     (ecg_sclk),
      .o_ecg_cs_n     (ecg_cs_n),
      .o_ecg_mosi     (ecg_mosi),
      .i_ecg_miso     (1'b0),
      .i_ecg_drdy_n   (1'b1),
      .i_rtrig        (1'b0)
  );

  // control outputs during reset
  task automatic check_reset_levels(string when);
    check(sector_tready === '0, $sformatf("TREADY %b %s", sector_tready, when));
    check(awvalid === 1'b0, $sformatf("AWVALID %b %s", awvalid, when));
    check(wvalid === 1'b0, $sformatf("WVALID %b %s", wvalid, when));
    check(bready === 1'b0, $sformatf("BREADY %b %s", bready, when));
    check(pready === 1'b0 && pslverr === 1'b0, $sformatf(
          "PREADY %b, PSLVERR %b %s", pready, pslverr, when));
    check(irq === 1'b0, $sformatf("o_irq %b %s", irq, when));
    check(ecg_sclk === 1'b0 && ecg_cs_n === 1'b1 && ecg_mosi === 1'b0, $sformatf(
          "SPI SCLK %b, CS_N %b, MOSI %b %s", ecg_sclk, ecg_cs_n, ecg_mosi, when));
  endtask

  // control outputs after reset
  task automatic check_known(int clock_number);
    string when;
    when = $sformatf("%0d clocks after reset", clock_number);
    check(!$isunknown(sector_tready), $sformatf("TREADY %b %s", sector_tready, when));
    check(!$isunknown(awvalid), $sformatf("AWVALID %b %s", awvalid, when));
    check(!$isunknown(wvalid), $sformatf("WVALID %b %s", wvalid, when));
    check(!$isunknown(bready), $sformatf("BREADY %b %s", bready, when));
    check(!$isunknown(pready), $sformatf("PREADY %b %s", pready, when));
    check(!$isunknown(pslverr), $sformatf("PSLVERR %b %s", pslverr, when));
    check(!$isunknown(irq), $sformatf("o_irq %b %s", irq, when));
    check(!$isunknown({ecg_sclk, ecg_cs_n, ecg_mosi}), $sformatf(
          "SPI SCLK %b, CS_N %b, MOSI %b %s", ecg_sclk, ecg_cs_n, ecg_mosi, when));
    if (awvalid === 1'b1)
      check(!$isunknown({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}),
            $sformatf("AW channel unknown with AWVALID %s", when));
    if (wvalid === 1'b1)
      check(!$isunknown({wstrb, wlast}), $sformatf("WSTRB or WLAST unknown with WVALID %s", when));
  endtask

  // every falling edge, and once before the first rising edge
  int clocks_after_reset = 0;
  bit run_done = 0;

  initial begin
    #1;
    check_reset_levels("before the first clock edge");
  end

  always @(negedge clk) begin
    if (rst_n === 1'b0) begin
      check_reset_levels("in reset");
    end else if (rst_n === 1'b1 && !run_done) begin
      check_known(clocks_after_reset);
      clocks_after_reset++;
      if (clocks_after_reset == RUN_CLOCKS) run_done = 1;
    end
  end

  // apb transfers, driven at the falling edge and sampled 1 ns later
  task automatic apb_transfer(bit write, logic [17:0] addr, logic [31:0] data, logic [3:0] strb,
                              output logic [31:0] rdata, output logic err);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    @(negedge clk);
    penable = 1'b1;
    #1;
    waits = 0;
    while (pready !== 1'b1 && waits < 16) begin
      @(negedge clk);
      #1;
      waits++;
    end
    check(pready === 1'b1, $sformatf("APB access to %h never completed", addr));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = 4'hF;
  endtask

  initial begin : main
    logic [31:0] rdata;
    logic err;
    wait (rst_n === 1'b1);
    repeat (8) @(posedge clk);

    // interrupts enabled, so that every status bit reaches o_irq
    apb_transfer(0, REG_ID, '0, 4'hF, rdata, err);
    check(!$isunknown(rdata), $sformatf("ID read gave %h", rdata));
    apb_transfer(1, REG_IRQ_ENABLE, 32'h0000_007F, 4'hF, rdata, err);
    check(err === 1'b0, $sformatf("IRQ_ENABLE write answered PSLVERR %b", err));
    apb_transfer(0, REG_IRQ_STATUS, '0, 4'hF, rdata, err);
    check(!$isunknown(rdata), $sformatf("IRQ_STATUS read gave %h", rdata));
    apb_transfer(0, REG_DMA_STATUS, '0, 4'hF, rdata, err);
    check(!$isunknown(rdata), $sformatf("DMA_STATUS read gave %h", rdata));

    // a write with partial strobes is refused
    apb_transfer(1, REG_IRQ_ENABLE, 32'h0000_0001, 4'h1, rdata, err);
    check(err === 1'b1, $sformatf("write with PSTRB 0001 answered PSLVERR %b", err));

    wait (run_done);
    $display("%0d clocks checked after reset", clocks_after_reset);
    finish(RUN_CLOCKS * 8);
  end

endmodule
