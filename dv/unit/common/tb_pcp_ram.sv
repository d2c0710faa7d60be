module tb_pcp_ram #(
    parameter int unsigned PORTS = 1,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 24,
    parameter int unsigned N_OPS = 3000
);
  import pcp_tb_pkg::*;

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic clk, rst_n;
  logic en, we, re;
  logic [AW-1:0] addr, raddr;
  logic [WIDTH-1:0] wdata, wmask, rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_valid;
  int unsigned n_reads = 0, n_writes = 0, n_both = 0;

  pcp_tb_clk #(
      .MAX_CYCLES(N_OPS + 3 * DEPTH + 1000)
  ) u_clk (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  if (PORTS == 1) begin : g_1p
    pcp_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .i_clk  (clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .i_wmask(wmask),
        .o_rdata(rdata)
    );
  end else begin : g_2p
    pcp_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .i_clk  (clk),
        .i_we   (we),
        .i_waddr(addr),
        .i_wdata(wdata),
        .i_wmask(wmask),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata)
    );
  end

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH-1:0] w;
    for (int b = 0; b < WIDTH; b += 32) w = (w << 32) | WIDTH'($urandom());
    return w;
  endfunction

  initial begin
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    addr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '0;
    expected_valid = 1'b0;
    @(posedge rst_n);
    // fill every word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      re = 1'b0;
      addr = AW'(a);
      wdata = rand_word();
      wmask = '1;
      model[a] = wdata;
    end
    for (int i = 0; i < N_OPS; i++) begin
      @(negedge clk);
      if (expected_valid)
        check(rdata === expected, $sformatf("read %h, expected %h", rdata, expected));
      en = $urandom_range(0, 7) != 0;
      we = $urandom_range(0, 1);
      re = (PORTS == 2) ? $urandom_range(0, 1) : (en && !we);
      addr = AW'($urandom_range(0, DEPTH - 1));
      raddr = ($urandom_range(0, 3) == 0) ? addr : AW'($urandom_range(0, DEPTH - 1));
      wdata = rand_word();
      case ($urandom_range(
          0, 3
      ))
        0: wmask = '1;
        1: wmask = '0;
        default: wmask = rand_word();
      endcase
      if (PORTS == 1) begin
        if (en && !we) begin
          expected = model[addr];
          expected_valid = 1'b1;
          n_reads++;
        end
        if (en && we) begin
          model[addr] = (model[addr] & ~wmask) | (wdata & wmask);
          n_writes++;
        end
      end else begin
        if (re) begin
          expected = model[raddr];  // read before write
          expected_valid = 1'b1;
          n_reads++;
        end
        if (we) begin
          model[addr] = (model[addr] & ~wmask) | (wdata & wmask);
          n_writes++;
          if (re && raddr == addr) n_both++;
        end
      end
    end
    @(negedge clk);
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    if (expected_valid)
      check(rdata === expected, $sformatf("read %h, expected %h", rdata, expected));
    // read every word back
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b0;
      re = 1'b1;
      addr = AW'(a);
      raddr = AW'(a);
      @(negedge clk);
      en = 1'b0;
      re = 1'b0;
      check(rdata === model[a], $sformatf("final read of %0d: %h, expected %h", a, rdata, model[a]
            ));
    end
    check(n_reads > N_OPS / 8 && n_writes > N_OPS / 8 && (PORTS == 1 || n_both > 0), $sformatf(
          "coverage: %0d reads, %0d writes, %0d same-address", n_reads, n_writes, n_both));
    finish(N_OPS / 8 + DEPTH);
  end

endmodule
