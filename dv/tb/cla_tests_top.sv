// Lookup, reset, rate and update tests, included by cla_tb

string typed_dir = "dv/tests/cases";

task automatic load_files(string rules_path, string desc_path, ref tb_rule rules[$],
                          ref tb_desc descs[$]);
  rules.delete();
  descs.delete();
  check(tb_text::read_rules(rules_path, rules), {"rule file ", rules_path});
  check(tb_text::read_descs(desc_path, descs), {"descriptor file ", desc_path});
  model.set_rules(rules);
  ring_submit_list(descs);
  ring_wait_idle();
endtask

task automatic wait_cycles(int cycles);
  repeat (cycles) @(posedge clk);
endtask

// ---------------------------------------------------------------------------
// four_rule: Table 1 of the endpoint-cutting paper, as a leaf root and as a
// one-level tree
// ---------------------------------------------------------------------------
task automatic test_four_rule();
  string variants[2] = '{"four_rule", "four_rule_tree"};
  foreach (variants[v]) begin
    tb_rule rules[$];
    tb_desc descs[$];
    key_item_t keys[$];
    start_up();
    load_files({typed_dir, "/four_rule.rules"}, {typed_dir, "/", variants[v], ".desc"}, rules,
               descs);
    read_case_keys(typed_dir, "four_rule", keys);
    check(keys.size() == 3, $sformatf("four_rule.keys holds %0d keys", keys.size()));
    for (int round = 0; round < 4; round++) push_keys(keys);
    wait_drain();
    $display("four_rule: variant %s done, %0d results", variants[v], sb.results);
  end
endtask

