// Full-size tables through the command ring, included by cla_tb

function automatic bit full_read_ids(string path, ref int ids[$]);
  int fd;
  int id;
  string line;
  fd = $fopen(path, "r");
  if (fd == 0) return 1'b0;
  while ($fgets(line, fd) > 0) begin
    if (line.len() == 0 || line.getc(0) == "#") continue;
    if ($sscanf(line, "%d", id) == 1) ids.push_back(id);
  end
  $fclose(fd);
  return 1'b1;
endfunction

// Key files carry no length, so every key gets a random one for the byte counts
function automatic void full_read_keys(string path, ref key_item_t keys[$]);
  check(tb_text::read_keys(path, model.prof_offset, model.prof_width, keys), {"key file ", path});
  foreach (keys[i]) keys[i].tuser[18:3] = 16'($urandom_range(1518, 64));
endfunction

function automatic void full_push_range(key_item_t keys[$], int first, int last);
  for (int i = first; i < last && i < keys.size(); i++) u_parser.push(keys[i]);
endfunction

// The simulator may replay a run from the start and compare its output, so
// the phases print cycles only and make test-full reports the wall time
function automatic void full_phase(string name, string what, longint cycles);
  $display("%s: %s, %0d cycles, %0d results checked, %0d errors", name, what, cycles,
           sb.result_checks, sb.errors);
endfunction

// ---------------------------------------------------------------------------
// full_acl, full_fw: the case's table loaded whole, keys against the first
// epoch and a read of every counter reached, then the case's update
// transactions with keys running
// ---------------------------------------------------------------------------
// The case holds <case>.desc, <case>.e0.rules (the rules of the first
// COMMIT), and for every later COMMIT <case>.e<N>.added.rules and
// <case>.e<N>.deleted (rule ids), the change from the epoch before. Keys of
// the load are in <case>.keys with the rule the builder's linear search
// expects, keys of the updates in <case>.update.keys.
task automatic test_full_table();
  tb_desc descs[$];
  tb_rule epoch_rules[$][$];
  key_item_t load_keys[$];
  key_item_t update_keys[$];
  string dir;
  string name;
  string base;
  int first_commit;
  int commits;
  int chunk;
  int next_key;
  longint phase_start;

  if (!$value$plusargs("FULL_DIR=%s", dir)) begin
    check(1'b0, "no +FULL_DIR: make test-full writes the full-size cases");
    return;
  end
  if (!$value$plusargs("CASE=%s", name)) name = selected;
  base = {dir, "/", name};

  // Rule sets of every epoch
  begin
    tb_rule rules[$];
    check(tb_text::read_rules({base, ".e0.rules"}, rules), "rule file of epoch 0");
    epoch_rules.push_back(rules);
  end
  forever begin
    tb_rule previous[$];
    tb_rule added[$];
    tb_rule rules[$];
    int ids[$];
    bit gone[int];
    string stem;
    int fd;
    stem = {base, ".e", $sformatf("%0d", epoch_rules.size())};
    fd = $fopen({stem, ".added.rules"}, "r");
    if (fd == 0) break;
    $fclose(fd);
    check(tb_text::read_rules({stem, ".added.rules"}, added), {"rule file ", stem});
    check(full_read_ids({stem, ".deleted"}, ids), {"deleted rules of ", stem});
    foreach (ids[i]) gone[ids[i]] = 1'b1;
    previous = epoch_rules[epoch_rules.size()-1];
    foreach (previous[i]) if (!gone.exists(previous[i].id)) rules.push_back(previous[i]);
    check(rules.size() == previous.size() - gone.num(), $sformatf(
          "%s deletes %0d rules, %0d of them in the epoch before", stem, gone.num(),
          previous.size() - rules.size()));
    foreach (added[i]) rules.push_back(added[i]);
    epoch_rules.push_back(rules);
  end

  check(tb_text::read_descs({base, ".desc"}, descs), "descriptor file");
  first_commit = -1;
  for (int i = 0; i < descs.size() && first_commit < 0; i++)
    if (descs[i].opcode == OPC_COMMIT) first_commit = i;
  check(first_commit > 0, "the case has no COMMIT after its load");
  full_read_keys({base, ".keys"}, load_keys);
  full_read_keys({base, ".update.keys"}, update_keys);
  $display("%s: %0d rules in epoch 0, %0d epochs, %0d descriptors (%0d to the first COMMIT), %0d load keys, %0d update keys",
           name, epoch_rules[0].size(), epoch_rules.size(), descs.size(), first_commit + 1,
           load_keys.size(), update_keys.size());
  if (first_commit <= 0 || load_keys.size() == 0) return;

  // Load and COMMIT
  start_up();
  set_default_action(13'h0ff);
  model.set_rules(epoch_rules[0]);
  phase_start = tb_env::cycle;
  for (int i = 0; i <= first_commit; i++) ring_submit(descs[i]);
  ring_wait_idle(64'd50_000_000);
  full_phase(name, $sformatf("load of %0d descriptors", first_commit + 1),
             tb_env::cycle - phase_start);

  // Keys against the loaded table, then every counter reached
  u_parser.mode = u_parser.MODE_PATTERN;
  u_consumer.mode = u_consumer.READY_RANDOM;
  u_consumer.ready_pct = 90;
  phase_start = tb_env::cycle;
  push_keys(load_keys);
  wait_drain();
  full_phase(name, $sformatf("%0d load keys", load_keys.size()), tb_env::cycle - phase_start);
  counter_sums();
  full_phase(name, "counter reads after the load keys", tb_env::cycle - phase_start);
  if (epoch_rules.size() < 2) return;

  // Update transactions with keys running, a share of the keys per COMMIT
  phase_start = tb_env::cycle;
  model.set_rules(epoch_rules[1]);
  chunk = update_keys.size() / epoch_rules.size();
  full_push_range(update_keys, 0, chunk);
  next_key = chunk;
  commits = 1;
  for (int i = first_commit + 1; i < descs.size(); i++) begin
    ring_submit(descs[i]);
    if (descs[i].opcode == OPC_COMMIT) begin
      commits++;
      ring_doorbell();
      full_push_range(update_keys, next_key, next_key + chunk);
      next_key += chunk;
      if (commits < epoch_rules.size()) model.set_rules(epoch_rules[commits]);
    end
  end
  ring_wait_idle(64'd50_000_000);
  full_push_range(update_keys, next_key, update_keys.size());
  wait_drain();
  check(commits == epoch_rules.size(), $sformatf("%0d COMMITs for %0d epochs", commits,
                                                 epoch_rules.size()));
  full_phase(name, $sformatf("%0d update descriptors and %0d COMMITs under %0d keys",
                             descs.size() - first_commit - 1, commits - 1, update_keys.size()),
             tb_env::cycle - phase_start);
endtask

function automatic bit full_test_known(string name);
  case (name)
    "full_acl": return 1'b1;
    "full_fw": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

initial begin
  wait (started);
  if (full_test_known(selected)) begin
    test_full_table();
    finish_test();
  end
end
