// Ring pause and ring sizes, reads under the interlock, ignored write flags
// and stage fields, and reset state, included by cla_tb

// Descriptor reads at the host port
longint gaps_fetches;

always @(posedge clk) if (rst_n && axi_arvalid && axi_arready) gaps_fetches++;

function automatic int gaps_ring_distance(int from, int to);
  return (to - from + cmd_size) % cmd_size;
endfunction

task automatic gaps_wait_not_busy(string what, output bit [31:0] status);
  longint start;
  start = tb_env::cycle;
  forever begin
    csr_read(CSR_STATUS, status);
    if (!status[2]) break;
    if (tb_env::cycle - start > 40000) begin
      check(1'b0, $sformatf("%s: STATUS %h still busy after 40000 cycles", what, status));
      break;
    end
    repeat (8) @(posedge clk);
  end
endtask

// Keys of the live generation, accepted and then held at the result port
task automatic gaps_hold_keys(tb_rule rules[$], int count, string what);
  longint start;
  u_consumer.hold = 1'b1;
  push_random_keys(rules, count, 80);
  start = tb_env::cycle;
  while (u_parser.pending() > 0 && tb_env::cycle - start < 20000) @(posedge clk);
  check(u_parser.pending() == 0, $sformatf("%s: %0d keys not accepted", what, u_parser.pending()));
  repeat (LATENCY + 8) @(posedge clk);
endtask

// Readbacks in one batch, each into a block of its own
task automatic gaps_read_batch(tb_desc reads[$], bit [511:0] wants[$], string what);
  int done;
  bit [1023:0] block;
  foreach (reads[i]) begin
    reads[i].rdbk_addr = host_rdbk_addr + 64 * i;
    u_mem.write_block(reads[i].rdbk_addr, HOST_FILL, 64);
  end
  done = cpl_log.size();
  foreach (reads[i]) ring_submit(reads[i]);
  ring_wait_idle();
  check(cpl_log.size() == done + reads.size(), $sformatf("%s: %0d completions for %0d reads", what,
                                                         cpl_log.size() - done, reads.size()));
  foreach (reads[i]) begin
    block = u_mem.read_block(reads[i].rdbk_addr, 64);
    check(block[511:0] == wants[i], $sformatf(
          "%s: table %0d tree %0d gen %0d index %0h reads %h, expected %h", what,
          reads[i].table_code, reads[i].tree, reads[i].gen, reads[i].index, block[511:0], wants[i]));
    if (cpl_log.size() > done + i)
      check(cpl_log[done+i][127:32] == '0, $sformatf("%s: read completion %h has flags set", what,
                                                     cpl_log[done+i]));
  end
endtask

// ---------------------------------------------------------------------------
// ring_enable_pause: CTRL.RING_EN cleared while the ring runs
// ---------------------------------------------------------------------------
localparam int PAUSE_ROUNDS = 6;
localparam int PAUSE_DESCS = 20;
localparam int PAUSE_ACT_BASE = 'h200;

