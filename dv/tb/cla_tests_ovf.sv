// Overflow bank tests, included by cla_tb. They take the bank size from
// BUILD1, so they run on every build; with no bank every OVF_WR must be
// refused with RANGE.

int ovf_count;

// Rules written into the pool entries of ovf_epochs, and the flag that stops
// its key feeder. They live here rather than in the task because the feeder,
// a forked process, reads them. The C++ that the coverage build makes cannot
// write an associative array captured by a fork, and Verilator hands the fork
// a copy of a local flag, which the task's later clear never reaches.
tb_rule ovf_pool_rules[int];
bit ovf_feeding;

task automatic ovf_read_count();
  bit [31:0] build1;
  csr_read(CSR_BUILD1, build1);
  ovf_count = int'(build1[9:0]);
  check(ovf_count == OVF_ENTRIES, $sformatf("BUILD1 gives %0d overflow entries, the build has %0d",
                                            ovf_count, OVF_ENTRIES));
endtask

// Writes an overflow entry, or expects the refusal when the bank lacks it
task automatic ovf_write(string line);
  tb_desc desc;
  desc = host_parse(line);
  if (desc == null) return;
  if (desc.usual_status() == STS_RANGE) ctr_refused(line, {"refused ", line});
  else ring_submit(desc);
endtask

// Rule written into one entry, for the keys aimed at it
function automatic tb_rule ovf_rule(int id, int prio, int dp_low, int dp_high, int act);
  tb_rule rule;
  rule = new();
  rule.id = id;
  rule.prio = prio;
  rule.act_index = act;
  for (int f = 0; f < NUM_FIELDS; f++)
  if (field_name(f) == "DP") begin
    rule.op_a[f] = field_t'(dp_low);
    rule.op_b[f] = field_t'(dp_high);
  end
  return rule;
endfunction

function automatic string ovf_line(int entry, tb_rule rule, int write_vis, bit gen, bit valid = 1);
  string line;
  line = $sformatf("OVF_WR tree=0 index=%0d", entry);
  if (rule != null)
    line = {line, valid ? $sformatf(" id=%0d prio=%0d DP=%0d-%0d act=%0d", rule.id, rule.prio,
            rule.op_a[field_by_name("DP")], rule.op_b[field_by_name("DP")], rule.act_index) :
            " valid=0"};
  if (write_vis >= 0) line = {line, $sformatf(" vis=%0d gen=%0d", write_vis, gen)};
  return line;
endfunction

// A key aimed at a DP value, with the rule id the test expects
function automatic key_item_t ovf_key(int dp, int expect_rule);
  key_item_t item;
  item = dp_key(dp);
  item.expect_rule = expect_rule;
  return item;
endfunction

// ---------------------------------------------------------------------------
// ovf_directed: the bank against tree rules on priority, rule id and exact ties
// ---------------------------------------------------------------------------
typedef struct {
  int dp;
  int expect_rule;
} ovf_probe_t;

// The four tree rules of ovf_directed in tree 0, generation 1. With four
// stages they share the root leaf. With fewer, a root cut at DP 299 splits
// them over two leaves of two slots, since no rule spans that endpoint.
task automatic ovf_tree_rules(tb_rule rules[$]);
  int per_leaf;
  per_leaf = BUCKET_STAGES >= 4 ? 4 : 2;
  foreach (rules[i]) begin
    tb_desc slot;
    slot = new();
    slot.opcode = OPC_RULE_WR;
    slot.stage = i % per_leaf;
    slot.index = i / per_leaf;
    slot.write_a = 1'b1;
    slot.rule = rules[i];
    if (i % per_leaf == per_leaf - 1) begin
      slot.write_b = 1'b1;
      slot.vis = (1 << per_leaf) - 1;
      slot.gen = 1'b1;
    end
    ring_submit(slot);
  end
  if (per_leaf == 4) begin
    submit_text("LEAF_WR tree=0 index=0 bucket=0 mask=0x000f");
    submit_text("ROOT_WR tree=0 root=leaf:0 gen=1");
  end else begin
    submit_text("LEAF_WR tree=0 index=0 bucket=0 mask=0x0003");
    submit_text("LEAF_WR tree=0 index=1 bucket=1 mask=0x0003");
    submit_text("NODE_WR tree=0 level=0 index=0 cut=DP:299 child=L,L lbase=0 gen=1");
    submit_text("ROOT_WR tree=0 root=0:0 gen=1");
  end
endtask

