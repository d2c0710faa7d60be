// Cover points of the test plan (doc/test_plan.rst). They read the design
// through hierarchical names from tb_top and drive nothing.
module tb_top_cover (
    input logic i_clk,
    input logic i_rst_n
);

  import pcp_pkg::*;
  import pcp_reg_pkg::*;
  import pcp_tb_pkg::check;

  localparam longint MARK_PERIOD = 64'd250_000_000;

  // list-mode words leaving the formatter
  word_type_e word_type[LANES];
  logic [LANES-1:0] word_fire;
  loss_cause_e loss_cause[LANES];
  verdict_e verdict[LANES];
  epoch_class_e epoch_class[LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      word_fire[l] = tb_top.dut.word_valid[l] && tb_top.dut.word_ready;
      word_type[l] = word_type_e'(tb_top.dut.words[l][63:60]);
      loss_cause[l] = loss_cause_e'(tb_top.dut.words[l][59:56]);
      verdict[l] = verdict_e'(tb_top.dut.words[l][59:58]);
      epoch_class[l] = epoch_class_e'(tb_top.dut.words[l][59:58]);
    end
  end

  function automatic logic word_seen(word_type_e kind);
    for (int l = 0; l < LANES; l++) if (word_fire[l] && word_type[l] == kind) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic loss_seen(loss_cause_e cause);
    for (int l = 0; l < LANES; l++)
    if (word_fire[l] && word_type[l] == WORD_LOSS && loss_cause[l] == cause) return 1'b1;
    return 1'b0;
  endfunction

  // loss markers that the DMA writer puts into the ring itself
  function automatic logic dma_loss_seen();
    for (int h = 0; h < AXI_DATA_W / WORD_W; h++) begin
      logic [WORD_W-1:0] word = tb_top.wdata[h*WORD_W+:WORD_W];
      if (tb_top.wvalid && tb_top.wready && tb_top.wstrb[h*WORD_W/8] &&
          word_type_e'(word[63:60]) == WORD_LOSS &&
          loss_cause_e'(word[59:56]) inside {LOSS_DMA_PROMPT, LOSS_DMA_DELAYED, LOSS_DMA_OTHER})
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic verdict_seen(verdict_e value);
    for (int l = 0; l < LANES; l++)
    if (word_fire[l] && word_type[l] == WORD_VERDICT && verdict[l] == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic epoch_seen(epoch_class_e value);
    for (int l = 0; l < LANES; l++)
    if (word_fire[l] && word_type[l] == WORD_EPOCH && epoch_class[l] == value) return 1'b1;
    return 1'b0;
  endfunction

  // pairs leaving the coincidence unit, by the policy of their epoch
  function automatic logic pair_seen(item_kind_e kind, policy_e policy);
    for (int l = 0; l < LANES; l++)
    if (tb_top.dut.coinc_valid[l] && tb_top.dut.tagger_ready &&
        tb_top.dut.coinc_items[l].kind == kind &&
        tb_top.dut.u_coinc.settings_r[tb_top.dut.coinc_items[l].tag].policy == policy)
      return 1'b1;
    return 1'b0;
  endfunction

  // singles in the window of each single after the prompt match
  function automatic logic multiplicity_seen(int count);
    for (int l = 0; l < LANES; l++) begin
      int partners = $countones(tb_top.dut.u_coinc.match_lanes[l].partners);
      if (tb_top.dut.u_coinc.match_valid[l] && partners + 1 == count) return 1'b1;
    end
    return 1'b0;
  endfunction

  // items entering the coincidence unit
  function automatic logic coinc_in_seen(item_kind_e kind);
    for (int l = 0; l < LANES; l++)
    if (tb_top.dut.merge_valid[l] && tb_top.dut.coinc_ready && tb_top.dut.coinc_in[l].kind == kind)
      return 1'b1;
    return 1'b0;
  endfunction

  logic prompt_open;
  logic delayed_open;
  logic stale_open_r;
  time_t last_stamp_r;
  logic wrap_step;
  logic [31:0] wr_ptr_r;
  logic cur_tag_r;
  logic commit_both_write;

  assign prompt_open  = |tb_top.dut.u_coinc.u_prompt.list_valid_r;
  assign delayed_open = ~&tb_top.dut.u_coinc.line_empty;

  always_comb begin
    wrap_step = 1'b0;
    for (int l = 0; l < LANES; l++)
    if (tb_top.dut.merge_valid[l] && tb_top.dut.coinc_ready &&
        tb_top.dut.coinc_in[l].kind == ITEM_SINGLE &&
        tb_top.dut.coinc_in[l].stamp[47] == 1'b0 && last_stamp_r[47] == 1'b1)
      wrap_step = 1'b1;
  end

  // a stale sector reported while a window is open, until its recovery
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_open_r <= 1'b0;
      last_stamp_r <= '0;
      wr_ptr_r <= '0;
      cur_tag_r <= 1'b0;
    end else begin
      if (coinc_in_seen(ITEM_STALE) && prompt_open) stale_open_r <= 1'b1;
      for (int l = 0; l < LANES; l++)
      if (tb_top.dut.merge_valid[l] && tb_top.dut.coinc_ready &&
          tb_top.dut.coinc_in[l].kind == ITEM_SINGLE)
        last_stamp_r <= tb_top.dut.coinc_in[l].stamp;
      wr_ptr_r  <= tb_top.dut.wr_ptr;
      cur_tag_r <= tb_top.dut.tm_cur_tag;
    end
  end

  // a commit of both classes written at a mark time while the R-trigger is high
  assign commit_both_write = tb_top.psel && tb_top.penable && tb_top.pready && tb_top.pwrite &&
      tb_top.paddr == REG_COMMIT && tb_top.pwdata[1:0] == 2'b11 && tb_top.rtrig &&
      (tb_top.dut.local_time % MARK_PERIOD) == 0;

  // hits of each point, printed at the end of the run for make coverage, since
  // the simulator of make test writes no cover report
  int hits[string];

  final foreach (hits[name]) $display("cover point %s hits %0d", name, hits[name]);

  // points that a run too long for make ci must hit itself, +cover_required=NAME,NAME
  string required[$];

  initial begin
    string names;
    int start;
    if ($value$plusargs("cover_required=%s", names)) begin
      start = 0;
      for (int k = 0; k <= names.len(); k++) begin
        if (k == names.len() || names[k] == ",") begin
          if (k > start) required.push_back(names.substr(start, k - 1));
          start = k + 1;
        end
      end
    end
  end

  function automatic void check_required();
    foreach (required[k])
    check(hits.exists(required[k]) && hits[required[k]] > 0, $sformatf(
          "cover point %s hit", required[k]));
  endfunction

  // list-mode item kinds
  c_word_prompt :
  cover property (@(posedge i_clk) word_seen(WORD_PROMPT)) hits["c_word_prompt"]++;
  c_word_delayed :
  cover property (@(posedge i_clk) word_seen(WORD_DELAYED)) hits["c_word_delayed"]++;
  c_word_time_mark :
  cover property (@(posedge i_clk) word_seen(WORD_TIME_MARK)) hits["c_word_time_mark"]++;
  c_word_rwave :
  cover property (@(posedge i_clk) word_seen(WORD_RWAVE)) hits["c_word_rwave"]++;
  c_word_verdict :
  cover property (@(posedge i_clk) word_seen(WORD_VERDICT)) hits["c_word_verdict"]++;
  c_word_epoch :
  cover property (@(posedge i_clk) word_seen(WORD_EPOCH)) hits["c_word_epoch"]++;
  c_word_epoch_counts :
  cover property (@(posedge i_clk) word_seen(WORD_EPOCH_COUNTS)) hits["c_word_epoch_counts"]++;
  c_word_stale :
  cover property (@(posedge i_clk) word_seen(WORD_STALE)) hits["c_word_stale"]++;
  c_word_recover :
  cover property (@(posedge i_clk) word_seen(WORD_RECOVER)) hits["c_word_recover"]++;
  c_word_loss :
  cover property (@(posedge i_clk) word_seen(WORD_LOSS)) hits["c_word_loss"]++;

  // policy against prompt and delayed
  c_discard_prompt :
  cover property (@(posedge i_clk) pair_seen(
      ITEM_PROMPT, POLICY_DISCARD
  ))
    hits["c_discard_prompt"]++;
  c_discard_delayed :
  cover property (@(posedge i_clk) pair_seen(
      ITEM_DELAYED, POLICY_DISCARD
  ))
    hits["c_discard_delayed"]++;
  c_all_prompt :
  cover property (@(posedge i_clk) pair_seen(ITEM_PROMPT, POLICY_ALL)) hits["c_all_prompt"]++;
  c_all_delayed :
  cover property (@(posedge i_clk) pair_seen(ITEM_DELAYED, POLICY_ALL)) hits["c_all_delayed"]++;
  c_best_prompt :
  cover property (@(posedge i_clk) pair_seen(ITEM_PROMPT, POLICY_BEST)) hits["c_best_prompt"]++;
  c_best_delayed :
  cover property (@(posedge i_clk) pair_seen(ITEM_DELAYED, POLICY_BEST)) hits["c_best_delayed"]++;

  // multiplicity and window losses
  c_multiplicity_1 :
  cover property (@(posedge i_clk) multiplicity_seen(1)) hits["c_multiplicity_1"]++;
  c_multiplicity_2 :
  cover property (@(posedge i_clk) multiplicity_seen(2)) hits["c_multiplicity_2"]++;
  c_multiplicity_3 :
  cover property (@(posedge i_clk) multiplicity_seen(3)) hits["c_multiplicity_3"]++;
  c_multiplicity_4 :
  cover property (@(posedge i_clk) multiplicity_seen(4)) hits["c_multiplicity_4"]++;
  c_multiplicity_5 :
  cover property (@(posedge i_clk) multiplicity_seen(5)) hits["c_multiplicity_5"]++;
  c_multiplicity_6 :
  cover property (@(posedge i_clk) multiplicity_seen(6)) hits["c_multiplicity_6"]++;
  c_multiplicity_7 :
  cover property (@(posedge i_clk) multiplicity_seen(7)) hits["c_multiplicity_7"]++;
  c_multiplicity_8 :
  cover property (@(posedge i_clk) multiplicity_seen(8)) hits["c_multiplicity_8"]++;
  c_window_full :
  cover property (@(posedge i_clk) loss_seen(LOSS_WINDOW_FULL)) hits["c_window_full"]++;
  c_delay_full :
  cover property (@(posedge i_clk) loss_seen(LOSS_DELAY_FULL)) hits["c_delay_full"]++;
  c_hold_closed :
  cover property (@(posedge i_clk) loss_seen(LOSS_HOLD_CLOSED)) hits["c_hold_closed"]++;

  // commits
  c_commit_time_mark :
  cover property (@(posedge i_clk) epoch_seen(EPOCH_CLASS_TIME_MARK)) hits["c_commit_time_mark"]++;
  c_commit_rwave :
  cover property (@(posedge i_clk) epoch_seen(EPOCH_CLASS_RWAVE)) hits["c_commit_rwave"]++;
  c_commit_both_mark_rwave :
  cover property (@(posedge i_clk) commit_both_write) hits["c_commit_both_mark_rwave"]++;
  c_table_bank_swap :
  cover property (@(posedge i_clk) i_rst_n && tb_top.dut.tm_cur_tag != cur_tag_r &&
      tb_top.dut.tm_settings[0].bank_select != tb_top.dut.tm_settings[1].bank_select)
    hits["c_table_bank_swap"]++;

  // stale sectors and the wrap
  c_stale_open_window :
  cover property (@(posedge i_clk) coinc_in_seen(
      ITEM_STALE
  ) && prompt_open)
    hits["c_stale_open_window"]++;
  c_recover_after_stale :
  cover property (@(posedge i_clk) stale_open_r && coinc_in_seen(
      ITEM_RECOVER
  ))
    hits["c_recover_after_stale"]++;
  c_wrap_open_prompt :
  cover property (@(posedge i_clk) wrap_step && prompt_open) hits["c_wrap_open_prompt"]++;
  c_wrap_open_delayed :
  cover property (@(posedge i_clk) wrap_step && delayed_open) hits["c_wrap_open_delayed"]++;

  // beats
  c_verdict_accepted :
  cover property (@(posedge i_clk) verdict_seen(VERDICT_ACCEPTED)) hits["c_verdict_accepted"]++;
  c_verdict_rejected :
  cover property (@(posedge i_clk) verdict_seen(VERDICT_REJECTED)) hits["c_verdict_rejected"]++;
  c_verdict_missed :
  cover property (@(posedge i_clk) verdict_seen(VERDICT_MISSED)) hits["c_verdict_missed"]++;
  c_verdict_lead_off :
  cover property (@(posedge i_clk) verdict_seen(VERDICT_LEAD_OFF)) hits["c_verdict_lead_off"]++;
  c_gate_count_1 :
  cover property (@(posedge i_clk) tb_top.dut.beat_event_valid &&
      tb_top.dut.beat_event.gate_count == 1)
    hits["c_gate_count_1"]++;
  c_gate_count_32 :
  cover property (@(posedge i_clk) tb_top.dut.beat_event_valid &&
      tb_top.dut.beat_event.gate_count == 32)
    hits["c_gate_count_32"]++;

  // ring buffer
  c_ring_wrap :
  cover property (@(posedge i_clk) i_rst_n && tb_top.dut.wr_ptr < wr_ptr_r) hits["c_ring_wrap"]++;
  c_ring_overflow :
  cover property (@(posedge i_clk) dma_loss_seen()) hits["c_ring_overflow"]++;
  c_axi_error :
  cover property (@(posedge i_clk) tb_top.dut.dma_error_event) hits["c_axi_error"]++;
  c_watermark_irq :
  cover property (@(posedge i_clk) tb_top.dut.watermark_hit && tb_top.irq)
    hits["c_watermark_irq"]++;

endmodule
