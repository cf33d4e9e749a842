// Halt causes, kept completions across a CPL_BASE change, action registers
// written under keys and unaligned CSR accesses, included by cla_tb

localparam int RULES_ACT = 'h340;
localparam int RULES_SLOW_LATENCY = 300;

// Descriptor reads after the one at rules_slow_addr answer late
bit rules_slow_armed;
bit rules_slow_seen;
bit [63:0] rules_slow_addr;

always @(posedge clk)
  if (rst_n && rules_slow_armed && axi_arvalid && axi_arready && axi_araddr == rules_slow_addr)
    rules_slow_seen = 1'b1;

// The latency changes between edges, so the read at rules_slow_addr keeps
// the short one and every later read takes the long one
always @(negedge clk)
  if (rules_slow_armed && rules_slow_seen) begin
    u_mem.read_latency = RULES_SLOW_LATENCY;
    rules_slow_armed = 1'b0;
    rules_slow_seen = 1'b0;
  end

// Whole error log, oldest entry first
task automatic rules_read_log(output bit [63:0] entries[$]);
  bit [31:0] log_status;
  bit [31:0] low;
  bit [31:0] high;
  entries.delete();
  csr_read(CSR_ERR_LOG_STATUS, log_status);
  for (int i = 0; i < int'(log_status[4:0]); i++) begin
    csr_read(CSR_ERR_LOG_LO, low);
    csr_read(CSR_ERR_LOG_HI, high);
    entries.push_back({high, low});
  end
endtask

// An AXI error entry holds its code and descriptor index and nothing else
function automatic bit [63:0] rules_axi_entry(int code, int desc_index);
  bit [63:0] entry;
  entry = '0;
  entry[7:0] = code[7:0];
  entry[55:40] = desc_index[15:0];
  return entry;
endfunction

task automatic rules_expect_status(int code, string what);
  bit [31:0] status;
  csr_read(CSR_STATUS, status);
  check(status[1] && int'(status[15:8]) == code, $sformatf(
        "%s: STATUS %h, expected HALTED with HALT_CODE %02h", what, status, code));
endtask