task automatic test_ring_enable_pause();
  tb_rule rules[$];
  tb_desc descs[$];
  bit [63:0] records[int];
  int commits;
  int partial;

  start_up();
  host_twelve_both(rules, descs);
  commits = 0;
  partial = 0;
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 70;
  u_consumer.mode = u_consumer.READY_STALLS;
  u_consumer.ready_pct = 80;

  for (int round = 0; round < PAUSE_ROUNDS; round++) begin
    int first;
    int seen;
    int cons;
    int executed;
    int rewritten;
    int slots[$];
    int slot_action[$];
    bit [31:0] status;
    bit [31:0] value;
    longint fetches;
    string what;
    what = $sformatf("ring_enable_pause round %0d", round);

    // Action writes with two COMMITs and a read-and-clear among them
    push_random_keys(rules, 500);
    first = cmd_prod;
    seen  = cpl_log.size();
    for (int i = 0; i < PAUSE_DESCS; i++) begin
      if (i % 7 == 6) begin
        submit_commit();
        commits++;
      end else if (i == 10) begin
        ring_submit(ctr_read_desc(0, 1'b1));
      end else begin
        int index;
        index = PAUSE_ACT_BASE + PAUSE_DESCS * round + i;
        records[index] = {$urandom, $urandom};
        slots.push_back(cmd_prod);
        slot_action.push_back(index);
        submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", index, records[index]));
      end
    end
    ring_doorbell();
    repeat ($urandom_range(40 * round + 20)) @(posedge clk);

    // Disabled: what was handed over finishes, nothing more is fetched. The
    // consumer goes ready so that a write held by the interlock can land.
    csr_write(CSR_CTRL, 0);
    u_consumer.mode = u_consumer.READY_ALWAYS;
    gaps_wait_not_busy(what, status);
    check(!status[1], $sformatf("%s: STATUS %h halted after RING_EN was cleared", what, status));
    csr_read(CSR_CMD_CONS, value);
    cons = int'(value[15:0]);
    executed = gaps_ring_distance(first, cons);
    check(executed <= PAUSE_DESCS, $sformatf("%s: CMD_CONS %0d is past the last descriptor %0d",
                                             what, cons, (first + PAUSE_DESCS - 1) % cmd_size));
    fetches = gaps_fetches;
    repeat (200) @(posedge clk);
    check(cpl_log.size() - seen == executed, $sformatf(
          "%s: %0d completions for %0d descriptors executed before the pause", what,
          cpl_log.size() - seen, executed));
    csr_expect(CSR_CMD_CONS, 32'hffff, cons, {what, ": CMD_CONS while disabled"});
    check(gaps_fetches == fetches, $sformatf("%s: %0d descriptor reads while disabled", what,
                                             gaps_fetches - fetches));
    if (executed > 0 && executed < PAUSE_DESCS) partial++;

    // Every action write not executed gets a new record in host memory
    rewritten = 0;
    foreach (slots[j]) begin
      if (gaps_ring_distance(first, slots[j]) >= executed) begin
        tb_desc again;
        records[slot_action[j]] = {$urandom, $urandom};
        again = host_parse($sformatf("ACT_WR index=%0d rec=0x%016h", slot_action[j],
                                     records[slot_action[j]]));
        u_mem.write_block(cmd_base + 128 * slots[j], again.pack(), 128);
        rewritten++;
      end
    end
    $display("%s: paused with %0d of %0d executed, %0d action writes rewritten", what, executed,
             PAUSE_DESCS, rewritten);

    csr_write(CSR_CTRL, 1);
    u_consumer.mode = u_consumer.READY_STALLS;
    ring_wait_idle();
    check(cpl_log.size() - seen == PAUSE_DESCS, $sformatf(
          "%s: %0d completions for %0d descriptors", what, cpl_log.size() - seen, PAUSE_DESCS));
    host_gen_expect(commits % 2 == 1, what);
  end

  // Each action holds the last version of its descriptor in host memory
  begin
    tb_desc reads[$];
    bit [511:0] wants[$];
    foreach (records[index]) begin
      reads.push_back(gaps_read(TBL_ACTION, 0, 1'b0, 0, index, 0));
      wants.push_back(512'(records[index]));
    end
    gaps_read_batch(reads, wants, "ring_enable_pause");
  end
  $display("MEASURE ring_pause_partial %0d", partial);
  check(partial >= 2, $sformatf("ring_enable_pause: only %0d rounds paused mid-stream", partial));
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// read_under_interlock: reads while the old generation is held
// ---------------------------------------------------------------------------
localparam int HELD_ACTION = 'h300;
localparam int HELD_READ_LIMIT = 4000;
localparam int HELD_WAIT = 1000;

function automatic tb_desc gaps_find(tb_desc descs[$], int opcode, int tree, bit need_b);
  foreach (descs[i])
  if (descs[i].opcode == opcode && descs[i].tree == tree && (!need_b || descs[i].write_b))
    return descs[i];
  return null;
endfunction

function automatic tb_desc gaps_read(int table_code, int tree, bit gen, int stage, int index,
                                     bit [63:0] addr);
  tb_desc read;
  read = new();
  read.opcode = OPC_TBL_RD;
  read.table_code = table_code;
  read.tree = tree;
  read.gen = gen;
  read.stage = stage;
  read.index = index;
  read.rdbk_addr = addr;
  return read;
endfunction

task automatic test_read_under_interlock();
  tb_rule old_rules[$];
  tb_rule new_rules[$];
  tb_desc old_descs[$];
  tb_desc new_descs[$];
  tb_desc reads[$];
  bit [511:0] wants[$];
  tb_desc found;
  bit [63:0] first_record;
  bit [63:0] second_record;
  bit [63:0] late_addr;
  bit [1023:0] block;
  int held;
  int done;
  longint start;

  start_up();

  // Generation 1 live, then generation 0 written beside it
  flat_forest(0, 1'b1, NUM_TREES * BUCKET_STAGES, 16, 1, old_rules, old_descs);
  model.set_rules(old_rules);
  ring_submit_list(old_descs);
  submit_commit();
  ring_wait_idle();
  flat_forest(1, 1'b0, NUM_TREES * BUCKET_STAGES, 32, 4001, new_rules, new_descs);
  ring_submit_list(new_descs);
  first_record = {$urandom, $urandom};
  submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", HELD_ACTION, first_record));
  ring_wait_idle();

  // Generation 1 keys held, then generation 0 made current, so LIVE[N] > 0
  held = FIFO_DEPTH / 4;
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  gaps_hold_keys(old_rules, held, "read_under_interlock");
  model.set_rules(new_rules);
  submit_commit();
  ring_wait_idle(20000);
  host_gen_expect(1'b0, "read_under_interlock: COMMIT with generation 1 held");
  csr_expect(CSR_LIVE1, 32'hffff, held, "read_under_interlock: LIVE1 with generation 1 held");

  // One read of each table kind, each into a block of its own
  reads.push_back(gaps_read(TBL_ACTION, 0, 1'b0, 0, HELD_ACTION, 0));
  wants.push_back(512'(first_record));
  found = gaps_find(old_descs, OPC_LEAF_WR, 0, 1'b0);
  reads.push_back(gaps_read(TBL_LEAF, 0, 1'b0, 0, found.index, 0));
  wants.push_back(host_expected(found, TBL_LEAF));
  found = gaps_find(old_descs, OPC_ROOT_WR, 0, 1'b0);
  reads.push_back(gaps_read(TBL_ROOT, 0, 1'b1, 0, 0, 0));
  wants.push_back(host_expected(found, TBL_ROOT));
  found = gaps_find(new_descs, OPC_ROOT_WR, 0, 1'b0);
  reads.push_back(gaps_read(TBL_ROOT, 0, 1'b0, 0, 0, 0));
  wants.push_back(host_expected(found, TBL_ROOT));
  found = gaps_find(old_descs, OPC_RULE_WR, 0, 1'b1);
  reads.push_back(gaps_read(TBL_VIS, 0, 1'b1, 0, found.index, 0));
  wants.push_back(host_expected(found, TBL_VIS));
  found = gaps_find(old_descs, OPC_RULE_WR, 0, 1'b0);
  reads.push_back(gaps_read(TBL_SLOT, 0, 1'b0, found.stage, found.index, 0));
  wants.push_back(host_expected(found, TBL_SLOT));
  foreach (reads[i]) begin
    reads[i].rdbk_addr = host_rdbk_addr + 64 * (i + 1);
    u_mem.write_block(reads[i].rdbk_addr, HOST_FILL, 64);
  end

  // Counter reads go to the model, which checks them once the held keys are out
  done = cpl_log.size();
  foreach (reads[i]) ring_submit(reads[i]);
  ring_submit(gaps_read(TBL_COUNTER, 0, 1'b0, 0, 16, host_rdbk_addr + 64 * (reads.size() + 1)));
  ring_submit(ctr_read_desc(17, 1'b0));
  ring_doorbell();
  start = tb_env::cycle;
  while (cpl_expect.size() > 0 && tb_env::cycle - start < HELD_READ_LIMIT) @(posedge clk);
  check(cpl_expect.size() == 0, $sformatf(
        "read_under_interlock: %0d of %0d reads not complete %0d cycles into the hold",
        cpl_expect.size(), reads.size() + 2, HELD_READ_LIMIT));
  csr_expect(CSR_LIVE1, 32'hffff, held, "read_under_interlock: LIVE1 after the reads");
  foreach (reads[i]) begin
    block = u_mem.read_block(reads[i].rdbk_addr, 64);
    check(block[511:0] == wants[i], $sformatf("read_under_interlock: table %0d reads %h, expected %h",
                                              reads[i].table_code, block[511:0], wants[i]));
    if (cpl_log.size() > done + i)
      check(cpl_log[done+i][127:32] == '0, $sformatf(
            "read_under_interlock: table %0d completion %h has flags set", reads[i].table_code,
            cpl_log[done+i]));
  end

  // A write waits for the old generation, and a read of its word waits behind it
  second_record = {$urandom, $urandom};
  late_addr = host_rdbk_addr + 64 * (reads.size() + 3);
  u_mem.write_block(late_addr, HOST_FILL, 64);
  done = cpl_log.size();
  submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", HELD_ACTION, second_record));
  ring_submit(gaps_read(TBL_ACTION, 0, 1'b0, 0, HELD_ACTION, late_addr));
  ring_doorbell();
  repeat (HELD_WAIT) @(posedge clk);
  check(cpl_log.size() == done, $sformatf(
        "read_under_interlock: %0d completions of the write and its read while generation 1 was held",
        cpl_log.size() - done));
  csr_expect(CSR_LIVE1, 32'hffff, held, "read_under_interlock: LIVE1 with the write waiting");

  u_consumer.hold = 1'b0;
  ring_wait_idle();
  block = u_mem.read_block(late_addr, 64);
  check(block[511:0] == 512'(second_record), $sformatf(
        "read_under_interlock: read behind the write gives %h, the write stored %h", block[511:0],
        second_record));
  push_random_keys(new_rules, 1000);
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// shared_write_flags: LEAF_WR, ACT_WR and ROOT_WR with their flags changed
// ---------------------------------------------------------------------------
task automatic test_shared_write_flags();
  int kinds[3];
  start_up();
  kinds = '{0, 0, 0};

  // Round 0 writes generation 1 with C = 0, round 1 generation 0 with C = 1
  for (int round = 0; round < 2; round++) begin
    tb_rule rules[$];
    tb_desc descs[$];
    tb_desc reads[$];
    bit [511:0] wants[$];
    bit next_gen;
    int actions;
    string what;
    what = $sformatf("shared_write_flags round %0d", round);
    next_gen = round == 0;
    flat_forest(round, next_gen, NUM_TREES * BUCKET_STAGES / 2 + 1, 16 + 16 * round,
                1 + 4000 * round, rules, descs);
    model.set_rules(rules);

    // Flags off or swapped, and the shared words tagged with C
    actions = 0;
    foreach (descs[i]) begin
      tb_desc desc;
      desc = descs[i];
      case (desc.opcode)
        OPC_ACT_WR: begin
          desc.write_a = actions % 4 >= 2;
          desc.write_b = actions % 2 == 1;
          desc.gen = !next_gen;
          actions++;
          if (!desc.write_a) kinds[0]++;
        end
        OPC_LEAF_WR: begin
          desc.write_a = 1'b0;
          desc.write_b = (desc.tree + round) % 2 == 1;
          desc.gen = !next_gen;
          kinds[1]++;
        end
        OPC_ROOT_WR: begin
          desc.write_b = 1'b0;
          desc.write_a = (desc.tree + round) % 2 == 1;
          kinds[2]++;
        end
        default: ;
      endcase
      ring_submit(desc);

      // The model writes an action only with write_a set
      if (desc.opcode == OPC_ACT_WR && !desc.write_a)
        model.write_action(desc.index, desc.act_rec, 1'b0);
    end
    submit_commit();
    ring_wait_idle();
    host_gen_expect(next_gen, what);

    reads.delete();
    wants.delete();
    foreach (descs[i]) begin
      case (descs[i].opcode)
        OPC_ACT_WR: begin
          reads.push_back(gaps_read(TBL_ACTION, 0, 1'b0, 0, descs[i].index, 0));
          wants.push_back(host_expected(descs[i], TBL_ACTION));
        end
        OPC_LEAF_WR: begin
          reads.push_back(gaps_read(TBL_LEAF, descs[i].tree, 1'b0, 0, descs[i].index, 0));
          wants.push_back(host_expected(descs[i], TBL_LEAF));
        end
        OPC_ROOT_WR: begin
          reads.push_back(gaps_read(TBL_ROOT, descs[i].tree, next_gen, 0, 0, 0));
          wants.push_back(host_expected(descs[i], TBL_ROOT));
        end
        default: ;
      endcase
    end
    gaps_read_batch(reads, wants, what);

    u_parser.mode = u_parser.MODE_RANDOM;
    u_parser.valid_pct = 80;
    push_random_keys(rules, 600);
    wait_drain();
  end
  check(kinds[0] > 0 && kinds[1] > 0 && kinds[2] > 0, $sformatf(
        "shared_write_flags: %0d action, %0d leaf and %0d root writes without their flag",
        kinds[0], kinds[1], kinds[2]));
  csr_expect(CSR_STATUS, 32'h2, 32'h0, "shared_write_flags: ring halted");
  csr_expect(CSR_ERR_LOG_STATUS, 32'h8000_001f, 32'h0, "shared_write_flags: error log");
endtask

// ---------------------------------------------------------------------------
// reset_while_halted: reset with a kept completion, keys held and every
// register away from its reset value
// ---------------------------------------------------------------------------
task automatic gaps_expect_reset_values(string what);
  bit [11:0] addrs[$];
  bit [31:0] values[$];
  addrs = '{
      CSR_CTRL,
      CSR_STATUS,
      CSR_INT_STATUS,
      CSR_INT_ENABLE,
      CSR_CMD_BASE_LO,
      CSR_CMD_BASE_HI,
      CSR_CMD_SIZE,
      CSR_CMD_PROD,
      CSR_CMD_CONS,
      CSR_CPL_BASE_LO,
      CSR_CPL_BASE_HI,
      CSR_CPL_SIZE,
      CSR_CPL_PROD,
      CSR_CPL_CONS,
      CSR_UPD_SHARE,
      CSR_DEFAULT_ACTION,
      CSR_FAIL_ACTION_LO,
      CSR_FAIL_ACTION_HI,
      CSR_FAIL_COUNTER,
      CSR_ECC_INJECT,
      CSR_GEN,
      CSR_LIVE0,
      CSR_LIVE1,
      CSR_ERR_LOG_STATUS,
      CSR_ERR_LOG_LO,
      CSR_ERR_LOG_HI,
      CSR_ECC_CORR_CNT,
      CSR_ECC_UNCORR_CNT,
      CSR_LOOKUP_CNT_LO,
      CSR_LOOKUP_CNT_HI,
      CSR_HIT_CNT_LO,
      CSR_HIT_CNT_HI,
      CSR_MISS_CNT_LO,
      CSR_MISS_CNT_HI,
      CSR_SCRUB_CTRL,
      CSR_SCRUB_PASS,
      CSR_SCRUB_POS
  };
  foreach (addrs[i]) values.push_back(addrs[i] == CSR_UPD_SHARE ? 32 : 0);
  for (int i = 0; i < 4; i++) begin
    addrs.push_back(CSR_SAVED_CPL0 + 12'(4 * i));
    values.push_back(0);
  end
  for (int k = 0; k <= TBL_COUNTER; k++) begin
    addrs.push_back(CSR_ECC_CORR_T + 12'(8 * k));
    values.push_back(0);
    addrs.push_back(CSR_ECC_UNCORR_T + 12'(8 * k));
    values.push_back(0);
  end
  for (int p = 0; p < NUM_PROFILE_REGS; p++)
  for (int f = 0; f < NUM_FIELDS; f++) begin
    addrs.push_back(CSR_PROFILE + 12'(32 * p + 4 * f));
    values.push_back({8'd0, 8'(field_width(f)), 7'd0, 9'(key_offset(f))});
  end
  foreach (addrs[i]) csr_expect(addrs[i], '1, values[i], what);
  check_build_registers();
endtask

task automatic test_reset_while_halted(int reset_cycles);
  tb_rule rules[$];
  tb_desc descs[$];
  tb_rule four[$];
  key_item_t keys[$];
  int offsets[MAX_FIELDS];
  int widths[MAX_FIELDS];
  bit [31:0] status;
  bit [31:0] value;
  bit [31:0] saved[4];
  int k;
  longint released;

  start_up();
  host_twelve_both(rules, descs);

  // Registers away from their reset values
  csr_write(CSR_INT_ENABLE, 32'h7f);
  csr_write(CSR_UPD_SHARE, 7);
  set_default_action(9);
  set_fail_counter(ACTION_COUNT - 3);
  set_fail_action(64'hfa11_0000_5eed_0001);
  csr_write(CSR_SCRUB_CTRL, 32'h0004_0001);
  for (int f = 0; f < MAX_FIELDS; f++) begin
    offsets[f] = $urandom_range(511);
    widths[f]  = $urandom_range(1, f < NUM_FIELDS ? field_width(f) : 40);
  end
  program_profile(5, offsets, widths);

  // Traffic, then a COMMIT whose completion write fails, with writes behind it
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 70;
  push_random_keys(rules, 800);
  wait_drain();
  k = cmd_prod;
  u_mem.add_error(cpl_base + 16 * (k % cpl_size), cpl_base + 16 * (k % cpl_size) + 15, 1'b1,
                  HOST_SLVERR, 1);
  submit_commit();
  for (int i = 0; i < 4; i++) submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", 'h280 + i,
                                                     {$urandom, $urandom}));
  ring_doorbell();
  host_wait_halt(status);
  gaps_hold_keys(rules, FIFO_DEPTH / 4, "reset_while_halted");
  csr_write(CSR_ECC_INJECT, 2);

  // The state that the reset must clear
  check(status[1] && int'(status[15:8]) == LOGC_CPL_AXI, $sformatf(
        "reset_while_halted: STATUS %h, expected a CPL_AXI halt", status));
  for (int i = 0; i < 4; i++) csr_read(CSR_SAVED_CPL0 + 12'(4 * i), saved[i]);
  check({saved[3], saved[2], saved[1], saved[0]} == host_cpl_word(k, OPC_COMMIT, STS_OK),
        $sformatf("reset_while_halted: SAVED_CPL %h before the reset", {saved[3], saved[2],
                                                                        saved[1], saved[0]}));
  host_gen_expect(1'b1, "reset_while_halted: the failed COMMIT ran");
  csr_read(CSR_LIVE1, value);
  check(value[15:0] != 0, "reset_while_halted: no keys held before the reset");
  csr_read(CSR_ERR_LOG_STATUS, value);
  check(value[4:0] != 0, "reset_while_halted: error log empty before the reset");
  csr_read(CSR_LOOKUP_CNT_LO, value);
  check(value != 0, "reset_while_halted: no lookups counted before the reset");
  check(irq === 1'b1, "reset_while_halted: o_irq low before the reset");

  // The completion poller stops first, because a CSR read cut short by a
  // reset of one cycle would return after the reset as a failed read.
  cpl_hold = 1'b1;
  repeat (4 * poll_interval) @(posedge clk);

  // Every register reads its reset value before the memory clear ends.
  // apply_reset returns at the last reset edge, so o_irq is looked at after it.
  apply_reset(reset_cycles);
  cpl_hold = 1'b0;
  u_consumer.hold = 1'b0;
  @(negedge clk);
  check(irq === 1'b0, $sformatf("reset_while_halted: o_irq high after a reset of %0d cycles",
                                reset_cycles));
  gaps_expect_reset_values("reset_while_halted: after the reset");
  csr_read(CSR_STATUS, status);
  check(!status[0], $sformatf("reset_while_halted: STATUS %h, read %0d cycles after the reset",
                              status, tb_env::cycle - reset_release_cycle));
  do begin
    repeat (16) @(posedge clk);
    csr_read(CSR_STATUS, status);
  end while (!status[0] && tb_env::cycle - reset_release_cycle < 4 * CLEAR_CYCLES + 32768);
  check(status[0], "reset_while_halted: STATUS.CLEAR_DONE not set after the reset");
  $display("MEASURE memory_clear_cycles %0d", tb_env::cycle - reset_release_cycle);
  csr_expect(CSR_INT_STATUS, '1, 32'h20, "reset_while_halted: INT_STATUS after the clear");
  csr_expect(CSR_STATUS, '1, 32'h1, "reset_while_halted: STATUS after the clear");
  check(irq === 1'b0, "reset_while_halted: o_irq high after the clear");

  // The ring starts again at index 0, and nothing kept from before comes out
  ring_init();
  set_fail_action(64'hfa11_0000_5eed_0002);
  load_files({typed_dir, "/four_rule.rules"}, {typed_dir, "/four_rule.desc"}, four, descs);
  read_case_keys(typed_dir, "four_rule", keys);
  for (int round = 0; round < 4; round++) push_keys(keys);
  push_random_keys(four, 500);
  wait_drain();
  released = cpl_log.size();
  repeat (500) @(posedge clk);
  check(cpl_log.size() == released, "reset_while_halted: completions after the ring went idle");
  for (int i = 0; i < 4; i++)
    csr_expect(CSR_SAVED_CPL0 + 12'(4 * i), '1, 0, "reset_while_halted: SAVED_CPL at the end");
endtask

// ---------------------------------------------------------------------------
// ring_size_below_two: a command or completion ring of fewer than two entries
// ---------------------------------------------------------------------------
localparam int SMALL_ACTION = 'h2c0;
localparam int SMALL_WAIT = 600;

task automatic test_ring_size_below_two();
  tb_rule none[$];
  int sizes[4][2] = '{'{0, 32}, '{1, 32}, '{64, 0}, '{64, 1}};
  bit [63:0] record;
  tb_desc write;
  bit [1023:0] block;

  start_up();
  push_random_keys(none, 200);
  record = {$urandom, $urandom};
  write = host_parse($sformatf("ACT_WR index=%0d rec=0x%016h", SMALL_ACTION, record));

  // The ring is stopped while its registers change
  foreach (sizes[i]) begin
    bit [31:0] status;
    longint fetches;
    string what;
    what = $sformatf("ring_size_below_two: CMD_SIZE %0d, CPL_SIZE %0d", sizes[i][0], sizes[i][1]);
    csr_write(CSR_CTRL, 0);
    csr_write(CSR_CMD_CONS, 0);
    csr_write(CSR_CPL_PROD, 0);
    csr_write(CSR_CPL_CONS, 0);
    u_mem.write_block(cmd_base, write.pack(), 128);
    u_mem.write_block(cpl_base, HOST_FILL, 64);
    csr_write(CSR_CMD_SIZE, sizes[i][0]);
    csr_write(CSR_CPL_SIZE, sizes[i][1]);
    csr_write(CSR_CMD_PROD, 1);
    fetches = gaps_fetches;
    csr_write(CSR_CTRL, 1);
    repeat (SMALL_WAIT) @(posedge clk);
    check(gaps_fetches == fetches, $sformatf("%s: %0d descriptor reads", what,
                                             gaps_fetches - fetches));
    csr_expect(CSR_CMD_CONS, 32'hffff, 0, {what, ": CMD_CONS"});
    csr_expect(CSR_CPL_PROD, 32'hffff, 0, {what, ": CPL_PROD"});
    csr_read(CSR_STATUS, status);
    check(!status[1], $sformatf("%s: STATUS %h halted", what, status));
    block = u_mem.read_block(cpl_base, 64);
    check(block[511:0] == HOST_FILL[511:0], {what, ": completion ring written"});
  end

  // Back to a ring of usable sizes: the write was never executed
  csr_write(CSR_CTRL, 0);
  ring_init();
  host_expect_word(TBL_ACTION, 0, 1'b0, 0, SMALL_ACTION, '0,
                   "ring_size_below_two: action after the small rings");
  ring_submit(write);
  ring_wait_idle();
  host_expect_word(TBL_ACTION, 0, 1'b0, 0, SMALL_ACTION, 512'(record),
                   "ring_size_below_two: action written by a ring of 64 entries");
  push_random_keys(none, 200);
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// vis_write_stage_field: RULE_WR of the visibility word alone, whose stage
// field names no word
// ---------------------------------------------------------------------------
localparam int VIS_FIELD_BUCKET = 5;
localparam int VIS_FIELD_CASES = 4;

function automatic tb_desc gaps_rule_write(int tree, int stage, int bucket, bit write_a,
                                           bit write_b, bit gen, int vis, int id);
  tb_desc desc;
  desc = new();
  desc.opcode = OPC_RULE_WR;
  desc.tree = tree;
  desc.stage = stage;
  desc.index = bucket;
  desc.write_a = write_a;
  desc.write_b = write_b;
  desc.gen = gen;
  desc.vis = vis;
  desc.rule = random_rule(id, id % 8);
  return desc;
endfunction

// Every slot word of a case's bucket, then its visibility word of both
// generations
function automatic void gaps_vis_case_reads(int number, tb_desc slots[$],
                                            int trees[VIS_FIELD_CASES],
                                            int vis_next[VIS_FIELD_CASES],
                                            int vis_live[VIS_FIELD_CASES], ref tb_desc reads[$],
                                            ref bit [511:0] wants[$]);
  for (int s = 0; s < BUCKET_STAGES; s++) begin
    reads.push_back(gaps_read(TBL_SLOT, trees[number], 1'b0, s, VIS_FIELD_BUCKET + number, 0));
    wants.push_back(host_expected(slots[BUCKET_STAGES*number+s], TBL_SLOT));
  end
  reads.push_back(gaps_read(TBL_VIS, trees[number], 1'b1, 0, VIS_FIELD_BUCKET + number, 0));
  wants.push_back(512'(vis_next[number]));
  reads.push_back(gaps_read(TBL_VIS, trees[number], 1'b0, 0, VIS_FIELD_BUCKET + number, 0));
  wants.push_back(512'(vis_live[number]));
endfunction

task automatic test_vis_write_stage_field();
  tb_rule none[$];
  tb_desc slots[$];
  tb_desc reads[$];
  bit [511:0] wants[$];
  int stages[VIS_FIELD_CASES];
  int trees[VIS_FIELD_CASES];
  int vis_old[VIS_FIELD_CASES];
  int vis_live[VIS_FIELD_CASES];
  int vis_new[VIS_FIELD_CASES];
  int mask;
  int done;
  int k;
  tb_desc refused;

  start_up();
  csr_write(CSR_INT_STATUS, 32'h3f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  mask = (1 << BUCKET_STAGES) - 1;

  // Stage field at BUCKET_STAGES, at its largest value and at a legal stage,
  // then the refused write with both flags
  stages = '{BUCKET_STAGES, 31, BUCKET_STAGES - 1, BUCKET_STAGES};
  for (int i = 0; i < VIS_FIELD_CASES; i++) begin
    trees[i] = i % NUM_TREES;
    do begin
      vis_old[i]  = $urandom_range(mask);
      vis_live[i] = $urandom_range(mask);
      vis_new[i]  = $urandom_range(mask);
    end while (vis_old[i] == vis_live[i] || vis_new[i] == vis_old[i] ||
               vis_new[i] == vis_live[i]);
  end

  // Slot words in every stage, and visibility words of both generations.
  // Generation 0 is written while generation 1 is current, so C ends at 0.
  for (int i = 0; i < VIS_FIELD_CASES; i++)
  for (int s = 0; s < BUCKET_STAGES; s++)
  slots.push_back(gaps_rule_write(trees[i], s, VIS_FIELD_BUCKET + i, 1'b1, 1'b0, 1'b0, 0,
                                  3000 + 32 * i + s));
  ring_submit_list(slots);
  submit_commit();
  for (int i = 0; i < VIS_FIELD_CASES; i++)
    ring_submit(gaps_rule_write(trees[i], 0, VIS_FIELD_BUCKET + i, 1'b0, 1'b1, 1'b0, vis_live[i],
                                3200 + i));
  submit_commit();
  for (int i = 0; i < VIS_FIELD_CASES; i++)
    ring_submit(gaps_rule_write(trees[i], 0, VIS_FIELD_BUCKET + i, 1'b0, 1'b1, 1'b1, vis_old[i],
                                3300 + i));
  ring_wait_idle();
  host_gen_expect(1'b0, "vis_write_stage_field: after the set-up");

  // Visibility writes of N alone. Data A holds a slot word of its own, so a
  // write that reaches a slot shows in the readback.
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 50;
  push_random_keys(none, 400);
  done = cpl_log.size();
  for (int i = 0; i < VIS_FIELD_CASES - 1; i++)
    ring_submit(gaps_rule_write(trees[i], stages[i], VIS_FIELD_BUCKET + i, 1'b0, 1'b1, 1'b1,
                                vis_new[i], 3400 + i));
  ring_wait_idle();
  check(cpl_log.size() == done + VIS_FIELD_CASES - 1, $sformatf(
        "vis_write_stage_field: %0d completions for %0d visibility writes", cpl_log.size() - done,
        VIS_FIELD_CASES - 1));
  for (int i = 0; i < VIS_FIELD_CASES - 1 && done + i < cpl_log.size(); i++)
    check(int'(cpl_log[done+i][31:24]) == STS_OK, $sformatf(
          "vis_write_stage_field: stage field %0d, completion %h", stages[i], cpl_log[done+i]));

  for (int i = 0; i < VIS_FIELD_CASES - 1; i++)
    gaps_vis_case_reads(i, slots, trees, vis_new, vis_live, reads, wants);
  gaps_read_batch(reads, wants, "vis_write_stage_field");

  // A slot write at a stage past the last is refused and changes nothing
  k = cmd_prod;
  refused = gaps_rule_write(trees[VIS_FIELD_CASES-1], stages[VIS_FIELD_CASES-1],
                            VIS_FIELD_BUCKET + VIS_FIELD_CASES - 1, 1'b1, 1'b1, 1'b1,
                            vis_new[VIS_FIELD_CASES-1], 3400 + VIS_FIELD_CASES - 1);
  refused.expect_status = STS_RANGE;
  ring_submit(refused);
  ring_doorbell();
  host_expect_halt(STS_RANGE, trees[VIS_FIELD_CASES-1], k,
                   "vis_write_stage_field: slot write at the stage count");
  csr_expect(CSR_CMD_CONS, 32'hffff, k, "vis_write_stage_field: CMD_CONS after the refusal");
  host_wait_front_past(k);
  host_resume(1'b1, (k + 1) % cmd_size, "vis_write_stage_field");

  reads.delete();
  wants.delete();
  gaps_vis_case_reads(VIS_FIELD_CASES - 1, slots, trees, vis_old, vis_live, reads, wants);
  gaps_read_batch(reads, wants, "vis_write_stage_field: after the refusal");
  wait_drain();
endtask

function automatic bit gaps_test_known(string name);
  case (name)
    "ring_enable_pause", "read_under_interlock", "shared_write_flags", "reset_while_halted",
        "reset_one_cycle", "ring_size_below_two", "vis_write_stage_field":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

initial begin
  wait (started);
  if (selected == "ring_enable_pause") begin
    test_ring_enable_pause();
    $display("ring_enable_pause: %0d cycles", tb_env::cycle);
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "read_under_interlock") begin
    test_read_under_interlock();
    $display("read_under_interlock: %0d cycles", tb_env::cycle);
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "shared_write_flags") begin
    test_shared_write_flags();
    $display("shared_write_flags: %0d cycles", tb_env::cycle);
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "reset_while_halted") begin
    test_reset_while_halted($urandom_range(8, 2));
    $display("reset_while_halted: %0d cycles", tb_env::cycle);
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "reset_one_cycle") begin
    test_reset_while_halted(1);
    $display("reset_one_cycle: %0d cycles", tb_env::cycle);
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ring_size_below_two") begin
    test_ring_size_below_two();
    $display("ring_size_below_two: %0d cycles", tb_env::cycle);
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "vis_write_stage_field") begin
    test_vis_write_stage_field();
    $display("vis_write_stage_field: %0d cycles", tb_env::cycle);
    finish_test();
  end
end
