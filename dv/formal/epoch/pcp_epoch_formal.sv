module pcp_epoch_formal
  import pcp_pkg::*;
#(
    parameter int N_SECTORS = 4
) (
    input logic                                                               i_clk,
    input single_t [N_SECTORS-1:0]                                            i_single,
    input logic    [N_SECTORS-1:0]                                            i_single_valid,
    input time_t   [N_SECTORS-1:0]                                            i_horizon,
    input logic    [N_SECTORS-1:0]                                            i_stale,
    input logic    [N_SECTORS-1:0]                                            i_rejoin,
    input time_t                                                              i_local_time,
    input logic                                                               i_tm_pending,
    input time_t                                                              i_tm_commit_time,
    input logic    [N_SECTORS-1:0][INGRESS_LOSS_CAUSES-1:0][LOSS_COUNT_W-1:0] i_loss_report,
    input logic                                                               i_ready,
    input logic    [          1:0]                                            i_watch_sector,
    input logic    [          4:0]                                            i_watch_seq
);

  localparam int SEQ_W = 5;
  localparam time_t BASE = TIME_MARK_PERIOD - time_t'(17);

  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
  end

  logic [N_SECTORS-1:0] single_ready;
  time_t frontier;
  logic report;
  item_t [1:0] items;
  logic [1:0] valid;
  time_t horizon_out;
  logic [N_SECTORS-1:0][SEQ_W-1:0] accepted;

  pcp_merge #(
      .N_SECTORS(N_SECTORS)
  ) dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_single        (i_single),
      .i_single_valid  (i_single_valid),
      .o_single_ready  (single_ready),
      .i_horizon       (i_horizon),
      .i_stale         (i_stale),
      .i_rejoin        (i_rejoin),
      .o_frontier      (frontier),
      .i_local_time    (i_local_time),
      .i_tm_pending    (i_tm_pending),
      .i_tm_commit_time(i_tm_commit_time),
      .o_report        (report),
      .i_loss_report   (i_loss_report),
      .o_items         (items),
      .o_valid         (valid),
      .i_ready         (i_ready),
      .o_horizon       (horizon_out)
  );

  pcp_merge_env #(
      .N_SECTORS(N_SECTORS),
      .SEQ_W    (SEQ_W)
  ) u_env (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_single      (i_single),
      .i_single_valid(i_single_valid),
      .i_single_ready(single_ready),
      .i_horizon     (i_horizon),
      .i_stale       (i_stale),
      .i_rejoin      (i_rejoin),
      .i_frontier    (frontier),
      .i_local_time  (i_local_time),
      .o_accepted    (accepted)
  );

  // a commit stays pending for the whole run or never comes, and it applies
  // either at the first mark or at the second, which lies outside the window
  logic  pending_r;
  time_t commit_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pending_r <= i_tm_pending;
      commit_r  <= i_tm_commit_time;
    end
  end

  // the ingress tag rule, with no calibration offset
  always_comb begin
    if (rst_n) begin
      assume (i_tm_pending == pending_r && i_tm_commit_time == commit_r);
      assume (commit_r == TIME_MARK_PERIOD || commit_r == TIME_MARK_PERIOD + TIME_MARK_PERIOD);
      for (int s = 0; s < N_SECTORS; s++) begin
        if (i_single_valid[s]) begin
          assume (i_single[s].tag == (pending_r && (i_single[s].stamp - commit_r) < TIME_HALF));
        end
      end
    end
  end

  // watched single, picked freely during reset
  logic [1:0] watch_sector;
  logic [SEQ_W-1:0] watch_seq;
  logic watch_in_r;
  logic watch_out_r;
  single_t watch_r;
  logic watch_accept;
  logic [1:0] watch_taken;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_sector <= i_watch_sector;
      watch_seq    <= i_watch_seq;
    end
  end

  assign watch_accept = i_single_valid[watch_sector] && single_ready[watch_sector] &&
      accepted[watch_sector] == watch_seq && !watch_in_r;

  logic [1:0] taken;
  logic [1:0] mark_taken;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      taken[l] = rst_n && valid[l] && i_ready && items[l].kind == ITEM_SINGLE;
      mark_taken[l] = rst_n && valid[l] && i_ready && items[l].kind == ITEM_TIME_MARK;
      watch_taken[l] = taken[l] && watch_in_r && !watch_out_r &&
          items[l].sector[1:0] == watch_sector && items[l].crystal_a[SEQ_W-1:0] == watch_seq;
    end
  end

  logic first_mark_r;
  logic flagged_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_in_r   <= 1'b0;
      watch_out_r  <= 1'b0;
      first_mark_r <= 1'b0;
      flagged_r    <= 1'b0;
    end else begin
      if (watch_accept) begin
        watch_in_r <= 1'b1;
        watch_r    <= i_single[watch_sector];
      end
      if (watch_taken != '0) begin
        watch_out_r <= 1'b1;
      end
      if (mark_taken[0]) begin
        first_mark_r <= 1'b1;
        if (items[0].flag) begin
          flagged_r <= 1'b1;
        end
      end
    end
  end

  // properties
  logic tag_kept_ok;
  logic epoch_ok;
  logic placement_ok;
  logic flag_ok;
  logic flag_once_ok;
  logic mark_once_ok;

  always_comb begin
    tag_kept_ok = 1'b1;
    epoch_ok = 1'b1;
    placement_ok = 1'b1;
    for (int l = 0; l < 2; l++) begin
      if (watch_taken[l]) begin
        tag_kept_ok &= items[l].tag == watch_r.tag;
      end
      if (taken[l]) begin
        epoch_ok &= items[l].tag == flagged_r;
        placement_ok &= first_mark_r == ((items[l].stamp - TIME_MARK_PERIOD) < TIME_HALF);
      end
    end
    flag_ok = !mark_taken[0] || items[0].flag == (pending_r && items[0].stamp == commit_r);
    flag_once_ok = !(mark_taken[0] && items[0].flag && flagged_r);
    mark_once_ok = !mark_taken[0] || (items[0].stamp == TIME_MARK_PERIOD && !first_mark_r);
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      a_tag_kept : assert (tag_kept_ok);
      a_epoch_split : assert (epoch_ok);
      a_mark_placement : assert (placement_ok);
      a_mark_once : assert (mark_once_ok);
      a_commit_flag : assert (flag_ok);
      a_flag_once : assert (flag_once_ok);
    end
  end

endmodule