// Waits until no write burst is open at the host memory
task automatic rules_wait_writes(string what);
  longint start;
  int quiet;
  start = tb_env::cycle;
  quiet = 0;
  while (quiet < 16) begin
    @(posedge clk);
    if (u_mem.aw_queue.size() == 0 && u_mem.b_queue.size() == 0 && !axi_awvalid && !axi_wvalid &&
        !axi_bvalid)
      quiet++;
    else quiet = 0;
    if (tb_env::cycle - start > 5000) begin
      check(1'b0, $sformatf("%s: host writes still open after 5000 cycles", what));
      return;
    end
  end
endtask

task automatic rules_halt_start(output tb_rule rules[$], output bit [63:0] records[5]);
  tb_desc descs[$];
  start_up();
  host_twelve_both(rules, descs);
  csr_write(CSR_INT_STATUS, 32'h7f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 60;
  push_random_keys(rules, 3000);
  foreach (records[i]) records[i] = {$urandom, $urandom};
endtask

// Each action written exactly once, after the halt it sat behind
task automatic rules_expect_records(bit [63:0] records[5], int count, string what);
  for (int i = 0; i < count; i++)
    host_expect_word(TBL_ACTION, 0, 1'b0, 0, RULES_ACT + i, 512'(records[i]), $sformatf(
                     "%s: action %0h", what, RULES_ACT + i));
endtask

// ---------------------------------------------------------------------------
// halt_first_cause: further AXI errors while the ring is halted
// ---------------------------------------------------------------------------
task automatic test_halt_first_cause();
  tb_rule rules[$];
  bit [63:0] records[5];
  bit [63:0] entries[$];
  bit [31:0] saved[4];
  bit [31:0] status;
  bit [1023:0] block;
  longint errors;
  int k;
  string what;

  rules_halt_start(rules, records);

  // Fetch errors on k and k+1, both reads out before the first answers
  what = "two fetch errors";
  u_mem.read_latency = 40;
  k = cmd_prod;
  for (int i = 0; i < 2; i++)
    submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", RULES_ACT + i, records[i]));
  submit_text("NOP");
  u_mem.add_error(cmd_base + 128 * k, cmd_base + 128 * k + 127, 1'b0, HOST_SLVERR, 1);
  u_mem.add_error(cmd_base + 128 * ((k + 1) % cmd_size), cmd_base + 128 * ((k + 1) % cmd_size) + 127,
                  1'b0, HOST_DECERR, 1);
  errors = u_mem.error_responses;
  ring_doorbell();
  host_wait_halt(status);
  repeat (300) @(posedge clk);
  u_mem.read_latency = 4;
  check(u_mem.error_responses - errors == 2, $sformatf(
        "%s: %0d of the two failing fetches were issued before the halt", what,
        u_mem.error_responses - errors));
  rules_expect_status(LOGC_FETCH_AXI, what);
  rules_read_log(entries);
  check(entries.size() == 1 && entries[0] == rules_axi_entry(LOGC_FETCH_AXI, k), $sformatf(
        "%s: %0d log entries (first %h), expected one, %h", what, entries.size(),
        entries.size() > 0 ? entries[0] : 64'd0, rules_axi_entry(LOGC_FETCH_AXI, k)));
  csr_expect(CSR_CMD_CONS, 32'hffff, k, {what, ": CMD_CONS"});
  check(cpl_expect.size() == 3 && cpl_expect[0].index == k, {
        what, ": a descriptor completed while halted"});
  host_resume(1'b0, 0, what);
  csr_expect(CSR_STATUS, 32'hff00, 32'h0, {what, ": HALT_CODE after RESUME"});
  ring_wait_idle();

  // Completion writes of k and k+1 and the readback write of k+2 fail, all
  // sent before the first response
  what = "completion error, then completion and readback errors";
  u_mem.write_latency = 100;
  k = cmd_prod;
  submit_text("COMMIT");
  submit_text("NOP");
  submit_text($sformatf("TBL_RD table=ACTION index=%0d addr=0x%0h", RULES_ACT, host_rdbk_addr));
  submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", RULES_ACT + 2, records[2]));
  u_mem.write_block(host_rdbk_addr, HOST_FILL, 64);
  for (int i = 0; i < 2; i++) begin
    int slot;
    slot = (k + i) % cpl_size;
    u_mem.add_error(cpl_base + 16 * slot, cpl_base + 16 * slot + 15, 1'b1,
                    i == 0 ? HOST_SLVERR : HOST_DECERR, 1);
  end
  u_mem.add_error(host_rdbk_addr, host_rdbk_addr + 63, 1'b1, HOST_SLVERR, 1);
  errors = u_mem.error_responses;
  ring_doorbell();
  host_wait_halt(status);
  rules_wait_writes(what);
  u_mem.write_latency = 2;
  check(u_mem.error_responses - errors == 3, $sformatf(
        "%s: %0d of the three failing writes were sent before the halt", what,
        u_mem.error_responses - errors));
  rules_expect_status(LOGC_CPL_AXI, what);
  rules_read_log(entries);
  check(entries.size() == 1 && entries[0] == rules_axi_entry(LOGC_CPL_AXI, k), $sformatf(
        "%s: %0d log entries (first %h), expected one, %h", what, entries.size(),
        entries.size() > 0 ? entries[0] : 64'd0, rules_axi_entry(LOGC_CPL_AXI, k)));
  for (int i = 0; i < 4; i++) csr_read(CSR_SAVED_CPL0 + 12'(4 * i), saved[i]);
  check({saved[3], saved[2], saved[1], saved[0]} == host_cpl_word(k, OPC_COMMIT, STS_OK),
        $sformatf("%s: SAVED_CPL %h", what, {saved[3], saved[2], saved[1], saved[0]}));
  host_resume(1'b0, 0, what);
  csr_expect(CSR_STATUS, 32'hff00, 32'h0, {what, ": HALT_CODE after RESUME"});
  ring_wait_idle();
  host_gen_expect(1'b1, {what, ": the COMMIT ran once"});
  block = u_mem.read_block(host_rdbk_addr, 64);
  check(block[511:0] == 512'(records[0]), $sformatf("%s: readback block %h after RESUME", what,
                                                    block[511:0]));

  rules_expect_records(records, 3, "halt_first_cause");
  csr_expect(CSR_ERR_LOG_STATUS, 32'h8000_001f, 32'h0, "halt_first_cause: error log at the end");
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// halt_refused_fetch_error: fetch errors answered after a descriptor error
// ---------------------------------------------------------------------------
task automatic test_halt_refused_fetch_error();
  tb_rule rules[$];
  bit [63:0] records[5];
  bit [63:0] entries[$];
  bit [31:0] status;
  tb_desc refused;
  longint errors;
  int k;

  rules_halt_start(rules, records);

  // A refused descriptor at k. The fetches of k+1 and k+2 are answered with
  // SLVERR and DECERR, late enough to come during the halt.
  k = cmd_prod;
  refused = host_parse($sformatf("ACT_WR index=%0d rec=0x1", ACTION_COUNT + 3));
  refused.expect_status = STS_RANGE;
  ring_submit(refused);
  for (int i = 0; i < 2; i++)
    submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", RULES_ACT + i, records[i]));
  submit_text("NOP");
  u_mem.add_error(cmd_base + 128 * ((k + 1) % cmd_size), cmd_base + 128 * ((k + 1) % cmd_size) + 127,
                  1'b0, HOST_SLVERR, 1);
  u_mem.add_error(cmd_base + 128 * ((k + 2) % cmd_size), cmd_base + 128 * ((k + 2) % cmd_size) + 127,
                  1'b0, HOST_DECERR, 1);
  rules_slow_addr = cmd_base + 128 * k;
  rules_slow_armed = 1'b1;
  errors = u_mem.error_responses;
  ring_doorbell();
  host_wait_halt(status);
  rules_expect_status(LOGC_DESC_RANGE, "halt_refused_fetch_error: at the halt");
  repeat (RULES_SLOW_LATENCY + 200) @(posedge clk);
  u_mem.read_latency = 4;
  check(u_mem.error_responses - errors == 2, $sformatf(
        "halt_refused_fetch_error: %0d of the two failing fetches were issued before the halt",
        u_mem.error_responses - errors));

  // The first cause stays, and only the first AXI error joins its entry
  rules_expect_status(LOGC_DESC_RANGE, "halt_refused_fetch_error: after the fetch errors");
  rules_read_log(entries);
  check(entries.size() == 2, $sformatf(
        "halt_refused_fetch_error: %0d log entries, expected DESC_RANGE and FETCH_AXI",
        entries.size()));
  if (entries.size() > 0)
    check(int'(entries[0][7:0]) == LOGC_DESC_RANGE && entries[0][11:8] == 0 &&
          int'(entries[0][55:40]) == k, $sformatf(
          "halt_refused_fetch_error: first entry %h, expected DESC_RANGE of tree 0 at %0d",
          entries[0], k));
  if (entries.size() > 1)
    check(entries[1] == rules_axi_entry(LOGC_FETCH_AXI, (k + 1) % cmd_size), $sformatf(
          "halt_refused_fetch_error: second entry %h, expected %h", entries[1],
          rules_axi_entry(LOGC_FETCH_AXI, (k + 1) % cmd_size)));
  csr_expect(CSR_CMD_CONS, 32'hffff, k, "halt_refused_fetch_error: CMD_CONS");
  host_wait_front_past(k);
  check(cpl_expect.size() == 3 && cpl_expect[0].index == (k + 1) % cmd_size,
        "halt_refused_fetch_error: a descriptor after the refused one completed while halted");

  host_resume(1'b1, (k + 1) % cmd_size, "halt_refused_fetch_error");
  csr_expect(CSR_STATUS, 32'hff00, 32'h0, "halt_refused_fetch_error: HALT_CODE after RESUME");
  ring_wait_idle();
  rules_expect_records(records, 2, "halt_refused_fetch_error");
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// halt_busy_clear: STATUS.BUSY once a halt has nothing outstanding
// ---------------------------------------------------------------------------
task automatic test_halt_busy_clear();
  tb_rule rules[$];
  bit [63:0] records[5];
  bit [31:0] status;
  tb_desc refused;
  string what;
  int k;

  rules_halt_start(rules, records);
  for (int kind = 0; kind < 3; kind++) begin
    int code;
    k = cmd_prod;
    case (kind)
      0: begin
        what = "halt_busy_clear: descriptor error";
        code = LOGC_DESC_RANGE;
        refused = host_parse($sformatf("ACT_WR index=%0d rec=0x1", ACTION_COUNT + 3));
        refused.expect_status = STS_RANGE;
        ring_submit(refused);
      end
      1: begin
        what = "halt_busy_clear: fetch error";
        code = LOGC_FETCH_AXI;
        submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", RULES_ACT, records[0]));
        u_mem.add_error(cmd_base + 128 * k, cmd_base + 128 * k + 127, 1'b0, HOST_SLVERR, 1);
      end
      default: begin
        what = "halt_busy_clear: completion error";
        code = LOGC_CPL_AXI;
        submit_text("COMMIT");
        u_mem.add_error(cpl_base + 16 * (k % cpl_size), cpl_base + 16 * (k % cpl_size) + 15, 1'b1,
                        HOST_SLVERR, 1);

        // The NOP executes before the error response, so after RESUME only
        // the kept completions keep the engine busy
        u_mem.write_latency = 200;
      end
    endcase
    submit_text("NOP");
    ring_doorbell();
    host_wait_halt(status);
    rules_wait_writes(what);
    repeat (400) @(posedge clk);
    csr_read(CSR_STATUS, status);
    check(status[1] && int'(status[15:8]) == code && !status[2], $sformatf(
          "%s: STATUS %h with no write or fetch outstanding, expected HALTED, HALT_CODE %02h and BUSY clear",
          what, status, code));
    if (kind == 0) host_wait_front_past(k);

    if (kind == 2)
      csr_expect(CSR_CMD_CONS, 32'hffff, (k + 2) % cmd_size, {what, ": CMD_CONS past the NOP"});
    host_resume(kind == 0, (k + 1) % cmd_size, what);
    if (kind == 2) begin
      csr_read(CSR_STATUS, status);
      check(status[2], $sformatf(
            "%s: STATUS %h while the kept completions are rewritten, expected BUSY", what, status));
      u_mem.write_latency = 2;
    end
    ring_wait_idle();
  end
  host_gen_expect(1'b1, "halt_busy_clear: the COMMIT ran once");
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// cpl_base_during_halt: kept completions stay at their ring address
// ---------------------------------------------------------------------------
localparam bit [63:0] RULES_NEW_CPL_BASE = 64'h0000_0003_0040_0000;

task automatic test_cpl_base_during_halt();
  tb_rule rules[$];
  tb_desc descs[$];
  tb_desc placed[$];
  bit [63:0] entries[$];
  bit [31:0] value;
  bit [63:0] old_base;
  bit [63:0] record;
  int k;
  int first_slot;
  int executed;
  longint start;

  start_up();
  host_twelve_both(rules, descs);
  csr_write(CSR_INT_STATUS, 32'h7f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 60;
  push_random_keys(rules, 3000);

  // The test reads the completion ring itself until the new base is in use
  cpl_hold = 1'b1;
  repeat (4 * poll_interval) @(posedge clk);
  old_base = cpl_base;
  first_slot = cpl_cons;
  csr_expect(CSR_CPL_PROD, 32'hffff, first_slot, "cpl_base_during_halt: CPL_PROD before the case");
  for (int i = 0; i < 6; i++) begin
    u_mem.write_block(old_base + 16 * ((first_slot + i) % cpl_size), HOST_FILL, 16);
    u_mem.write_block(RULES_NEW_CPL_BASE + 16 * ((first_slot + i) % cpl_size), HOST_FILL, 16);
  end

  // The completion write of k fails while k+1 to k+3 run behind it
  k = cmd_prod;
  placed.push_back(host_parse($sformatf("ACT_WR index=%0d rec=0x%016h", RULES_ACT, {$urandom,
                                                                                 $urandom})));
  placed.push_back(host_parse("COMMIT"));
  placed.push_back(host_parse("NOP"));
  record = {$urandom, $urandom};
  placed.push_back(host_parse($sformatf("ACT_WR index=%0d rec=0x%016h", RULES_ACT + 1, record)));
  for (int i = 0; i < 4; i++) ring_submit(placed[i]);
  u_mem.write_latency = 150;
  u_mem.add_error(old_base + 16 * first_slot, old_base + 16 * first_slot + 15, 1'b1, HOST_SLVERR, 1);
  ring_doorbell();
  host_wait_halt(value);
  rules_wait_writes("cpl_base_during_halt");
  u_mem.write_latency = 2;
  check(int'(value[15:8]) == LOGC_CPL_AXI, $sformatf("cpl_base_during_halt: STATUS %h", value));
  rules_read_log(entries);
  check(entries.size() == 1 && entries[0] == rules_axi_entry(LOGC_CPL_AXI, k), $sformatf(
        "cpl_base_during_halt: %0d log entries (first %h)", entries.size(),
        entries.size() > 0 ? entries[0] : 64'd0));
  csr_read(CSR_CMD_CONS, value);
  executed = (int'(value[15:0]) - k + cmd_size) % cmd_size;
  $display("cpl_base_during_halt: %0d descriptors executed before the halt", executed);
  check(executed >= 1 && executed <= 4, $sformatf(
        "cpl_base_during_halt: CMD_CONS %0d, expected 1 to 4 descriptors from %0d executed",
        value[15:0], k));
  check(executed >= 2, "cpl_base_during_halt: no completion kept behind the failed one");

  // New base while halted, and two more descriptors rung before RESUME
  csr_write(CSR_CPL_BASE_LO, RULES_NEW_CPL_BASE[31:0]);
  csr_write(CSR_CPL_BASE_HI, RULES_NEW_CPL_BASE[63:32]);
  placed.push_back(host_parse($sformatf("ACT_WR index=%0d rec=0x%016h", RULES_ACT + 2, {$urandom,
                                                                                     $urandom})));
  placed.push_back(host_parse("NOP"));
  for (int i = 4; i < 6; i++) ring_submit(placed[i]);
  ring_doorbell();
  host_resume(1'b0, 0, "cpl_base_during_halt");
  start = tb_env::cycle;
  do begin
    repeat (16) @(posedge clk);
    csr_read(CSR_CPL_PROD, value);
  end while (int'(value[15:0]) != (first_slot + 6) % cpl_size && tb_env::cycle - start < 20000);
  check(int'(value[15:0]) == (first_slot + 6) % cpl_size, $sformatf(
        "cpl_base_during_halt: CPL_PROD %0d after RESUME, expected %0d", value[15:0],
        (first_slot + 6) % cpl_size));

  // Descriptors executed before the halt keep the old base, the rest use the new one
  for (int i = 0; i < 6; i++) begin
    bit [63:0] used;
    bit [63:0] unused;
    bit [1023:0] word;
    bit [127:0] want;
    int slot;
    slot = (first_slot + i) % cpl_size;
    used = (i < executed ? old_base : RULES_NEW_CPL_BASE) + 16 * slot;
    unused = (i < executed ? RULES_NEW_CPL_BASE : old_base) + 16 * slot;
    want = host_cpl_word((k + i) % cmd_size, placed[i].opcode, STS_OK);
    word = u_mem.read_block(unused, 16);
    check(word[127:0] == HOST_FILL[127:0], $sformatf(
          "cpl_base_during_halt: descriptor %0d, %h written with %h", (k + i) % cmd_size, unused,
          word[127:0]));
    word = u_mem.read_block(used, 16);
    check(word[127:0] == want, $sformatf(
          "cpl_base_during_halt: descriptor %0d, completion at %h reads %h, expected %h",
          (k + i) % cmd_size, used, word[127:0], want));
    handle_completion(word[127:0]);
  end

  // The ring goes on at the new base
  cpl_base = RULES_NEW_CPL_BASE;
  cpl_cons = (first_slot + 6) % cpl_size;
  csr_write(CSR_CPL_CONS, cpl_cons);
  cpl_hold = 1'b0;
  u_mem.write_block(host_rdbk_addr, HOST_FILL, 64);
  submit_text($sformatf("TBL_RD table=ACTION index=%0d addr=0x%0h", RULES_ACT + 1, host_rdbk_addr));
  submit_text("COMMIT");
  ring_wait_idle();
  begin
    bit [1023:0] block;
    block = u_mem.read_block(host_rdbk_addr, 64);
    check(block[511:0] == 512'(record), $sformatf(
          "cpl_base_during_halt: readback after the new base %h, expected %h", block[511:0],
          record));
  end
  host_gen_expect(1'b0, "cpl_base_during_halt: both COMMITs ran once");
  csr_expect(CSR_STATUS, 32'hff02, 32'h0, "cpl_base_during_halt: STATUS at the end");
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// action_csr_in_flight: DEFAULT_ACTION and FAIL_ACTION written under keys on
// every cycle
// ---------------------------------------------------------------------------
localparam int RULES_DEFAULT_OLD = 'h40;
localparam int RULES_DEFAULT_NEW = 'h41;

// Edges of the watched register write, and the edges with no key accepted
bit rules_watch;
bit [11:0] rules_watch_addr;
longint rules_write_edge;
longint rules_resp_edge;
longint rules_idle_edges[$];

// A result formed at the write's edge or before cannot have the new value,
// and a key accepted from the second edge after the response must have it.
// Both limits move here, at the edge itself, ahead of any result they
// decide.
always @(posedge clk) begin
  if (rst_n && rules_watch) begin
    if (csr_awvalid && csr_awready && csr_awaddr == rules_watch_addr && rules_write_edge < 0) begin
      rules_write_edge = tb_env::cycle;
      sb.reg_new_from = tb_env::cycle - LATENCY + 2;
    end
    if (csr_bvalid && rules_write_edge >= 0 && rules_resp_edge < 0) begin
      rules_resp_edge = tb_env::cycle;
      sb.reg_old_until = tb_env::cycle + 1;
    end
    if (!(key_tvalid && key_tready)) rules_idle_edges.push_back(tb_env::cycle);
  end
end

// One register write in mid-stream; relevant names what the two values tell
// apart (misses or error results)
task automatic rules_write_in_flight(bit [11:0] addr, bit [31:0] data, int new_default,
                                     bit [63:0] new_fail, string relevant);
  longint seen[2][2];
  int idle;
  string what;
  what = $sformatf("action_csr_in_flight: write of %h to 0x%03h", data, addr);

  // Only the old values until the write is taken
  sb.reg_old_default = model.default_action;
  sb.reg_old_fail = model.fail_action;
  sb.reg_old_until = 64'h7fff_ffff_ffff_ffff;
  sb.reg_new_from = 64'h7fff_ffff_ffff_ffff;
  sb.reg_seen = '{'{0, 0}, '{0, 0}};
  model.default_action = new_default;
  model.fail_action = new_fail;
  rules_idle_edges.delete();
  rules_write_edge = -1;
  rules_resp_edge = -1;
  rules_watch_addr = addr;
  rules_watch = 1'b1;
  repeat (2 * LATENCY + $urandom_range(31)) @(posedge clk);

  csr_write(addr, data);
  while (rules_resp_edge < 0 || tb_env::cycle < rules_resp_edge + 2 * LATENCY + 16)
    @(posedge clk);
  rules_watch = 1'b0;
  seen = sb.reg_seen;
  sb.reg_old_until = -1;
  sb.reg_new_from = 0;

  idle = 0;
  foreach (rules_idle_edges[i])
  if (rules_idle_edges[i] >= rules_write_edge - LATENCY + 1 &&
      rules_idle_edges[i] <= rules_resp_edge + 2)
    idle++;
  check(idle == 0, $sformatf("%s: %0d edges without a key from %0d to %0d", what, idle,
                             rules_write_edge - LATENCY + 1, rules_resp_edge + 2));
  check(seen[0][0] > 0 && seen[1][0] > 0, $sformatf(
        "%s: %0d %s before and %0d after the write outside the window", what, seen[0][0],
        relevant, seen[1][0]));
  $display("%s: taken at edge %0d, answered at %0d; %s with the old value %0d before and %0d in the window, with the new value %0d in the window and %0d after",
           what, rules_write_edge, rules_resp_edge, relevant, seen[0][0], seen[0][1], seen[1][1],
           seen[1][0]);
endtask

task automatic test_action_csr_in_flight();
  tb_rule rules[$];
  tb_rule aim[$];
  tb_desc descs[$];
  bit [63:0] fail_new;
  int bad_action;
  int keys;

  start_up();

  // Rules of every tree, the best of them on an uncorrectable action record
  flat_forest(0, 1'b1, NUM_TREES * BUCKET_STAGES, 16, 1, rules, descs);
  bad_action = 16;
  rules[0].prio = 0;
  rules[0].act_index = bad_action;
  model.set_rules(rules);
  ring_submit_list(descs);
  ring_wait_idle();
  arm_inject(2);
  submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", bad_action, {$urandom, $urandom}));
  submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", RULES_DEFAULT_OLD, {$urandom, $urandom}));
  submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", RULES_DEFAULT_NEW, {$urandom, $urandom}));
  submit_commit();
  ring_wait_idle();
  set_default_action(RULES_DEFAULT_OLD);

  // Misses, keys aimed at the broken rule and keys on any rule, on every cycle
  aim.push_back(rules[0]);
  keys = 14 * LATENCY + 600;
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  for (int i = 0; i < keys; i++) begin
    int pick;
    pick = $urandom_range(9);
    if (pick < 3) u_parser.push(random_key(aim, 0, 1'b1));
    else u_parser.push(random_key(rules, 0, pick < 7));
  end

  fail_new = {model.fail_action[63:32], $urandom};
  rules_write_in_flight(CSR_DEFAULT_ACTION, RULES_DEFAULT_NEW, RULES_DEFAULT_NEW,
                        model.fail_action, "misses");
  rules_write_in_flight(CSR_FAIL_ACTION_LO, fail_new[31:0], model.default_action, fail_new,
                        "error results");
  fail_new[63:32] = $urandom;
  rules_write_in_flight(CSR_FAIL_ACTION_HI, fail_new[63:32], model.default_action, fail_new,
                        "error results");
  check(u_parser.pending() > 0, "action_csr_in_flight: the keys ran out before the last write");
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// csr_unaligned: reads and writes at addresses that are not word-aligned
// ---------------------------------------------------------------------------
task automatic test_csr_unaligned();
  tb_rule rules[$];
  tb_desc descs[$];
  tb_desc refused;
  bit [11:0] reads[$];
  bit [11:0] writes[$];
  bit [31:0] earlier[$];
  bit [31:0] data;
  bit [1:0] resp;
  bit [63:0] entries[$];
  bit [63:0] record;
  int k;
  int answered;

  start_up();
  host_twelve_both(rules, descs);
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 60;
  push_random_keys(rules, 500);
  wait_drain();

  // One entry left in the log, and registers away from their reset values
  k = cmd_prod;
  refused = host_parse($sformatf("ACT_WR index=%0d rec=0x1", ACTION_COUNT + 1));
  refused.expect_status = STS_RANGE;
  ring_submit(refused);
  submit_text("NOP");
  ring_doorbell();
  host_wait_halt(data);
  host_wait_front_past(k);
  host_resume(1'b1, (k + 1) % cmd_size, "csr_unaligned");
  ring_wait_idle();
  set_default_action('h123);
  csr_write(CSR_UPD_SHARE, 40);
  csr_write(CSR_INT_ENABLE, 32'h2);

  // Registers read aligned before and after, the counts included
  reads = '{CSR_ID, CSR_CTRL, CSR_STATUS, CSR_INT_STATUS, CSR_INT_ENABLE, CSR_CMD_PROD,
            CSR_CMD_CONS, CSR_CPL_BASE_LO, CSR_UPD_SHARE, CSR_DEFAULT_ACTION, CSR_FAIL_ACTION_LO,
            CSR_FAIL_ACTION_HI, CSR_FAIL_COUNTER, CSR_ECC_INJECT, CSR_ERR_LOG_STATUS,
            CSR_ECC_UNCORR_CNT, CSR_LOOKUP_CNT_LO, CSR_HIT_CNT_LO, CSR_MISS_CNT_LO, CSR_PROFILE};
  foreach (reads[i]) begin
    csr_read(reads[i], data);
    earlier.push_back(data);
  end
  writes = '{CSR_CTRL, CSR_INT_STATUS, CSR_INT_ENABLE, CSR_CPL_BASE_LO, CSR_UPD_SHARE,
             CSR_DEFAULT_ACTION, CSR_FAIL_ACTION_LO, CSR_FAIL_COUNTER, CSR_ECC_INJECT,
             CSR_ERR_LOG_STATUS, CSR_ERR_LOG_HI, CSR_ECC_UNCORR_CNT, CSR_LOOKUP_CNT_LO,
             CSR_PROFILE};

  // Every byte offset but 0; the log's read side effect must not act either
  answered = 0;
  foreach (reads[i])
  for (int offset = 1; offset < 4; offset++) begin
    u_csr.read(reads[i] + 12'(offset), data, resp);
    check(resp == 2'b10, $sformatf("csr_unaligned: read of 0x%03h answered %0d",
                                   reads[i] + 12'(offset), resp));
    answered++;
  end
  for (int offset = 1; offset < 4; offset++) begin
    u_csr.read(CSR_ERR_LOG_LO + 12'(offset), data, resp);
    check(resp == 2'b10, $sformatf("csr_unaligned: read of 0x%03h answered %0d",
                                   CSR_ERR_LOG_LO + 12'(offset), resp));
    u_csr.read(CSR_ERR_LOG_HI + 12'(offset), data, resp);
    check(resp == 2'b10, $sformatf("csr_unaligned: read of 0x%03h answered %0d",
                                   CSR_ERR_LOG_HI + 12'(offset), resp));
    answered += 2;
  end
  foreach (writes[i])
  for (int offset = 1; offset < 4; offset++) begin
    bit [31:0] pattern;
    pattern = (writes[i] == CSR_CTRL || writes[i] == CSR_ECC_INJECT) ? 32'h2 :
        (offset == 1 ? 32'hffff_ffff : 32'h0);
    u_csr.write(writes[i] + 12'(offset), pattern, resp);
    check(resp == 2'b10, $sformatf("csr_unaligned: write of 0x%03h answered %0d",
                                   writes[i] + 12'(offset), resp));
    answered++;
  end
  $display("csr_unaligned: %0d unaligned accesses", answered);

  // Nothing changed, and the log still holds its entry
  foreach (reads[i])
    csr_expect(reads[i], '1, earlier[i], $sformatf("csr_unaligned: 0x%03h after the accesses",
                                                   reads[i]));
  rules_read_log(entries);
  check(entries.size() == 1 && int'(entries[0][7:0]) == LOGC_DESC_RANGE &&
        int'(entries[0][55:40]) == k, $sformatf(
        "csr_unaligned: %0d log entries (first %h), expected the DESC_RANGE entry of %0d",
        entries.size(), entries.size() > 0 ? entries[0] : 64'd0, k));

  // ECC_INJECT stayed clear, so the next write is stored clean
  record = {$urandom, $urandom};
  submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", RULES_ACT, record));
  ring_wait_idle();
  host_expect_word(TBL_ACTION, 0, 1'b0, 0, RULES_ACT, 512'(record), "csr_unaligned: action");
  push_random_keys(rules, 500);
  wait_drain();
endtask

function automatic bit rules_test_known(string name);
  case (name)
    "halt_first_cause", "halt_refused_fetch_error", "halt_busy_clear", "cpl_base_during_halt",
        "action_csr_in_flight", "csr_unaligned":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

initial begin
  wait (started);
  if (selected == "halt_first_cause") begin
    test_halt_first_cause();
    $display("halt_first_cause: %0d cycles", tb_env::cycle);
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "halt_refused_fetch_error") begin
    test_halt_refused_fetch_error();
    $display("halt_refused_fetch_error: %0d cycles", tb_env::cycle);
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "halt_busy_clear") begin
    test_halt_busy_clear();
    $display("halt_busy_clear: %0d cycles", tb_env::cycle);
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "cpl_base_during_halt") begin
    test_cpl_base_during_halt();
    $display("cpl_base_during_halt: %0d cycles", tb_env::cycle);
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "action_csr_in_flight") begin
    test_action_csr_in_flight();
    $display("action_csr_in_flight: %0d cycles", tb_env::cycle);
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "csr_unaligned") begin
    test_csr_unaligned();
    $display("csr_unaligned: %0d cycles", tb_env::cycle);
    finish_test();
  end
end
