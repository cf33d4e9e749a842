// Counter tests, included by cla_tb. Every result's hit field and every
// CTR_RD sum is checked by the counter model of the scoreboard.

localparam int CTR_HOT_A = 'h100;
localparam int CTR_HOT_B = 'h101;
localparam int CTR_MISS = 'h1f0;

// A key with this DP and random other fields
function automatic key_item_t dp_key(int dp, int gap = 0);
  tb_rule aim[$];
  tb_rule rule;
  key_item_t item;
  rule = new();
  for (int f = 0; f < NUM_FIELDS; f++)
  if (field_name(f) == "DP") begin
    rule.op_a[f] = field_t'(dp);
    rule.op_b[f] = field_t'(dp);
  end
  aim.push_back(rule);
  item = random_key(aim, 0, 1'b1);
  item.gap = gap;
  return item;
endfunction

task automatic ctr_load();
  tb_rule rules[$];
  tb_desc descs[$];
  set_default_action(CTR_MISS);
  load_files({typed_dir, "/counters.rules"}, {typed_dir, "/counters.desc"}, rules, descs);
endtask

// The same table in generation 0 too, so that COMMITs may flip freely; C
// ends at 1 again
task automatic ctr_load_both();
  tb_rule rules[$];
  tb_desc descs[$];
  tb_desc gen0[$];
  set_default_action(CTR_MISS);
  load_files({typed_dir, "/counters.rules"}, {typed_dir, "/counters.desc"}, rules, descs);
  per_gen_copy(descs, 1'b0, gen0);
  foreach (gen0[i]) ring_submit(gen0[i]);
  submit_commit();
  submit_commit();
  ring_wait_idle();
endtask

function automatic tb_desc ctr_read_desc(int index, bit clear);
  tb_desc read;
  read = new();
  read.opcode = OPC_CTR_RD;
  read.index = index;
  read.clear = clear;
  return read;
endfunction

// Cycle of the last one-beat write into the completion ring
longint ctr_cpl_aw_cycle;

always @(posedge clk) begin
  if (rst_n && axi_awvalid && axi_awready && axi_awlen == 0 && axi_awaddr >= cpl_base &&
      axi_awaddr < cpl_base + 16 * cpl_size)
    ctr_cpl_aw_cycle = tb_env::cycle;
end

// One CTR_RD on an idle ring; returns the cycles from the doorbell to its
// completion write
task automatic ctr_timed_read(int index, bit clear, output longint cycles);
  longint start;
  ring_wait_idle();
  ring_submit(ctr_read_desc(index, clear));
  ctr_cpl_aw_cycle = -1;
  start = tb_env::cycle;
  ring_doorbell();
  ring_wait_idle();
  cycles = ctr_cpl_aw_cycle - start;
endtask

// ---------------------------------------------------------------------------
// ctr_repeat_hits: hits on one counter at every distance, with reads and
// clears falling between them
// ---------------------------------------------------------------------------
task automatic test_ctr_repeat_hits();
  int distances[$] = '{1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 16};
  longint reads_before;

  start_up();
  ctr_load();
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  reads_before = model.counters.reads_settled;

  foreach (distances[d]) begin
    int distance;
    distance = distances[d];

    // Keys on every cycle; HOT_A every distance-th key, the others on HOT_B or missing
    for (int i = 0; i < 400; i++)
      u_parser.push(dp_key(i % distance == 0 ? 80 : (i / distance) % 2 == 0 ? 81 : 5000));
    wait_cycles($urandom_range(40, 120));
    ring_submit(ctr_read_desc(CTR_HOT_A, 1'b1));
    ring_doorbell();
    wait_cycles($urandom_range(60, 140));
    ring_submit(ctr_read_desc(CTR_HOT_A, 1'b1));
    ring_submit(ctr_read_desc(CTR_HOT_B, 1'b0));
    ring_doorbell();
    ring_wait_idle();
    wait_drain();

    // Only HOT_A keys, distance - 1 idle cycles apart, so reads take the gaps
    for (int i = 0; i < 200; i++) u_parser.push(dp_key(80, distance - 1));
    wait_cycles($urandom_range(30, 90));
    ring_submit(ctr_read_desc(CTR_HOT_A, 1'b1));
    ring_doorbell();
    wait_cycles($urandom_range(30, 90));
    ring_submit(ctr_read_desc(CTR_HOT_A, 1'b1));
    ring_doorbell();
    ring_wait_idle();
    wait_drain();
    $display("ctr_repeat_hits: distance %0d done, %0d results", distance, sb.results);
  end
  check(model.counters.reads_settled - reads_before == 5 * distances.size(), $sformatf(
        "%0d counter reads settled, expected %0d", model.counters.reads_settled - reads_before,
        5 * distances.size()));
endtask

// ---------------------------------------------------------------------------
// ctr_read_clear_traffic: read-and-clear of hot counters under full-rate keys
// ---------------------------------------------------------------------------
// Module-level, because a flag local to the task would reach the forked
// feeder only as a copy in Verilator and never stop it
bit clear_feeding;

task automatic test_ctr_read_clear_traffic();
  int share;
  longint idle_max;
  longint cycles;

  if (!$value$plusargs("UPD_SHARE=%d", share)) share = 32;
  start_up();
  ctr_load();
  csr_write(CSR_UPD_SHARE, share);
  u_consumer.mode = u_consumer.READY_ALWAYS;

  // Time of a read with no keys, the base of the bound
  idle_max = 0;
  for (int i = 0; i < 4; i++) begin
    ctr_timed_read(CTR_HOT_A, 1'b1, cycles);
    if (cycles > idle_max) idle_max = cycles;
  end
  $display("MEASURE ctr_read_idle %0d", idle_max);

  clear_feeding = 1'b1;
  fork
    while (clear_feeding) begin
      if (u_parser.pending() < 2000)
        for (int i = 0; i < 1000; i++) begin
          int pick;
          pick = $urandom_range(99);
          u_parser.push(dp_key(pick < 45 ? 80 : pick < 90 ? 81 : 7000));
        end
      repeat (200) @(posedge clk);
    end
  join_none

  // Keys in 119 of 120 cycles, then on every cycle. The one gap of each 120
  // cycles always has the same parity, so only the forced pair serves the
  // other copy.
  for (int phase = 0; phase < 2; phase++) begin
    longint worst;
    u_parser.mode = phase == 0 ? u_parser.MODE_PATTERN : u_parser.MODE_CONTINUOUS;
    u_parser.pattern_on = 119;
    u_parser.pattern_period = 120;
    wait_cycles(500);
    worst = 0;
    for (int n = 0; n < 16; n++) begin
      ctr_timed_read(n % 2 == 0 ? CTR_HOT_A : CTR_HOT_B, n % 4 != 3, cycles);
      if (cycles > worst) worst = cycles;
      wait_cycles($urandom_range(20, 200));
    end
    $display("MEASURE ctr_read_%s %0d", phase == 0 ? "119_of_120" : "every_cycle", worst);
    // A forced pair comes within UPD_SHARE cycles and reaches the counters
    // with the keys, less than LATENCY cycles later
    check(worst <= idle_max + share + LATENCY, $sformatf(
          "%s: CTR_RD took %0d cycles, bound %0d (idle %0d + UPD_SHARE %0d + LATENCY %0d)",
          phase == 0 ? "keys in 119 of 120 cycles" : "keys on every cycle", worst,
          idle_max + share + LATENCY, idle_max, share, LATENCY));
  end
  clear_feeding = 1'b0;
  u_parser.flush();
  u_parser.mode = u_parser.MODE_CONTINUOUS;
endtask

// ---------------------------------------------------------------------------
// ctr_slverr_resume: the completion of a read-and-clear fails, the ring is
// resumed, and the sum arrives once without a second clear
// ---------------------------------------------------------------------------
task automatic test_ctr_slverr_resume();
  int k;
  int seen;
  int found;
  bit [31:0] saved[4];
  bit [127:0] kept;
  tb_rule aim[$];

  start_up();
  csr_write(CSR_INT_STATUS, 32'h7f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  ctr_load();
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 70;
  u_consumer.mode = u_consumer.READY_RANDOM;
  u_consumer.ready_pct = 90;
  for (int i = 0; i < 3000; i++) u_parser.push(dp_key($urandom_range(1) == 0 ? 80 : 81));
  wait_cycles(800);

  k = cmd_prod;
  seen = cpl_log.size();
  u_mem.write_latency = 60;
  u_mem.add_error(cpl_base + 16 * (k % cpl_size), cpl_base + 16 * (k % cpl_size) + 15, 1'b1,
                  HOST_SLVERR, 1);
  ring_submit(ctr_read_desc(CTR_HOT_A, 1'b1));
  ring_submit(host_parse("NOP"));
  ring_doorbell();

  host_expect_halt(LOGC_CPL_AXI, -1, k, "CTR_RD completion SLVERR");
  for (int i = 0; i < 4; i++) csr_read(CSR_SAVED_CPL0 + 12'(4 * i), saved[i]);
  kept = {saved[3], saved[2], saved[1], saved[0]};
  check(int'(kept[15:0]) == k && int'(kept[23:16]) == OPC_CTR_RD && kept[31:24] == STS_OK,
        $sformatf("SAVED_CPL %h is not the CTR_RD's completion", kept));

  // Hits keep landing during the halt; a second clear would lose them
  wait_cycles(2000);
  u_mem.write_latency = 2;
  host_resume(1'b0, 0, "CTR_RD completion SLVERR");
  ring_wait_idle();
  found = 0;
  for (int i = seen; i < cpl_log.size(); i++)
  if (int'(cpl_log[i][15:0]) == k) begin
    found++;
    check(cpl_log[i] == kept, $sformatf("completion %h after resume, SAVED_CPL was %h",
                                        cpl_log[i], kept));
  end
  check(found == 1, $sformatf("the CTR_RD completed %0d times", found));
  for (int i = 0; i < 1000; i++) u_parser.push(dp_key($urandom_range(1) == 0 ? 80 : 81));
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// ctr_tbl_rd: readback of each counter copy, and the refused reads
// ---------------------------------------------------------------------------
task automatic test_ctr_tbl_rd();
  // Counter 0x1234, wrapped into a build with fewer counters
  int indices[4] = '{CTR_HOT_A, CTR_HOT_B, CTR_MISS, 'h1234 % COUNTER_COUNT};
  bit [511:0] data;

  start_up();
  csr_write(CSR_INT_STATUS, 32'h7f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  ctr_load();
  u_parser.mode = u_parser.MODE_BURST;
  for (int i = 0; i < 1500; i++) begin
    int pick;
    pick = $urandom_range(2);
    u_parser.push(dp_key(pick == 0 ? 80 : pick == 1 ? 81 : 6000));
  end
  wait_drain();

  // With no keys in flight each copy has one value; the model checks it
  foreach (indices[i])
  for (int stage = 0; stage < 2; stage++) begin
    ctr_pair_t value;
    int state;
    host_read(TBL_COUNTER, 0, 1'b0, stage, indices[i], data);
    check(data[511:88] == '0, $sformatf("COUNTER %0h copy %0d: readback bits above 87 set %h",
                                       indices[i], stage, data));
    check(model.counters.get(indices[i], stage).definite(value, state), $sformatf(
          "COUNTER %0h copy %0d has no definite value", indices[i], stage));
    $display("ctr_tbl_rd: counter %0h copy %0d packets %0d bytes %0d", indices[i], stage,
             data[39:0], data[87:40]);
  end

  // Readbacks while keys run fall anywhere in the stream of hits
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 80;
  for (int i = 0; i < 3000; i++) u_parser.push(dp_key($urandom_range(1) == 0 ? 80 : 81));
  for (int i = 0; i < 8; i++) begin
    host_read(TBL_COUNTER, 0, 1'b0, i % 2, i < 4 ? CTR_HOT_A : CTR_HOT_B, data);
    wait_cycles($urandom_range(10, 200));
  end
  wait_drain();

  // Copy 2, and pairs past the last one, are refused
  ctr_refused($sformatf("TBL_RD table=COUNTER stage=2 index=5 addr=0x%0h", host_rdbk_addr),
              "TBL_RD of counter copy 2");
  ctr_refused($sformatf("TBL_RD table=COUNTER stage=0 index=%0d addr=0x%0h", COUNTER_COUNT,
                        host_rdbk_addr), $sformatf("TBL_RD of counter %0d", COUNTER_COUNT));
  ctr_refused($sformatf("CTR_RD ctr=%0d clear=1", COUNTER_COUNT), $sformatf(
              "CTR_RD of counter %0d", COUNTER_COUNT));
endtask

// A descriptor refused with RANGE: the ring halts with one log entry, and the
// host skips the descriptor
task automatic ctr_refused(string line, string what);
  tb_desc desc;
  int k;
  desc = host_parse(line);
  if (desc == null) return;
  check(desc.usual_status() == STS_RANGE, {what, ": the model does not expect RANGE"});
  desc.expect_status = STS_RANGE;
  k = cmd_prod;
  ring_submit(desc);
  ring_submit(host_parse("NOP"));
  ring_doorbell();
  host_expect_halt(LOGC_DESC_RANGE, desc.tree, k, what);
  host_wait_front_past(k);
  host_resume(1'b1, (k + 1) % cmd_size, what);
  ring_wait_idle();
endtask

// ---------------------------------------------------------------------------
// ctr_ecc_inject: counter words stored with ECC_INJECT by CTR_RD
// ---------------------------------------------------------------------------
// Reads the error log and returns how many entries had each code, checking
// that they name the counter table and this index
task automatic ctr_log_codes(int index, output int codes[int]);
  bit [31:0] log_status;
  bit [31:0] low;
  bit [31:0] high;
  csr_read(CSR_ERR_LOG_STATUS, log_status);
  codes.delete();
  for (int i = 0; i < int'(log_status[4:0]); i++) begin
    int code;
    csr_read(CSR_ERR_LOG_LO, low);
    csr_read(CSR_ERR_LOG_HI, high);
    code = int'(low[7:0]);
    codes[code] = codes.exists(code) ? codes[code] + 1 : 1;
    // One READ_ECC entry of a CTR_RD stands for both copies, as stage 2
    check(int'(low[15:12]) == TBL_COUNTER && int'({high[7:0], low[31:24]}) == index &&
          (low[20:16] <= 1 || (code == LOGC_READ_ECC && low[20:16] == 2)), $sformatf(
          "log entry %h_%h: expected table %0d, index %0h and a copy number", high, low,
          TBL_COUNTER, index));
  end
endtask

task automatic ctr_ecc_counts(int corrected, int uncorrectable, string what);
  bit [31:0] value;
  csr_read(CSR_ECC_CORR_CNT, value);
  check(int'(value) == corrected, $sformatf("%s: ECC_CORR_CNT %0d, expected %0d", what, value,
                                            corrected));
  csr_read(CSR_ECC_UNCORR_CNT, value);
  check(int'(value) == uncorrectable, $sformatf("%s: ECC_UNCORR_CNT %0d, expected %0d", what, value,
                                                uncorrectable));
  csr_read(CSR_ECC_CORR_T + 8 * TBL_COUNTER, value);
  check(int'(value) == corrected, $sformatf("%s: ECC_CORR_T[COUNTER] %0d, expected %0d", what,
                                            value, corrected));
  csr_read(CSR_ECC_UNCORR_T + 8 * TBL_COUNTER, value);
  check(int'(value) == uncorrectable, $sformatf("%s: ECC_UNCORR_T[COUNTER] %0d, expected %0d",
                                                what, value, uncorrectable));
  csr_write(CSR_ECC_CORR_CNT, 0);
  csr_write(CSR_ECC_UNCORR_CNT, 0);
  csr_write(CSR_ECC_CORR_T + 8 * TBL_COUNTER, 0);
  csr_write(CSR_ECC_UNCORR_T + 8 * TBL_COUNTER, 0);
endtask

task automatic test_ctr_ecc_inject();
  int codes[int];
  start_up();
  ctr_load();
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_BURST;
  for (int i = 0; i < 400; i++) u_parser.push(dp_key(80 + i % 2));
  wait_drain();
  ctr_ecc_counts(0, 0, "before the injections");

  // Both copies of HOT_A cleared into uncorrectable words, both copies of
  // HOT_B written back with a corrected bit
  arm_inject(2);
  ring_submit(ctr_read_desc(CTR_HOT_A, 1'b1));
  ring_wait_idle();
  arm_inject(1);
  ring_submit(ctr_read_desc(CTR_HOT_B, 1'b0));
  ring_wait_idle();
  csr_expect(CSR_ECC_INJECT, 32'h3, 32'h0, "ECC_INJECT after the CTR_RD");
  ctr_ecc_counts(0, 0, "after the injecting reads");

  // The first hit of each HOT_A copy restarts it with the error bit; the
  // first hit of each HOT_B copy corrects it
  for (int i = 0; i < 100; i++) u_parser.push(dp_key(80));
  wait_drain();
  check(sb.counter_errors == 2, $sformatf("%0d results with a counter error, expected 2",
                                          sb.counter_errors));
  ctr_log_codes(CTR_HOT_A, codes);
  check(codes.size() == 1 && codes.exists(LOGC_COUNTER_ECC) && codes[LOGC_COUNTER_ECC] == 2,
        $sformatf("%0d log codes after the HOT_A hits, expected two COUNTER_ECC", codes.size()));
  ctr_ecc_counts(0, 2, "HOT_A hits");
  for (int i = 0; i < 100; i++) u_parser.push(dp_key(81));
  wait_drain();
  ctr_log_codes(CTR_HOT_B, codes);
  check(codes.size() == 1 && codes.exists(LOGC_LOOKUP_CORR) && codes[LOGC_LOOKUP_CORR] == 2,
        $sformatf("%0d log codes after the HOT_B hits, expected two LOOKUP_CORR", codes.size()));
  ctr_ecc_counts(2, 0, "HOT_B hits");

  // A CTR_RD that finds both copies uncorrectable adds zero and clears them
  arm_inject(2);
  ring_submit(ctr_read_desc(CTR_HOT_B, 1'b0));
  ring_wait_idle();
  ring_submit(ctr_read_desc(CTR_HOT_B, 1'b1));
  ring_wait_idle();
  ctr_log_codes(CTR_HOT_B, codes);
  check(codes.size() == 1 && codes.exists(LOGC_READ_ECC), $sformatf(
        "%0d log codes after the read of uncorrectable copies, expected READ_ECC", codes.size()));
  ctr_ecc_counts(0, 1, "read of uncorrectable copies");
  for (int i = 0; i < 100; i++) u_parser.push(dp_key(80 + i % 2));
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// count_clear_traffic: LOOKUP_CNT, HIT_CNT and MISS_CNT cleared by register
// writes under traffic and backpressure, every read checked exactly
// ---------------------------------------------------------------------------
localparam int COUNT_KEYS = 6000;

// A result is counted LATENCY - 1 edges after its key is accepted. A write
// taken at edge w clears what was counted up to w, and a _LO read taken at
// edge r returns what was counted after the last clear taken before r, up to
// r. A clear taken at the same edge as the read acts after it.
localparam int COUNT_DELAY = LATENCY - 1;

bit count_watch;
longint count_accept[$];
longint count_aw_cycle;
longint count_w_cycle;
longint count_ar_cycle;
int count_ready_splits;

// Matches among the first n results, from the model
int count_hits[$];

// Edges at which each count was cleared
longint count_clear_edges[3][$];

int count_reads;
int count_clears[3][2];
int count_same_edge;
int count_mismatches;

// Results counted right at a clear or read edge and at the edge after it
int count_clear_at_edge;
int count_clear_after_edge;
int count_read_at_edge;
int count_read_after_edge;

always @(posedge clk) begin
  if (count_watch && rst_n) begin
    if (key_tvalid && key_tready) count_accept.push_back(tb_env::cycle);
    if (csr_awvalid && csr_awready) count_aw_cycle = tb_env::cycle;
    if (csr_wvalid && csr_wready) count_w_cycle = tb_env::cycle;
    if (csr_arvalid && csr_arready) count_ar_cycle = tb_env::cycle;
    if (csr_awready != csr_wready) count_ready_splits++;
  end
end

function automatic string count_name(int which);
  case (which)
    0: return "LOOKUP_CNT";
    1: return "HIT_CNT";
    default: return "MISS_CNT";
  endcase
endfunction

function automatic bit [11:0] count_addr(int which);
  case (which)
    0: return CSR_LOOKUP_CNT_LO;
    1: return CSR_HIT_CNT_LO;
    default: return CSR_MISS_CNT_LO;
  endcase
endfunction

// Results counted at or before edge e
function automatic int count_results_by(longint e);
  int n;
  n = 0;
  while (n < count_accept.size() && count_accept[n] + COUNT_DELAY <= e) n++;
  return n;
endfunction

// Events of one count at or before edge e, from the model's match bits
function automatic int count_events_by(int which, longint e);
  int n;
  n = count_results_by(e);
  case (which)
    0: return n;
    1: return count_hits[n];
    default: return n - count_hits[n];
  endcase
endfunction

function automatic int count_events_at(int which, longint e);
  return count_events_by(which, e) - count_events_by(which, e - 1);
endfunction

// Value of a count after edge r, as a read taken at r returns it
function automatic int count_expected(int which, longint r);
  longint cleared;
  cleared = -1;
  for (int i = 0; i < count_clear_edges[which].size(); i++)
    if (count_clear_edges[which][i] < r && count_clear_edges[which][i] > cleared)
      cleared = count_clear_edges[which][i];
  return count_events_by(which, r) - (cleared < 0 ? 0 : count_events_by(which, cleared));
endfunction

// Edge at which the write just answered was taken
function automatic longint count_write_edge(string what);
  check(count_aw_cycle == count_w_cycle, $sformatf(
        "count_clear_traffic: %s took its address at edge %0d and its data at edge %0d",
        what, count_aw_cycle, count_w_cycle));
  return count_aw_cycle;
endfunction

function automatic void count_note_clear(int which, bit high_half, longint w);
  count_clear_edges[which].push_back(w);
  count_clears[which][high_half]++;
  if (count_events_at(which, w) > 0) count_clear_at_edge++;
  if (count_events_at(which, w + 1) > 0) count_clear_after_edge++;
endfunction

function automatic void count_check_read(int which, bit [31:0] value, longint r, string how);
  int expected;
  expected = count_expected(which, r);
  count_reads++;
  if (count_events_at(which, r) > 0) count_read_at_edge++;
  if (count_events_at(which, r + 1) > 0) count_read_after_edge++;
  if (value != 32'(expected)) count_mismatches++;
  check(value == 32'(expected), $sformatf(
        "count_clear_traffic: %s_LO %s at edge %0d reads %0d, expected %0d (%0d results counted)",
        count_name(which), how, r, value, expected, count_results_by(r)));
endfunction

// No count reaches 2^32 here, so the half latched by a _LO read is zero
task automatic count_read_high(int which, bit [31:0] low_half);
  bit [31:0] high_half;
  csr_read(count_addr(which) + 12'h4, high_half);
  check(high_half == 0, $sformatf("count_clear_traffic: %s_HI reads %0d after _LO read %0d",
                                  count_name(which), high_half, low_half));
endtask

task automatic count_clear(int which, bit high_half);
  csr_write(count_addr(which) + (high_half ? 12'h4 : 12'h0), $urandom);
  count_note_clear(which, high_half, count_write_edge("a clear"));
endtask

task automatic count_read(int which);
  bit [31:0] low_half;
  csr_read(count_addr(which), low_half);
  count_check_read(which, low_half, count_ar_cycle, "read");
  count_read_high(which, low_half);
endtask

// A clear and a _LO read of one count offered together. Whichever edges
// the block takes them at, the rule gives the value read.
task automatic count_clear_and_read(int which, bit high_half);
  bit [31:0] low_half;
  longint w;
  csr_write_read(count_addr(which) + (high_half ? 12'h4 : 12'h0), $urandom, count_addr(which),
                 low_half);
  w = count_write_edge("a clear beside a read");
  count_note_clear(which, high_half, w);
  if (w == count_ar_cycle) count_same_edge++;
  count_check_read(which, low_half, count_ar_cycle, "read beside a clear");
  count_read_high(which, low_half);
endtask

task automatic count_read_all();
  int order[$] = '{0, 1, 2};
  order.shuffle();
  foreach (order[i]) count_read(order[i]);
endtask

task automatic test_count_clear_traffic();
  int epoch;
  int round;
  int which;
  int run_left;
  bit hit;
  lookup_info_t info;
  result_bits_t expected;

  start_up();
  ctr_load();
  epoch = model.current_epoch();

  // Nothing counted yet
  count_hits.delete();
  count_hits.push_back(0);
  count_watch = 1'b1;
  count_read_all();

  // Keys in runs of hits and misses, so that the three counts move apart
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 90;
  u_consumer.mode = u_consumer.READY_STALLS;
  u_consumer.ready_pct = 85;
  u_consumer.stall_pct = 1;
  u_consumer.stall_min = 20;
  u_consumer.stall_max = 200;
  run_left = 0;
  hit = 1'b0;
  for (int i = 0; i < COUNT_KEYS; i++) begin
    key_item_t item;
    if (run_left == 0) begin
      run_left = $urandom_range(8, 1);
      hit = $urandom_range(1);
    end
    run_left--;
    item = dp_key(hit ? 80 + $urandom_range(1) : $urandom_range(65535, 82));
    expected = model.lookup_info(item.hdr, item.tuser, epoch, info);
    count_hits.push_back(count_hits[$] + int'(expected[0]));
    u_parser.push(item);
  end
  check(count_hits[$] > COUNT_KEYS / 4 && count_hits[$] < 3 * COUNT_KEYS / 4, $sformatf(
        "count_clear_traffic: the model gives %0d hits in %0d keys", count_hits[$], COUNT_KEYS));

  // Each round clears one count, through _LO and _HI in turn, every fourth
  // one together with a read of it
  round = 0;
  while (u_parser.pending() > 0) begin
    wait_cycles($urandom_range(150, 10));
    which = round % 3;
    if (round % 4 == 3) count_clear_and_read(which, (round / 3) % 2 == 1);
    else count_clear(which, (round / 3) % 2 == 1);
    count_read_all();
    if ($urandom_range(1)) begin
      wait_cycles($urandom_range(60, 5));
      count_read($urandom_range(2));
    end
    round++;
  end
  wait_drain();
  count_read_all();
  check(count_accept.size() == COUNT_KEYS, $sformatf("count_clear_traffic: %0d keys accepted of %0d",
                                                     count_accept.size(), COUNT_KEYS));
  check(count_ready_splits == 0, $sformatf(
        "count_clear_traffic: o_csr_awready and o_csr_wready differed at %0d edges",
        count_ready_splits));

  // Every half clears every count, and results fall right at the edges
  for (int k = 0; k < 3; k++)
  for (int h = 0; h < 2; h++)
  check(count_clears[k][h] >= 3, $sformatf("count_clear_traffic: %0d clears of %s_%s",
                                           count_clears[k][h], count_name(k), h ? "HI" : "LO"));
  check(count_clear_at_edge > 0 && count_clear_after_edge > 0 && count_read_at_edge > 0 &&
        count_read_after_edge > 0, $sformatf(
        "count_clear_traffic: results at the clear edge %0d, after it %0d, at the read edge %0d, after it %0d",
        count_clear_at_edge, count_clear_after_edge, count_read_at_edge, count_read_after_edge));
  $display("count_clear_traffic: %0d rounds, %0d reads, %0d mismatches, %0d clears taken at the edge of a read",
           round, count_reads, count_mismatches, count_same_edge);
  $display("count_clear_traffic: clears with a result counted at their edge %0d and at the next %0d",
           count_clear_at_edge, count_clear_after_edge);
  $display("count_clear_traffic: reads with a result counted at their edge %0d and at the next %0d",
           count_read_at_edge, count_read_after_edge);
  $display("MEASURE count_clear_rounds %0d", round);
  $display("MEASURE count_clear_reads %0d", count_reads);
  $display("MEASURE count_clear_mismatches %0d", count_mismatches);
  $display("MEASURE count_clear_same_edge %0d", count_same_edge);
endtask

function automatic bit ctr_test_known(string name);
  case (name)
    "ctr_repeat_hits", "ctr_read_clear_traffic", "ctr_slverr_resume", "ctr_tbl_rd",
        "ctr_ecc_inject", "count_clear_traffic":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// One process per test, so that each test's inlined tasks become C++ of
// their own rather than one function that the compiler takes minutes on
initial begin
  wait (started);
  if (selected == "ctr_repeat_hits") begin
    test_ctr_repeat_hits();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ctr_read_clear_traffic") begin
    test_ctr_read_clear_traffic();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ctr_slverr_resume") begin
    test_ctr_slverr_resume();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ctr_ecc_inject") begin
    test_ctr_ecc_inject();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "ctr_tbl_rd") begin
    test_ctr_tbl_rd();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "count_clear_traffic") begin
    test_count_clear_traffic();
    finish_test();
  end
end
