// Unit testbench of the resolver
//
// Each bench drives random tree and bank candidates, answers the counter
// requests from a small counter model, and runs host reads, writes and scrubs
// (some cancelled) on the action table. Every result, counter request,
// statistic, log entry and ECC event is checked against a model of the
// resolve, fail-closed and log-priority rules. Three builds run side by side.
// In res_ecc_mixed most lookups meet a corrected word together with an
// uncorrectable or malformed one.
`timescale 1ns / 1ps

module cla_res_bench #(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8
) (
    input  logic        clk,
    output logic        done,
    output int unsigned checks,
    output int unsigned errors
);
  import cla_pkg::*;

  localparam int unsigned DEPTH = result_fifo_depth(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned CANDIDATES = NUM_TREES + 1;
  localparam int RESULT_DELAY = RES_LAT + CTR_LAT + OUT_LAT;
  localparam int POOL = 32;
  localparam int RET_TIMEOUT = 20000;

  typedef enum int {
    HOST_READ,
    HOST_WRITE,
    HOST_SCRUB
  } host_kind_e;

  typedef struct {
    logic [RESULT_W-1:0] word;
    longint              r0;
    int                  serial;
  } result_expect_t;

  typedef struct {
    bit         hit;
    bit         corrected;
    bit         failed;
    bit         logged;
    log_entry_t entry;
    int         serial;
    bit         search_corrected;
    bit         search_failed;
    bit         malformed;
    bit         action_fixed;
    bit         action_bad;
    bit         counter_error;
  } stat_expect_t;

  // Counter fault: 0 drawn at random, 1 corrected, 2 uncorrectable
  typedef struct {
    int                      serial;
    logic [ACTION_IDX_W-1:0] index;
    logic [PKT_LEN_W-1:0]    bytes;
    longint                  due;
    int                      counter_fault;
  } request_expect_t;

  typedef struct {
    logic [PKT_CNT_W-1:0] count;
    bit                   error;
    bit                   corrected;
    err_loc_t             loc;
  } outcome_t;

  typedef struct packed {
    logic                 valid;
    logic [PKT_CNT_W-1:0] count;
    logic                 error;
    logic                 corrected;
    err_loc_t             loc;
  } counter_return_t;

  // DUT ports
  logic                          rst_n;
  best_t      [   NUM_TREES-1:0] best;
  best_t                         ovf_best;
  meta_t                         meta;
  logic       [ACTION_IDX_W-1:0] default_action;
  logic       [    ACTION_W-1:0] fail_action;
  logic       [ACTION_IDX_W-1:0] fail_counter;
  logic                          res_tvalid;
  logic                          res_tready;
  logic       [    RESULT_W-1:0] res_tdata;
  logic                          leave_valid;
  logic                          leave_gen;
  logic                          ctr_req_valid;
  logic       [ACTION_IDX_W-1:0] ctr_req_index;
  logic       [   PKT_LEN_W-1:0] ctr_req_bytes;
  logic                          ctr_valid;
  logic       [   PKT_CNT_W-1:0] ctr_count;
  logic                          ctr_corrected;
  logic                          ctr_error;
  err_loc_t                      ctr_loc;
  logic                          acc_valid;
  acc_op_t                       acc_op;
  logic                          acc_ready;
  logic                          acc_cancel;
  logic                          ret_valid;
  acc_ret_t                      ret;
  logic                          clear_done;
  logic                          stat_lookup;
  logic                          stat_hit;
  logic                          stat_miss;
  logic                          stat_corr;
  logic                          stat_uncorr;
  logic                          log_valid;
  log_entry_t                    log_entry;
  ecc_event_t                    ecc_event;

  cla_res #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_best          (best),
      .i_ovf_best      (ovf_best),
      .i_meta          (meta),
      .i_default_action(default_action),
      .i_fail_action   (fail_action),
      .i_fail_counter  (fail_counter),
      .o_res_tvalid    (res_tvalid),
      .i_res_tready    (res_tready),
      .o_res_tdata     (res_tdata),
      .o_leave_valid   (leave_valid),
      .o_leave_gen     (leave_gen),
      .o_ctr_valid     (ctr_req_valid),
      .o_ctr_index     (ctr_req_index),
      .o_ctr_bytes     (ctr_req_bytes),
      .i_ctr_valid     (ctr_valid),
      .i_ctr_count     (ctr_count),
      .i_ctr_corrected (ctr_corrected),
      .i_ctr_error     (ctr_error),
      .i_ctr_loc       (ctr_loc),
      .i_acc_valid     (acc_valid),
      .i_acc_op        (acc_op),
      .o_acc_ready     (acc_ready),
      .i_acc_cancel    (acc_cancel),
      .o_ret_valid     (ret_valid),
      .o_ret           (ret),
      .o_clear_done    (clear_done),
      .o_stat_lookup   (stat_lookup),
      .o_stat_hit      (stat_hit),
      .o_stat_miss     (stat_miss),
      .o_stat_corr     (stat_corr),
      .o_stat_uncorr   (stat_uncorr),
      .o_log_valid     (log_valid),
      .o_log           (log_entry),
      .o_event         (ecc_event)
  );

  // Bench state
  longint                          cycle;
  longint                          edge_count;
  int                              lookup_percent;
  int                              ready_percent;
  bit                              quiet;
  bit                              stop_host;
  bit                              mixed;
  int unsigned                     epoch;
  int                              outstanding;
  int                              serial;
  int unsigned                     issued;
  int unsigned                     delivered;
  int unsigned                     host_ops;
  int unsigned                     scrubs;
  int unsigned                     write_backs;
  int unsigned                     cancels;
  int unsigned                     counter_errors;
  int unsigned                     bank_wins;
  int unsigned                     tie_wins;
  int unsigned                     both_counter;
  int unsigned                     both_search;
  int unsigned                     both_malformed;
  int unsigned                     both_action;
  result_expect_t                  result_q       [      $];
  stat_expect_t                    stat_q         [      $];
  request_expect_t                 request_q      [      $];
  outcome_t                        outcome        [int];

  // Action table model: data and the injected error of each word
  logic            [         63:0] table_data     [ACTIONS];
  int                              table_fault    [ACTIONS];
  bit                              locked         [   POOL];
  longint                          last_use       [   POOL];

  // Counter model, a single count per index
  logic            [PKT_CNT_W-1:0] counts         [int];
  counter_return_t                 counter_line   [CTR_LAT];

  // Output tracking
  bit                              head_seen;
  longint                          head_since;
  longint                          last_leave;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("t%0d: %s", NUM_TREES, what);
    end
  endtask

  function automatic int pick_action();
    int index;
    do index = $urandom_range(POOL - 1); while (locked[index]);
    return index;
  endfunction

  function automatic void reset_model();
    for (int i = 0; i < int'(ACTIONS); i++) begin
      table_data[i]  = '0;
      table_fault[i] = 0;
    end
    for (int i = 0; i < POOL; i++) begin
      locked[i]   = 1'b0;
      last_use[i] = 0;
    end
    counts.delete();
    outcome.delete();
  endfunction

  // Syndrome of an action word whose stored bits 0 (and 1) were flipped: the
  // Hamming part is the XOR of the flipped bits' position codes (3 and 5) and
  // the top bit is the overall parity.
  function automatic logic [SYNDROME_W-1:0] fault_syndrome(input int fault);
    if (fault == 1) return 8'h83;
    if (fault == 2) return 8'h06;
    return 8'h00;
  endfunction

  function automatic log_entry_t loc_entry(input log_code_e code, input int tree,
                                           input err_loc_t loc);
    log_entry_t entry;
    entry           = '0;
    entry.code      = code;
    entry.tree      = 4'(tree);
    entry.table_sel = loc.table_sel;
    entry.stage     = loc.stage;
    entry.gen       = loc.gen;
    entry.index     = loc.index;
    entry.syndrome  = loc.syndrome;
    return entry;
  endfunction

  function automatic log_entry_t action_entry(
      input log_code_e code, input logic [ACTION_IDX_W-1:0] index, input int fault);
    log_entry_t entry;
    entry           = '0;
    entry.code      = code;
    entry.table_sel = TBL_ACTION;
    entry.index     = 16'(index);
    entry.syndrome  = fault_syndrome(fault);
    return entry;
  endfunction

  // Resolve and fail-closed rules up to the counter request. Candidate
  // NUM_TREES is the bank, which loses exact ties to every tree.
  function automatic void model_lookup(input best_t cands[CANDIDATES], input meta_t key_meta,
                                       output result_t result, output stat_expect_t stat,
                                       output logic [ACTION_IDX_W-1:0] counter_index);
    int                      winner;
    int                      error_cand;
    int                      corrected_cand;
    bit                      action_bad;
    bit                      action_fixed;
    bit                      failed;
    logic [ACTION_IDX_W-1:0] index;
    winner         = -1;
    error_cand     = -1;
    corrected_cand = -1;
    for (int c = 0; c < int'(CANDIDATES); c++) begin
      if (cands[c].corrected && corrected_cand < 0) corrected_cand = c;
      if (cands[c].error) begin
        if (error_cand < 0) error_cand = c;
      end else if (cands[c].hit) begin
        if (winner < 0 || cands[c].prio < cands[winner].prio ||
            (cands[c].prio == cands[winner].prio && cands[c].rule_id < cands[winner].rule_id)) begin
          winner = c;
        end
      end
    end
    index           = winner >= 0 ? cands[winner].action : default_action;
    action_bad      = error_cand < 0 && table_fault[index] == 2;
    action_fixed    = error_cand < 0 && table_fault[index] == 1;
    failed          = error_cand >= 0 || action_bad;

    result          = '0;
    result.gen      = key_meta.gen;
    result.flow_tag = key_meta.flow_tag;
    if (failed) begin
      result.error  = 1'b1;
      result.action = fail_action;
      counter_index = fail_counter;
    end else begin
      result.match   = winner >= 0;
      result.rule_id = winner >= 0 ? cands[winner].rule_id : '0;
      result.action  = table_data[index];
      counter_index  = index;
    end

    stat                  = '{default: '0};
    stat.hit              = result.match;
    stat.failed           = failed;
    stat.corrected        = corrected_cand >= 0 || action_fixed;
    stat.logged           = failed || stat.corrected;
    stat.search_corrected = corrected_cand >= 0;
    stat.search_failed    = error_cand >= 0;
    stat.malformed        = error_cand >= 0 && cands[error_cand].malformed;
    stat.action_fixed     = action_fixed;
    stat.action_bad       = action_bad;
    if (error_cand >= 0) begin
      stat.entry = loc_entry(
          cands[error_cand].malformed ? LOG_LOOKUP_BAD : LOG_LOOKUP_ECC,
          error_cand,
          cands[error_cand].loc
      );
    end else if (action_bad) begin
      stat.entry = action_entry(LOG_ACTION_ECC, index, 2);
    end else if (corrected_cand >= 0) begin
      stat.entry = loc_entry(LOG_LOOKUP_CORR, corrected_cand, cands[corrected_cand].loc);
    end else if (action_fixed) begin
      stat.entry = action_entry(LOG_LOOKUP_CORR, index, 1);
    end

    if (winner == int'(NUM_TREES)) bank_wins++;
    for (int c = winner + 1; c < int'(CANDIDATES) && winner >= 0; c++) begin
      if (!cands[c].error && cands[c].hit && cands[c].prio == cands[winner].prio &&
          cands[c].rule_id == cands[winner].rule_id) begin
        tie_wins++;
        break;
      end
    end
  endfunction

  // Candidates: narrow priorities and rule ids so that full ties across
  // trees and the bank are common
  function automatic best_t random_best(input bit bank);
    best_t value;
    value.valid         = 1'b1;
    value.hit           = $urandom_range(99) < (bank ? 35 : 55);
    value.error         = $urandom_range(199) < 3;
    value.malformed     = value.error && !bank && $urandom_range(1) == 1;
    value.corrected     = $urandom_range(99) < 3;
    value.prio          = $urandom_range(9) == 0 ? 16'($urandom) : 16'($urandom_range(3));
    value.rule_id       = $urandom_range(9) == 0 ? 16'($urandom) : 16'($urandom_range(7));
    value.action        = 13'(pick_action());
    value.loc.table_sel = bank ? TBL_OVF : table_e'($urandom_range(5));
    value.loc.gen       = 1'($urandom);
    value.loc.stage     = 5'($urandom);
    value.loc.index     = 16'($urandom);
    value.loc.syndrome  = value.malformed ? '0 : 8'($urandom);
    return value;
  endfunction

  // Corrected words met together with uncorrectable or malformed ones. The
  // counter word's fault is returned for the counter model.
  function automatic void mix_words(inout best_t cands[CANDIDATES], output int counter_fault);
    int word;
    int other;
    word          = $urandom_range(CANDIDATES - 1);
    other         = $urandom_range(CANDIDATES - 1);
    counter_fault = 0;
    case ($urandom_range(
        4
    ))
      // Corrected search word, uncorrectable counter word
      0: begin
        for (int c = 0; c < int'(CANDIDATES); c++) begin
          cands[c].error     = 1'b0;
          cands[c].malformed = 1'b0;
        end
        cands[word].corrected = 1'b1;
        counter_fault = 2;
      end

      // Uncorrectable search word and a corrected one, maybe in the same tree
      1: begin
        cands[word].error      = 1'b1;
        cands[word].malformed  = 1'b0;
        cands[other].corrected = 1'b1;
      end

      // Malformed tree and a corrected word
      2: begin
        word                     = $urandom_range(NUM_TREES - 1);
        cands[word].error        = 1'b1;
        cands[word].malformed    = 1'b1;
        cands[word].loc.syndrome = '0;
        cands[other].corrected   = 1'b1;
      end

      // Failed search, corrected counter word
      3: begin
        cands[word].error = 1'b1;
        counter_fault     = 1;
      end
      default: ;
    endcase
  endfunction

  // Lookup driver, on the falling edge of the cycle that presents it
  always @(negedge clk) begin
    best_t                           cands         [CANDIDATES];
    meta_t                           key_meta;
    result_t                         result;
    stat_expect_t                    stat;
    logic         [ACTION_IDX_W-1:0] counter_index;
    int                              counter_fault;
    bit                              go;
    logic         [           127:0] noise;
    res_tready = $urandom_range(99) < ready_percent;
    go = rst_n && clear_done === 1'b1 && !quiet && outstanding < int'(DEPTH) &&
        $urandom_range(99) < lookup_percent;

    // Idle inputs carry noise
    for (int c = 0; c < int'(CANDIDATES); c++) begin
      noise = {$urandom, $urandom, $urandom, $urandom};
      cands[c] = noise[$bits(best_t)-1:0];
      cands[c].valid = 1'b0;
    end
    noise = {$urandom, $urandom, $urandom, $urandom};
    key_meta = noise[$bits(meta_t)-1:0];
    key_meta.valid = 1'b0;

    if (go) begin
      for (int c = 0; c < int'(CANDIDATES); c++) begin
        cands[c] = random_best(c == int'(NUM_TREES));
        last_use[cands[c].action] = cycle;
      end
      last_use[default_action] = cycle;
      counter_fault = 0;
      if (mixed) mix_words(cands, counter_fault);
      key_meta.valid = 1'b1;
      model_lookup(cands, key_meta, result, stat, counter_index);
      stat.serial = serial;
      result_q.push_back('{word: result, r0: cycle, serial: serial});
      stat_q.push_back(stat);
      request_q.push_back('{serial: serial, index: counter_index, bytes: key_meta.pkt_len,
                          due: edge_count + RES_LAT, counter_fault: counter_fault});
      serial++;
      outstanding++;
      issued++;
    end
    for (int t = 0; t < int'(NUM_TREES); t++) best[t] = cands[t];
    ovf_best = cands[NUM_TREES];
    meta = key_meta;
  end

  // Counter model: takes the request at the edge the DUT presents it and
  // answers CTR_LAT edges later, with a few corrected and failed words
  always @(posedge clk) begin
    counter_return_t next;
    next = '0;
    if (!rst_n) begin
      request_q.delete();
      for (int s = 0; s < int'(CTR_LAT); s++) counter_line[s] = '0;
    end else if (ctr_req_valid === 1'b1) begin
      if (request_q.size() == 0) begin
        check(1'b0, "counter request without a lookup");
      end else begin
        request_expect_t want;
        outcome_t        result;
        int              roll;
        want = request_q.pop_front();
        check(edge_count == want.due, $sformatf(
              "counter request of lookup %0d at edge %0d, expected %0d",
              want.serial,
              edge_count,
              want.due
              ));
        check(ctr_req_index === want.index && ctr_req_bytes === want.bytes, $sformatf(
              "counter request %0d/%0d, expected %0d/%0d",
              ctr_req_index,
              ctr_req_bytes,
              want.index,
              want.bytes
              ));
        roll = want.counter_fault == 2 ? 0 : want.counter_fault == 1 ? 3 : $urandom_range(99);
        result.error = roll < 3;
        result.corrected = roll >= 3 && roll < 6;
        result.loc = '0;
        if (result.error || result.corrected) begin
          result.loc.table_sel = TBL_COUNTER;
          result.loc.stage     = 5'($urandom_range(1));
          result.loc.index     = 16'(ctr_req_index);
          result.loc.syndrome  = 8'($urandom_range(255, 1));
        end
        if (result.error) begin
          counts[ctr_req_index] = 1;
          counter_errors++;
        end else begin
          counts[ctr_req_index] = counts.exists(ctr_req_index) ? counts[ctr_req_index] + 1 : 1;
        end
        result.count = counts[ctr_req_index];
        outcome[want.serial] = result;
        next.valid = 1'b1;
        next.count = result.count;
        next.error = result.error;
        next.corrected = result.corrected;
        next.loc = result.loc;
      end
    end else if (request_q.size() != 0 && request_q[0].due <= edge_count) begin
      check(1'b0, $sformatf(
            "no counter request for lookup %0d at edge %0d", request_q[0].serial, edge_count));
      void'(request_q.pop_front());
    end
    for (int s = CTR_LAT - 1; s > 0; s--) counter_line[s] = counter_line[s-1];
    counter_line[0] = next;
    ctr_valid <= counter_line[CTR_LAT-1].valid;
    ctr_count     <= counter_line[CTR_LAT-1].valid ? counter_line[CTR_LAT-1].count :
        PKT_CNT_W'({$urandom, $urandom});
    ctr_error <= counter_line[CTR_LAT-1].error;
    ctr_corrected <= counter_line[CTR_LAT-1].corrected;
    ctr_loc <= counter_line[CTR_LAT-1].loc;
    edge_count++;
  end

  // Expected log entry once the counter's outcome is known
  function automatic void merge_outcome(inout stat_expect_t stat, input outcome_t result);
    if (!stat.failed && (result.error || (!stat.corrected && result.corrected))) begin
      stat.entry = loc_entry(result.error ? LOG_COUNTER_ECC : LOG_LOOKUP_CORR, 0, result.loc);
    end
    stat.logged        = stat.logged || result.error || result.corrected;
    stat.failed        = stat.failed || result.error;
    stat.corrected     = stat.corrected || result.corrected;
    stat.counter_error = result.error;
  endfunction

  // Lookups of res_ecc_mixed's kinds, whichever test drew them
  function automatic void count_mixed(input stat_expect_t stat);
    bit search_only;
    search_only = stat.search_corrected && !stat.search_failed && !stat.action_bad;
    if (search_only && stat.counter_error) both_counter++;
    if (stat.search_failed && !stat.malformed && stat.corrected) both_search++;
    if (stat.malformed && stat.corrected) both_malformed++;
    if (stat.search_corrected && stat.action_bad) both_action++;
    if (stat.action_fixed && stat.counter_error) both_action++;
  endfunction

  // Output checker, at the end of each cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      result_q.delete();
      stat_q.delete();
      outstanding = 0;
      head_seen   = 1'b0;
      last_leave  = 0;
    end else begin
      check(leave_valid === (res_tvalid && res_tready), "leave_valid differs from the handshake");

      // Head of the result port: no bubble, and the fixed delay from R0
      if (res_tvalid === 1'b1) begin
        if (!head_seen) begin
          head_seen  = 1'b1;
          head_since = cycle;
        end
      end
      if (res_tvalid === 1'b1 && res_tready) begin
        if (result_q.size() == 0) begin
          check(1'b0, "result without a lookup");
        end else begin
          result_expect_t front;
          result_t        want;
          longint         due;
          front = result_q.pop_front();
          want  = result_t'(front.word);
          if (outcome.exists(front.serial)) begin
            want.hit_count = outcome[front.serial].count;
            if (outcome[front.serial].error) want.error = 1'b1;
            outcome.delete(front.serial);
          end else begin
            check(1'b0, $sformatf("lookup %0d left without a count", front.serial));
          end
          due = front.r0 + RESULT_DELAY;
          if (last_leave + 1 > due) due = last_leave + 1;
          check(res_tdata === want, $sformatf(
                "result %h, expected %h (R0 %0d)", res_tdata, want, front.r0));
          check(leave_gen === want.gen, "leave_gen differs from the result");
          check(head_since == due, $sformatf(
                "result of R0 %0d at the port from %0d, expected %0d", front.r0, head_since, due));
          delivered++;
        end
        outstanding--;
        last_leave = cycle;
        head_seen  = 1'b0;
      end

      // Statistics, log and events, in lookup order
      check(!(stat_hit && stat_miss), "hit and miss together");
      if (stat_lookup === 1'b1) begin
        if (stat_q.size() == 0) begin
          check(1'b0, "statistic without a lookup");
        end else begin
          stat_expect_t stat;
          bit           ecc_logged;
          bit           corr_counted;
          stat = stat_q.pop_front();
          if (outcome.exists(stat.serial)) merge_outcome(stat, outcome[stat.serial]);
          else check(1'b0, $sformatf("statistic of lookup %0d without a count", stat.serial));
          count_mixed(stat);
          check(stat_hit === stat.hit && stat_miss === !stat.hit, "hit or miss pulse differs");

          // A lookup that also met an uncorrectable or malformed word counts as
          // uncorrectable only
          corr_counted = stat.corrected && !stat.failed;
          check(stat_corr === corr_counted, $sformatf(
                "corrected pulse %b, expected %b (corrected %b, failed %b, log code 0x%02h)",
                stat_corr,
                corr_counted,
                stat.corrected,
                stat.failed,
                stat.entry.code
                ));
          check(stat_uncorr === stat.failed, $sformatf(
                "uncorrectable pulse %b, expected %b", stat_uncorr, stat.failed));
          check(log_valid === stat.logged, $sformatf(
                "log valid %b, expected %b", log_valid, stat.logged));
          if (stat.logged && log_valid === 1'b1) begin
            check(log_entry === stat.entry, $sformatf("log %h, expected %h", log_entry, stat.entry
                  ));
          end
          ecc_logged = stat.logged && stat.entry.code != LOG_LOOKUP_BAD;
          check(ecc_event.valid === ecc_logged, "ECC event valid differs");
          if (ecc_logged && ecc_event.valid === 1'b1) begin
            check(
                ecc_event.table_sel === stat.entry.table_sel &&
                  ecc_event.uncorrectable === (stat.entry.code != LOG_LOOKUP_CORR),
                $sformatf("ECC event %p for log code 0x%02h", ecc_event, stat.entry.code));
          end
        end
      end else begin
        check({stat_hit, stat_miss, stat_corr, stat_uncorr, log_valid, ecc_event.valid} === '0,
              "statistic pulse without a lookup");
      end
    end
    cycle++;
  end

  // One host operation at a time, as cla_gen issues them. A cancel, when
  // asked for, is driven in the cycle after the operation was taken.
  task automatic host_op(input host_kind_e kind, input int index, input logic [63:0] data,
                         input inject_e inject, input bit cancel);
    int unsigned my_epoch;
    int          waited;
    int          fault;
    my_epoch = epoch;
    while (acc_ready !== 1'b1) begin
      @(negedge clk);
      if (epoch != my_epoch) return;
    end
    fault            = table_fault[index];
    acc_op           = '0;
    acc_op.table_sel = TBL_ACTION;
    acc_op.index     = 16'(index);
    acc_op.read      = kind == HOST_READ;
    acc_op.write_a   = kind == HOST_WRITE;
    acc_op.scrub     = kind == HOST_SCRUB;
    acc_op.inject    = inject;
    acc_op.data_a    = {448'($urandom), data};
    acc_valid        = 1'b1;
    @(negedge clk);
    acc_valid  = 1'b0;
    acc_cancel = cancel;
    check(acc_ready === 1'b0, "access ready while an operation is held");
    waited = 0;
    while (ret_valid !== 1'b1) begin
      @(posedge clk);
      #1;
      acc_cancel = 1'b0;
      if (epoch != my_epoch) return;
      waited++;
      if (waited > RET_TIMEOUT) begin
        check(1'b0, $sformatf("no return for the operation on %0d", index));
        return;
      end
    end
    check(ret.cancelled === 1'b0 || (kind == HOST_SCRUB && cancel && waited <= 2), $sformatf(
          "operation on %0d cancelled after %0d cycles", index, waited));
    case (kind)
      HOST_READ: begin
        check(ret.data[511:64] === '0, "read data not zero-extended");
        check(ret.data[63:0] === table_data[index] || fault == 2, $sformatf(
              "read %0d: %h, expected %h", index, ret.data[63:0], table_data[index]));
        check(
            ret.corrected === (fault == 1) && ret.uncorrectable === (fault == 2) &&
              ret.syndrome === fault_syndrome(
            fault), $sformatf(
            "read %0d of fault %0d: flags %b%b syndrome %h",
            index,
            fault,
            ret.corrected,
            ret.uncorrectable,
            ret.syndrome
            ));
      end
      HOST_WRITE: begin
        check(ret === '0, "write returns data");
        table_data[index]  = data;
        table_fault[index] = inject == INJECT_SINGLE ? 1 : inject == INJECT_DOUBLE ? 2 : 0;
      end
      default: begin
        if (ret.cancelled === 1'b1) begin
          check(ret.corrected === 1'b0 && ret.uncorrectable === 1'b0,
                "cancelled scrub reports a word");
          cancels++;
        end else begin
          check(
              ret.corrected === (fault == 1) && ret.uncorrectable === (fault == 2) &&
                ret.syndrome === fault_syndrome(
              fault), $sformatf(
              "scrub %0d of fault %0d: flags %b%b syndrome %h",
              index,
              fault,
              ret.corrected,
              ret.uncorrectable,
              ret.syndrome
              ));
          if (fault == 1) begin
            table_fault[index] = 0;
            write_backs++;
          end
          scrubs++;
        end
      end
    endcase
    host_ops++;
    @(posedge clk);
    @(negedge clk);
    if (epoch == my_epoch && rst_n) check(acc_ready === 1'b1, "access ready low after the return");
  endtask

  // Host stream: writes and scrubs to pool words that no lookup in flight can
  // reach, reads of anything, a few operations outside the pool
  initial begin
    forever begin
      int                index;
      int                roll;
      host_kind_e        kind;
      inject_e           inject;
      logic       [63:0] data;
      bit                cancel;
      @(negedge clk);
      if (stop_host) continue;
      if (!(rst_n && clear_done === 1'b1)) continue;
      repeat ($urandom_range(20)) @(negedge clk);
      roll   = $urandom_range(99);
      kind   = roll < 30 ? HOST_READ : roll < 70 ? HOST_WRITE : HOST_SCRUB;
      cancel = kind == HOST_SCRUB && $urandom_range(2) == 0;
      data   = {$urandom, $urandom};
      case ($urandom_range(
          9
      ))
        0, 1: inject = INJECT_SINGLE;
        2: inject = INJECT_DOUBLE;
        default: inject = INJECT_NONE;
      endcase
      if ($urandom_range(9) == 0) begin
        index = $urandom_range(ACTIONS - 1, POOL);
        host_op(kind, index, data, kind == HOST_WRITE ? inject : INJECT_NONE, cancel);
      end else if (kind == HOST_READ) begin
        index = $urandom_range(POOL - 1);
        host_op(kind, index, data, INJECT_NONE, 1'b0);
      end else begin
        do index = $urandom_range(POOL - 1); while (index == int'(default_action));
        locked[index] = 1'b1;
        while (cycle < last_use[index] + 8) @(negedge clk);
        host_op(kind, index, data, kind == HOST_WRITE ? inject : INJECT_NONE, cancel);
        locked[index] = 1'b0;
      end
    end
  end

  // Traffic phases
  task automatic run_phase(input int cycles, input int lookups, input int ready);
    lookup_percent = lookups;
    ready_percent  = ready;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);

      // Quiet window to change the register inputs
      if (c % 700 == 350) begin
        quiet = 1'b1;
        repeat (RESULT_DELAY + 2) @(negedge clk);
        default_action = 13'(pick_action());
        fail_action    = {$urandom, $urandom};
        fail_counter   = 13'($urandom);
        repeat (RESULT_DELAY + 2) @(negedge clk);
        quiet = 1'b0;
      end
    end
  endtask

  task automatic wait_clear();
    longint start;
    start = cycle;
    while (clear_done !== 1'b1) begin
      check(acc_ready === 1'b0 && res_tvalid === 1'b0, "port active during the memory clear");
      @(negedge clk);
    end
    check(cycle - start >= ACTIONS && cycle - start < ACTIONS + 16, $sformatf(
          "memory clear took %0d cycles", cycle - start));
  endtask

  task automatic drain();
    int guard;
    lookup_percent = 0;
    ready_percent = 100;
    guard = 0;
    while ((result_q.size() != 0 || stat_q.size() != 0) && guard < 1000) begin
      @(negedge clk);
      guard++;
    end
    check(result_q.size() == 0 && stat_q.size() == 0 && request_q.size() == 0,
          "results missing after the drain");
  endtask

  initial begin
    done           = 1'b0;
    checks         = 0;
    errors         = 0;
    cycle          = 0;
    edge_count     = 0;
    epoch          = 0;
    serial         = 0;
    issued         = 0;
    delivered      = 0;
    host_ops       = 0;
    scrubs         = 0;
    write_backs    = 0;
    cancels        = 0;
    counter_errors = 0;
    bank_wins      = 0;
    tie_wins       = 0;
    both_counter   = 0;
    both_search    = 0;
    both_malformed = 0;
    both_action    = 0;
    mixed          = $test$plusargs("TEST=res_ecc_mixed");
    outstanding    = 0;
    quiet          = 1'b0;
    stop_host      = 1'b1;
    lookup_percent = 0;
    ready_percent  = 100;
    default_action = '0;
    fail_action    = 64'hFA11_C105_ED00_0000;
    fail_counter   = 13'd4321;
    acc_valid      = 1'b0;
    acc_cancel     = 1'b0;
    acc_op         = '0;
    res_tready     = 1'b1;
    head_seen      = 1'b0;
    last_leave     = 0;
    ctr_valid      = 1'b0;
    ctr_count      = '0;
    ctr_error      = 1'b0;
    ctr_corrected  = 1'b0;
    ctr_loc        = '0;
    reset_model();

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_clear();

    // Cleared words read back as zero with good check bits
    for (int i = 0; i < 8; i++) begin
      host_op(HOST_READ, $urandom_range(ACTIONS - 1), '0, INJECT_NONE, 1'b0);
    end

    // Fill the pool
    for (int i = 0; i < POOL; i++) begin
      host_op(HOST_WRITE, i, {$urandom, $urandom}, INJECT_NONE, 1'b0);
    end
    stop_host = 1'b0;

    run_phase(3000, 90, 100);
    run_phase(3000, 95, 60);
    run_phase(400, 100, 0);
    run_phase(2000, 100, 100);
    run_phase(3000, 85, 30);

    // Reset in mid-traffic, then the clear and traffic again
    @(negedge clk);
    rst_n = 1'b0;
    epoch++;
    acc_valid  = 1'b0;
    acc_cancel = 1'b0;
    reset_model();
    repeat (3) begin
      @(negedge clk);
      check(
          res_tvalid === 1'b0 && acc_ready === 1'b0 && ret_valid === 1'b0 && ctr_req_valid === 1'b0,
          "port active in reset");
    end
    rst_n = 1'b1;
    wait_clear();
    run_phase(3000, 90, 80);
    drain();
    stop_host = 1'b1;
    repeat (100) @(negedge clk);

    check(issued > 8000 && delivered > 8000 && host_ops > 100, $sformatf(
          "too little traffic: %0d lookups, %0d results, %0d host operations",
          issued,
          delivered,
          host_ops
          ));
    check(
        scrubs > 10 && write_backs > 0 && cancels > 0 && counter_errors > 0 && bank_wins > 0 &&
          tie_wins > 0,
        $sformatf(
        "paths not reached: %0d scrubs, %0d write-backs, %0d cancels, %0d counter errors, %0d bank wins, %0d ties",
        scrubs,
        write_backs,
        cancels,
        counter_errors,
        bank_wins,
        tie_wins
        ));
    if (mixed) begin
      check(both_counter > 0 && both_search > 0 && both_malformed > 0 && both_action > 0, $sformatf(
            "mixed lookups not reached: %0d counter, %0d search, %0d malformed, %0d action",
            both_counter,
            both_search,
            both_malformed,
            both_action
            ));
    end
    $display(
        "t%0d: corrected with uncorrectable: %0d counter, %0d search, %0d malformed, %0d action",
        NUM_TREES, both_counter, both_search, both_malformed, both_action);
    $display(
        "t%0d: %0d lookups, %0d results, %0d host operations, %0d scrubs (%0d write-backs, %0d cancelled), %0d counter errors, %0d bank wins, %0d ties, %0d checks, %0d errors",
        NUM_TREES, issued, delivered, host_ops, scrubs, write_backs, cancels, counter_errors,
        bank_wins, tie_wins, checks, errors);
    done = 1'b1;
  end

endmodule

module cla_res_tb #(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8
);

  localparam int BENCHES = 3;

  logic        clk;
  logic        done      [BENCHES];
  int unsigned checks    [BENCHES];
  int unsigned errors    [BENCHES];
  string       test_name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The build under test, then the largest and the smallest build
  cla_res_bench #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_build (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  cla_res_bench #(
      .NUM_TREES    (8),
      .NODE_STAGES  (20),
      .BUCKET_STAGES(16)
  ) u_large (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  cla_res_bench #(
      .NUM_TREES    (1),
      .NODE_STAGES  (4),
      .BUCKET_STAGES(2)
  ) u_small (
      .clk   (clk),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "res_random";
    @(posedge clk);
    wait (done[0] === 1'b1 && done[1] === 1'b1 && done[2] === 1'b1);
    total_checks = 0;
    total_errors = 0;
    for (int b = 0; b < BENCHES; b++) begin
      total_checks += checks[b];
      total_errors += errors[b];
    end
    if (total_errors != 0 || total_checks == 0) begin
      $fatal(1, "FAIL cla_res_tb %s: %0d of %0d checks failed", test_name, total_errors,
             total_checks);
    end
    $display("PASS cla_res_tb %s: %0d checks", test_name, total_checks);
    $finish;
  end

endmodule
