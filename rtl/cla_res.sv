// Resolver: picks the best candidate over the trees and the overflow bank,
// reads its action record, counts the hit and queues the result word
//
// The pick takes two cycles: every pair of candidates is compared on
// {prio, rule_id} in the first, and the one that beats all others is selected
// in the second. The bank sits after the last tree, so trees win exact ties.
// The action index reads the action SRAM, and once the word is corrected the
// counter request leaves for cla_ctr with the fail counter's index if the
// lookup failed. The result waits CTR_LAT cycles for the count, then goes
// through a register into the result FIFO.
module cla_res
  import cla_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  best_t      [   NUM_TREES-1:0] i_best,
    input  best_t                         i_ovf_best,
    input  meta_t                         i_meta,
    input  logic       [ACTION_IDX_W-1:0] i_default_action,
    input  logic       [    ACTION_W-1:0] i_fail_action,
    input  logic       [ACTION_IDX_W-1:0] i_fail_counter,
    output logic                          o_res_tvalid,
    input  logic                          i_res_tready,
    output logic       [    RESULT_W-1:0] o_res_tdata,
    output logic                          o_leave_valid,
    output logic                          o_leave_gen,
    output logic                          o_ctr_valid,
    output logic       [ACTION_IDX_W-1:0] o_ctr_index,
    output logic       [   PKT_LEN_W-1:0] o_ctr_bytes,
    input  logic                          i_ctr_valid,
    input  logic       [   PKT_CNT_W-1:0] i_ctr_count,
    input  logic                          i_ctr_corrected,
    input  logic                          i_ctr_error,
    input  err_loc_t                      i_ctr_loc,
    input  logic                          i_acc_valid,
    input  acc_op_t                       i_acc_op,
    output logic                          o_acc_ready,
    input  logic                          i_acc_cancel,
    output logic                          o_ret_valid,
    output acc_ret_t                      o_ret,
    output logic                          o_clear_done,
    output logic                          o_stat_lookup,
    output logic                          o_stat_hit,
    output logic                          o_stat_miss,
    output logic                          o_stat_corr,
    output logic                          o_stat_uncorr,
    output logic                          o_log_valid,
    output log_entry_t                    o_log,
    output ecc_event_t                    o_event
);

  localparam int unsigned FIFO_DEPTH = result_fifo_depth(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned LOOKUP_LATENCY = latency(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned CANDIDATES = NUM_TREES + 1;
  localparam int unsigned LOG_TREE_W = 4;
  localparam int unsigned REQUEST_STAGES = 4;

  // Candidate rank: non-candidates sort last, then {prio, rule_id}
  localparam int unsigned RANK_W = 1 + PRIO_W + RULE_ID_W;

  typedef logic [RANK_W-1:0] rank_t;

  // What a lookup carries from the pick to the counter request. The error
  // fields name the reported search error, the corrected fields the first
  // corrected word of the search.
  typedef struct packed {
    logic                    gen;
    logic [FLOW_TAG_W-1:0]   flow_tag;
    logic [PKT_LEN_W-1:0]    pkt_len;
    logic                    match;
    logic [RULE_ID_W-1:0]    rule_id;
    logic [ACTION_IDX_W-1:0] index;
    logic                    error;
    logic                    malformed;
    logic [LOG_TREE_W-1:0]   error_tree;
    err_loc_t                error_loc;
    logic                    corrected;
    logic [LOG_TREE_W-1:0]   corrected_tree;
    err_loc_t                corrected_loc;
  } carry_t;

  // What a lookup carries while its count is read
  typedef struct packed {
    result_t    result;
    logic       failed;
    logic       corrected;
    log_entry_t entry;
  } pending_t;

  // ---------------------------------------------------------------------------
  // Pick, first cycle: pairwise compares, reported search error
  // ---------------------------------------------------------------------------
  best_t  [CANDIDATES-1:0]                   candidate;
  rank_t  [CANDIDATES-1:0]                   rank;
  logic   [CANDIDATES-1:0]                   hit;
  logic   [CANDIDATES-1:0][  CANDIDATES-1:0] beats;
  carry_t                                    pick_carry;

  logic                                      pick_valid_r;
  logic   [CANDIDATES-1:0][  CANDIDATES-1:0] pick_beats_r;
  logic   [CANDIDATES-1:0]                   pick_hit_r;
  logic   [CANDIDATES-1:0][   RULE_ID_W-1:0] pick_rule_r;
  logic   [CANDIDATES-1:0][ACTION_IDX_W-1:0] pick_action_r;
  carry_t                                    pick_carry_r;

  assign candidate = {i_ovf_best, i_best};

  for (genvar c = 0; c < CANDIDATES; c++) begin : g_rank
    assign hit[c]  = candidate[c].valid && candidate[c].hit && !candidate[c].error;
    assign rank[c] = {!hit[c], candidate[c].prio, candidate[c].rule_id};
  end

  // Candidate i beats j when its rank is lower, or equal with i < j. The
  // lower half reuses the upper half's compares, inverted.
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      for (int j = 0; j < CANDIDATES; j++) begin
        if (i == j) beats[i][j] = 1'b1;
        else if (i < j) beats[i][j] = rank[i] <= rank[j];
        else beats[i][j] = !(rank[j] <= rank[i]);
      end
    end
  end

  // Lowest failing candidate, and lowest one with a corrected word
  always_comb begin
    pick_carry          = '0;
    pick_carry.gen      = i_meta.gen;
    pick_carry.flow_tag = i_meta.flow_tag;
    pick_carry.pkt_len  = i_meta.pkt_len;
    for (int c = CANDIDATES - 1; c >= 0; c--) begin
      if (candidate[c].valid && candidate[c].error) begin
        pick_carry.error      = 1'b1;
        pick_carry.malformed  = candidate[c].malformed;
        pick_carry.error_tree = LOG_TREE_W'(c);
        pick_carry.error_loc  = candidate[c].loc;
      end
      if (candidate[c].valid && candidate[c].corrected) begin
        pick_carry.corrected      = 1'b1;
        pick_carry.corrected_tree = LOG_TREE_W'(c);
        pick_carry.corrected_loc  = candidate[c].loc;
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
    pick_beats_r <= beats;
    pick_hit_r   <= hit;
    pick_carry_r <= pick_carry;
    for (int c = 0; c < CANDIDATES; c++) begin
      pick_rule_r[c]   <= candidate[c].rule_id;
      pick_action_r[c] <= candidate[c].action;
    end
  end

  // ---------------------------------------------------------------------------
  // Pick, second cycle: winner and action index
  // ---------------------------------------------------------------------------
  logic   [  CANDIDATES-1:0] winner;
  logic   [   RULE_ID_W-1:0] winner_rule;
  logic   [ACTION_IDX_W-1:0] winner_action;
  logic                      any_hit;
  carry_t                    addr_carry;

  logic                      addr_valid_r;
  logic                      addr_read_r;
  carry_t                    addr_carry_r;

  always_comb begin
    winner_rule   = '0;
    winner_action = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      winner[c] = &pick_beats_r[c];
      if (winner[c]) begin
        winner_rule   = winner_rule | pick_rule_r[c];
        winner_action = winner_action | pick_action_r[c];
      end
    end
  end

  assign any_hit = |pick_hit_r;

  always_comb begin
    addr_carry         = pick_carry_r;
    addr_carry.match   = any_hit && !pick_carry_r.error;
    addr_carry.rule_id = winner_rule;
    addr_carry.index   = any_hit ? winner_action : i_default_action;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_valid_r <= 1'b0;
      addr_read_r  <= 1'b0;
    end else begin
      addr_valid_r <= pick_valid_r;
      addr_read_r  <= pick_valid_r && !pick_carry_r.error;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_carry_r <= addr_carry;
  end

  // ---------------------------------------------------------------------------
  // Action read: SRAM cycle, then correction
  // ---------------------------------------------------------------------------
  logic                    data_valid_r;
  logic                    data_read_r;
  carry_t                  data_carry_r;
  logic                    fix_valid_r;
  logic                    fix_read_r;
  carry_t                  fix_carry_r;
  logic   [  ACTION_W-1:0] action_data;
  logic                    action_corrected;
  logic                    action_uncorrectable;
  logic                    action_uncorrectable_early;
  logic   [SYNDROME_W-1:0] action_syndrome;

  cla_res_action u_action (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_lk_read               (addr_read_r),
      .i_lk_index              (addr_carry_r.index),
      .o_lk_data               (action_data),
      .o_lk_corrected          (action_corrected),
      .o_lk_uncorrectable      (action_uncorrectable),
      .o_lk_uncorrectable_early(action_uncorrectable_early),
      .o_lk_syndrome           (action_syndrome),
      .i_acc_valid             (i_acc_valid),
      .i_acc_op                (i_acc_op),
      .o_acc_ready             (o_acc_ready),
      .i_acc_cancel            (i_acc_cancel),
      .o_ret_valid             (o_ret_valid),
      .o_ret                   (o_ret),
      .o_clear_done            (o_clear_done)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
      data_read_r  <= 1'b0;
      fix_valid_r  <= 1'b0;
      fix_read_r   <= 1'b0;
    end else begin
      data_valid_r <= addr_valid_r;
      data_read_r  <= addr_read_r;
      fix_valid_r  <= data_valid_r;
      fix_read_r   <= data_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    data_carry_r <= addr_carry_r;
    fix_carry_r  <= data_carry_r;
  end

  // Counter index, chosen from flops so that the counter unit gets it early
  logic                    ctr_failed_r;
  logic [ACTION_IDX_W-1:0] ctr_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctr_failed_r <= 1'b0;
    end else begin
      ctr_failed_r <= data_carry_r.error || (data_read_r && action_uncorrectable_early);
    end
  end

  always_ff @(posedge i_clk) begin
    ctr_index_r <= data_carry_r.index;
  end

  // ---------------------------------------------------------------------------
  // Counter request and fail-closed replacement
  // ---------------------------------------------------------------------------
  logic     action_bad;
  logic     action_fixed;
  logic     failed;
  pending_t pending;

  assign action_bad   = fix_read_r && action_uncorrectable;
  assign action_fixed = fix_read_r && action_corrected && !action_uncorrectable;
  assign failed       = fix_carry_r.error || action_bad;

  assign o_ctr_valid  = fix_valid_r;
  assign o_ctr_index  = ctr_failed_r ? i_fail_counter : ctr_index_r;
  assign o_ctr_bytes  = fix_carry_r.pkt_len;

  // Log entry by priority: search error, action error, corrected word. A
  // counter error, known later, goes between the last two.
  always_comb begin
    pending                 = '0;
    pending.result.match    = fix_carry_r.match && !failed;
    pending.result.error    = failed;
    pending.result.gen      = fix_carry_r.gen;
    pending.result.rule_id  = pending.result.match ? fix_carry_r.rule_id : '0;
    pending.result.flow_tag = fix_carry_r.flow_tag;
    pending.result.action   = failed ? i_fail_action : action_data;
    pending.failed          = failed;
    pending.corrected       = fix_carry_r.corrected || action_fixed;

    if (fix_carry_r.error) begin
      pending.entry.code      = fix_carry_r.malformed ? LOG_LOOKUP_BAD : LOG_LOOKUP_ECC;
      pending.entry.tree      = fix_carry_r.error_tree;
      pending.entry.table_sel = fix_carry_r.error_loc.table_sel;
      pending.entry.stage     = fix_carry_r.error_loc.stage;
      pending.entry.gen       = fix_carry_r.error_loc.gen;
      pending.entry.index     = fix_carry_r.error_loc.index;
      pending.entry.syndrome  = fix_carry_r.error_loc.syndrome;
    end else if (action_bad || (!fix_carry_r.corrected && action_fixed)) begin
      pending.entry.code      = action_bad ? LOG_ACTION_ECC : LOG_LOOKUP_CORR;
      pending.entry.table_sel = TBL_ACTION;
      pending.entry.index     = 16'(fix_carry_r.index);
      pending.entry.syndrome  = action_syndrome;
    end else if (fix_carry_r.corrected) begin
      pending.entry.code      = LOG_LOOKUP_CORR;
      pending.entry.tree      = fix_carry_r.corrected_tree;
      pending.entry.table_sel = fix_carry_r.corrected_loc.table_sel;
      pending.entry.stage     = fix_carry_r.corrected_loc.stage;
      pending.entry.gen       = fix_carry_r.corrected_loc.gen;
      pending.entry.index     = fix_carry_r.corrected_loc.index;
      pending.entry.syndrome  = fix_carry_r.corrected_loc.syndrome;
    end
  end

  // ---------------------------------------------------------------------------
  // Wait for the count
  // ---------------------------------------------------------------------------
  logic     [CTR_LAT-1:0] wait_valid_r;
  pending_t               wait_r       [CTR_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= '0;
    end else begin
      wait_valid_r <= {wait_valid_r[CTR_LAT-2:0], fix_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    wait_r[0] <= pending;
    for (int s = 1; s < CTR_LAT; s++) wait_r[s] <= wait_r[s-1];
  end

  // ---------------------------------------------------------------------------
  // Result word, statistics, log entry and ECC event
  // ---------------------------------------------------------------------------
  pending_t   counted;
  logic       counted_valid;
  result_t    result;
  log_entry_t log_entry;
  logic       log_wanted;
  ecc_event_t event_now;

  logic       result_valid_r;
  result_t    result_r;
  logic       stat_hit_r;
  logic       stat_corr_r;
  logic       stat_uncorr_r;
  logic       log_valid_r;
  log_entry_t log_r;
  ecc_event_t event_r;

  assign counted       = wait_r[CTR_LAT-1];
  assign counted_valid = wait_valid_r[CTR_LAT-1];

  // A counter error flags the result and leaves the search result alone
  always_comb begin
    result           = counted.result;
    result.hit_count = i_ctr_count;
    if (i_ctr_error) result.error = 1'b1;
  end

  always_comb begin
    log_entry = counted.entry;
    if (!counted.failed && (i_ctr_error || (!counted.corrected && i_ctr_corrected))) begin
      log_entry           = '0;
      log_entry.code      = i_ctr_error ? LOG_COUNTER_ECC : LOG_LOOKUP_CORR;
      log_entry.table_sel = i_ctr_loc.table_sel;
      log_entry.gen       = i_ctr_loc.gen;
      log_entry.stage     = i_ctr_loc.stage;
      log_entry.index     = i_ctr_loc.index;
      log_entry.syndrome  = i_ctr_loc.syndrome;
    end
  end

  assign log_wanted = counted.failed || counted.corrected || i_ctr_error || i_ctr_corrected;

  // Malformed words are no ECC event
  always_comb begin
    event_now               = '0;
    event_now.valid         = counted_valid && log_wanted && log_entry.code != LOG_LOOKUP_BAD;
    event_now.uncorrectable = log_entry.code != LOG_LOOKUP_CORR;
    event_now.table_sel     = log_entry.table_sel;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      stat_hit_r     <= 1'b0;
      stat_corr_r    <= 1'b0;
      stat_uncorr_r  <= 1'b0;
      log_valid_r    <= 1'b0;
      event_r        <= '0;
    end else begin
      result_valid_r <= counted_valid;
      stat_hit_r     <= counted_valid && result.match;
      stat_corr_r    <= counted_valid && (counted.corrected || i_ctr_corrected) && !result.error;
      stat_uncorr_r  <= counted_valid && (counted.failed || i_ctr_error);
      log_valid_r    <= counted_valid && log_wanted;
      event_r        <= event_now;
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
  assign o_event       = event_r;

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

  // The pick, address, SRAM and correction cycles make up RES_LAT
  if (RES_LAT != REQUEST_STAGES || CTR_LAT < 2) begin : g_bad_latency
    $error("cla_res: RES_LAT %0d and CTR_LAT %0d do not match the pipeline", RES_LAT, CTR_LAT);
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

  a_bank_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ovf_best.valid == i_meta.valid);

  a_no_lookup_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meta.valid |-> o_clear_done);

  // The counter request leaves RES_LAT cycles after the bests arrive, and the
  // count comes back CTR_LAT cycles later
  a_request_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meta.valid |-> ##(RES_LAT) o_ctr_valid);

  a_request_only_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctr_valid |-> $past(
      i_meta.valid, RES_LAT
  ));

  a_counter_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctr_valid |-> o_ctr_index == (failed ? i_fail_counter : fix_carry_r.index));

  a_count_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctr_valid == counted_valid);

  a_count_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctr_valid && (i_ctr_error || i_ctr_corrected) |-> i_ctr_loc.table_sel == TBL_COUNTER);

  a_failed_no_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counted_valid && counted.failed |->
      !counted.result.match && counted.result.rule_id == '0);

  a_event_with_log :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event.valid |-> o_log_valid);

  a_corr_or_uncorr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_stat_corr && o_stat_uncorr));

  a_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_res_tvalid && !i_res_tready |=> o_res_tvalid && $stable(
      o_res_tdata
  ));
`endif

endmodule
