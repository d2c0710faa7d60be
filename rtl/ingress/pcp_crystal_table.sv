module pcp_crystal_table
  import pcp_pkg::*;
#(
    parameter int unsigned N_CRYSTALS = 2048
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_read,
    // ids are below N_CRYSTALS, so smaller builds leave the top bits unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LOCAL_ID_W-1:0] i_read_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output cal_t                  o_read_data [2],
    output logic                  o_hold,
    input  logic                  i_host_valid,
    input  logic                  i_host_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LOCAL_ID_W-1:0] i_host_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_host_bank,
    input  cal_t                  i_host_wdata,
    output logic                  o_host_done,
    output cal_t                  o_host_rdata
);

  localparam int unsigned RAM_W = 64;
  localparam int unsigned ADDR_W = $clog2(N_CRYSTALS);
  localparam int unsigned PAD_W = RAM_W - 2 * CAL_W;
  localparam logic [RAM_W-1:0] BANK0_MASK = {{(RAM_W - CAL_W) {1'b0}}, {CAL_W{1'b1}}};
  localparam logic [RAM_W-1:0] BANK1_MASK = {{PAD_W{1'b0}}, {CAL_W{1'b1}}, {CAL_W{1'b0}}};

  logic              issued_r;
  logic              done_r;
  logic              bank_r;
  logic              host_access;
  logic              ram_enable;
  logic [ADDR_W-1:0] ram_addr;
  logic [ RAM_W-1:0] ram_wdata;
  logic [ RAM_W-1:0] ram_wmask;
  // the ram is wider than the two banks
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ RAM_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // host access in a clock without a datapath read
  assign o_hold = i_host_valid && !issued_r;
  assign host_access = o_hold && !i_read;

  assign ram_enable = i_read || host_access;
  assign ram_addr = i_read ? i_read_addr[ADDR_W-1:0] : i_host_addr[ADDR_W-1:0];
  assign ram_wdata = {{PAD_W{1'b0}}, i_host_wdata, i_host_wdata};
  assign ram_wmask = i_host_bank ? BANK1_MASK : BANK0_MASK;

  pcp_ram_1p #(
      .DEPTH(N_CRYSTALS),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_enable),
      .i_we   (host_access && i_host_write),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask(ram_wmask),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      done_r <= host_access;
      if (host_access) begin
        issued_r <= 1'b1;
      end else if (done_r) begin
        issued_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (host_access) begin
      bank_r <= i_host_bank;
    end
  end

  assign o_read_data[0] = ram_rdata[CAL_W-1:0];
  assign o_read_data[1] = ram_rdata[2*CAL_W-1:CAL_W];
  assign o_host_done = done_r;
  assign o_host_rdata = bank_r ? ram_rdata[2*CAL_W-1:CAL_W] : ram_rdata[CAL_W-1:0];

`ifndef SYNTHESIS
  a_read_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> !i_read)
  else $error("pcp_crystal_table: datapath read while held");

  a_host_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_host_valid && !o_host_done |=> i_host_valid)
  else $error("pcp_crystal_table: host request dropped before done");

  a_done_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_host_valid && !issued_r |-> ##[1:4] o_host_done)
  else $error("pcp_crystal_table: host access not done within 4 clocks");
`endif

endmodule
