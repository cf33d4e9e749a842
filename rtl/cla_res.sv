// Resolver: picks the best candidate over the trees, reads its action record
// and queues the result word for the result port
//
// The pick takes two cycles: every pair of trees is compared on
// {prio, rule_id} in the first, and the tree that beats all others is selected
// in the second. The action index then reads the action SRAM, the word is
// corrected, errors are replaced by the fail-closed result, and the word goes
// through a register into the result FIFO. Host operations on the action
// table use the cycles in which no lookup reads the SRAM.
module cla_res
  import cla_pkg::*;
  import cla_ecc_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  best_t      [   NUM_TREES-1:0] i_best,
    // The packet length is for the byte counters, which are not built
    /* verilator lint_off UNUSEDSIGNAL */
    input  meta_t                         i_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ACTION_IDX_W-1:0] i_default_action,
    input  logic       [    ACTION_W-1:0] i_fail_action,
    output logic                          o_res_tvalid,
    input  logic                          i_res_tready,
    output logic       [    RESULT_W-1:0] o_res_tdata,
    output logic                          o_leave_valid,
    output logic                          o_leave_gen,
    input  logic                          i_acc_valid,
    // Only the fields of an action operation are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  acc_op_t                       i_acc_op,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_acc_ready,
    output logic                          o_ret_valid,
    output acc_ret_t                      o_ret,
    output logic                          o_clear_done,
    output logic                          o_stat_lookup,
    output logic                          o_stat_hit,
    output logic                          o_stat_miss,
    output logic                          o_stat_corr,
    output logic                          o_stat_uncorr,
    output logic                          o_log_valid,
    output log_entry_t                    o_log
);

  localparam int unsigned FIFO_DEPTH = result_fifo_depth(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned LOOKUP_LATENCY = latency(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned ACTION_WORD_W = ecc_word_w(ACTION_W);
  localparam int unsigned ACTION_CHECK_W = ecc_check_w(ACTION_W);
  localparam int unsigned TREE_NUM_W = NUM_TREES > 1 ? $clog2(NUM_TREES) : 1;
  localparam int unsigned LOG_TREE_W = 4;

  // Candidate rank: non-candidates sort last, then {prio, rule_id}
  localparam int unsigned RANK_W = 1 + PRIO_W + RULE_ID_W;

  typedef logic [RANK_W-1:0] rank_t;

  // ---------------------------------------------------------------------------
  // Pick, first cycle: pairwise compares
  // ---------------------------------------------------------------------------
  rank_t [ NUM_TREES-1:0]                   rank;
  logic  [ NUM_TREES-1:0]                   candidate;
  logic  [ NUM_TREES-1:0]                   tree_error;
  logic  [ NUM_TREES-1:0]                   tree_corrected;
  logic  [ NUM_TREES-1:0][   NUM_TREES-1:0] beats;

  logic                                     pick_valid_r;
  logic  [ NUM_TREES-1:0][   NUM_TREES-1:0] pick_beats_r;
  logic  [ NUM_TREES-1:0]                   pick_candidate_r;
  logic  [ NUM_TREES-1:0]                   pick_error_r;
  logic  [ NUM_TREES-1:0]                   pick_malformed_r;
  logic                                     pick_corrected_r;
  logic  [ NUM_TREES-1:0][   RULE_ID_W-1:0] pick_rule_r;
  logic  [ NUM_TREES-1:0][ACTION_IDX_W-1:0] pick_action_r;
  logic                                     pick_gen_r;
  logic  [FLOW_TAG_W-1:0]                   pick_flow_r;

  for (genvar t = 0; t < NUM_TREES; t++) begin : g_rank
    assign candidate[t] = i_best[t].valid && i_best[t].hit && !i_best[t].error;
    assign tree_error[t] = i_best[t].valid && i_best[t].error;
    assign tree_corrected[t] = i_best[t].valid && i_best[t].corrected;
    assign rank[t] = {!candidate[t], i_best[t].prio, i_best[t].rule_id};
  end

  // Tree i beats tree j when its rank is lower, or equal with i < j. The
  // lower half reuses the upper half's compares, inverted.
  always_comb begin
    for (int i = 0; i < NUM_TREES; i++) begin
      for (int j = 0; j < NUM_TREES; j++) begin
        if (i == j) beats[i][j] = 1'b1;
        else if (i < j) beats[i][j] = rank[i] <= rank[j];
        else beats[i][j] = !(rank[j] <= rank[i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= i_meta.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_beats_r     <= beats;
    pick_candidate_r <= candidate;
    pick_error_r     <= tree_error;
    for (int t = 0; t < NUM_TREES; t++) pick_malformed_r[t] <= i_best[t].malformed;
    pick_corrected_r <= |tree_corrected;
    pick_gen_r       <= i_meta.gen;
    pick_flow_r      <= i_meta.flow_tag;
    for (int t = 0; t < NUM_TREES; t++) begin
      pick_rule_r[t]   <= i_best[t].rule_id;
      pick_action_r[t] <= i_best[t].action;
    end
  end

  // ---------------------------------------------------------------------------
  // Pick, second cycle: winner, action index, lowest failing tree
  // ---------------------------------------------------------------------------
  logic [   NUM_TREES-1:0] winner;
  logic [   RULE_ID_W-1:0] winner_rule;
  logic [ACTION_IDX_W-1:0] winner_action;
  logic                    any_hit;
  logic                    any_error;
  logic [  TREE_NUM_W-1:0] error_tree;
  logic                    error_malformed;

  logic                    addr_valid_r;
  logic                    addr_read_r;
  logic [ACTION_IDX_W-1:0] addr_index_r;
  logic                    addr_match_r;
  logic [   RULE_ID_W-1:0] addr_rule_r;
  logic                    addr_error_r;
  logic [  TREE_NUM_W-1:0] addr_error_tree_r;
  logic                    addr_malformed_r;
  logic                    addr_corrected_r;
  logic                    addr_gen_r;
  logic [  FLOW_TAG_W-1:0] addr_flow_r;

  always_comb begin
    winner_rule   = '0;
    winner_action = '0;
    for (int t = 0; t < NUM_TREES; t++) begin
      winner[t] = &pick_beats_r[t];
      if (winner[t]) begin
        winner_rule   = winner_rule | pick_rule_r[t];
        winner_action = winner_action | pick_action_r[t];
      end
    end
  end

  always_comb begin
    error_tree = '0;
    error_malformed = 1'b0;
    for (int t = NUM_TREES - 1; t >= 0; t--) begin
      if (pick_error_r[t]) begin
        error_tree = TREE_NUM_W'(t);
        error_malformed = pick_malformed_r[t];
      end
    end
  end

  assign any_hit   = |pick_candidate_r;
  assign any_error = |pick_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_valid_r <= 1'b0;
      addr_read_r  <= 1'b0;
    end else begin
      addr_valid_r <= pick_valid_r;
      addr_read_r  <= pick_valid_r && !any_error;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_index_r      <= any_hit ? winner_action : i_default_action;
    addr_match_r      <= any_hit && !any_error;
    addr_rule_r       <= winner_rule;
    addr_error_r      <= any_error;
    addr_error_tree_r <= error_tree;
    addr_malformed_r  <= error_malformed;
    addr_corrected_r  <= pick_corrected_r;
    addr_gen_r        <= pick_gen_r;
    addr_flow_r       <= pick_flow_r;
  end

  // ---------------------------------------------------------------------------
  // Action table: memory clear, host operations and the lookup read
  // ---------------------------------------------------------------------------
  logic                        clear_done_r;
  logic    [ ACTION_IDX_W-1:0] clear_index_r;

  logic                        acc_busy_r;
  logic                        acc_pending_r;
  logic                        acc_read_r;
  logic    [ ACTION_IDX_W-1:0] acc_index_r;
  logic    [     ACTION_W-1:0] acc_data_r;
  inject_e                     acc_inject_r;
  logic                        acc_load;
  logic                        acc_apply;

  logic                        ram_cs;
  logic                        ram_we;
  logic    [ ACTION_IDX_W-1:0] ram_addr;
  logic    [ACTION_WORD_W-1:0] ram_wdata;
  logic    [ACTION_WORD_W-1:0] ram_rdata;
  logic    [ACTION_WORD_W-1:0] host_word;
  logic    [ACTION_WORD_W-1:0] inject_mask;

  // Clear after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_done_r  <= 1'b0;
      clear_index_r <= '0;
    end else if (!clear_done_r) begin
      clear_index_r <= clear_index_r + 1'b1;
      if (clear_index_r == ACTION_IDX_W'(ACTIONS - 1)) clear_done_r <= 1'b1;
    end
  end

  // Access register
  assign acc_load  = i_acc_valid && o_acc_ready;
  assign acc_apply = acc_pending_r && !addr_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_busy_r    <= 1'b0;
      acc_pending_r <= 1'b0;
    end else begin
      if (acc_load) begin
        acc_busy_r    <= 1'b1;
        acc_pending_r <= 1'b1;
      end
      if (acc_apply) acc_pending_r <= 1'b0;
      if (o_ret_valid) acc_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_load) begin
      acc_read_r   <= i_acc_op.read;
      acc_index_r  <= i_acc_op.index[ACTION_IDX_W-1:0];
      acc_data_r   <= i_acc_op.data_a[ACTION_W-1:0];
      acc_inject_r <= i_acc_op.inject;
    end
  end

  assign o_acc_ready = clear_done_r && !acc_busy_r;

  // Host word with its check bits, and the injected error after encoding
  cla_ecc_enc #(
      .DATA_W(ACTION_W)
  ) u_encode (
      .i_data(acc_data_r),
      .o_word(host_word)
  );

  always_comb begin
    inject_mask    = '0;
    inject_mask[0] = acc_inject_r != INJECT_NONE;
    inject_mask[1] = acc_inject_r == INJECT_DOUBLE;
  end

  // SRAM port: the clear, then the lookup read, then a host operation
  always_comb begin
    ram_cs    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = acc_index_r;
    ram_wdata = host_word ^ inject_mask;
    if (!clear_done_r) begin
      ram_cs    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = clear_index_r;
      ram_wdata = '0;
    end else if (addr_read_r) begin
      ram_cs   = 1'b1;
      ram_addr = addr_index_r;
    end else if (acc_apply) begin
      ram_cs = 1'b1;
      ram_we = !acc_read_r;
    end
  end

  cla_ram_sp #(
      .WIDTH(ACTION_WORD_W),
      .DEPTH(ACTIONS)
  ) u_actions (
      .i_clk  (i_clk),
      .i_cs   (ram_cs),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read data: syndrome, then correction
  // ---------------------------------------------------------------------------
  logic                      data_valid_r;
  logic                      data_read_r;
  logic                      data_host_r;
  logic                      data_match_r;
  logic [     RULE_ID_W-1:0] data_rule_r;
  logic                      data_error_r;
  logic [    TREE_NUM_W-1:0] data_error_tree_r;
  logic                      data_malformed_r;
  logic                      data_corrected_r;
  logic                      data_gen_r;
  logic [    FLOW_TAG_W-1:0] data_flow_r;
  logic [ACTION_CHECK_W-1:0] syndrome;

  logic                      fix_valid_r;
  logic                      fix_read_r;
  logic                      fix_host_r;
  logic                      fix_match_r;
  logic [     RULE_ID_W-1:0] fix_rule_r;
  logic                      fix_error_r;
  logic [    TREE_NUM_W-1:0] fix_error_tree_r;
  logic                      fix_malformed_r;
  logic                      fix_corrected_r;
  logic                      fix_gen_r;
  logic [    FLOW_TAG_W-1:0] fix_flow_r;
  logic [ ACTION_WORD_W-1:0] fix_word_r;
  logic [ACTION_CHECK_W-1:0] fix_syndrome_r;
  logic [      ACTION_W-1:0] fix_data;
  logic                      fix_word_corrected;
  logic                      fix_word_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
      data_read_r  <= 1'b0;
      data_host_r  <= 1'b0;
      fix_valid_r  <= 1'b0;
      fix_read_r   <= 1'b0;
      fix_host_r   <= 1'b0;
    end else begin
      data_valid_r <= addr_valid_r;
      data_read_r  <= addr_read_r;
      data_host_r  <= acc_apply && acc_read_r;
      fix_valid_r  <= data_valid_r;
      fix_read_r   <= data_read_r;
      fix_host_r   <= data_host_r;
    end
  end

  always_ff @(posedge i_clk) begin
    data_match_r      <= addr_match_r;
    data_rule_r       <= addr_rule_r;
    data_error_r      <= addr_error_r;
    data_error_tree_r <= addr_error_tree_r;
    data_malformed_r  <= addr_malformed_r;
    data_corrected_r  <= addr_corrected_r;
    data_gen_r        <= addr_gen_r;
    data_flow_r       <= addr_flow_r;
    fix_match_r       <= data_match_r;
    fix_rule_r        <= data_rule_r;
    fix_error_r       <= data_error_r;
    fix_error_tree_r  <= data_error_tree_r;
    fix_malformed_r   <= data_malformed_r;
    fix_corrected_r   <= data_corrected_r;
    fix_gen_r         <= data_gen_r;
    fix_flow_r        <= data_flow_r;
    fix_word_r        <= ram_rdata;
    fix_syndrome_r    <= syndrome;
  end

  cla_ecc_syn #(
      .DATA_W(ACTION_W)
  ) u_syndrome (
      .i_word    (ram_rdata),
      .o_syndrome(syndrome)
  );

  cla_ecc_fix #(
      .DATA_W(ACTION_W)
  ) u_fix (
      .i_word         (fix_word_r),
      .i_syndrome     (fix_syndrome_r),
      .o_data         (fix_data),
      .o_corrected    (fix_word_corrected),
      .o_uncorrectable(fix_word_bad)
  );

  // Host return
  logic     ret_valid_r;
  acc_ret_t ret_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= (acc_apply && !acc_read_r) || fix_host_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ret_r <= '0;
    if (fix_host_r) begin
      ret_r.data[ACTION_W-1:0] <= fix_data;
      ret_r.corrected          <= fix_word_corrected;
      ret_r.uncorrectable      <= fix_word_bad;
    end
  end

  assign o_ret_valid = ret_valid_r;
  assign o_ret = ret_r;

  // ---------------------------------------------------------------------------
  // Result word, fail-closed replacement
  // ---------------------------------------------------------------------------
  logic       action_bad;
  logic       action_corrected;
  logic       fail;
  result_t    result;
  log_entry_t log_entry;

  logic       result_valid_r;
  result_t    result_r;
  logic       stat_hit_r;
  logic       stat_corr_r;
  logic       stat_uncorr_r;
  logic       log_valid_r;
  log_entry_t log_r;

  assign action_bad = fix_read_r && fix_word_bad;
  assign action_corrected = fix_read_r && fix_word_corrected;
  assign fail = fix_error_r || action_bad;

  always_comb begin
    result          = '0;
    result.match    = fix_match_r && !fail;
    result.error    = fail;
    result.gen      = fix_gen_r;
    result.rule_id  = result.match ? fix_rule_r : '0;
    result.flow_tag = fix_flow_r;
    result.action   = fail ? i_fail_action : fix_data;
  end

  // Lookup errors carry no table, stage or index
  always_comb begin
    log_entry      = '0;
    log_entry.code = !fix_error_r ? LOG_ACTION_ECC : fix_malformed_r ? LOG_LOOKUP_BAD : LOG_LOOKUP_ECC;
    log_entry.tree = fix_error_r ? LOG_TREE_W'(fix_error_tree_r) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      stat_hit_r     <= 1'b0;
      stat_corr_r    <= 1'b0;
      stat_uncorr_r  <= 1'b0;
      log_valid_r    <= 1'b0;
    end else begin
      result_valid_r <= fix_valid_r;
      stat_hit_r     <= fix_valid_r && result.match;
      stat_corr_r    <= fix_valid_r && (fix_corrected_r || action_corrected);
      stat_uncorr_r  <= fix_valid_r && fail;
      log_valid_r    <= fix_valid_r && fail;
    end
  end

  always_ff @(posedge i_clk) begin
    result_r <= result;
    log_r    <= log_entry;
  end

  assign o_stat_lookup = result_valid_r;
  assign o_stat_hit    = stat_hit_r;
  assign o_stat_miss   = result_valid_r && !stat_hit_r;
  assign o_stat_corr   = stat_corr_r;
  assign o_stat_uncorr = stat_uncorr_r;
  assign o_log_valid   = log_valid_r;
  assign o_log         = log_r;

  // ---------------------------------------------------------------------------
  // Result FIFO
  // ---------------------------------------------------------------------------
  logic                       fifo_in_ready;
  logic    [    RESULT_W-1:0] fifo_out_data;
  logic    [FIFO_COUNT_W-1:0] fifo_count;
  // Only the generation bit of the head is read here
  /* verilator lint_off UNUSEDSIGNAL */
  result_t                    head;
  /* verilator lint_on UNUSEDSIGNAL */

  cla_fifo #(
      .WIDTH(RESULT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_results (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (result_valid_r),
      .o_in_ready (fifo_in_ready),
      .i_in_data  (result_r),
      .o_out_valid(o_res_tvalid),
      .i_out_ready(i_res_tready),
      .o_out_data (fifo_out_data),
      .o_count    (fifo_count)
  );

  assign head          = result_t'(fifo_out_data);
  assign o_res_tdata   = fifo_out_data;
  assign o_leave_valid = o_res_tvalid && i_res_tready;
  assign o_leave_gen   = head.gen;

  assign o_clear_done  = clear_done_r;

  // Build checks
  if (FIFO_DEPTH < LOOKUP_LATENCY + CREDIT_LOOP + 1 || (FIFO_DEPTH & (FIFO_DEPTH - 1)) != 0)
  begin : g_bad_fifo_depth
    $error(
        "cla_res: result FIFO depth %0d is not a power of two at or above %0d",
        FIFO_DEPTH,
        LOOKUP_LATENCY + CREDIT_LOOP + 1
    );
  end

  if (NUM_TREES < 1 || NUM_TREES > MAX_TREES) begin : g_bad_trees
    $error("cla_res: NUM_TREES %0d outside 1 to %0d", NUM_TREES, MAX_TREES);
  end

  // Assertions
`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_valid_r |-> fifo_in_ready && 32'(fifo_count) < FIFO_DEPTH);

  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid_r |-> $onehot(winner));

  for (genvar t = 0; t < NUM_TREES; t++) begin : g_check_tree
    a_tree_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_best[t].valid == i_meta.valid);
  end

  a_no_lookup_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meta.valid |-> clear_done_r);

  a_acc_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> o_acc_ready);

  a_acc_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> i_acc_op.table_sel == TBL_ACTION && 32'(i_acc_op.index) < ACTIONS);

  a_acc_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> i_acc_op.read != i_acc_op.write_a);

  a_pending_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_pending_r |-> clear_done_r);

  a_ret_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |=> !o_ret_valid);

  a_ret_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |-> acc_busy_r);

  a_host_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(data_host_r && data_read_r));

  a_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_tvalid && !i_res_tready |=> o_res_tvalid && $stable(
      o_res_tdata
  ));
`endif

endmodule
