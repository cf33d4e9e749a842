// Random soak of every feature at once, included by cla_tb

localparam int SOAK_ACT_BASE = 'h100;
localparam int SOAK_ACTS = 16;
localparam int SOAK_DEFAULT_ACT = SOAK_ACT_BASE + SOAK_ACTS;
localparam int SOAK_OWN_ENTRIES = 8;
localparam int SOAK_ID_BASE = 40000;

// Log codes
localparam int LOG_DESC_OPCODE = 'h01;
localparam int LOG_DESC_RANGE = 'h02;
localparam int LOG_DESC_LIVE_GEN = 'h03;
localparam int LOG_LOOKUP_ECC = 'h10;
localparam int LOG_ACTION_ECC = 'h12;
localparam int LOG_LOOKUP_CORR = 'h13;
localparam int LOG_COUNTER_ECC = 'h14;
localparam int LOG_READ_ECC = 'h20;
localparam int LOG_READ_CORR = 'h21;
localparam int LOG_SCRUB_CORR = 'h30;
localparam int LOG_SCRUB_ECC = 'h31;

// Words stored with a flipped bit, as table, tree and index
typedef struct {
  int table_code;
  int tree;
  int index;
} soak_word_t;

soak_word_t soak_corr_words[$];
soak_word_t soak_bad_words[$];
int soak_own[$];
int soak_rewritten[int];
tb_rule soak_own_rules[$];
int soak_serial;
int soak_log_codes[int];
int soak_log_bad;
bit soak_log_overflow;

// Event-count reads wait for the results they count
int soak_read_which[$];
bit [31:0] soak_read_value[$];
longint soak_read_edge[$];
int soak_count_checked;
int soak_count_dropped;
int soak_count_clears;
bit soak_watch;

int soak_errors_made;
int soak_fills;
int soak_injects[3];
int soak_in_place_count;
int soak_ctr_read_count;
int soak_ovf_writes;
int soak_resets;
int soak_own_lives;
bit [31:0] soak_scrub_start;

always @(posedge clk) begin
  if (soak_watch && rst_n && res_tvalid && res_tready)
    count_hits.push_back(count_hits[$] + int'(res_tdata[0]));
end

// ---------------------------------------------------------------------------
// Error log
// ---------------------------------------------------------------------------
function automatic bit soak_word_in(soak_word_t words[$], ecc_entry_t entry);
  foreach (words[i])
  if (words[i].table_code == entry.table_code && words[i].tree == entry.tree &&
      words[i].index == entry.index)
    return 1'b1;
  return 1'b0;
endfunction

// Corrected entries must name a word stored with one flipped bit, and
// uncorrectable ones a word stored with two. Descriptor entries are taken
// by the error cases themselves.
function automatic void soak_log_entry(ecc_entry_t entry);
  bit ok;
  soak_log_codes[entry.code] = soak_log_codes.exists(entry.code) ? soak_log_codes[entry.code] + 1 : 1;
  case (entry.code)
    LOG_LOOKUP_CORR, LOG_READ_CORR, LOG_SCRUB_CORR: ok = soak_word_in(soak_corr_words, entry);
    LOG_LOOKUP_ECC, LOG_ACTION_ECC, LOG_COUNTER_ECC, LOG_READ_ECC, LOG_SCRUB_ECC:
    ok = soak_word_in(soak_bad_words, entry);
    default: ok = 1'b0;
  endcase
  if (!ok) soak_log_bad++;
  check(ok, $sformatf("soak_mix: log entry %s names no word that the test broke",
                      ecc_entry_text(entry)));
endfunction

task automatic soak_log_pull();
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  ecc_log_pull();
  if (ecc_log_overflow) soak_log_overflow = 1'b1;
  foreach (ecc_log[i]) soak_log_entry(ecc_log[i]);
  ecc_log.delete();
endtask

// ---------------------------------------------------------------------------
// Event counts
// ---------------------------------------------------------------------------
function automatic bit soak_count_ready(longint at);
  return count_results_by(at) < count_hits.size();
endfunction

function automatic void soak_count_settle(bit all_in);
  while (soak_read_edge.size() > 0 && soak_count_ready(soak_read_edge[0])) begin
    int expected;
    expected = count_expected(soak_read_which[0], soak_read_edge[0]);
    check(soak_read_value[0] == 32'(expected), $sformatf(
          "soak_mix: %s_LO read at edge %0d gives %0d, expected %0d",
          count_name(soak_read_which[0]), soak_read_edge[0], soak_read_value[0], expected));
    soak_count_checked++;
    void'(soak_read_which.pop_front());
    void'(soak_read_value.pop_front());
    void'(soak_read_edge.pop_front());
  end
  check(!all_in || soak_read_edge.size() == 0, $sformatf(
        "soak_mix: %0d count reads wait for results after the drain", soak_read_edge.size()));
