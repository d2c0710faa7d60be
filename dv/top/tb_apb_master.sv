module tb_apb_master (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [63:0] i_edge,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [17:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  import pcp_reg_pkg::*;
  import tb_top_pkg::*;

  // a table access completes within 4 clocks of its access phase and holds its link
  // with TREADY low for at most two clocks
  localparam int TABLE_WAIT_MAX = 3;
  localparam int TABLE_HOLD_MAX = 2;

  bit busy = 0;
  int violations = 0;
  int table_accesses = 0;
  bit table_timing_check = 0;
  int table_violations = 0;
  int table_hold_most = 0;
  int table_wait_most = 0;
  longint last_edge;
  longint writes;
  longint reads;

  initial begin
    o_penable = 0;
    o_pwrite  = 0;
    o_paddr   = 0;
    o_pwdata  = 0;
    o_pstrb   = 0;
    o_pprot   = 0;
  end

  // PSEL follows psel_want at each falling edge, so the bus sees it from the
  // next rising edge on, as if it had been set there
  bit psel_want = 0;

  initial begin
    o_psel = 1'b0;
    forever begin
      @(negedge i_clk);
      o_psel <= psel_want;
    end
  end

  // one transfer: setup in the next cycle, then access until PREADY
  task automatic transfer(input bit write, input logic [17:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    bit table_access;
    logic sampled_ready;
    logic [31:0] sampled_data;
    logic sampled_err;
    logic sampled_reset_n;
    int table_sector;
    int tready_low;
    bit table_link;
    while (busy) @(posedge i_clk);
    busy = 1;
    table_access = addr >= REG_TABLE_BASE;
    table_sector = int'((addr - REG_TABLE_BASE) >> 13);
    table_link = table_access && table_sector < tb_top.N_SECTORS;
    tready_low = 0;
    if (table_access) tb_top.links.table_access = 1;
    psel_want = 1;
    o_penable <= 1'b0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= data;
    o_pstrb   <= strb;
    o_pprot   <= 3'($urandom_range(7));

    // the link is watched from the setup phase on, half a clock early, where every
    // simulator sees the settled values
    @(negedge i_clk);
    if (table_link && tb_top.sector_tready[table_sector] !== 1'b1) tready_low++;
    @(posedge i_clk);
    o_penable <= 1'b1;
    waits = 0;
    forever begin
      @(negedge i_clk);
      sampled_ready = i_pready;
      sampled_data = i_prdata;
      sampled_err = i_pslverr;
      sampled_reset_n = i_rst_n;
      if (table_link && tb_top.sector_tready[table_sector] !== 1'b1) tready_low++;
      @(posedge i_clk);
      if (!sampled_reset_n) begin
        err   = 1;
        rdata = 0;
        break;
      end
      if (sampled_ready) begin
        rdata = sampled_data;
        err = sampled_err;
        last_edge = longint'(i_edge);
        break;
      end
      waits++;
      if (!table_access && waits == 1) begin
        violations++;
        $error("APB: wait state on register %h", addr);
      end
      if (waits > TABLE_WAIT_MAX) begin
        violations++;
        $error("APB: %0d wait states on %h", waits, addr);
        if (waits > 64) break;
      end
    end
    // The next transfer may set psel_want again in this same step. PSEL itself
    // is written only at the falling edge: two writes of it in one step were
    // committed in the wrong order by Verilator.
    psel_want = 0;
    o_penable <= 1'b0;

    // link hold of an accepted table access
    // the hold may outlast the transfer, so the link is watched for two more clocks
    // while the bus stays idle
    if (table_timing_check && table_link && !err && i_rst_n) begin
      repeat (TABLE_HOLD_MAX) begin
        @(negedge i_clk);
        if (tb_top.sector_tready[table_sector] !== 1'b1) tready_low++;
        @(posedge i_clk);
      end
      table_accesses++;
      if (tready_low > table_hold_most) table_hold_most = tready_low;
      if (waits > table_wait_most) table_wait_most = waits;
      if (tready_low > TABLE_HOLD_MAX) begin
        table_violations++;
        if (table_violations <= 3)
          $display(
              "APB: table access to sector %0d held TREADY low %0d clocks", table_sector, tready_low
          );
      end
    end
    if (table_access) tb_top.links.table_access = 0;
    if (write) begin
      writes++;
      if (strb == 4'hF && i_rst_n) model.add_apb_write(last_edge, addr, data, err);
    end else begin
      reads++;
    end
    busy = 0;
  endtask

  task automatic write(input logic [17:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    transfer(1, addr, data, 4'hF, unused, err);
  endtask

  task automatic read(input logic [17:0] addr, output logic [31:0] data, output bit err);
    transfer(0, addr, 0, 4'hF, data, err);
  endtask

endmodule
