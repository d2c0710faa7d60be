module pcp_apb_master #(
    parameter int ADDR_W   = 18,
    parameter int MAX_WAIT = 16
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_psel,
    output logic              o_penable,
    output logic              o_pwrite,
    output logic [ADDR_W-1:0] o_paddr,
    output logic [      31:0] o_pwdata,
    output logic [       3:0] o_pstrb,
    output logic [       2:0] o_pprot,
    input  logic [      31:0] i_prdata,
    input  logic              i_pready,
    input  logic              i_pslverr
);

  int unsigned last_wait = 0;
  int unsigned transfers = 0;
  bit          aborted = 0;
  realtime     last_complete = 0;
  // set by a caller that is already at a rising edge, for one transfer
  bit          start_now = 0;
  // a master outside the block's reset keeps its transfer through a reset
  bit          hold_through_reset = 0;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  task automatic apb_transfer(input logic write, input logic [ADDR_W-1:0] addr,
                              input logic [31:0] wdata, input logic [3:0] strb,
                              output logic [31:0] rdata, output logic slverr);
    int unsigned waits;
    aborted = 0;
    rdata   = 'x;
    slverr  = 'x;
    if (!start_now) @(posedge i_clk);
    start_now = 0;
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= write ? wdata : $urandom();
    o_pstrb   <= write ? strb : 4'h0;
    o_pprot   <= 3'($urandom());
    @(posedge i_clk);
    o_penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge i_clk);
      if (!i_rst_n && !hold_through_reset) begin
        aborted = 1;
        break;
      end
      if (i_pready) break;
      waits++;
      if (waits > MAX_WAIT) begin
        $error("pcp_apb_master: no PREADY after %0d wait states at 0x%05h", waits, addr);
        aborted = 1;
        break;
      end
    end
    if (!aborted) begin
      rdata         = i_prdata;
      slverr        = i_pslverr;
      last_complete = $realtime;
      transfers++;
    end
    last_wait = waits;
    o_psel    <= 1'b0;
    o_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                           output logic slverr);
    logic [31:0] unused;
    apb_transfer(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task automatic apb_write_strobe(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                                  input logic [3:0] strb, output logic slverr);
    logic [31:0] unused;
    apb_transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic apb_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic slverr);
    apb_transfer(1'b0, addr, '0, 4'h0, data, slverr);
  endtask

endmodule
