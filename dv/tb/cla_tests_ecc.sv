// Error correction, error log and scrubber tests, included by cla_tb

localparam bit [63:0] ECC_RDBK_ADDR = 64'h0000_0003_0000_0000;
localparam int ECC_HIT_ACTION = 'h40;
localparam int ECC_MISS_ACTION = 'h41;
localparam int ECC_FAR_ACTION = 'h42;
localparam int ECC_BUCKET = 5;

// Words the tests break, one per table kind; OVF_VIS is the visibility bit
// of an overflow entry, which reports as table OVF
typedef enum int {
  EW_NODE,
  EW_BASE,
  EW_LEAF,
  EW_ROOT,
  EW_SLOT,
  EW_VIS,
  EW_ACTION,
  EW_OVF,
  EW_OVF_VIS,
  EW_COUNTER
} ecc_word_e;

typedef struct {
  int code;
  int tree;
  int table_code;
  int stage;
  int gen;
  int index;
  int desc_index;
  int syndrome;
  bit [63:0] raw;
} ecc_entry_t;

// Expected location; -1 leaves a field unchecked
typedef struct {
  int table_code;
  int tree;
  int stage;
  int gen;
  int index;
  int syndrome;
} ecc_loc_t;

ecc_entry_t ecc_log[$];
bit ecc_log_overflow;

// ---------------------------------------------------------------------------
// Code and word sizes, from the error correction code page
// ---------------------------------------------------------------------------
function automatic int ecc_hamming_bits(int data_bits);
  int r;
  r = 0;
  while ((1 << r) < data_bits + r + 1) r++;
  return r;
endfunction

function automatic int ecc_position(int data_bit);
  int code;
  int count;
  code  = 2;
  count = -1;
  while (count < data_bit) begin
    code++;
    if ((code & (code - 1)) != 0) count++;
  end
  return code;
endfunction

// Syndrome of segment 0 after ECC_INJECT flips stored bit 0 (1) or stored
// bits 0 and 1 (2) of a word with data_bits data bits
function automatic int ecc_syndrome(int data_bits, int inject);
  int k;
  int r;
  int hamming;
  int parity;
  k = data_bits > 64 ? 64 : data_bits;
  r = ecc_hamming_bits(k);
  hamming = 0;
  parity = 0;
  for (int s = 0; s < inject; s++) begin
    if (s < k) hamming ^= ecc_position(s);
    else if (s - data_bits < r) hamming ^= 1 << (s - data_bits);
    parity ^= 1;
  end
  return hamming | (parity << r);
endfunction

function automatic int ecc_table_of(ecc_word_e word);
  case (word)
    EW_NODE: return TBL_NODE;
    EW_BASE: return TBL_BASE;
    EW_LEAF: return TBL_LEAF;
    EW_ROOT: return TBL_ROOT;
    EW_SLOT: return TBL_SLOT;
    EW_VIS: return TBL_VIS;
    EW_ACTION: return TBL_ACTION;
    EW_COUNTER: return TBL_COUNTER;
    default: return TBL_OVF;
  endcase
endfunction

function automatic int ecc_data_bits(ecc_word_e word);
  case (word)
    EW_NODE: return 27 + 3 * FIELD_MAX_W;
    EW_BASE: return 30;
    EW_LEAF: return 32;
    EW_ROOT: return 20;
    EW_SLOT, EW_OVF: return slot_prio_offset() + 46;
    EW_VIS: return BUCKET_STAGES;
    EW_ACTION: return 64;
    EW_OVF_VIS: return 1;
    default: return 88;
  endcase
endfunction

// Readback width of a table, the overflow entry with both visibility bits
function automatic int ecc_readback_bits(int table_code);
  case (table_code)
    TBL_NODE: return 27 + 3 * FIELD_MAX_W;
    TBL_BASE: return 30;
    TBL_LEAF: return 32;
    TBL_ROOT: return 20;
    TBL_SLOT: return slot_prio_offset() + 46;
    TBL_VIS: return BUCKET_STAGES;
    TBL_ACTION: return 64;
    TBL_OVF: return slot_prio_offset() + 48;
    default: return 88;
  endcase
endfunction

function automatic string ecc_word_name(ecc_word_e word);
  return word.name();
endfunction

function automatic ecc_loc_t ecc_loc(int table_code, int tree, int stage, int gen, int index,
                                     int syndrome);
  ecc_loc_t loc;
  loc.table_code = table_code;
  loc.tree = tree;
  loc.stage = stage;
  loc.gen = gen;
  loc.index = index;
  loc.syndrome = syndrome;
  return loc;
endfunction

// ---------------------------------------------------------------------------
// Registers and the error log
// ---------------------------------------------------------------------------
function automatic ecc_entry_t ecc_decode(bit [63:0] raw);
  ecc_entry_t entry;
  entry.raw = raw;
  entry.code = int'(raw[7:0]);
  entry.tree = int'(raw[11:8]);
  entry.table_code = int'(raw[15:12]);
  entry.stage = int'(raw[20:16]);
  entry.gen = int'(raw[21]);
  entry.index = int'(raw[39:24]);
  entry.desc_index = int'(raw[55:40]);
  entry.syndrome = int'(raw[63:56]);
  return entry;
endfunction

