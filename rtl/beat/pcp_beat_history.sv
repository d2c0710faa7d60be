module pcp_beat_history
  import pcp_pkg::*;
  import pcp_beat_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_push,
    input  coarse_t               i_rr,
    output logic    [HIST_CW-1:0] o_count,
    output coarse_t               o_median,
    output logic                  o_median_valid
);

  localparam int BIN_W = $clog2(RR_BINS);
  localparam int RING_W = $clog2(RR_HISTORY);
  localparam int GROUPS = RR_BINS / WALK_BINS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int ESTIMATE_W = BIN_W + 1;
  localparam int RANGE_W = COARSE_W - 1;
  localparam int BIN_SCALE_SHIFT = 32;
  localparam int BIN_SCALE_W = 18;
  localparam int BIN_PRODUCT_W = RANGE_W + BIN_SCALE_W;

  // ceil(2^32 / 30518); the estimate is the bin or one above it over the range
  localparam logic [BIN_SCALE_W-1:0] BIN_SCALE = 18'd140_736;
  localparam coarse_t RANGE_END = coarse_t'(RR_BINS * RR_BIN_COARSE);
  localparam coarse_t BIN_COARSE = coarse_t'(RR_BIN_COARSE);
  localparam coarse_t BIN_HALF = coarse_t'(RR_BIN_COARSE / 2);

  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [HIST_CW-1:0] count_t;

  // bin index
  logic step1_valid_r;
  logic step1_over_r;
  logic [RANGE_W-1:0] step1_rr_r;
  logic [ESTIMATE_W-1:0] step1_estimate_r;
  logic [BIN_PRODUCT_W-1:0] product;
  logic step2_valid_r;
  logic step2_over_r;
  logic [RANGE_W-1:0] step2_rr_r;
  logic [ESTIMATE_W-1:0] step2_estimate_r;
  coarse_t step2_back_r;
  logic step3_valid_r;
  bin_t step3_bin_r;
  logic [ESTIMATE_W-1:0] estimate;
  logic [ESTIMATE_W-1:0] corrected;

  // ring and histogram
  bin_t ring_r[RR_HISTORY];
  count_t hist_r[RR_BINS];
  logic [RING_W-1:0] write_r;
  count_t count_r;
  logic add_valid_r;
  bin_t add_bin_r;
  bin_t leaving_r;

  // median walk
  logic walking_r;
  logic [GROUP_W-1:0] read_group_r;
  logic read_valid_r;
  logic [GROUP_W-1:0] sum_group_r;
  count_t [WALK_BINS-1:0] read_counts_r;
  count_t running_r;
  count_t target_r;
  logic found_r;
  bin_t found_bin_r;
  logic median_valid_r;
  coarse_t median_r;
  logic busy;
  logic walk_start;
  logic found;
  bin_t found_bin;
  count_t [WALK_BINS-1:0] prefix;

  // bin index by multiply and correct, past the range the last bin
  assign product = BIN_PRODUCT_W'(i_rr[RANGE_W-1:0]) * BIN_PRODUCT_W'(BIN_SCALE);
  assign estimate = step1_estimate_r;
  assign corrected = (step2_back_r > coarse_t'(step2_rr_r)) ? step2_estimate_r - 1'b1 :
      step2_estimate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step1_valid_r <= 1'b0;
      step1_over_r <= 1'b0;
      step1_rr_r <= '0;
      step1_estimate_r <= '0;
      step2_valid_r <= 1'b0;
      step2_over_r <= 1'b0;
      step2_rr_r <= '0;
      step2_estimate_r <= '0;
      step2_back_r <= '0;
      step3_valid_r <= 1'b0;
      step3_bin_r <= '0;
    end else begin
      step1_valid_r <= i_push;
      step1_over_r <= (i_rr >= RANGE_END);
      step1_rr_r <= i_rr[RANGE_W-1:0];
      step1_estimate_r <= product[BIN_PRODUCT_W-1:BIN_SCALE_SHIFT];
      step2_valid_r <= step1_valid_r;
      step2_over_r <= step1_over_r;
      step2_rr_r <= step1_rr_r;
      step2_estimate_r <= estimate;
      step2_back_r <= coarse_t'(estimate) * BIN_COARSE;
      step3_valid_r <= step2_valid_r;
      step3_bin_r <= step2_over_r ? bin_t'(RR_BINS - 1) : corrected[BIN_W-1:0];
    end
  end

  // the oldest bin leaves in the clock before the new one enters; it is read
  // a clock ahead, since the ring only moves when a bin enters

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < RR_BINS; b++) begin
        hist_r[b] <= '0;
      end
      write_r <= '0;
      count_r <= '0;
      add_valid_r <= 1'b0;
      add_bin_r <= '0;
      leaving_r <= '0;
    end else begin
      leaving_r   <= ring_r[write_r];
      add_valid_r <= step3_valid_r;
      add_bin_r   <= step3_bin_r;
      if (step3_valid_r && (count_r == count_t'(RR_HISTORY))) begin
        hist_r[leaving_r] <= hist_r[leaving_r] - 1'b1;
      end
      if (add_valid_r) begin
        hist_r[add_bin_r] <= hist_r[add_bin_r] + 1'b1;
        write_r <= write_r + 1'b1;
        if (count_r != count_t'(RR_HISTORY)) begin
          count_r <= count_r + 1'b1;
        end
      end
    end
  end

  // ring contents are read only once every entry has been written
  always_ff @(posedge i_clk) begin
    if (add_valid_r) begin
      ring_r[write_r] <= add_bin_r;
    end
  end

  // walk, a group of bins per clock: one clock reads, the next adds
  assign busy = step1_valid_r || step2_valid_r || step3_valid_r || add_valid_r;
  assign walk_start = !busy && !i_push && !walking_r && !found_r && !median_valid_r;

  always_comb begin
    count_t sum;
    found = 1'b0;
    found_bin = '0;
    sum = running_r;
    for (int k = 0; k < WALK_BINS; k++) begin
      sum = sum + read_counts_r[k];
      prefix[k] = sum;
    end
    for (int k = WALK_BINS - 1; k >= 0; k--) begin
      if (prefix[k] >= target_r) begin
        found = 1'b1;
        found_bin = {sum_group_r, k[BIN_W-GROUP_W-1:0]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walking_r <= 1'b0;
      read_group_r <= '0;
      read_valid_r <= 1'b0;
      sum_group_r <= '0;
      read_counts_r <= '0;
      running_r <= '0;
      target_r <= '0;
      found_r <= 1'b0;
      found_bin_r <= '0;
      median_valid_r <= 1'b0;
      median_r <= '0;
    end else begin
      read_valid_r <= 1'b0;
      found_r <= 1'b0;
      if (walk_start) begin
        walking_r <= 1'b1;
        read_group_r <= '0;
        running_r <= '0;
        target_r <= (count_r + 1'b1) >> 1;
      end else if (walking_r && !found_r) begin
        for (int k = 0; k < WALK_BINS; k++) begin
          read_counts_r[k] <= hist_r[{read_group_r, k[BIN_W-GROUP_W-1:0]}];
        end
        sum_group_r  <= read_group_r;
        read_valid_r <= 1'b1;
        read_group_r <= read_group_r + 1'b1;
        if (read_valid_r) begin
          running_r <= prefix[WALK_BINS-1];
          if (found) begin
            walking_r <= 1'b0;
            read_valid_r <= 1'b0;
            found_r <= 1'b1;
            found_bin_r <= found_bin;
          end
        end
      end
      if (found_r) begin
        median_r <= coarse_t'(found_bin_r) * BIN_COARSE + BIN_HALF;
        median_valid_r <= 1'b1;
      end
      if (i_push) begin
        walking_r <= 1'b0;
        read_valid_r <= 1'b0;
        found_r <= 1'b0;
        median_valid_r <= 1'b0;
      end
    end
  end

  // the product's fraction and the corrected estimate's top bit are always dropped
  logic unused_bits;
  assign unused_bits = ^{product[BIN_SCALE_SHIFT-1:0], corrected[BIN_W]};

  assign o_count = count_r;
  assign o_median = median_r;
  assign o_median_valid = median_valid_r;

`ifndef SYNTHESIS
  a_push_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !busy)
  else $error("pcp_beat_history: interval pushed while the previous one enters");

  a_walk_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   walking_r && read_valid_r && (sum_group_r == GROUP_W'(GROUPS - 1)) |-> found)
  else $error("pcp_beat_history: walk passed the last bin");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= count_t'(RR_HISTORY))
  else $error("pcp_beat_history: history over its size");
`endif

endmodule
