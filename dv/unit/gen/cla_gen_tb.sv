// Unit testbench of cla_gen, +TEST selects the case (see the case list at the end)
//
// Around the DUT sit a model of cla_key (three cycles of delay), of the lookup
// pipeline and result FIFO (fixed latency, then the consumer), of the table
// units (one access register each, applying in cycles without a lookup at the
// unit's stage; the counter unit needs a free slot of the right copy), and of
// the scrubber. The checks come from the interface description: key order and
// stamping epochs, credits, live counts, the write interlock, ring order of
// operations and completions, the forced update share, scrub arbitration,
// cancel and report, and the counter scrub parity hold.

module cla_gen_tb #(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8
);
  import cla_pkg::*;

  localparam int unsigned NUM_UNITS = num_units(NUM_TREES);
  localparam int unsigned CTR_UNIT = ctr_unit(NUM_TREES);
  localparam int unsigned LATENCY = latency(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned DEPTH = result_fifo_depth(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned STAMP_LAT = KEY_LAT + GEN_LAT;
  localparam int unsigned CLEAR_CYCLES = 40;
  localparam int unsigned WORDS = 4;
  // Cycles from a key's acceptance to its slot at the counter unit model
  localparam int unsigned CTR_DELAY = 12;
  localparam int unsigned PASS_MAX = 3;  // ops that may pass one counter read
  localparam int unsigned HISTORY = 2 + 5 * NUM_UNITS + CTR_DELAY + 8;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                        key_ready;
  logic                        key_accept;
  logic                        key_valid;
  logic        [    KEY_W-1:0] key;
  meta_t                       key_meta;
  logic                        lk_valid;
  logic        [    KEY_W-1:0] lk_key;
  meta_t                       lk_meta;
  logic                        leave_valid;
  logic                        leave_gen;
  logic                        clear_done;
  logic        [         15:0] upd_share;
  logic                        host_pending;
  logic                        op_valid;
  logic                        op_ready;
  host_op_t                    op;
  logic                        done_valid;
  acc_ret_t                    done;
  logic                        scrub_valid;
  logic                        scrub_ready;
  host_op_t                    scrub_op;
  logic                        scrub_done_valid;
  scrub_done_t                 scrub_done;
  logic                        ctr_scrub_wait;
  logic                        ctr_scrub_copy;
  logic        [NUM_UNITS-1:0] acc_valid;
  acc_op_t                     acc_op;
  logic        [NUM_UNITS-1:0] acc_ready;
  logic        [NUM_UNITS-1:0] acc_cancel;
  logic        [NUM_UNITS-1:0] ret_valid;
  acc_ret_t                    ret              [NUM_UNITS];
  logic                        gen;
  logic        [         15:0] live0;
  logic        [         15:0] live1;

  logic                        key_offer;

  assign key_accept = key_offer && key_ready;

  cla_gen #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .o_key_ready       (key_ready),
      .i_key_accept      (key_accept),
      .i_key_valid       (key_valid),
      .i_key             (key),
      .i_key_meta        (key_meta),
      .o_lk_valid        (lk_valid),
      .o_lk_key          (lk_key),
      .o_lk_meta         (lk_meta),
      .i_leave_valid     (leave_valid),
      .i_leave_gen       (leave_gen),
      .i_clear_done      (clear_done),
      .i_upd_share       (upd_share),
      .i_host_pending    (host_pending),
      .i_op_valid        (op_valid),
      .o_op_ready        (op_ready),
      .i_op              (op),
      .o_done_valid      (done_valid),
      .o_done            (done),
      .i_scrub_valid     (scrub_valid),
      .o_scrub_ready     (scrub_ready),
      .i_scrub_op        (scrub_op),
      .o_scrub_done_valid(scrub_done_valid),
      .o_scrub_done      (scrub_done),
      .i_ctr_scrub_wait  (ctr_scrub_wait),
      .i_ctr_scrub_copy  (ctr_scrub_copy),
      .o_acc_valid       (acc_valid),
      .o_acc_op          (acc_op),
      .i_acc_ready       (acc_ready),
      .o_acc_cancel      (acc_cancel),
      .i_ret_valid       (ret_valid),
      .i_ret             (ret),
      .o_gen             (gen),
      .o_live0           (live0),
      .o_live1           (live1)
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
  int unsigned key_period;  // when not 0, keys in all but the last cycle of each period
  int unsigned ready_percent;  // chance of a ready consumer in a cycle
  bit consumer_stop;  // consumer holds ready low
  bit keys_stop;
  int unsigned unit_delay_max;  // extra cycles before a unit may apply
  int unsigned unit_hold[NUM_UNITS];  // forced extra delay of the next op, per unit
  int unsigned pending_max;  // cycles the engine holds an op before handing it over
  int unsigned scrub_percent;  // chance per cycle that the scrubber offers an op
  int scrub_next_unit;  // when not negative, the next offer goes to this unit
  bit scrub_ctr_only;  // scrubs go to the counter unit only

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

  // One table unit. A scrub reads in a free cycle and, when it finds a bit
  // to correct, writes back in the next free cycle. The counter unit needs a
  // free slot of each copy for a host op and of its own copy for a scrub.
  typedef struct {
    bit       busy;
    bit       scrub;
    bit       applied;
    bit       read;
    bit       write_back;
    bit       copy_done[2];
    longint   cancel_at;
    op_rec_t  rec;
    longint   earliest;
    acc_ret_t data;
  } unit_model_t;

  typedef struct {
    bit          pending;
    longint      since;
    scrub_done_t record;
    host_op_t    op;
  } report_t;

  int unsigned next_key_id;
  key_rec_t key_pipe[$];  // accepted, not yet stamped
  res_rec_t res_pipe[$];  // stamped, not yet in the result FIFO
  res_rec_t res_fifo[$];
  int unsigned accepted;
  int unsigned left;
  int unsigned live_ref[2];
  int unsigned epoch;  // COMMITs applied (GEN flips)
  int unsigned last_epoch;  // epoch of the last stamped key
  int unsigned next_lk_id;

  op_rec_t op_source[$];  // ops the engine will hand over
  op_rec_t op_taken[$];  // taken by the DUT, not yet dispatched or committed
  int unsigned passed;  // ops that went past a counter read, completion not seen
  bit passing_id[int unsigned];
  bit applied_id[int unsigned];
  int unsigned passes_seen;
  bit passing_cycle;  // a counter read out or passed ops held, in this cycle
  bit passing_prev;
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
  longint accept_history[$];  // cycles with an accepted key, recent ones
  longint last_forced;
  longint last_low;
  longint wait_since;
  longint ready_lows;
  longint forced_lows;
  longint holds_seen;
  longint pairs_seen;
  bit clear_done_prev;
  bit waiting_prev;
  bit ctr_waiting_prev;
  bit low_prev;
  bit ready_prev;
  bit ctr_waiting_prev2;
  bit avail_prev;
  bit pair_pending;
  bit hold_next;
  longint edge0;  // cycle number of edge 0, the first edge with reset released
  bit edge0_set;
  bit [NUM_UNITS-1:0] wants_prev;  // units the host head would go to, last cycle
  bit [NUM_UNITS-1:0] cancelled_once;

  // Scrubber model: one op offered at a time, held until taken, one per unit
  bit scrub_unit_busy[NUM_UNITS];
  host_op_t scrub_retry[$];
  report_t reports[NUM_UNITS];
  int unsigned scrubs_issued;
  int unsigned scrubs_reported;
  int last_reported;  // -1 after reset
  int unsigned scrubs_cancelled;
  int unsigned scrubs_while_interlocked;
  int unsigned same_cycle_returns;
  int unsigned cancels_seen;

  // Stage of unit u in the lookup pipeline: a unit is free in a cycle without
  // a lookup at that stage
  function automatic int unsigned unit_stage(input int unsigned u);
    return 2 + 5 * u;
  endfunction

  function automatic bit unit_free(input int unsigned u, input longint when);
    foreach (lk_history[i]) if (lk_history[i] == when - unit_stage(u)) return 1'b0;
    return 1'b1;
  endfunction

  // Copy of the counter slot at cycle when, or -1 when a key holds it. A key
  // accepted at edge c counts in copy c mod 2.
  function automatic int ctr_free_copy(input longint when);
    longint slot;
    slot = when - CTR_DELAY;
    if (!edge0_set || slot < edge0) return -1;
    foreach (accept_history[i]) if (accept_history[i] == slot) return -1;
    return int'((slot - edge0) % 2);
  endfunction

  function automatic bit edge_parity(input longint when);
    return 1'((when - edge0) % 2);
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

  // Outcome of scrubbing one word, fixed per word
  function automatic acc_ret_t scrub_return(input host_op_t s);
    acc_ret_t r;
    int unsigned hash;
    hash = (32'(s.unit) * 7 + 32'(s.op.index) * 13 + 32'(s.op.stage) * 3 + 32'(s.op.table_sel)) %
        17;
    r = '0;
    r.corrected = hash % 3 == 0;
    r.uncorrectable = hash % 5 == 1;
    r.syndrome = r.corrected || r.uncorrectable ? 8'(hash * 11 + 1) : '0;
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

  function automatic host_op_t make_scrub(input int unsigned u);
    host_op_t s;
    s = '0;
    s.unit = UNIT_W'(u);
    s.op.scrub = 1'b1;
    s.op.index = 16'($urandom_range(0, WORDS - 1));
    if (u == CTR_UNIT) begin
      s.op.table_sel = TBL_COUNTER;
      s.op.stage = LEVEL_W'($urandom_range(0, 1));
    end else begin
      s.op.table_sel = table_e'($urandom_range(0, 6));
      s.op.stage = LEVEL_W'($urandom_range(0, 7));
      s.op.gen = 1'($urandom_range(0, 1));
    end
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle model: sample what happened in the cycle that ends, then drive the
  // next cycle's inputs
  // ---------------------------------------------------------------------------
  task automatic reset_model();
    key_pipe.delete();
    res_pipe.delete();
    res_fifo.delete();
    op_source.delete();
    op_taken.delete();
    passed = 0;
    passing_cycle = 1'b0;
    passing_prev = 1'b0;
    passing_id.delete();
    applied_id.delete();
    op_done.delete();
    lk_history.delete();
    accept_history.delete();
    scrub_retry.delete();
    accepted = 0;
    left = 0;
    live_ref = '{0, 0};
    epoch = 0;
    last_epoch = 0;
    next_key_id = 0;
    next_lk_id = 0;
    ring_gen = 1'b0;
    last_reported = -1;
    for (int u = 0; u < NUM_UNITS; u++) begin
      unit_models[u].busy = 1'b0;
      unit_models[u].applied = 1'b0;
      unit_models[u].scrub = 1'b0;
      scrub_unit_busy[u] = 1'b0;
      reports[u].pending = 1'b0;
      for (int w = 0; w < WORDS; w++) begin
        unit_mem[u][w] = '0;
        ring_mem[u][w] = '0;
      end
    end
    presenting = 1'b0;
    pending_wait = 0;
    last_forced = -1000000;
    last_low = -1000000;
    wait_since = -1;
    clear_done_prev = 1'b0;
    waiting_prev = 1'b0;
    ctr_waiting_prev = 1'b0;
    low_prev = 1'b0;
    ready_prev = 1'b0;
    ctr_waiting_prev2 = 1'b0;
    avail_prev = 1'b0;
    pair_pending = 1'b0;
    hold_next = 1'b0;
    edge0_set = 1'b0;
    wants_prev = '0;
    cancelled_once = '0;
  endtask

  // Key port ready: credits, forced slots (paired for a counter op) and the
  // parity hold of a waiting counter scrub
  task automatic sample_key_port();
    bit avail;
    bit hold_now;
    bit low;
    bit maybe_second;
    avail = DEPTH - accepted + left > 0;
    hold_now = hold_next;
    // The first slot of a pair is hidden when the port was closed anyway
    // (no credit, or a parity hold), so the cycle after such a closed cycle
    // may be a second slot
    maybe_second = ctr_waiting_prev2 && !ready_prev;
    if (clear_done_prev && !waiting_prev && !hold_now && !pair_pending && !maybe_second) begin
      check(key_ready == avail, $sformatf(
            "key ready %0b with %0d credits and no op waiting", key_ready, DEPTH - accepted + left
            ));
    end else if (!clear_done_prev) begin
      check(!key_ready, "key ready before the memory clear ended");
    end else begin
      check(!key_ready || avail, "key ready without a credit");
    end
    if (clear_done_prev && hold_now) begin
      check(!key_ready, "no parity hold after a gap of the other parity");
      holds_seen++;
    end
    low = clear_done_prev && avail && !key_ready;
    if (pair_pending) begin
      check(!key_ready, "second slot of a counter op's forced pair missing");
      pair_pending = 1'b0;
      pairs_seen++;
    end else if (low && !hold_now && !maybe_second) begin
      forced_lows++;
      check(waiting_prev, "forced slot while no host op waits");
      check(upd_share != 0, "forced slot with UPD_SHARE = 0");
      if (!low_prev && avail_prev) begin
        check(cycle - last_forced >= upd_share, $sformatf(
              "forced slots %0d cycles apart, UPD_SHARE %0d", cycle - last_forced, upd_share));
        last_forced  = cycle;
        pair_pending = ctr_waiting_prev;
      end
    end
    if (low) last_low = cycle;
    if (!key_ready) ready_lows++;
    low_prev   = low;
    ready_prev = key_ready;
    avail_prev = clear_done_prev && avail;
    if (key_accept) begin
      key_rec_t k;
      check(avail, "key accepted without a credit");
      k.id = next_key_id++;
      k.accept_cycle = cycle;
      k.epoch_lo = epoch;
      key_pipe.push_back(k);
      accept_history.push_back(cycle);
      accepted++;
    end
    while (accept_history.size() != 0 && accept_history[0] < cycle - HISTORY)
      void'(accept_history.pop_front());

    // The DUT closes the next edge when a counter scrub waits for copy p and
    // this edge, of the other parity, took no key
    hold_next = ctr_scrub_wait && ctr_scrub_copy != edge_parity(cycle) && !key_accept;
  endtask

  task automatic sample_lookups();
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
    while (lk_history.size() != 0 && lk_history[0] < cycle - HISTORY) void'(lk_history.pop_front());
  endtask

  // Completions in ring order. GEN flips when the COMMIT at the head goes,
  // which is ahead of its completion when it passes a counter read.
  task automatic sample_completions();
    if (gen != epoch[0]) begin
      check(op_taken.size() != 0 && op_taken[0].op.commit, "GEN flipped with no COMMIT at the head");
      for (int u = 0; u < NUM_UNITS; u++) begin
        check(!unit_models[u].busy || unit_models[u].scrub || side_read(u),
              "COMMIT with a table op at a unit");
      end
      if (op_taken.size() != 0 && op_taken[0].op.commit) begin
        op_rec_t r;
        r = op_taken.pop_front();
        applied_id[r.id] = 1'b1;
        if (passing_prev) begin
          passing_id[r.id] = 1'b1;
          passed++;
          passes_seen++;
        end
      end
      epoch++;
    end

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
          check(applied_id.exists(r.id), $sformatf("COMMIT %0d completed before GEN flipped", r.id));
        end
        if (passing_id.exists(r.id)) begin
          passing_id.delete(r.id);
          passed--;
        end
        applied_id.delete(r.id);
        ops_completed++;
      end
    end
  endtask

  // A counter read at the counter unit runs on the side path
  function automatic bit side_read(input int unsigned u);
    return u == CTR_UNIT && unit_models[u].busy && !unit_models[u].scrub &&
        !(unit_models[u].rec.op.op.write_a || unit_models[u].rec.op.op.write_b);
  endfunction

  function automatic bit side_busy();
    return side_read(CTR_UNIT);
  endfunction

  // Whether the head may go in this cycle, apart from its unit and LIVE[N]
  function automatic bit head_allowed(input op_rec_t r);
    if (r.op.op.write_a || r.op.op.write_b) return passed < PASS_MAX;
    return !passing_cycle;
  endfunction

  // Scrub reports: each return reaches the scrubber once, in turn from the
  // unit after the last one reported
  task automatic sample_scrub_reports();
    int unsigned returning;
    returning = 0;
    if (scrub_done_valid) begin
      int unsigned u;
      u = 32'(scrub_done.unit);
      check(u < NUM_UNITS && reports[u].pending, $sformatf(
            "scrub report of unit %0d, which returned none", u));
      if (u < NUM_UNITS && reports[u].pending) begin
        check(scrub_done == reports[u].record, $sformatf(
              "scrub report %h of unit %0d, expected %h", scrub_done, u, reports[u].record));
        for (int v = (last_reported + 1) % NUM_UNITS; v != int'(u); v = (v + 1) % NUM_UNITS) begin
          check(!reports[v].pending || reports[v].since > cycle - 2, $sformatf(
                "unit %0d reported ahead of unit %0d", u, v));
        end
        last_reported = int'(u);
        reports[u].pending = 1'b0;
        scrub_unit_busy[u] = 1'b0;
        scrubs_reported++;
        if (scrub_done.cancelled) begin
          scrubs_cancelled++;
          scrub_retry.push_back(reports[u].op);
        end
      end
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (reports[u].pending) begin
        check(cycle - reports[u].since <= 4 * NUM_UNITS, $sformatf(
              "scrub return of unit %0d not reported for %0d cycles", u, cycle - reports[u].since));
      end
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (ret_valid[u] && unit_models[u].busy) returning++;
      if (ret_valid[u] && unit_models[u].busy && unit_models[u].scrub) begin
        reports[u].pending = 1'b1;
        reports[u].since = cycle;
        reports[u].op = unit_models[u].rec.op;
        reports[u].record = '{
            unit: UNIT_W'(u),
            cancelled: ret[u].cancelled,
            corrected: ret[u].corrected,
            uncorrectable: ret[u].uncorrectable,
            syndrome: ret[u].syndrome
        };
      end
    end
    if (returning > 1) same_cycle_returns++;
  endtask

  // Dispatches, cancels and returns of the table units
  task automatic sample_units(input int unsigned live_n, input bit [NUM_UNITS-1:0] wants_now,
                              input bit host_out);
    int unsigned dispatched;

    // Cancels: one per scrub, only at a scrub the host head wanted to pass
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (acc_cancel[u]) begin
        cancels_seen++;
        check(unit_models[u].busy && unit_models[u].scrub, $sformatf(
              "cancel at unit %0d, which holds no scrub", u));
        check(wants_prev[u], $sformatf("cancel at unit %0d with no host op for it", u));
        check(!cancelled_once[u], $sformatf("second cancel of one scrub at unit %0d", u));
        cancelled_once[u] = 1'b1;
        if (unit_models[u].busy && unit_models[u].scrub && !unit_models[u].read &&
            !unit_models[u].applied) begin
          unit_models[u].cancel_at = cycle + $urandom_range(1, 2);
        end
      end else if (wants_prev[u] && unit_models[u].busy && unit_models[u].scrub &&
                   !cancelled_once[u] && !ret_valid[u]) begin
        // The head wanted this unit in the last cycle, and the scrub did not
        // return in it
        check(0, $sformatf("host op for unit %0d did not cancel its scrub", u));
      end
    end

    for (int u = 0; u < NUM_UNITS; u++) begin
      if (ret_valid[u]) begin
        check(unit_models[u].busy, $sformatf("return from idle unit %0d", u));
        unit_models[u].busy = 1'b0;
        unit_models[u].applied = 1'b0;
        cancelled_once[u] = 1'b0;
      end
    end

    dispatched = 0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (acc_valid[u]) begin
        dispatched++;
        check(acc_ready[u], $sformatf("op to unit %0d while not ready", u));
        if (acc_op.scrub) begin
          check(scrub_valid && scrub_ready && 32'(scrub_op.unit) == u, $sformatf(
                "scrub at unit %0d that the scrubber did not hand over", u));
          check(
              acc_op.table_sel == scrub_op.op.table_sel && acc_op.index == scrub_op.op.index &&
                acc_op.stage == scrub_op.op.stage && acc_op.gen == scrub_op.op.gen &&
                !acc_op.write_a && !acc_op.write_b && !acc_op.read && !acc_op.clear,
              $sformatf("scrub to unit %0d changed on the access bus", u));
          check(!wants_now[u], $sformatf("scrub to unit %0d, which the host head wants", u));
          // Host ops go first: no host op could have been dispatched now
          if (op_taken.size() != 0 && !op_taken[0].op.commit) begin
            int unsigned hu;
            hu = 32'(op_taken[0].op.unit);
            check(
                host_out || !acc_ready[hu] || !head_allowed(op_taken[0]) ||
                  (op_taken[0].op.op.write_a || op_taken[0].op.op.write_b) && live_n != 0,
                $sformatf(
                "scrub to unit %0d went ahead of host op %0d to unit %0d (live_n %0d)",
                u,
                op_taken[0].id,
                hu,
                live_n
                ));
          end
          if (live_n != 0) scrubs_while_interlocked++;
          unit_models[u].busy = 1'b1;
          unit_models[u].scrub = 1'b1;
          unit_models[u].applied = 1'b0;
          unit_models[u].read = 1'b0;
          unit_models[u].write_back = 1'b0;
          unit_models[u].cancel_at = -1;
          unit_models[u].rec.op = scrub_op;
          unit_models[u].earliest = cycle + 1 + unit_hold[u] + $urandom_range(0, unit_delay_max);
          unit_hold[u] = 0;
        end else begin
          for (int v = 0; v < NUM_UNITS; v++) begin
            check(!unit_models[v].busy || unit_models[v].scrub || side_read(v), $sformatf(
                  "op to unit %0d while unit %0d holds one", u, v));
          end
          check(op_taken.size() != 0 && !op_taken[0].op.commit,
                "dispatch with no op or ahead of a COMMIT");
          if (op_taken.size() != 0) begin
            op_rec_t r;
            r = op_taken.pop_front();
            check(head_allowed(r), $sformatf(
                  "op %0d dispatched with a counter read out or %0d passed ops held", r.id, passed));
            if (passing_cycle) begin
              passing_id[r.id] = 1'b1;
              passed++;
              passes_seen++;
            end
            check(r.op.unit == UNIT_W'(u), $sformatf("op %0d went to unit %0d", r.id, u));
            check(acc_op == r.op.op, $sformatf("op %0d changed on the access bus", r.id));
            if (r.op.op.write_a || r.op.op.write_b) begin
              check(live_n == 0, $sformatf("write %0d dispatched with LIVE[N] = %0d", r.id, live_n
                    ));
              last_write_dispatch = cycle;
            end
            unit_models[u].busy = 1'b1;
            unit_models[u].scrub = 1'b0;
            unit_models[u].applied = 1'b0;
            unit_models[u].copy_done = '{1'b0, 1'b0};
            unit_models[u].rec = r;
            unit_models[u].earliest = cycle + 1 + unit_hold[u] + $urandom_range(0, unit_delay_max);
            unit_hold[u] = 0;
          end
        end
      end
    end
    check(dispatched <= 1, "two ops dispatched in one cycle");

    // The scrubber's offer
    if (scrub_valid && scrub_ready) begin
      check(acc_valid[scrub_op.unit] && acc_op.scrub, "scrub taken but not dispatched");
      scrubs_issued++;
    end else if (scrub_valid) begin
      check(acc_valid == '0 || !acc_op.scrub, "scrub dispatched without the handshake");
    end
  endtask

  task automatic sample_cycle();
    bit waiting_now;
    bit ctr_waiting_now;
    int unsigned live_cycle[2];
    bit [NUM_UNITS-1:0] wants_now;
    bit host_out;

    if (!edge0_set) begin
      edge0 = cycle;
      edge0_set = 1'b1;
    end

    sample_key_port();
    sample_lookups();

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

    // A COMMIT's completion comes in the cycle after the DUT popped it, so
    // the host side is read after the completions
    sample_completions();

    // What the DUT sees of the host side in this cycle. A counter read on
    // the side path does not hold the main path.
    passing_cycle = side_busy() || passed != 0;
    host_out = 1'b0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (unit_models[u].busy && !unit_models[u].scrub && !side_read(u)) host_out = 1'b1;
    end
    // Counter op waiting: in the queue (both entries) or at the counter unit
    ctr_waiting_now = unit_models[CTR_UNIT].busy && !unit_models[CTR_UNIT].scrub;
    foreach (op_taken[i]) begin
      if (!op_taken[i].op.commit && 32'(op_taken[i].op.unit) == CTR_UNIT) ctr_waiting_now = 1'b1;
    end
    wants_now = '0;
    if (op_taken.size() != 0 && !op_taken[0].op.commit && !host_out &&
        head_allowed(op_taken[0]) &&
        (!(op_taken[0].op.op.write_a || op_taken[0].op.op.write_b) ||
         live_cycle[~epoch[0]] == 0)) begin
      wants_now[op_taken[0].op.unit] = 1'b1;
    end

    sample_scrub_reports();
    sample_units(live_cycle[~epoch[0]], wants_now, host_out);
    wants_prev = wants_now;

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
    if (upd_share != 0 && waiting_now && clear_done_prev && DEPTH - accepted + left > 0) begin
      if (wait_since < 0) wait_since = cycle;
      if (cycle - wait_since > 2 * upd_share + 2 && cycle - last_low > upd_share + 2) begin
        check(0, $sformatf(
              "no forced slot for %0d cycles while an op waits (UPD_SHARE %0d)",
              cycle - last_low,
              upd_share
              ));
        last_low = cycle;
      end
    end else begin
      wait_since = -1;
    end
    clear_done_prev = clear_done;
    waiting_prev = waiting_now;
    ctr_waiting_prev2 = ctr_waiting_prev;
    ctr_waiting_prev = ctr_waiting_now;
    passing_prev = passing_cycle;
  endtask

  // A unit model applies its op in the cycle about to start, if it can
  task automatic apply_unit(input int unsigned u);
    acc_op_t a;
    bit free;
    int copy;
    a = unit_models[u].rec.op.op;
    copy = ctr_free_copy(cycle + 1);
    if (u == CTR_UNIT) free = copy >= 0;
    else free = unit_free(u, cycle + 1);
    if (!free || cycle + 1 < unit_models[u].earliest) return;

    if (unit_models[u].scrub) begin
      if (u == CTR_UNIT && copy != int'(a.stage[0])) return;
      if (unit_models[u].cancel_at >= 0) return;
      if (!unit_models[u].read) begin
        unit_models[u].read = 1'b1;
        unit_models[u].data = scrub_return(unit_models[u].rec.op);
        unit_models[u].write_back = unit_models[u].data.corrected &&
            !unit_models[u].data.uncorrectable;
        unit_models[u].applied = !unit_models[u].write_back;
      end else if (unit_models[u].write_back) begin
        unit_models[u].write_back = 1'b0;
        unit_models[u].applied = 1'b1;
      end
      return;
    end

    // A host op at the counter unit takes a free slot of each copy
    if (u == CTR_UNIT) begin
      unit_models[u].copy_done[copy] = 1'b1;
      if (!unit_models[u].copy_done[0] || !unit_models[u].copy_done[1]) return;
    end
    if (a.write_a || a.write_b) begin
      check(live_ref[~epoch[0]] == 0, $sformatf(
            "write %0d applied with LIVE[N] = %0d", unit_models[u].rec.id, live_ref[~epoch[0]]));
      if (a.write_b) check(a.gen == ~epoch[0], "per-generation write tagged C");
      unit_mem[u][a.index] = a.write_b ? a.data_b : a.data_a[63:0];
      unit_models[u].data  = '0;
      writes_applied++;
    end else begin
      unit_models[u].data = read_return(u, a.index, unit_mem[u][a.index], unit_models[u].rec.id[0]);
    end
    unit_models[u].applied = 1'b1;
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

    if (key_period != 0) key_offer <= !keys_stop && (cycle + 1) % key_period != 0;
    else key_offer <= !keys_stop && $urandom_range(1, 100) <= key_percent;

    // Table units: apply in a free cycle, return in the next
    for (int u = 0; u < NUM_UNITS; u++) begin
      ret_valid[u] <= 1'b0;
      ret[u] <= '0;
      if (unit_models[u].busy && unit_models[u].applied) begin
        ret_valid[u] <= 1'b1;
        ret[u] <= unit_models[u].data;
      end else if (unit_models[u].busy && unit_models[u].scrub && unit_models[u].cancel_at >= 0 &&
                   cycle + 1 >= unit_models[u].cancel_at) begin
        acc_ret_t r;
        r = '0;
        r.cancelled = 1'b1;
        unit_models[u].data = r;
        unit_models[u].applied = 1'b1;
        ret_valid[u] <= 1'b1;
        ret[u] <= r;
      end
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (unit_models[u].busy && !unit_models[u].applied) apply_unit(u);
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      // Ready again in the cycle after the return
      acc_ready[u] <= clear_done && !unit_models[u].busy;
    end
    ctr_scrub_wait <= unit_models[CTR_UNIT].busy && unit_models[CTR_UNIT].scrub &&
        !unit_models[CTR_UNIT].applied && unit_models[CTR_UNIT].cancel_at < 0;
    ctr_scrub_copy <= unit_models[CTR_UNIT].rec.op.op.stage[0];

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

    drive_scrubber();
  endtask

  // Scrubber model: holds an offer until it is taken, one scrub per unit.
  // A cancelled scrub is offered again first.
  task automatic drive_scrubber();
    int unsigned u;
    if (scrub_valid && !scrub_ready) return;
    scrub_valid <= 1'b0;
    if (scrub_valid && scrub_ready) scrub_unit_busy[scrub_op.unit] = 1'b1;
    if (scrub_retry.size() != 0 && !scrub_unit_busy[scrub_retry[0].unit]) begin
      scrub_valid <= 1'b1;
      scrub_op <= scrub_retry.pop_front();
    end else if (scrub_next_unit >= 0 && !scrub_unit_busy[scrub_next_unit]) begin
      scrub_valid <= 1'b1;
      scrub_op <= make_scrub(scrub_next_unit);
      scrub_next_unit = -1;
    end else if (scrub_percent != 0 && $urandom_range(1, 100) <= scrub_percent) begin
      u = scrub_ctr_only ? CTR_UNIT : $urandom_range(0, NUM_UNITS - 1);
      if (!scrub_unit_busy[u]) begin
        scrub_valid <= 1'b1;
        scrub_op <= make_scrub(u);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
      key_valid      <= 1'b0;
      leave_valid    <= 1'b0;
      key_offer      <= 1'b0;
      op_valid       <= 1'b0;
      host_pending   <= 1'b0;
      ret_valid      <= '0;
      acc_ready      <= '0;
      scrub_valid    <= 1'b0;
      ctr_scrub_wait <= 1'b0;
      ctr_scrub_copy <= 1'b0;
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

  function automatic bit scrubs_open();
    for (int u = 0; u < NUM_UNITS; u++) if (scrub_unit_busy[u] || reports[u].pending) return 1'b1;
    return scrub_valid || scrub_retry.size() != 0;
  endfunction

  task automatic drain(input int unsigned limit);
    int unsigned waited;
    keys_stop = 1'b1;
    consumer_stop = 1'b0;
    ready_percent = 100;
    wait_ops(limit, "drain");
    scrub_percent = 0;
    waited = 0;
    while (scrubs_open() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(!scrubs_open(), "scrubs still open after the drain");
    // Keys still in the pipe, then a full result FIFO, leave one per cycle
    waited = 0;
    while ((res_fifo.size() != 0 || res_pipe.size() != 0 || key_pipe.size() != 0) &&
           waited < LATENCY + DEPTH + 16) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    check(res_fifo.size() == 0 && res_pipe.size() == 0 && key_pipe.size() == 0, $sformatf(
          "keys left in flight after the drain: %0d %0d %0d, live %0d/%0d",
          res_fifo.size(),
          res_pipe.size(),
          key_pipe.size(),
          live0,
          live1
          ));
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
    unit_hold[NUM_UNITS-1] = 150;
    add_read(NUM_UNITS - 1, 0);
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

  // Keys on every cycle with the consumer ready: the port never stalls, with
  // the scrubber running or not
  task automatic test_rate();
    longint lows_before;
    key_percent   = 100;
    ready_percent = 100;
    wait_cycles(10);
    lows_before = ready_lows;
    wait_cycles(10000);
    scrub_percent = 100;
    wait_cycles(10000);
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

  // Scrubs at every unit with host ops in between, keys at random
  task automatic test_scrub_mix();
    key_percent    = 40;
    ready_percent  = 100;
    scrub_percent  = 100;
    unit_delay_max = 6;
    for (int r = 0; r < 20; r++) begin
      for (int i = $urandom_range(1, 6); i > 0; i--) add_random_op();
      wait_cycles($urandom_range(20, 200));
      wait_ops(3000, $sformatf("scrub mix round %0d", r));
    end
    check(scrubs_reported > 100, $sformatf("only %0d scrubs reported", scrubs_reported));
    check(same_cycle_returns > 0, "no scrub and host op returned in one cycle");
    $display("MEASURE gen_scrubs_reported %0d", scrubs_reported);
    $display("MEASURE gen_same_cycle_returns %0d", same_cycle_returns);
  endtask

  // A host op for a unit that holds an unread scrub cancels it, goes once
  // the cancelled return is in, and the scrub is offered again later
  task automatic test_scrub_cancel();
    int unsigned reported_before;
    key_percent   = 0;
    ready_percent = 100;
    for (int round = 0; round < 6; round++) begin
      int unsigned u;
      u = round == 5 ? CTR_UNIT : $urandom_range(0, NUM_UNITS - 1);
      scrub_percent = 0;
      wait_cycles(20);
      unit_hold[u] = 200;
      scrub_next_unit = u;
      wait_cycles(8);
      check(unit_models[u].busy && unit_models[u].scrub, "held scrub is not at its unit");
      reported_before = scrubs_cancelled;
      if (round % 2 == 0) add_write(u, 1, 1'b0);
      else add_read(u, 2);
      wait_ops(150, "host op behind a cancelled scrub");
      check(scrubs_cancelled == reported_before + 1, "scrub was not cancelled");
      scrub_percent = 100;
      wait_cycles(300);
    end
    check(cancels_seen >= 6, $sformatf("%0d cancels seen", cancels_seen));
  endtask

  // Scrubs keep going while a write waits on the interlock
  task automatic test_scrub_interlock();
    int unsigned reported_before;
    key_percent   = 100;
    ready_percent = 100;
    scrub_percent = 60;
    wait_cycles(30);
    consumer_stop = 1'b1;
    wait_cycles(DEPTH + 20);
    add_commit();
    add_write(1, 1, 1'b0);
    wait_cycles(50);
    reported_before = scrubs_reported;
    wait_cycles(400);
    check(writes_applied == 0, "write applied while generation 0 keys were held");
    check(scrubs_reported > reported_before, "scrubs stopped while a write waited");
    check(scrubs_while_interlocked > 0, "no scrub dispatched under the interlock");
    consumer_stop = 1'b0;
    wait_ops(2000, "write after the interlock");
  endtask

  // Counter ops with keys on every cycle: each forced slot is a pair, so
  // both copies get a slot
  task automatic test_ctr_share();
    key_percent   = 100;
    ready_percent = 100;
    upd_share <= 16'd20;
    wait_cycles(LATENCY + 20);
    for (int i = 0; i < 6; i++) begin
      if (i % 2 == 0) add_read(CTR_UNIT, i % WORDS);
      else add_write(CTR_UNIT, i % WORDS, 1'b0);
      wait_ops(300, "counter op under full-rate keys");
    end
    add_read(0, 1);
    add_read(CTR_UNIT, 3);
    add_write(1, 2, 1'b0);
    wait_ops(600, "counter op between other ops");
    check(pairs_seen >= 6, $sformatf("%0d forced pairs for 7 counter ops", pairs_seen));
    $display("MEASURE gen_forced_pairs %0d", pairs_seen);
  endtask

  // A counter read held at its unit: the COMMIT behind it switches the
  // generation, and writes of the next change go ahead once the old
  // generation has drained, up to three ops past the read. A read behind
  // them waits. Completions still come in ring order, the read's first.
  task automatic test_ctr_overlap();
    int unsigned writes_before;
    int unsigned done_before;
    int unsigned passes_before;
    int unsigned waited;
    int unsigned hold;
    for (int round = 0; round < 4; round++) begin
      key_percent   = round < 2 ? 100 : 70;
      ready_percent = 100;
      upd_share <= 16'd16;
      wait_cycles(LATENCY + 20);
      hold = 4 * LATENCY + 300;
      unit_hold[CTR_UNIT] = hold;
      writes_before = writes_applied;
      done_before = ops_completed;
      passes_before = passes_seen;
      add_read(CTR_UNIT, round % WORDS);
      add_commit();
      add_write(0, round % WORDS, 1'b1);
      add_write(NUM_TREES + 1, 1, 1'b0);
      add_write(1, 2, round % 2 == 1);
      add_read(0, round % WORDS);

      // Two writes land while the read is held, the third waits
      waited = 0;
      while (writes_applied < writes_before + 2 && waited < hold - 100) begin
        @(posedge clk);
        waited++;
      end
      wait_cycles(20);
      check(unit_models[CTR_UNIT].busy && !unit_models[CTR_UNIT].scrub,
            "counter read returned before the writes behind it landed");
      check(gen == ring_gen, "COMMIT behind the counter read did not go");
      check(writes_applied == writes_before + 2, $sformatf(
            "%0d writes landed past a held counter read, expected 2", writes_applied - writes_before
            ));
      check(ops_completed == done_before, "a completion left ahead of the counter read");
      check(passes_seen == passes_before + 3, $sformatf(
            "%0d ops passed the counter read, expected 3", passes_seen - passes_before));
      wait_ops(hold + 2000, "counter read overlap");
      check(writes_applied == writes_before + 3, "third write missing");
    end
    $display("MEASURE gen_ctr_passes %0d", passes_seen);
  endtask

  // Keys in 119 of 120 cycles leave gaps of one parity only, so counter
  // scrubs of the other copy need the parity hold
  task automatic test_parity_hold();
    longint start;
    int unsigned reported_before;
    key_period     = 120;
    ready_percent  = 100;
    scrub_ctr_only = 1'b1;
    wait_cycles(LATENCY + 20);
    reported_before = scrubs_reported;
    scrub_percent = 100;
    start = cycle;
    wait_cycles(120 * 40);
    check(scrubs_reported - reported_before >= 20, $sformatf(
          "%0d counter scrubs in %0d cycles", scrubs_reported - reported_before, cycle - start));
    check(holds_seen > 0, "no parity hold seen");
    $display("MEASURE gen_ctr_scrubs_per_4800_cycles %0d", scrubs_reported - reported_before);
    $display("MEASURE gen_parity_holds %0d", holds_seen);
    scrub_ctr_only = 1'b0;
    key_period = 0;
  endtask

  // Reset with scrubs and a host op in flight: nothing stays behind
  task automatic test_scrub_reset();
    key_percent   = 60;
    ready_percent = 100;
    scrub_percent = 100;
    wait_cycles(50);
    for (int i = 0; i < 4; i++) add_random_op();
    unit_hold[1] = 100;
    wait_cycles($urandom_range(3, 30));
    @(negedge clk);
    rst_n = 1'b0;
    clear_done = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    unit_hold = '{default: 0};
    wait_cycles(CLEAR_CYCLES);
    clear_done = 1'b1;
    wait_cycles(2);
    check(scrubs_issued > 0, "no scrub issued before the reset");
    scrubs_reported = 0;
    for (int i = 0; i < 6; i++) add_random_op();
    wait_cycles(600);
    wait_ops(3000, "after the reset");
    check(scrubs_reported > NUM_UNITS, $sformatf(
          "%0d scrubs reported after the reset", scrubs_reported));
  endtask

  task automatic test_random(input int unsigned rounds);
    for (int r = 0; r < rounds; r++) begin
      key_percent = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(30, 100);
      ready_percent = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(10, 100);
      unit_delay_max = $urandom_range(0, 20);
      pending_max = $urandom_range(0, 10);
      scrub_percent = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(5, 100);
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

  task automatic init_knobs();
    cycle = 0;
    checks = 0;
    errors = 0;
    key_percent = 0;
    key_period = 0;
    ready_percent = 100;
    consumer_stop = 1'b0;
    keys_stop = 1'b0;
    unit_delay_max = 4;
    pending_max = 3;
    unit_hold = '{default: 0};
    upd_share = 16'd32;
    scrub_percent = 0;
    scrub_next_unit = -1;
    scrub_ctr_only = 1'b0;
    next_op_id = 0;
    ring_gen = 1'b0;
    ops_completed = 0;
    writes_applied = 0;
    last_write_dispatch = 0;
    last_gen_leave = '{0, 0};
    ready_lows = 0;
    forced_lows = 0;
    holds_seen = 0;
    pairs_seen = 0;
    scrubs_issued = 0;
    scrubs_reported = 0;
    scrubs_cancelled = 0;
    scrubs_while_interlocked = 0;
    same_cycle_returns = 0;
    cancels_seen = 0;
    key = '0;
    key_meta = '0;
    leave_gen = 1'b0;
    op = '0;
    scrub_op = '0;
    clear_done = 1'b0;
  endtask

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) name = "gen_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    init_knobs();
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
      "gen_scrub_mix": test_scrub_mix();
      "gen_scrub_cancel": test_scrub_cancel();
      "gen_scrub_interlock": test_scrub_interlock();
      "gen_ctr_share": test_ctr_share();
      "gen_parity_hold": test_parity_hold();
      "gen_scrub_reset": test_scrub_reset();
      "gen_ctr_overlap": test_ctr_overlap();
      default: begin
        if (name.substr(0, 9) == "gen_random") test_random(25);
        else $fatal(1, "unknown test %s", name);
      end
    endcase
    drain(5000);

    $display("%s: %0d checks, %0d errors, %0d keys, %0d ops, %0d forced slots, %0d scrubs", name,
             checks, errors, accepted, ops_completed, forced_lows, scrubs_reported);
    if (errors != 0 || checks == 0) $fatal(1, "%s FAILED", name);
    $display("%s PASSED", name);
    $finish;
  end

endmodule