// ---------------------------------------------------------------------------
// Reset
// ---------------------------------------------------------------------------
task automatic test_first_key_after_reset();
  tb_rule none[$];
  tb_rule rules[$];
  tb_desc descs[$];
  key_item_t keys[$];
  bit [31:0] status;
  longint accepted;

  // A key offered from the first cycle waits for the memory clear
  apply_reset();
  u_parser.push(random_key(none, 0, 1'b0));
  csr_read(CSR_STATUS, status);
  check(!status[0], "STATUS.CLEAR_DONE set right after reset");
  while (u_parser.sent == 0 && tb_env::cycle < reset_release_cycle + 4 * CLEAR_CYCLES)
    @(posedge clk);
  accepted = u_parser.last_accept_cycle;
  check(u_parser.sent > 0, "first key never accepted");
  check(accepted - reset_release_cycle >= CLEAR_CYCLES, $sformatf(
        "first key accepted %0d cycles after reset, before the memory clear",
        accepted - reset_release_cycle
        ));
  wait_drain();
  csr_expect(CSR_STATUS, 32'h1, 32'h1, "CLEAR_DONE after the clear");
  csr_expect(CSR_INT_STATUS, 32'h20, 32'h20, "INT_STATUS.CLEAR_DONE");

  // The first key after a COMMIT uses the new table
  ring_init();
  set_fail_action(64'hfa11_0000_0000_0001);
  load_files({typed_dir, "/four_rule.rules"}, {typed_dir, "/four_rule.desc"}, rules, descs);
  read_case_keys(typed_dir, "four_rule", keys);
  push_keys(keys);
  wait_drain();
endtask

task automatic test_reset_mid_traffic();
  tb_rule rules[$];
  tb_desc descs[$];
  bit [31:0] data;
  bit [1:0] resp;
  longint results_at_reset;

  // Reset with keys in the pipeline and results held in the FIFO
  start_up();
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  u_consumer.mode = u_consumer.READY_STALLS;
  push_random_keys(rules, 4000);
  wait_cycles($urandom_range(1500, 300));
  u_consumer.hold = 1'b1;
  wait_cycles(LATENCY + 20);
  apply_reset($urandom_range(20, 2));
  results_at_reset = sb.results;
  u_csr.read(CSR_ID, data, resp);
  check(resp == 0 && data == BLOCK_ID, $sformatf("ID read after reset: %h resp %0d", data, resp));
  u_consumer.hold = 1'b0;
  wait_clear_done();
  check(sb.results == results_at_reset, "a result from before the reset appeared");
  ring_init();
  set_fail_action(64'hfa11_0000_0000_0002);
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  push_random_keys(rules, 3000);
  wait_drain();

  // Reset with descriptors in flight and traffic running
  u_consumer.mode = u_consumer.READY_RANDOM;
  push_random_keys(rules, 3000);
  // Generation 1 is current, so the same table goes to generation 0 to be
  // legal; the shared words it rewrites hold the same content.
  model.set_rules(rules);
  foreach (descs[i]) begin
    if (descs[i].opcode != OPC_COMMIT) begin
      tb_desc other;
      other = descs[i].copy();
      other.gen = 1'b0;
      ring_submit(other);
    end
  end
  ring_doorbell();
  wait_cycles($urandom_range(300, 20));
  apply_reset(4);
  wait_clear_done();
  ring_init();
  set_fail_action(64'hfa11_0000_0000_0003);
  u_consumer.mode = u_consumer.READY_ALWAYS;
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  push_random_keys(rules, 2000);
  wait_drain();
endtask

task automatic test_csr_first_cycle();
  bit [31:0] data;
  bit [1:0] resp;
  longint start;

  // Read in the first cycle after reset
  apply_reset();
  start = tb_env::cycle;
  u_csr.read(CSR_ID, data, resp);
  check(resp == 0 && data == BLOCK_ID, $sformatf("first-cycle ID read: %h resp %0d", data, resp));
  check(tb_env::cycle - start <= 8, $sformatf(
        "first-cycle read took %0d cycles", tb_env::cycle - start));

  // Write in the first cycle after reset
  apply_reset(3);
  u_csr.write(CSR_INT_ENABLE, 32'h3f, resp);
  check(resp == 0, $sformatf("first-cycle write answered %0d", resp));
  csr_expect(CSR_INT_ENABLE, 32'h3f, 32'h3f, "INT_ENABLE after a first-cycle write");

  // Reset values
  apply_reset();
  begin
    bit [11:0] addrs [$];
    bit [31:0] masks [$];
    bit [31:0] values[$];
    addrs = '{
        CSR_CTRL,
        CSR_STATUS,
        CSR_UPD_SHARE,
        CSR_DEFAULT_ACTION,
        CSR_FAIL_ACTION_LO,
        CSR_FAIL_ACTION_HI,
        CSR_GEN,
        CSR_LIVE0,
        CSR_LIVE1,
        CSR_ERR_LOG_STATUS,
        CSR_ECC_INJECT
    };
    masks = '{'1, 32'h0000_ff03, 32'hffff, '1, '1, '1, '1, '1, '1, '1, '1};
    values = '{0, 0, 32, 0, 0, 0, 0, 0, 0, 0, 0};
    for (int p = 0; p < NUM_PROFILE_REGS; p++)
    for (int f = 0; f < NUM_FIELDS; f++) begin
      addrs.push_back(CSR_PROFILE + 12'(32 * p + 4 * f));
      masks.push_back(32'h00ff_01ff);
      values.push_back({8'd0, 8'(field_width(f)), 7'd0, 9'(key_offset(f))});
    end
    foreach (addrs[i]) csr_expect(addrs[i], masks[i], values[i], "reset value");
  end
  check_build_registers();

  // Unmapped addresses, read-only registers and byte strobes
  u_csr.read(12'h200, data, resp);
  check(resp == 2'b10, $sformatf("unmapped read answered %0d", resp));
  u_csr.write(12'h200, 32'h1234, resp);
  check(resp == 2'b10, $sformatf("unmapped write answered %0d", resp));
  u_csr.write(CSR_ID, 32'h0, resp);
  check(resp == 2'b00, $sformatf("write to ID answered %0d", resp));
  csr_expect(CSR_ID, '1, BLOCK_ID, "ID after a write");
  u_csr.write_strb(CSR_UPD_SHARE, 32'h0000_1234, 4'b0001, resp);
  check(resp == 2'b00, "strobed write refused");
  csr_expect(CSR_UPD_SHARE, 32'hffff, 16'h0034, "UPD_SHARE after a one-byte write");

  wait_clear_done();
  csr_expect(CSR_INT_STATUS, 32'h20, 32'h20, "INT_STATUS.CLEAR_DONE");
  csr_write(CSR_INT_STATUS, 32'h20);
  csr_expect(CSR_INT_STATUS, 32'h20, 32'h0, "INT_STATUS.CLEAR_DONE after W1C");
endtask

// ---------------------------------------------------------------------------
// Flow control and rate
// ---------------------------------------------------------------------------
task automatic test_backpressure();
  tb_rule rules[$];
  tb_desc descs[$];
  start_up();
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  u_consumer.mode = u_consumer.READY_STALLS;
  u_consumer.ready_pct = 60;
  push_random_keys(rules, 20000);
  wait_drain();

  // One very long stall with keys waiting
  u_consumer.mode = u_consumer.READY_RANDOM;
  push_random_keys(rules, 3000);
  wait_cycles(500);
  u_consumer.hold = 1'b1;
  wait_cycles(5000);
  u_consumer.hold = 1'b0;
  wait_drain();
  check(sb.results == sb.keys, $sformatf("%0d keys, %0d results", sb.keys, sb.results));
  csr_expect(CSR_LIVE0, '1, 0, "LIVE0 after drain");
  csr_expect(CSR_LIVE1, '1, 0, "LIVE1 after drain");
endtask

task automatic rate_run(tb_rule rules[$], int count, output longint stalls, output longint bubbles);
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  u_parser.enabled = 1'b0;
  push_random_keys(rules, count);
  rate_stalls  = 0;
  rate_bubbles = 0;
  rate_results = 0;
  rate_target  = count;
  @(posedge clk);
  rate_on = 1'b1;
  u_parser.enabled = 1'b1;
  wait_drain(longint'(count) * 2 + 100000);
  rate_on = 1'b0;
  check(rate_results == count, $sformatf("%0d of %0d results in the rate run", rate_results, count
        ));
  stalls  = rate_stalls;
  bubbles = rate_bubbles;
endtask

task automatic test_throughput_200k();
  tb_rule rules[$];
  tb_desc descs[$];
  longint stalls;
  longint bubbles;
  int count;
  if (!$value$plusargs("KEYS=%d", count)) count = 200000;
  start_up();
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  rate_run(rules, count, stalls, bubbles);
  $display("MEASURE stalls_200k %0d", stalls);
  $display("MEASURE bubbles_200k %0d", bubbles);
  check(stalls == 0, $sformatf("%0d input stalls with keys on every cycle", stalls));
  check(bubbles == 0, $sformatf("%0d result bubbles with the consumer ready", bubbles));
endtask

task automatic test_latency();
  tb_rule rules[$];
  tb_desc descs[$];
  start_up();
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  sb.latency_on   = 1'b1;
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode   = u_parser.MODE_RANDOM;
  push_random_keys(rules, 3000);
  wait_drain();
  u_parser.mode = u_parser.MODE_BURST;
  push_random_keys(rules, 3000);
  wait_drain();
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  push_random_keys(rules, 3000);
  wait_drain();
  sb.latency_on = 1'b0;
  $display("MEASURE latency %0d", sb.latency_max);
  check(sb.latency_count == 9000, $sformatf("%0d latencies measured", sb.latency_count));
  check(sb.latency_min == sb.latency_max, $sformatf(
        "latency varies from %0d to %0d", sb.latency_min, sb.latency_max));
  check(sb.latency_max == LATENCY, $sformatf(
        "latency %0d, the specification gives %0d", sb.latency_max, LATENCY));
endtask

// ---------------------------------------------------------------------------
// Design review findings
// ---------------------------------------------------------------------------

// Only the per-generation words of a table, tagged gen
function automatic void per_gen_copy(tb_desc descs[$], bit gen, ref tb_desc out[$]);
  foreach (descs[i]) begin
    tb_desc copy;
    if (!descs[i].write_b || descs[i].opcode == OPC_LEAF_WR || descs[i].opcode == OPC_ACT_WR)
      continue;
    copy = descs[i].copy();
    copy.gen = gen;
    copy.write_a = 1'b0;
    out.push_back(copy);
  end
endfunction

// A copy of a table whose per-generation words send generation gen to a
// shadow set of leaves and buckets holding the same rules under new ids
function automatic void shadow_copy(tb_desc descs[$], bit gen, int leaf_shift, int bucket_shift,
                                    int id_shift, ref tb_desc out[$]);
  foreach (descs[i]) begin
    tb_desc copy;
    copy = descs[i].copy();
    copy.gen = gen;
    case (copy.opcode)
      OPC_NODE_WR: begin
        if (!copy.write_b) continue;
        copy.write_a = 1'b0;
        copy.leaf_base += leaf_shift;
      end
      OPC_LEAF_WR: begin
        copy.index += leaf_shift;
        copy.bucket += bucket_shift;
      end
      OPC_RULE_WR: begin
        copy.index += bucket_shift;
        if (copy.rule != null && copy.rule.valid) copy.rule.id += id_shift;
      end
      OPC_ROOT_WR: begin
        if (copy.root_is_leaf) copy.root_index += leaf_shift;
      end
      default: continue;
    endcase
    out.push_back(copy);
  end
endfunction

task automatic test_finding1_base_write();
  tb_rule rules[$];
  tb_rule shadow_rules[$];
  tb_desc descs[$];
  tb_desc gen0[$];
  tb_desc shadow[$];
  tb_desc commit;
  tb_rule both[$];
  int bucket_shift;

  // Generation 1, then the same table in generation 0 and C back to 0
  start_up();
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  per_gen_copy(descs, 1'b0, gen0);
  commit = new();
  commit.opcode = OPC_COMMIT;
  gen0.push_back(commit);
  ring_submit_list(gen0);
  ring_wait_idle();

  foreach (rules[i]) begin
    tb_rule copy;
    copy = rules[i].copy();
    copy.id += 1000;
    shadow_rules.push_back(copy);
    both.push_back(rules[i]);
    both.push_back(copy);
  end

  // Base words of generation 1 on every node while generation-0 keys flow
  u_parser.mode = u_parser.MODE_PATTERN;
  u_consumer.mode = u_consumer.READY_RANDOM;
  u_consumer.ready_pct = 85;
  push_random_keys(both, 8000);
  wait_cycles(400);
  // The copy's buckets sit past every bucket of the live table, which takes
  // more than two buckets on builds of few stages
  bucket_shift = 2;
  foreach (descs[i]) begin
    if (descs[i].opcode == OPC_LEAF_WR && int'(descs[i].bucket) + 1 > bucket_shift)
      bucket_shift = int'(descs[i].bucket) + 1;
    if (descs[i].opcode == OPC_RULE_WR && int'(descs[i].index) + 1 > bucket_shift)
      bucket_shift = int'(descs[i].index) + 1;
  end
  shadow_copy(descs, 1'b1, 256, bucket_shift, 1000, shadow);
  ring_submit_list(shadow);
  ring_wait_idle();
  wait_cycles(2000);

  // Then generation 1 goes live with the shadow rules
  model.set_rules(shadow_rules);
  ring_submit(commit);
  ring_doorbell();
  ring_wait_idle();
  push_random_keys(both, 2000);
  wait_drain();
  check(sb.last_epoch == 3, $sformatf("last result in epoch %0d, expected 3", sb.last_epoch));
endtask

// Flat forests alternate between two regions of every table. Actions of
// region r sit at 16 + 16 * r.
task automatic flat_load(int region, bit gen, ref tb_rule rules[$]);
  tb_desc descs[$];
  flat_forest(region, gen, $urandom_range(NUM_TREES * BUCKET_STAGES, 1), 16 + 16 * region,
              1 + 4000 * region + 8000 * $urandom_range(3), rules, descs);
  model.set_rules(rules);
  foreach (descs[i]) ring_submit(descs[i]);
endtask

task automatic submit_commit();
  tb_desc commit;
  commit = new();
  commit.opcode = OPC_COMMIT;
  ring_submit(commit);
endtask

task automatic rewrite_actions(int region);
  for (int a = 0; a < 8; a++) begin
    tb_desc act;
    act = new();
    act.opcode = OPC_ACT_WR;
    act.index = 16 + 16 * region + a;
    act.write_a = 1'b1;
    act.act_rec = {$urandom, $urandom};
    ring_submit(act);
  end
endtask

task automatic test_finding2_commit_backpressure();
  tb_rule live_rules[$];
  tb_rule next_rules[$];
  tb_rule both[$];
  int live;
  bit gen_now;

  start_up();
  flat_load(0, 1'b1, live_rules);
  submit_commit();
  ring_wait_idle();
  live = 0;
  gen_now = 1'b1;

  for (int round = 0; round < 6; round++) begin
    flat_load(1 - live, !gen_now, next_rules);
    ring_doorbell();
    ring_wait_idle();
    both = live_rules;
    foreach (next_rules[i]) both.push_back(next_rules[i]);
    u_consumer.mode = u_consumer.READY_RANDOM;
    u_consumer.ready_pct = 40;
    push_random_keys(both, 4000);
    wait_cycles(600);

    // Old results held in the FIFO (odd rounds) or in flight (even rounds)
    if (round % 2 == 1) begin
      u_consumer.hold = 1'b1;
      wait_cycles(300);
    end
    model.set_rules(next_rules);
    submit_commit();
    rewrite_actions(live);
    ring_doorbell();
    if (round % 2 == 1) begin
      wait_cycles(1500);
      u_consumer.hold = 1'b0;
    end
    ring_wait_idle();
    wait_drain();
    live = 1 - live;
    gen_now = !gen_now;
    live_rules = next_rules;
  end
endtask

task automatic test_finding7_fifo();
  tb_rule rules[$];
  tb_desc descs[$];
  longint stalls;
  longint bubbles;
  start_up();
  check_build_registers();
  $display("finding7: latency %0d, FIFO depth %0d", LATENCY, FIFO_DEPTH);
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  rate_run(rules, 30000, stalls, bubbles);
  check(stalls == 0, $sformatf("%0d input stalls with the consumer ready", stalls));
  check(bubbles == 0, $sformatf("%0d result bubbles with the consumer ready", bubbles));
endtask

task automatic test_finding12_back_to_back_commit();
  tb_rule live_rules[$];
  tb_rule next_rules[$];
  tb_rule both[$];
  int live;
  bit gen_now;
  int doubles;

  start_up();
  flat_load(0, 1'b1, live_rules);
  submit_commit();
  ring_wait_idle();
  live = 0;
  gen_now = 1'b1;
  doubles = 0;
  u_parser.mode = u_parser.MODE_PATTERN;
  u_consumer.mode = u_consumer.READY_RANDOM;
  u_consumer.ready_pct = 90;

  for (int round = 0; round < 10; round++) begin
    bit twice;
    bit quiet;
    twice = round % 3 != 2;
    quiet = round % 2 == 0;
    both  = live_rules;
    flat_load(1 - live, !gen_now, next_rules);
    foreach (next_rules[i]) both.push_back(next_rules[i]);
    ring_doorbell();
    ring_wait_idle();
    push_random_keys(both, 3000);
    wait_cycles(500);

    // With the parser held, no key can fall between the two COMMITs
    if (quiet) u_parser.enabled = 1'b0;
    submit_commit();
    if (twice) begin
      model.set_rules(live_rules);
      submit_commit();
      doubles++;
    end
    ring_doorbell();
    ring_wait_idle();
    u_parser.enabled = 1'b1;
    wait_drain();
    if (!twice) begin
      live = 1 - live;
      gen_now = !gen_now;
      live_rules = next_rules;
    end
  end
  check(doubles > 0, "no back-to-back COMMIT was sent");
endtask

// ---------------------------------------------------------------------------
// finding11: malformed tables and uncorrectable words
// ---------------------------------------------------------------------------

typedef struct {
  string name;
  string lines[$];
  int inject;
  int region;  // 0 every key, 1 keys with DP above 1000, 2 none
  int code;
  int alt_code;
} malformed_t;

function automatic malformed_t malformed(string name, string lines[$], int inject = 0,
                                         int region = 0, int code = LOGC_LOOKUP_BAD,
                                         int alt_code = LOGC_LOOKUP_BAD);
  malformed_t item;
  item.name = name;
  item.lines = lines;
  item.inject = inject;
  item.region = region;
  item.code = code;
  item.alt_code = alt_code;
  return item;
endfunction

// Loads one broken table in generation 1 (after a reset), sends keys, and
// checks results, the error log and the counters
task automatic malformed_case(malformed_t item);
  tb_rule rules[$];
  tb_rule four[$];
  key_item_t keys[$];
  int errors_expected;
  bit [31:0] log_status;
  bit [31:0] low;
  bit [31:0] high;
  bit [31:0] count;

  string name;
  name = item.name;
  start_up();
  csr_write(CSR_DEFAULT_ACTION, 3);
  model.default_action = 3;
  if (item.region != 2) begin
    tb_rule region;
    region = new();
    if (item.region == 1)
      for (int f = 0; f < NUM_FIELDS; f++) if (field_name(f) == "DP") region.op_a[f] = 1001;
    model.pending_errors.push_back(region);
  end
  if (item.inject != 0) arm_inject(item.inject);
  check(tb_text::read_rules({typed_dir, "/four_rule.rules"}, four), "four_rule.rules");
  foreach (item.lines[i]) begin
    if (item.lines[i] == "four_rule") begin
      model.set_rules(four);
      rules = four;
    end else begin
      submit_text(item.lines[i]);
    end
  end
  submit_text("ACT_WR index=3 rec=0x0000000000000d3f");
  submit_text("COMMIT");
  ring_wait_idle();
  csr_expect(CSR_ECC_INJECT, 32'h3, 0, {name, ": ECC_INJECT back to 0"});

  // Keys: random, inside the rules, and the paper's packets
  for (int i = 0; i < 10; i++) keys.push_back(random_key(rules, 0, rules.size() > 0 && i % 2 == 0));
  read_case_keys(typed_dir, "four_rule", keys);
  errors_expected = 0;
  foreach (keys[i]) begin
    int rule_id;
    result_bits_t word;
    keys[i].expect_rule = -2;
    word = model.lookup(keys[i].hdr, keys[i].tuser, model.current_epoch(), rule_id);
    if (word[1]) errors_expected++;
  end
  push_keys(keys);
  wait_drain();
  check(errors_expected > 0, {name, ": no key reaches the broken word"});

  // One log entry per failed lookup, up to the log's 16 entries
  csr_read(CSR_ERR_LOG_STATUS, log_status);
  check(int'(log_status[4:0]) == (errors_expected > 16 ? 16 : errors_expected), $sformatf(
        "%s: log holds %0d entries, %0d lookups failed", name, log_status[4:0], errors_expected));
  for (int i = 0; i < int'(log_status[4:0]); i++) begin
    csr_read(CSR_ERR_LOG_LO, low);
    csr_read(CSR_ERR_LOG_HI, high);
    check(int'(low[7:0]) == item.code || int'(low[7:0]) == item.alt_code, $sformatf(
          "%s: log entry code %02h, expected %02h", name, low[7:0], item.code));
    check(low[11:8] == 0, $sformatf("%s: log entry names tree %0d", name, low[11:8]));
  end
  csr_read(CSR_ECC_UNCORR_CNT, count);
  check(int'(count) == errors_expected, $sformatf(
        "%s: ECC_UNCORR_CNT %0d, expected %0d", name, count, errors_expected));
  csr_expect(CSR_INT_STATUS, 32'h8, 32'h8, {name, ": INT_STATUS.ECC_UNCORR"});
  $display("finding11: case %s, %0d error results", name, errors_expected);
endtask

task automatic test_finding11_malformed();
  malformed_t cases[$];
  string lines[$];
  int depth3;
  depth3 = spec_level_depth(NODE_STAGES, 3);

  cases.push_back(malformed(
                  "root_level", '{$sformatf("ROOT_WR tree=0 root=%0d:0 gen=1", NODE_STAGES)}));
  cases.push_back(malformed("root_index", '{"ROOT_WR tree=0 root=0:4 gen=1"}));
  cases.push_back(malformed(
                  "zero_cuts",
                  '{
                      "NODE_WR tree=0 level=0 index=0 child=L,L lbase=0 gen=1",
                      "ROOT_WR tree=0 root=0:0 gen=1"
                  }
                  ));
  cases.push_back(malformed(
                  "field_id",
                  '{
                      "NODE_WR tree=0 level=0 index=0 cut=7:0x10 child=L,L lbase=0 gen=1",
                      "ROOT_WR tree=0 root=0:0 gen=1"
                  }
                  ));
  cases.push_back(malformed(
                  "reserved_child",
                  '{
                      "NODE_WR tree=0 level=0 index=0 cut=DP:1000 child=X,X lbase=0 gen=1",
                      "ROOT_WR tree=0 root=0:0 gen=1"
                  }
                  ));
  cases.push_back(malformed(
                  "last_level_internal",
                  '{
                      $sformatf(
                          "NODE_WR tree=0 level=%0d index=0 cut=DP:1000 child=I,I nbase=%0d:0 gen=1",
                          NODE_STAGES
                          - 1,
                          NODE_STAGES
                          - 1
                      ),
                      $sformatf("ROOT_WR tree=0 root=%0d:0 gen=1", NODE_STAGES - 1)
                  }
                  ));
  cases.push_back(malformed(
                  "child_level_not_below",
                  '{
                      "NODE_WR tree=0 level=3 index=0 cut=DP:1000 child=I,I nbase=3:1 gen=1",
                      "ROOT_WR tree=0 root=3:0 gen=1"
                  }
                  ));
  cases.push_back(malformed(
                  "child_level_beyond",
                  '{
                      $sformatf(
                          "NODE_WR tree=0 level=0 index=0 cut=DP:1000 child=I,I nbase=%0d:0 gen=1",
                          NODE_STAGES
                      ),
                      "ROOT_WR tree=0 root=0:0 gen=1"
                  }
                  ));
  cases.push_back(malformed(
                  "child_index",
                  '{
                      $sformatf(
                          "NODE_WR tree=0 level=0 index=0 cut=DP:1000 child=I,I nbase=3:%0d gen=1",
                          depth3
                      ),
                      "ROOT_WR tree=0 root=0:0 gen=1"
                  }
                  ));
  cases.push_back(malformed(
                  "leaf_index",
                  '{
                      $sformatf(
                          "NODE_WR tree=0 level=0 index=0 cut=DP:1000 child=L,L lbase=%0d gen=1",
                          LEAF_COUNT - 1
                      ),
                      "ROOT_WR tree=0 root=0:0 gen=1"
                  },
                  0,
                  1
                  ));
  cases.push_back(malformed(
                  "bucket_index",
                  '{
                      $sformatf("LEAF_WR tree=0 index=0 bucket=%0d mask=0xffff", BUCKETS),
                      "ROOT_WR tree=0 root=leaf:0 gen=1"
                  }
                  ));

  // Uncorrectable words written with ECC_INJECT = 2
  cases.push_back(malformed(
                  "ecc_node",
                  '{
                      "NODE_WR tree=0 level=0 index=0 cut=DP:1000 child=L,L",
                      "NODE_WR tree=0 level=0 index=0 lbase=0 gen=1",
                      "LEAF_WR tree=0 index=0 bucket=0 mask=0x0",
                      "LEAF_WR tree=0 index=1 bucket=0 mask=0x0",
                      "ROOT_WR tree=0 root=0:0 gen=1"
                  },
                  2,
                  0,
                  LOGC_LOOKUP_ECC,
                  LOGC_LOOKUP_ECC
                  ));
  cases.push_back(malformed(
                  "ecc_slot",
                  '{
                      "RULE_WR tree=0 stage=0 bucket=0 id=1 prio=1 act=3",
                      "RULE_WR tree=0 stage=1 bucket=0 valid=0 vis=0x3 gen=1",
                      "LEAF_WR tree=0 index=0 bucket=0 mask=0x3",
                      "ROOT_WR tree=0 root=leaf:0 gen=1"
                  },
                  2,
                  0,
                  LOGC_LOOKUP_ECC,
                  LOGC_LOOKUP_ECC
                  ));

  // The DENY record is uncorrectable, so R1 and R2 fail closed
  lines.delete();
  lines.push_back("ACT_WR index=1 rec=0x00000000000000d1 name=DENY");
  lines.push_back("ACT_WR index=2 rec=0x00000000000000a2 name=PERMIT");
  lines.push_back("four_rule");
  begin
    tb_desc descs[$];
    check(tb_text::read_descs({typed_dir, "/four_rule.desc"}, descs), "four_rule.desc");
    foreach (descs[i])
    if (descs[i].opcode != OPC_ACT_WR && descs[i].opcode != OPC_COMMIT)
      lines.push_back(descs[i].text);
  end
  cases.push_back(malformed("ecc_action", lines, 2, 2, LOGC_LOOKUP_ECC, LOGC_ACTION_ECC));

  foreach (cases[i]) malformed_case(cases[i]);
endtask

// ---------------------------------------------------------------------------
// Random lookups and key profiles
// ---------------------------------------------------------------------------
task automatic test_random_lookup();
  tb_rule rules[$];
  tb_desc descs[$];
  string name;
  string dir;
  int count;
  if (!$value$plusargs("KEYS=%d", count)) count = 20000;
  if ($value$plusargs("CASE=%s", name)) dir = case_dir;
  else begin
    name = "twelve_rule";
    dir  = typed_dir;
  end
  start_up();
  csr_write(CSR_DEFAULT_ACTION, 5);
  model.default_action = 5;
  load_files({dir, "/", name, ".rules"}, {dir, "/", name, ".desc"}, rules, descs);
  $display("random_lookup: case %s from %s, %0d rules", name, dir, rules.size());
  check(rules.size() > 0, "the case has no rules");
  u_parser.mode = u_parser.MODE_BURST;
  u_consumer.mode = u_consumer.READY_RANDOM;
  u_consumer.ready_pct = 85;
  if (dir == typed_dir) begin
    key_item_t keys[$];
    read_case_keys(typed_dir, name, keys);
    push_keys(keys);
  end
  push_random_keys(rules, count);
  wait_drain();
endtask

task automatic program_profile(int profile, int offsets[MAX_FIELDS], int widths[MAX_FIELDS]);
  for (int f = 0; f < MAX_FIELDS; f++) begin
    bit [31:0] value;
    value = {8'd0, 8'(widths[f]), 7'd0, 9'(offsets[f])};
    csr_write(CSR_PROFILE + 12'(32 * profile + 4 * f), value);
    csr_expect(CSR_PROFILE + 12'(32 * profile + 4 * f), 32'h00ff_01ff, value, $sformatf(
               "PROFILE[%0d][%0d]", profile, f));
    if (f < NUM_FIELDS) begin
      model.prof_offset[profile][f] = offsets[f];
      model.prof_width[profile][f]  = widths[f];
    end
  end
endtask

task automatic test_key_profiles();
  tb_rule rules[$];
  tb_desc descs[$];
  start_up();
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  for (int p = 1; p < NUM_PROFILE_REGS; p++) begin
    int offsets[MAX_FIELDS];
    int widths [MAX_FIELDS];
    int next;
    next = 0;
    for (int f = 0; f < MAX_FIELDS; f++) begin
      offsets[f] = 0;
      widths[f]  = 0;
    end
    case (p)
      1: begin  // fields in reverse order
        for (int f = NUM_FIELDS - 1; f >= 0; f--) begin
          offsets[f] = next;
          widths[f]  = field_width(f);
          next += field_width(f);
        end
      end
      2: begin  // identity moved up by 200 bits
        for (int f = 0; f < NUM_FIELDS; f++) begin
          offsets[f] = key_offset(f) + 200;
          widths[f]  = field_width(f);
        end
      end
      3: begin  // narrow fields, one empty, one too wide
        for (int f = 0; f < NUM_FIELDS; f++) begin
          offsets[f] = 40 * f + 7;
          widths[f]  = (f == 0) ? 0 : (f == 1) ? field_width(f) + 9 : field_width(f) / 2 + 1;
        end
      end
      4: begin  // the last field runs past bit 511
        for (int f = 0; f < NUM_FIELDS; f++) begin
          offsets[f] = 512 - key_offset(NUM_FIELDS) + key_offset(f) + (f == NUM_FIELDS - 1 ? 4 : 0);
          widths[f] = field_width(f);
        end
      end
      default: begin  // random places, overlaps allowed
        for (int f = 0; f < MAX_FIELDS; f++) begin
          offsets[f] = $urandom_range(511);
          widths[f]  = $urandom_range(f < NUM_FIELDS ? field_width(f) : 40);
        end
      end
    endcase
    program_profile(p, offsets, widths);
  end
  wait_cycles(4);
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 80;
  u_consumer.mode = u_consumer.READY_RANDOM;
  push_random_keys(rules, 16000, 50, 1'b1);
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// Builder update case: three builds in alternate regions under traffic
// ---------------------------------------------------------------------------
// The case holds <case>.desc with one COMMIT per build and <case>.e<N>.rules,
// the rule set that the (N+1)-th COMMIT makes current. Keys run through every
// build and every switch.
task automatic test_builder_update();
  tb_desc descs[$];
  tb_rule epoch_rules[$][$];
  tb_rule all_rules[$];
  string name;
  int epochs;
  int commits;
  if (!$value$plusargs("CASE=%s", name)) name = "update";
  start_up();
  epochs = 0;
  forever begin
    tb_rule rules[$];
    string path;
    int fd;
    path = {case_dir, "/", name, ".e", $sformatf("%0d", epochs), ".rules"};
    fd = $fopen(path, "r");
    if (fd == 0) break;
    $fclose(fd);
    check(tb_text::read_rules(path, rules), {"rule file ", path});
    epoch_rules.push_back(rules);
    foreach (rules[i]) all_rules.push_back(rules[i]);
    epochs++;
  end
  check(epochs >= 2, $sformatf("update case %s has %0d epochs", name, epochs));
  check(tb_text::read_descs({case_dir, "/", name, ".desc"}, descs), "update descriptors");
  $display("builder_update: case %s, %0d epochs, %0d descriptors", name, epochs, descs.size());

  u_parser.mode = u_parser.MODE_PATTERN;
  u_consumer.mode = u_consumer.READY_RANDOM;
  u_consumer.ready_pct = 90;
  push_random_keys(all_rules, 4000);
  commits = 0;
  if (epochs > 0) model.set_rules(epoch_rules[0]);
  foreach (descs[i]) begin
    ring_submit(descs[i]);
    if (descs[i].opcode == OPC_COMMIT) begin
      commits++;
      ring_doorbell();
      push_random_keys(all_rules, 2000);
      if (commits < epochs) model.set_rules(epoch_rules[commits]);
    end
  end
  ring_wait_idle();
  push_random_keys(all_rules, 4000);
  wait_drain();
  check(commits == epochs, $sformatf("%0d COMMITs for %0d epochs", commits, epochs));
endtask

// ---------------------------------------------------------------------------
// scrub_host_race: host rewrites of words that the scrubber is about to
// correct, sorted by the order in which they met
// ---------------------------------------------------------------------------
// Every target word holds a single-bit error. A scrub that reads it before
// the host write lands logs SCRUB_CORR for it and writes the old word back,
// which the host write must then replace. A scrub that comes after the host
// write finds a clean word and logs nothing. +RACE_TABLE picks the unit:
// action words (default) or slot words of tree 0 stage 0, both near the start
// of their walk. Every key reads bucket 0 of that stage through a leaf root
// and one of two actions far above the targets (0x1f00 and 0x1f01 of 8K), so
// that the scrubber finds a free cycle of either memory only in a key gap.
localparam int RACE_FIRST = 40;
localparam int RACE_STEP = 8;
localparam int RACE_DELAY_MAX = 240;
localparam int RACE_MISS_ACTION = ACTION_COUNT - 256;
localparam int RACE_HIT_ACTION = ACTION_COUNT - 255;
localparam int RACE_WALK_LIMIT = 50000;

bit race_feeding;
bit [63:0] race_log[$];
int race_targets;
int race_trace;
int race_code = TBL_ACTION;
int race_first;
int race_step;

function automatic int race_word(int target);
  return race_first + race_step * target;
endfunction

// Old and new contents differ in every line kind
function automatic string race_line(int target, bit fresh);
  case (race_code)
    TBL_SLOT:
    return $sformatf(
        "RULE_WR tree=0 stage=0 bucket=%0d id=%0d prio=%0d DP=%0d act=%0d",
        race_word(target),
        (fresh ? 2000 : 1000) + target,
        $urandom_range(40, 1),
        $urandom_range(65535),
        $urandom_range(ACTION_COUNT - 1)
    );
    default:
    return $sformatf("ACT_WR index=%0d rec=0x%08h%08h", race_word(target), $urandom,
                     fresh ? 32'h0000_0000 : 32'hffff_ffff);
  endcase
endfunction

task automatic race_feed(tb_rule rules[$]);
  while (race_feeding) begin
    if (u_parser.pending() < 2000) push_random_keys(rules, 1000, 5);
    repeat (200) @(posedge clk);
  end
endtask

task automatic race_log_pull();
  bit [31:0] status;
  bit [31:0] low;
  bit [31:0] high;
  csr_read(CSR_ERR_LOG_STATUS, status);
  check(!status[31], "scrub_host_race: error log overflow");
  for (int i = 0; i < int'(status[4:0]); i++) begin
    csr_read(CSR_ERR_LOG_LO, low);
    csr_read(CSR_ERR_LOG_HI, high);
    race_log.push_back({high, low});
  end
endtask

// SCRUB_POS shows the target walk only in its turn, so the last word seen
// there is kept. Its tree and stage fields are not defined for actions.
task automatic race_poll(inout int last);
  bit [31:0] position;
  @(posedge clk);
  csr_read(CSR_SCRUB_POS, position);
  if (race_trace > 0) begin
    race_trace--;
    $display("scrub_host_race: cycle %0d SCRUB_POS %08h", tb_env::cycle, position);
  end
  if (int'(position[31:28]) == race_code && int'(position[15:0]) > last &&
      (race_code == TBL_ACTION || (position[27:24] == 0 && position[20:16] == 0)))
    last = int'(position[15:0]);
endtask

task automatic test_scrub_host_race();
  string table_name;
  tb_rule rules[$];
  tb_rule rule;
  string old_line[];
  string new_line[];
  int offset[];
  int entries[];
  int order_count[2];
  int near_count[2];
  int last;
  bit [31:0] value;
  bit [511:0] data;
  bit [511:0] expected;
  int limit;
  longint start;

  if (!$value$plusargs("RACE_TABLE=%s", table_name)) table_name = "action";
  if (!$value$plusargs("RACE_TARGETS=%d", race_targets)) race_targets = 24;
  if (!$value$plusargs("RACE_TRACE=%d", race_trace)) race_trace = 0;
  old_line = new[race_targets];
  new_line = new[race_targets];
  offset = new[race_targets];
  entries = new[race_targets];
  race_code = table_name == "slot" ? TBL_SLOT : TBL_ACTION;
  check(table_name == "action" || table_name == "slot", {
        "scrub_host_race: unknown +RACE_TABLE=", table_name});

  start_up();
  race_log.delete();

  // Target spacing. A table too small for the usual spacing (the 64 buckets
  // of a reduced-depth build) gets it halved until every target fits.
  limit = race_code == TBL_SLOT ? BUCKETS : RACE_MISS_ACTION;
  race_first = RACE_FIRST;
  race_step = RACE_STEP;
  while (race_word(race_targets - 1) >= limit && race_step > 1) begin
    race_first /= 2;
    race_step /= 2;
  end
  check(race_word(race_targets - 1) < limit,
        "scrub_host_race: targets past the last bucket or the miss action");
  $display("scrub_host_race: targets are %s words %0d to %0d", table_name, race_word(0),
           race_word(race_targets - 1));

  // One rule on DP 80 behind a leaf root, so that every key reads its bucket
  rule = new();
  rule.id = 1;
  rule.prio = 1;
  rule.act_index = RACE_HIT_ACTION;
  for (int f = 0; f < NUM_FIELDS; f++)
  if (field_name(f) == "DP") begin
    rule.op_a[f] = 80;
    rule.op_b[f] = 80;
  end
  rules.push_back(rule);
  model.set_rules(rules);
  set_default_action(RACE_MISS_ACTION);
  submit_text($sformatf("ACT_WR index=%0d rec=0x00ace0000000%04h", RACE_MISS_ACTION,
                        RACE_MISS_ACTION));
  submit_text($sformatf("ACT_WR index=%0d rec=0x00ace0000000%04h", RACE_HIT_ACTION,
                        RACE_HIT_ACTION));
  submit_text($sformatf("RULE_WR tree=0 stage=0 bucket=0 id=1 prio=1 DP=80 act=%0d vis=0x1 gen=1",
                        RACE_HIT_ACTION));
  submit_text("LEAF_WR tree=0 index=0 bucket=0 mask=0x1");
  submit_text("ROOT_WR tree=0 root=leaf:0 gen=1");
  submit_text("COMMIT");
  ring_wait_idle();

  // Targets stored with a single-bit error
  for (int k = 0; k < race_targets; k++) begin
    old_line[k] = race_line(k, 1'b0);
    new_line[k] = race_line(k, 1'b1);
    ring_wait_idle();
    arm_inject(1);
    submit_text(old_line[k]);
    ring_wait_idle();
  end
  csr_write(CSR_ECC_CORR_T + 12'(8 * race_code), 0);
  csr_write(CSR_ECC_CORR_CNT, 0);
  csr_expect(CSR_ERR_LOG_STATUS, 32'h8000_001f, 0, "scrub_host_race: log before the scrubber");

  // Keys in 119 of 120 cycles, scrubber on
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_PATTERN;
  u_parser.pattern_on = 119;
  u_parser.pattern_period = 120;
  race_feeding = 1'b1;
  fork
    race_feed(rules);
  join_none
  repeat (500) @(posedge clk);
  csr_write(CSR_SCRUB_CTRL, 32'h1);

  // Each write goes out a random time after the walk came within two words
  // of its target (even targets) or reached it (odd targets)
  last = -1;
  for (int k = 0; k < race_targets; k++) begin
    int word;
    int aim;
    int delay;
    word  = race_word(k);
    aim   = k % 2 == 0 ? word - 2 : word;
    start = tb_env::cycle;
    while (last < aim && tb_env::cycle - start < RACE_WALK_LIMIT) race_poll(last);
    if (last < aim) begin
      check(1'b0, $sformatf("scrub_host_race: SCRUB_POS did not show word %0d within %0d cycles (last seen %0d)",
                            aim, RACE_WALK_LIMIT, last));
      csr_write(CSR_SCRUB_CTRL, 0);
      race_feeding = 1'b0;
      u_parser.flush();
      wait_drain();
      race_log_pull();
      csr_read(CSR_ECC_CORR_T + 12'(8 * race_code), value);
      $display("scrub_host_race: %0d log entries, ECC_CORR_T[%0d] %0d when the wait ended",
               race_log.size(), race_code, value);
      return;
    end
    delay = $urandom_range(RACE_DELAY_MAX);
    start = tb_env::cycle;
    while (tb_env::cycle - start < delay) race_poll(last);
    offset[k] = last - word;
    $display("scrub_host_race: word %0d rung at cycle %0d, walk at %0d", word, tb_env::cycle, last);
    submit_text(new_line[k]);
    ring_wait_idle();
    race_log_pull();
  end

  // Past the last target, then everything stopped
  start = tb_env::cycle;
  while (last < race_word(race_targets - 1) + 2 && tb_env::cycle - start < RACE_WALK_LIMIT)
    race_poll(last);
  check(last >= race_word(race_targets - 1) + 2, "scrub_host_race: walk stopped at the last target");
  csr_write(CSR_SCRUB_CTRL, 0);
  race_feeding = 1'b0;
  u_parser.flush();
  wait_drain();
  race_log_pull();

  // Orders from the log: an entry means the scrub read the old word first
  foreach (entries[k]) entries[k] = 0;
  foreach (race_log[i]) begin
    bit [63:0] entry;
    bit known;
    entry = race_log[i];
    known = 1'b0;
    for (int k = 0; k < race_targets; k++)
    if (int'(entry[39:24]) == race_word(k)) begin
      known = 1'b1;
      entries[k]++;
    end
    check(known && int'(entry[7:0]) == LOGC_SCRUB_CORR && int'(entry[15:12]) == race_code &&
          entry[11:8] == 0 && entry[20:16] == 0 && entry[63:56] == 8'h83,
          $sformatf(
          "scrub_host_race: log entry %016h, expected SCRUB_CORR of a target with syndrome 83",
          entry));
  end
  order_count = '{0, 0};
  near_count  = '{0, 0};
  for (int k = 0; k < race_targets; k++) begin
    check(entries[k] <= 1, $sformatf("scrub_host_race: %0d SCRUB_CORR entries for word %0d",
                                     entries[k], race_word(k)));
    order_count[entries[k] > 0]++;
    if (offset[k] >= -2 && offset[k] <= 1) near_count[entries[k] > 0]++;
    $display("scrub_host_race: word %0d, walk at %0d at the doorbell, %s", race_word(k),
             race_word(k) + offset[k], entries[k] > 0 ? "scrub first" : "host first");
  end
  csr_read(CSR_ECC_CORR_T + 12'(8 * race_code), value);
  check(int'(value) == order_count[1], $sformatf(
        "scrub_host_race: ECC_CORR_T[%0d] %0d, %0d SCRUB_CORR entries", race_code, value,
        order_count[1]));
  csr_expect(CSR_ECC_CORR_CNT, '1, 0, "scrub_host_race: ECC_CORR_CNT");

  // The host's word survives either way, clean
  for (int k = 0; k < race_targets; k++) begin
    expected = host_expected(host_parse(new_line[k]), race_code);
    host_read(race_code, 0, 1'b0, 0, race_word(k), data);
    check(data == expected, $sformatf("scrub_host_race: word %0d reads %h, host wrote %h (%s)",
                                      race_word(k), data, expected, entries[k] > 0 ?
                                      "scrub first" : "host first"));
  end

  $display("MEASURE scrub_race_host_first %0d", order_count[0]);
  $display("MEASURE scrub_race_scrub_first %0d", order_count[1]);
  $display("MEASURE scrub_race_near_host_first %0d", near_count[0]);
  $display("MEASURE scrub_race_near_scrub_first %0d", near_count[1]);
  check(near_count[0] > 0 && near_count[1] > 0, $sformatf(
        "scrub_host_race: orders seen near the target: host first %0d, scrub first %0d",
        near_count[0], near_count[1]));
endtask

// ---------------------------------------------------------------------------
// commit_both_live: a COMMIT while a stalled consumer holds keys of both
// generations, and shared writes that must wait for the old one
// ---------------------------------------------------------------------------
localparam int LIVE_HOLD_CYCLES = 3000;

task automatic live_expect(int live0, int live1, string what);
  csr_expect(CSR_LIVE0, 32'hffff, live0, {"commit_both_live: LIVE0 ", what});
  csr_expect(CSR_LIVE1, 32'hffff, live1, {"commit_both_live: LIVE1 ", what});
endtask

task automatic live_push(tb_rule rules[$], int count);
  longint start;
  push_random_keys(rules, count, 80);
  start = tb_env::cycle;
  while (u_parser.pending() > 0 && tb_env::cycle - start < 10000) @(posedge clk);
  check(u_parser.pending() == 0, $sformatf(
        "commit_both_live: %0d keys not accepted with %0d results held", u_parser.pending(),
        sb.pending.size()));
  repeat (LATENCY + 8) @(posedge clk);
endtask

task automatic test_commit_both_live();
  tb_rule old_rules[$];
  tb_rule new_rules[$];
  bit [63:0] records[8];
  bit [511:0] data;
  bit [31:0] build2;
  int depth;
  int old_keys;
  int new_keys;
  int done;

  start_up();

  // Both generations together hold about half of the result FIFO, whose
  // depth the build reports (40 and 30 keys of 128 entries)
  csr_read(CSR_BUILD2, build2);
  depth = int'(build2[31:16]);
  check(depth >= 16, $sformatf("commit_both_live: BUILD2 gives a FIFO depth of %0d", depth));
  old_keys = depth * 5 / 16;
  new_keys = depth * 15 / 64;

  flat_load(0, 1'b1, old_rules);
  submit_commit();
  ring_wait_idle();
  flat_load(1, 1'b0, new_rules);
  ring_doorbell();
  ring_wait_idle();
  host_gen_expect(1'b1, "commit_both_live: before the COMMIT");
  live_expect(0, 0, "with no keys");

  // Generation 1 keys held, then the COMMIT and generation 0 keys behind them
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_consumer.hold = 1'b1;
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  live_push(old_rules, old_keys);
  live_expect(0, old_keys, "with generation 1 held");
  model.set_rules(new_rules);
  submit_commit();
  ring_wait_idle();
  host_gen_expect(1'b0, "commit_both_live: COMMIT with generation 1 held");
  live_push(new_rules, new_keys);
  live_expect(new_keys, old_keys, "with both generations held");

  // A second COMMIT, back to generation 1, while both stay held
  model.set_rules(old_rules);
  submit_commit();
  ring_wait_idle();
  host_gen_expect(1'b1, "commit_both_live: COMMIT with both generations held");
  live_expect(new_keys, old_keys, "after the second COMMIT");

  // Action records that only generation 0 reaches stay until it drains
  done = cpl_log.size();
  for (int a = 0; a < 8; a++) begin
    records[a] = {$urandom, $urandom};
    submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", 32 + a, records[a]));
  end
  ring_doorbell();
  repeat (LIVE_HOLD_CYCLES) @(posedge clk);
  check(cpl_log.size() == done, $sformatf(
        "commit_both_live: %0d action writes completed with generation 0 keys held",
        cpl_log.size() - done));
  live_expect(new_keys, old_keys, "after the writes waited");

  u_consumer.hold = 1'b0;
  ring_wait_idle();
  wait_drain();
  live_expect(0, 0, "after the drain");
  for (int a = 0; a < 8; a++) begin
    host_read(TBL_ACTION, 0, 1'b0, 0, 32 + a, data);
    check(data[63:0] == records[a], $sformatf("commit_both_live: action %0d reads %016h, wrote %016h",
                                              32 + a, data[63:0], records[a]));
  end
endtask

// One process per test keeps each test's code apart after task inlining
function automatic bit top_test_known(string name);
  case (name)
    "four_rule": return 1'b1;
    "first_key_after_reset": return 1'b1;
    "reset_mid_traffic": return 1'b1;
    "csr_first_cycle": return 1'b1;
    "backpressure": return 1'b1;
    "throughput_200k": return 1'b1;
    "latency": return 1'b1;
    "finding1_base_write": return 1'b1;
    "finding2_commit_backpressure": return 1'b1;
    "finding7_fifo": return 1'b1;
    "finding11_malformed": return 1'b1;
    "finding12_back_to_back_commit": return 1'b1;
    "random_lookup": return 1'b1;
    "key_profiles": return 1'b1;
    "builder_update": return 1'b1;
    "scrub_host_race": return 1'b1;
    "commit_both_live": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

initial begin
  wait (started);
  if (selected == "four_rule") begin
    test_four_rule();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "first_key_after_reset") begin
    test_first_key_after_reset();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "reset_mid_traffic") begin
    test_reset_mid_traffic();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "csr_first_cycle") begin
    test_csr_first_cycle();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "backpressure") begin
    test_backpressure();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "throughput_200k") begin
    test_throughput_200k();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "latency") begin
    test_latency();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "finding1_base_write") begin
    test_finding1_base_write();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "finding2_commit_backpressure") begin
    test_finding2_commit_backpressure();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "finding7_fifo") begin
    test_finding7_fifo();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "finding11_malformed") begin
    test_finding11_malformed();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "finding12_back_to_back_commit") begin
    test_finding12_back_to_back_commit();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "random_lookup") begin
    test_random_lookup();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "key_profiles") begin
    test_key_profiles();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "builder_update") begin
    test_builder_update();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "scrub_host_race") begin
    test_scrub_host_race();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "commit_both_live") begin
    test_commit_both_live();
    finish_test();
  end
end