// Moves every entry the log holds into ecc_log and clears OVERFLOW
task automatic ecc_log_pull();
  bit [31:0] status;
  bit [31:0] low;
  bit [31:0] high;
  csr_read(CSR_ERR_LOG_STATUS, status);
  if (status[31]) begin
    ecc_log_overflow = 1'b1;
    csr_write(CSR_ERR_LOG_STATUS, 32'h8000_0000);
  end
  for (int i = 0; i < int'(status[4:0]); i++) begin
    csr_read(CSR_ERR_LOG_LO, low);
    csr_read(CSR_ERR_LOG_HI, high);
    ecc_log.push_back(ecc_decode({high, low}));
  end
endtask

function automatic bit ecc_entry_is(ecc_entry_t entry, int code, ecc_loc_t loc);
  return entry.code == code && entry.table_code == loc.table_code &&
      (loc.tree < 0 || entry.tree == loc.tree) && (loc.stage < 0 || entry.stage == loc.stage) &&
      (loc.gen < 0 || entry.gen == loc.gen) && (loc.index < 0 || entry.index == loc.index) &&
      (loc.syndrome < 0 || entry.syndrome == loc.syndrome);
endfunction

function automatic string ecc_entry_text(ecc_entry_t entry);
  return $sformatf(
      "%016h (code %02h tree %0d table %0d stage %0d gen %0d index %0d syndrome %02h)",
      entry.raw,
      entry.code,
      entry.tree,
      entry.table_code,
      entry.stage,
      entry.gen,
      entry.index,
      entry.syndrome
  );
endfunction

function automatic string ecc_loc_text(int code, ecc_loc_t loc);
  return $sformatf(
      "code %02h tree %0d table %0d stage %0d gen %0d index %0d syndrome %02h",
      code,
      loc.tree,
      loc.table_code,
      loc.stage,
      loc.gen,
      loc.index,
      loc.syndrome
  );
endfunction

// Number of pulled entries with this code and location
function automatic int ecc_log_count(int code, ecc_loc_t loc);
  int count;
  count = 0;
  foreach (ecc_log[i]) if (ecc_entry_is(ecc_log[i], code, loc)) count++;
  return count;
endfunction

task automatic ecc_expect_count(bit [11:0] addr, int expected, string what);
  bit [31:0] value;
  csr_read(addr, value);
  check(int'(value) == expected, $sformatf(
        "%s: CSR 0x%03h reads %0d, expected %0d", what, addr, value, expected));
endtask

// Clears every ECC count and the interrupt bits
task automatic ecc_clear_counts();
  csr_write(CSR_ECC_CORR_CNT, 0);
  csr_write(CSR_ECC_UNCORR_CNT, 0);
  for (int k = 0; k <= TBL_COUNTER; k++) begin
    csr_write(CSR_ECC_CORR_T + 12'(8 * k), 0);
    csr_write(CSR_ECC_UNCORR_T + 12'(8 * k), 0);
  end
  csr_write(CSR_INT_STATUS, 32'h7f);
endtask

// Per-table counts: table_code counts corrected and uncorrectable, every other table zero
task automatic ecc_expect_tables(int table_code, int corrected, int uncorrectable, string what);
  for (int k = 0; k <= TBL_COUNTER; k++) begin
    ecc_expect_count(CSR_ECC_CORR_T + 12'(8 * k), k == table_code ? corrected : 0, $sformatf(
                     "%s: ECC_CORR_T[%0d]", what, k));
    ecc_expect_count(CSR_ECC_UNCORR_T + 12'(8 * k), k == table_code ? uncorrectable : 0, $sformatf(
                     "%s: ECC_UNCORR_T[%0d]", what, k));
  end
endtask

// One TBL_RD through the ring, returning the data and the ECC flags
task automatic ecc_tbl_read(input int table_code, input int tree, input bit gen, input int stage,
                            input int index, output bit [511:0] data, output bit [1:0] flags);
  tb_desc read;
  bit [1023:0] block;
  int earlier;
  read = new();
  read.opcode = OPC_TBL_RD;
  read.table_code = table_code;
  read.tree = tree;
  read.gen = gen;
  read.stage = stage;
  read.index = index;
  read.rdbk_addr = ECC_RDBK_ADDR;
  u_mem.write_block(ECC_RDBK_ADDR, {16{64'hdead_beef_0bad_f00d}}, 64);
  earlier = cpl_log.size();
  ring_submit(read);
  ring_wait_idle();
  block = u_mem.read_block(ECC_RDBK_ADDR, 64);
  data  = block[511:0];
  flags = 2'b00;
  check(cpl_log.size() == earlier + 1, $sformatf(
        "TBL_RD table %0d index %0d: %0d completions", table_code, index, cpl_log.size() - earlier
        ));
  if (cpl_log.size() > earlier) flags = cpl_log[earlier][33:32];
endtask

function automatic bit [511:0] ecc_cut(bit [511:0] word, int bits);
  for (int b = bits; b < 512; b++) word[b] = 1'b0;
  return word;
endfunction

// A TBL_RD that must return data with the given flags (uncorrectable words
// have undefined data)
task automatic ecc_expect_read(int table_code, int tree, bit gen, int stage, int index,
                               bit [511:0] expected, bit [1:0] flags_expected, string what);
  bit [511:0] data;
  bit [  1:0] flags;
  ecc_tbl_read(table_code, tree, gen, stage, index, data, flags);
  check(flags == flags_expected, $sformatf(
        "%s: TBL_RD table %0d index %0d flags uncorrectable,corrected = %b, expected %b",
        what,
        table_code,
        index,
        flags,
        flags_expected
        ));
  if (!flags_expected[1])
    check(ecc_cut(data, ecc_readback_bits(table_code)) == ecc_cut(
          expected, ecc_readback_bits(table_code)), $sformatf(
          "%s: TBL_RD table %0d index %0d reads %h, expected %h",
          what,
          table_code,
          index,
          ecc_cut(
              data, ecc_readback_bits(table_code)
          ),
          ecc_cut(
              expected, ecc_readback_bits(table_code)
          )
          ));
endtask

// Runs the scrubber until SCRUB_PASS shows a completed pass, pulling the log
// as it goes; returns the cycles taken
task automatic ecc_scrub_pass(input int interval, input longint bound, input string what,
                              output longint cycles);
  bit [31:0] passes;
  longint start;
  csr_write(CSR_SCRUB_PASS, 0);
  csr_write(CSR_SCRUB_CTRL, {16'(interval), 15'd0, 1'b1});
  start  = tb_env::cycle;
  passes = 0;
  while (passes == 0 && tb_env::cycle - start <= bound) begin
    for (int i = 0; i < 8 && passes == 0; i++) begin
      repeat (32) @(posedge clk);
      csr_read(CSR_SCRUB_PASS, passes);
    end
    ecc_log_pull();
  end
  csr_write(CSR_SCRUB_CTRL, 0);
  cycles = tb_env::cycle - start;
  check(passes != 0, $sformatf("%s: no scrub pass completed in %0d cycles", what, bound));
  $display("%s: scrub pass in %0d cycles (bound %0d)", what, cycles, bound);
endtask

// Words of one scrub pass over the build, per the scrubbing section
function automatic longint ecc_pass_words();
  longint words;
  int nodes;
  nodes = 0;
  for (int level = 0; level < NODE_STAGES; level++) nodes += spec_level_depth(NODE_STAGES, level);
  words = longint'(NUM_TREES) * (3 * nodes + LEAF_COUNT + 2);
  words += longint'(NUM_TREES) * BUCKETS * (BUCKET_STAGES + 2);
  words += ACTION_COUNT + 2 * COUNTER_COUNT + 3 * OVF_ENTRIES;
  return words;
endfunction

// ---------------------------------------------------------------------------
// The table most tests use: tree 0, root node 0:0 cutting DP at 1000 into
// leaf 9 (slots 0 and 1 of bucket 5) and leaf 10 (slot 1 only), and
// overflow entry 3 for DP 40000-50000
// ---------------------------------------------------------------------------
function automatic string ecc_line(ecc_word_e word, bit gen = 1'b1);
  case (word)
    EW_NODE: return "NODE_WR tree=0 level=0 index=0 cut=DP:1000 child=L,L";
    EW_BASE: return $sformatf("NODE_WR tree=0 level=0 index=0 lbase=9 gen=%0d", gen);
    EW_LEAF: return "LEAF_WR tree=0 index=9 bucket=5 mask=0x3";
    EW_ROOT: return $sformatf("ROOT_WR tree=0 root=0:0 gen=%0d", gen);
    EW_SLOT: return "RULE_WR tree=0 stage=0 bucket=5 id=1 prio=1 DP=0-1000 act=0x40";
    EW_VIS: return $sformatf("RULE_WR tree=0 stage=0 bucket=5 vis=0x3 gen=%0d", gen);
    EW_ACTION: return "ACT_WR index=0x40 rec=0x00ecc000c0de0040";
    EW_OVF: return "OVF_WR index=3 id=3 prio=3 DP=40000-50000 act=0x40";
    EW_OVF_VIS: return $sformatf("OVF_WR index=3 vis=1 gen=%0d", gen);
    default: return "CTR_RD ctr=0x40 clear=1";
  endcase
endfunction

function automatic bit ecc_word_built(ecc_word_e word);
  return OVF_ENTRIES > 3 || (word != EW_OVF && word != EW_OVF_VIS);
endfunction

function automatic void ecc_rules(ref tb_rule rules[$]);
  tb_rule rule;
  rules.delete();
  rule = new();
  rule.id = 1;
  rule.prio = 1;
  rule.act_index = ECC_HIT_ACTION;
  rules.push_back(rule);
  rule = new();
  rule.id = 2;
  rule.prio = 2;
  rule.act_index = ECC_FAR_ACTION;
  rules.push_back(rule);
  for (int f = 0; f < NUM_FIELDS; f++) begin
    if (field_name(f) != "DP") continue;
    rules[0].op_a[f] = 0;
    rules[0].op_b[f] = 1000;
    rules[1].op_a[f] = 800;
    rules[1].op_b[f] = 30000;
  end
endfunction

// Submits one line, with ECC_INJECT armed for it when inject is nonzero
task automatic ecc_submit(string line, int inject);
  if (inject != 0) begin
    ring_wait_idle();
    arm_inject(inject);
  end
  submit_text(line);
  if (inject != 0) ring_wait_idle();
endtask

// Loads the table in generation 1 with one word stored with ECC_INJECT =
// inject (none for EW_COUNTER, whose CTR_RD follows the COMMIT)
task automatic ecc_load(ecc_word_e target, int inject, ref tb_rule rules[$]);
  ecc_word_e order[$];
  order = '{EW_ACTION, EW_SLOT, EW_VIS, EW_LEAF, EW_NODE, EW_BASE, EW_OVF, EW_OVF_VIS, EW_ROOT};
  ecc_rules(rules);
  model.set_rules(rules);
  set_default_action(ECC_MISS_ACTION);
  submit_text("ACT_WR index=0x41 rec=0x00ecc000c0de0041");
  submit_text("ACT_WR index=0x42 rec=0x00ecc000c0de0042");
  submit_text("RULE_WR tree=0 stage=1 bucket=5 id=2 prio=2 DP=800-30000 act=0x42");
  submit_text("LEAF_WR tree=0 index=10 bucket=5 mask=0x2");
  foreach (order[i])
    if (ecc_word_built(order[i])) ecc_submit(ecc_line(order[i]), order[i] == target ? inject : 0);
  submit_text("COMMIT");
  ring_wait_idle();
  if (target == EW_COUNTER) ecc_submit(ecc_line(EW_COUNTER), inject);
endtask

function automatic key_item_t ecc_key(int dp, int gap = 0);
  key_item_t item;
  tb_rule none[$];
  item = random_key(none, 0, 1'b0);
  for (int f = 0; f < NUM_FIELDS; f++)
  if (field_name(f) == "DP") item.hdr[key_offset(f)+:16] = 16'(dp);
  item.gap = gap;
  return item;
endfunction

// Does a key with this DP read the word? Overflow words are read by every
// key once visible; the counter is read by the hits on 0x40.
function automatic bit ecc_reads(ecc_word_e word, int dp);
  case (word)
    EW_LEAF, EW_SLOT: return dp <= 1000;
    EW_ACTION, EW_COUNTER: return dp <= 1000 || (dp >= 40000 && dp <= 50000 && OVF_ENTRIES > 3);
    default: return 1'b1;
  endcase
endfunction

// Expected location of the broken word as a lookup reports it
function automatic ecc_loc_t ecc_lookup_loc(ecc_word_e word, int inject, int copy_sel = -1);
  int syndrome;
  syndrome = ecc_syndrome(ecc_data_bits(word), inject);
  case (word)
    EW_NODE: return ecc_loc(TBL_NODE, 0, 0, -1, 0, syndrome);
    EW_BASE: return ecc_loc(TBL_BASE, 0, 0, 1, 0, syndrome);
    EW_LEAF: return ecc_loc(TBL_LEAF, 0, -1, -1, 9, syndrome);
    EW_ROOT: return ecc_loc(TBL_ROOT, 0, -1, 1, -1, syndrome);
    EW_SLOT: return ecc_loc(TBL_SLOT, 0, 0, -1, ECC_BUCKET, syndrome);
    EW_VIS: return ecc_loc(TBL_VIS, 0, -1, 1, ECC_BUCKET, syndrome);
    EW_ACTION: return ecc_loc(TBL_ACTION, -1, -1, -1, ECC_HIT_ACTION, syndrome);
    EW_OVF: return ecc_loc(TBL_OVF, NUM_TREES, -1, -1, 3, syndrome);
    EW_OVF_VIS: return ecc_loc(TBL_OVF, NUM_TREES, -1, 1, 3, syndrome);
    default: return ecc_loc(TBL_COUNTER, -1, copy_sel, -1, ECC_HIT_ACTION, syndrome);
  endcase
endfunction

// Ten keys 21 cycles apart, so that consecutive keys alternate counter copies:
// six that read every word of the table and four that take leaf 10
task automatic ecc_push_probe_keys(ref int dps[$]);
  dps = '{17, 1000, 5000, 600, 29999, 2, 1001, 999, 12000, 300};
  foreach (dps[i]) u_parser.push(ecc_key(dps[i], 20));
endtask

// ---------------------------------------------------------------------------
// ecc_lookup_single: a single-bit error in each table kind, met by lookups
// ---------------------------------------------------------------------------
task automatic ecc_single_case(ecc_word_e word);
  tb_rule rules[$];
  int dps[$];
  int readers;
  int expected;
  int entries;
  ecc_loc_t loc;
  string what;
  what = $sformatf("single %s", ecc_word_name(word));
  start_up();
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  ecc_load(word, 1, rules);
  ecc_log_pull();
  check(ecc_log.size() == 0, $sformatf("%s: %0d log entries before the keys", what, ecc_log.size()
        ));
  ecc_clear_counts();

  ecc_push_probe_keys(dps);
  wait_drain();
  readers = 0;
  foreach (dps[i]) if (ecc_reads(word, dps[i])) readers++;

  // A lookup writes a counter back corrected, so only the first hit of each copy sees the error
  expected = (word == EW_COUNTER) ? 2 : readers;
  entries  = expected > 8 ? 8 : expected;
  ecc_log_pull();
  ecc_expect_count(CSR_ECC_CORR_CNT, expected, {what, ": ECC_CORR_CNT"});
  ecc_expect_count(CSR_ECC_UNCORR_CNT, 0, {what, ": ECC_UNCORR_CNT"});
  ecc_expect_tables(ecc_table_of(word), expected, 0, what);
  csr_expect(CSR_INT_STATUS, 32'h4c, 32'h44, {what, ": INT_STATUS ECC_CORR and LOG"});
  check(ecc_log.size() == entries, $sformatf(
        "%s: %0d log entries, expected %0d", what, ecc_log.size(), entries));
  check(ecc_log_overflow == (expected > 8), $sformatf(
        "%s: log OVERFLOW %0d with %0d corrected lookups", what, ecc_log_overflow, expected));
  foreach (ecc_log[i]) begin
    loc = ecc_lookup_loc(word, 1);
    check(ecc_entry_is(ecc_log[i], LOGC_LOOKUP_CORR, loc), $sformatf(
          "%s: log entry %s, expected %s",
          what,
          ecc_entry_text(
              ecc_log[i]
          ),
          ecc_loc_text(
              LOGC_LOOKUP_CORR, loc
          )
          ));
  end
  if (word == EW_COUNTER) begin
    check(ecc_log_count(LOGC_LOOKUP_CORR, ecc_lookup_loc(word, 1, 0)) == 1 && ecc_log_count(
          LOGC_LOOKUP_CORR, ecc_lookup_loc(word, 1, 1)) == 1, $sformatf(
          "%s: expected one entry for copy A and one for copy B", what));
  end
  $display("ecc_lookup_single: %s, %0d corrected lookups, %0d log entries", ecc_word_name(word),
           expected, ecc_log.size());
endtask

task automatic test_ecc_lookup_single();
  for (int w = EW_NODE; w <= EW_COUNTER; w++)
    if (ecc_word_built(ecc_word_e'(w))) ecc_single_case(ecc_word_e'(w));
endtask

// ---------------------------------------------------------------------------
// ecc_lookup_double: an uncorrectable word in each table kind, met by lookups
// ---------------------------------------------------------------------------
task automatic ecc_double_case(ecc_word_e word);
  tb_rule rules[$];
  tb_rule region;
  int dps[$];
  int readers;
  int expected;
  int code;
  ecc_loc_t loc;
  string what;
  what = $sformatf("double %s", ecc_word_name(word));
  start_up();
  ecc_log.delete();
  ecc_log_overflow = 1'b0;

  // Tree words fail the keys that read them; actions, overflow entries and
  // counters the model follows from ECC_INJECT itself
  if (word <= EW_VIS) begin
    region = new();
    if (word == EW_LEAF || word == EW_SLOT)
      for (int f = 0; f < NUM_FIELDS; f++) if (field_name(f) == "DP") region.op_b[f] = 1000;
    model.pending_errors.push_back(region);
  end
  ecc_load(word, 2, rules);
  ecc_log_pull();
  check(ecc_log.size() == 0, $sformatf("%s: %0d log entries before the keys", what, ecc_log.size()
        ));
  ecc_clear_counts();

  ecc_push_probe_keys(dps);
  wait_drain();
  readers = 0;
  foreach (dps[i]) if (ecc_reads(word, dps[i])) readers++;
  expected = (word == EW_COUNTER) ? 2 : readers;
  code = (word == EW_ACTION) ? LOGC_ACTION_ECC : (word == EW_COUNTER) ? LOGC_COUNTER_ECC :
      LOGC_LOOKUP_ECC;
  ecc_log_pull();
  ecc_expect_count(CSR_ECC_CORR_CNT, 0, {what, ": ECC_CORR_CNT"});
  ecc_expect_count(CSR_ECC_UNCORR_CNT, expected, {what, ": ECC_UNCORR_CNT"});
  ecc_expect_tables(ecc_table_of(word), 0, expected, what);
  csr_expect(CSR_INT_STATUS, 32'h4c, 32'h48, {what, ": INT_STATUS ECC_UNCORR and LOG"});
  check(ecc_log.size() == expected && !ecc_log_overflow, $sformatf(
        "%s: %0d log entries (overflow %0d), expected %0d",
        what,
        ecc_log.size(),
        ecc_log_overflow,
        expected
        ));
  loc = ecc_lookup_loc(word, 2);
  foreach (ecc_log[i])
    check(ecc_entry_is(ecc_log[i], code, loc), $sformatf(
          "%s: log entry %s, expected %s", what, ecc_entry_text(ecc_log[i]), ecc_loc_text(code, loc)
          ));
  if (word == EW_COUNTER)
    check(ecc_log_count(code, ecc_lookup_loc(word, 2, 0)) == 1 && ecc_log_count(
          code, ecc_lookup_loc(word, 2, 1)) == 1, $sformatf(
          "%s: expected one entry for copy A and one for copy B", what));
  model.pending_errors.delete();
  $display("ecc_lookup_double: %s, %0d failed lookups", ecc_word_name(word), expected);
endtask

task automatic test_ecc_lookup_double();
  for (int w = EW_NODE; w <= EW_COUNTER; w++)
    if (ecc_word_built(ecc_word_e'(w))) ecc_double_case(ecc_word_e'(w));
endtask

// ---------------------------------------------------------------------------
// ecc_scrub_words: the scrubber corrects single-bit errors and leaves
// uncorrectable words for the host, in words that no key reads
// ---------------------------------------------------------------------------
typedef struct {
  ecc_word_e word;
  int inject;
  string line;
  string repair;
  int table_code;
  int tree;
  bit gen;
  int stage;
  int index;
  ecc_loc_t loc;
} ecc_scrub_item_t;

function automatic ecc_scrub_item_t ecc_scrub_item(ecc_word_e word, int inject, string line,
                                                   int tree, bit gen, int stage, int index,
                                                   ecc_loc_t loc);
  ecc_scrub_item_t item;
  item.word = word;
  item.inject = inject;
  item.line = line;
  item.repair = line;
  item.table_code = ecc_table_of(word);
  item.tree = tree;
  item.gen = gen;
  item.stage = stage;
  item.index = index;
  item.loc = loc;
  return item;
endfunction

// Stored data of a write line, as a readback of its table shows it
function automatic bit [511:0] ecc_line_data(string line, int table_code);
  tb_desc desc;
  bit [511:0] word;
  desc = tb_text::parse_desc(line, "ecc test");
  if (desc == null) return '0;
  desc.build_data();
  if (table_code == TBL_BASE || table_code == TBL_ROOT || table_code == TBL_VIS)
    word = 512'(desc.data_b);
  else word = desc.data_a;
  return ecc_cut(word, ecc_readback_bits(table_code));
endfunction

// Unit and place of a word in the scrub walk, in the order of the scrubbing
// section: trees, bucket units, actions, counters, overflow bank
function automatic int ecc_walk_unit(ecc_scrub_item_t item);
  case (item.table_code)
    TBL_NODE, TBL_BASE, TBL_LEAF, TBL_ROOT: return item.tree;
    TBL_SLOT, TBL_VIS: return NUM_TREES + item.tree;
    TBL_ACTION: return 2 * NUM_TREES;
    TBL_COUNTER: return 2 * NUM_TREES + 1;
    default: return 2 * NUM_TREES + 2;
  endcase
endfunction

function automatic longint ecc_walk_place(ecc_scrub_item_t item);
  longint nodes;
  longint above;
  nodes = 0;
  above = 0;
  for (int level = 0; level < NODE_STAGES; level++) begin
    if (level < item.stage) above += spec_level_depth(NODE_STAGES, level);
    nodes += spec_level_depth(NODE_STAGES, level);
  end
  case (item.table_code)
    TBL_NODE: return above + item.index;
    TBL_BASE: return (1 + item.gen) * nodes + above + item.index;
    TBL_LEAF: return 3 * nodes + item.index;
    TBL_ROOT: return 3 * nodes + LEAF_COUNT + item.gen;
    TBL_SLOT: return longint'(item.stage) * BUCKETS + item.index;
    TBL_VIS: return longint'(BUCKET_STAGES + item.gen) * BUCKETS + item.index;
    TBL_COUNTER: return longint'(item.stage) * COUNTER_COUNT + item.index;
    default: return item.index;
  endcase
endfunction

// Runs the scrubber until every item has its log entry, pulling the log as
// it goes; returns the cycles taken
task automatic ecc_scrub_until_logged(input ecc_scrub_item_t items[$], input longint bound,
                                      output longint cycles);
  bit missing;
  longint start;
  csr_write(CSR_SCRUB_CTRL, 32'h1);
  start   = tb_env::cycle;
  missing = 1'b1;
  while (missing && tb_env::cycle - start <= bound) begin
    repeat (256) @(posedge clk);
    ecc_log_pull();
    missing = 1'b0;
    foreach (items[i])
    if (ecc_log_count(items[i].inject == 1 ? LOGC_SCRUB_CORR : LOGC_SCRUB_ECC, items[i].loc) == 0)
      missing = 1'b1;
  end
  csr_write(CSR_SCRUB_CTRL, 0);
  cycles = tb_env::cycle - start;
  check(!missing, $sformatf("ecc_scrub_words: broken words not all reported in %0d cycles", bound));
  $display("ecc_scrub_words: every broken word reported in %0d cycles (bound %0d)", cycles, bound);
endtask

task automatic test_ecc_scrub_words();
  ecc_scrub_item_t items[$];
  ecc_scrub_item_t late[$];
  bit early;
  int last_tree;
  int slot_stage;
  longint cycles;
  longint bound;
  int corrected[int];
  int uncorrectable[int];
  int extra;
  int deep_level;
  int deep_index;
  int node_tree;
  longint last_place[int];

  start_up();
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  last_tree = NUM_TREES - 1;
  slot_stage = BUCKET_STAGES - 1;
  // Node 200 of the last level, wrapped into a build with a shorter level
  deep_level = NODE_STAGES - 1;
  deep_index = 200 % spec_level_depth(NODE_STAGES, NODE_STAGES - 1);
  node_tree = 0;

  // The early form keeps to words near the start of each unit's walk, so
  // bases, leaves, roots, visibility words and counter copy B are left out,
  // and the corrected node moves to the last tree.
  early = selected == "ecc_scrub_words_early";
  if (early) begin
    slot_stage = 1;
    deep_level = 2;
    deep_index = 100;
    node_tree  = last_tree;
  end

  // Single-bit errors, per-generation words in generation 1
  items.push_back(ecc_scrub_item(
                  EW_NODE,
                  1,
                  $sformatf(
                      "NODE_WR tree=%0d level=1 index=3 cut=DP:77 child=L,L", node_tree
                  ),
                  node_tree,
                  0,
                  1,
                  3,
                  ecc_loc(
                      TBL_NODE, node_tree, 1, -1, 3, -1)
                  ));
  if (!early) items.push_back(ecc_scrub_item(
                  EW_BASE,
                  1,
                  "NODE_WR tree=0 level=2 index=4 lbase=0x123 gen=1",
                  0,
                  1,
                  2,
                  4,
                  ecc_loc(
                      TBL_BASE, 0, 2, 1, 4, -1)
                  ));
  if (!early) items.push_back(ecc_scrub_item(
                  EW_LEAF,
                  1,
                  "LEAF_WR tree=0 index=0x155 bucket=7 mask=0x1",
                  0,
                  0,
                  0,
                  'h155,
                  ecc_loc(
                      TBL_LEAF, 0, -1, -1, 'h155, -1)
                  ));
  if (!early) items.push_back(ecc_scrub_item(
                  EW_ROOT,
                  1,
                  $sformatf(
                      "ROOT_WR tree=%0d root=leaf:0x44 gen=1", last_tree
                  ),
                  last_tree,
                  1,
                  0,
                  0,
                  ecc_loc(
                      TBL_ROOT, last_tree, -1, 1, -1, -1)
                  ));
  items.push_back(ecc_scrub_item(
                  EW_SLOT,
                  1,
                  $sformatf(
                      "RULE_WR tree=0 stage=%0d bucket=9 id=77 prio=7 DP=5-9 act=5", slot_stage
                  ),
                  0,
                  0,
                  slot_stage,
                  9,
                  ecc_loc(
                      TBL_SLOT, 0, slot_stage, -1, 9, -1)
                  ));
  if (!early) items.push_back(ecc_scrub_item(
                  EW_VIS,
                  1,
                  "RULE_WR tree=0 stage=0 bucket=9 vis=0x1 gen=1",
                  0,
                  1,
                  0,
                  9,
                  ecc_loc(
                      TBL_VIS, 0, -1, 1, 9, -1)
                  ));
  items.push_back(ecc_scrub_item(
                  EW_ACTION,
                  1,
                  "ACT_WR index=0x700 rec=0x0123456789abcdef",
                  0,
                  0,
                  0,
                  'h700,
                  ecc_loc(
                      TBL_ACTION, -1, -1, -1, 'h700, -1)
                  ));
  if (OVF_ENTRIES > 8) begin
    items.push_back(ecc_scrub_item(
                    EW_OVF,
                    1,
                    "OVF_WR index=5 id=55 prio=5 DP=7 act=5",
                    0,
                    0,
                    0,
                    5,
                    ecc_loc(
                        TBL_OVF, NUM_TREES, -1, -1, 5, -1)
                    ));
    items.push_back(ecc_scrub_item(
                    EW_OVF_VIS,
                    1,
                    "OVF_WR index=6 vis=1 gen=1",
                    0,
                    0,
                    0,
                    6,
                    // A bank scrub covers the whole entry and reports generation 0
                    ecc_loc(
                        TBL_OVF, NUM_TREES, -1, 0, 6, -1)
                    ));
  end

  // Uncorrectable words; per-generation ones in generation 0 after a
  // COMMIT, so that the host can rewrite them
  items.push_back(ecc_scrub_item(
                  EW_NODE,
                  2,
                  $sformatf(
                      "NODE_WR tree=0 level=%0d index=%0d cut=DP:99 child=L,E", deep_level,
                      deep_index
                  ),
                  0,
                  0,
                  deep_level,
                  deep_index,
                  ecc_loc(
                      TBL_NODE, 0, deep_level, -1, deep_index, -1)
                  ));
  if (!early) items.push_back(ecc_scrub_item(
                  EW_LEAF,
                  2,
                  "LEAF_WR tree=0 index=0x166 bucket=8 mask=0x1",
                  0,
                  0,
                  0,
                  'h166,
                  ecc_loc(
                      TBL_LEAF, 0, -1, -1, 'h166, -1)
                  ));
  items.push_back(ecc_scrub_item(
                  EW_SLOT,
                  2,
                  "RULE_WR tree=0 stage=0 bucket=11 id=88 prio=8 DP=8-9 act=6",
                  0,
                  0,
                  0,
                  11,
                  ecc_loc(
                      TBL_SLOT, 0, 0, -1, 11, -1)
                  ));
  items.push_back(ecc_scrub_item(
                  EW_ACTION,
                  2,
                  "ACT_WR index=0x701 rec=0xfedcba9876543210",
                  0,
                  0,
                  0,
                  'h701,
                  ecc_loc(
                      TBL_ACTION, -1, -1, -1, 'h701, -1)
                  ));
  if (OVF_ENTRIES > 8)
    items.push_back(ecc_scrub_item(
                    EW_OVF,
                    2,
                    "OVF_WR index=7 id=77 prio=7 DP=9 act=6",
                    0,
                    0,
                    0,
                    7,
                    ecc_loc(
                        TBL_OVF, NUM_TREES, -1, -1, 7, -1)
                    ));
  if (!early) late.push_back(ecc_scrub_item(
                 EW_BASE,
                 2,
                 "NODE_WR tree=0 level=1 index=7 lbase=0x77 gen=0",
                 0,
                 0,
                 1,
                 7,
                 ecc_loc(
                     TBL_BASE, 0, 1, 0, 7, -1)
                 ));
  if (!early) late.push_back(ecc_scrub_item(
                 EW_ROOT,
                 2,
                 "ROOT_WR tree=0 root=leaf:0x55 gen=0",
                 0,
                 0,
                 0,
                 0,
                 ecc_loc(
                     TBL_ROOT, 0, -1, 0, -1, -1)
                 ));
  if (!early) late.push_back(ecc_scrub_item(
                 EW_VIS,
                 2,
                 "RULE_WR tree=0 stage=0 bucket=11 vis=0x1 gen=0",
                 0,
                 0,
                 0,
                 11,
                 ecc_loc(
                     TBL_VIS, 0, -1, 0, 11, -1)
                 ));
  if (OVF_ENTRIES > 8)
    late.push_back(ecc_scrub_item(
                   EW_OVF_VIS,
                   2,
                   "OVF_WR index=8 vis=1 gen=0",
                   0,
                   0,
                   0,
                   8,
                   ecc_loc(
                       TBL_OVF, NUM_TREES, -1, 0, 8, -1)
                   ));

  foreach (items[i]) ecc_submit(items[i].line, items[i].inject);
  submit_text("COMMIT");
  ring_wait_idle();
  foreach (late[i]) begin
    ecc_submit(late[i].line, late[i].inject);
    items.push_back(late[i]);
  end

  // Counters: CTR_RD with ECC_INJECT breaks both copies of a pair
  ecc_submit("CTR_RD ctr=0x600 clear=1", 1);
  ecc_submit("CTR_RD ctr=0x601 clear=1", 2);
  for (int c = 0; c < (early ? 1 : 2); c++) begin
    items.push_back(ecc_scrub_item(
                    EW_COUNTER, 1, "", 0, 0, c, 'h600, ecc_loc(TBL_COUNTER, -1, c, -1, 'h600, -1)));
    items.push_back(ecc_scrub_item(
                    EW_COUNTER,
                    2,
                    "CTR_RD ctr=0x601 clear=1",
                    0,
                    0,
                    c,
                    'h601,
                    ecc_loc(
                        TBL_COUNTER, -1, c, -1, 'h601, -1)
                    ));
  end
  foreach (items[i]) begin
    items[i].loc.syndrome = ecc_syndrome(ecc_data_bits(items[i].word), items[i].inject);
    if (items[i].inject == 1) corrected[items[i].table_code]++;
    else uncorrectable[items[i].table_code]++;
  end
  ecc_log_pull();
  check(ecc_log.size() == 0, $sformatf("%0d log entries before the scrub", ecc_log.size()));
  ecc_clear_counts();

  // One pass without keys, or in the early form the walks up to the last
  // broken word of each unit, with the bound cut to those words
  if (early) begin
    foreach (items[i]) begin
      int unit;
      unit = ecc_walk_unit(items[i]);
      if (!last_place.exists(unit) || last_place[unit] < ecc_walk_place(items[i]))
        last_place[unit] = ecc_walk_place(items[i]);
    end
    bound = 20000;
    foreach (last_place[unit]) bound += 8 * (last_place[unit] + 1);
    ecc_scrub_until_logged(items, bound, cycles);
  end else begin
    bound = 8 * ecc_pass_words() + 20000;
    ecc_scrub_pass(0, bound, "ecc_scrub_words", cycles);
  end
  repeat (100) @(posedge clk);
  extra = 0;
  ecc_log_pull();
  if (!early) begin
    $display("MEASURE scrub_pass_idle %0d", cycles);
    $display("MEASURE scrub_pass_words %0d", ecc_pass_words());
  end

  foreach (items[i]) begin
    int code;
    int found;
    code  = items[i].inject == 1 ? LOGC_SCRUB_CORR : LOGC_SCRUB_ECC;
    found = ecc_log_count(code, items[i].loc);
    check(found == 1 || (found == 2 && items[i].inject == 2 && !early), $sformatf(
          "scrub %s inject %0d: %0d entries of %s",
          ecc_word_name(
              items[i].word
          ),
          items[i].inject,
          found,
          ecc_loc_text(
              code, items[i].loc
          )
          ));
    extra += found - 1;
  end
  check(ecc_log.size() == items.size() + extra && !ecc_log_overflow, $sformatf(
        "%0d log entries (overflow %0d) for %0d broken words",
        ecc_log.size(),
        ecc_log_overflow,
        items.size()
        ));

  // A word broken at the start of the walk may be met again before the
  // scrubber stops, so the per-table counts follow the entries
  uncorrectable.delete();
  foreach (ecc_log[i])
    if (ecc_log[i].code == LOGC_SCRUB_ECC) uncorrectable[ecc_log[i].table_code]++;
  foreach (ecc_log[i]) $display("ecc_scrub_words: log %s", ecc_entry_text(ecc_log[i]));
  for (int k = 0; k <= TBL_COUNTER; k++) begin
    ecc_expect_count(CSR_ECC_CORR_T + 12'(8 * k), corrected.exists(k) ? corrected[k] : 0, $sformatf(
                     "scrub ECC_CORR_T[%0d]", k));
    ecc_expect_count(CSR_ECC_UNCORR_T + 12'(8 * k), uncorrectable.exists(k) ? uncorrectable[k] : 0,
                     $sformatf("scrub ECC_UNCORR_T[%0d]", k));
  end
  ecc_expect_count(CSR_ECC_CORR_CNT, 0, "scrubs in ECC_CORR_CNT");
  ecc_expect_count(CSR_ECC_UNCORR_CNT, 0, "scrubs in ECC_UNCORR_CNT");
  csr_expect(CSR_INT_STATUS, 32'h40, 32'h40, "INT_STATUS.LOG after the scrub");

  // The scrubber wrote the corrected words back
  foreach (items[i])
  if (items[i].word == EW_COUNTER && items[i].inject == 1)
    model.counters.set_state('h600, items[i].stage, ECC_GOOD);
  foreach (items[i]) begin
    if (items[i].inject != 1) continue;
    if (items[i].word == EW_COUNTER)
      ecc_expect_read(TBL_COUNTER, 0, 0, items[i].stage, 'h600, '0, 2'b00, "scrubbed counter");
    else if (items[i].word == EW_OVF_VIS)
      ecc_expect_read(TBL_OVF, 0, 0, 0, items[i].index, 512'(1) << (slot_prio_offset() + 47), 2'b00,
                      "scrubbed overflow visibility");
    else
      ecc_expect_read(items[i].table_code, items[i].tree, items[i].gen, items[i].stage,
                      items[i].index, ecc_line_data(items[i].line, items[i].table_code), 2'b00, {
                      "scrubbed ", ecc_word_name(items[i].word)});
  end

  // The uncorrectable words are still there, until the host writes them again
  foreach (items[i]) begin
    if (items[i].inject != 2 || items[i].word == EW_COUNTER) continue;
    ecc_expect_read(items[i].table_code, items[i].tree, items[i].gen, items[i].stage,
                    items[i].index, '0, 2'b10, {
                    "left by the scrubber: ", ecc_word_name(items[i].word)});
    submit_text(items[i].repair);
    ring_wait_idle();
    if (items[i].word == EW_OVF_VIS)
      ecc_expect_read(TBL_OVF, 0, 0, 0, items[i].index, 512'(1) << (slot_prio_offset() + 46), 2'b00,
                      "rewritten overflow visibility");
    else
      ecc_expect_read(items[i].table_code, items[i].tree, items[i].gen, items[i].stage,
                      items[i].index, ecc_line_data(items[i].repair, items[i].table_code), 2'b00, {
                      "rewritten ", ecc_word_name(items[i].word)});
  end
  for (int c = 0; c < 2; c++)
    ecc_expect_read(TBL_COUNTER, 0, 0, c, 'h601, '0, 2'b10, "counter left by the scrubber");
  submit_text("CTR_RD ctr=0x601 clear=1");
  ring_wait_idle();
  for (int c = 0; c < 2; c++)
    ecc_expect_read(TBL_COUNTER, 0, 0, c, 'h601, '0, 2'b00, "counter cleared by the host");

  // A second pass finds nothing
  if (!early) begin
    ecc_log_pull();
    ecc_log.delete();
    ecc_log_overflow = 1'b0;
    ecc_clear_counts();
    ecc_scrub_pass(0, bound, "ecc_scrub_words, second pass", cycles);
    repeat (100) @(posedge clk);
    ecc_log_pull();
    check(ecc_log.size() == 0 && !ecc_log_overflow, $sformatf(
          "second pass: %0d log entries, first %s",
          ecc_log.size(),
          ecc_log.size() > 0 ? ecc_entry_text(
              ecc_log[0]
          ) : "none"
          ));
    ecc_expect_tables(0, 0, 0, "second pass");
  end

  // A lookup test by the rules of finish_test: a few keys on the clean tables
  u_parser.push(ecc_key(80));
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// ecc_burst: an uncorrectable slot met in mid-burst, keys on every cycle
// ecc_action_burst: the same with an uncorrectable action record, whose
// lookups must move to FAIL_COUNTER in their own copy
// ---------------------------------------------------------------------------
task automatic ecc_burst_run(ecc_word_e word, string name);
  tb_rule rules[$];
  tb_rule region;
  int flagged;
  int code;
  longint errors_before;
  bit [31:0] uncorr;
  start_up();
  ecc_log.delete();
  ecc_log_overflow = 1'b0;

  // Leaf 10 reads the same bucket as leaf 9 but not stage 0, so only keys
  // with DP up to 1000 meet the broken slot. The model follows a broken
  // action record from ECC_INJECT itself.
  if (word == EW_SLOT) begin
    region = new();
    for (int f = 0; f < NUM_FIELDS; f++) if (field_name(f) == "DP") region.op_b[f] = 1000;
    model.pending_errors.push_back(region);
  end
  ecc_load(word, 2, rules);
  ecc_clear_counts();

  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  u_parser.enabled = 1'b0;
  flagged = 0;
  for (int i = 0; i < 20000; i++) begin
    int dp;
    case ($urandom_range(
        5
    ))
      0: dp = $urandom_range(1000);
      1: dp = $urandom_range(1001, 1010);
      2: dp = $urandom_range(990, 1000);
      3: dp = $urandom_range(50000, 40000);
      default: dp = $urandom_range(65535);
    endcase
    if (ecc_reads(word, dp)) flagged++;
    u_parser.push(ecc_key(dp));
  end
  rate_stalls   = 0;
  rate_bubbles  = 0;
  rate_results  = 0;
  rate_target   = 20000;
  errors_before = sb.errors;
  @(posedge clk);
  rate_on = 1'b1;
  u_parser.enabled = 1'b1;
  wait_drain(200000);
  rate_on = 1'b0;
  check(rate_stalls == 0 && rate_bubbles == 0, $sformatf(
        "%s: %0d input stalls and %0d result bubbles", name, rate_stalls, rate_bubbles));
  ecc_log_pull();
  csr_read(CSR_ECC_UNCORR_CNT, uncorr);
  check(int'(uncorr) == flagged, $sformatf(
        "%s: ECC_UNCORR_CNT %0d, %0d keys read the %s", name, uncorr, flagged, ecc_word_name(word)));
  ecc_expect_tables(ecc_table_of(word), 0, flagged, name);
  check(ecc_log.size() == 16 && ecc_log_overflow, $sformatf(
        "%s: %0d log entries, overflow %0d", name, ecc_log.size(), ecc_log_overflow));
  code = (word == EW_ACTION) ? LOGC_ACTION_ECC : LOGC_LOOKUP_ECC;
  foreach (ecc_log[i])
    check(ecc_entry_is(ecc_log[i], code, ecc_lookup_loc(word, 2)), $sformatf(
          "%s: log entry %s", name, ecc_entry_text(ecc_log[i])));
  $display("%s: %0d of 20000 keys flagged, %0d result mismatches", name, flagged,
           sb.errors - errors_before);
  model.pending_errors.delete();
endtask

task automatic test_ecc_burst();
  ecc_burst_run(EW_SLOT, "ecc_burst");
endtask

task automatic test_ecc_action_burst();
  ecc_burst_run(EW_ACTION, "ecc_action_burst");
endtask

// ---------------------------------------------------------------------------
// ecc_scrub_rate: the scrubber costs no key slot and no result on a full
// key stream, and gives way to a host operation at its unit
// ---------------------------------------------------------------------------
task automatic test_ecc_scrub_rate();
  tb_rule rules[$];
  tb_desc descs[$];
  longint stalls;
  longint bubbles;
  bit [31:0] position[3];
  int count;
  int hold_keys;
  int scrub_wait;
  string lines[$];
  if (!$value$plusargs("KEYS=%d", count)) count = 100000;
  if (!$value$plusargs("HOLD_KEYS=%d", hold_keys)) hold_keys = 60000;
  if (!$value$plusargs("SCRUB_WAIT=%d", scrub_wait)) scrub_wait = 20000;
  start_up();
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  arm_inject(1);
  submit_text("ACT_WR index=0x300 rec=0x0000000000000300");
  ring_wait_idle();
  csr_write(CSR_SCRUB_CTRL, 32'h1);
  rate_run(rules, count, stalls, bubbles);
  $display("MEASURE scrub_stalls %0d", stalls);
  $display("MEASURE scrub_bubbles %0d", bubbles);
  check(stalls == 0, $sformatf("%0d input stalls with the scrubber on", stalls));
  check(bubbles == 0, $sformatf("%0d result bubbles with the scrubber on", bubbles));

  // Keys on every cycle keep the memories that keys use busy, so a scrub
  // soon waits at one of them. Host operations to every kind of unit must
  // still complete within the update share.
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  push_random_keys(rules, hold_keys);
  repeat (scrub_wait) @(posedge clk);
  csr_read(CSR_SCRUB_POS, position[0]);
  repeat (2000) @(posedge clk);
  csr_read(CSR_SCRUB_POS, position[1]);
  $display("ecc_scrub_rate: SCRUB_POS %h then %h", position[0], position[1]);
  lines = '{
      "ACT_WR index=0x301 rec=0x0000000000000301",
      "CTR_RD ctr=0x0007 clear=0",
      "LEAF_WR tree=0 index=0x10 bucket=0 mask=0x003f",
      "RULE_WR tree=0 stage=7 bucket=0 id=5 prio=15 SA=20.0.0.0/8 DP=8000-8080 act=DROP",
      "NODE_WR tree=0 level=3 index=0 cut=proto:6 child=L,L"
  };
  if (typed_dir != "dv/tests/cases") begin
    lines[2] = "LEAF_WR tree=0 index=0x10 bucket=0 mask=0x0003";
    lines[3] = "RULE_WR tree=0 stage=1 bucket=0 id=10 prio=60 DP=6000-6100 act=MIRROR";
    lines[4] = "NODE_WR tree=0 level=2 index=0 cut=DP:53,DP:80 child=L,L,E,L";
  end
  foreach (lines[i]) begin
    longint start;
    start = tb_env::cycle;
    submit_text(lines[i]);
    ring_wait_idle(20000);
    $display("ecc_scrub_rate: %s completed in %0d cycles", lines[i], tb_env::cycle - start);
  end
  csr_read(CSR_SCRUB_POS, position[2]);
  $display("ecc_scrub_rate: SCRUB_POS %h after the host operations", position[2]);
  check(u_parser.pending() > 0, "ecc_scrub_rate: the keys ran out before the host operations ended");
  wait_drain();
  csr_write(CSR_SCRUB_CTRL, 0);
endtask

// ---------------------------------------------------------------------------
// ecc_scrub_reset: reset in mid-scrub, then CSR access and a key at once
// ---------------------------------------------------------------------------
task automatic test_ecc_scrub_reset();
  tb_rule rules[$];
  tb_desc descs[$];
  tb_rule none[$];
  bit [31:0] data;
  bit [31:0] position;
  bit [1:0] resp;
  longint start;
  start_up();
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  arm_inject(1);
  submit_text("ACT_WR index=0x300 rec=0x0000000000000300");
  ring_wait_idle();
  csr_write(CSR_SCRUB_CTRL, 32'h1);
  u_parser.mode = u_parser.MODE_PATTERN;
  push_random_keys(rules, 4000);
  repeat ($urandom_range(6000, 2000)) @(posedge clk);
  csr_read(CSR_SCRUB_POS, position);
  $display("ecc_scrub_reset: reset at SCRUB_POS %h", position);

  apply_reset($urandom_range(8, 1));
  u_parser.push(random_key(none, 0, 1'b0));
  start = tb_env::cycle;
  u_csr.read(CSR_SCRUB_CTRL, data, resp);
  check(resp == 2'b00 && data == 0, $sformatf("first-cycle SCRUB_CTRL read %h resp %0d", data, resp
        ));
  check(tb_env::cycle - start <= 8, $sformatf(
        "first-cycle read took %0d cycles", tb_env::cycle - start));
  csr_expect(CSR_SCRUB_PASS, '1, 0, "SCRUB_PASS after reset");
  csr_expect(CSR_SCRUB_POS, '1, 0, "SCRUB_POS after reset");
  csr_expect(CSR_ERR_LOG_STATUS, '1, 0, "ERR_LOG_STATUS after reset");
  for (int k = 0; k <= TBL_COUNTER; k++) begin
    csr_expect(CSR_ECC_CORR_T + 12'(8 * k), '1, 0, "ECC_CORR_T after reset");
    csr_expect(CSR_ECC_UNCORR_T + 12'(8 * k), '1, 0, "ECC_UNCORR_T after reset");
  end

  // A write in the first cycles, then the key waits for the clear
  csr_write(CSR_SCRUB_CTRL, 32'h0005_0001);
  csr_expect(CSR_SCRUB_CTRL, '1, 32'h0005_0001, "SCRUB_CTRL written before the clear");
  wait_clear_done();
  check(u_parser.sent > 0 && u_parser.last_accept_cycle - reset_release_cycle >= CLEAR_CYCLES,
        $sformatf(
        "first key after reset accepted %0d cycles after the reset",
        u_parser.last_accept_cycle - reset_release_cycle
        ));
  wait_drain();

  // The scrubber runs on the cleared tables with the new table loaded
  ring_init();
  set_fail_action(64'hfa11_c105_ed00_0bad);
  set_fail_counter(13'h1ffe);
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  push_random_keys(rules, 3000);
  wait_drain();
  csr_read(CSR_SCRUB_POS, data);
  check(data != 0, "SCRUB_POS did not move after the reset");
  ecc_log.delete();
  ecc_log_pull();
  foreach (ecc_log[i])
    check(ecc_log[i].code != LOGC_SCRUB_ECC && ecc_log[i].code != LOGC_SCRUB_CORR, $sformatf(
          "scrub entry on tables cleared by the reset: %s", ecc_entry_text(ecc_log[i])));
  csr_write(CSR_SCRUB_CTRL, 0);
endtask

// Keeps the parser fed while ecc_feeding is set, without queueing the whole run
bit ecc_feeding;

task automatic ecc_feed(tb_rule rules[$], int dp_top = -1);
  while (ecc_feeding) begin
    if (u_parser.pending() < 2000)
      for (int i = 0; i < 1000; i++)
      u_parser.push(dp_top < 0 ? random_key(rules, 0, 1'b0) : ecc_key($urandom_range(dp_top)));
    repeat (200) @(posedge clk);
  end
endtask

// ---------------------------------------------------------------------------
// ecc_scrub_pass: a whole pass with keys in 119 of 120 cycles
// ---------------------------------------------------------------------------
// Keys miss every tree, so they use only the action record of DEFAULT_ACTION
// and the counters. A memory that keys use is free only in a key gap, once
// in 120 cycles, and the counter parity hold makes every gap a slot of the
// copy that the waiting scrub needs. A scrub takes one free cycle to read and
// one to write back, so the pass ends within 120 cycles per action and
// counter word (plus the write-backs) on top of the bound of an idle pass.
task automatic test_ecc_scrub_pass();
  tb_rule none[$];
  longint bound;
  longint cycles;
  longint stalls_start;
  longint keys_start;
  start_up();
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  set_default_action(ECC_MISS_ACTION);
  submit_text("ACT_WR index=0x41 rec=0x00ecc000c0de0041");
  submit_text("COMMIT");
  ring_wait_idle();
  ecc_submit("CTR_RD ctr=0x600 clear=1", 1);
  ecc_clear_counts();

  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_PATTERN;
  u_parser.pattern_on = 119;
  u_parser.pattern_period = 120;
  ecc_feeding = 1'b1;
  fork
    ecc_feed(none);
  join_none
  repeat (1000) @(posedge clk);
  stalls_start = u_parser.stall_cycles;
  keys_start = u_parser.sent;

  bound = 120 * longint'(ACTION_COUNT + 2 * COUNTER_COUNT + 4) + 8 * ecc_pass_words() + 20000;
  ecc_scrub_pass(0, bound, "ecc_scrub_pass", cycles);
  $display("MEASURE scrub_pass_119 %0d", cycles);
  $display("MEASURE scrub_pass_119_bound %0d", bound);
  $display("MEASURE scrub_pass_119_stalls %0d", u_parser.stall_cycles - stalls_start);
  $display("ecc_scrub_pass: %0d keys during the pass", u_parser.sent - keys_start);
  ecc_feeding = 1'b0;
  u_parser.flush();
  wait_drain();
  ecc_log_pull();

  for (int c = 0; c < 2; c++)
    check(ecc_log_count(LOGC_SCRUB_CORR, ecc_loc(TBL_COUNTER, -1, c, -1, 'h600, ecc_syndrome(88, 1))
          ) == 1, $sformatf("ecc_scrub_pass: no SCRUB_CORR for counter 0x600 copy %0d", c));
  check(ecc_log.size() == 2, $sformatf("ecc_scrub_pass: %0d log entries, expected 2", ecc_log.size()
        ));
  ecc_expect_tables(TBL_COUNTER, 2, 0, "ecc_scrub_pass");
  model.counters.set_state('h600, 0, ECC_GOOD);
  model.counters.set_state('h600, 1, ECC_GOOD);
  ecc_expect_read(TBL_COUNTER, 0, 0, 0, 'h600, '0, 2'b00, "counter 0x600 copy A after the pass");
  ecc_expect_read(TBL_COUNTER, 0, 0, 1, 'h600, '0, 2'b00, "counter 0x600 copy B after the pass");
endtask

// ---------------------------------------------------------------------------
// ecc_scrub_race: host writes to words that the scrubber is about to correct
// ---------------------------------------------------------------------------
// Root node 0:0 cuts DP at 999, 1999 and 2999 into four leaves, each on
// slot 0 of its own bucket, 64 buckets apart. Every visibility word of those
// buckets is stored with a single-bit error. The host rewrites a word of
// generation 0 at a random moment close to the scrubber reaching it, then
// commits, keeps the keys on generation 0 for a while and commits back to
// generation 1, so that generation 0 stays the one it may write. Showing or
// hiding the rule changes the results, so lookups as well as the readback
// show whose word survived.
//
// A build of fewer than 256 buckets spreads the targets over all of them
// and keeps generation 0 live for 1,000 cycles instead of 2,000. The walk
// takes about 120 cycles a word, so with 21 buckets between targets it would
// otherwise pass the next one before the test waits for it, and the wait
// would last a whole scrub pass.
localparam int RACE_SPACING = BUCKETS < 256 ? (BUCKETS - 1) / 3 : 64;
localparam int RACE_LIVE_CYCLES = BUCKETS < 256 ? 1000 : 2000;

// Bound of the waits of ecc_scrub_race_early, whose targets come early in
// the walk of bucket unit 0
localparam longint RACE_WAIT = longint'(BUCKETS) * (120 + 16 * BUCKET_STAGES) + 100000;

// Pace of the walk under the test's keys. A word of a memory that every key
// reads takes one key gap, which comes once in 120 cycles. A word of a memory
// that keys leave free takes a scrub round trip of about 9 cycles, plus up to
// one turn of the units for its offer and one for its hand-back. The units
// are the trees, the bucket units, the actions, the counters and the bank.
localparam int RACE_UNITS = 2 * NUM_TREES + 3;
localparam int RACE_GAP_WORD = 120;
localparam int RACE_FREE_WORD = 9 + 2 * RACE_UNITS;

// Longest waits, with a quarter added as margin. Ahead of bucket 0 the walk
// of bucket unit 0 passes slot stage 0, which every key reads, and the masked
// stages. From one target to the next it passes RACE_SPACING visibility words
// of generation 0 and the write-back of the corrected target. Both visibility
// memories are read with stage 0, so we count those words at the key gap too.
localparam longint RACE_WAIT_FIRST = 5 * (longint'(BUCKETS) * RACE_GAP_WORD +
    longint'(BUCKETS) * (BUCKET_STAGES - 1) * RACE_FREE_WORD) / 4;
localparam longint RACE_WAIT_NEXT = 5 * longint'(RACE_SPACING + 1) * RACE_GAP_WORD / 4;

// Words ahead of the aim from which the walk is timed
localparam int RACE_APPROACH = 16;

int race_walk_trace;

// Place of a word in the walk of bucket unit 0 (slot stages, then visibility
// of generation 0 and 1), or -1 for a word of another unit
function automatic int race_walk_place(bit [31:0] position);
  if (position[27:24] != 0) return -1;
  if (int'(position[31:28]) == TBL_SLOT)
    return int'(position[20:16]) * BUCKETS + int'(position[15:0]);
  if (int'(position[31:28]) == TBL_VIS)
    return (BUCKET_STAGES + int'(position[21])) * BUCKETS + int'(position[15:0]);
  return -1;
endfunction

function automatic longint race_memory_pace(int place);
  return place < BUCKETS || place >= BUCKET_STAGES * BUCKETS ? RACE_GAP_WORD : RACE_FREE_WORD;
endfunction

// SCRUB_POS shows the walk of bucket unit 0 only in its turn. On a build of
// eight trees that is a few cycles in each word, while the other trees
// still walk, and reads miss most words. So we read without a pause, keep
// the furthest word seen, and once the walk is seen within RACE_APPROACH words
// of the aim we time the rest at its pace over the words seen since then
// (the pace of its memory while they span fewer than four words). The walk
// seen past the target ends the wait without the aim.
task automatic race_approach(input int aim, input int target, input longint limit, output bit found,
                             output string how);
  int first;
  int last;
  longint first_cycle;
  longint last_cycle;
  longint start;
  bit [31:0] position;
  int place;
  longint pace;
  found = 1'b0;
  how   = "";
  first = -1;
  last  = -1;
  start = tb_env::cycle;
  while (tb_env::cycle - start < limit) begin
    @(posedge clk);
    csr_read(CSR_SCRUB_POS, position);
    place = race_walk_place(position);
    if (place > target) begin
      how = $sformatf("walk seen at place %0d, past the target at %0d (last seen %0d)", place,
                      target, last);
      return;
    end
    if (place > last) begin
      last = place;
      last_cycle = tb_env::cycle;
      if (first < 0 && place >= aim - RACE_APPROACH) begin
        first = place;
        first_cycle = last_cycle;
      end
      if (race_walk_trace > 0) begin
        race_walk_trace--;
        $display("ecc_scrub_race: cycle %0d SCRUB_POS %08h, place %0d", tb_env::cycle, position,
                 place);
      end
    end
    if (last >= aim) begin
      found = 1'b1;
      how   = $sformatf("walk seen at place %0d", last);
      return;
    end
    if (first >= 0) begin
      pace = last - first >= 4 ? (last_cycle - first_cycle) / (last - first) :
          race_memory_pace(last);
      if (last + (tb_env::cycle - last_cycle) / pace >= aim) begin
        found = 1'b1;
        how   = $sformatf("walk timed from place %0d at %0d cycles a word", last, pace);
        return;
      end
    end
  end
  how = $sformatf("walk last seen at place %0d", last);
endtask

function automatic void race_rules(bit vis[4], ref tb_rule rules[$]);
  rules.delete();
  for (int i = 0; i < 4; i++) begin
    tb_rule rule;
    if (!vis[i]) continue;
    rule = new();
    rule.id = 10 * i + 1;
    rule.prio = 1;
    rule.act_index = 'h40 + i;
    for (int f = 0; f < NUM_FIELDS; f++)
    if (field_name(f) == "DP") begin
      rule.op_a[f] = 1000 * i;
      rule.op_b[f] = (i == 3) ? 65535 : 1000 * i + 999;
    end
    rules.push_back(rule);
  end
endfunction

task automatic race_commit(bit vis[4]);
  tb_rule rules[$];
  race_rules(vis, rules);
  model.set_rules(rules);
  submit_text("COMMIT");
  ring_wait_idle();
endtask

task automatic test_ecc_scrub_race();
  tb_rule all[$];
  bit vis[2][4];
  int near;
  int far;
  start_up();
  ecc_log.delete();
  set_default_action('h3f);
  submit_text("ACT_WR index=0x3f rec=0x0000000000000f3f");
  for (int i = 0; i < 4; i++) begin
    submit_text($sformatf("ACT_WR index=%0d rec=0x00000000000a%04h", 'h40 + i, 'h40 + i));
    submit_text($sformatf(
                "RULE_WR tree=0 stage=0 bucket=%0d id=%0d prio=1 DP=%0d-%0d act=%0d",
                RACE_SPACING * i,
                10 * i + 1,
                1000 * i,
                i == 3 ? 65535 : 1000 * i + 999,
                'h40 + i
                ));
    submit_text($sformatf("LEAF_WR tree=0 index=%0d bucket=%0d mask=0x1", i, RACE_SPACING * i));
    vis[0][i] = 1'b1;
    vis[1][i] = 1'b1;
  end
  submit_text("NODE_WR tree=0 level=0 index=0 cut=DP:999,DP:1999,DP:2999 child=L,L,E,L,E,E,E,L");

  // Generation 1, generation 0, then generation 1 again
  for (int g = 1; g >= 0; g--) begin
    for (int i = 0; i < 4; i++)
    ecc_submit($sformatf("RULE_WR tree=0 stage=0 bucket=%0d vis=0x1 gen=%0d", RACE_SPACING * i, g),
               1);
    submit_text($sformatf("NODE_WR tree=0 level=0 index=0 lbase=0 gen=%0d", g));
    submit_text($sformatf("ROOT_WR tree=0 root=0:0 gen=%0d", g));
    race_commit(vis[g]);
  end
  race_commit(vis[1]);
  race_rules(vis[1], all);

  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_PATTERN;
  u_parser.pattern_on = 119;
  u_parser.pattern_period = 120;
  ecc_feeding = 1'b1;
  fork
    ecc_feed(all, 4500);
  join_none
  if (!$value$plusargs("RACE_TRACE=%d", race_walk_trace)) race_walk_trace = 0;
  $display("ecc_scrub_race: waits of %0d cycles for bucket 0 and %0d for the next targets",
           RACE_WAIT_FIRST, RACE_WAIT_NEXT);
  csr_write(CSR_SCRUB_CTRL, 32'h1);

  near = 0;
  far  = 0;
  for (int target = 0; target < 4; target++) begin
    int lead;
    int word;
    int place;
    longint limit;
    bit found;
    string how;
    longint start;
    word  = RACE_SPACING * target;
    lead  = $urandom_range(2);
    place = BUCKET_STAGES * BUCKETS + word;
    limit = target == 0 ? RACE_WAIT_FIRST : RACE_WAIT_NEXT;

    // Wait for the scrubber to come within a few words of the target
    start = tb_env::cycle;
    race_approach(place - lead, place, limit, found, how);
    if (found) near++;
    else far++;
    check(found, $sformatf(
          "ecc_scrub_race: the walk did not reach bucket %0d within %0d cycles, %s", word, limit, how
          ));
    repeat ($urandom_range(240)) @(posedge clk);

    // The rule hidden in generation 0, live for a while, then back to 1
    vis[0][target] = 1'b0;
    submit_text($sformatf("RULE_WR tree=0 stage=0 bucket=%0d vis=0x0 gen=0", word));
    race_commit(vis[0]);
    $display("ecc_scrub_race: bucket %0d written %0d cycles after the wait began, lead %0d, %s",
             word, tb_env::cycle - start, lead, how);
    ecc_expect_read(TBL_VIS, 0, 0, 0, word, '0, 2'b00, $sformatf(
                    "race %0d, VIS of bucket %0d generation 0", target, word));
    repeat (RACE_LIVE_CYCLES) @(posedge clk);
    race_commit(vis[1]);
  end
  csr_write(CSR_SCRUB_CTRL, 0);
  ecc_feeding = 1'b0;
  u_parser.flush();
  wait_drain();
  $display("MEASURE scrub_race_near %0d", near);
  $display("ecc_scrub_race: %0d writes with the scrubber within two words, %0d without", near, far);
endtask

// ---------------------------------------------------------------------------
// ecc_scrub_race_early: the same race on slot words near the start of the
// walk of bucket unit 0
// ---------------------------------------------------------------------------
// The visibility words come after every slot word in that walk, so
// ecc_scrub_race waits most of a pass for its first target. Here the targets
// are slot 0 of the same four buckets. Each bucket holds rule 10i + 1 in
// slot 1, visible in generation 1 only, and rule 10i + 2 in slot 0, visible
// in generation 0 only and stored with a single-bit error. No key of the
// live generation can match slot 0, so the host may rewrite it there (rule
// 10i + 3, action 0x48 + i). The keys of generation 0 after the next COMMIT
// must take the new rule, and a readback must show it with no ECC flag.
// Generation 1 reaches the buckets through leaves 0 to 3, which select slot
// 1 only, and generation 0 through leaves 4 to 7, which select slot 0 only,
// so while generation 1 is live no key reads slot 0 and the walk passes it
// at the rate of an idle memory.
function automatic void race_slot_rules(bit gen, bit fresh[4], ref tb_rule rules[$]);
  rules.delete();
  for (int i = 0; i < 4; i++) begin
    tb_rule rule;
    rule = new();
    rule.prio = 1;
    if (gen) begin
      rule.id = 10 * i + 1;
      rule.act_index = 'h40 + i;
    end else begin
      rule.id = fresh[i] ? 10 * i + 3 : 10 * i + 2;
      rule.act_index = fresh[i] ? 'h48 + i : 'h44 + i;
    end
    for (int f = 0; f < NUM_FIELDS; f++)
    if (field_name(f) == "DP") begin
      rule.op_a[f] = 1000 * i;
      rule.op_b[f] = (i == 3) ? 65535 : 1000 * i + 999;
    end
    rules.push_back(rule);
  end
endfunction

function automatic string race_slot_line(int i, int id);
  return $sformatf(
      "RULE_WR tree=0 stage=0 bucket=%0d id=%0d prio=1 DP=%0d-%0d act=%0d",
      RACE_SPACING * i,
      id,
      1000 * i,
      i == 3 ? 65535 : 1000 * i + 999,
      id % 10 == 2 ? 'h44 + i : 'h48 + i
  );
endfunction

task automatic race_slot_commit(bit gen, bit fresh[4]);
  tb_rule rules[$];
  race_slot_rules(gen, fresh, rules);
  model.set_rules(rules);
  submit_text("COMMIT");
  ring_wait_idle();
endtask

// The walk must not pass the next target while one race goes on, and with 64
// buckets the targets are only 21 apart. So we stop the scrubber from the
// COMMIT after the host write until the next wait, and set INTERVAL so that
// the walk moves less than the room between two waits in the random delay
// and the write. Two offers are at least INTERVAL cycles apart, so the walk
// takes at most one word per INTERVAL cycles. The delay grows with INTERVAL,
// so that the write can still land on either side of the target's scrub.
localparam int RACE_EARLY_DELAY = 240;
// Cycles from the end of the delay to the end of the COMMIT, three times the
// most we saw (51 to 66 cycles on the coverage and layout builds)
localparam int RACE_EARLY_WRITE = 200;

function automatic int race_early_delay(int interval);
  return 8 * interval > RACE_EARLY_DELAY ? 8 * interval : RACE_EARLY_DELAY;
endfunction

// Room is counted from the last word seen before a target, six words ahead of
// it at most, to the first word that the test may see before the next one
function automatic int race_early_interval();
  int room;
  room = RACE_SPACING - 8;
  for (int interval = 1; interval < 4096; interval++)
    if ((race_early_delay(interval) + RACE_EARLY_WRITE) / interval + 1 <= room) return interval;
  return 4096;
endfunction

task automatic test_ecc_scrub_race_early();
  tb_rule none[$];
  bit fresh[4];
  int near;
  int far;
  int last;
  int interval;
  start_up();
  ecc_log.delete();
  set_default_action('h3f);
  submit_text("ACT_WR index=0x3f rec=0x0000000000000f3f");
  for (int i = 0; i < 4; i++) begin
    for (int k = 0; k < 3; k++)
      submit_text($sformatf("ACT_WR index=%0d rec=0x00000000000a%04h", 'h40 + 4 * k + i,
                            'h40 + 4 * k + i));
    submit_text($sformatf(
                "RULE_WR tree=0 stage=1 bucket=%0d id=%0d prio=1 DP=%0d-%0d act=%0d",
                RACE_SPACING * i,
                10 * i + 1,
                1000 * i,
                i == 3 ? 65535 : 1000 * i + 999,
                'h40 + i
                ));
    ecc_submit(race_slot_line(i, 10 * i + 2), 1);
    submit_text($sformatf("LEAF_WR tree=0 index=%0d bucket=%0d mask=0x2", i, RACE_SPACING * i));
    submit_text($sformatf("LEAF_WR tree=0 index=%0d bucket=%0d mask=0x1", 4 + i, RACE_SPACING * i
                ));
    fresh[i] = 1'b0;
  end
  submit_text("NODE_WR tree=0 level=0 index=0 cut=DP:999,DP:1999,DP:2999 child=L,L,E,L,E,E,E,L");

  // Generation 1, generation 0, then generation 1 again
  for (int g = 1; g >= 0; g--) begin
    for (int i = 0; i < 4; i++)
      submit_text($sformatf("RULE_WR tree=0 stage=0 bucket=%0d vis=0x%0h gen=%0d", RACE_SPACING * i,
                            g ? 2 : 1, g));
    submit_text($sformatf("NODE_WR tree=0 level=0 index=0 lbase=%0d gen=%0d", g ? 0 : 4, g));
    submit_text($sformatf("ROOT_WR tree=0 root=0:0 gen=%0d", g));
    race_slot_commit(g[0], fresh);
  end
  race_slot_commit(1'b1, fresh);

  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_PATTERN;
  u_parser.pattern_on = 119;
  u_parser.pattern_period = 120;
  ecc_feeding = 1'b1;
  fork
    ecc_feed(none, 4500);
  join_none
  interval = race_early_interval();
  check(interval < 4096, $sformatf("ecc_scrub_race: no INTERVAL fits %0d buckets between targets",
                                   RACE_SPACING));
  $display("ecc_scrub_race: targets %0d buckets apart, INTERVAL %0d, delay up to %0d cycles",
           RACE_SPACING, interval, race_early_delay(interval));
  csr_write(CSR_SCRUB_CTRL, {16'(interval), 15'd0, 1'b1});

  // SCRUB_POS shows this walk only in its turn, and the walk can pass a few
  // words between two reads of it, so we keep the last word seen there and
  // wait for it four words ahead of the window of the long form
  near = 0;
  far  = 0;
  last = -1;
  for (int target = 0; target < 4; target++) begin
    int lead;
    int word;
    bit [31:0] position;
    bit found;
    longint start;
    longint written;
    word  = RACE_SPACING * target;
    lead  = $urandom_range(2);
    if (target > 0) csr_write(CSR_SCRUB_CTRL, {16'(interval), 15'd0, 1'b1});

    // Wait for the scrubber to come within a few words of the target
    start = tb_env::cycle;
    while (last < word - lead - 4 && tb_env::cycle - start < RACE_WAIT) begin
      @(posedge clk);
      csr_read(CSR_SCRUB_POS, position);
      if (int'(position[31:28]) == TBL_SLOT && position[27:24] == 0 && position[20:16] == 0 &&
          int'(position[15:0]) > last)
        last = int'(position[15:0]);
    end
    found = last >= word - lead - 4 && last <= word;
    if (found) near++;
    else far++;
    check(found, $sformatf(
          "ecc_scrub_race: the walk was seen at bucket %0d when waiting for bucket %0d", last,
          word - lead - 4));
    repeat ($urandom_range(race_early_delay(interval))) @(posedge clk);

    // The new rule in slot 0, live in generation 0 for a while, then back to 1
    fresh[target] = 1'b1;
    written = tb_env::cycle;
    submit_text(race_slot_line(target, 10 * target + 3));
    race_slot_commit(1'b0, fresh);
    csr_write(CSR_SCRUB_CTRL, {16'(interval), 16'd0});
    $display("ecc_scrub_race: slot 0 of bucket %0d written %0d cycles after the wait began, %s %0d",
             word, written - start, "with the walk last seen at", last);
    $display("ecc_scrub_race: write and COMMIT took %0d cycles", tb_env::cycle - written);
    ecc_expect_read(TBL_SLOT, 0, 0, 0, word, ecc_line_data(
                    race_slot_line(target, 10 * target + 3), TBL_SLOT), 2'b00, $sformatf(
                    "race %0d, slot 0 of bucket %0d", target, word));
    repeat (RACE_LIVE_CYCLES) @(posedge clk);
    race_slot_commit(1'b1, fresh);
  end
  csr_write(CSR_SCRUB_CTRL, 0);
  ecc_feeding = 1'b0;
  u_parser.flush();
  wait_drain();
  $display("MEASURE scrub_race_early_near %0d", near);
  $display("ecc_scrub_race: %0d writes with the walk seen within six words, %0d missed", near, far);
endtask

// ---------------------------------------------------------------------------
// readback_log_location: the entry of an uncorrectable word met by TBL_RD or
// CTR_RD names the word, whatever the descriptor's unused fields hold, and
// the entry of a refused descriptor names the descriptor
// ---------------------------------------------------------------------------
function automatic ecc_loc_t readback_loc(ecc_word_e word, int tree, int stage, int gen,
                                          int index);
  return ecc_loc(ecc_table_of(word), tree, stage, gen, index, ecc_syndrome(ecc_data_bits(word), 2));
endfunction

function automatic void readback_field(string what, string field, int seen, int expected,
                                       bit [63:0] raw);
  check(seen == expected, $sformatf(
        "readback_log_location: %s: %s %0d, expected %0d (entry %016h)",
        what,
        field,
        seen,
        expected,
        raw
        ));
endfunction

task automatic readback_log_empty(string what);
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  ecc_log_pull();
  check(ecc_log.size() == 0 && !ecc_log_overflow, $sformatf(
        "readback_log_location: %s: %0d log entries before the read", what, ecc_log.size()));
endtask

// Exactly one new entry, checked field by field; a syndrome of -1 is not checked
task automatic readback_expect_entry(string what, int code, ecc_loc_t loc, int desc_index);
  ecc_entry_t entry;
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  ecc_log_pull();
  check(ecc_log.size() == 1 && !ecc_log_overflow, $sformatf(
        "readback_log_location: %s: %0d log entries (overflow %0d), expected 1",
        what,
        ecc_log.size(),
        ecc_log_overflow
        ));
  if (ecc_log.size() == 0) return;
  entry = ecc_log[0];
  readback_field(what, "code", entry.code, code, entry.raw);
  readback_field(what, "table", entry.table_code, loc.table_code, entry.raw);
  readback_field(what, "tree", entry.tree, loc.tree, entry.raw);
  readback_field(what, "stage", entry.stage, loc.stage, entry.raw);
  readback_field(what, "gen", entry.gen, loc.gen, entry.raw);
  readback_field(what, "index", entry.index, loc.index, entry.raw);
  readback_field(what, "desc_index", entry.desc_index, desc_index, entry.raw);
  if (loc.syndrome >= 0) readback_field(what, "syndrome", entry.syndrome, loc.syndrome, entry.raw);
  $display("readback_log_location: %s: log %s desc_index %0d", what, ecc_entry_text(entry),
           entry.desc_index);
endtask

// Stores one word with two flipped bits (none when line is empty) and reads
// it back with the given descriptor fields
task automatic readback_case(string what, string line, int table_code, int tree, bit gen,
                             int stage, int index, ecc_loc_t loc);
  bit [511:0] data;
  bit [  1:0] flags;
  int k;
  if (line != "") ecc_submit(line, 2);
  readback_log_empty(what);
  k = cmd_prod;
  ecc_tbl_read(table_code, tree, gen, stage, index, data, flags);
  check(flags == 2'b10, $sformatf(
        "readback_log_location: %s: completion flags uncorrectable,corrected = %b, expected 10",
        what, flags));
  readback_expect_entry(what, LOGC_READ_ECC, loc, k);
endtask

task automatic test_readback_log_location();
  tb_desc read;
  tb_desc refused;
  bit [31:0] status;
  int tree;
  int spare_tree;
  int spare_stage;
  int spare_index;
  int level;
  int node;
  int slot_stage;
  int entry;
  int earlier;
  int k;

  start_up();
  ecc_log.delete();
  ecc_log_overflow = 1'b0;

  // Words sit in the last tree. The spare values fill the descriptor fields
  // that do not address the word. They stay inside the build to keep clear of
  // the address checks, so the spare tree is 0 on a one-tree build.
  tree = NUM_TREES - 1;
  spare_tree = NUM_TREES > 1 ? 1 : 0;
  spare_stage = 1;
  spare_index = 5;
  level = NODE_STAGES - 1;
  node = 200 % spec_level_depth(NODE_STAGES, level);
  slot_stage = BUCKET_STAGES - 1;

  // Tree words
  readback_case("NODE", $sformatf(
                "NODE_WR tree=%0d level=%0d index=%0d cut=DP:77 child=L,L", tree, level, node),
                TBL_NODE, tree, 1'b1, level, node, readback_loc(EW_NODE, tree, level, 0, node));
  readback_case("BASE", $sformatf("NODE_WR tree=%0d level=1 index=7 lbase=0x123 gen=1", tree),
                TBL_BASE, tree, 1'b1, 1, 7, readback_loc(EW_BASE, tree, 1, 1, 7));
  readback_case("LEAF", $sformatf("LEAF_WR tree=%0d index=0x155 bucket=7 mask=0x1", tree),
                TBL_LEAF, tree, 1'b1, spare_stage, 'h155, readback_loc(EW_LEAF, tree, 0, 0, 'h155));
  readback_case("ROOT", $sformatf("ROOT_WR tree=%0d root=leaf:0x44 gen=1", tree), TBL_ROOT, tree,
                1'b1, spare_stage, spare_index, readback_loc(EW_ROOT, tree, 0, 1, 0));

  // Bucket words
  readback_case("SLOT", $sformatf(
                "RULE_WR tree=%0d stage=%0d bucket=9 id=77 prio=7 DP=5-9 act=5", tree, slot_stage),
                TBL_SLOT, tree, 1'b1, slot_stage, 9, readback_loc(EW_SLOT, tree, slot_stage, 0, 9));
  readback_case("VIS", $sformatf("RULE_WR tree=%0d stage=0 bucket=11 vis=0x1 gen=1", tree),
                TBL_VIS, tree, 1'b1, spare_stage, 11, readback_loc(EW_VIS, tree, 0, 1, 11));

  // Action record and overflow entry
  readback_case("ACTION", "ACT_WR index=7 rec=0x0123456789abcdef", TBL_ACTION, spare_tree, 1'b1,
                spare_stage, 7, readback_loc(EW_ACTION, 0, 0, 0, 7));
  if (OVF_ENTRIES > 0) begin
    entry = OVF_ENTRIES > 3 ? 3 : OVF_ENTRIES - 1;
    readback_case("OVF", $sformatf("OVF_WR index=%0d id=3 prio=3 DP=40000-50000 act=5", entry),
                  TBL_OVF, spare_tree, 1'b1, spare_stage, entry, readback_loc(
                  EW_OVF, NUM_TREES, 0, 0, entry));
  end else begin
    $display("readback_log_location: OVF case not run, the build has no overflow bank");
  end

  // Counter pair 9, both copies broken by one CTR_RD, read copy by copy
  readback_case("COUNTER copy A", "CTR_RD ctr=9 clear=1", TBL_COUNTER, spare_tree, 1'b1, 0, 9,
                readback_loc(EW_COUNTER, 0, 0, 0, 9));
  readback_case("COUNTER copy B", "", TBL_COUNTER, spare_tree, 1'b1, 1, 9, readback_loc(
                EW_COUNTER, 0, 1, 0, 9));

  // Then by CTR_RD, which reports both copies as stage 2
  readback_log_empty("CTR_RD");
  read = new();
  read.opcode = OPC_CTR_RD;
  read.tree = spare_tree;
  read.gen = 1'b1;
  read.stage = spare_stage;
  read.index = 9;
  read.clear = 1'b1;
  k = cmd_prod;
  earlier = cpl_log.size();
  ring_submit(read);
  ring_wait_idle();
  check(cpl_log.size() == earlier + 1, $sformatf(
        "readback_log_location: CTR_RD: %0d completions", cpl_log.size() - earlier));
  if (cpl_log.size() > earlier)
    check(cpl_log[earlier][33], $sformatf(
          "readback_log_location: CTR_RD: completion %h without ecc_uncorrectable",
          cpl_log[earlier]));
  readback_expect_entry("CTR_RD", LOGC_READ_ECC, readback_loc(EW_COUNTER, 0, 2, 0, 9), k);

  // A refused readback halts the ring, and its entry carries the
  // descriptor's own fields
  readback_log_empty("refused TBL_RD");
  refused = new();
  refused.opcode = OPC_TBL_RD;
  refused.table_code = TBL_VIS;
  refused.tree = tree;
  refused.gen = 1'b1;
  refused.stage = spare_stage;
  refused.index = BUCKETS;
  refused.rdbk_addr = ECC_RDBK_ADDR;
  refused.expect_status = STS_RANGE;
  k = cmd_prod;
  ring_submit(refused);
  ring_submit(host_parse("NOP"));
  ring_doorbell();
  host_wait_halt(status);
  check(status[1] && int'(status[15:8]) == LOGC_DESC_RANGE, $sformatf(
        "readback_log_location: refused TBL_RD: STATUS %h, expected HALTED with HALT_CODE %02h",
        status, LOGC_DESC_RANGE));
  readback_expect_entry("refused TBL_RD", LOGC_DESC_RANGE, ecc_loc(
                        TBL_VIS, tree, spare_stage, 1, BUCKETS, -1), k);
  host_wait_front_past(k);
  host_resume(1'b1, (k + 1) % cmd_size, "readback_log_location");
  ring_wait_idle();

  // A lookup test by the rules of finish_test: a few keys on the empty tables
  u_parser.push(ecc_key(80));
  u_parser.push(ecc_key(45000));
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// ecc_corr_count_uncorr: a lookup that meets a corrected word and an
// uncorrectable one counts as uncorrectable only
// ---------------------------------------------------------------------------
localparam int MIXED_BATCHES = 4;
localparam int MIXED_BATCH_KEYS = 5;
localparam int MIXED_ROUNDS = 4;

bit mixed_watch;
bit [191:0] mixed_results[$];

always @(posedge clk) begin
  if (mixed_watch && rst_n && res_tvalid && res_tready) mixed_results.push_back(res_tdata);
end

// The table of ecc_load with a single-bit error in one word and a double-bit
// error in another
task automatic mixed_load(ecc_word_e corrected, ecc_word_e broken, ref tb_rule rules[$]);
  ecc_word_e order[$];
  order = '{EW_ACTION, EW_SLOT, EW_VIS, EW_LEAF, EW_NODE, EW_BASE, EW_OVF, EW_OVF_VIS, EW_ROOT};
  ecc_rules(rules);
  model.set_rules(rules);
  set_default_action(ECC_MISS_ACTION);
  submit_text("ACT_WR index=0x41 rec=0x00ecc000c0de0041");
  submit_text("ACT_WR index=0x42 rec=0x00ecc000c0de0042");
  submit_text("RULE_WR tree=0 stage=1 bucket=5 id=2 prio=2 DP=800-30000 act=0x42");
  submit_text("LEAF_WR tree=0 index=10 bucket=5 mask=0x2");
  foreach (order[i])
  if (ecc_word_built(order[i]))
    ecc_submit(ecc_line(order[i]), order[i] == corrected ? 1 : order[i] == broken ? 2 : 0);
  submit_text("COMMIT");
  ring_wait_idle();
endtask

// Each ECC count and the ECC bits of INT_STATUS. Only the two named tables
// may count; -1 names none.
task automatic mixed_expect(int corrected, int uncorrectable, int corrected_table,
                            int uncorrectable_table, string what);
  ecc_expect_count(CSR_ECC_CORR_CNT, corrected, {what, ": ECC_CORR_CNT"});
  ecc_expect_count(CSR_ECC_UNCORR_CNT, uncorrectable, {what, ": ECC_UNCORR_CNT"});
  for (int k = 0; k <= TBL_COUNTER; k++) begin
    ecc_expect_count(CSR_ECC_CORR_T + 12'(8 * k), k == corrected_table ? corrected : 0,
                     $sformatf("%s: ECC_CORR_T[%0d]", what, k));
    ecc_expect_count(CSR_ECC_UNCORR_T + 12'(8 * k), k == uncorrectable_table ? uncorrectable : 0,
                     $sformatf("%s: ECC_UNCORR_T[%0d]", what, k));
  end
  csr_expect(CSR_INT_STATUS, 32'h4c, {
             25'd0, corrected + uncorrectable > 0, 2'd0, uncorrectable > 0, corrected > 0, 2'd0},
             {what, ": INT_STATUS ECC_CORR, ECC_UNCORR and LOG"});
endtask

// Before the keys of a part: an empty log, and cleared counts and interrupt bits
task automatic mixed_start(string what);
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  ecc_log_pull();
  check(ecc_log.size() == 0 && !ecc_log_overflow, $sformatf(
        "%s: %0d log entries before the keys", what, ecc_log.size()));
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  ecc_clear_counts();
  mixed_expect(0, 0, -1, -1, {what, " after the clear"});
  mixed_results.delete();
  mixed_watch = 1'b1;
endtask

// Keys with DP up to 1000, 21 cycles apart, so that no log entry waits behind
// another and consecutive keys count in alternate copies. The log is pulled
// after every batch because it takes corrected entries only while it holds
// fewer than eight.
task automatic mixed_keys(int batches, int batch_keys);
  for (int b = 0; b < batches; b++) begin
    for (int i = 0; i < batch_keys; i++) u_parser.push(ecc_key($urandom_range(1000), 20));
    wait_drain();
    ecc_log_pull();
  end
endtask

function automatic void mixed_check_results(int count, bit error, bit match, int rule_id,
                                            bit [63:0] action, int hit, string what);
  check(mixed_results.size() == count, $sformatf(
        "%s: %0d results, expected %0d", what, mixed_results.size(), count));
  foreach (mixed_results[i]) begin
    bit [191:0] word;
    word = mixed_results[i];
    check(word[1] == error && word[0] == match && int'(word[23:8]) == rule_id &&
          word[127:64] == action && (hit < 0 || word[167:128] == 40'(hit)), $sformatf(
          "%s: result %0d error %0d match %0d rule %0d action %h hit %0d, expected %0d %0d %0d %h %0d",
          what,
          i,
          word[1],
          word[0],
          word[23:8],
          word[127:64],
          word[167:128],
          error,
          match,
          rule_id,
          action,
          hit
          ));
  end
endfunction

function automatic void mixed_check_log(int count, int code, ecc_loc_t loc, string what);
  check(ecc_log.size() == count && !ecc_log_overflow, $sformatf(
        "%s: %0d log entries (overflow %0d), expected %0d", what, ecc_log.size(), ecc_log_overflow,
        count));
  foreach (ecc_log[i])
    check(ecc_entry_is(ecc_log[i], code, loc), $sformatf(
          "%s: log entry %s, expected %s", what, ecc_entry_text(ecc_log[i]), ecc_loc_text(code, loc)
          ));
endfunction

// Part 1: the root of tree 1 uncorrectable and that of tree 0 corrected, both
// invalid. A one-tree build has a corrected root and an uncorrectable leaf 9.
task automatic mixed_part_search();
  tb_rule rules[$];
  tb_rule region;
  ecc_loc_t loc;
  int table_code;
  int keys;
  string what;
  what = "part 1";
  start_up();
  region = new();
  if (NUM_TREES > 1) begin
    model.set_rules(rules);
    model.pending_errors.push_back(region);
    ecc_submit("ROOT_WR tree=1 root=none gen=1", 2);
    ecc_submit("ROOT_WR tree=0 root=none gen=1", 1);
    submit_text("COMMIT");
    ring_wait_idle();
    table_code = TBL_ROOT;
    loc = ecc_loc(TBL_ROOT, 1, -1, 1, -1, ecc_syndrome(ecc_data_bits(EW_ROOT), 2));
  end else begin
    $display("ecc_corr_count_uncorr: part 1 has no tree 1 here, so leaf 9 is broken instead");
    for (int f = 0; f < NUM_FIELDS; f++) if (field_name(f) == "DP") region.op_b[f] = 1000;
    model.pending_errors.push_back(region);
    mixed_load(EW_ROOT, EW_LEAF, rules);
    table_code = TBL_LEAF;
    loc = ecc_lookup_loc(EW_LEAF, 2);
  end
  model.pending_errors.delete();

  mixed_start(what);
  mixed_keys(MIXED_BATCHES, MIXED_BATCH_KEYS);
  mixed_watch = 1'b0;
  keys = MIXED_BATCHES * MIXED_BATCH_KEYS;
  mixed_check_results(keys, 1'b1, 1'b0, 0, model.fail_action, -1, what);
  mixed_expect(0, keys, -1, table_code, what);
  mixed_check_log(keys, LOGC_LOOKUP_ECC, loc, what);
endtask

// Part 2: rule 1 hit through a corrected root, with both copies of its
// counter stored uncorrectable by a CTR_RD before every pair of keys. The
// first hit of a copy restarts it, so each pair of keys meets both copies.
task automatic mixed_part_counter(bit [63:0] record);
  longint counter_errors;
  int lookups;
  string what;
  what = "part 2";
  mixed_start(what);
  for (int round = 0; round < MIXED_ROUNDS; round++) begin
    ecc_submit(ecc_line(EW_COUNTER), 2);
    counter_errors = sb.counter_errors;
    mixed_keys(1, 2);
    check(sb.counter_errors - counter_errors == 2, $sformatf(
          "%s: round %0d gave %0d counter errors, expected one per copy", what, round,
          sb.counter_errors - counter_errors));
  end
  mixed_watch = 1'b0;
  lookups = 2 * MIXED_ROUNDS;
  mixed_check_results(lookups, 1'b1, 1'b1, 1, record, 1, what);
  mixed_expect(0, lookups, -1, TBL_COUNTER, what);
  mixed_check_log(lookups, LOGC_COUNTER_ECC, ecc_lookup_loc(EW_COUNTER, 2), what);
  check(ecc_log_count(LOGC_COUNTER_ECC, ecc_lookup_loc(EW_COUNTER, 2, 0)) == MIXED_ROUNDS &&
            ecc_log_count(LOGC_COUNTER_ECC, ecc_lookup_loc(EW_COUNTER, 2, 1)) == MIXED_ROUNDS,
        $sformatf("%s: expected %0d entries for copy A and %0d for copy B", what, MIXED_ROUNDS,
                  MIXED_ROUNDS));
endtask

// Part 3: the corrected root alone, which must count once per lookup
task automatic mixed_part_alone(bit [63:0] record);
  int keys;
  string what;
  what = "part 3";
  mixed_start(what);
  mixed_keys(MIXED_BATCHES, MIXED_BATCH_KEYS);
  mixed_watch = 1'b0;
  keys = MIXED_BATCHES * MIXED_BATCH_KEYS;
  mixed_check_results(keys, 1'b0, 1'b1, 1, record, -1, what);
  mixed_expect(keys, 0, TBL_ROOT, -1, what);
  mixed_check_log(keys, LOGC_LOOKUP_CORR, ecc_lookup_loc(EW_ROOT, 1), what);
endtask

task automatic test_ecc_corr_count_uncorr();
  tb_rule rules[$];
  bit [63:0] record;
  longint errors;
  errors = sb.errors;
  mixed_part_search();
  $display("ecc_corr_count_uncorr: part 1, %0d failed checks", sb.errors - errors);

  start_up();
  ecc_load(EW_ROOT, 1, rules);
  record = model.action_rec(model.epochs[model.current_epoch()], ECC_HIT_ACTION);
  errors = sb.errors;
  mixed_part_counter(record);
  $display("ecc_corr_count_uncorr: part 2, %0d failed checks", sb.errors - errors);
  errors = sb.errors;
  mixed_part_alone(record);
  $display("ecc_corr_count_uncorr: part 3, %0d failed checks", sb.errors - errors);
endtask

initial begin
  wait (started);
  if (selected == "ecc_corr_count_uncorr") begin
    test_ecc_corr_count_uncorr();
    finish_test();
  end
end

function automatic bit ecc_test_known(string name);
  case (name)
    "ecc_lookup_single", "ecc_lookup_double", "ecc_scrub_words", "ecc_burst", "ecc_action_burst",
        "ecc_corr_count_uncorr",
        "ecc_scrub_rate", "ecc_scrub_reset", "ecc_scrub_pass", "ecc_scrub_race",
        "ecc_scrub_words_early", "ecc_scrub_rate_short", "ecc_scrub_race_early",
        "readback_log_location":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// One process per test, so that each test's inlined tasks become C++ of
// their own rather than one function that the compiler takes minutes on
initial begin
  wait (started);
  if (selected == "ecc_lookup_single") begin
    test_ecc_lookup_single();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ecc_lookup_double") begin
    test_ecc_lookup_double();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ecc_scrub_words" || selected == "ecc_scrub_words_early") begin
    test_ecc_scrub_words();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ecc_burst") begin
    test_ecc_burst();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ecc_action_burst") begin
    test_ecc_action_burst();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ecc_scrub_rate" || selected == "ecc_scrub_rate_short") begin
    test_ecc_scrub_rate();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ecc_scrub_pass") begin
    test_ecc_scrub_pass();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ecc_scrub_race" || selected == "ecc_scrub_race_early") begin
    if (selected == "ecc_scrub_race") test_ecc_scrub_race();
    else test_ecc_scrub_race_early();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ecc_scrub_reset") begin
    test_ecc_scrub_reset();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "readback_log_location") begin
    test_readback_log_location();
    finish_test();
  end
end
