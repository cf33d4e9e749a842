// Unit testbench of the resolver
//
// Three builds run side by side (4, 8 and 1 trees). Each bench drives random
// tree candidates and host operations on the action table, holds the consumer
// back at random, and checks every result, statistic and log entry against a
// model of the resolve and fail-closed rules, with a reset in mid-traffic.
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
  localparam int RESULT_DELAY = RES_LAT + OUT_LAT;
  localparam int POOL = 32;
  localparam int RET_TIMEOUT = 20000;

  typedef struct {
    logic [RESULT_W-1:0] word;
    longint              r0;
  } result_expect_t;

  typedef struct {
    bit         hit;
    bit         corrected;
    bit         failed;
    log_entry_t entry;
  } stat_expect_t;

  // DUT ports
  logic                          rst_n;
  best_t      [   NUM_TREES-1:0] best;
  meta_t                         meta;
  logic       [ACTION_IDX_W-1:0] default_action;
  logic       [    ACTION_W-1:0] fail_action;
  logic                          res_tvalid;
  logic                          res_tready;
  logic       [    RESULT_W-1:0] res_tdata;
  logic                          leave_valid;
  logic                          leave_gen;
  logic                          acc_valid;
  acc_op_t                       acc_op;
  logic                          acc_ready;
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

  cla_res #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_best          (best),
      .i_meta          (meta),
      .i_default_action(default_action),
      .i_fail_action   (fail_action),
      .o_res_tvalid    (res_tvalid),
      .i_res_tready    (res_tready),
      .o_res_tdata     (res_tdata),
      .o_leave_valid   (leave_valid),
      .o_leave_gen     (leave_gen),
      .i_acc_valid     (acc_valid),
      .i_acc_op        (acc_op),
      .o_acc_ready     (acc_ready),
      .o_ret_valid     (ret_valid),
      .o_ret           (ret),
      .o_clear_done    (clear_done),
      .o_stat_lookup   (stat_lookup),
      .o_stat_hit      (stat_hit),
      .o_stat_miss     (stat_miss),
      .o_stat_corr     (stat_corr),
      .o_stat_uncorr   (stat_uncorr),
      .o_log_valid     (log_valid),
      .o_log           (log_entry)
  );

  // Bench state
  longint                cycle;
  int                    lookup_percent;
  int                    ready_percent;
  bit                    quiet;
  bit                    stop_host;
  int unsigned           epoch;
  int                    outstanding;
  int unsigned           issued;
  int unsigned           delivered;
  int unsigned           host_ops;
  result_expect_t        result_q       [      $];
  stat_expect_t          stat_q         [      $];

  // Action table model: data and the injected error of each word
  logic           [63:0] table_data     [ACTIONS];
  int                    table_fault    [ACTIONS];
  bit                    locked         [   POOL];
  longint                last_use       [   POOL];

  // Output tracking
  bit                    head_seen;
  longint                head_since;
  longint                last_leave;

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
  endfunction

  // Resolve and fail-closed rules of the result word
  function automatic void model_lookup(input best_t [NUM_TREES-1:0] bests, input meta_t key_meta,
                                       output result_t result, output stat_expect_t stat);
    bit                      any_hit;
    bit                      any_error;
    bit                      corrected;
    int                      winner;
    int                      error_tree;
    bit                      error_malformed;
    logic [ACTION_IDX_W-1:0] index;
    error_malformed = 1'b0;
    any_hit    = 1'b0;
    any_error  = 1'b0;
    corrected  = 1'b0;
    winner     = -1;
    error_tree = -1;
    for (int t = 0; t < int'(NUM_TREES); t++) begin
      if (bests[t].corrected) corrected = 1'b1;
      if (bests[t].error) begin
        any_error = 1'b1;
        if (error_tree < 0) begin
          error_tree = t;
          error_malformed = bests[t].malformed;
        end
      end else if (bests[t].hit) begin
        if (winner < 0 || bests[t].prio < bests[winner].prio ||
            (bests[t].prio == bests[winner].prio && bests[t].rule_id < bests[winner].rule_id)) begin
          winner = t;
        end
      end
    end
    any_hit         = winner >= 0;
    index           = any_hit ? bests[winner].action : default_action;

    result          = '0;
    result.gen      = key_meta.gen;
    result.flow_tag = key_meta.flow_tag;
    stat            = '{default: '0};
    if (!any_error && table_fault[index] == 1) corrected = 1'b1;
    if (any_error || table_fault[index] == 2) begin
      result.error = 1'b1;
      result.action = fail_action;
      stat.failed = 1'b1;
      stat.entry.code = !any_error ? LOG_ACTION_ECC :
                        error_malformed ? LOG_LOOKUP_BAD : LOG_LOOKUP_ECC;
      stat.entry.tree = any_error ? 4'(error_tree) : 4'd0;
    end else begin
      result.match   = any_hit;
      result.rule_id = any_hit ? bests[winner].rule_id : '0;
      result.action  = table_data[index];
    end
    stat.hit = result.match;
    stat.corrected = corrected;
  endfunction

  // Candidates: narrow priorities and rule ids so that full ties across
  // trees are common
  function automatic best_t random_best();
    best_t value;
    value.valid     = 1'b1;
    value.hit       = $urandom_range(99) < 55;
    value.error     = $urandom_range(199) < 3;
    value.malformed = value.error && $urandom_range(1) == 1;
    value.corrected = $urandom_range(99) < 3;
    value.prio      = $urandom_range(9) == 0 ? 16'($urandom) : 16'($urandom_range(3));
    value.rule_id   = $urandom_range(9) == 0 ? 16'($urandom) : 16'($urandom_range(7));
    value.action    = 13'(pick_action());
    return value;
  endfunction

  // Lookup driver, on the falling edge of the cycle that presents it
  always @(negedge clk) begin
    best_t        [NUM_TREES-1:0] bests;
    meta_t                        key_meta;
    result_t                      result;
    stat_expect_t                 stat;
    bit                           go;
    logic         [         63:0] noise;
    res_tready = $urandom_range(99) < ready_percent;
    go = rst_n && clear_done === 1'b1 && !quiet && outstanding < int'(DEPTH) &&
        $urandom_range(99) < lookup_percent;
    // Idle inputs carry noise
    for (int t = 0; t < int'(NUM_TREES); t++) begin
      noise = {$urandom, $urandom};
      bests[t] = noise[$bits(best_t)-1:0];
      bests[t].valid = 1'b0;
    end
    noise = {$urandom, $urandom};
    key_meta = noise[$bits(meta_t)-1:0];
    key_meta.valid = 1'b0;
    if (go) begin
      for (int t = 0; t < int'(NUM_TREES); t++) begin
        bests[t] = random_best();
        last_use[bests[t].action] = cycle;
      end
      last_use[default_action] = cycle;
      key_meta.valid = 1'b1;
      model_lookup(bests, key_meta, result, stat);
      result_q.push_back('{word: result, r0: cycle});
      stat_q.push_back(stat);
      outstanding++;
      issued++;
    end
    best = bests;
    meta = key_meta;
  end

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
          longint         due;
          front = result_q.pop_front();
          due   = front.r0 + RESULT_DELAY;
          if (last_leave + 1 > due) due = last_leave + 1;
          check(res_tdata === front.word, $sformatf(
                "result %h, expected %h (R0 %0d)", res_tdata, front.word, front.r0));
          check(leave_gen === front.word[2], "leave_gen differs from the result");
          check(head_since == due, $sformatf(
                "result of R0 %0d at the port from %0d, expected %0d", front.r0, head_since, due));
          delivered++;
        end
        outstanding--;
        last_leave = cycle;
        head_seen  = 1'b0;
      end

      // Statistics and log, in lookup order
      check(!(stat_hit && stat_miss), "hit and miss together");
      if (stat_lookup === 1'b1) begin
        if (stat_q.size() == 0) begin
          check(1'b0, "statistic without a lookup");
        end else begin
          stat_expect_t stat;
          stat = stat_q.pop_front();
          check(stat_hit === stat.hit && stat_miss === !stat.hit, "hit or miss pulse differs");
          check(stat_corr === stat.corrected, $sformatf(
                "corrected pulse %b, expected %b", stat_corr, stat.corrected));
          check(stat_uncorr === stat.failed, "uncorrectable pulse differs");
          check(log_valid === stat.failed, "log valid differs");
          if (stat.failed && log_valid === 1'b1) begin
            check(log_entry === stat.entry, $sformatf("log %h, expected %h", log_entry, stat.entry
                  ));
          end
        end
      end else begin
        check({stat_hit, stat_miss, stat_corr, stat_uncorr, log_valid} === '0,
              "statistic pulse without a lookup");
      end
    end
    cycle++;
  end

  // One host operation at a time, as the engine issues them
  task automatic host_op(input int index, input bit read, input logic [63:0] data,
                         input inject_e inject);
    int unsigned my_epoch;
    int          waited;
    my_epoch = epoch;
    while (acc_ready !== 1'b1) begin
      @(negedge clk);
      if (epoch != my_epoch) return;
    end
    acc_op           = '0;
    acc_op.table_sel = TBL_ACTION;
    acc_op.index     = 16'(index);
    acc_op.read      = read;
    acc_op.write_a   = !read;
    acc_op.inject    = inject;
    acc_op.data_a    = {448'($urandom), data};
    acc_valid        = 1'b1;
    @(negedge clk);
    acc_valid = 1'b0;
    check(acc_ready === 1'b0, "access ready while an operation is held");
    waited = 0;
    while (ret_valid !== 1'b1) begin
      @(posedge clk);
      #1;
      if (epoch != my_epoch) return;
      waited++;
      if (waited > RET_TIMEOUT) begin
        check(1'b0, $sformatf("no return for the operation on %0d", index));
        return;
      end
    end
    if (read) begin
      check(ret.data[511:64] === '0, "read data not zero-extended");
      case (table_fault[index])
        0:
        check(ret.data[63:0] === table_data[index] && !ret.corrected && !ret.uncorrectable,
              $sformatf(
              "read %0d: %h %b%b, expected %h",
              index,
              ret.data[63:0],
              ret.corrected,
              ret.uncorrectable,
              table_data[index]
              ));
        1:
        check(ret.data[63:0] === table_data[index] && ret.corrected && !ret.uncorrectable,
              $sformatf(
              "read %0d of a single error: %h %b%b",
              index,
              ret.data[63:0],
              ret.corrected,
              ret.uncorrectable
              ));
        default:
        check(ret.uncorrectable === 1'b1, $sformatf("read %0d of a double error not flagged", index
              ));
      endcase
    end else begin
      check(ret === '0, "write returns data");
      table_data[index]  = data;
      table_fault[index] = inject == INJECT_SINGLE ? 1 : inject == INJECT_DOUBLE ? 2 : 0;
    end
    host_ops++;
    @(posedge clk);
    @(negedge clk);
    if (epoch == my_epoch && rst_n) check(acc_ready === 1'b1, "access ready low after the return");
  endtask

  // Host stream: writes to pool words no lookup in flight can reach, reads
  // of anything
  initial begin
    forever begin
      int             index;
      bit             read;
      inject_e        inject;
      logic    [63:0] data;
      @(negedge clk);
      if (stop_host) continue;
      if (!(rst_n && clear_done === 1'b1)) continue;
      repeat ($urandom_range(20)) @(negedge clk);
      read = $urandom_range(99) < 35;
      data = {$urandom, $urandom};
      case ($urandom_range(
          19
      ))
        0: inject = INJECT_SINGLE;
        1: inject = INJECT_DOUBLE;
        default: inject = INJECT_NONE;
      endcase
      if ($urandom_range(9) == 0) begin
        index = $urandom_range(ACTIONS - 1, POOL);
        host_op(index, read, data, inject);
      end else if (read) begin
        index = $urandom_range(POOL - 1);
        host_op(index, 1'b1, data, INJECT_NONE);
      end else begin
        do index = $urandom_range(POOL - 1); while (index == int'(default_action));
        locked[index] = 1'b1;
        while (cycle < last_use[index] + 8) @(negedge clk);
        host_op(index, 1'b0, data, inject);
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

      // Quiet window to change the CSR inputs
      if (c % 700 == 350) begin
        quiet = 1'b1;
        repeat (RESULT_DELAY + 2) @(negedge clk);
        default_action = 13'(pick_action());
        fail_action    = {$urandom, $urandom};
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
    check(result_q.size() == 0 && stat_q.size() == 0, "results missing after the drain");
  endtask

  initial begin
    done           = 1'b0;
    checks         = 0;
    errors         = 0;
    cycle          = 0;
    epoch          = 0;
    issued         = 0;
    delivered      = 0;
    host_ops       = 0;
    outstanding    = 0;
    quiet          = 1'b0;
    stop_host      = 1'b1;
    lookup_percent = 0;
    ready_percent  = 100;
    default_action = '0;
    fail_action    = 64'hFA11_C105_ED00_0000;
    acc_valid      = 1'b0;
    acc_op         = '0;
    res_tready     = 1'b1;
    head_seen      = 1'b0;
    last_leave     = 0;
    reset_model();

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_clear();

    // Cleared words read back as zero with good check bits
    for (int i = 0; i < 8; i++) host_op($urandom_range(ACTIONS - 1), 1'b1, '0, INJECT_NONE);

    // Fill the pool
    for (int i = 0; i < POOL; i++) host_op(i, 1'b0, {$urandom, $urandom}, INJECT_NONE);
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
    acc_valid = 1'b0;
    reset_model();
    repeat (3) begin
      @(negedge clk);
      check(res_tvalid === 1'b0 && acc_ready === 1'b0 && ret_valid === 1'b0,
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
    $display("t%0d: %0d lookups, %0d results, %0d host operations, %0d checks, %0d errors",
             NUM_TREES, issued, delivered, host_ops, checks, errors);
    done = 1'b1;
  end

endmodule

module cla_res_tb;

  localparam int BENCHES = 3;

  logic        clk;
  logic        done      [BENCHES];
  int unsigned checks    [BENCHES];
  int unsigned errors    [BENCHES];
  string       test_name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cla_res_bench #(
      .NUM_TREES    (4),
      .NODE_STAGES  (12),
      .BUCKET_STAGES(8)
  ) u_default (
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