task automatic test_ovf_directed();
  tb_rule rules[$];
  tb_rule bank[$];
  int entries[$];
  ovf_probe_t probes[$];
  bit [511:0] data;
  int last;

  start_up();
  csr_write(CSR_INT_STATUS, 32'h7f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  ovf_read_count();
  set_default_action('h1f1);

  // Tree rules in tree 0, generation 1
  rules.push_back(ovf_rule(10, 10, 100, 109, 'h110));
  rules.push_back(ovf_rule(20, 20, 200, 209, 'h120));
  rules.push_back(ovf_rule(30, 30, 300, 339, 'h130));
  rules.push_back(ovf_rule(40, 40, 400, 409, 'h140));
  ovf_tree_rules(rules);
  for (int a = 0; a < 8; a++)
  foreach (rules[i])
  submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", 'h100 + 16 * a + i, {$urandom, $urandom}));
  model.set_rules(rules);

  // Bank entries, the first and the last two among them
  last = ovf_count > 0 ? ovf_count - 1 : 7;
  bank.push_back(ovf_rule(5, 5, 100, 104, 'h105));  // beats the tree on priority
  bank.push_back(ovf_rule(25, 25, 200, 204, 'h125));  // loses on priority
  bank.push_back(ovf_rule(29, 30, 300, 309, 'h129));  // equal priority, lower id wins
  bank.push_back(ovf_rule(31, 30, 310, 319, 'h131));  // equal priority, higher id loses
  bank.push_back(ovf_rule(30, 30, 320, 329, 'h132));  // exact tie, the tree wins
  bank.push_back(ovf_rule(50, 50, 500, 509, 'h150));  // tree miss
  bank.push_back(ovf_rule(80, 80, 800, 809, 'h180));  // exact tie in the bank,
  bank.push_back(ovf_rule(80, 80, 800, 809, 'h181));  // the lower entry wins
  bank.push_back(ovf_rule(1, 1, 900, 909, 'h190));  // not visible in generation 1
  bank.push_back(ovf_rule(2, 2, 950, 959, 'h195));  // not valid
  entries = '{0, 1, 2, 3, 4, 5, last - 1, last, 8, 9};
  foreach (bank[i]) begin
    string line;
    line = ovf_line(entries[i], bank[i], i == 8 ? 0 : 1, 1'b1, i != 9);
    ovf_write(line);
  end
  submit_text("COMMIT");
  ring_wait_idle();
  ovf_write(ovf_line(entries[8], null, 1, 1'b0));
  ring_wait_idle();

  // Readback of an entry: slot word, then the visibility of both generations
  if (ovf_count > 0) begin
    tb_desc probe;
    bit [511:0] want;
    // Entry 8 lies past a bank of eight, whose write of it was refused
    if (entries[8] < ovf_count) begin
      probe = host_parse(ovf_line(entries[8], bank[8], 0, 1'b1));
      probe.build_data();
      want = probe.data_a;
      want[host_width(TBL_SLOT)] = 1'b1;
      host_expect_word(TBL_OVF, 0, 1'b0, 0, entries[8], want,
                       "OVF entry visible in generation 0 only");
    end
    probe = host_parse(ovf_line(last, bank[7], 1, 1'b1));
    probe.build_data();
    want = probe.data_a;
    want[host_width(TBL_SLOT)+1] = 1'b1;
    host_expect_word(TBL_OVF, 0, 1'b0, 0, last, want, "last OVF entry");
  end

  // The expected winner of each probe, with and without a bank
  probes.push_back('{102, ovf_count > 0 ? 5 : 10});
  probes.push_back('{107, 10});
  probes.push_back('{202, 20});
  probes.push_back('{207, 20});
  probes.push_back('{305, ovf_count > 0 ? 29 : 30});
  probes.push_back('{315, 30});
  probes.push_back('{325, 30});
  probes.push_back('{335, 30});
  probes.push_back('{505, ovf_count > 0 ? 50 : -1});
  probes.push_back('{805, ovf_count > 0 ? 80 : -1});
  probes.push_back('{905, -1});
  probes.push_back('{955, -1});
  probes.push_back('{405, 40});
  probes.push_back('{5000, -1});
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 70;
  for (int round = 0; round < 30; round++)
  foreach (probes[i]) u_parser.push(ovf_key(probes[i].dp, probes[i].expect_rule));
  wait_drain();
  if (ovf_count > 0) check(sb.from_ovf > 0, "no result came from the bank");
  $display("ovf_directed: %0d entries, %0d results, %0d from the bank", ovf_count, sb.results,
           sb.from_ovf);
endtask

// ---------------------------------------------------------------------------
// ovf_range: entries past the bank and OVF_WR without a flag are refused
// ---------------------------------------------------------------------------
task automatic test_ovf_range();
  tb_rule rules[$];
  tb_desc descs[$];
  start_up();
  csr_write(CSR_INT_STATUS, 32'h7f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  ovf_read_count();
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  u_parser.mode = u_parser.MODE_RANDOM;
  push_random_keys(rules, 2000);

  ctr_refused($sformatf("OVF_WR tree=0 index=%0d id=7 prio=1 DP=80 act=1 vis=1 gen=0", ovf_count),
              "OVF_WR at OVF_ENTRIES");
  ctr_refused($sformatf("OVF_WR tree=0 index=%0d vis=1 gen=0", ovf_count + 1),
              "visibility write past OVF_ENTRIES");
  ctr_refused("OVF_WR tree=0 index=1023 id=7 prio=1 DP=80 act=1", "OVF_WR at entry 1023");
  ctr_refused("RAW tree=0 index=1 opcode=0x05", "OVF_WR with neither flag");
  ctr_refused($sformatf("TBL_RD table=OVF index=%0d addr=0x%0h", ovf_count, host_rdbk_addr),
              "TBL_RD of entry OVF_ENTRIES");
  if (ovf_count > 0) begin
    bit [511:0] data;
    ovf_write(ovf_line(ovf_count - 1, ovf_rule(7, 1, 80, 80, 1), 1, 1'b0));
    ring_wait_idle();
    host_read(TBL_OVF, 0, 1'b0, 0, ovf_count - 1, data);
    check(data[host_width(TBL_SLOT)] == 1'b1, $sformatf("last entry reads back %h", data));
  end
  push_random_keys(rules, 1000);
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// ovf_epochs: inserts and deletes in both generations across COMMITs, with
// keys aimed at the entries that change
// ---------------------------------------------------------------------------
task automatic test_ovf_epochs();
  tb_rule rules[$];
  tb_desc descs[$];
  int pool[$];
  bit gen_now;
  int next_id;
  int rounds;

  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
  start_up();
  csr_write(CSR_INT_STATUS, 32'h7f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  ovf_read_count();
  host_twelve_both(rules, descs);
  gen_now = 1'b0;
  next_id = 5000;
  ovf_pool_rules.delete();
  for (int i = 0; i < 24; i++)
  if (ovf_count > 0) pool.push_back((i * 37 + $urandom_range(36)) % ovf_count);

  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 80;
  u_consumer.mode = u_consumer.READY_RANDOM;
  u_consumer.ready_pct = 85;
  ovf_feeding = 1'b1;
  fork
    while (ovf_feeding) begin
      if (u_parser.pending() < 1500) begin
        tb_rule aim[$];
        aim = rules;
        foreach (ovf_pool_rules[e])
        if (ovf_pool_rules[e] != null) aim.push_back(ovf_pool_rules[e]);
        push_random_keys(aim, 500, 80);
      end
      repeat (100) @(posedge clk);
    end
  join_none

  for (int round = 0; round < rounds; round++) begin
    bit gen_next;
    gen_next = !gen_now;
    if (ovf_count == 0) begin
      ovf_write($sformatf("OVF_WR tree=0 index=%0d id=9 prio=1 DP=80 act=1 vis=1 gen=%0d", round,
                          gen_next));
    end else begin
      foreach (pool[i]) begin
        int entry;
        bit vis_now;
        entry = pool[i];
        if ($urandom_range(2) == 0) continue;
        vis_now = model.ovf_vis.exists(2 * entry + gen_now) && model.ovf_vis[2*entry+gen_now];
        if (!vis_now && $urandom_range(1) == 0) begin
          // A new rule where the current generation cannot see it
          tb_rule rule;
          rule = random_rule(next_id, 16 + $urandom_range(7));
          rule.prio = $urandom_range(60);
          next_id += 3;
          ovf_pool_rules[entry] = rule;
          ring_submit(ovf_desc(entry, rule, 1, gen_next, $urandom_range(3) != 0));
        end else begin
          // Insert or delete in the next generation only
          ring_submit(ovf_desc(entry, null, 0, gen_next, $urandom_range(1)));
        end
      end
    end
    model.set_rules(rules);
    submit_commit();
    ring_doorbell();
    wait_cycles($urandom_range(200, 800));
    ring_wait_idle();
    gen_now = gen_next;
  end
  wait_cycles(1000);
  ovf_feeding = 1'b0;
  wait_drain();
  if (ovf_count > 0) check(sb.from_ovf > 0, "no result came from the bank");
  $display("ovf_epochs: %0d rounds, %0d results, %0d from the bank", rounds, sb.results,
           sb.from_ovf);
endtask

// OVF_WR of a rule (write_a) and of the visibility bit of generation gen
function automatic tb_desc ovf_desc(int entry, tb_rule rule, bit write_a, bit gen, bit vis);
  tb_desc desc;
  desc = new();
  desc.opcode = OPC_OVF_WR;
  desc.index = entry;
  desc.write_a = write_a;
  desc.rule = rule;
  desc.write_b = 1'b1;
  desc.gen = gen;
  desc.vis = vis;
  return desc;
endfunction

// ---------------------------------------------------------------------------
// ovf_ecc: single- and double-bit errors in an entry through ECC_INJECT
// ---------------------------------------------------------------------------
// Keys of one generation only, after the COMMIT has run; returns the number
// of error results and corrected lookups the model expects
task automatic ovf_ecc_keys(int count, output int errors, output int corrected);
  errors = 0;
  corrected = 0;
  for (int i = 0; i < count; i++) begin
    key_item_t item;
    lookup_info_t info;
    result_bits_t word;
    item = dp_key($urandom_range(3) == 0 ? 80 : $urandom_range(2) == 0 ? 81 : 90);
    word = model.lookup_info(item.hdr, item.tuser, model.current_epoch(), info);
    if (word[1]) errors++;
    if (info.ovf_corrected) corrected++;
    u_parser.push(item);
  end
  wait_drain();
endtask

// Reads and empties the error log; checks the first entry
task automatic ovf_ecc_log(int code, int entry, bit gen, int expected, string what);
  bit [31:0] log_status;
  bit [31:0] low;
  bit [31:0] high;
  int held;
  csr_read(CSR_ERR_LOG_STATUS, log_status);
  held = int'(log_status[4:0]);
  check(held == expected, $sformatf("%s: log holds %0d entries, expected %0d", what, held, expected));
  for (int i = 0; i < held; i++) begin
    csr_read(CSR_ERR_LOG_LO, low);
    csr_read(CSR_ERR_LOG_HI, high);
    check(int'(low[7:0]) == code && int'(low[11:8]) == NUM_TREES && int'(low[15:12]) == TBL_OVF &&
          int'(high[7:0]) == entry[15:8] && int'(low[31:24]) == entry[7:0] && low[21] == gen,
          $sformatf("%s: log entry %h_%h, expected code %02h tree %0d table %0d index %0d gen %0d",
                    what, high, low, code, NUM_TREES, TBL_OVF, entry, gen));
  end
  csr_write(CSR_ERR_LOG_STATUS, 32'h8000_0000);
endtask

task automatic ovf_ecc_counts(int corrected, int uncorrectable, string what);
  bit [31:0] value;
  csr_read(CSR_ECC_CORR_CNT, value);
  check(int'(value) == corrected, $sformatf("%s: ECC_CORR_CNT %0d, expected %0d", what, value,
                                            corrected));
  csr_read(CSR_ECC_UNCORR_CNT, value);
  check(int'(value) == uncorrectable, $sformatf("%s: ECC_UNCORR_CNT %0d, expected %0d", what, value,
                                                uncorrectable));
  csr_read(CSR_ECC_CORR_T + 8 * TBL_OVF, value);
  check(int'(value) == corrected, $sformatf("%s: ECC_CORR_T[OVF] %0d, expected %0d", what, value,
                                            corrected));
  csr_read(CSR_ECC_UNCORR_T + 8 * TBL_OVF, value);
  check(int'(value) == uncorrectable, $sformatf("%s: ECC_UNCORR_T[OVF] %0d, expected %0d", what,
                                                value, uncorrectable));
  csr_write(CSR_ECC_CORR_CNT, 0);
  csr_write(CSR_ECC_UNCORR_CNT, 0);
  csr_write(CSR_ECC_CORR_T + 8 * TBL_OVF, 0);
  csr_write(CSR_ECC_UNCORR_T + 8 * TBL_OVF, 0);
endtask

task automatic test_ovf_ecc();
  int entry_a;
  int entry_b;
  int errors;
  int corrected;
  tb_rule rule_a;
  tb_rule rule_b;

  start_up();
  csr_write(CSR_INT_STATUS, 32'h7f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  ovf_read_count();
  ctr_load_both();
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_CONTINUOUS;

  // Without a bank the injection stays armed past the refused write
  if (ovf_count == 0) begin
    arm_inject(2);
    ctr_refused("OVF_WR tree=0 index=0 id=9 prio=0 DP=90 act=0x102 vis=1 gen=0",
                "OVF_WR with ECC_INJECT and no bank");
    csr_expect(CSR_ECC_INJECT, 32'h3, 32'h2, "ECC_INJECT after a refused OVF_WR");
    csr_write(CSR_ECC_INJECT, 0);
    inject_pending = 1'b0;
    ovf_ecc_keys(500, errors, corrected);
    return;
  end
  entry_a = ovf_count / 3;
  entry_b = ovf_count - 2;
  rule_a = ovf_rule(900, 0, 90, 90, 'h102);
  rule_b = ovf_rule(901, 0, 81, 81, 'h103);
  ovf_ecc_counts(0, 0, "start");

  // Single-bit errors in the slot word and visibility bit of A: corrected,
  // and A still wins for its keys
  arm_inject(1);
  ring_submit(ovf_desc(entry_a, rule_a, 1, 1'b0, 1'b1));
  submit_commit();
  ring_wait_idle();
  ovf_ecc_keys(300, errors, corrected);
  check(errors == 0 && corrected == 300, $sformatf(
        "single-bit A: the model expects %0d errors and %0d corrected lookups", errors, corrected));
  ovf_ecc_counts(corrected, 0, "single-bit A");
  ovf_ecc_log(LOGC_LOOKUP_CORR, entry_a, 1'b0, 8, "single-bit A");

  // Double-bit errors in B, visible in generation 1 only: every key of
  // generation 1 fails closed
  arm_inject(2);
  ring_submit(ovf_desc(entry_b, rule_b, 1, 1'b1, 1'b1));
  submit_commit();
  ring_wait_idle();
  ovf_ecc_keys(300, errors, corrected);
  check(errors == 300, $sformatf("double-bit B: the model expects %0d errors", errors));
  ovf_ecc_counts(0, errors, "double-bit B");
  ovf_ecc_log(LOGC_LOOKUP_ECC, entry_b, 1'b1, 16, "double-bit B");

  // Generation 0 sees neither A nor B, so the broken B does not affect it
  ring_submit(ovf_desc(entry_a, null, 0, 1'b0, 1'b0));
  submit_commit();
  ring_wait_idle();
  ovf_ecc_keys(200, errors, corrected);
  check(errors == 0 && corrected == 0, $sformatf(
        "B broken in generation 1 only: the model expects %0d errors, %0d corrected", errors,
        corrected));
  ovf_ecc_counts(0, 0, "B broken in generation 1 only");
  ovf_ecc_log(0, 0, 1'b0, 0, "B broken in generation 1 only");

  // B rewritten whole and hidden: clean again
  ring_submit(ovf_desc(entry_b, rule_b, 1, 1'b1, 1'b0));
  submit_commit();
  ring_wait_idle();
  ovf_ecc_keys(200, errors, corrected);
  check(errors == 0, $sformatf("rewritten B: the model expects %0d errors", errors));
  ovf_ecc_counts(0, 0, "rewritten B");
  ovf_ecc_log(0, 0, 1'b0, 0, "rewritten B");

  // A double-bit error in B's visibility bit of generation 0 counts as set
  arm_inject(2);
  ring_submit(ovf_desc(entry_b, null, 0, 1'b0, 1'b0));
  submit_commit();
  ring_wait_idle();
  ovf_ecc_keys(200, errors, corrected);
  check(errors == 200, $sformatf("double-bit visibility bit: the model expects %0d errors", errors));
  ovf_ecc_counts(0, errors, "double-bit visibility bit");
  ovf_ecc_log(LOGC_LOOKUP_ECC, entry_b, 1'b0, 16, "double-bit visibility bit");

  // Generation 1 does not see B, whose bad bit is generation 0's
  submit_commit();
  ring_wait_idle();
  ovf_ecc_keys(200, errors, corrected);
  check(errors == 0, $sformatf("B hidden in generation 1: the model expects %0d errors", errors));
  ovf_ecc_counts(0, 0, "B hidden in generation 1");
  ovf_ecc_log(0, 0, 1'b0, 0, "B hidden in generation 1");
endtask

function automatic bit ovf_test_known(string name);
  case (name)
    "ovf_directed", "ovf_range", "ovf_epochs", "ovf_ecc_inject": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// One process per test, so that each test's inlined tasks become C++ of
// their own rather than one function that the compiler takes minutes on
initial begin
  wait (started);
  if (selected == "ovf_directed") begin
    test_ovf_directed();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ovf_range") begin
    test_ovf_range();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ovf_epochs") begin
    test_ovf_epochs();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ovf_ecc_inject") begin
    test_ovf_ecc();
    finish_test();
  end
end
