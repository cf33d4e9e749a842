// Scrub tests that stop the scrubber before its pass ends, included by cla_tb

// ---------------------------------------------------------------------------
// ecc_scrub_part: the first part of a pass with keys in 119 of 120 cycles
// ---------------------------------------------------------------------------
// Set-up, key pattern and broken counter pair are those of ecc_scrub_pass,
// but we stop the scrubber once both copies of the pair are corrected. The
// counter walk takes copy A of every pair before copy B, so this covers the
// whole of copy A and takes about half the cycles of a pass. Every counter
// word waits for one free cycle in 120, and a corrected one for a second
// one for its write-back, so each copy has a bound of its own.
//
// ecc_scrub_part_early breaks pair 0x100 instead and stops once copy A of it
// is reported. Copy B then still holds its error, which a readback shows.
function automatic int scrub_part_pair(bit early);
  if (early) return COUNTER_COUNT > 'h200 ? 'h100 : COUNTER_COUNT / 4;
  return COUNTER_COUNT > 'h600 ? 'h600 : COUNTER_COUNT / 2;
endfunction

// Cycles within which the counter walk scrubs its first words, at one free
// cycle in 120, with the offer slack of the whole-pass bound
function automatic longint scrub_part_bound(longint words);
  return 120 * (words + 4) + 8 * words + 20000;
endfunction

