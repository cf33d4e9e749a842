// Command-engine tests, included by cla_tb. A test is a task, a name in
// host_test_known and a process below; doc/testbench.rst describes the helpers.

// NOPs through a small ring, so that both rings wrap several times
task automatic test_host_ring_wrap();
  start_up();
  csr_write(CSR_CTRL, 0);
  cmd_size = 8;
  cpl_size = 4;
  ring_init();
  for (int i = 0; i < 60; i++) begin
    submit_text(i % 5 == 4 ? "CTR_RD ctr=0x0002 clear=1" : "NOP");
    if (i % 7 == 6) ring_doorbell();
  end
  ring_wait_idle();
  check(cpl_log.size() == 60, $sformatf("%0d completions for 60 descriptors", cpl_log.size()));
endtask

// A leaf written and read back through the readback block
task automatic test_host_readback();
  bit [  63:0] addr;
  bit [1023:0] block;
  addr = 64'h0000_0002_0000_0040;
  start_up();
  submit_text("LEAF_WR tree=0 index=0x0123 bucket=0x0045 mask=0x00a5");
  submit_text($sformatf("TBL_RD table=LEAF tree=0 index=0x0123 addr=0x%0h", addr));
  ring_wait_idle();
  block = u_mem.read_block(addr, 64);
  check(block[511:0] == 512'h00a5_0045, $sformatf("readback block %h", block[511:0]));
endtask

function automatic bit host_test_known(string name);
  case (name)
    "host_ring_wrap": return 1'b1;
    "host_readback": return 1'b1;
    default: return host_own_test(name);
  endcase
endfunction

initial begin
  wait (started);
  if (selected == "host_ring_wrap") begin
    test_host_ring_wrap();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "host_readback") begin
    test_host_readback();
    finish_test();
  end
end

// ---------------------------------------------------------------------------
// Helpers of the command-engine tests
// ---------------------------------------------------------------------------
bit [63:0] host_rdbk_addr = 64'h0000_0002_0001_0000;
localparam bit [1023:0] HOST_FILL = {16{64'h5a5a_c3c3_0ff0_a55a}};
localparam bit [1:0] HOST_SLVERR = 2'b10;
localparam bit [1:0] HOST_DECERR = 2'b11;

// Data width of each readable table, from the table words of the interface
function automatic int host_width(int table_code);
  case (table_code)
    0: return 27 + 3 * FIELD_MAX_W;
    1: return 30;
    2: return 32;
    3: return 20;
    4: return slot_prio_offset() + 46;
    5: return BUCKET_STAGES;
    6: return 64;
    7: return slot_prio_offset() + 48;
    8: return 88;
    default: return 0;
  endcase
endfunction

function automatic tb_desc host_parse(string line);
  tb_desc desc;
  desc = tb_text::parse_desc(line, "host test");
  check(desc != null, {"descriptor text refused: ", line});
  return desc;
endfunction

// Word that a write descriptor leaves in one table, as a readback shows it
function automatic bit [511:0] host_expected(tb_desc desc, int table_code);
  bit [511:0] word;
  desc.build_data();
  if (table_code == 1 || table_code == 3 || table_code == 5) word = 512'(desc.data_b);
  else word = desc.data_a;
  for (int b = host_width(table_code); b < 512; b++) word[b] = 1'b0;
  return word;
endfunction

function automatic bit [127:0] host_cpl_word(int index, int opcode, int status);
  bit [127:0] word;
  word = '0;
  word[15:0] = index[15:0];
  word[23:16] = opcode[7:0];
  word[31:24] = status[7:0];
  return word;
endfunction

// One TBL_RD through the ring; the block is filled first so that a missing
// write shows
task automatic host_read(input int table_code, input int tree, input bit gen, input int stage,
                         input int index, output bit [511:0] data);
  tb_desc read;
  bit [1023:0] block;
  bit [127:0] word;
  int earlier;
  read = new();
  read.opcode = OPC_TBL_RD;
  read.table_code = table_code;
  read.tree = tree;
  read.gen = gen;
  read.stage = stage;
  read.index = index;
  read.rdbk_addr = host_rdbk_addr;
  u_mem.write_block(host_rdbk_addr, HOST_FILL, 64);
  earlier = cpl_log.size();
  ring_submit(read);
  ring_wait_idle();
  block = u_mem.read_block(host_rdbk_addr, 64);
  data = block[511:0];
  check(cpl_log.size() == earlier + 1, $sformatf(
        "TBL_RD table %0d: %0d completions", table_code, cpl_log.size() - earlier));
  if (cpl_log.size() > earlier) begin
    word = cpl_log[earlier];
    check(word[127:32] == '0, $sformatf(
          "TBL_RD table %0d tree %0d stage %0d index %0h: completion %h has flags or data set",
          table_code, tree, stage, index, word));
  end
endtask

task automatic host_expect_word(int table_code, int tree, bit gen, int stage, int index,
                                bit [511:0] expected, string what);
  bit [511:0] data;
  host_read(table_code, tree, gen, stage, index, data);
  check(data == expected, $sformatf("%s: readback %h, expected %h", what, data, expected));
endtask

task automatic host_wait_halt(output bit [31:0] status);
  longint start;
  start = tb_env::cycle;
  forever begin
    csr_read(CSR_STATUS, status);
    if (status[1]) break;
    if (tb_env::cycle - start > 30000) begin
      check(1'b0, "STATUS.HALTED not set within 30000 cycles");
      break;
    end
    repeat (8) @(posedge clk);
  end
endtask

// Halt state, interrupt and exactly one error-log entry; tree < 0 skips the
// tree field
task automatic host_expect_halt(int code, int tree, int desc_index, string what);
  bit [31:0] status;
  bit [31:0] log_status;
  bit [31:0] low;
  bit [31:0] high;
  host_wait_halt(status);
  check(status[1] && int'(status[15:8]) == code, $sformatf(
        "%s: STATUS %h, expected HALTED and HALT_CODE %02h", what, status, code));
  csr_expect(CSR_INT_STATUS, 32'h1, 32'h1, {what, ": INT_STATUS.HALT"});
  check(irq === 1'b1, {what, ": o_irq low with HALT pending and enabled"});
  csr_read(CSR_ERR_LOG_STATUS, log_status);
  check(log_status[4:0] == 1, $sformatf("%s: error log holds %0d entries, expected 1", what,
                                        log_status[4:0]));
  for (int i = 0; i < int'(log_status[4:0]); i++) begin
    csr_read(CSR_ERR_LOG_LO, low);
    csr_read(CSR_ERR_LOG_HI, high);
    if (i > 0) continue;
    check(int'(low[7:0]) == code, $sformatf("%s: log code %02h, expected %02h", what, low[7:0],
                                            code));
    if (tree >= 0)
      check(int'(low[11:8]) == tree, $sformatf("%s: log tree %0d, expected %0d", what, low[11:8],
                                               tree));
    check(int'(high[23:8]) == desc_index, $sformatf(
          "%s: log desc_index %0d, expected %0d", what, high[23:8], desc_index));
  end
  csr_expect(CSR_ERR_LOG_STATUS, 32'h1f, 32'h0, {what, ": error log empty after reading"});
endtask