endfunction

task automatic soak_count_read(int which);
  bit [31:0] low_half;
  bit [31:0] high_half;
  csr_read(count_addr(which), low_half);
  soak_read_which.push_back(which);
  soak_read_value.push_back(low_half);
  soak_read_edge.push_back(count_ar_cycle);
  csr_read(count_addr(which) + 12'h4, high_half);
  check(high_half == 0, $sformatf("soak_mix: %s_HI reads %0d", count_name(which), high_half));
endtask

task automatic soak_count_clear(int which, bit high_half);
  csr_write(count_addr(which) + (high_half ? 12'h4 : 12'h0), $urandom);
  count_clear_edges[which].push_back(count_write_edge("a clear"));
  soak_count_clears++;
endtask

function automatic void soak_count_restart();
  count_accept.delete();
  count_hits.delete();
  count_hits.push_back(0);
  for (int k = 0; k < 3; k++) count_clear_edges[k].delete();
  soak_read_which.delete();
  soak_read_value.delete();
  soak_read_edge.delete();
endfunction

// ---------------------------------------------------------------------------
// Bring-up, traffic and reset
// ---------------------------------------------------------------------------
task automatic soak_bring_up(bit first);
  int interval;
  if (first) start_up();
  else begin
    wait_clear_done();
    ring_init();
    set_fail_action(64'hfa11_c105_ed00_0bad);
    set_fail_counter(ACTION_COUNT - 2);
  end
  csr_write(CSR_INT_ENABLE, 32'h1);
  soak_corr_words.delete();
  soak_bad_words.delete();
  soak_own.delete();
  soak_rewritten.delete();
  soak_own_rules.delete();
  soak_count_restart();
  count_watch = 1'b1;
  soak_watch = 1'b1;

  // Own actions and the miss action land before any key, so epoch 0 has
  // them as well as the epochs that follow
  for (int a = 0; a <= SOAK_ACTS; a++) begin
    tb_desc act;
    act = new();
    act.opcode = OPC_ACT_WR;
    act.index = SOAK_ACT_BASE + a;
    act.write_a = 1'b1;
    act.act_rec = {$urandom, $urandom};
    ring_submit(act);
    model.epochs[model.current_epoch()].actions[act.index] = act.act_rec;
  end
  ring_wait_idle();
  set_default_action(SOAK_DEFAULT_ACT);

  interval = $urandom_range(16, 1);
  csr_write(CSR_SCRUB_CTRL, {16'(interval), 15'd0, 1'b1});
  csr_read(CSR_SCRUB_POS, soak_scrub_start);
  $display("soak_mix: scrubber on, interval %0d", interval);
endtask

task automatic soak_traffic(tb_rule rules[$]);
  case ($urandom_range(3))
    0: begin
      u_parser.mode = u_parser.MODE_RANDOM;
      u_parser.valid_pct = $urandom_range(100, 20);
    end
    1: u_parser.mode = u_parser.MODE_BURST;
    2: u_parser.mode = u_parser.MODE_PATTERN;
    default: u_parser.mode = u_parser.MODE_CONTINUOUS;
  endcase
  case ($urandom_range(2))
    0: u_consumer.mode = u_consumer.READY_ALWAYS;
    1: begin
      u_consumer.mode = u_consumer.READY_RANDOM;
      u_consumer.ready_pct = $urandom_range(100, 30);
    end
    default: begin
      u_consumer.mode = u_consumer.READY_STALLS;
      u_consumer.ready_pct = $urandom_range(100, 60);
      u_consumer.stall_pct = 1;
      u_consumer.stall_min = 20;
      u_consumer.stall_max = 300;
    end
  endcase
  push_random_keys(rules, $urandom_range(700, 150), 75);
endtask

// Keys in flight, descriptors on the ring and maybe results held in the FIFO
task automatic soak_reset();
  wait_cycles($urandom_range(200, 10));
  if ($urandom_range(1)) begin
    u_consumer.hold = 1'b1;
    wait_cycles(LATENCY + $urandom_range(60));
  end
  soak_count_settle(1'b0);
  soak_count_dropped += soak_read_edge.size();
  $display("soak_mix: reset at cycle %0d with %0d keys queued, %0d results missing, %0d descriptors outstanding",
           tb_env::cycle, u_parser.pending(), sb.pending.size(), cpl_expect.size());
  apply_reset($urandom_range(20, 2));
  u_consumer.hold = 1'b0;
  soak_count_restart();
  soak_resets++;
endtask

// ---------------------------------------------------------------------------
// Host operations beside the case
// ---------------------------------------------------------------------------
function automatic bit soak_ring_gen();
  return model.current_epoch() % 2 == 1;
endfunction

function automatic bit soak_ovf_visible(int entry, bit gen);
  return (model.ovf_vis.exists(2 * entry + gen) && model.ovf_vis[2*entry+gen]) ||
      model.ovf_state(2 * entry + gen, 1'b0) == ECC_BAD;
endfunction

// An action that keys of the ring's current generation can read
function automatic bit soak_reachable(int index);
  bit gen;
  gen = soak_ring_gen();
  if (index == model.default_action) return 1'b1;
  foreach (soak_own[i]) begin
    int entry;
    entry = soak_own[i];
    if (soak_ovf_visible(entry, gen) && model.ovf_slot.exists(entry) &&
        model.ovf_slot[entry] != null && model.ovf_slot[entry].act_index == index)
      return 1'b1;
  end
  return 1'b0;
endfunction

function automatic void soak_note(int inject, soak_word_t word);
  if (inject == 1) soak_corr_words.push_back(word);
  if (inject == 2) soak_bad_words.push_back(word);
endfunction

// ECC_INJECT goes to the next write that the engine executes, so the ring
// must be idle when it is armed
task automatic soak_submit_injected(tb_desc desc, int inject);
  if (inject > 0) begin
    ring_wait_idle();
    arm_inject(inject);
    soak_injects[inject]++;
  end
  ring_submit(desc);
  if (inject > 0) ring_doorbell();
endtask

function automatic soak_word_t soak_word(int table_code, int tree, int index);
  soak_word_t word;
  word.table_code = table_code;
  word.tree = tree;
  word.index = index;
  return word;
endfunction

// Words a case descriptor writes
function automatic void soak_case_words(tb_desc desc, int inject);
  case (desc.opcode)
    OPC_NODE_WR: begin
      if (desc.write_a) soak_note(inject, soak_word(TBL_NODE, desc.tree, desc.index));
      if (desc.write_b) soak_note(inject, soak_word(TBL_BASE, desc.tree, desc.index));
    end
    OPC_LEAF_WR: soak_note(inject, soak_word(TBL_LEAF, desc.tree, desc.index));
    OPC_RULE_WR: begin
      if (desc.write_a) soak_note(inject, soak_word(TBL_SLOT, desc.tree, desc.index));
      if (desc.write_b) soak_note(inject, soak_word(TBL_VIS, desc.tree, desc.index));
    end
    OPC_ROOT_WR: soak_note(inject, soak_word(TBL_ROOT, desc.tree, 0));
    OPC_ACT_WR: soak_note(inject, soak_word(TBL_ACTION, 0, desc.index));
    OPC_OVF_WR: soak_note(inject, soak_word(TBL_OVF, NUM_TREES, desc.index));
    default: ;
  endcase
endfunction

task automatic soak_ctr_reads();
  int indices[$];
  foreach (model.counters.used[i]) indices.push_back(i);
  if (indices.size() == 0) return;
  indices.shuffle();
  for (int i = 0; i < indices.size() && i < 3; i++) begin
    tb_desc read;
    read = new();
    read.opcode = OPC_CTR_RD;
    read.index = indices[i];
    read.clear = $urandom_range(1);
    ring_submit(read);
    $display("soak_mix: CTR_RD ctr=%0d clear=%0d at cycle %0d, result %0d", read.index, read.clear,
             tb_env::cycle, sb.results);
    soak_ctr_read_count++;
  end
endtask

// Slots of own overflow entries change only while the current generation
// cannot see them, and visibility changes go to the next generation. A
// broken word of an entry fails every generation that sees the entry, so an
// entry that the current generation sees keeps its ECC state as it is.
task automatic soak_ovf_ops();
  bit gen;
  gen = soak_ring_gen();
  foreach (soak_own[i]) begin
    tb_desc desc;
    int entry;
    int inject;
    bit seen;
    if ($urandom_range(2) == 0) continue;
    entry = soak_own[i];
    seen = soak_ovf_visible(entry, gen);
    if (seen && model.ovf_state(2 * entry + !gen, 1'b0) != ECC_GOOD) continue;
    desc = new();
    desc.opcode = OPC_OVF_WR;
    desc.index = entry;
    desc.gen = !gen;
    desc.write_b = 1'b1;
    desc.vis = $urandom_range(3) != 0;
    if (!seen && $urandom_range(1)) begin
      desc.write_a = 1'b1;
      desc.rule = random_rule(SOAK_ID_BASE + soak_serial, SOAK_ACT_BASE + $urandom_range(SOAK_ACTS - 1));
      desc.rule.valid = $urandom_range(7) != 0;
      soak_serial++;
      soak_own_rules.push_back(desc.rule);
    end
    inject = 0;
    if (!seen && $urandom_range(9) == 0) inject = $urandom_range(4) == 0 ? 2 : 1;
    soak_note(inject, soak_word(TBL_OVF, NUM_TREES, entry));
    if (inject > 0)
      $display("soak_mix: overflow entry %0d written with %0d flipped bits, gen %0d%s vis %0d", entry,
               inject, desc.gen, desc.write_a ? " slot and" : "", desc.vis);
    soak_submit_injected(desc, inject);
    soak_ovf_writes++;
  end
endtask

// Own actions that the current generation cannot read, sometimes stored
// with one or two flipped bits, and always so for the first with forced set
task automatic soak_action_writes(bit forced);
  int written;
  written = 0;
  for (int k = 0; k < 2 + 4 * forced; k++) begin
    tb_desc act;
    int index;
    int inject;
    index = SOAK_ACT_BASE + $urandom_range(SOAK_ACTS - 1);
    if (soak_reachable(index) || soak_rewritten.exists(index)) continue;
    act = new();
    act.opcode = OPC_ACT_WR;
    act.index = index;
    act.write_a = 1'b1;
    act.act_rec = {$urandom, $urandom};
    inject = (forced && written == 0) || $urandom_range(3) == 0 ? $urandom_range(2, 1) : 0;
    written++;
    soak_note(inject, soak_word(TBL_ACTION, 0, index));
    if (inject > 0) $display("soak_mix: action %0d written with %0d flipped bits", index, inject);
    soak_submit_injected(act, inject);
  end
endtask

// A record that keys of the current generation read, rewritten under them.
// Each index is rewritten once per reset, because the scoreboard keeps one
// in-place record per index.
task automatic soak_in_place(int case_acts[$]);
  int choices[$];
  int index;
  tb_desc act;
  foreach (case_acts[i]) choices.push_back(case_acts[i]);
  for (int a = 0; a <= SOAK_ACTS; a++)
  if (soak_reachable(SOAK_ACT_BASE + a)) choices.push_back(SOAK_ACT_BASE + a);
  choices.shuffle();
  index = -1;
  foreach (choices[i]) begin
    tb_epoch live;
    live = model.epochs[model.current_epoch()];
    if (soak_rewritten.exists(choices[i]) || live.bad_action.exists(choices[i]) ||
        model.pending_bad.exists(choices[i]))
      continue;
    index = choices[i];
    break;
  end
  if (index < 0) return;
  act = new();
  act.opcode = OPC_ACT_WR;
  act.index = index;
  act.write_a = 1'b1;
  act.act_rec = {$urandom, $urandom};
  soak_rewritten[index] = 1;
  sb.in_place_record[index] = act.act_rec;
  sb.in_place_until[index] = 64'h7fff_ffff_ffff_ffff;
  ring_submit(act);
  ring_wait_idle();
  sb.in_place_until[index] = tb_env::cycle;
  $display("soak_mix: action %0d rewritten under its keys as %h by cycle %0d, result %0d", index,
           act.act_rec, tb_env::cycle, sb.results);
  soak_in_place_count++;
endtask

// One refused descriptor: halt, log entry and interrupt, then a restart
// past it
task automatic soak_error_case();
  tb_desc desc;
  int kind;
  int index;
  int code;
  int found;
  bit [31:0] status;
  string what;
  ring_wait_idle();
  soak_log_pull();
  soak_log_overflow = 1'b0;
  desc = new();
  kind = $urandom_range(3);
  case (kind)
    0: begin
      desc.opcode = $urandom_range(255, OPC_TBL_RD + 1);
      desc.expect_status = STS_OPCODE;
      code = LOG_DESC_OPCODE;
    end
    1: begin
      desc.opcode = OPC_ACT_WR;
      desc.index = ACTION_COUNT + $urandom_range(100);
      desc.write_a = 1'b1;
      desc.expect_status = STS_RANGE;
      code = LOG_DESC_RANGE;
    end
    2: begin
      desc.opcode = OPC_ROOT_WR;
      desc.tree = $urandom_range(NUM_TREES - 1);
      desc.gen = soak_ring_gen();
      desc.write_b = 1'b1;
      desc.expect_status = STS_LIVE_GEN;
      code = LOG_DESC_LIVE_GEN;
    end
    default: begin
      desc.opcode = OPC_OVF_WR;
      desc.index = OVF_ENTRIES + $urandom_range(7);
      desc.write_a = 1'b1;
      desc.rule = random_rule(SOAK_ID_BASE - 1, SOAK_ACT_BASE);
      desc.expect_status = STS_RANGE;
      code = LOG_DESC_RANGE;
    end
  endcase
  what = $sformatf("soak_mix: refused descriptor %0d (opcode %02h)", cmd_prod, desc.opcode);
  index = cmd_prod;
  ring_submit(desc);
  ring_doorbell();
  host_wait_halt(status);
  check(status[1] && int'(status[15:8]) == code, $sformatf(
        "%s: STATUS %h, expected HALTED and HALT_CODE %02h", what, status, code));
  csr_expect(CSR_INT_STATUS, 32'h1, 32'h1, {what, ": INT_STATUS.HALT"});
  check(irq === 1'b1, {what, ": o_irq low with HALT pending and enabled"});

  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  ecc_log_pull();
  if (ecc_log_overflow) soak_log_overflow = 1'b1;
  found = 0;
  foreach (ecc_log[i]) begin
    if (ecc_log[i].code == code && int'(ecc_log[i].raw[55:40]) == index) begin
      found++;
      if (kind == 2)
        check(ecc_log[i].tree == desc.tree, $sformatf("%s: log tree %0d, expected %0d", what,
                                                      ecc_log[i].tree, desc.tree));
    end else soak_log_entry(ecc_log[i]);
  end
  ecc_log.delete();
  check(found == 1 || (found == 0 && soak_log_overflow), $sformatf(
        "%s: %0d log entries with code %02h, expected 1", what, found, code));
  host_wait_front_past(index);
  host_resume(1'b1, (index + 1) % cmd_size, what);
  soak_errors_made++;
endtask

// The completion ring fills while the host stops reading it, and the
// engine waits without a halt
task automatic soak_cpl_fill();
  bit [31:0] prod;
  bit [31:0] status;
  int full;
  longint start;
  ring_wait_idle();
  cpl_hold = 1'b1;
  wait_cycles(3 * poll_interval);
  full = (cpl_cons + cpl_size - 1) % cpl_size;
  for (int i = 0; i < cpl_size + 4; i++) ring_submit(host_parse("NOP"));
  ring_doorbell();
  start = tb_env::cycle;
  do begin
    wait_cycles(32);
    csr_read(CSR_CPL_PROD, prod);
  end while (int'(prod[15:0]) != full && tb_env::cycle - start < 20000);
  check(int'(prod[15:0]) == full, $sformatf(
        "soak_mix: CPL_PROD %0d with the completion ring stopped, expected %0d", prod[15:0], full));
  wait_cycles(400);
  csr_expect(CSR_CPL_PROD, 32'hffff, full, "soak_mix: CPL_PROD with the completion ring full");
  csr_read(CSR_STATUS, status);
  check(!status[1] && status[2], $sformatf(
        "soak_mix: STATUS %h with the completion ring full, expected busy and not halted", status));
  cpl_hold = 1'b0;
  ring_wait_idle();
  soak_fills++;
endtask

// Register side between COMMITs: event and ECC counts, the error log
task automatic soak_csr_side();
  int which;
  if ($urandom_range(1)) begin
    which = $urandom_range(2);
    soak_count_clear(which, $urandom_range(1));
  end
  for (int k = 0; k < 3; k++) if ($urandom_range(1)) soak_count_read(k);
  if ($urandom_range(3) == 0) begin
    csr_write(CSR_ECC_CORR_CNT, 0);
    csr_write(CSR_ECC_UNCORR_CNT, 0);
  end
  soak_log_pull();
  soak_count_settle(1'b0);
endtask

// ---------------------------------------------------------------------------
// One life: a table builder case up to COMMIT number commit_cap, with the
// extra operations between its descriptors, and maybe cut by a reset
// ---------------------------------------------------------------------------
task automatic soak_life(string name, bit cut, int commit_cap, int budget_keys);
  tb_desc descs[$];
  tb_rule epoch_rules[$][$];
  tb_rule all_rules[$];
  bit ovf_used[int];
  int act_last[int];
  int case_acts[$];
  int epochs;
  int commits;
  int ops;
  int reset_at;
  int first_commit;
  int last;
  bit error_done;
  bit fill_done;

  // Rule sets of the case, one per COMMIT. Names of actions must resolve at
  // each COMMIT, so the names that an earlier life's descriptors set go.
  tb_text::act_by_name.delete();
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
  if (epochs == 0) begin
    tb_rule rules[$];
    check(tb_text::read_rules({case_dir, "/", name, ".rules"}, rules), {"rule file of ", name});
    epoch_rules.push_back(rules);
    foreach (rules[i]) all_rules.push_back(rules[i]);
    epochs = 1;
  end
  check(tb_text::read_descs({case_dir, "/", name, ".desc"}, descs), {"descriptor file of ", name});

  // The walk ends at the capped COMMIT, and the reset comes while
  // descriptors after the first COMMIT are on the ring
  first_commit = -1;
  last = descs.size() - 1;
  commits = 0;
  foreach (descs[i]) begin
    if (descs[i].opcode != OPC_COMMIT) continue;
    if (first_commit < 0) first_commit = i;
    commits++;
    if (commits == commit_cap && last == descs.size() - 1) last = i;
  end
  if (commit_cap < epochs) epochs = commit_cap;
  reset_at = -1;
  if (cut) reset_at = (first_commit < last) ? $urandom_range(last, first_commit + 1) : last + 1;

  // Overflow entries and actions that the case leaves alone
  foreach (descs[i]) begin
    if (descs[i].opcode == OPC_OVF_WR) ovf_used[descs[i].index] = 1'b1;
    if (descs[i].opcode == OPC_ACT_WR) act_last[descs[i].index] = i;
  end
  for (int e = OVF_ENTRIES - 1; e >= 0 && soak_own.size() < SOAK_OWN_ENTRIES; e--)
    if (!ovf_used.exists(e)) soak_own.push_back(e);
  if (soak_own.size() > 0) soak_own_lives++;
  $display("soak_mix: case %s, %0d of its COMMITs, %0d descriptors, %0d own overflow entries%s",
           name, epochs, last + 1, soak_own.size(),
           reset_at >= 0 ? $sformatf(", reset at descriptor %0d", reset_at) : "");

  model.set_rules(epoch_rules[0]);
  commits = 0;
  ops = 0;
  error_done = 1'b0;
  fill_done = 1'b0;
  for (int i = 0; i <= last; i++) begin
    if (i == reset_at) begin
      for (int j = i; j < descs.size() && j < i + 40 && descs[j].opcode != OPC_COMMIT; j++)
        ring_submit(descs[j]);
      ring_doorbell();
      soak_traffic(all_rules);
      wait_cycles($urandom_range(200, 10));
      soak_ctr_reads();
      ring_doorbell();
      soak_reset();
      return;
    end
    if (descs[i].opcode != OPC_COMMIT) begin
      int inject;
      inject = (ops < 4 && $urandom_range(199) == 0) ? 1 : 0;
      if (inject > 0) begin
        soak_case_words(descs[i], inject);
        ops++;
      end
      soak_submit_injected(descs[i], inject);
      if ($urandom_range(31) == 0) ring_doorbell();
      continue;
    end

    // Extra operations in the window before the COMMIT
    case_acts.delete();
    foreach (act_last[a]) if (act_last[a] < i) case_acts.push_back(a);
    soak_ctr_reads();
    if (soak_own.size() > 0) soak_ovf_ops();
    soak_action_writes(!error_done);
    if ($urandom_range(2) == 0) soak_in_place(case_acts);
    if (!error_done || $urandom_range(3) == 0) soak_error_case();
    if (!fill_done || $urandom_range(5) == 0) soak_cpl_fill();
    error_done = 1'b1;
    fill_done = 1'b1;

    ring_submit(descs[i]);
    commits++;
    ring_doorbell();
    $display("soak_mix: COMMIT %0d of the case placed at cycle %0d, result %0d", commits,
             tb_env::cycle, sb.results);
    begin
      tb_rule keys_from[$];
      keys_from = all_rules;
      foreach (soak_own_rules[r]) keys_from.push_back(soak_own_rules[r]);
      soak_traffic(keys_from);
    end
    if (i == last && reset_at == last + 1) begin
      soak_reset();
      return;
    end
    soak_csr_side();
    if (commits < epochs) model.set_rules(epoch_rules[commits]);
  end
  check(commits == epochs, $sformatf("soak_mix: %0d COMMITs placed, expected %0d", commits, epochs));
  ring_wait_idle();
  begin
    tb_rule keys_from[$];
    keys_from = all_rules;
    foreach (soak_own_rules[r]) keys_from.push_back(soak_own_rules[r]);
    push_random_keys(keys_from, budget_keys, 75);
  end
  wait_cycles($urandom_range(400, 100));
  soak_ctr_reads();
  ring_doorbell();
endtask

task automatic test_soak_mix();
  string names[$];
  string choices[5] = '{"update", "wildcard_push", "insert_delete", "bank_rebuild", "random_small"};
  int lives;
  int keys;
  int commit_cap;
  bit [31:0] scrub_end;
  if (!$value$plusargs("LIVES=%d", lives)) lives = 2;
  if (!$value$plusargs("KEYS=%d", keys)) keys = 600;
  if (!$value$plusargs("COMMITS=%d", commit_cap)) commit_cap = 2;
  foreach (choices[i]) begin
    int fd;
    fd = $fopen({case_dir, "/", choices[i], ".desc"}, "r");
    if (fd == 0) continue;
    $fclose(fd);
    names.push_back(choices[i]);
  end
  check(names.size() > 0, {"soak_mix: no table builder case in ", case_dir});
  if (names.size() == 0) return;

  soak_bring_up(1'b1);
  for (int life = 0; life < lives; life++) begin
    string name;
    name = names[$urandom_range(names.size() - 1)];
    soak_life(name, life < lives - 1, commit_cap, keys);
    if (life < lives - 1) soak_bring_up(1'b0);
  end

  // Drain, then every count read has its results
  ring_wait_idle();
  wait_drain();
  soak_count_settle(1'b1);
  for (int k = 0; k < 3; k++) soak_count_read(k);
  soak_count_settle(1'b1);
  soak_log_pull();
  csr_read(CSR_SCRUB_POS, scrub_end);
  check(scrub_end != soak_scrub_start, $sformatf("soak_mix: SCRUB_POS still %h at the end", scrub_end));
  $display("soak_mix: drained at cycle %0d", tb_env::cycle);
  $display("soak_mix: %0d results, %0d resets, %0d refused descriptors, %0d ring fills, %0d counter reads",
           sb.results, soak_resets, soak_errors_made, soak_fills, soak_ctr_read_count);
  $display("soak_mix: %0d overflow writes, %0d in-place action rewrites, injections %0d single %0d double",
           soak_ovf_writes, soak_in_place_count, soak_injects[1], soak_injects[2]);
  $display("soak_mix: %0d count reads checked, %0d dropped by the reset, %0d clears",
           soak_count_checked, soak_count_dropped, soak_count_clears);
  foreach (soak_log_codes[c]) $display("soak_mix: %0d log entries of code %02h", soak_log_codes[c], c);

  // Every part of the mix ran
  check(soak_resets == lives - 1, $sformatf("soak_mix: %0d resets in %0d lives", soak_resets, lives));
  check(soak_errors_made >= lives && soak_fills >= lives, $sformatf(
        "soak_mix: %0d refused descriptors and %0d ring fills in %0d lives", soak_errors_made,
        soak_fills, lives));
  check(soak_own_lives == 0 || soak_ovf_writes > 0, $sformatf(
        "soak_mix: no overflow write in %0d lives with free entries", soak_own_lives));
  check(soak_count_checked > 0 && soak_ctr_read_count > 0 && soak_injects[1] + soak_injects[2] > 0,
        $sformatf("soak_mix: %0d count reads checked, %0d counter reads, %0d injections",
                  soak_count_checked, soak_ctr_read_count, soak_injects[1] + soak_injects[2]));
endtask

function automatic bit soak_test_known(string name);
  return name == "soak_mix" || name == "soak_mix_long";
endfunction

initial begin
  wait (started);
  if (selected == "soak_mix" || selected == "soak_mix_long") begin
    test_soak_mix();
    finish_test();
  end
end
