module pcp_coinc_fifo2
  import pcp_coinc_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned CW = $clog2(DEPTH + 1),
    localparam int unsigned HALF = DEPTH / 2,
    localparam int unsigned SLICES = (WIDTH * HALF + ARRAY_BITS_MAX - 1) / ARRAY_BITS_MAX,
    localparam int unsigned SLICE_W = (WIDTH + SLICES - 1) / SLICES,
    localparam int unsigned PADDED_W = SLICES * SLICE_W
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic [      1:0] i_push,
    input  logic [WIDTH-1:0] i_data     [2],
    input  logic [      1:0] i_pop_count,
    output logic [WIDTH-1:0] o_data     [2],
    output logic [   CW-1:0] o_count
);

  logic [AW-1:0] wr_r, wr_nxt;
  logic [AW-1:0] rd_r, rd_nxt;
  logic [CW-1:0] count_r, count_nxt;
  logic [1:0] push_count;
  logic [AW-2:0] second_slot;
  logic [AW-2:0] rd_next;
  logic [PADDED_W-1:0] in_data[2];
  logic [PADDED_W-1:0] out_data[2];

  assign push_count  = {1'b0, i_push[0]} + {1'b0, i_push[1]};
  assign second_slot = (AW - 1)'((wr_r + AW'(i_push[0])) >> 1);

  always_comb begin
    wr_nxt = wr_r + AW'(push_count);
    rd_nxt = rd_r + AW'(i_pop_count);
    count_nxt = count_r + CW'(push_count) - CW'(i_pop_count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_r <= '0;
      rd_r <= '0;
      count_r <= '0;
    end else begin
      wr_r <= wr_nxt;
      rd_r <= rd_nxt;
      count_r <= count_nxt;
    end
  end

  assign in_data[0] = PADDED_W'(i_data[0]);
  assign in_data[1] = PADDED_W'(i_data[1]);

  // Even entries in one bank, odd ones in the other. The two entries written or
  // read in a clock are neighbours, so each bank needs one read port.
  for (genvar h = 0; h < 2; h++) begin : g_bank
    logic push;
    logic [AW-2:0] slot;
    logic [PADDED_W-1:0] data;
    logic [AW-2:0] read_slot;
    logic [PADDED_W-1:0] read;

    // the first write goes to this bank when its slot has the bank's parity
    always_comb begin
      if (wr_r[0] == h[0]) begin
        push = i_push[0];
        slot = wr_r[AW-1:1];
        data = in_data[0];
      end else begin
        push = i_push[1];
        slot = second_slot;
        data = in_data[1];
      end
      read_slot = (rd_r[0] == h[0]) ? rd_r[AW-1:1] : rd_next;
    end

    // storage in slices that each stay within ARRAY_BITS_MAX
    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      logic [SLICE_W-1:0] mem_r[HALF];

      always_ff @(posedge i_clk) begin
        if (push) mem_r[slot] <= data[s*SLICE_W+:SLICE_W];
      end

      assign read[s*SLICE_W+:SLICE_W] = mem_r[read_slot];
    end
  end

  assign rd_next = (AW - 1)'((rd_r + 1'b1) >> 1);
  assign out_data[0] = rd_r[0] ? g_bank[1].read : g_bank[0].read;
  assign out_data[1] = rd_r[0] ? g_bank[0].read : g_bank[1].read;

  // padding bits are never read
  // verilator lint_off UNUSEDSIGNAL
  assign o_data[0] = out_data[0][WIDTH-1:0];
  assign o_data[1] = out_data[1][WIDTH-1:0];
  // verilator lint_on UNUSEDSIGNAL
  assign o_count = count_r;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << AW))
    else $fatal(1, "pcp_coinc_fifo2: DEPTH %0d is no power of two", DEPTH);
    assert (DEPTH >= 4 && SLICE_W * HALF <= ARRAY_BITS_MAX)
    else $fatal(1, "pcp_coinc_fifo2: a slice of %0d bits", SLICE_W * HALF);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, count_r} + (CW + 1)'(push_count) <= (CW + 1)'(DEPTH) + (CW + 1)'(i_pop_count));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) CW'(i_pop_count) <= count_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_count != 2'd3);

  // the second lane is pushed only with the first
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push[1] |-> i_push[0]);
`endif

endmodule
