module pcp_coinc_fifo2 #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [      1:0] i_push,
    input  logic [WIDTH-1:0] i_data     [2],
    input  logic [      1:0] i_pop_count,
    output logic [WIDTH-1:0] o_data     [2],
    output logic [   CW-1:0] o_count
);

  // Entries are interleaved over banks of at most 32 rows, and the fields are cut
  // into slices, so that no array passes 4,096 bits and no read selects among more
  // than 32 rows.
  localparam int unsigned ROWS_MAX = 32;
  localparam int unsigned BANKS = (DEPTH > ROWS_MAX) ? DEPTH / ROWS_MAX : 2;
  localparam int unsigned ROWS = DEPTH / BANKS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ARRAY_BITS_MAX = 4096;
  localparam int unsigned SLICES = (ROWS * WIDTH + ARRAY_BITS_MAX - 1) / ARRAY_BITS_MAX;
  localparam int unsigned SLICE_W = (WIDTH + SLICES - 1) / SLICES;
  localparam int unsigned PADDED_W = SLICES * SLICE_W;

  logic [AW-1:0] wr_r, wr_nxt;
  logic [AW-1:0] rd_r, rd_nxt;
  logic [CW-1:0] count_r, count_nxt;
  logic [1:0] push_count;
  logic [AW-1:0] slot[2];
  logic [AW-1:0] read_slot[2];
  logic [PADDED_W-1:0] write_data[2];
  logic [PADDED_W-1:0] bank_data[BANKS];
  logic [BANKS-1:0] bank_write;
  logic [ROW_W-1:0] bank_write_row[BANKS];
  logic [PADDED_W-1:0] bank_write_data[BANKS];
  logic [ROW_W-1:0] bank_read_row[BANKS];

  assign push_count = {1'b0, i_push[0]} + {1'b0, i_push[1]};
  assign slot[0] = wr_r;
  assign slot[1] = wr_r + AW'(i_push[0]);
  assign read_slot[0] = rd_r;
  assign read_slot[1] = rd_r + 1'b1;

  always_comb begin
    wr_nxt = wr_r + AW'(push_count);
    rd_nxt = rd_r + AW'(i_pop_count);
    count_nxt = count_r + CW'(push_count) - CW'(i_pop_count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r <= '0;
      rd_r <= '0;
      count_r <= '0;
    end else begin
      wr_r <= wr_nxt;
      rd_r <= rd_nxt;
      count_r <= count_nxt;
    end
  end

  // bank ports: two pushes and two reads always fall in different banks
  always_comb begin
    for (int i = 0; i < 2; i++) write_data[i] = PADDED_W'(i_data[i]);
    for (int b = 0; b < BANKS; b++) begin
      bank_write[b] = 1'b0;
      bank_write_row[b] = '0;
      bank_write_data[b] = write_data[0];
      bank_read_row[b] = '0;
      for (int i = 0; i < 2; i++) begin
        if (i_push[i] && BANK_W'(slot[i]) == BANK_W'(b)) begin
          bank_write[b] = 1'b1;
          bank_write_row[b] = ROW_W'(slot[i] >> BANK_W);
          bank_write_data[b] = write_data[i];
        end
        if (BANK_W'(read_slot[i]) == BANK_W'(b)) bank_read_row[b] = ROW_W'(read_slot[i] >> BANK_W);
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      logic [SLICE_W-1:0] mem_r[ROWS];

      always_ff @(posedge i_clk) begin
        if (bank_write[b]) mem_r[bank_write_row[b]] <= bank_write_data[b][s*SLICE_W+:SLICE_W];
      end

      assign bank_data[b][s*SLICE_W+:SLICE_W] = mem_r[bank_read_row[b]];
    end
  end

  always_comb begin
    for (int i = 0; i < 2; i++) o_data[i] = WIDTH'(bank_data[BANK_W'(read_slot[i])]);
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, count_r} + (CW + 1)'(push_count) <= (CW + 1)'(DEPTH) + (CW + 1)'(i_pop_count));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) CW'(i_pop_count) <= count_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_count != 2'd3);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push[1] |-> i_push[0]);
`endif

endmodule