task automatic test_ecc_scrub_part();
  tb_rule none[$];
  bit early;
  int copies;
  int pair;
  longint bound[2];
  longint seen[2];
  longint start;
  longint stalls_start;
  longint keys_start;
  bit [31:0] passes;
  bit [31:0] position;
  ecc_loc_t loc[2];

  start_up();
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  early = selected == "ecc_scrub_part_early";
  copies = early ? 1 : 2;
  pair = scrub_part_pair(early);
  set_default_action(ECC_MISS_ACTION);
  submit_text("ACT_WR index=0x41 rec=0x00ecc000c0de0041");
  submit_text("COMMIT");
  ring_wait_idle();
  ecc_submit($sformatf("CTR_RD ctr=0x%0h clear=1", pair), 1);
  ecc_clear_counts();
  for (int c = 0; c < 2; c++) begin
    loc[c]  = ecc_loc(TBL_COUNTER, -1, c, -1, pair, ecc_syndrome(88, 1));
    seen[c] = -1;
  end
  bound[0] = scrub_part_bound(pair + 1);
  bound[1] = scrub_part_bound(COUNTER_COUNT + pair + 1);

  // Keys that miss every tree
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_PATTERN;
  u_parser.pattern_on = 119;
  u_parser.pattern_period = 120;

  // The key gaps fall in slots of copy A, so the scrubs of copy B wait for
  // the parity hold. The early form moves the gaps by one cycle, into the
  // slots of copy B, so that the scrubs of copy A wait for it instead.
  if (early) u_parser.phase++;
  ecc_feeding = 1'b1;
  fork
    ecc_feed(none);
  join_none
  repeat (1000) @(posedge clk);
  stalls_start = u_parser.stall_cycles;
  keys_start   = u_parser.sent;

  // Scrub until the copies are reported or the last one's bound has passed
  csr_write(CSR_SCRUB_PASS, 0);
  csr_write(CSR_SCRUB_CTRL, 32'h1);
  start = tb_env::cycle;
  while (seen[copies-1] < 0 && tb_env::cycle - start <= bound[copies-1]) begin
    repeat (256) @(posedge clk);
    ecc_log_pull();
    for (int c = 0; c < 2; c++)
    if (seen[c] < 0 && ecc_log_count(LOGC_SCRUB_CORR, loc[c]) > 0) seen[c] = tb_env::cycle - start;
  end
  csr_write(CSR_SCRUB_CTRL, 0);
  csr_read(CSR_SCRUB_POS, position);
  csr_read(CSR_SCRUB_PASS, passes);
  $display("ecc_scrub_part: stopped after %0d cycles at SCRUB_POS %h, %0d passes",
           tb_env::cycle - start, position, passes);
  $display("ecc_scrub_part: %0d keys while scrubbing", u_parser.sent - keys_start);
  $display("MEASURE scrub_part_copy_a %0d", seen[0]);
  if (!early) $display("MEASURE scrub_part_copy_b %0d", seen[1]);
  $display("MEASURE scrub_part_stalls %0d", u_parser.stall_cycles - stalls_start);
  if (early)
    check(u_parser.stall_cycles > stalls_start,
          "ecc_scrub_part: no key slot taken by the parity hold for copy A");
  for (int c = 0; c < copies; c++)
    check(seen[c] >= 0 && seen[c] <= bound[c], $sformatf(
          "ecc_scrub_part: SCRUB_CORR of counter 0x%0h copy %0d after %0d cycles, bound %0d",
          pair,
          c,
          seen[c],
          bound[c]
          ));
  check(seen[0] < seen[1] || seen[1] < 0, $sformatf(
        "ecc_scrub_part: copy B reported at %0d cycles, before copy A at %0d", seen[1], seen[0]));

  ecc_feeding = 1'b0;
  u_parser.flush();
  wait_drain();
  ecc_log_pull();

  // Exactly the corrections of the copies scrubbed, and those read clean
  for (int c = 0; c < 2; c++)
    check(ecc_log_count(LOGC_SCRUB_CORR, loc[c]) == (c < copies), $sformatf(
          "ecc_scrub_part: %0d SCRUB_CORR entries for counter 0x%0h copy %0d",
          ecc_log_count(
              LOGC_SCRUB_CORR, loc[c]
          ),
          pair,
          c
          ));
  check(ecc_log.size() == copies && !ecc_log_overflow, $sformatf(
        "ecc_scrub_part: %0d log entries (overflow %0d), expected %0d",
        ecc_log.size(),
        ecc_log_overflow,
        copies
        ));
  foreach (ecc_log[i]) $display("ecc_scrub_part: log %s", ecc_entry_text(ecc_log[i]));
  ecc_expect_tables(TBL_COUNTER, copies, 0, "ecc_scrub_part");
  for (int c = 0; c < copies; c++) model.counters.set_state(pair, c, ECC_GOOD);
  ecc_expect_read(TBL_COUNTER, 0, 0, 0, pair, '0, 2'b00, "counter copy A after the scrub");
  ecc_expect_read(TBL_COUNTER, 0, 0, 1, pair, '0, early ? 2'b01 : 2'b00, early ?
                  "counter copy B, not yet scrubbed" : "counter copy B after the scrub");
endtask

// ---------------------------------------------------------------------------
// scrub_action_race: a host write and a scrub of one action word, with keys
// reading that word in the cycles around both
// ---------------------------------------------------------------------------
// Keys come on every cycle and UPD_SHARE is 0, so the action memory is free
// only in the key gaps we place. A gap of two cycles lets the action walk
// finish one clean word, and a word with a single-bit error takes one gap to
// read and one to write back. The walk therefore holds a known word while
// the keys run without gaps.
//
// Action 0x40 + 4j is the raced word of step j and the word before it is a
// marker. Both hold a single-bit error, and the two words after the raced
// one stay clean, so that the walk can overrun a step by two words. With
// the keys off every broken word, a scrub report is the only thing that
// moves ECC_CORR_T of the actions, so a report tells us that the walk has
// reached the marker. We then ring ACT_WR of a new raced record and place a
// gap at a swept offset from the doorbell. Every third step also gets a gap
// before the doorbell, so that the scrub has read the old word and waits
// for its write-back when the host write arrives. Overflow entry e sends
// keys with DP 100 + e to action 0x3f + e, and the keys around every gap
// read the raced word and its neighbours. A build with fewer than 16
// overflow entries sends them there through rules of tree 0 instead.
//
// scrub_action_race_short starts at action 8 and takes six steps, whose
// offsets are three cycles apart instead of one.
//
// The record is rewritten while keys of the live generation read it, which
// the host normally avoids. The scoreboard then takes the old or the new
// record from keys accepted before the completion was seen, and only the new
// one after it. A scrub write-back that overtook the host write leaves the
// old record, which the later keys and the readback show.
localparam int SAR_STEPS_MAX = 24;
localparam int SAR_DP = 100;
localparam int SAR_MISS_DP = 60000;
localparam int SAR_SPACING = 64;
localparam int SAR_READ_GAP = 32;
localparam int SAR_UNIT_LIMIT = 300;
// The full form sweeps 16 offsets one cycle apart. With fewer steps the
// offsets spread over the same span, so that both orders still occur.
localparam int SAR_SWEEP = 16;

int sar_first;
int sar_words;
int sar_open;
bit sar_tree;

// Key of the doorbell, far enough into the step for a gap placed LATENCY
// cycles ahead of it
function automatic int sar_doorbell();
  return LATENCY + 32;
endfunction

function automatic int sar_miss_action();
  return sar_first + 4 * SAR_STEPS_MAX + 8;
endfunction

// Words from the first marker up, rule or overflow entry e for word e + 0x3f
// (e + 7 in the short form)
function automatic int sar_word(int entry);
  return sar_first - 1 + entry;
endfunction

// Levels of the tree that takes the place of the bank: four children a
// node, and BUCKET_STAGES rules a leaf
function automatic int sar_tree_levels();
  int levels;
  levels = 1;
  while ((4 ** levels) * BUCKET_STAGES < sar_words) levels++;
  return levels;
endfunction

function automatic tb_rule sar_rule(int entry);
  tb_rule rule;
  rule = new();
  rule.id = entry + 1;
  rule.prio = 1;
  rule.act_index = sar_word(entry);
  for (int f = 0; f < NUM_FIELDS; f++)
  if (field_name(f) == "DP") begin
    rule.op_a[f] = SAR_DP + entry;
    rule.op_b[f] = SAR_DP + entry;
  end
  return rule;
endfunction

function automatic int sar_leaf_mask(int leaf);
  int used;
  used = sar_words - leaf * BUCKET_STAGES;
  if (used > BUCKET_STAGES) used = BUCKET_STAGES;
  return (1 << used) - 1;
endfunction

// Rule e in slot e % BUCKET_STAGES of leaf and bucket e / BUCKET_STAGES.
// Each node cuts DP three times into four children, which cover equal runs
// of leaves.
task automatic sar_tree_shared();
  int levels;
  levels = sar_tree_levels();
  for (int e = 0; e < sar_words; e++)
    submit_text($sformatf("RULE_WR tree=0 stage=%0d bucket=%0d id=%0d prio=1 DP=%0d act=%0d",
                          e % BUCKET_STAGES, e / BUCKET_STAGES, e + 1, SAR_DP + e, sar_word(e)));
  for (int leaf = 0; leaf * BUCKET_STAGES < sar_words; leaf++)
    submit_text($sformatf("LEAF_WR tree=0 index=%0d bucket=%0d mask=0x%0h", leaf, leaf,
                          sar_leaf_mask(leaf)));
  for (int level = 0; level < levels; level++)
  for (int index = 0; index < 4 ** level; index++) begin
    int span;
    int first;
    span  = 4 ** (levels - level - 1);
    first = 4 * index * span;
    submit_text($sformatf("NODE_WR tree=0 level=%0d index=%0d cut=DP:%0d,DP:%0d,DP:%0d child=%s",
                          level, index, SAR_DP + (first + span) * BUCKET_STAGES - 1,
                          SAR_DP + (first + 2 * span) * BUCKET_STAGES - 1,
                          SAR_DP + (first + 3 * span) * BUCKET_STAGES - 1,
                          level == levels - 1 ? "L,L,E,L,E,E,E,L" : "I,I,E,I,E,E,E,I"));
  end
endtask

task automatic sar_tree_generation(int gen);
  int levels;
  levels = sar_tree_levels();
  for (int leaf = 0; leaf * BUCKET_STAGES < sar_words; leaf++)
    submit_text($sformatf("RULE_WR tree=0 stage=0 bucket=%0d vis=0x%0h gen=%0d", leaf,
                          sar_leaf_mask(leaf), gen));
  for (int level = 0; level < levels; level++)
  for (int index = 0; index < 4 ** level; index++)
    if (level == levels - 1)
      submit_text($sformatf("NODE_WR tree=0 level=%0d index=%0d lbase=%0d gen=%0d", level, index,
                            4 * index, gen));
    else
      submit_text($sformatf("NODE_WR tree=0 level=%0d index=%0d nbase=%0d:%0d gen=%0d", level,
                            index, level + 1, 4 * index, gen));
  submit_text($sformatf("ROOT_WR tree=0 root=0:0 gen=%0d", gen));
endtask

function automatic bit sar_broken(int entry);
  return entry % 4 < 2;
endfunction

function automatic bit [63:0] sar_record(int word, bit fresh);
  return {fresh ? 16'h0e30 : 16'h01d0, 16'(word), 32'h5a5a_0000 | 32'(word)};
endfunction

// Keys of entry e read action 0x3f + e, a few of them the neighbours
function automatic key_item_t sar_key(int entry, int position, int gap);
  int e;
  e = entry;
  if (entry >= 0 && position % 4 == 3 && entry + 1 < sar_words) e = entry + 1;
  if (entry > 0 && position % 8 == 5) e = entry - 1;
  return ecc_key(entry < 0 ? SAR_MISS_DP : SAR_DP + e, gap);
endfunction

// Polls until fewer than SAR_SPACING keys are queued, so that the next push
// follows the queue without a gap of its own. Keys accepted after the raced
// write's completion is seen must show the new record.
task automatic sar_wait_low();
  while (u_parser.pending() >= SAR_SPACING) begin
    @(posedge clk);
    if (sar_open >= 0 && cpl_expect.size() == 0 && sb.in_place_until[sar_open] > tb_env::cycle)
      sb.in_place_until[sar_open] = tb_env::cycle;
  end
endtask

// A two-cycle gap and enough keys behind it for the gap to pass the action
// memory, and for a scrub report to show, before the next push
task automatic sar_unit(int entry);
  for (int i = 0; i < LATENCY + 2 * SAR_SPACING; i++)
    u_parser.push(sar_key(entry, i, i == 0 ? 2 : 0));
  sar_wait_low();
endtask

// Keys with no gap, at least the given number of them
task automatic sar_hold(int entry, int count);
  for (int done = 0; done < count; done += SAR_SPACING) begin
    for (int i = 0; i < SAR_SPACING; i++) u_parser.push(sar_key(entry, i, 0));
    sar_wait_low();
  end
endtask

task automatic sar_table_count(output int count);
  bit [31:0] value;
  csr_read(CSR_ECC_CORR_T + 12'(8 * TBL_ACTION), value);
  count = int'(value);
endtask

// Scrub reports of actions so far. A lookup that meets a corrected action
// counts in both registers, a scrub only in ECC_CORR_T, so the keys must be
// off the broken words while we read.
task automatic sar_scrub_reports(output int reports);
  bit [31:0] lookup_count;
  sar_table_count(reports);
  csr_read(CSR_ECC_CORR_CNT, lookup_count);
  reports -= int'(lookup_count);
endtask

// Gaps with the keys off the broken words until the next marker reports
task automatic sar_to_marker(output int gaps);
  int count;
  int count_start;
  sar_hold(-1, 2 * LATENCY + SAR_SPACING);
  sar_table_count(count_start);
  count = count_start;
  gaps = 0;
  while (count == count_start && gaps < SAR_UNIT_LIMIT) begin
    sar_unit(-1);
    gaps++;
    sar_table_count(count);
  end
endtask

task automatic test_scrub_action_race();
  tb_rule rules[$];
  bit short_form;
  int steps;
  int spacing;
  int plain_steps;
  int meet;
  int gaps;
  int reports;
  int reports_start;
  int order_count[2][2];
  int family_count[2];
  bit report_at_read;

  short_form = selected == "scrub_action_race_short";
  sar_first = short_form ? 8 : 'h40;
  spacing = short_form ? 3 : 1;
  steps = OVF_ENTRIES / 4 < SAR_STEPS_MAX ? OVF_ENTRIES / 4 : SAR_STEPS_MAX;
  sar_tree = steps < 4;
  if (sar_tree) steps = SAR_STEPS_MAX;
  if (short_form) steps = 6;
  if ($value$plusargs("SAR_STEPS=%d", gaps) && gaps < steps) steps = gaps;
  sar_words = 4 * steps;
  plain_steps = steps - (steps + 1) / 3;
  if (!short_form && plain_steps > 0) spacing = (SAR_SWEEP + plain_steps - 1) / plain_steps;
  if (!$value$plusargs("SAR_MEET=%d", meet)) meet = 30 - (LATENCY - 7);
  start_up();
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  if (sar_tree && sar_tree_levels() >= NODE_STAGES) begin
    check(1'b0, $sformatf("scrub_action_race: %0d rules need more than %0d levels", sar_words,
                          NODE_STAGES));
    return;
  end

  // Actions first, markers and raced words with a single-bit error, then the
  // bank or the tree in both generations
  csr_write(CSR_UPD_SHARE, 0);
  rules.delete();
  if (sar_tree) for (int e = 0; e < sar_words; e++) rules.push_back(sar_rule(e));
  model.set_rules(rules);
  set_default_action(sar_miss_action());
  submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", sar_miss_action(),
                        sar_record(sar_miss_action(), 1'b1)));
  for (int e = 0; e < sar_words; e++)
    ecc_submit($sformatf("ACT_WR index=%0d rec=0x%016h", sar_word(e), sar_record(sar_word(e), 1'b0)),
               sar_broken(e));
  if (sar_tree) sar_tree_shared();
  for (int g = 1; g >= 0; g--) begin
    if (sar_tree) sar_tree_generation(g);
    else
      for (int e = 0; e < sar_words; e++)
        submit_text($sformatf("OVF_WR tree=0 index=%0d id=%0d prio=1 DP=%0d act=%0d vis=1 gen=%0d",
                              e, e + 1, SAR_DP + e, sar_word(e), g));
    submit_text("COMMIT");
    ring_wait_idle();
  end
  ecc_clear_counts();

  // Keys on every cycle through the whole pipeline before the scrubber
  // starts, so that the action walk waits at word 0 for the first gap
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  sar_open = -1;
  sar_hold(-1, 2 * LATENCY + SAR_SPACING);
  csr_write(CSR_SCRUB_CTRL, 32'h1);
  foreach (order_count[i, j]) order_count[i][j] = 0;
  family_count = '{0, 0};

  // The words below the first marker are clean, so it reports at gap
  // sar_first if a scrub reports when it reads, or at the next gap if when
  // it writes back
  sar_to_marker(gaps);
  check(gaps == sar_first || gaps == sar_first + 1, $sformatf(
        "scrub_action_race: the first marker reported after %0d gaps, expected %0d or %0d", gaps,
        sar_first, sar_first + 1));
  report_at_read = gaps == sar_first;
  $display("scrub_action_race: first marker reported after %0d gaps", gaps);

  for (int j = 0; j < steps; j++) begin
    int entry;
    int word;
    int offset;
    int gap;
    bit read_first;
    longint base;
    entry = 4 * j + 1;
    word = sar_word(entry);
    read_first = j % 3 == 1;
    offset = meet + spacing * ((read_first ? 2 * family_count[1] : family_count[0]) - plain_steps / 2);
    gap = 1 + (j / 3) % 3;
    family_count[read_first]++;

    // The marker's write-back, then the raced word waits in the unit
    if (j > 0) begin
      sar_to_marker(gaps);
      check(gaps <= 4 + !report_at_read, $sformatf(
            "scrub_action_race: the marker before action %0d took %0d gaps", word, gaps));
    end
    if (report_at_read) sar_unit(-1);
    sar_hold(-1, 2 * LATENCY + SAR_SPACING);
    sar_scrub_reports(reports_start);

    // Descriptor first, then the keys with the doorbell and the gap at the
    // offset from it
    submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", word, sar_record(word, 1'b1)));
    sb.in_place_record[word] = sar_record(word, 1'b1);
    sb.in_place_until[word] = longint'(1) << 62;
    sar_open = word;
    base = u_parser.sent + u_parser.pending();
    for (int i = 0; i < sar_doorbell() + (offset > 0 ? offset : 0) + SAR_SPACING; i++) begin
      int gap_here;
      gap_here = 0;
      if (read_first && i == SAR_READ_GAP) gap_here = 1;
      if (i == sar_doorbell() + offset) gap_here = gap;
      u_parser.push(sar_key(entry, i, gap_here));
    end
    while (u_parser.sent < base + sar_doorbell()) @(posedge clk);
    ring_doorbell();

    // Gaps until the write has completed. A scrub that the write cancelled
    // reads the clean word in a later gap and reports nothing, and the two
    // clean words after the raced one take any gap beyond that.
    gaps = 0;
    while (cpl_expect.size() > 0 && gaps++ < SAR_UNIT_LIMIT) sar_unit(entry);
    check(cpl_expect.size() == 0, $sformatf(
          "scrub_action_race: ACT_WR of action %0d not complete after %0d gaps", word, gaps));
    sar_hold(-1, 2 * LATENCY + SAR_SPACING);
    sar_open = -1;
    sar_scrub_reports(reports);
    order_count[read_first][reports > reports_start]++;
    $display("scrub_action_race: action %0d rung at cycle %0d, gap of %0d at key %0d from it%s: %s",
             word, tb_env::cycle, gap, offset, read_first ? " after a read gap" : "",
             reports > reports_start ? "scrub first" : "host first");
    check(reports - reports_start <= 1, $sformatf(
          "scrub_action_race: %0d scrub reports for action %0d", reports - reports_start, word));
  end

  csr_write(CSR_SCRUB_CTRL, 0);
  u_parser.flush();
  wait_drain();
  ecc_log_pull();

  // Raced records as the host wrote them, the rest as loaded, all clean
  for (int e = 0; e < sar_words; e++)
    ecc_expect_read(TBL_ACTION, 0, 0, 0, sar_word(e), 512'(sar_record(sar_word(e), e % 4 == 1)),
                    2'b00, "scrub_action_race");

  // Log entries only of the broken words' single-bit errors
  foreach (ecc_log[i]) begin
    ecc_entry_t entry;
    entry = ecc_log[i];
    check((entry.code == LOGC_SCRUB_CORR || entry.code == LOGC_LOOKUP_CORR) &&
          entry.table_code == TBL_ACTION && entry.index >= sar_word(0) &&
          entry.index < sar_word(sar_words) && sar_broken(entry.index - sar_word(0)) &&
          entry.syndrome == ecc_syndrome(64, 1),
          $sformatf("scrub_action_race: log entry %s", ecc_entry_text(entry)));
  end

  $display("MEASURE scrub_action_race_host_first %0d", order_count[0][0] + order_count[1][0]);
  $display("MEASURE scrub_action_race_scrub_first %0d", order_count[0][1] + order_count[1][1]);
  $display("scrub_action_race: no read gap %0d host first, %0d scrub first; read gap %0d and %0d",
           order_count[0][0], order_count[0][1], order_count[1][0], order_count[1][1]);
  check(order_count[0][0] > 0 && order_count[0][1] > 0,
        "scrub_action_race: the offsets without a read gap did not give both orders");
endtask

function automatic bit scrub_test_known(string name);
  return name == "ecc_scrub_part" || name == "ecc_scrub_part_early" ||
      name == "scrub_action_race" || name == "scrub_action_race_short";
endfunction

initial begin
  wait (started);
  if (selected == "ecc_scrub_part" || selected == "ecc_scrub_part_early") begin
    test_ecc_scrub_part();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "scrub_action_race" || selected == "scrub_action_race_short") begin
    test_scrub_action_race();
    finish_test();
  end
end