task automatic host_wait_front_past(int index);
  longint start;
  start = tb_env::cycle;
  while (cpl_expect.size() > 0 && cpl_expect[0].index == index) begin
    @(posedge clk);
    if (tb_env::cycle - start > 20000) begin
      check(1'b0, $sformatf("no completion for descriptor %0d", index));
      return;
    end
  end
endtask

// Clears the halt interrupt, optionally moves CMD_CONS, and resumes
task automatic host_resume(bit move, int cons, string what);
  bit [31:0] status;
  if (move) csr_write(CSR_CMD_CONS, cons);
  csr_write(CSR_INT_STATUS, 32'h1);
  repeat (2) @(posedge clk);
  check(irq === 1'b0, {what, ": o_irq still high after INT_STATUS.HALT was cleared"});
  csr_write(CSR_CTRL, 32'h3);
  repeat (4) @(posedge clk);
  csr_read(CSR_STATUS, status);
  check(!status[1], $sformatf("%s: STATUS %h still halted after RESUME", what, status));
  csr_expect(CSR_CTRL, 32'h3, 32'h1, {what, ": CTRL after RESUME"});
endtask

task automatic host_gen_expect(bit gen, string what);
  csr_expect(CSR_GEN, 32'h1, 32'(gen), {what, ": GEN"});
endtask

// twelve_rule in generation 1, then the same table in generation 0 and C
// back to 0, so that later COMMITs may flip freely
task automatic host_twelve_both(output tb_rule rules[$], output tb_desc descs[$]);
  tb_desc gen0[$];
  tb_desc commit;
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  per_gen_copy(descs, 1'b0, gen0);
  commit = new();
  commit.opcode = OPC_COMMIT;
  gen0.push_back(commit);
  ring_submit_list(gen0);
  ring_wait_idle();
  host_gen_expect(1'b0, "twelve_rule in both generations");
endtask

// AXI write monitor: landed 1-beat completion writes and the first read
bit host_gap_on;
longint host_gap_last;
longint host_gap_max;
longint host_gap_count;
longint host_first_read;
bit [63:0] host_aw_addr[$];
int host_aw_len[$];
bit [127:0] host_w_first[$];
bit host_w_mid;

always @(posedge clk) begin
  if (!rst_n) begin
    host_aw_addr.delete();
    host_aw_len.delete();
    host_w_first.delete();
    host_w_mid = 1'b0;
  end else begin
    if (axi_arvalid && host_first_read < 0) host_first_read = tb_env::cycle;
    if (axi_awvalid && axi_awready) begin
      host_aw_addr.push_back(axi_awaddr);
      host_aw_len.push_back(int'(axi_awlen));
    end
    if (axi_wvalid && axi_wready) begin
      if (!host_w_mid) host_w_first.push_back(axi_wdata);
      host_w_mid = !axi_wlast;
    end
    while (host_aw_addr.size() > 0 && host_w_first.size() > 0) begin
      bit [63:0] addr;
      int len;
      bit [127:0] first;
      addr  = host_aw_addr.pop_front();
      len   = host_aw_len.pop_front();
      first = host_w_first.pop_front();
      if (host_gap_on && len == 0 && addr >= cpl_base && addr < cpl_base + 16 * cpl_size &&
          int'(first[23:16]) != OPC_COMMIT && int'(first[23:16]) != OPC_CTR_RD) begin
        if (host_gap_count > 0 && tb_env::cycle - host_gap_last > host_gap_max)
          host_gap_max = tb_env::cycle - host_gap_last;
        host_gap_last = tb_env::cycle;
        host_gap_count++;
      end
    end
  end
end

initial host_first_read = -1;

// ---------------------------------------------------------------------------
// host_opcodes: every opcode once, each word read back
// ---------------------------------------------------------------------------
// A cut on the named field, or on field number spare of the layout when the
// layout lacks it, with the endpoint cut to that field's width
function automatic string host_cut(string name, field_t endpoint, int spare);
  int field;
  field = field_by_name(name);
  if (field < 0) field = spare % NUM_FIELDS;
  return $sformatf("%s:0x%0h", field_name(field), endpoint & width_mask(field_width(field)));
endfunction

task automatic test_host_opcodes();
  tb_desc content;
  tb_desc base;
  tb_desc both;
  tb_desc leaf;
  tb_desc slot;
  tb_desc vis;
  tb_desc slot_vis;
  tb_desc root;
  tb_desc root0;
  tb_desc action;
  tb_desc ovf;
  bit [511:0] zero;
  bit [31:0] data;
  bit [1023:0] block;
  int earlier;
  int tree_a;
  int tree_b;
  int tree_c;
  int last_level;
  int last_index;
  int last_stage;
  int last_bucket;
  int vis_bucket;
  zero = '0;

  // Trees and the last word of each table in this build. The lone
  // visibility write goes to bucket 0x123, or to that index wrapped into a
  // build with fewer buckets.
  tree_a = 1 % NUM_TREES;
  tree_b = 2 % NUM_TREES;
  tree_c = NUM_TREES - 1;
  last_level = NODE_STAGES - 1;
  last_index = spec_level_depth(NODE_STAGES, last_level) - 1;
  last_stage = BUCKET_STAGES - 1;
  last_bucket = BUCKETS - 1;
  vis_bucket = 'h123 % BUCKETS;

  start_up();
  csr_write(CSR_INT_STATUS, 32'h3f);
  host_gen_expect(1'b0, "after reset");

  // Writes, C = 0 so per-generation words go to generation 1
  content = host_parse($sformatf(
      "NODE_WR tree=%0d level=3 index=5 cut=%s,%s,%s child=I,L,L,E,E,L,I,L", tree_a,
      host_cut("DA", 'h0a000001, 0), host_cut("DP", 79, 1), host_cut("proto", 6, 2)));
  base = host_parse($sformatf("NODE_WR tree=%0d level=3 index=6 nbase=4:0x010 lbase=0x0100 gen=1",
                              tree_a));
  both = host_parse($sformatf(
      "NODE_WR tree=%0d level=%0d index=%0d cut=%s child=L,I nbase=9:0x0ab lbase=0x1ffe gen=1",
      tree_b, last_level, last_index, host_cut("SA", 'h80000000, 0)));
  leaf = host_parse($sformatf("LEAF_WR tree=%0d index=%0d bucket=%0d mask=0x00a5", tree_c,
                              LEAF_COUNT - 1, last_bucket));
  slot = host_parse($sformatf(
      "RULE_WR tree=%0d stage=%0d bucket=%0d id=77 prio=3 SA=10.1.2.0/23 DA=192.168.7.9/32 proto=17 SP=1000-2000 DP=53 flags=0x02/0x06 act=0x1abc",
      tree_a, last_stage, last_bucket));
  vis = host_parse($sformatf("RULE_WR tree=%0d bucket=%0d vis=0x5a gen=1", tree_a, vis_bucket));
  slot_vis = host_parse($sformatf(
      "RULE_WR tree=%0d stage=0 bucket=0x010 id=65535 prio=65534 DP=1-65535 act=1 vis=0x81 gen=1",
      tree_b));
  root = host_parse($sformatf("ROOT_WR tree=%0d root=7:0x1b3 gen=1", tree_c));
  action = host_parse($sformatf("ACT_WR index=%0d rec=0x0123456789abcdef", ACTION_COUNT - 1));
  ring_submit(host_parse("NOP"));
  ring_submit(content);
  ring_submit(base);
  ring_submit(both);
  ring_submit(leaf);
  ring_submit(slot);
  ring_submit(vis);
  ring_submit(slot_vis);
  ring_submit(root);
  ring_submit(action);
  ring_wait_idle();
  csr_expect(CSR_INT_STATUS, 32'h3, 32'h2, "INT_STATUS.CPL set, HALT clear");
  csr_expect(CSR_STATUS, 32'h0000_ff06, 32'h0, "STATUS neither halted nor busy");

  // Readback of every table, and of the words each write must leave alone
  host_expect_word(0, tree_a, 1'b0, 3, 5, host_expected(content, 0), "NODE content only");
  host_expect_word(1, tree_a, 1'b1, 3, 5, zero, "BASE untouched by a content write");
  host_expect_word(1, tree_a, 1'b1, 3, 6, host_expected(base, 1), "BASE only");
  host_expect_word(0, tree_a, 1'b0, 3, 6, zero, "NODE untouched by a base write");
  host_expect_word(1, tree_a, 1'b0, 3, 6, zero, "BASE of generation 0 untouched");
  host_expect_word(0, tree_b, 1'b0, last_level, last_index, host_expected(both, 0),
                   "NODE of a both write");
  host_expect_word(1, tree_b, 1'b1, last_level, last_index, host_expected(both, 1),
                   "BASE of a both write");
  host_expect_word(2, tree_c, 1'b0, 0, LEAF_COUNT - 1, host_expected(leaf, 2), "LEAF");
  host_expect_word(4, tree_a, 1'b0, last_stage, last_bucket, host_expected(slot, 4), "SLOT only");
  host_expect_word(5, tree_a, 1'b1, last_stage, last_bucket, zero, "VIS untouched by a slot write");
  host_expect_word(5, tree_a, 1'b1, 0, vis_bucket, host_expected(vis, 5), "VIS only");
  host_expect_word(5, tree_a, 1'b0, 0, vis_bucket, zero, "VIS of generation 0 untouched");
  for (int s = 0; s < BUCKET_STAGES; s++)
    host_expect_word(4, tree_a, 1'b0, s, vis_bucket, zero, $sformatf(
                     "SLOT stage %0d untouched by VIS", s));
  host_expect_word(4, tree_b, 1'b0, 0, 'h010, host_expected(slot_vis, 4), "SLOT of a both write");
  host_expect_word(5, tree_b, 1'b1, 0, 'h010, host_expected(slot_vis, 5), "VIS of a both write");
  host_expect_word(3, tree_c, 1'b1, 0, 0, host_expected(root, 3), "ROOT generation 1");
  host_expect_word(3, tree_c, 1'b0, 0, 0, zero, "ROOT generation 0 untouched");
  host_expect_word(6, 0, 1'b0, 0, ACTION_COUNT - 1, host_expected(action, 6), "ACTION");

  // COMMIT, then generation 0 is the writable one
  ring_submit(host_parse("COMMIT"));
  ring_wait_idle();
  host_gen_expect(1'b1, "after COMMIT");
  root0 = host_parse($sformatf("ROOT_WR tree=%0d root=leaf:0x0042 gen=0", tree_c));
  ring_submit(root0);
  ring_wait_idle();
  host_expect_word(3, tree_c, 1'b0, 0, 0, host_expected(root0, 3),
                   "ROOT generation 0 after COMMIT");
  host_expect_word(3, tree_c, 1'b1, 0, 0, host_expected(root, 3), "ROOT generation 1 kept");

  // Overflow entry and counter pair. Generation 0 is the writable one now.
  if (OVF_ENTRIES > 3) begin
    bit [511:0] want;
    ovf = host_parse("OVF_WR tree=0 index=3 id=5 prio=1 DP=80 act=1 vis=0x1 gen=0");
    ring_submit(ovf);
    ring_wait_idle();
    ovf.build_data();
    want = ovf.data_a;
    want[host_width(TBL_SLOT)] = 1'b1;
    host_expect_word(TBL_OVF, 0, 1'b0, 0, 3, want, "OVF entry with generation 0 visible");
    host_expect_word(TBL_OVF, 0, 1'b0, 0, 2, zero, "OVF entry next to it");
  end
  host_expect_word(TBL_COUNTER, 0, 1'b0, 0, 2, zero, "COUNTER copy A");
  host_expect_word(TBL_COUNTER, 0, 1'b0, 1, COUNTER_COUNT - 1, zero, "COUNTER copy B");
  earlier = cpl_log.size();
  ring_submit(host_parse("CTR_RD ctr=0x0002 clear=1"));
  ring_submit(host_parse("NOP"));
  ring_wait_idle();
  check(cpl_log.size() == earlier + 2, $sformatf("%0d completions for 2 descriptors",
                                               cpl_log.size() - earlier));
  csr_read(CSR_STATUS, data);
  check(!data[1], $sformatf("STATUS %h: halted after the overflow and counter operations", data));
  csr_expect(CSR_ERR_LOG_STATUS, 32'h1f, 32'h0, "error log after the overflow and counter operations");
  host_gen_expect(1'b1, "end");
endtask

// ---------------------------------------------------------------------------
// host_errors: descriptor errors halt the ring and change nothing
// ---------------------------------------------------------------------------
// A probe is a word that a wrong execution would most likely hit (the same
// address with its high bits dropped, or the next level in a flat memory).
// Table -1 probes the readback block instead.
typedef struct {
  string line;
  int status;
  int tree;
  int probe_table;
  int probe_tree;
  bit probe_gen;
  int probe_stage;
  int probe_index;
} host_error_t;

function automatic host_error_t host_error(string line, int status, int tree, int probe_table,
                                           int probe_tree = 0, bit probe_gen = 0,
                                           int probe_stage = 0, int probe_index = 0);
  host_error_t item;
  item.line = line;
  item.status = status;
  item.tree = tree;
  item.probe_table = probe_table;
  item.probe_tree = probe_tree;
  item.probe_gen = probe_gen;
  item.probe_stage = probe_stage;
  item.probe_index = probe_index;
  return item;
endfunction

task automatic host_probe(host_error_t item, output bit [511:0] data);
  data = '0;
  if (item.probe_table >= 0) begin
    host_read(item.probe_table, item.probe_tree, item.probe_gen, item.probe_stage,
              item.probe_index, data);
  end
endtask

task automatic host_error_case(host_error_t item, ref tb_rule rules[$], input int number);
  tb_desc desc;
  bit [511:0] earlier;
  bit [511:0] after;
  bit [1023:0] around;
  int k;
  string what;
  what = $sformatf("error case %0d (%s)", number, item.line);
  host_probe(item, earlier);
  if (item.probe_table < 0) begin
    u_mem.write_block(host_rdbk_addr - 64, HOST_FILL, 128);
    u_mem.write_block(host_rdbk_addr + 64, HOST_FILL, 64);
  end
  push_random_keys(rules, 600);
  desc = host_parse(item.line);
  if (desc == null) return;
  desc.expect_status = item.status;
  k = cmd_prod;
  ring_submit(desc);
  ring_submit(host_parse("NOP"));
  ring_doorbell();

  host_expect_halt(item.status, item.tree, k, what);
  csr_expect(CSR_CMD_CONS, 32'hffff, k, {what, ": CMD_CONS"});
  host_wait_front_past(k);
  repeat (200) @(posedge clk);
  check(cpl_expect.size() == 1 && cpl_expect[0].index == (k + 1) % cmd_size, {
        what, ": a descriptor after the failed one completed while halted"});

  host_resume(1'b1, (k + 1) % cmd_size, what);
  ring_wait_idle();
  if (item.probe_table < 0) begin
    around = u_mem.read_block(host_rdbk_addr - 64, 128);
    check(around == HOST_FILL, {what, ": host memory near the readback address was written"});
    around = u_mem.read_block(host_rdbk_addr + 64, 64);
    check(around[511:0] == HOST_FILL[511:0], {what, ": host memory after the block was written"});
  end else begin
    host_probe(item, after);
    check(after == earlier, $sformatf("%s: probe word changed from %h to %h", what, earlier, after));
  end
endtask

task automatic test_host_errors();
  tb_rule rules[$];
  tb_desc descs[$];
  host_error_t items[$];
  bit [31:0] data;
  int count;
  bit c_now;
  int opcode_tree;
  int bucket_wrap;

  start_up();
  host_twelve_both(rules, descs);
  csr_write(CSR_INT_STATUS, 32'h3f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 60;
  u_consumer.mode = u_consumer.READY_RANDOM;
  u_consumer.ready_pct = 80;

  // Unknown opcodes. The reader takes RAW fields only before opcode=, so it
  // goes last. The second one names a missing tree where the build has one,
  // because OPCODE must win over RANGE. Probes stay in the trees that exist.
  opcode_tree = NUM_TREES < 8 ? NUM_TREES : 1;
  items.push_back(host_error("RAW tree=0 write_a=1 data_a=0x1 opcode=0x0a", STS_OPCODE, 0, 0));
  items.push_back(host_error($sformatf(
                  "RAW tree=%0d write_a=1 write_b=1 data_a=0x1234 data_b=0x7 opcode=0x3f",
                  opcode_tree), STS_OPCODE, opcode_tree, 2, opcode_tree % NUM_TREES, 0, 0, 0));
  items.push_back(host_error("RAW tree=2 opcode=0xff", STS_OPCODE, 2, 3, 2 % NUM_TREES, 1));

  // Tree
  if (NUM_TREES < 8) begin
    items.push_back(host_error($sformatf(
                    "NODE_WR tree=%0d level=0 index=0 cut=DA:5 child=E,E nbase=1:1 lbase=0x55 gen=1",
                    NUM_TREES), STS_RANGE, NUM_TREES, 0, 0));
    items.push_back(host_error($sformatf("LEAF_WR tree=%0d index=0x10 bucket=5 mask=0x1",
                                         NUM_TREES), STS_RANGE, NUM_TREES, 2, 0, 0, 0, 'h10));
    items.push_back(host_error($sformatf("ROOT_WR tree=%0d root=none gen=1", NUM_TREES),
                               STS_RANGE, NUM_TREES, 3, 0, 1));
  end

  // Level
  items.push_back(host_error($sformatf("NODE_WR tree=0 level=%0d index=0 cut=DA:5 child=E,E",
                                       NODE_STAGES), STS_RANGE, 0, 0, 0, 0, 0, 0));
  items.push_back(host_error("NODE_WR tree=0 level=31 index=0 cut=DA:5 child=E,E", STS_RANGE, 0, 0,
                             0, 0, 0, 0));
  if (NODE_STAGES <= 16)
    items.push_back(host_error("NODE_WR tree=0 level=16 index=0 cut=DA:5 child=E,E nbase=2:0 gen=1",
                               STS_RANGE, 0, 1, 0, 1, 0, 0));

  // Index at the depth of each level
  for (int level = 0; level < NODE_STAGES; level++) begin
    int probe_level;
    probe_level = (level == 0 || level + 1 >= NODE_STAGES) ? level : level + 1;
    items.push_back(host_error($sformatf("NODE_WR tree=0 level=%0d index=%0d cut=DA:5 child=E,E",
                                         level, spec_level_depth(NODE_STAGES, level)), STS_RANGE,
                               0, 0, 0, 0, probe_level, 0));
  end
  items.push_back(host_error($sformatf("NODE_WR tree=0 level=2 index=%0d nbase=1:3 lbase=0x77 gen=1",
                                       spec_level_depth(NODE_STAGES, 2)), STS_RANGE, 0, 1, 0, 1, 3,
                             0));
  items.push_back(host_error("NODE_WR tree=0 level=0 index=0xffff cut=DA:5 child=E,E", STS_RANGE, 0,
                             0, 0, 0, 0, 3));

  // Leaf, stage, bucket and action. bucket_wrap is the first bucket whose
  // low bits alias bucket 0.
  bucket_wrap = 1;
  while (bucket_wrap < BUCKETS) bucket_wrap = 2 * bucket_wrap;
  items.push_back(host_error($sformatf("LEAF_WR tree=0 index=%0d bucket=5 mask=0x1",
                                       LEAF_COUNT + 'h10), STS_RANGE, 0, 2, 0, 0, 0, 'h10));
  items.push_back(host_error("LEAF_WR tree=0 index=0xffff bucket=5 mask=0x1", STS_RANGE, 0, 2, 0, 0,
                             0, LEAF_COUNT - 1));
  items.push_back(host_error($sformatf(
                  "RULE_WR tree=0 stage=%0d bucket=0 id=99 prio=0 act=7", BUCKET_STAGES),
                  STS_RANGE, 0, 4, 0, 0, 0, 0));
  items.push_back(host_error("RULE_WR tree=0 stage=31 bucket=1 id=99 prio=0 act=7", STS_RANGE, 0,
                             4, 0, 0, BUCKET_STAGES - 1, 1));
  items.push_back(host_error($sformatf("RULE_WR tree=0 stage=0 bucket=%0d id=99 prio=0 act=7",
                                       BUCKETS), STS_RANGE, 0, 4, 0, 0, 0, 0));
  items.push_back(host_error($sformatf("RULE_WR tree=0 stage=0 bucket=%0d id=99 prio=0 act=7",
                                       bucket_wrap), STS_RANGE, 0, 4, 0, 0, 0, 0));
  items.push_back(host_error($sformatf("RULE_WR tree=0 bucket=%0d vis=0 gen=1", bucket_wrap),
                             STS_RANGE, 0, 5, 0, 1, 0, 0));
  items.push_back(host_error($sformatf("ACT_WR index=%0d rec=0x1111222233334444",
                                       ACTION_COUNT + 7), STS_RANGE, 0, 6, 0, 0, 0, 7));

  // Table code, neither flag, readback address
  items.push_back(host_error($sformatf("TBL_RD table=10 tree=0 index=0x10 addr=0x%0h",
                                       host_rdbk_addr), STS_RANGE, 0, -1));
  items.push_back(host_error($sformatf("TBL_RD table=15 tree=0 index=0 addr=0x%0h",
                                       host_rdbk_addr), STS_RANGE, 0, -1));
  items.push_back(host_error($sformatf("TBL_RD table=NODE tree=0 level=%0d index=0 addr=0x%0h",
                                       NODE_STAGES, host_rdbk_addr), STS_RANGE, 0, -1));
  items.push_back(host_error($sformatf("TBL_RD table=LEAF tree=0 index=0x10 addr=0x%0h",
                                       host_rdbk_addr + 8), STS_RANGE, 0, -1));
  items.push_back(host_error("NODE_WR tree=0 level=0 index=0 gen=1",
                             STS_RANGE, 0, 0));
  items.push_back(host_error("RULE_WR tree=0 stage=0 bucket=0 gen=1",
                             STS_RANGE, 0, 4));

  // Per-generation writes tagged with C (0 here)
  items.push_back(host_error("NODE_WR tree=0 level=0 index=0 nbase=2:0 lbase=0x30 gen=0",
                             STS_LIVE_GEN, 0, 1, 0, 0, 0, 0));
  items.push_back(host_error("NODE_WR tree=0 level=0 index=0 cut=DA:5 child=E,E nbase=2:0 gen=0",
                             STS_LIVE_GEN, 0, 0, 0, 0, 0, 0));
  items.push_back(host_error("RULE_WR tree=0 bucket=0 vis=0 gen=0", STS_LIVE_GEN, 0, 5, 0, 0, 0, 0));
  items.push_back(host_error("RULE_WR tree=0 stage=0 bucket=0 id=99 prio=0 act=7 vis=0 gen=0",
                             STS_LIVE_GEN, 0, 4, 0, 0, 0, 0));
  items.push_back(host_error("ROOT_WR tree=0 root=none gen=0", STS_LIVE_GEN, 0, 3, 0, 0));

  count = 0;
  foreach (items[i]) begin
    host_error_case(items[i], rules, i);
    count++;
  end

  // LIVE_GEN after a COMMIT of the same batch: C is 1 when the write executes
  begin
    host_error_t item;
    tb_desc desc;
    bit [511:0] earlier;
    bit [511:0] after;
    int k;
    item = host_error("ROOT_WR tree=0 root=none gen=1", STS_LIVE_GEN, 0, 3, 0, 1);
    host_probe(item, earlier);
    ring_submit(host_parse("COMMIT"));
    desc = host_parse(item.line);
    desc.expect_status = STS_LIVE_GEN;
    k = cmd_prod;
    ring_submit(desc);
    ring_submit(host_parse("NOP"));
    push_random_keys(rules, 600);
    ring_doorbell();
    host_expect_halt(STS_LIVE_GEN, 0, k, "LIVE_GEN after COMMIT");
    csr_expect(CSR_CMD_CONS, 32'hffff, k, "LIVE_GEN after COMMIT: CMD_CONS");
    host_gen_expect(1'b1, "LIVE_GEN after COMMIT, halted");
    host_wait_front_past(k);
    host_resume(1'b1, (k + 1) % cmd_size, "LIVE_GEN after COMMIT");
    ring_wait_idle();
    host_probe(item, after);
    check(after == earlier, $sformatf("LIVE_GEN after COMMIT: ROOT changed from %h to %h", earlier,
                                     after));
    count++;
  end
  host_gen_expect(1'b1, "end of the error cases");
  push_random_keys(rules, 2000);
  wait_drain();
  $display("host_errors: %0d error cases", count);
endtask

// ---------------------------------------------------------------------------
// host_fetch_error: an AXI error on a descriptor read
// ---------------------------------------------------------------------------
task automatic test_host_fetch_error();
  bit [1:0] responses[2] = '{HOST_SLVERR, HOST_DECERR};
  bit gen_now;

  start_up();
  csr_write(CSR_INT_STATUS, 32'h3f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  u_mem.read_latency = 24;
  gen_now = 1'b0;

  foreach (responses[r]) begin
    tb_desc original;
    tb_desc rewritten;
    bit [63:0] rec_a;
    bit [63:0] rec_b;
    bit [63:0] rec_c;
    int base;
    int k;
    int seen;
    string what;
    what = $sformatf("fetch error %s", r == 0 ? "SLVERR" : "DECERR");
    base = 200 + 16 * r;
    rec_a = {$urandom, $urandom};
    rec_b = {$urandom, $urandom};
    rec_c = {$urandom, $urandom};

    // Three good ones, the failing one at k, then more behind it
    for (int i = 0; i < 3; i++)
      ring_submit(host_parse($sformatf("ACT_WR index=%0d rec=0x%016h", base + 8 + i, {$urandom,
                                                                                   $urandom})));
    k = cmd_prod;
    original = host_parse($sformatf("ACT_WR index=%0d rec=0x%016h", base, rec_a));
    ring_submit(original);
    ring_submit(host_parse($sformatf("ACT_WR index=%0d rec=0x%016h", base + 1, rec_c)));
    ring_submit(host_parse("COMMIT"));
    ring_submit(host_parse("NOP"));
    u_mem.add_error(cmd_base + 128 * k, cmd_base + 128 * k + 127, 1'b0, responses[r], 1);
    seen = cpl_log.size();
    ring_doorbell();

    host_expect_halt(LOGC_FETCH_AXI, -1, k, what);
    csr_expect(CSR_CMD_CONS, 32'hffff, k, {what, ": CMD_CONS"});
    repeat (300) @(posedge clk);
    check(cpl_log.size() == seen + 3, $sformatf("%s: %0d completions before the halt, expected 3",
                                                what, cpl_log.size() - seen));
    check(cpl_expect.size() > 0 && cpl_expect[0].index == k, {
          what, ": the failed descriptor or a later one completed"});
    csr_expect(CSR_CPL_PROD, 32'hffff, (k % cpl_size), {what, ": CPL_PROD while halted"});
    host_gen_expect(gen_now, {what, ": the COMMIT behind the failed fetch ran"});

    // The host rewrites k and resumes at it
    rewritten = host_parse($sformatf("ACT_WR index=%0d rec=0x%016h", base + 2, rec_b));
    u_mem.write_block(cmd_base + 128 * k, rewritten.pack(), 128);
    model.write_action(base + 2, rec_b, 1'b0);
    host_resume(1'b0, 0, what);
    ring_wait_idle();
    gen_now = !gen_now;
    host_gen_expect(gen_now, {what, ": after resume"});
    check(cpl_log.size() == seen + 7, $sformatf("%s: %0d completions for 7 descriptors", what,
                                                cpl_log.size() - seen));
    host_expect_word(6, 0, 0, 0, base, '0, {what, ": the first fetch of k was executed"});
    host_expect_word(6, 0, 0, 0, base + 2, 512'(rec_b), {what, ": the rewritten k"});
    host_expect_word(6, 0, 0, 0, base + 1, 512'(rec_c), {what, ": the descriptor after k"});
  end
endtask

// ---------------------------------------------------------------------------
// host_cpl_error: AXI errors on completion and readback writes
// ---------------------------------------------------------------------------
task automatic test_host_cpl_error();
  tb_rule rules[$];
  tb_desc descs[$];
  bit gen_now;
  bit [511:0] leaf_word;

  start_up();
  host_twelve_both(rules, descs);

  // Leaf 0x10 as the loaded case wrote it, which the readbacks return
  leaf_word = '1;
  foreach (descs[i])
  if (descs[i].opcode == OPC_LEAF_WR && descs[i].index == 'h10)
    leaf_word = host_expected(descs[i], TBL_LEAF);
  check(leaf_word != '1, "host_cpl_error: the case writes no leaf 0x10");
  csr_write(CSR_INT_STATUS, 32'h3f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  u_mem.write_latency = 40;
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 70;
  gen_now = 1'b0;

  for (int round = 0; round < 4; round++) begin
    bit readback;
    bit [1:0] resp;
    int k;
    int seen;
    int commits;
    bit [31:0] saved[4];
    bit [127:0] want;
    bit [1023:0] block;
    string what;
    readback = round == 1 || round == 2;
    resp = (round == 1 || round == 3) ? HOST_DECERR : HOST_SLVERR;
    what = $sformatf("%s write %s", readback ? "readback" : "completion",
                     resp == HOST_SLVERR ? "SLVERR" : "DECERR");
    push_random_keys(rules, 3000);
    seen = cpl_log.size();

    // A COMMIT or a readback first, then a COMMIT and more behind it
    k = cmd_prod;
    if (readback) begin
      ring_submit(host_parse($sformatf("TBL_RD table=LEAF tree=0 index=0x10 addr=0x%0h",
                                       host_rdbk_addr)));
      u_mem.write_block(host_rdbk_addr, HOST_FILL, 64);
      u_mem.add_error(host_rdbk_addr, host_rdbk_addr + 63, 1'b1, resp, 1);
      want = host_cpl_word(k, OPC_TBL_RD, STS_OK);
    end else begin
      ring_submit(host_parse("COMMIT"));
      u_mem.add_error(cpl_base + 16 * (k % cpl_size), cpl_base + 16 * (k % cpl_size) + 15, 1'b1,
                      resp, 1);
      want = host_cpl_word(k, OPC_COMMIT, STS_OK);
    end
    ring_submit(host_parse("COMMIT"));
    ring_submit(host_parse("ACT_WR index=300 rec=0x00000000000a0b0c"));
    ring_submit(host_parse("NOP"));
    ring_submit(host_parse("COMMIT"));
    commits = readback ? 2 : 3;
    ring_doorbell();

    host_expect_halt(readback ? LOGC_RDBK_AXI : LOGC_CPL_AXI, -1, k, what);
    for (int i = 0; i < 4; i++) csr_read(CSR_SAVED_CPL0 + 12'(4 * i), saved[i]);
    check({saved[3], saved[2], saved[1], saved[0]} == want, $sformatf(
          "%s: SAVED_CPL %h, expected %h", what, {saved[3], saved[2], saved[1], saved[0]}, want));
    repeat (200) @(posedge clk);
    check(cpl_log.size() == seen, $sformatf("%s: %0d completions seen while halted", what,
                                            cpl_log.size() - seen));
    csr_expect(CSR_CPL_PROD, 32'hffff, (k % cpl_size), {what, ": CPL_PROD while halted"});

    host_resume(1'b0, 0, what);
    ring_wait_idle();
    gen_now = gen_now ^ commits[0];
    check(cpl_log.size() == seen + 5, $sformatf("%s: %0d completions for 5 descriptors", what,
                                                cpl_log.size() - seen));
    if (cpl_log.size() > seen) check(cpl_log[seen] == want, $sformatf(
          "%s: completion %h, expected %h", what, cpl_log[seen], want));
    host_gen_expect(gen_now, {what, ": a COMMIT ran twice or not at all"});
    if (readback) begin
      block = u_mem.read_block(host_rdbk_addr, 64);
      check(block[511:0] == leaf_word, $sformatf(
            "%s: readback block %h after resume, expected %h", what, block[511:0], leaf_word));
    end
  end
  push_random_keys(rules, 2000);
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// host_case_commit_twice: the completion of a write fails after the COMMIT
// behind it has run
// ---------------------------------------------------------------------------
task automatic test_host_case_commit_twice();
  tb_rule rules[$];
  tb_desc descs[$];
  tb_desc node;
  int k;
  int seen;
  int found[2];
  bit [31:0] saved[4];
  bit [127:0] want;

  start_up();
  csr_write(CSR_INT_STATUS, 32'h3f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  check(tb_text::read_rules({typed_dir, "/twelve_rule.rules"}, rules), "twelve_rule.rules");
  check(tb_text::read_descs({typed_dir, "/twelve_rule.desc"}, descs), "twelve_rule.desc");
  check(descs.size() > 3 && descs[descs.size()-1].opcode == OPC_COMMIT &&
        descs[descs.size()-2].opcode == OPC_ROOT_WR &&
        descs[descs.size()-3].opcode == OPC_NODE_WR, "twelve_rule.desc ends in NODE_WR, ROOT_WR, COMMIT");
  node = descs[descs.size()-3];

  // Everything but the root node and the COMMIT
  for (int i = 0; i < descs.size() - 3; i++) ring_submit(descs[i]);
  ring_submit(descs[descs.size()-2]);
  ring_wait_idle();
  host_gen_expect(1'b0, "before the case");

  // NODE_WR at k, COMMIT at k+1, and k's completion answered late with SLVERR
  model.set_rules(rules);
  u_mem.write_latency = 200;
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 70;
  push_random_keys(rules, 4000);
  k = cmd_prod;
  seen = cpl_log.size();
  u_mem.add_error(cpl_base + 16 * (k % cpl_size), cpl_base + 16 * (k % cpl_size) + 15, 1'b1,
                  HOST_SLVERR, 1);
  ring_submit(node);
  ring_submit(host_parse("COMMIT"));
  ring_doorbell();

  host_expect_halt(LOGC_CPL_AXI, -1, k, "commit twice");
  host_gen_expect(1'b1, "commit twice, halted: the COMMIT had not run before the error response");
  want = host_cpl_word(k, OPC_NODE_WR, STS_OK);
  for (int i = 0; i < 4; i++) csr_read(CSR_SAVED_CPL0 + 12'(4 * i), saved[i]);
  check({saved[3], saved[2], saved[1], saved[0]} == want, $sformatf(
        "commit twice: SAVED_CPL %h, expected %h", {saved[3], saved[2], saved[1], saved[0]}, want));
  u_mem.write_latency = 2;
  host_resume(1'b0, 0, "commit twice");
  ring_wait_idle();
  host_gen_expect(1'b1, "commit twice, after resume");

  found = '{0, 0};
  for (int i = seen; i < cpl_log.size(); i++) begin
    if (int'(cpl_log[i][15:0]) == k) found[0]++;
    if (int'(cpl_log[i][15:0]) == (k + 1) % cmd_size) found[1]++;
  end
  check(found[0] == 1 && found[1] == 1, $sformatf(
        "commit twice: completions of k and k+1 seen %0d and %0d times", found[0], found[1]));
  push_random_keys(rules, 2000);
  wait_drain();
  check(sb.last_epoch == 1, $sformatf("commit twice: last result in epoch %0d, expected 1",
                                      sb.last_epoch));
endtask

// ---------------------------------------------------------------------------
// host_case_half_commit: the fetch of a node write fails with its COMMIT
// already prefetched
// ---------------------------------------------------------------------------
task automatic test_host_case_half_commit();
  tb_rule rules[$];
  tb_desc descs[$];
  tb_desc node;
  tb_desc broken;
  key_item_t keys[$];
  int k;
  int seen;

  start_up();
  csr_write(CSR_INT_STATUS, 32'h3f);
  csr_write(CSR_INT_ENABLE, 32'h1);
  check(tb_text::read_rules({typed_dir, "/twelve_rule.rules"}, rules), "twelve_rule.rules");
  check(tb_text::read_descs({typed_dir, "/twelve_rule.desc"}, descs), "twelve_rule.desc");
  node = descs[descs.size()-3];
  for (int i = 0; i < descs.size() - 3; i++) ring_submit(descs[i]);
  ring_submit(descs[descs.size()-2]);
  ring_wait_idle();

  // k sends every child of the root to nothing; the rewrite is the real root
  broken = node.copy();
  broken.child_type = '{CHILD_E, CHILD_E, CHILD_E, CHILD_E, CHILD_E, CHILD_E, CHILD_E, CHILD_E};
  model.set_rules(rules);
  u_mem.read_latency = 30;
  k = cmd_prod;
  seen = cpl_log.size();
  u_mem.add_error(cmd_base + 128 * k, cmd_base + 128 * k + 127, 1'b0, HOST_SLVERR, 1);
  ring_submit(broken);
  ring_submit(host_parse("COMMIT"));
  ring_doorbell();

  host_expect_halt(LOGC_FETCH_AXI, -1, k, "half commit");
  csr_expect(CSR_CMD_CONS, 32'hffff, k, "half commit: CMD_CONS");
  repeat (300) @(posedge clk);
  host_gen_expect(1'b0, "half commit, halted");
  check(cpl_log.size() == seen, $sformatf("half commit: %0d completions while halted",
                                          cpl_log.size() - seen));

  u_mem.write_block(cmd_base + 128 * k, node.pack(), 128);
  host_resume(1'b0, 0, "half commit");
  ring_wait_idle();
  host_gen_expect(1'b1, "half commit, after resume");
  host_expect_word(0, 0, 0, 0, 0, host_expected(node, 0), "half commit: root node content");

  read_case_keys(typed_dir, "twelve_rule", keys);
  for (int round = 0; round < 4; round++) push_keys(keys);
  push_random_keys(rules, 3000);
  wait_drain();
  check(sb.last_epoch == 1, $sformatf("half commit: last result in epoch %0d, expected 1",
                                      sb.last_epoch));
endtask

// ---------------------------------------------------------------------------
// host_doorbell_during_fetch: one descriptor per doorbell, back to back
// ---------------------------------------------------------------------------
task automatic test_host_doorbell_during_fetch();
  int latencies[3] = '{40, 40, 0};
  int ready[3] = '{100, 50, 100};

  start_up();
  foreach (latencies[m]) begin
    bit [63:0] last_rec;
    bit [63:0] recs[12];
    int seen;
    int same;
    string what;
    what = $sformatf("read latency %0d, ready %0d%%", latencies[m], ready[m]);
    u_mem.read_latency = latencies[m];
    u_mem.ready_pct = ready[m];
    same = 400 + 32 * m;
    seen = cpl_log.size();

    // Odd descriptors rewrite one action, so only ring order leaves the last value
    for (int i = 0; i < 12; i++) begin
      recs[i] = {$urandom, $urandom};
      if (i % 2 == 1) last_rec = recs[i];
      ring_submit(host_parse($sformatf("ACT_WR index=%0d rec=0x%016h", i % 2 == 1 ? same :
                                       same + 1 + i, recs[i])));
      ring_doorbell();
    end
    ring_wait_idle();
    u_mem.ready_pct = 100;
    check(cpl_log.size() == seen + 12, $sformatf("%s: %0d completions for 12 descriptors", what,
                                                 cpl_log.size() - seen));
    host_expect_word(6, 0, 0, 0, same, 512'(last_rec), {what, ": action written by every other"});
    for (int i = 0; i < 12; i += 2)
      host_expect_word(6, 0, 0, 0, same + 1 + i, 512'(recs[i]), {what, $sformatf(
                       ": action of descriptor %0d", i)});
  end
endtask

// ---------------------------------------------------------------------------
// host_cpl_full: a completion ring of four entries that nobody drains
// ---------------------------------------------------------------------------
task automatic test_host_cpl_full();
  bit [1023:0] block;
  bit [31:0] status;

  start_up();
  csr_write(CSR_CTRL, 0);
  cmd_size = 16;
  cpl_size = 4;
  ring_init();
  cpl_hold = 1'b1;
  u_mem.write_block(cpl_base, {8{HOST_FILL[127:0]}}, 64);

  for (int i = 0; i < 3; i++) ring_submit(host_parse("NOP"));
  ring_submit(host_parse("COMMIT"));
  for (int i = 0; i < 4; i++) ring_submit(host_parse("NOP"));
  ring_doorbell();
  repeat (3000) @(posedge clk);

  csr_expect(CSR_CPL_PROD, 32'hffff, 3, "CPL_PROD with the ring full");
  for (int i = 0; i < 3; i++) begin
    block = u_mem.read_block(cpl_base + 16 * i, 16);
    check(block[127:0] == host_cpl_word(i, OPC_NOP, STS_OK), $sformatf(
          "completion slot %0d holds %h", i, block[127:0]));
  end
  block = u_mem.read_block(cpl_base + 48, 16);
  check(block[127:0] == HOST_FILL[127:0], $sformatf("completion slot 3 written: %h", block[127:0]));
  host_gen_expect(1'b0, "COMMIT ran with the completion ring full");
  csr_read(CSR_STATUS, status);
  check(!status[1], "ring halted with the completion ring full");

  // Draining the ring lets it go on
  cpl_hold = 1'b0;
  ring_wait_idle();
  check(cpl_log.size() == 8, $sformatf("%0d completions for 8 descriptors", cpl_log.size()));
  host_gen_expect(1'b1, "after the completion ring drained");
endtask

// ---------------------------------------------------------------------------
// host_write_rate: table writes under keys in 119 of every 120 cycles
// ---------------------------------------------------------------------------
// The key feeder's flag lives in the module. Verilator gives a forked process
// a copy of the task's automatic variables, so a local flag cleared by the
// task never stops the feeder there.
bit rate_feeding;

task automatic test_host_write_rate();
  tb_rule rules[$];
  tb_desc descs[$];
  int share;
  int blocks;
  int ctr_reads;
  int action_span;
  int leaf_span;
  int bucket_first;
  longint stream_start;
  longint keys_start;
  longint stalls_start;

  // Actions from 1000, leaves from 256 and buckets from 100, all above the
  // table's words. A build with smaller memories takes fewer of them, and
  // its buckets from the middle up.
  action_span = ACTION_COUNT - 1002 < 3000 ? ACTION_COUNT - 1002 : 3000;
  leaf_span = LEAF_COUNT - 256 < 4000 ? LEAF_COUNT - 256 : 4000;
  bucket_first = BUCKETS / 2 < 100 ? BUCKETS / 2 : 100;

  if (!$value$plusargs("UPD_SHARE=%d", share)) share = 32;
  if (!$value$plusargs("BLOCKS=%d", blocks)) blocks = 200;
  if (!$value$plusargs("CTR_READS=%d", ctr_reads)) ctr_reads = 1;
  start_up();
  host_twelve_both(rules, descs);
  csr_write(CSR_UPD_SHARE, share);
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_PATTERN;
  u_parser.pattern_on = 119;
  u_parser.pattern_period = 120;
  push_random_keys(rules, 3000);
  repeat (2000) @(posedge clk);

  // Keys keep coming while the stream runs
  rate_feeding = 1'b1;
  fork
    while (rate_feeding) begin
      if (u_parser.pending() < 2000) push_random_keys(rules, 1000);
      repeat (200) @(posedge clk);
    end
  join_none

  // Shared writes to words no lookup reaches, in SRAMs every lookup uses
  host_gap_max = 0;
  host_gap_count = 0;
  host_gap_on = 1'b1;
  stream_start = tb_env::cycle;
  keys_start = u_parser.sent;
  stalls_start = u_parser.stall_cycles;
  for (int b = 0; b < blocks; b++) begin
    for (int i = 0; i < 9; i++) begin
      int n;
      n = 9 * b + i;
      case (i % 3)
        0: ring_submit(host_parse($sformatf("ACT_WR index=%0d rec=0x%016h", 1000 + n % action_span,
                                            {$urandom, $urandom})));
        1: ring_submit(host_parse($sformatf("LEAF_WR tree=0 index=%0d bucket=%0d mask=0x1",
                                            256 + n % leaf_span,
                                            bucket_first + n % (BUCKETS - bucket_first))));
        default:
        ring_submit(host_parse($sformatf("RULE_WR tree=0 stage=%0d bucket=%0d id=%0d prio=1 DP=7 act=7",
                                         n % BUCKET_STAGES,
                                         bucket_first + n % (BUCKETS - bucket_first), 5000 + n)));
      endcase
      if (i == 4) ring_doorbell();
    end

    // Counter reads in the mix, on the counter of misses. They are not table
    // writes, so their completions are left out of the gaps.
    for (int i = 0; i < ctr_reads; i++) ring_submit(ctr_read_desc(0, b % 2 == 0));
    ring_submit(host_parse("COMMIT"));
    ring_doorbell();
  end
  ring_wait_idle();
  host_gap_on = 1'b0;
  rate_feeding = 1'b0;
  $display("host_write_rate: %0d writes in %0d cycles, %0d keys sent, %0d input stalls",
           host_gap_count, tb_env::cycle - stream_start, u_parser.sent - keys_start,
           u_parser.stall_cycles - stalls_start);
  u_parser.flush();
  wait_drain();

  $display("MEASURE write_gap_max %0d", host_gap_max);
  $display("MEASURE upd_share %0d", share);
  check(host_gap_count == 9 * blocks, $sformatf("%0d write completions timed, expected %0d",
                                                host_gap_count, 9 * blocks));
  check(host_gap_max <= 130, $sformatf(
        "longest gap between landed writes %0d cycles with UPD_SHARE %0d, at most 130 allowed",
        host_gap_max, share));
endtask

// ---------------------------------------------------------------------------
// host_reset_first_cycle: CSR access and a doorbell right after reset
// ---------------------------------------------------------------------------
task automatic test_host_reset_first_cycle();
  bit [31:0] data;
  bit [1:0] resp;
  bit [31:0] status;
  tb_desc leaf;
  longint start;

  // A write in the first cycle, then a read of it
  apply_reset();
  host_first_read = -1;
  start = tb_env::cycle;
  u_csr.write(CSR_CMD_BASE_LO, 32'h0000_0380, resp);
  check(resp == 0, $sformatf("first-cycle write answered %0d", resp));
  check(tb_env::cycle - start <= 8, $sformatf("first-cycle write took %0d cycles",
                                              tb_env::cycle - start));
  u_csr.read(CSR_CMD_BASE_LO, data, resp);
  check(resp == 0 && data == 32'h0000_0380, $sformatf("CMD_BASE_LO read %h resp %0d", data, resp));

  // A read in the first cycle
  apply_reset(3);
  host_first_read = -1;
  start = tb_env::cycle;
  u_csr.read(CSR_UPD_SHARE, data, resp);
  check(resp == 0 && data[15:0] == 32, $sformatf("first-cycle UPD_SHARE read %h resp %0d", data,
                                                 resp));
  check(tb_env::cycle - start <= 8, $sformatf("first-cycle read took %0d cycles",
                                              tb_env::cycle - start));

  // Rings and a doorbell long before the memory clear ends
  ring_init();
  leaf = host_parse($sformatf("LEAF_WR tree=%0d index=0x0777 bucket=0x0123 mask=0x00ff",
                              NUM_TREES - 1));
  ring_submit(leaf);
  ring_submit(host_parse("COMMIT"));
  ring_doorbell();
  csr_read(CSR_STATUS, status);
  check(!status[0], $sformatf("STATUS %h: CLEAR_DONE already set at the doorbell", status));
  check(tb_env::cycle - reset_release_cycle < CLEAR_CYCLES / 2, $sformatf(
        "doorbell %0d cycles after reset, not right after it", tb_env::cycle - reset_release_cycle));
  ring_wait_idle();
  check(host_first_read >= 0, "no descriptor read after the doorbell");
  check(host_first_read - reset_release_cycle >= CLEAR_CYCLES, $sformatf(
        "first descriptor read %0d cycles after reset, before the memory clear ended",
        host_first_read - reset_release_cycle));
  csr_expect(CSR_STATUS, 32'h1, 32'h1, "CLEAR_DONE after the ring ran");
  host_gen_expect(1'b1, "COMMIT after the clear");
  host_expect_word(2, NUM_TREES - 1, 0, 0, 'h777, host_expected(leaf, 2),
                   "leaf written after the clear");
  host_expect_word(2, NUM_TREES - 1, 0, 0, 'h776, '0, "cleared leaf next to it");
endtask

function automatic bit host_own_test(string name);
  case (name)
    "host_opcodes", "host_errors", "host_fetch_error", "host_cpl_error",
        "host_case_commit_twice", "host_case_half_commit", "host_doorbell_during_fetch",
        "host_cpl_full", "host_write_rate", "host_reset_first_cycle":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// One process per test, so that each test's inlined tasks become C++ of
// their own rather than one function that the compiler takes minutes on
initial begin
  wait (started);
  if (selected == "host_opcodes") begin
    test_host_opcodes();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "host_errors") begin
    test_host_errors();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "host_fetch_error") begin
    test_host_fetch_error();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "host_cpl_error") begin
    test_host_cpl_error();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "host_case_commit_twice") begin
    test_host_case_commit_twice();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "host_case_half_commit") begin
    test_host_case_half_commit();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "host_doorbell_during_fetch") begin
    test_host_doorbell_during_fetch();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "host_cpl_full") begin
    test_host_cpl_full();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "host_write_rate") begin
    test_host_write_rate();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "host_reset_first_cycle") begin
    test_host_reset_first_cycle();
    finish_test();
  end
end
