// Top-level testbench of cla_top: parser, consumer and host models, the
// reference model and scoreboard, and the tests selected by +TEST
module cla_tb
  import cla_match_pkg::*;
  import cla_layout_pkg::*;
  import cla_tb_pkg::*;
  import cla_tb_env_pkg::*;
#(
    parameter int NUM_TREES = 4,
    parameter int NODE_STAGES = 12,
    parameter int BUCKET_STAGES = 8,
    parameter int OVF_ENTRIES = 256
);

  localparam int LATENCY = spec_latency(NODE_STAGES, BUCKET_STAGES);
  localparam int FIFO_DEPTH = spec_fifo_depth(NODE_STAGES, BUCKET_STAGES);
  localparam int BUCKETS = spec_buckets(NUM_TREES, BUCKET_STAGES);
  // The memory clear lasts as long as the deepest table
  localparam int CLEAR_CYCLES = LEAF_COUNT > ACTION_COUNT ? LEAF_COUNT : ACTION_COUNT;
  localparam int MAX_TREES_TB = 8;

  // ---------------------------------------------------------------------------
  // Clock, reset and the DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  logic key_tvalid;
  logic key_tready;
  logic [511:0] key_tdata;
  logic [50:0] key_tuser;
  logic res_tvalid;
  logic res_tready;
  logic [191:0] res_tdata;

  logic [3:0] axi_awid;
  logic [63:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awvalid;
  logic axi_awready;
  logic [127:0] axi_wdata;
  logic [15:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [3:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [3:0] axi_arid;
  logic [63:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arvalid;
  logic axi_arready;
  logic [3:0] axi_rid;
  logic [127:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  logic csr_awvalid;
  logic csr_awready;
  logic [11:0] csr_awaddr;
  logic csr_wvalid;
  logic csr_wready;
  logic [31:0] csr_wdata;
  logic [3:0] csr_wstrb;
  logic csr_bvalid;
  logic csr_bready;
  logic [1:0] csr_bresp;
  logic csr_arvalid;
  logic csr_arready;
  logic [11:0] csr_araddr;
  logic csr_rvalid;
  logic csr_rready;
  logic [31:0] csr_rdata;
  logic [1:0] csr_rresp;
  logic irq;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Every module reads the same cycle number at a rising edge
  always @(negedge clk) tb_env::cycle++;

  cla_top #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_key_tvalid (key_tvalid),
      .o_key_tready (key_tready),
      .i_key_tdata  (key_tdata),
      .i_key_tuser  (key_tuser),
      .o_res_tvalid (res_tvalid),
      .i_res_tready (res_tready),
      .o_res_tdata  (res_tdata),
      .o_axi_awid   (axi_awid),
      .o_axi_awaddr (axi_awaddr),
      .o_axi_awlen  (axi_awlen),
      .o_axi_awsize (axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_wdata  (axi_wdata),
      .o_axi_wstrb  (axi_wstrb),
      .o_axi_wlast  (axi_wlast),
      .o_axi_wvalid (axi_wvalid),
      .i_axi_wready (axi_wready),
      .i_axi_bid    (axi_bid),
      .i_axi_bresp  (axi_bresp),
      .i_axi_bvalid (axi_bvalid),
      .o_axi_bready (axi_bready),
      .o_axi_arid   (axi_arid),
      .o_axi_araddr (axi_araddr),
      .o_axi_arlen  (axi_arlen),
      .o_axi_arsize (axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .i_axi_rid    (axi_rid),
      .i_axi_rdata  (axi_rdata),
      .i_axi_rresp  (axi_rresp),
      .i_axi_rlast  (axi_rlast),
      .i_axi_rvalid (axi_rvalid),
      .o_axi_rready (axi_rready),
      .i_csr_awvalid(csr_awvalid),
      .o_csr_awready(csr_awready),
      .i_csr_awaddr (csr_awaddr),
      .i_csr_wvalid (csr_wvalid),
      .o_csr_wready (csr_wready),
      .i_csr_wdata  (csr_wdata),
      .i_csr_wstrb  (csr_wstrb),
      .o_csr_bvalid (csr_bvalid),
      .i_csr_bready (csr_bready),
      .o_csr_bresp  (csr_bresp),
      .i_csr_arvalid(csr_arvalid),
      .o_csr_arready(csr_arready),
      .i_csr_araddr (csr_araddr),
      .o_csr_rvalid (csr_rvalid),
      .i_csr_rready (csr_rready),
      .o_csr_rdata  (csr_rdata),
      .o_csr_rresp  (csr_rresp),
      .o_irq        (irq)
  );

  cla_tb_parser u_parser (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(key_tvalid),
      .i_tready(key_tready),
      .o_tdata (key_tdata),
      .o_tuser (key_tuser)
  );

  cla_tb_consumer u_consumer (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(res_tvalid),
      .o_tready(res_tready),
      .i_tdata (res_tdata)
  );

  cla_tb_csr u_csr (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(csr_awvalid),
      .i_awready(csr_awready),
      .o_awaddr (csr_awaddr),
      .o_wvalid (csr_wvalid),
      .i_wready (csr_wready),
      .o_wdata  (csr_wdata),
      .o_wstrb  (csr_wstrb),
      .i_bvalid (csr_bvalid),
      .o_bready (csr_bready),
      .i_bresp  (csr_bresp),
      .o_arvalid(csr_arvalid),
      .i_arready(csr_arready),
      .o_araddr (csr_araddr),
      .i_rvalid (csr_rvalid),
      .o_rready (csr_rready),
      .i_rdata  (csr_rdata),
      .i_rresp  (csr_rresp)
  );

  cla_tb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .i_wvalid (axi_wvalid),
      .o_wready (axi_wready),
      .o_bid    (axi_bid),
      .o_bresp  (axi_bresp),
      .o_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .i_arid   (axi_arid),
      .i_araddr (axi_araddr),
      .i_arlen  (axi_arlen),
      .i_arsize (axi_arsize),
      .i_arburst(axi_arburst),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .o_rid    (axi_rid),
      .o_rdata  (axi_rdata),
      .o_rresp  (axi_rresp),
      .o_rlast  (axi_rlast),
      .o_rvalid (axi_rvalid),
      .i_rready (axi_rready)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  tb_model model;
  tb_scoreboard sb;
  bit started;
  string selected;
  longint startup_checks;
  string test_name;
  string case_dir;
  int seed;
  longint max_cycles;
  longint reset_release_cycle;

  initial begin
    tb_build::num_trees = NUM_TREES;
    tb_build::ovf_entries = OVF_ENTRIES;
    model = new();
    sb = new(model);
    tb_env::model = model;
    tb_env::sb = sb;
    tb_env::cycle = 0;
    tb_env::next_flow_tag = 32'h1000_0000;
    rst_n = 1'b0;
  end

  function automatic void check(bit ok, string what);
    sb.check(ok, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Watchdog and port checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (tb_env::cycle > max_cycles && max_cycles > 0) begin
      $display("TEST %s FAILED watchdog: no end after %0d cycles (checks=%0d errors=%0d)",
               test_name, max_cycles, sb.checks, sb.errors);
      $fatal(1, "watchdog");
    end
  end

  // No port accepts a transfer while in reset (checked from the second reset cycle)
  bit rst_seen;
  always @(posedge clk) begin
    if (!rst_n && rst_seen)
      tb_env::protocol(
          !key_tready && !csr_awready && !csr_wready && !csr_arready &&
                       !res_tvalid && !axi_awvalid && !axi_wvalid && !axi_arvalid,
          "a port is ready or valid during reset");
    rst_seen = !rst_n;
  end

  // Stalls and bubbles at line rate
  bit rate_on;
  longint rate_stalls;
  longint rate_bubbles;
  longint rate_results;
  longint rate_target;
  always @(posedge clk) begin
    if (rate_on && rst_n) begin
      if (key_tvalid && !key_tready) rate_stalls++;
      if (rate_results > 0 && rate_results < rate_target && !(res_tvalid && res_tready))
        rate_bubbles++;
      if (res_tvalid && res_tready) rate_results++;
    end
  end

  // ---------------------------------------------------------------------------
  // CSR access
  // ---------------------------------------------------------------------------
  task automatic csr_write(input bit [11:0] addr, input bit [31:0] data);
    bit [1:0] resp;
    u_csr.write(addr, data, resp);
    // A transfer cut short by reset has no answer to check
    if (rst_n) check(resp == 2'b00, $sformatf("CSR write 0x%03h answered %0d", addr, resp));
  endtask

  task automatic csr_read(input bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    u_csr.read(addr, data, resp);
    if (rst_n) check(resp == 2'b00, $sformatf("CSR read 0x%03h answered %0d", addr, resp));
  endtask

  task automatic csr_write_read(input bit [11:0] write_addr, input bit [31:0] write_data,
                                input bit [11:0] read_addr, output bit [31:0] read_data);
    bit [1:0] write_resp;
    bit [1:0] read_resp;
    u_csr.write_read(write_addr, write_data, read_addr, read_data, write_resp, read_resp);
    if (rst_n)
      check(write_resp == 2'b00 && read_resp == 2'b00, $sformatf(
            "CSR write 0x%03h answered %0d, read 0x%03h answered %0d together",
            write_addr, write_resp, read_addr, read_resp));
  endtask

  task automatic csr_expect(input bit [11:0] addr, input bit [31:0] mask, input bit [31:0] value,
                            input string what);
    bit [31:0] data;
    csr_read(addr, data);
    check((data & mask) == (value & mask), $sformatf(
          "%s: CSR 0x%03h reads %h, expected %h under mask %h", what, addr, data, value, mask));
  endtask

  // ---------------------------------------------------------------------------
  // Host: command and completion rings
  // ---------------------------------------------------------------------------
  typedef struct {
    int index;
    int opcode;
    int status;
    tb_ctr_read read;
    bit [63:0] rdbk_addr;
  } cpl_expect_t;

  bit [63:0] cmd_base = 64'h0000_0001_0000_0000;
  bit [63:0] cpl_base = 64'h0000_0001_0080_0000;
  int cmd_size = 64;
  int cpl_size = 32;
  int cmd_prod;
  int cpl_cons;
  int unrung;
  cpl_expect_t cpl_expect[$];
  bit [127:0] cpl_log[$];
  bit cpl_hold;
  int poll_interval = 16;
  int ring_generation;
  bit inject_pending;
  int inject_value;

  task automatic ring_init();
    ring_generation++;
    cmd_prod = 0;
    cpl_cons = 0;
    unrung   = 0;
    cpl_expect.delete();
    csr_write(CSR_CMD_BASE_LO, cmd_base[31:0]);
    csr_write(CSR_CMD_BASE_HI, cmd_base[63:32]);
    csr_write(CSR_CMD_SIZE, cmd_size);
    csr_write(CSR_CMD_CONS, 0);
    csr_write(CSR_CMD_PROD, 0);
    csr_write(CSR_CPL_BASE_LO, cpl_base[31:0]);
    csr_write(CSR_CPL_BASE_HI, cpl_base[63:32]);
    csr_write(CSR_CPL_SIZE, cpl_size);
    csr_write(CSR_CPL_PROD, 0);
    csr_write(CSR_CPL_CONS, 0);
    csr_write(CSR_CTRL, 1);
    fork
      completion_poller(ring_generation);
    join_none
  endtask

  // Completions are checked in ring order against what each descriptor should
  // report; a COMMIT completion moves the scoreboard's lowest epoch on
  task automatic handle_completion(bit [127:0] word);
    cpl_expect_t want;
    cpl_log.push_back(word);
    if (cpl_expect.size() == 0) begin
      check(1'b0, $sformatf("completion %h with no descriptor outstanding", word));
      return;
    end
    want = cpl_expect.pop_front();
    check(
        int'(word[15:0]) == want.index && int'(word[23:16]) == want.opcode &&
          int'(word[31:24]) == want.status,
        $sformatf(
        "completion %h: expected index %0d opcode %0h status %0h",
        word,
        want.index,
        want.opcode,
        want.status
        ));
    if (want.opcode == OPC_CTR_RD)
      check(word[39:34] == '0, $sformatf("completion %h has reserved bits set", word));
    else if (want.opcode != OPC_TBL_RD)
      check(word[127:32] == '0, $sformatf("completion %h has bits set above status", word));
    if (want.opcode == OPC_COMMIT && word[31:24] == STS_OK) sb.commits_done++;

    // Counter reads are checked once every hit that may come before them is seen
    if (want.read != null) begin
      want.read.done = 1'b1;
      want.read.done_cycle = tb_env::cycle;
      want.read.completion = word;
      if (want.opcode == OPC_TBL_RD) begin
        bit [1023:0] block;
        block = u_mem.read_block(want.rdbk_addr, 16);
        want.read.readback = block[87:0];
      end
      sb.settle_reads();
    end
  endtask

  task automatic completion_poller(int generation);
    bit [31:0] prod;
    int cons_before;
    forever begin
      repeat (poll_interval) @(posedge clk);
      if (generation != ring_generation || !rst_n) return;
      if (cpl_hold) continue;
      csr_read(CSR_CPL_PROD, prod);
      if (generation != ring_generation || !rst_n) return;
      cons_before = cpl_cons;
      while (cpl_cons != int'(prod[15:0]) % cpl_size) begin
        bit [1023:0] bits;
        bits = u_mem.read_block(cpl_base + 64'(cpl_cons) * 16, 16);
        handle_completion(bits[127:0]);
        cpl_cons = (cpl_cons + 1) % cpl_size;
      end
      if (cpl_cons != cons_before) csr_write(CSR_CPL_CONS, cpl_cons);
    end
  endtask

  task automatic ring_doorbell();
    sb.commits_rung = model.current_epoch();
    unrung = 0;
    csr_write(CSR_CMD_PROD, cmd_prod);
  endtask

  // Places one descriptor on the ring, waiting for room
  task automatic ring_submit(tb_desc desc);
    cpl_expect_t want;
    int waited;
    waited = 0;
    while (cpl_expect.size() >= cmd_size - 1) begin
      if (unrung > 0) ring_doorbell();
      @(posedge clk);
      if (waited++ > 200000) begin
        check(1'b0, "command ring did not drain");
        return;
      end
    end
    u_mem.write_block(cmd_base + 64'(cmd_prod) * 128, desc.pack(), 128);
    want.index = cmd_prod;
    want.opcode = desc.opcode;
    want.status = desc.usual_status();
    want.read = null;
    want.rdbk_addr = desc.rdbk_addr;
    if (want.status == STS_OK) want.read = model_apply(desc);
    cpl_expect.push_back(want);
    cmd_prod = (cmd_prod + 1) % cmd_size;
    unrung++;
  endtask

  // What an executed descriptor changes in the model. ECC_INJECT goes to the
  // next executed write of any table, or CTR_RD.
  function automatic tb_ctr_read model_apply(tb_desc desc);
    tb_ctr_read read;
    int inject;
    bit writes;
    read = null;
    writes = (desc.write_a || desc.write_b) &&
        (desc.opcode == OPC_NODE_WR || desc.opcode == OPC_LEAF_WR || desc.opcode == OPC_RULE_WR ||
         desc.opcode == OPC_ROOT_WR || desc.opcode == OPC_OVF_WR || desc.opcode == OPC_ACT_WR);
    inject = 0;
    if (inject_pending && (writes || desc.opcode == OPC_CTR_RD)) begin
      inject_pending = 1'b0;
      inject = inject_value;
    end
    case (desc.opcode)
      OPC_COMMIT: void'(model.commit());
      OPC_ACT_WR: begin
        if (desc.write_a) model.write_action(desc.index, desc.act_rec, inject == ECC_BAD);
        if (desc.act_name != "") model.act_names[desc.act_name] = desc.index;
      end
      OPC_OVF_WR: begin
        desc.build_data();
        model.write_ovf(desc.index, desc.write_a, desc.rule, desc.write_b, desc.gen, desc.data_b[0],
                        inject);
      end
      OPC_CTR_RD: read = model.counters.add_read(desc.index, 1'b1, 0, desc.clear, inject);
      OPC_TBL_RD:
      if (desc.table_code == TBL_COUNTER)
        read = model.counters.add_read(desc.index, 1'b0, desc.stage, 1'b0, 0);
      default: ;
    endcase
    return read;
  endfunction

  // Arms ECC_INJECT for the next executed write
  task automatic arm_inject(int value);
    csr_write(CSR_ECC_INJECT, value);
    inject_pending = 1'b1;
    inject_value = value;
  endtask

  task automatic ring_submit_list(tb_desc descs[$]);
    foreach (descs[i]) ring_submit(descs[i]);
    ring_doorbell();
  endtask

  task automatic ring_wait_idle(input longint timeout = 2000000);
    longint start;
    if (unrung > 0) ring_doorbell();
    start = tb_env::cycle;
    while (cpl_expect.size() > 0) begin
      @(posedge clk);
      if (tb_env::cycle - start > timeout) begin
        check(1'b0, $sformatf(
              "ring not idle after %0d cycles, %0d descriptors outstanding",
              timeout,
              cpl_expect.size()
              ));
        return;
      end
    end
  endtask

  task automatic submit_text(string line);
    tb_desc desc;
    desc = tb_text::parse_desc(line, "testbench");
    check(desc != null, {"descriptor text refused: ", line});
    if (desc != null) ring_submit(desc);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and bring-up
  // ---------------------------------------------------------------------------
  task automatic apply_reset(int cycles = 16);
    ring_generation++;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    u_parser.flush();
    model.reset();
    sb.reset();
    cpl_expect.delete();
    cmd_prod = 0;
    cpl_cons = 0;
    unrung = 0;
    inject_pending = 1'b0;
    u_mem.clear_errors();
    rst_n <= 1'b1;
    reset_release_cycle = tb_env::cycle;
    sb.reset_cycle = reset_release_cycle;
  endtask

  task automatic wait_clear_done();
    bit [31:0] status;
    longint start;
    start = tb_env::cycle;
    forever begin
      csr_read(CSR_STATUS, status);
      if (status[0]) break;
      if (tb_env::cycle - start > 4 * CLEAR_CYCLES) begin
        check(1'b0, "STATUS.CLEAR_DONE not set after reset");
        break;
      end
      repeat (64) @(posedge clk);
    end
  endtask

  task automatic check_build_registers();
    csr_expect(CSR_ID, '1, BLOCK_ID, "ID");
    csr_expect(
        CSR_BUILD0, 32'h0300_1f1f, {
        6'd0, 2'(layout_code()), 3'd0, 5'(BUCKET_STAGES), 3'd0, 5'(NODE_STAGES), 4'd0, 4'(NUM_TREES)
        }, "BUILD0");
    csr_expect(CSR_BUILD1, 32'h00ff_03ff, {8'd0, 8'(LATENCY), 6'd0, 10'(OVF_ENTRIES)}, "BUILD1");
    csr_expect(CSR_BUILD2, '1, {16'(FIFO_DEPTH), 16'(BUCKETS)}, "BUILD2");
  endtask

  task automatic set_fail_action(bit [63:0] rec);
    csr_write(CSR_FAIL_ACTION_LO, rec[31:0]);
    csr_write(CSR_FAIL_ACTION_HI, rec[63:32]);
    model.fail_action = rec;
  endtask

  task automatic set_fail_counter(int index);
    csr_write(CSR_FAIL_COUNTER, index);
    model.fail_counter = index;
  endtask

  task automatic set_default_action(int index);
    csr_write(CSR_DEFAULT_ACTION, index);
    model.default_action = index;
  endtask

  // Error results count apart from every action index the tests use
  task automatic start_up();
    apply_reset();
    wait_clear_done();
    ring_init();
    set_fail_action(64'hfa11_c105_ed00_0bad);
    set_fail_counter(ACTION_COUNT - 2);
  endtask

  // ---------------------------------------------------------------------------
  // Tables and keys
  // ---------------------------------------------------------------------------
  function automatic string case_path(string name, string kind);
    return {case_dir, "/", name, ".", kind};
  endfunction

  // Rules of the next epoch and the descriptors that build them
  task automatic load_case(string dir, string name, ref tb_rule rules[$]);
    tb_desc descs[$];
    rules.delete();
    check(tb_text::read_rules({dir, "/", name, ".rules"}, rules), {"rule file of ", name});
    model.set_rules(rules);
    check(tb_text::read_descs({dir, "/", name, ".desc"}, descs), {"descriptor file of ", name});
    ring_submit_list(descs);
    ring_wait_idle();
  endtask

  task automatic read_case_keys(string dir, string name, ref key_item_t keys[$]);
    check(tb_text::read_keys({dir, "/", name, ".keys"}, model.prof_offset, model.prof_width, keys),
          {"key file of ", name});
  endtask

  function automatic key_item_t random_key(tb_rule rules[$], int profile, bit biased);
    key_item_t item;
    field_t fields[MAX_FIELDS];
    big_t junk;
    for (int b = 0; b < HDR_BITS; b += 32) junk[b+:32] = $urandom;
    if (biased && rules.size() > 0) begin
      tb_rule rule;
      rule = rules[$urandom_range(rules.size()-1)];
      for (int f = 0; f < MAX_FIELDS; f++)
      fields[f] = (f < NUM_FIELDS) ? rule.random_inside(f) : '0;
    end else begin
      for (int f = 0; f < MAX_FIELDS; f++) begin
        for (int b = 0; b < 128; b += 32) fields[f][b+:32] = $urandom;
        fields[f] &= width_mask(f < NUM_FIELDS ? field_width(f) : 0);
      end
    end
    item.hdr = junk;
    for (int f = 0; f < NUM_FIELDS; f++)
    for (int b = 0; b < model.prof_width[profile][f] && b < field_width(f); b++)
    if (model.prof_offset[profile][f] + b < HDR_BITS)
      item.hdr[model.prof_offset[profile][f]+b] = fields[f][b];
    item.tuser = '0;
    item.tuser[2:0] = profile[2:0];
    item.tuser[18:3] = 16'($urandom_range(1518, 64));
    item.expect_rule = -2;
    item.gap = 0;
    return item;
  endfunction

  task automatic push_random_keys(tb_rule rules[$], int count, int biased_pct = 50,
                                  bit all_profiles = 1'b0);
    for (int i = 0; i < count; i++)
      u_parser.push(random_key(
                    rules,
                    all_profiles ? $urandom_range(
                        NUM_PROFILE_REGS - 1
                    ) : 0,
                    $urandom_range(
                        99) < biased_pct
                    ));
  endtask

  task automatic push_keys(key_item_t keys[$]);
    foreach (keys[i]) u_parser.push(keys[i]);
  endtask

  // Waits until every key pushed has its result
  task automatic wait_drain(input longint timeout = 0);
    longint start;
    longint limit;
    start = tb_env::cycle;
    limit = timeout > 0 ? timeout : 100000 + 8 * (u_parser.pending() + sb.pending.size());
    while (u_parser.pending() > 0 || sb.pending.size() > 0) begin
      @(posedge clk);
      if (tb_env::cycle - start > limit) begin
        check(1'b0, $sformatf(
              "%0d keys queued and %0d results missing after %0d cycles",
              u_parser.pending(),
              sb.pending.size(),
              limit
              ));
        return;
      end
    end
    repeat (LATENCY + 8) @(posedge clk);
  endtask

  // Random rules with unique ids
  function automatic tb_rule random_rule(int id, int act_index);
    tb_rule rule;
    rule = new();
    rule.id = id;
    rule.prio = $urandom_range(40);
    rule.act_index = act_index;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      int width;
      int kind;
      width = field_width(f);
      kind  = $urandom_range(3);
      if (kind == 0) continue;
      for (int b = 0; b < 128; b += 32) rule.op_a[f][b+:32] = $urandom;
      rule.op_a[f] &= width_mask(width);
      case (FIELD_MATCH[f])
        MATCH_PREFIX: rule.op_b[f] = field_t'($urandom_range(width, width > 8 ? width / 4 : 1));
        MATCH_RANGE: begin
          field_t span;
          span = field_t'($urandom_range(4000));
          rule.op_a[f] = rule.op_a[f] & width_mask(width - 1);
          rule.op_b[f] = (kind == 1) ? rule.op_a[f] : (rule.op_a[f] + span) & width_mask(width);
          if (rule.op_b[f] < rule.op_a[f]) rule.op_b[f] = width_mask(width);
        end
        default: rule.op_b[f] = (kind == 1) ? width_mask(width) : width_mask(width / 2);
      endcase
    end
    return rule;
  endfunction

  // A forest whose roots are leaves: tree t holds up to BUCKET_STAGES rules
  // in bucket "region" of its own, visible in generation gen
  function automatic void flat_forest(int region, bit gen, int rule_count, int act_base,
                                      int id_base, ref tb_rule rules[$], ref tb_desc descs[$]);
    int per_tree[MAX_TREES_TB];
    rules.delete();
    descs.delete();
    for (int a = 0; a < 8; a++) begin
      tb_desc act;
      act = new();
      act.opcode = OPC_ACT_WR;
      act.index = act_base + a;
      act.write_a = 1'b1;
      act.act_rec = {$urandom, $urandom};
      descs.push_back(act);
    end
    for (int t = 0; t < NUM_TREES; t++) per_tree[t] = 0;
    for (int r = 0; r < rule_count && r < NUM_TREES * BUCKET_STAGES; r++) begin
      int tree;
      do tree = $urandom_range(NUM_TREES - 1); while (per_tree[tree] >= BUCKET_STAGES);
      per_tree[tree]++;
    end
    for (int t = 0; t < NUM_TREES; t++) begin
      tb_desc root;
      int vis;
      vis = 0;
      for (int s = 0; s < BUCKET_STAGES; s++) begin
        tb_desc slot;
        slot = new();
        slot.opcode = OPC_RULE_WR;
        slot.tree = t;
        slot.stage = s;
        slot.index = region;
        slot.write_a = 1'b1;
        slot.gen = gen;
        if (s < per_tree[t]) begin
          slot.rule = random_rule(id_base + rules.size() * 7 + $urandom_range(6),
                                  act_base + $urandom_range(7));
          rules.push_back(slot.rule);
          vis |= 1 << s;
        end else begin
          slot.rule = new();
          slot.rule.valid = 1'b0;
        end
        if (s == BUCKET_STAGES - 1) begin
          slot.write_b = 1'b1;
          slot.vis = vis;
        end
        descs.push_back(slot);
      end
      begin
        tb_desc leaf;
        leaf = new();
        leaf.opcode = OPC_LEAF_WR;
        leaf.tree = t;
        leaf.index = region;
        leaf.bucket = region;
        leaf.slot_mask = (1 << BUCKET_STAGES) - 1;
        leaf.write_a = 1'b1;
        descs.push_back(leaf);
      end
      root = new();
      root.opcode = OPC_ROOT_WR;
      root.tree = t;
      root.gen = gen;
      root.write_b = 1'b1;
      root.root_valid = per_tree[t] > 0;
      root.root_is_leaf = 1'b1;
      root.root_index = region;
      descs.push_back(root);
    end
  endfunction

  // Tests that send no keys pass on checks of their own. Every other test
  // must compare results, so a lookup test that saw none fails.
  function automatic bit lookup_test(string name);
    case (name)
      "csr_first_cycle", "host_ring_wrap", "host_readback", "host_opcodes", "host_fetch_error",
          "host_doorbell_during_fetch", "host_cpl_full", "host_reset_first_cycle":
      return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  // Counter sums equal hits: a CTR_RD of every counter the test reached,
  // checked against the model like any other read
  bit counter_sums_on = 1'b1;

  task automatic counter_sums();
    bit [31:0] status;
    int indices[$];
    longint packets;
    ctr_pair_t sum;
    foreach (model.counters.used[i]) indices.push_back(i);
    check(indices.size() > 0, "no lookup reached a counter");
    csr_read(CSR_STATUS, status);
    check(!status[1], $sformatf("ring halted (STATUS %h) before the counter sums", status));
    if (status[1]) return;
    foreach (indices[i]) begin
      tb_desc read;
      read = new();
      read.opcode = OPC_CTR_RD;
      read.index = indices[i];
      ring_submit(read);
    end
    ring_wait_idle();
    sb.settle_reads();
    check(model.counters.open.size() == 0, $sformatf("%0d counter reads not settled",
                                                     model.counters.open.size()));
    packets = 0;
    foreach (indices[i]) begin
      bit definite;
      definite = model.counters.total(indices[i], sum);
      check(definite, $sformatf("counter %0d has no definite total after the reads", indices[i]));
      packets += longint'(sum.packets);
      if (definite && sum.packets != 0) sb.counter_sum_checks++;
    end
    $display("counter sums: %0d counters read, %0d packets, %0d hits in the model", indices.size(),
             packets, model.counters.hits);
  endtask

  task automatic finish_test();
    bit passed;
    bit lookups;
    wait_drain();
    if (ring_generation > 0 && rst_n) ring_wait_idle(200000);
    lookups = lookup_test(selected);
    if (lookups) begin
      check(sb.result_checks > 0, "a lookup test compared no result");
      if (counter_sums_on && ring_generation > 0 && rst_n) counter_sums();
    end
    // The cover points sample the scoreboard's counts at a clock edge
    repeat (2) @(posedge clk);
    passed = sb.errors == 0 && tb_env::protocol_errors == 0 && tb_text::errors == 0 &&
        sb.checks > startup_checks && (!lookups || sb.result_checks > 0);
    if (passed) begin
      $display("TEST %s PASSED checks=%0d results=%0d", test_name,
               sb.checks + tb_env::protocol_checks, sb.result_checks);
      $finish;
    end else begin
      $display("TEST %s FAILED checks=%0d results=%0d errors=%0d protocol_errors=%0d reader_errors=%0d%s",
               test_name, sb.checks + tb_env::protocol_checks, sb.result_checks, sb.errors,
               tb_env::protocol_errors, tb_text::errors, sb.checks <= startup_checks ?
               " (no checks)" : (lookups && sb.result_checks == 0) ? " (no results compared)" : "");
      $fatal(1, "test failed");
    end
  endtask

  `include "cla_tests_top.sv"
  `include "cla_tests_host.sv"
  `include "cla_tests_ctr.sv"
  `include "cla_tests_ovf.sv"
  `include "cla_tests_ecc.sv"
  `include "cla_tests_scrub.sv"
  `include "cla_tests_param.sv"
  `include "cla_tests_full.sv"
  `include "cla_tests_soak.sv"
  `include "cla_tests_gaps.sv"
  `include "cla_tests_rules.sv"
  `include "cla_tests_sweep.sv"

  // ---------------------------------------------------------------------------
  // Dispatcher
  // ---------------------------------------------------------------------------
  // A list entry named <test>_seed<n> runs <test> on another seed
  function automatic string base_name(string name);
    for (int i = name.len() - 1; i > 0; i--) begin
      if (name.getc(i) >= "0" && name.getc(i) <= "9") continue;
      if (i >= 5 && i < name.len() - 1 && name.substr(i - 4, i) == "_seed")
        return name.substr(0, i - 5);
      break;
    end
    return name;
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "four_rule";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) case_dir = "dv/tests/cases";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("SHOW_ERRORS=%d", sb.max_errors_shown)) sb.max_errors_shown = 20;
    void'($urandom(seed));
    $display("cla_tb: test %s seed %0d layout %s trees %0d levels %0d stages %0d latency %0d",
             test_name, seed, LAYOUT_NAME, NUM_TREES, NODE_STAGES, BUCKET_STAGES, LATENCY);
    check(slot_prio_offset() == spec_slot_prio_offset(), $sformatf(
          "slot layout: prio at %0d, the specification says %0d",
          slot_prio_offset(),
          spec_slot_prio_offset()
          ));
    startup_checks = sb.checks;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    selected = base_name(test_name);
    if (!top_test_known(selected) && !host_test_known(selected) && !ctr_test_known(selected) &&
        !ovf_test_known(selected) && !param_test_known(selected) && !scrub_test_known(selected) &&
        !ecc_test_known(selected) && !full_test_known(selected) &&
        !soak_test_known(selected) && !gaps_test_known(selected) &&
        !rules_test_known(selected) && !sweep_test_known(selected)) begin
      $display("TEST %s FAILED unknown test name", test_name);
      $fatal(1, "unknown test");
    end
    started = 1'b1;
  end

endmodule
