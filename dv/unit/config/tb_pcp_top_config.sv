module tb_pcp_top_config #(
    parameter int N_SECTORS  = 16,
    parameter int N_CRYSTALS = 2048
);

  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_tb_pkg::*;

  logic clk;
  logic rst_n;

  pcp_tb_clk #(
      .MAX_CYCLES(200000)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [17:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  pcp_apb_master u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  logic [N_SECTORS-1:0] tready;
  logic irq;
  logic ecg_sclk;
  logic ecg_cs_n;
  logic ecg_mosi;
  logic awvalid;
  logic wvalid;
  logic bready;

  pcp_top #(
      .N_SECTORS (N_SECTORS),
      .N_CRYSTALS(N_CRYSTALS)
  ) u_top (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_irq          (irq),
      .i_sector_tvalid('0),
      .o_sector_tready(tready),
      .i_sector_tdata ('0),
      .o_axi_awid     (),
      .o_axi_awaddr   (),
      .o_axi_awlen    (),
      .o_axi_awsize   (),
      .o_axi_awburst  (),
      .o_axi_awlock   (),
      .o_axi_awcache  (),
      .o_axi_awprot   (),
      .o_axi_awqos    (),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (1'b1),
      .o_axi_wdata    (),
      .o_axi_wstrb    (),
      .o_axi_wlast    (),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (1'b1),
      .i_axi_bid      ('0),
      .i_axi_bresp    ('0),
      .i_axi_bvalid   (1'b0),
      .o_axi_bready   (bready),
      .i_apb_psel     (psel),
      .i_apb_penable  (penable),
      .i_apb_pwrite   (pwrite),
      .i_apb_paddr    (paddr),
      .i_apb_pwdata   (pwdata),
      .i_apb_pstrb    (pstrb),
      .i_apb_pprot    (pprot),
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

  logic [31:0] data;
  logic error;

  function automatic logic [17:0] table_addr(int sector, int crystal);
    return REG_TABLE_BASE + 18'(TABLE_SECTOR_STRIDE * sector) + 18'(4 * crystal);
  endfunction

  initial begin
    logic [23:0] written[int];
    int unsigned max_wait;

    wait (rst_n === 1'b1);
    repeat (2) @(posedge clk);
    check(ecg_sclk === 1'b0 && ecg_cs_n === 1'b1 && ecg_mosi === 1'b0, "SPI outputs idle");
    check(irq === 1'b0 && awvalid === 1'b0 && wvalid === 1'b0, "outputs quiet after reset");
    check(tready === '1, "every sector link ready after reset");

    u_apb.apb_read(REG_ID, data, error);
    check(data === ID_VALUE && !error, "ID");
    u_apb.apb_read(REG_BUILD, data, error);
    check(data === {8'd0, 8'd32, 8'($clog2(N_CRYSTALS)), 3'd0, 5'(N_SECTORS)} && !error, "BUILD");
    u_apb.apb_read(REG_WINDOW + ACTIVE_OFFSET, data, error);
    check(data === WINDOW_RESET && !error, "active WINDOW");
    u_apb.apb_read(REG_DMA_STATUS, data, error);
    check(data === 32'h2 && !error, "DMA_STATUS idle after reset");
    for (int s = 0; s < N_SECTORS; s++) begin
      u_apb.apb_read(
          REG_SECTOR_COUNT_BASE + 18'(SECTOR_COUNT_STRIDE * s + 4 * SECTOR_COUNT_SINGLES), data,
          error);
      check(data === 0 && !error, "SINGLES after reset");
    end

    // crystal tables: write the shadow bank and read it back
    max_wait = 0;
    for (int i = 0; i < 200; i++) begin
      int sector;
      int crystal;
      int key;
      int unsigned wait_limit;
      logic [31:0] value;
      sector = $urandom_range(0, N_SECTORS - 1);
      crystal = $urandom_range(0, N_CRYSTALS - 1);
      key = sector * 4096 + crystal;
      value = $urandom();
      // a table write waits up to 4 clocks for the table, a read one clock more
      wait_limit = 4;
      if (written.exists(key) && $urandom_range(0, 1)) begin
        u_apb.apb_read(table_addr(sector, crystal), data, error);
        wait_limit = 5;
        check(!error && data === {8'd0, written[key]}, $sformatf(
              "table %0d crystal %0d: 0x%08h, written 0x%06h", sector, crystal, data, written[key]
              ));
      end else begin
        u_apb.apb_write(table_addr(sector, crystal), value, error);
        check(!error, "table write accepted");
        written[key] = value[23:0];
      end
      check(u_apb.last_wait <= wait_limit, $sformatf(
            "table access took %0d wait states", u_apb.last_wait));
      if (u_apb.last_wait > max_wait) max_wait = u_apb.last_wait;
    end
    foreach (written[key]) begin
      u_apb.apb_read(table_addr(key / 4096, key % 4096), data, error);
      check(!error && data === {8'd0, written[key]}, "table read back");
    end
    check(max_wait >= 1, "table accesses waited for the datapath");
    u_apb.apb_write(table_addr(0, 0), 32'h1, error);
    if (N_SECTORS < 16) begin
      u_apb.apb_read(table_addr(N_SECTORS, 0), data, error);
      check(error === 1'b1, "missing sector refused");
    end
    if (N_CRYSTALS < 2048) begin
      u_apb.apb_read(table_addr(0, N_CRYSTALS), data, error);
      check(error === 1'b1, "missing crystal refused");
    end
    check(tready === '1, "sector links ready after the table accesses");
    check(bready === 1'b1, "BREADY high outside reset");
    finish(200);
  end

endmodule
