module pcp_merge_formal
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

  // one clock of reset, then free running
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

  // watched single, picked freely during reset
  logic [1:0] watch_sector;
  logic [SEQ_W-1:0] watch_seq;
  logic watch_in_r;
  logic watch_out_r;
  single_t watch_r;

  logic watch_accept;

  assign watch_accept = i_single_valid[watch_sector] && single_ready[watch_sector] &&
      accepted[watch_sector] == watch_seq;

  // taken singles
  logic [1:0] taken;
  logic [SEQ_W-1:0] seq[2];

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      taken[l] = rst_n && valid[l] && i_ready && items[l].kind == ITEM_SINGLE;
      seq[l]   = items[l].crystal_a[SEQ_W-1:0];
    end
  end

  // offset of a stamp in the window, then the sector
  function automatic logic [7:0] order_key(time_t stamp, sector_t sector);
    time_t offset;
    offset = stamp - BASE;
    return {offset[5:0], sector[1:0]};
  endfunction

  logic last_valid_r;
  logic [7:0] last_key_r;
  logic [N_SECTORS-1:0][SEQ_W-1:0] emitted_r;
  logic [N_SECTORS-1:0][SEQ_W-1:0] emitted_nxt;
  logic [7:0] lane_key[2];

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      lane_key[l] = order_key(items[l].stamp, items[l].sector);
    end
    emitted_nxt = emitted_r;
    for (int l = 0; l < 2; l++) begin
      if (taken[l]) begin
        emitted_nxt[items[l].sector[1:0]] = emitted_nxt[items[l].sector[1:0]] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_sector <= i_watch_sector;
      watch_seq    <= i_watch_seq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      last_valid_r <= 1'b0;
      emitted_r    <= '0;
      watch_in_r   <= 1'b0;
      watch_out_r  <= 1'b0;
    end else begin
      emitted_r <= emitted_nxt;
      if (taken[1]) begin
        last_valid_r <= 1'b1;
        last_key_r   <= lane_key[1];
      end else if (taken[0]) begin
        last_valid_r <= 1'b1;
        last_key_r   <= lane_key[0];
      end
      if (watch_accept && !watch_in_r) begin
        watch_in_r <= 1'b1;
        watch_r    <= i_single[watch_sector];
      end
      for (int l = 0; l < 2; l++) begin
        if (taken[l] && items[l].sector[1:0] == watch_sector && seq[l] == watch_seq &&
            watch_in_r) begin
          watch_out_r <= 1'b1;
        end
      end
    end
  end

  // properties
  logic range_ok;
  logic order_ok;
  logic lanes_ok;
  logic sequence_ok;
  logic held_ok;
  logic payload_ok;

  always_comb begin
    range_ok   = 1'b1;
    payload_ok = 1'b1;
    for (int l = 0; l < 2; l++) begin
      if (taken[l]) begin
        range_ok &= items[l].sector < sector_t'(N_SECTORS);
        range_ok &= (items[l].stamp - BASE) < time_t'(33) && items[l].stamp != BASE;
      end
      if (taken[l] && items[l].sector[1:0] == watch_sector && seq[l] == watch_seq && watch_in_r &&
          !watch_out_r) begin
        payload_ok &= items[l].stamp == watch_r.stamp && items[l].energy == watch_r.energy &&
            items[l].tag == watch_r.tag;
      end
    end

    // lane 0 after the last taken single, lane 1 after lane 0
    order_ok = 1'b1;
    if (taken[0] && last_valid_r) begin
      order_ok &= lane_key[0] >= last_key_r;
    end
    if (taken[0] && taken[1]) begin
      order_ok &= lane_key[1] >= lane_key[0];
    end
    lanes_ok = !taken[1] || taken[0];

    // each sector's singles leave once each, in arrival order
    sequence_ok = 1'b1;
    held_ok = 1'b1;
    if (taken[0]) begin
      sequence_ok &= seq[0] == emitted_r[items[0].sector[1:0]];
      held_ok &= emitted_r[items[0].sector[1:0]] != accepted[items[0].sector[1:0]];
    end
    if (taken[1] && taken[0] && items[1].sector == items[0].sector) begin
      sequence_ok &= seq[1] == emitted_r[items[1].sector[1:0]] + 1'b1;
      held_ok &= emitted_r[items[1].sector[1:0]] + 1'b1 != accepted[items[1].sector[1:0]];
    end else if (taken[1]) begin
      sequence_ok &= seq[1] == emitted_r[items[1].sector[1:0]];
      held_ok &= emitted_r[items[1].sector[1:0]] != accepted[items[1].sector[1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      a_range : assert (range_ok);
      a_order : assert (order_ok);
      a_lanes : assert (lanes_ok);
      a_sequence : assert (sequence_ok);
      a_accepted_first : assert (held_ok);
      a_payload : assert (payload_ok);
    end
  end

endmodule
