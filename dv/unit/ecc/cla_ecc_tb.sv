// Unit testbench of the scrubber cla_ecc, +TEST selects the case
//
// The testbench lists every table word of the build in pass order, plays
// cla_gen and the table units (accepts scrubs, reports them after a delay,
// cancels some and finds errors in some), and checks the word sequence of
// every unit, one scrub per unit, the spacing, the pass pulse, SCRUB_POS and
// the log entries and events.

module cla_ecc_tb #(
    parameter int unsigned NUM_TREES     = 1,
    parameter int unsigned NODE_STAGES   = 4,
    parameter int unsigned BUCKET_STAGES = 2,
    parameter int unsigned OVF_ENTRIES   = 8
);
  import cla_pkg::*;

  localparam int unsigned NUM_UNITS = num_units(NUM_TREES);
  localparam int unsigned BUCKET_COUNT = buckets(NUM_TREES, BUCKET_STAGES);

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic               clear_done;
  logic               enable;
  logic        [15:0] interval;
  logic               scrub_valid;
  logic               scrub_ready;
  host_op_t           scrub_op;
  logic               done_valid;
  scrub_done_t        done;
  logic               pass;
  logic        [31:0] position;
  logic               log_valid;
  log_entry_t         log_entry;
  ecc_event_t         event_word;

  cla_ecc #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_clear_done      (clear_done),
      .i_enable          (enable),
      .i_interval        (interval),
      .o_scrub_valid     (scrub_valid),
      .i_scrub_ready     (scrub_ready),
      .o_scrub_op        (scrub_op),
      .i_scrub_done_valid(done_valid),
      .i_scrub_done      (done),
      .o_pass            (pass),
      .o_position        (position),
      .o_log_valid       (log_valid),
      .o_log             (log_entry),
      .o_event           (event_word)
  );

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  longint      cycle;
  int unsigned checks;
  int unsigned errors;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Word lists: every word of every unit in pass order
  // ---------------------------------------------------------------------------
  typedef struct packed {
    table_e             table_sel;
    logic               gen;
    logic [LEVEL_W-1:0] stage;
    logic [15:0]        index;
  } word_t;

  word_t words[NUM_UNITS][$];

  function automatic word_t make_word(input table_e t, input int unsigned g, input int unsigned s,
                                      input int unsigned i);
    word_t w;
    w.table_sel = t;
    w.gen = 1'(g);
    w.stage = LEVEL_W'(s);
    w.index = 16'(i);
    return w;
  endfunction

  // Node content and the bases of one generation, level by level
  task automatic add_levels(input int unsigned t, input table_e table_sel, input int unsigned g);
    for (int unsigned l = 0; l < NODE_STAGES; l++) begin
      for (int unsigned i = 0; i < level_depth(NODE_STAGES, l); i++) begin
        words[t].push_back(make_word(table_sel, g, l, i));
      end
    end
  endtask

  task automatic add_run(input int unsigned u, input table_e table_sel, input int unsigned g,
                         input int unsigned stage, input int unsigned count);
    for (int unsigned i = 0; i < count; i++) words[u].push_back(make_word(table_sel, g, stage, i));
  endtask

  task automatic build_lists();
    for (int u = 0; u < NUM_UNITS; u++) words[u].delete();
    for (int unsigned t = 0; t < NUM_TREES; t++) begin
      add_levels(t, TBL_NODE, 0);
      add_levels(t, TBL_BASE, 0);
      add_levels(t, TBL_BASE, 1);
      add_run(t, TBL_LEAF, 0, 0, LEAVES_PER_TREE);
      add_run(t, TBL_ROOT, 0, 0, 1);
      add_run(t, TBL_ROOT, 1, 0, 1);
      for (int unsigned s = 0; s < BUCKET_STAGES; s++) begin
        add_run(NUM_TREES + t, TBL_SLOT, 0, s, BUCKET_COUNT);
      end
      add_run(NUM_TREES + t, TBL_VIS, 0, 0, BUCKET_COUNT);
      add_run(NUM_TREES + t, TBL_VIS, 1, 0, BUCKET_COUNT);
    end
    add_run(action_unit(NUM_TREES), TBL_ACTION, 0, 0, ACTIONS);
    add_run(ctr_unit(NUM_TREES), TBL_COUNTER, 0, 0, ACTIONS);
    add_run(ctr_unit(NUM_TREES), TBL_COUNTER, 0, 1, ACTIONS);
    add_run(ovf_unit(NUM_TREES), TBL_OVF, 0, 0, OVF_ENTRIES);
  endtask

  function automatic int unsigned total_words();
    int unsigned n;
    n = 0;
    for (int u = 0; u < NUM_UNITS; u++) n += words[u].size();
    return n;
  endfunction

  function automatic int unsigned longest_list();
    int unsigned n;
    n = 0;
    for (int u = 0; u < NUM_UNITS; u++) if (words[u].size() > n) n = words[u].size();
    return n;
  endfunction

  // Tree field of a unit's words: the bank is the tree after the last
  function automatic int unsigned tree_of(input int unsigned u);
    if (u < NUM_TREES) return u;
    if (u < 2 * NUM_TREES) return u - NUM_TREES;
    if (u == ovf_unit(NUM_TREES)) return NUM_TREES;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // cla_gen and table unit model
  // ---------------------------------------------------------------------------
  int unsigned ready_percent;
  int unsigned cancel_percent;
  int unsigned error_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned free_period;  // when not 0, a unit reads only in the last cycle of each period

  typedef struct {
    bit     out;
    longint due;
    word_t  word;
  } slot_t;

  slot_t slots[NUM_UNITS];
  int unsigned position_in_list[NUM_UNITS];
  bit unit_finished[NUM_UNITS];
  longint last_issue;
  longint min_spacing;
  bit enable_prev;
  int unsigned last_interval;
  longint pass_start;
  longint pass_cycles[$];
  int unsigned passes_seen;
  int unsigned passes_expected;
  int unsigned issues;
  int unsigned dones;
  int unsigned cancels;
  int unsigned logged;
  bit log_expected;
  log_entry_t log_wanted;
  ecc_event_t event_wanted;
  bit log_next;  // set by a report driven now, checked two samples later
  log_entry_t log_next_entry;
  ecc_event_t event_next;
  int pass_due;  // cycles left until o_pass must pulse, -1 when none is due

  function automatic logic [31:0] encode_position(input host_op_t s);
    return {4'(s.op.table_sel), 4'(tree_of(32'(s.unit))), 2'b00, s.op.gen, s.op.stage, s.op.index};
  endfunction

  task automatic reset_model();
    for (int u = 0; u < NUM_UNITS; u++) begin
      slots[u].out = 1'b0;
      position_in_list[u] = 0;
      unit_finished[u] = words[u].size() == 0;
    end
    last_issue = -1000000;
    log_expected = 1'b0;
    log_next = 1'b0;
    pass_due = -1;
    pass_start = cycle;
  endtask

  // When the unit reads: the first free cycle after the access register has it
  function automatic longint read_cycle(input longint accepted);
    longint c;
    c = accepted + latency_min + $urandom_range(0, latency_max - latency_min);
    if (free_period != 0) while (c % free_period != free_period - 1) c++;
    return c;
  endfunction

  task automatic sample_cycle();
    // Log and event of the previous cycle's report
    check(log_valid == log_expected && event_word.valid == log_expected, $sformatf(
          "log valid %0b event valid %0b, expected %0b", log_valid, event_word.valid, log_expected
          ));
    if (log_expected && log_valid) begin
      check(log_entry == log_wanted, $sformatf("log entry %h, expected %h", log_entry, log_wanted));
      check(event_word == event_wanted, $sformatf("event %h, expected %h", event_word, event_wanted
            ));
      logged++;
    end
    log_expected = log_next;
    log_wanted = log_next_entry;
    event_wanted = event_next;
    log_next = 1'b0;

    // A new offer needs the scrubber enabled in the cycle before; one that
    // was already out when it was disabled stays until it is taken
    if (scrub_valid && !offer_held) begin
      check(enable_prev && clear_done, "scrub offered while disabled or before the clear");
    end
    enable_prev = enable;

    // Position follows the offered word
    if (scrub_valid) begin
      check(position == encode_position(scrub_op), $sformatf(
            "SCRUB_POS %h while %h is offered", position, encode_position(scrub_op)));
    end

    // Pass pulse
    if (pass) begin
      check(pass_due >= 0, "pass pulse before every unit finished");
      passes_seen++;
      pass_cycles.push_back(cycle - pass_start);
      pass_start = cycle;
      pass_due   = -1;
      for (int u = 0; u < NUM_UNITS; u++) begin
        position_in_list[u] = 0;
        unit_finished[u] = words[u].size() == 0;
      end
    end else if (pass_due == 0) begin
      check(0, "no pass pulse after every unit finished");
      pass_due = -1;
    end else if (pass_due > 0) begin
      pass_due--;
    end

    // Issue
    if (scrub_valid && scrub_ready) begin
      int unsigned u;
      word_t w;
      u = 32'(scrub_op.unit);
      issues++;
      if (cycle - last_issue < min_spacing) min_spacing = cycle - last_issue;
      // The spacing follows the interval in force at the previous issue
      check(cycle - last_issue >= (last_interval > 1 ? last_interval : 1), $sformatf(
            "issues %0d cycles apart, INTERVAL %0d", cycle - last_issue, last_interval));
      last_issue = cycle;
      last_interval = interval;
      check(u < NUM_UNITS, $sformatf("scrub to unit %0d", u));
      if (u < NUM_UNITS) begin
        check(!slots[u].out, $sformatf("second scrub to unit %0d", u));
        check(!unit_finished[u], $sformatf("scrub to unit %0d after its pass ended", u));
        w = '{
            table_sel: scrub_op.op.table_sel,
            gen: scrub_op.op.gen,
            stage: scrub_op.op.stage,
            index: scrub_op.op.index
        };
        if (!unit_finished[u]) begin
          check(w == words[u][position_in_list[u]], $sformatf(
                "unit %0d word %0d is %h, expected %h",
                u,
                position_in_list[u],
                w,
                words[u][position_in_list[u]]
                ));
        end
        check(
            scrub_op.op.scrub && !scrub_op.commit && !scrub_op.op.write_a &&
              !scrub_op.op.write_b && !scrub_op.op.read && !scrub_op.op.clear &&
              scrub_op.op.data_a == '0 && scrub_op.op.data_b == '0,
            "scrub op fields");
        slots[u].out  = 1'b1;
        slots[u].word = w;
        slots[u].due  = read_cycle(cycle) + 4;
      end
    end
  endtask

  // Report one finished scrub per cycle, lowest unit first
  task automatic drive_cycle();
    done_valid  <= 1'b0;
    scrub_ready <= $urandom_range(1, 100) <= ready_percent;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (slots[u].out && slots[u].due <= cycle + 1) begin
        scrub_done_t d;
        d = '0;
        d.unit = UNIT_W'(u);
        if ($urandom_range(1, 100) <= cancel_percent) begin
          d.cancelled = 1'b1;
          cancels++;
        end else if ($urandom_range(1, 1000) <= error_percent) begin
          d.uncorrectable = $urandom_range(0, 2) == 0;
          d.corrected = !d.uncorrectable || $urandom_range(0, 3) == 0;
          d.syndrome = 8'($urandom_range(1, 255));
        end
        done_valid <= 1'b1;
        done <= d;
        slots[u].out = 1'b0;
        dones++;
        if (!d.cancelled) begin
          position_in_list[u]++;
          if (position_in_list[u] == words[u].size()) unit_finished[u] = 1'b1;
        end
        if (!d.cancelled && (d.corrected || d.uncorrectable)) begin
          log_next = 1'b1;
          log_next_entry = '0;
          log_next_entry.code = d.uncorrectable ? LOG_SCRUB_ECC : LOG_SCRUB_CORR;
          log_next_entry.tree = 4'(tree_of(u));
          log_next_entry.table_sel = slots[u].word.table_sel;
          log_next_entry.stage = slots[u].word.stage;
          log_next_entry.gen = slots[u].word.gen;
          log_next_entry.index = slots[u].word.index;
          log_next_entry.syndrome = d.syndrome;
          event_next = '{
              valid: 1'b1,
              uncorrectable: d.uncorrectable,
              table_sel: slots[u].word.table_sel
          };
        end
        break;
      end
    end
    if (pass_due < 0) begin
      bit all_done;
      all_done = 1'b1;
      for (int u = 0; u < NUM_UNITS; u++) if (!unit_finished[u]) all_done = 1'b0;
      // The last report goes out now; the pulse follows within three cycles
      if (all_done) pass_due = 3;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
      done_valid  <= 1'b0;
      scrub_ready <= 1'b0;
    end else begin
      sample_cycle();
      drive_cycle();
    end
    cycle++;
  end

  // Held offers stay unchanged
  host_op_t offer_prev;
  bit offer_held;

  always @(posedge clk) begin
    if (rst_n && offer_held)
      check(scrub_valid && scrub_op == offer_prev, "offer changed before it was taken");
    offer_held <= rst_n && scrub_valid && !scrub_ready;
    offer_prev <= scrub_op;
  end

  // ---------------------------------------------------------------------------
  // A second scrubber behind the real cla_gen, for ecc_gen_keys
  // ---------------------------------------------------------------------------
  // The pair has at least eight trees: from about ten free units on, the
  // scrub reports fill every cycle and the order in which cla_gen hands them
  // back decides whether the slow units move at all.
  localparam int unsigned PAIR_TREES = NUM_TREES > 8 ? NUM_TREES : 8;
  localparam int unsigned PAIR_UNITS = num_units(PAIR_TREES);
  localparam int unsigned KEY_PERIOD = 120;

  logic                  pair_enable;
  logic                  pair_scrub_valid;
  logic                  pair_scrub_ready;
  host_op_t              pair_scrub_op;
  logic                  pair_done_valid;
  scrub_done_t           pair_done;
  logic [PAIR_UNITS-1:0] pair_acc_valid;
  acc_op_t               pair_acc_op;
  logic [PAIR_UNITS-1:0] pair_acc_ready;
  logic [PAIR_UNITS-1:0] pair_acc_cancel;
  logic [PAIR_UNITS-1:0] pair_ret_valid;
  acc_ret_t              pair_ret         [PAIR_UNITS];
  logic                  pair_key_ready;
  logic                  pair_lk_valid;
  logic [     KEY_W-1:0] pair_lk_key;
  meta_t                 pair_lk_meta;
  logic                  pair_op_ready;
  logic                  pair_host_done_valid;
  acc_ret_t              pair_host_done;
  logic                  pair_gen;
  logic [          15:0] pair_live0;
  logic [          15:0] pair_live1;
  logic                  pair_pass;
  logic [          31:0] pair_position;
  logic                  pair_log_valid;
  log_entry_t            pair_log;
  ecc_event_t            pair_event;

  cla_ecc #(
      .NUM_TREES    (PAIR_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) u_pair_ecc (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_clear_done      (clear_done),
      .i_enable          (pair_enable),
      .i_interval        (16'd0),
      .o_scrub_valid     (pair_scrub_valid),
      .i_scrub_ready     (pair_scrub_ready),
      .o_scrub_op        (pair_scrub_op),
      .i_scrub_done_valid(pair_done_valid),
      .i_scrub_done      (pair_done),
      .o_pass            (pair_pass),
      .o_position        (pair_position),
      .o_log_valid       (pair_log_valid),
      .o_log             (pair_log),
      .o_event           (pair_event)
  );

  cla_gen #(
      .NUM_TREES    (PAIR_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_pair_gen (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .o_key_ready       (pair_key_ready),
      .i_key_accept      (1'b0),
      .i_key_valid       (1'b0),
      .i_key             ('0),
      .i_key_meta        ('0),
      .o_lk_valid        (pair_lk_valid),
      .o_lk_key          (pair_lk_key),
      .o_lk_meta         (pair_lk_meta),
      .i_leave_valid     (1'b0),
      .i_leave_gen       (1'b0),
      .i_clear_done      (clear_done),
      .i_upd_share       (16'd0),
      .i_host_pending    (1'b0),
      .i_op_valid        (1'b0),
      .o_op_ready        (pair_op_ready),
      .i_op              ('0),
      .o_done_valid      (pair_host_done_valid),
      .o_done            (pair_host_done),
      .i_scrub_valid     (pair_scrub_valid),
      .o_scrub_ready     (pair_scrub_ready),
      .i_scrub_op        (pair_scrub_op),
      .o_scrub_done_valid(pair_done_valid),
      .o_scrub_done      (pair_done),
      .i_ctr_scrub_wait  (1'b0),
      .i_ctr_scrub_copy  (1'b0),
      .o_acc_valid       (pair_acc_valid),
      .o_acc_op          (pair_acc_op),
      .i_acc_ready       (pair_acc_ready),
      .o_acc_cancel      (pair_acc_cancel),
      .i_ret_valid       (pair_ret_valid),
      .i_ret             (pair_ret),
      .o_gen             (pair_gen),
      .o_live0           (pair_live0),
      .o_live1           (pair_live1)
  );

  // Table units of the pair. As in the race case at the top level, keys
  // run in 119 of 120 cycles and read tree 0's buckets, the actions and the
  // counters, so those units find a free cycle only in the key gap. Every
  // other unit reads in the cycle after it takes the scrub.
  bit          pair_keyed       [PAIR_UNITS];
  bit          pair_busy        [PAIR_UNITS];
  longint      pair_due         [PAIR_UNITS];
  longint      pair_returned_at [PAIR_UNITS];
  bit          pair_report_due  [PAIR_UNITS];
  int unsigned pair_reports     [PAIR_UNITS];
  longint      pair_report_wait;

  // Words of a pair unit in one pass
  function automatic int unsigned pair_words(input int unsigned u);
    int unsigned nodes;
    nodes = 0;
    for (int unsigned l = 0; l < NODE_STAGES; l++) nodes += level_depth(NODE_STAGES, l);
    if (u < PAIR_TREES) return 3 * nodes + LEAVES_PER_TREE + 2;
    if (u < 2 * PAIR_TREES) return (BUCKET_STAGES + 2) * buckets(PAIR_TREES, BUCKET_STAGES);
    if (u == action_unit(PAIR_TREES)) return ACTIONS;
    if (u == ctr_unit(PAIR_TREES)) return 2 * ACTIONS;
    return OVF_ENTRIES;
  endfunction

  always_comb begin
    for (int u = 0; u < PAIR_UNITS; u++) begin
      pair_acc_ready[u] = clear_done && !pair_busy[u];
      pair_ret[u]       = '0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < PAIR_UNITS; u++) begin
        pair_keyed[u] = u == PAIR_TREES || u == action_unit(PAIR_TREES) ||
            u == ctr_unit(PAIR_TREES);
        pair_busy[u] = 1'b0;
        pair_report_due[u] = 1'b0;
        pair_reports[u] = 0;
      end
      pair_report_wait = 0;
      pair_ret_valid <= '0;
    end else begin
      // Reports, each within a bounded wait
      if (pair_done_valid) begin
        int unsigned u;
        u = 32'(pair_done.unit);
        check(u < PAIR_UNITS && pair_report_due[u], $sformatf(
              "pair: report of unit %0d, which returned none", u));
        if (u < PAIR_UNITS) begin
          if (cycle - pair_returned_at[u] > pair_report_wait)
            pair_report_wait = cycle - pair_returned_at[u];
          pair_report_due[u] = 1'b0;
          pair_reports[u]++;
        end
      end
      check(pair_acc_cancel == '0, "pair: cancel without a host operation");

      // Accept, read in the next free cycle, return
      for (int u = 0; u < PAIR_UNITS; u++) begin
        if (pair_acc_valid[u]) begin
          check(!pair_busy[u] && pair_acc_op.scrub, $sformatf(
                "pair: unit %0d took an operation while busy or not a scrub", u));
          pair_busy[u] = 1'b1;
          pair_due[u]  = cycle + 1;
          if (pair_keyed[u]) while (pair_due[u] % KEY_PERIOD != KEY_PERIOD - 1) pair_due[u]++;
        end
      end
      for (int u = 0; u < PAIR_UNITS; u++) begin
        if (pair_ret_valid[u]) begin
          pair_busy[u] = 1'b0;
          pair_report_due[u] = 1'b1;
          pair_returned_at[u] = cycle;
        end
        pair_ret_valid[u] <= pair_busy[u] && !pair_ret_valid[u] && pair_due[u] == cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequences
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input longint n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_passes(input int unsigned count, input longint limit);
    longint start;
    start = cycle;
    passes_expected = passes_seen + count;
    while (passes_seen < passes_expected && cycle - start < limit) @(posedge clk);
    check(passes_seen >= passes_expected, $sformatf(
          "%0d passes after %0d cycles, expected %0d", passes_seen, cycle - start, passes_expected
          ));
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    clear_done = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    @(negedge clk);
    clear_done = 1'b1;
  endtask

  // Two whole passes with random backpressure, cancels and errors, and the
  // scrubber switched off for a while in the middle
  task automatic test_walk();
    int unsigned issues_before;
    enable = 1'b1;
    wait_passes(1, 64 * longint'(total_words()));
    wait_cycles(longest_list() / 3);
    @(negedge clk);
    enable = 1'b0;
    wait_cycles(10);
    issues_before = issues;
    wait_cycles(500);
    check(issues == issues_before, "scrubs issued while disabled");
    @(negedge clk);
    enable = 1'b1;
    wait_passes(1, 64 * longint'(total_words()));
    check(cancels > 0 && logged > 0, $sformatf("%0d cancels, %0d log entries", cancels, logged));
  endtask

  // Issues at least INTERVAL cycles apart, the interval changing on the way
  task automatic test_interval();
    ready_percent = 100;
    enable = 1'b1;
    for (int i = 0; i < 8; i++) begin
      int unsigned issues_before;
      int unsigned spacing;
      int unsigned expected;
      @(negedge clk);
      interval = i == 0 ? 16'd0 : 16'($urandom_range(1, 12));
      spacing  = interval > 1 ? interval : 1;
      wait_cycles(20);
      issues_before = issues;
      min_spacing   = 1000000;
      wait_cycles(3000);
      // Either the interval or the units' turnaround limits the rate
      expected = 3000 / spacing;
      if (expected > 3000 * NUM_UNITS / (latency_max + 8))
        expected = 3000 * NUM_UNITS / (latency_max + 8);
      check(issues - issues_before >= expected / 2, $sformatf(
            "%0d issues in 3000 cycles at INTERVAL %0d", issues - issues_before, interval));
      check(min_spacing == spacing || spacing < NUM_UNITS, $sformatf(
            "closest issues %0d cycles apart at INTERVAL %0d", min_spacing, interval));
      $display("MEASURE ecc_issues_per_3000_at_interval_%0d %0d", interval, issues - issues_before);
    end
  endtask

  // Reset in the middle of a pass, with scrubs out: the walk restarts from
  // the first word of every unit and finishes a whole pass
  task automatic test_reset();
    enable = 1'b1;
    wait_cycles($urandom_range(2000, 20000));
    check(issues > 0, "no issue before the reset");
    do_reset();
    wait_passes(1, 64 * longint'(total_words()));
    // A reset just after clear_done rose
    wait_cycles($urandom_range(1, 40));
    do_reset();
    wait_cycles(2);
    wait_passes(1, 64 * longint'(total_words()));
  endtask

  // Pass time with every cycle free and with a free cycle in 120 at every
  // unit (keys in 119 of 120 cycles), against the walk's own figures
  task automatic test_pass_time();
    longint bound;
    ready_percent  = 100;
    cancel_percent = 0;
    error_percent  = 0;
    latency_min    = 3;
    latency_max    = 3;
    enable         = 1'b1;
    wait_passes(1, 64 * longint'(total_words()));
    bound = longint'(longest_list()) * 10 > longint'(total_words()) ?
        longint'(longest_list()) * 10 : longint'(total_words()) + longint'(longest_list());
    $display("MEASURE ecc_pass_cycles_no_keys %0d", pass_cycles[$]);
    $display("MEASURE ecc_words_total %0d", total_words());
    $display("MEASURE ecc_words_longest_unit %0d", longest_list());
    check(pass_cycles[$] <= bound, $sformatf(
          "pass took %0d cycles with no keys, bound %0d", pass_cycles[$], bound));
    free_period = 120;
    wait_passes(1, 200 * longint'(longest_list()));
    bound = longint'(longest_list()) * 121 + 1000;
    $display("MEASURE ecc_pass_cycles_keys_119_of_120 %0d", pass_cycles[$]);
    check(pass_cycles[$] <= bound, $sformatf(
          "pass took %0d cycles with keys in 119 of 120, bound %0d", pass_cycles[$], bound));
  endtask

  // The real cla_gen between the scrubber and the units, with the keyed
  // units free once in 120 cycles: every unit keeps moving, a keyed one by
  // about one word a key gap, and no report waits longer than one turn
  task automatic test_gen_keys();
    longint run;
    int unsigned reports_before[PAIR_UNITS];
    run = 240 * KEY_PERIOD;
    pair_enable = 1'b1;
    wait_cycles(2 * KEY_PERIOD);
    foreach (reports_before[u]) reports_before[u] = pair_reports[u];
    wait_cycles(run);
    for (int u = 0; u < PAIR_UNITS; u++) begin
      int unsigned moved;
      int unsigned floor;
      moved = pair_reports[u] - reports_before[u];
      floor = pair_keyed[u] ? run / KEY_PERIOD * 3 / 4 : run / (4 * PAIR_UNITS);
      // A unit that has walked all its words waits for the pass to end
      check(moved >= floor || pair_reports[u] >= pair_words(u), $sformatf(
            "pair: unit %0d scrubbed %0d words in %0d cycles, floor %0d", u, moved, run, floor));
      $display("MEASURE ecc_gen_keys_unit_%0d_words %0d", u, moved);
    end
    for (int u = 0; u < PAIR_UNITS; u++) begin
      if (pair_report_due[u] && cycle - pair_returned_at[u] > pair_report_wait)
        pair_report_wait = cycle - pair_returned_at[u];
    end
    $display("MEASURE ecc_gen_keys_report_wait_max %0d", pair_report_wait);
    check(pair_report_wait <= PAIR_UNITS + 2, $sformatf(
          "pair: a scrub report waited %0d cycles, %0d units", pair_report_wait, PAIR_UNITS));
  endtask

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) name = "ecc_walk";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    cycle = 0;
    checks = 0;
    errors = 0;
    passes_seen = 0;
    passes_expected = 0;
    issues = 0;
    dones = 0;
    cancels = 0;
    logged = 0;
    ready_percent = 70;
    cancel_percent = 3;
    error_percent = 20;
    latency_min = 1;
    latency_max = 12;
    free_period = 0;
    offer_held = 1'b0;
    enable_prev = 1'b0;
    min_spacing = 1000000;
    build_lists();
    enable = 1'b0;
    pair_enable = 1'b0;
    interval = '0;
    clear_done = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b1;

    // Nothing goes out before the memory clear
    enable = 1'b1;
    repeat (50) @(posedge clk);
    check(issues == 0 && !scrub_valid, "scrub offered before the memory clear ended");
    @(negedge clk);
    enable = 1'b0;
    clear_done = 1'b1;

    case (name)
      "ecc_interval": test_interval();
      "ecc_reset": test_reset();
      "ecc_pass_time": test_pass_time();
      "ecc_gen_keys": test_gen_keys();
      default: begin
        if (name.substr(0, 7) == "ecc_walk") test_walk();
        else $fatal(1, "unknown test %s", name);
      end
    endcase

    $display("%s: %0d checks, %0d errors, %0d issues, %0d cancels, %0d log entries, %0d passes",
             name, checks, errors, issues, cancels, logged, passes_seen);
    foreach (pass_cycles[i]) $display("%s: pass %0d took %0d cycles", name, i, pass_cycles[i]);
    if (errors != 0 || checks == 0) $fatal(1, "%s FAILED", name);
    $display("%s PASSED", name);
    $finish;
  end

endmodule
