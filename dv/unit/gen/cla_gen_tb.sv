// Unit testbench of cla_gen, +TEST selects the case (see run_test below)
//
// Around the DUT sit a model of cla_key (three cycles of delay), of the lookup
// pipeline and result FIFO (fixed latency, then the consumer), and of the
// table unit_models (one access register each, applying in cycles without a lookup
// at the unit's stage). The checks come from the interface description: key
// order and stamping epochs, credits, live counts, the write interlock, ring
// order of operations and completions, and the forced update share.

module cla_gen_tb;
  import cla_pkg::*;

  localparam int unsigned NUM_TREES = 4;
  localparam int unsigned NODE_STAGES = 12;
  localparam int unsigned BUCKET_STAGES = 8;
  localparam int unsigned NUM_UNITS = num_units(NUM_TREES);
  localparam int unsigned LATENCY = latency(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned DEPTH = result_fifo_depth(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned STAMP_LAT = KEY_LAT + GEN_LAT;
  localparam int unsigned CLEAR_CYCLES = 40;
  localparam int unsigned WORDS = 4;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                     key_ready;
  logic                     key_accept;
  logic                     key_valid;
  logic     [    KEY_W-1:0] key;
  meta_t                    key_meta;
  logic                     lk_valid;
  logic     [    KEY_W-1:0] lk_key;
  meta_t                    lk_meta;
  logic                     leave_valid;
  logic                     leave_gen;
  logic                     clear_done;
  logic     [         15:0] upd_share;
  logic                     host_pending;
  logic                     op_valid;
  logic                     op_ready;
  host_op_t                 op;
  logic                     done_valid;
  acc_ret_t                 done;
  logic     [NUM_UNITS-1:0] acc_valid;
  acc_op_t                  acc_op;
  logic     [NUM_UNITS-1:0] acc_ready;
  logic     [NUM_UNITS-1:0] ret_valid;
  acc_ret_t                 ret          [NUM_UNITS];
  logic                     gen;
  logic     [         15:0] live0;
  logic     [         15:0] live1;

  logic                     key_offer;

  assign key_accept = key_offer && key_ready;

  cla_gen #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_key_ready   (key_ready),
      .i_key_accept  (key_accept),
      .i_key_valid   (key_valid),
      .i_key         (key),
      .i_key_meta    (key_meta),
      .o_lk_valid    (lk_valid),
      .o_lk_key      (lk_key),
      .o_lk_meta     (lk_meta),
      .i_leave_valid (leave_valid),
      .i_leave_gen   (leave_gen),
      .i_clear_done  (clear_done),
      .i_upd_share   (upd_share),
      .i_host_pending(host_pending),
      .i_op_valid    (op_valid),
      .o_op_ready    (op_ready),
      .i_op          (op),
      .o_done_valid  (done_valid),
      .o_done        (done),
      .o_acc_valid   (acc_valid),
      .o_acc_op      (acc_op),
      .i_acc_ready   (acc_ready),
      .i_ret_valid   (ret_valid),
      .i_ret         (ret),
      .o_gen         (gen),
      .o_live0       (live0),
      .o_live1       (live1)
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
  // Stimulus knobs, set by the test sequences
  // ---------------------------------------------------------------------------
  int unsigned key_percent;  // chance of a key offer in a cycle
  int unsigned ready_percent;  // chance of a ready consumer in a cycle
  bit consumer_stop;  // consumer holds ready low
  bit keys_stop;
  int unsigned unit_delay_max;  // extra cycles before a unit may apply
  int unsigned unit_hold[NUM_UNITS];  // forced extra delay of the next op, per unit
  int unsigned pending_max;  // cycles the engine holds an op before handing it over

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned id;
    longint      accept_cycle;
    int unsigned epoch_lo;
  } key_rec_t;

  typedef struct {
    int unsigned id;
    bit          gen;
    longint      arrive_cycle;
  } res_rec_t;

  typedef struct {
    host_op_t op;
    int unsigned id;
    acc_ret_t expected;
  } op_rec_t;

  typedef struct {
    bit       busy;
    bit       applied;
    op_rec_t  rec;
    longint   earliest;
    acc_ret_t data;
  } unit_model_t;

  int unsigned next_key_id;
  key_rec_t key_pipe[$];  // accepted, not yet stamped
  res_rec_t res_pipe[$];  // stamped, not yet in the result FIFO
  res_rec_t res_fifo[$];
  int unsigned accepted;
  int unsigned left;
  int unsigned live_ref[2];
  int unsigned epoch;  // COMMITs completed
  int unsigned last_epoch;  // epoch of the last stamped key
  int unsigned next_lk_id;

  op_rec_t op_source[$];  // ops the engine will hand over
  op_rec_t op_taken[$];  // taken by the DUT, not yet dispatched or committed
  op_rec_t op_done[$];  // taken, completion not yet seen
  int unsigned next_op_id;
  bit ring_gen;  // generation after every queued COMMIT
  logic [63:0] ring_mem[NUM_UNITS][WORDS];
  logic [63:0] unit_mem[NUM_UNITS][WORDS];
  unit_model_t unit_models[NUM_UNITS];
  int unsigned ops_completed;
  int unsigned writes_applied;
  longint last_write_dispatch;
  longint last_gen_leave[2];

  int unsigned pending_wait;
  bit presenting;
  longint lk_history[$];  // cycles with a stamped lookup, recent ones
  bit waiting_hist[$];
  longint last_forced;
  longint wait_since;
  longint ready_lows;
  longint forced_lows;
  bit clear_done_prev;
  bit waiting_prev;

  // Stage of unit u in the lookup pipeline: a unit is free in a cycle without
  // a lookup at that stage
  function automatic int unsigned unit_stage(input int unsigned u);
    return 2 + 5 * u;
  endfunction

  function automatic bit unit_free(input int unsigned u, input longint when);
    foreach (lk_history[i]) if (lk_history[i] == when - unit_stage(u)) return 1'b0;
    return 1'b1;
  endfunction

  // Completion expected for a read, from the ring-order shadow
  function automatic acc_ret_t read_return(input int unsigned u, input int unsigned index,
                                           input logic [63:0] value, input bit corrected);
    acc_ret_t r;
    r = '0;
    r.data[63:0] = value;
    r.data[71:64] = 8'(u);
    r.data[87:72] = 16'(index);
    r.corrected = corrected;
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Operation builders (ring order: shadow updated here)
  // ---------------------------------------------------------------------------
  function automatic void add_write(input int unsigned u, input int unsigned index,
                                    input bit per_gen);
    op_rec_t r;
    logic [63:0] value;
    value = {$urandom, $urandom};
    r.op = '0;
    r.op.unit = UNIT_W'(u);
    r.op.op.table_sel = per_gen ? TBL_BASE : TBL_NODE;
    r.op.op.index = 16'(index);
    if (per_gen) begin
      r.op.op.write_b = 1'b1;
      r.op.op.gen = ~ring_gen;
      r.op.op.data_b = value;
    end else begin
      r.op.op.write_a = 1'b1;
      r.op.op.data_a[63:0] = value;
    end
    r.id = next_op_id++;
    r.expected = '0;
    ring_mem[u][index] = value;
    op_source.push_back(r);
  endfunction

  function automatic void add_read(input int unsigned u, input int unsigned index);
    op_rec_t r;
    r.op = '0;
    r.op.unit = UNIT_W'(u);
    r.op.op.table_sel = TBL_NODE;
    r.op.op.index = 16'(index);
    r.op.op.read = 1'b1;
    r.id = next_op_id++;
    // The corrected flag is drawn by the unit model from the op id
    r.expected = read_return(u, index, ring_mem[u][index], r.id[0]);
    op_source.push_back(r);
  endfunction

  function automatic void add_commit();
    op_rec_t r;
    r.op = '0;
    r.op.commit = 1'b1;
    r.id = next_op_id++;
    r.expected = '0;
    ring_gen = ~ring_gen;
    op_source.push_back(r);
  endfunction

  function automatic void add_random_op();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 30) add_write($urandom_range(0, NUM_UNITS - 1), $urandom_range(0, WORDS - 1), 1'b0);
    else if (pick < 55)
      add_write($urandom_range(0, NUM_UNITS - 1), $urandom_range(0, WORDS - 1), 1'b1);
    else if (pick < 80) add_read($urandom_range(0, NUM_UNITS - 1), $urandom_range(0, WORDS - 1));
    else add_commit();
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle model: sample what happened in the cycle that ends, then drive the
  // next cycle's inputs
  // ---------------------------------------------------------------------------
  task automatic reset_model();
    key_pipe.delete();
    res_pipe.delete();
    res_fifo.delete();
    op_taken.delete();
    op_done.delete();
    lk_history.delete();
    waiting_hist.delete();
    accepted = 0;
    left = 0;
    live_ref = '{0, 0};
    epoch = 0;
    last_epoch = 0;
    next_key_id = 0;
    next_lk_id = 0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      unit_models[u].busy = 1'b0;
      unit_models[u].applied = 1'b0;
      for (int w = 0; w < WORDS; w++) unit_mem[u][w] = '0;
    end
    presenting = 1'b0;
    pending_wait = 0;
    last_forced = -1000000;
    wait_since = -1;
    clear_done_prev = 1'b0;
    waiting_prev = 1'b0;
  endtask

  task automatic sample_cycle();
    bit waiting_now;
    int unsigned live_cycle[2];
    bit avail;
    int unsigned dispatched;

    // Key port: credits from the spec (a credit returns in the cycle after
    // its result leaves)
    avail = DEPTH - accepted + left > 0;
    if (clear_done_prev && !waiting_prev) begin
      check(key_ready == avail, $sformatf(
            "key ready %0b with %0d credits and no op waiting", key_ready, DEPTH - accepted + left
            ));
    end else if (!clear_done_prev) begin
      check(!key_ready, "key ready before the memory clear ended");
    end else begin
      check(!key_ready || avail, "key ready without a credit");
    end
    if (clear_done_prev && avail && !key_ready) begin
      // A forced slot
      forced_lows++;
      check(waiting_prev, "forced slot while no host op waits");
      check(upd_share != 0, "forced slot with UPD_SHARE = 0");
      check(cycle - last_forced >= upd_share, $sformatf(
            "forced slots %0d cycles apart, UPD_SHARE %0d", cycle - last_forced, upd_share));
      last_forced = cycle;
    end
    if (!key_ready) ready_lows++;
    if (key_accept) begin
      key_rec_t k;
      check(avail, "key accepted without a credit");
      k.id = next_key_id++;
      k.accept_cycle = cycle;
      k.epoch_lo = epoch;
      key_pipe.push_back(k);
      accepted++;
    end

    // Stamped lookup: key order, latency and generation epoch
    if (lk_valid) begin
      check(key_pipe.size() != 0, "lookup without an accepted key");
      if (key_pipe.size() != 0) begin
        key_rec_t k;
        res_rec_t r;
        int unsigned e;
        bit found;
        k = key_pipe.pop_front();
        check(cycle == k.accept_cycle + STAMP_LAT, $sformatf(
              "key %0d stamped %0d cycles after acceptance", k.id, cycle - k.accept_cycle));
        check(32'(lk_key) == k.id && lk_meta.flow_tag == k.id, $sformatf(
              "lookup carries key %0d, expected %0d", 32'(lk_key), k.id));
        check(lk_meta.valid, "stamped meta not valid");
        // Epoch in force between acceptance and stamping, never going back
        found = 1'b0;
        for (e = k.epoch_lo > last_epoch ? k.epoch_lo : last_epoch; e <= epoch; e++) begin
          if (e[0] == lk_meta.gen) begin
            found = 1'b1;
            break;
          end
        end
        check(found, $sformatf(
              "key %0d stamped %0b, epochs %0d to %0d", k.id, lk_meta.gen, k.epoch_lo, epoch));
        if (found) last_epoch = e;
        r.id = k.id;
        r.gen = lk_meta.gen;
        r.arrive_cycle = cycle + LATENCY - STAMP_LAT;
        res_pipe.push_back(r);
        live_ref[lk_meta.gen]++;
      end
      lk_history.push_back(cycle);
    end
    while (lk_history.size() != 0 && lk_history[0] < cycle - 64) void'(lk_history.pop_front());

    // Live counts, with this cycle's leave still to come
    live_cycle = live_ref;
    check(live0 == 16'(live_ref[0]) && live1 == 16'(live_ref[1]), $sformatf(
          "LIVE %0d/%0d, expected %0d/%0d", live0, live1, live_ref[0], live_ref[1]));

    // Result port
    if (leave_valid) begin
      res_rec_t r;
      r = res_fifo.pop_front();
      live_ref[r.gen]--;
      left++;
      last_gen_leave[r.gen] = cycle;
    end

    // Completions in ring order
    if (done_valid) begin
      check(op_done.size() != 0, "completion with no op");
      if (op_done.size() != 0) begin
        op_rec_t r;
        r = op_done.pop_front();
        check(done == r.expected, $sformatf(
              "completion of op %0d carries %h, expected %h",
              r.id,
              done.data[87:0],
              r.expected.data[87:0]
              ));
        if (r.op.commit) begin
          check(op_taken.size() != 0 && op_taken[0].id == r.id, "COMMIT completed out of order");
          if (op_taken.size() != 0) void'(op_taken.pop_front());
          epoch++;
          for (int u = 0; u < NUM_UNITS; u++)
          check(!unit_models[u].busy, "COMMIT with a unit busy");
        end
        ops_completed++;
      end
    end
    check(gen == epoch[0], "GEN differs from the COMMITs completed");

    // Table unit_models: return, dispatch, apply
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (ret_valid[u]) begin
        unit_models[u].busy = 1'b0;
        unit_models[u].applied = 1'b0;
      end
    end
    dispatched = 0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (acc_valid[u]) begin
        dispatched++;
        check(acc_ready[u], $sformatf("op to unit %0d while not ready", u));
        for (int v = 0; v < NUM_UNITS; v++) begin
          check(!unit_models[v].busy, $sformatf("op to unit %0d while unit %0d holds one", u, v));
        end
        check(op_taken.size() != 0 && !op_taken[0].op.commit,
              "dispatch with no op or ahead of a COMMIT");
        if (op_taken.size() != 0) begin
          op_rec_t r;
          r = op_taken.pop_front();
          check(r.op.unit == UNIT_W'(u), $sformatf("op %0d went to unit %0d", r.id, u));
          check(acc_op == r.op.op, $sformatf("op %0d changed on the access bus", r.id));
          if (r.op.op.write_a || r.op.op.write_b) begin
            check(live_cycle[~epoch[0]] == 0, $sformatf(
                  "write %0d dispatched with LIVE[N] = %0d", r.id, live_cycle[~epoch[0]]));
            last_write_dispatch = cycle;
          end
          unit_models[u].busy = 1'b1;
          unit_models[u].applied = 1'b0;
          unit_models[u].rec = r;
          unit_models[u].earliest = cycle + 1 + unit_hold[u] + $urandom_range(0, unit_delay_max);
          unit_hold[u] = 0;
        end
      end
    end
    check(dispatched <= 1, "two ops dispatched in one cycle");

    // Ops taken this cycle
    if (op_valid && op_ready) begin
      op_rec_t r;
      r = op_source.pop_front();
      op_taken.push_back(r);
      op_done.push_back(r);
      presenting = 1'b0;
    end

    // Forced share, upper bound: while an op waits and credits are left, a
    // slot comes at least once in every UPD_SHARE cycles (with slack for the
    // start)
    waiting_now = host_pending || op_done.size() != 0;
    if (upd_share != 0 && waiting_now && clear_done_prev && avail) begin
      if (wait_since < 0) wait_since = cycle;
      if (cycle - wait_since > 2 * upd_share + 2 && cycle - last_forced > upd_share + 2) begin
        check(0, $sformatf(
              "no forced slot for %0d cycles while an op waits (UPD_SHARE %0d)",
              cycle - last_forced,
              upd_share
              ));
        last_forced = cycle;
      end
    end else begin
      wait_since = -1;
    end
    clear_done_prev = clear_done;
    waiting_prev = waiting_now;
  endtask

  // Drive the inputs of the next cycle
  task automatic drive_cycle();
    // cla_key model
    key_valid <= 1'b0;
    if (key_pipe.size() != 0) begin
      foreach (key_pipe[i]) begin
        if (key_pipe[i].accept_cycle + KEY_LAT == cycle + 1) begin
          key_valid <= 1'b1;
          key <= KEY_W'(key_pipe[i].id);
          key_meta <= '{
              flow_tag: key_pipe[i].id,
              pkt_len: 16'(key_pipe[i].id),
              gen: 1'b0,
              valid: 1'b1
          };
        end
      end
    end

    // Lookup pipeline into the result FIFO, then the consumer
    while (res_pipe.size() != 0 && res_pipe[0].arrive_cycle <= cycle + 1) begin
      res_fifo.push_back(res_pipe.pop_front());
      check(res_fifo.size() <= DEPTH, "result FIFO overflow");
    end
    if (res_fifo.size() != 0 && !consumer_stop && $urandom_range(1, 100) <= ready_percent) begin
      leave_valid <= 1'b1;
      leave_gen   <= res_fifo[0].gen;
    end else begin
      leave_valid <= 1'b0;
    end

    key_offer <= !keys_stop && $urandom_range(1, 100) <= key_percent;

    // Table unit_models: apply in a free cycle, return in the next
    for (int u = 0; u < NUM_UNITS; u++) begin
      ret_valid[u] <= 1'b0;
      ret[u] <= '0;
      if (unit_models[u].busy && unit_models[u].applied) begin
        ret_valid[u] <= 1'b1;
        ret[u] <= unit_models[u].data;
      end
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (unit_models[u].busy && !unit_models[u].applied && cycle + 1 >= unit_models[u].earliest) begin
        // The unit applies in the cycle about to start
        if (unit_free(u, cycle + 1)) begin
          acc_op_t a;
          a = unit_models[u].rec.op.op;
          if (a.write_a || a.write_b) begin
            check(live_ref[~epoch[0]] == 0, $sformatf(
                  "write %0d applied with LIVE[N] = %0d", unit_models[u].rec.id, live_ref[~epoch[0]]
                  ));
            if (a.write_b) check(a.gen == ~epoch[0], "per-generation write tagged C");
            unit_mem[u][a.index] = a.write_b ? a.data_b : a.data_a[63:0];
            unit_models[u].data  = '0;
            writes_applied++;
          end else begin
            unit_models[u].data =
                read_return(u, a.index, unit_mem[u][a.index], unit_models[u].rec.id[0]);
          end
          unit_models[u].applied = 1'b1;
        end
      end
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      // Ready again in the cycle after the return
      acc_ready[u] <= clear_done && !unit_models[u].busy;
    end

    // Command engine: holds an op a while, then offers it
    if (op_valid && op_ready) op_valid <= 1'b0;
    if (op_source.size() != 0 && !presenting) begin
      if (pending_wait == 0) pending_wait = $urandom_range(1, pending_max + 1);
      pending_wait--;
      if (pending_wait == 0) begin
        presenting = 1'b1;
        op_valid <= 1'b1;
        op <= op_source[0].op;
      end
    end
    host_pending <= op_source.size() != 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
      key_valid    <= 1'b0;
      leave_valid  <= 1'b0;
      key_offer    <= 1'b0;
      op_valid     <= 1'b0;
      host_pending <= 1'b0;
      ret_valid    <= '0;
      acc_ready    <= '0;
      for (int u = 0; u < NUM_UNITS; u++) ret[u] <= '0;
    end else begin
      sample_cycle();
      drive_cycle();
    end
    cycle++;
  end

  // ---------------------------------------------------------------------------
  // Test sequences
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_ops(input int unsigned limit, input string what);
    int unsigned waited;
    waited = 0;
    while ((op_source.size() != 0 || op_done.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(op_source.size() == 0 && op_done.size() == 0, $sformatf(
          "%s: ops still open after %0d cycles", what, limit));
  endtask

  task automatic drain(input int unsigned limit);
    keys_stop = 1'b1;
    consumer_stop = 1'b0;
    ready_percent = 100;
    wait_ops(limit, "drain");
    wait_cycles(LATENCY + 8);
    check(res_fifo.size() == 0 && res_pipe.size() == 0 && key_pipe.size() == 0,
          "keys left in flight after the drain");
    check(live0 == 0 && live1 == 0, "LIVE not zero after the drain");
  endtask

  // Model trace: a write dispatched while LIVE[N] > 0. Keys of generation 0
  // are held in the result FIFO by the consumer, COMMIT, then writes.
  task automatic test_interlock();
    key_percent   = 100;
    ready_percent = 100;
    wait_cycles(30);
    consumer_stop = 1'b1;
    wait_cycles(DEPTH + 20);
    add_commit();
    add_write(2 * NUM_TREES, 1, 1'b0);
    add_write(0, 2, 1'b1);
    wait_cycles(400);
    check(writes_applied == 0, "write applied while generation 0 keys were held");
    check(live_ref[0] != 0, "held keys missing");
    consumer_stop = 1'b0;
    wait_ops(2000, "interlock");
    check(last_write_dispatch > last_gen_leave[0],
          "write dispatched before the last old-generation result left");

    // Second half of the trace: a key stamped 1 is held, COMMIT back to 0,
    // then a write of generation 1
    consumer_stop = 1'b1;
    wait_cycles(100);
    add_commit();
    add_write(1, 0, 1'b1);
    wait_cycles(300);
    check(op_done.size() == 1, "write of generation 1 completed while its keys were held");
    consumer_stop = 1'b0;
    wait_ops(2000, "interlock, second COMMIT");
  endtask

  // Model trace: COMMIT completed before an earlier write was applied
  task automatic test_commit_wait();
    int unsigned done_before;
    key_percent   = 60;
    ready_percent = 100;
    wait_cycles(20);
    unit_hold[3] = 300;
    add_write(3, 1, 1'b0);
    add_commit();
    done_before = ops_completed;
    wait_cycles(250);
    check(ops_completed == done_before, "an op completed while the write was held");
    check(gen == 1'b0, "generation switched before the earlier write returned");
    wait_ops(500, "commit wait");
    check(gen == 1'b1, "COMMIT did not switch the generation");
  endtask

  // Model trace: a later op applied ahead of an earlier one at another unit
  task automatic test_one_at_a_time();
    key_percent   = 50;
    ready_percent = 100;
    wait_cycles(20);
    unit_hold[5] = 150;
    add_read(5, 0);
    add_write(0, 0, 1'b0);
    add_write(1, 0, 1'b1);
    add_read(0, 0);
    add_read(1, 0);
    wait_ops(1000, "one at a time");
  endtask

  // Model trace (no forced share): keys on every cycle, consumer ready, so
  // only forced slots free the unit_models
  task automatic test_share();
    int unsigned writes_before;
    key_percent   = 100;
    ready_percent = 100;
    upd_share <= 16'd16;
    wait_cycles(LATENCY + 20);
    for (int i = 0; i < 3; i++) add_write(i, i, 1'b1);
    add_commit();
    add_write(4, 3, 1'b0);
    add_read(4, 3);
    wait_ops(3000, "forced share");

    // UPD_SHARE = 0 never forces a slot: the write waits until the share is
    // switched back on
    upd_share <= 16'd0;
    wait_cycles(2);
    writes_before = writes_applied;
    add_write(2, 1, 1'b0);
    wait_cycles(500);
    check(writes_applied == writes_before, "write landed with no free cycle and UPD_SHARE = 0");
    upd_share <= 16'd7;
    wait_ops(1000, "forced share switched on");
  endtask

  // Keys on every cycle with the consumer ready: the port never stalls
  task automatic test_rate();
    longint lows_before;
    key_percent   = 100;
    ready_percent = 100;
    wait_cycles(10);
    lows_before = ready_lows;
    wait_cycles(20000);
    check(ready_lows == lows_before, $sformatf("%0d stalls at full rate", ready_lows - lows_before
          ));
    $display("MEASURE gen_full_rate_stalls %0d", ready_lows - lows_before);
  endtask

  // Two COMMITs in a row while the consumer holds keys of both generations
  task automatic test_commit_pair();
    key_percent   = 100;
    ready_percent = 100;
    wait_cycles(30);
    consumer_stop = 1'b1;
    add_commit();
    wait_cycles(30);
    add_commit();
    add_commit();
    wait_ops(200, "COMMIT pair");
    check(live_ref[0] != 0 && live_ref[1] != 0, "both generations should be held");
    add_write(0, 1, 1'b1);
    wait_cycles(200);
    check(op_done.size() == 1, "write landed while both generations were held");
    consumer_stop = 1'b0;
    wait_ops(2000, "after COMMIT pair");
  endtask

  task automatic test_random(input int unsigned rounds);
    for (int r = 0; r < rounds; r++) begin
      key_percent = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(30, 100);
      ready_percent = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(10, 100);
      unit_delay_max = $urandom_range(0, 20);
      pending_max = $urandom_range(0, 10);
      upd_share <= $urandom_range(0, 4) == 0 ? 16'd0 : 16'($urandom_range(1, 40));
      wait_cycles(2);
      for (int i = $urandom_range(0, 12); i > 0; i--) add_random_op();
      consumer_stop = $urandom_range(0, 4) == 0;
      wait_cycles($urandom_range(100, 600));
      consumer_stop = 1'b0;
      if (upd_share == 0) upd_share <= 16'd8;
      wait_ops(5000, $sformatf("random round %0d", r));
    end
  endtask

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) name = "gen_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    cycle = 0;
    checks = 0;
    errors = 0;
    key_percent = 0;
    ready_percent = 100;
    consumer_stop = 1'b0;
    keys_stop = 1'b0;
    unit_delay_max = 4;
    pending_max = 3;
    unit_hold = '{default: 0};
    upd_share = 16'd32;
    next_op_id = 0;
    ring_gen = 1'b0;
    ops_completed = 0;
    writes_applied = 0;
    last_write_dispatch = 0;
    last_gen_leave = '{0, 0};
    ready_lows = 0;
    forced_lows = 0;
    for (int u = 0; u < NUM_UNITS; u++) for (int w = 0; w < WORDS; w++) ring_mem[u][w] = '0;
    key = '0;
    key_meta = '0;
    leave_gen = 1'b0;
    op = '0;
    clear_done = 1'b0;
    rst_n = 1'b0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CLEAR_CYCLES) @(posedge clk);
    clear_done <= 1'b1;
    repeat (2) @(posedge clk);

    case (name)
      "gen_interlock": test_interlock();
      "gen_commit_wait": test_commit_wait();
      "gen_one_at_a_time": test_one_at_a_time();
      "gen_share": test_share();
      "gen_rate": test_rate();
      "gen_commit_pair": test_commit_pair();
      default: begin
        if (name.substr(0, 9) == "gen_random") test_random(25);
        else $fatal(1, "unknown test %s", name);
      end
    endcase
    drain(5000);

    $display("%s: %0d checks, %0d errors, %0d keys, %0d ops, %0d forced slots", name, checks,
             errors, accepted, ops_completed, forced_lows);
    if (errors != 0 || checks == 0) $fatal(1, "%s FAILED", name);
    $display("%s PASSED", name);
    $finish;
  end

endmodule
