// Keeps include/cla_regs.h in step with the RTL package and cla_csr, and
// checks the error log arbitration and the per-table counts. The test
// regs_event_counts runs the event counts at a narrow width instead, and
// regs_strobes the write strobes and the ring-state rules of CMD_CONS and
// CPL_PROD.
`timescale 1ns / 1ps

module cla_regs_tb #(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned OVF_ENTRIES   = 256
);
  import cla_pkg::*;
  import cla_layout_pkg::*;

  import "DPI-C" function longint unsigned regs_value(
    input string name,
    output int found
  );
  import "DPI-C" function longint unsigned regs_desc_header(
    input int opcode,
    input int tree,
    input int gen,
    input int write_a,
    input int write_b,
    input int table_code,
    input int stage,
    input int index
  );
  import "DPI-C" function int regs_ring_next(
    input int index,
    input int size
  );

  localparam int unsigned PROFILE_CODE = LAYOUT_NAME == "min" ? 0 : LAYOUT_NAME == "ipv4" ? 1 : 2;

  // The header gives the depths of the specification (4K nodes per tree, 8K
  // leaves, 48K slots and 8K actions). A build that shrinks them with the
  // depth defines is compared with those figures instead of its own, while
  // its BUILD2 must report the buckets of its own slot count.
`ifdef CLA_NODES_PER_TREE
  localparam int unsigned HEADER_NODES = 4096;
`else
  localparam int unsigned HEADER_NODES = NODES_PER_TREE;
`endif
`ifdef CLA_LEAVES_PER_TREE
  localparam int unsigned HEADER_LEAVES = 8192;
`else
  localparam int unsigned HEADER_LEAVES = LEAVES_PER_TREE;
`endif
`ifdef CLA_RULE_SLOTS
  localparam int unsigned HEADER_SLOTS = 49152;
  localparam int unsigned BUILD_SLOTS = `CLA_RULE_SLOTS;
`else
  localparam int unsigned HEADER_SLOTS = RULE_SLOTS;
  localparam int unsigned BUILD_SLOTS = 49152;
`endif
`ifdef CLA_ACTIONS
  localparam int unsigned HEADER_ACTIONS = 8192;
`else
  localparam int unsigned HEADER_ACTIONS = ACTIONS;
`endif

  logic clk;
  logic rst_n;
  int unsigned checks;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Register port
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [11:0] awaddr, araddr;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;
  logic irq;

  // Engine side
  logic ring_en, resume, inject_clear, halted;
  logic [63:0] cmd_base, cpl_base;
  logic [15:0] cmd_size, cmd_prod, cmd_cons, cpl_size, cpl_prod, cpl_cons, upd_share;
  logic [1:0] ecc_inject;
  profile_t [NUM_PROFILES-1:0] profile;
  logic [ACTION_IDX_W-1:0] default_action, fail_counter;
  logic [ACTION_W-1:0] fail_action;

  // Log and event sources
  logic log_upd_valid, log_res_valid, log_scrub_valid;
  log_entry_t log_upd, log_res, log_scrub;
  ecc_event_t event_lookup, event_read, event_scrub;
  logic scrub_enable;
  logic [15:0] scrub_interval;
  logic scrub_pass;
  logic [31:0] scrub_position;

  // Lookup and readback ECC pulses
  logic stat_corr, stat_uncorr, read_corr, read_uncorr;

  cla_csr #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES),
      .PROFILE_CODE (PROFILE_CODE)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_csr_awvalid    (awvalid),
      .o_csr_awready    (awready),
      .i_csr_awaddr     (awaddr),
      .i_csr_wvalid     (wvalid),
      .o_csr_wready     (wready),
      .i_csr_wdata      (wdata),
      .i_csr_wstrb      (wstrb),
      .o_csr_bvalid     (bvalid),
      .i_csr_bready     (bready),
      .o_csr_bresp      (bresp),
      .i_csr_arvalid    (arvalid),
      .o_csr_arready    (arready),
      .i_csr_araddr     (araddr),
      .o_csr_rvalid     (rvalid),
      .i_csr_rready     (rready),
      .o_csr_rdata      (rdata),
      .o_csr_rresp      (rresp),
      .o_irq            (irq),
      .o_profile        (profile),
      .o_default_action (default_action),
      .o_fail_action    (fail_action),
      .o_fail_counter   (fail_counter),
      .o_upd_share      (upd_share),
      .i_clear_done     (1'b0),
      .i_gen            (1'b0),
      .i_live0          (16'h0),
      .i_live1          (16'h0),
      .i_stat_lookup    (1'b0),
      .i_stat_hit       (1'b0),
      .i_stat_miss      (1'b0),
      .i_stat_corr      (stat_corr),
      .i_stat_uncorr    (stat_uncorr),
      .i_log_res_valid  (log_res_valid),
      .i_log_res        (log_res),
      .i_event_lookup   (event_lookup),
      .o_scrub_enable   (scrub_enable),
      .o_scrub_interval (scrub_interval),
      .i_scrub_pass     (scrub_pass),
      .i_scrub_position (scrub_position),
      .i_log_scrub_valid(log_scrub_valid),
      .i_log_scrub      (log_scrub),
      .i_event_scrub    (event_scrub),
      .o_ring_en        (ring_en),
      .o_resume         (resume),
      .o_cmd_base       (cmd_base),
      .o_cmd_size       (cmd_size),
      .o_cmd_prod       (cmd_prod),
      .o_cmd_cons       (cmd_cons),
      .o_cpl_base       (cpl_base),
      .o_cpl_size       (cpl_size),
      .o_cpl_prod       (cpl_prod),
      .o_cpl_cons       (cpl_cons),
      .o_ecc_inject     (ecc_inject),
      .i_inject_clear   (1'b0),
      .i_cmd_cons_inc   (1'b0),
      .i_cpl_prod_inc   (1'b0),
      .i_halt           (1'b0),
      .i_halted         (halted),
      .i_halt_code      (8'h0),
      .i_busy           (1'b0),
      .i_saved_cpl      ('0),
      .i_read_corr      (read_corr),
      .i_read_uncorr    (read_uncorr),
      .i_log_upd_valid  (log_upd_valid),
      .i_log_upd        (log_upd),
      .i_event_read     (event_read)
  );

  // Event counts at a narrow width
  logic events_start;
  logic events_done;
  int unsigned events_checks;
  int unsigned events_errors;

  cla_regs_events #(
      .COUNT_W(8)
  ) u_events (
      .i_clk   (clk),
      .i_start (events_start),
      .o_done  (events_done),
      .o_checks(events_checks),
      .o_errors(events_errors)
  );

  // Registers whose reset value is zero
  string reset_zero[] = '{
      "CLA_CTRL",
      "CLA_STATUS",
      "CLA_INT_STATUS",
      "CLA_INT_ENABLE",
      "CLA_CMD_BASE_LO",
      "CLA_CMD_BASE_HI",
      "CLA_CMD_SIZE",
      "CLA_CMD_PROD",
      "CLA_CMD_CONS",
      "CLA_CPL_BASE_LO",
      "CLA_CPL_BASE_HI",
      "CLA_CPL_SIZE",
      "CLA_CPL_PROD",
      "CLA_CPL_CONS",
      "CLA_DEFAULT_ACTION",
      "CLA_FAIL_ACTION_LO",
      "CLA_FAIL_ACTION_HI",
      "CLA_FAIL_COUNTER",
      "CLA_ECC_INJECT",
      "CLA_GEN",
      "CLA_LIVE0",
      "CLA_LIVE1",
      "CLA_ERR_LOG_STATUS",
      "CLA_ERR_LOG_LO",
      "CLA_ERR_LOG_HI",
      "CLA_ECC_CORR_CNT",
      "CLA_ECC_UNCORR_CNT",
      "CLA_LOOKUP_CNT_LO",
      "CLA_LOOKUP_CNT_HI",
      "CLA_HIT_CNT_LO",
      "CLA_HIT_CNT_HI",
      "CLA_MISS_CNT_LO",
      "CLA_MISS_CNT_HI",
      "CLA_SCRUB_CTRL",
      "CLA_SCRUB_PASS",
      "CLA_SCRUB_POS",
      "CLA_ECC_CORR_T0",
      "CLA_ECC_UNCORR_T0",
      "CLA_ECC_CORR_T8",
      "CLA_ECC_UNCORR_T8"
  };

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic longint unsigned header(input string name);
    int found;
    longint unsigned value;
    value = regs_value(name, found);
    if (found == 0) begin
      errors++;
      $error("header has no %s", name);
    end
    return value;
  endfunction

  task automatic expect_header(input string name, input longint unsigned value);
    longint unsigned got;
    got = header(name);
    check(got == value, $sformatf("%s is 0x%0h in the header, 0x%0h in the RTL", name, got, value));
  endtask

  // Field position of a packed layout: lowest set bit and width of the ones
  task automatic expect_field(input string name, input logic [127:0] ones);
    int lsb;
    int width;
    longint unsigned mask;
    lsb   = -1;
    width = 0;
    for (int b = 127; b >= 0; b--) begin
      if (ones[b]) begin
        lsb = b;
        width++;
      end
    end
    mask = width >= 64 ? '1 : (longint'(1) << width) - 1;
    expect_header({name, "_SHIFT"}, longint'(lsb));
    expect_header({name, "_MASK"}, mask);
  endtask

  // AXI4-Lite
  task automatic csr_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe, output logic [1:0] resp);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strobe;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic csr_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(posedge clk);
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_read(input string name, input logic [31:0] value);
    logic [31:0] data;
    logic [ 1:0] resp;
    csr_read(12'(header(name)), data, resp);
    check(resp == 2'b00 && data == value, $sformatf(
          "%s reads 0x%08h resp %0d, expected 0x%08h", name, data, resp, value));
  endtask

  task automatic write_reg(input string name, input logic [31:0] value);
    logic [1:0] resp;
    csr_write(12'(header(name)), value, 4'hF, resp);
    check(resp == 2'b00, $sformatf("write of %s answered %0d", name, resp));
  endtask

  // Build values from the specification's formulas
  function automatic int unsigned spec_latency();
    return 3 * NODE_STAGES + BUCKET_STAGES + 20;
  endfunction

  function automatic int unsigned spec_fifo_depth();
    int unsigned depth;
    depth = 1;
    while (depth < spec_latency() + 4) depth *= 2;
    return depth;
  endfunction

  task automatic check_package();
    desc_hdr_t hdr;
    cpl_t cpl;
    log_entry_t entry;

    expect_header("CLA_OP_NOP", OP_NOP);
    expect_header("CLA_OP_NODE_WR", OP_NODE_WR);
    expect_header("CLA_OP_LEAF_WR", OP_LEAF_WR);
    expect_header("CLA_OP_RULE_WR", OP_RULE_WR);
    expect_header("CLA_OP_ROOT_WR", OP_ROOT_WR);
    expect_header("CLA_OP_OVF_WR", OP_OVF_WR);
    expect_header("CLA_OP_ACT_WR", OP_ACT_WR);
    expect_header("CLA_OP_COMMIT", OP_COMMIT);
    expect_header("CLA_OP_CTR_RD", OP_CTR_RD);
    expect_header("CLA_OP_TBL_RD", OP_TBL_RD);
    expect_header("CLA_TBL_NODE", TBL_NODE);
    expect_header("CLA_TBL_BASE", TBL_BASE);
    expect_header("CLA_TBL_LEAF", TBL_LEAF);
    expect_header("CLA_TBL_ROOT", TBL_ROOT);
    expect_header("CLA_TBL_SLOT", TBL_SLOT);
    expect_header("CLA_TBL_VIS", TBL_VIS);
    expect_header("CLA_TBL_ACTION", TBL_ACTION);
    expect_header("CLA_TBL_OVF", TBL_OVF);
    expect_header("CLA_TBL_COUNTER", TBL_COUNTER);
    expect_header("CLA_ST_OK", ST_OK);
    expect_header("CLA_ST_OPCODE", ST_OPCODE);
    expect_header("CLA_ST_RANGE", ST_RANGE);
    expect_header("CLA_ST_LIVE_GEN", ST_LIVE_GEN);
    expect_header("CLA_ST_NOT_BUILT", ST_NOT_BUILT);
    expect_header("CLA_LOG_DESC_OPCODE", LOG_DESC_OPCODE);
    expect_header("CLA_LOG_DESC_RANGE", LOG_DESC_RANGE);
    expect_header("CLA_LOG_DESC_LIVE_GEN", LOG_DESC_LIVE_GEN);
    expect_header("CLA_LOG_FETCH_AXI", LOG_FETCH_AXI);
    expect_header("CLA_LOG_CPL_AXI", LOG_CPL_AXI);
    expect_header("CLA_LOG_RDBK_AXI", LOG_RDBK_AXI);
    expect_header("CLA_LOG_LOOKUP_ECC", LOG_LOOKUP_ECC);
    expect_header("CLA_LOG_LOOKUP_BAD", LOG_LOOKUP_BAD);
    expect_header("CLA_LOG_ACTION_ECC", LOG_ACTION_ECC);
    expect_header("CLA_LOG_LOOKUP_CORR", LOG_LOOKUP_CORR);
    expect_header("CLA_LOG_COUNTER_ECC", LOG_COUNTER_ECC);
    expect_header("CLA_LOG_READ_ECC", LOG_READ_ECC);
    expect_header("CLA_LOG_READ_CORR", LOG_READ_CORR);
    expect_header("CLA_LOG_SCRUB_CORR", LOG_SCRUB_CORR);
    expect_header("CLA_LOG_SCRUB_ECC", LOG_SCRUB_ECC);
    expect_header("CLA_NUM_TABLES", NUM_TABLES);
    expect_header("CLA_CTR_COPY_A", CTR_COPY_A);
    expect_header("CLA_CTR_COPY_B", CTR_COPY_B);
    expect_header("CLA_NODES_PER_TREE", HEADER_NODES);
    expect_header("CLA_LEAVES_PER_TREE", HEADER_LEAVES);
    expect_header("CLA_RULE_SLOTS", HEADER_SLOTS);
    expect_header("CLA_ACTIONS", HEADER_ACTIONS);
    expect_header("CLA_DESC_BYTES", DESC_BYTES);
    expect_header("CLA_CPL_BYTES", CPL_BYTES);
    expect_header("CLA_RDBK_BYTES", RDBK_BYTES);
    expect_header("CLA_NUM_PROFILES", NUM_PROFILES);
    expect_header("CLA_PROFILE_FIELDS", MAX_FIELDS);

    // Descriptor header
    hdr = '0;
    hdr.opcode = opcode_e'('1);
    expect_field("CLA_DESC_OPCODE", 128'(hdr));
    hdr = '0;
    hdr.tree = '1;
    expect_field("CLA_DESC_TREE", 128'(hdr));
    hdr = '0;
    hdr.gen = '1;
    expect_field("CLA_DESC_GEN", 128'(hdr));
    hdr = '0;
    hdr.write_a = '1;
    expect_field("CLA_DESC_WRITE_A", 128'(hdr));
    hdr = '0;
    hdr.write_b = '1;
    expect_field("CLA_DESC_WRITE_B", 128'(hdr));
    hdr = '0;
    hdr.clear = '1;
    expect_field("CLA_DESC_CLEAR", 128'(hdr));
    hdr = '0;
    hdr.table_sel = table_e'('1);
    expect_field("CLA_DESC_TABLE", 128'(hdr));
    hdr = '0;
    hdr.stage = '1;
    expect_field("CLA_DESC_STAGE", 128'(hdr));
    hdr = '0;
    hdr.index = '1;
    expect_field("CLA_DESC_INDEX", 128'(hdr));
    hdr = '0;
    hdr.rdbk_addr = '1;
    check(128'(hdr) == {64'hFFFF_FFFF_FFFF_FFFF, 64'h0} && header("CLA_DESC_RDBK_ADDR_OFF") == 8,
          "readback address is not bytes 8 to 15 of the descriptor");
    expect_header("CLA_DESC_DATA_A_OFF", 16);
    expect_header("CLA_DESC_DATA_A_BYTES", DATA_A_W / 8);
    expect_header("CLA_DESC_DATA_B_OFF", 16 + DATA_A_W / 8);
    expect_header("CLA_DESC_DATA_B_BYTES", DATA_B_W / 8);

    // Header helper against the packed type
    hdr = '0;
    hdr.opcode = OP_RULE_WR;
    hdr.tree = 3'd5;
    hdr.gen = 1'b1;
    hdr.write_a = 1'b1;
    hdr.write_b = 1'b0;
    hdr.table_sel = TBL_VIS;
    hdr.stage = 5'd17;
    hdr.index = 16'hBEEF;
    check(regs_desc_header(OP_RULE_WR, 5, 1, 1, 0, TBL_VIS, 17, 'hBEEF) == 64'(128'(hdr)),
          "cla_desc_header packs differently from desc_hdr_t");
    check(regs_ring_next(6, 7) == 0 && regs_ring_next(5, 7) == 6, "cla_ring_next does not wrap");

    // Completion
    cpl = '0;
    cpl.desc_index = '1;
    expect_field("CLA_CPL_DESC_INDEX", 128'(cpl));
    cpl = '0;
    cpl.opcode = opcode_e'('1);
    expect_field("CLA_CPL_OPCODE", 128'(cpl));
    cpl = '0;
    cpl.status = status_e'('1);
    expect_field("CLA_CPL_STATUS", 128'(cpl));
    cpl = '0;
    cpl.ecc_corrected = '1;
    expect_field("CLA_CPL_ECC_CORR", 128'(cpl));
    cpl = '0;
    cpl.ecc_uncorrectable = '1;
    expect_field("CLA_CPL_ECC_UNCORR", 128'(cpl));
    cpl = '0;
    cpl.packets = '1;
    check(128'(cpl) == ((128'(1) << header("CLA_CPL_PACKETS_BITS")) - 1) << header(
          "CLA_CPL_PACKETS_LSB"), "completion packet field differs");
    cpl = '0;
    cpl.bytes = '1;
    check(128'(cpl) == ((128'(1) << header("CLA_CPL_BYTES_BITS")) - 1) << header("CLA_CPL_BYTES_LSB"
          ), "completion byte field differs");

    // Error log entry
    entry = '0;
    entry.code = log_code_e'('1);
    expect_field("CLA_LOG_CODE", 128'(entry));
    entry = '0;
    entry.tree = '1;
    expect_field("CLA_LOG_TREE", 128'(entry));
    entry = '0;
    entry.table_sel = table_e'('1);
    expect_field("CLA_LOG_TABLE", 128'(entry));
    entry = '0;
    entry.stage = '1;
    expect_field("CLA_LOG_STAGE", 128'(entry));
    entry = '0;
    entry.index = '1;
    expect_field("CLA_LOG_INDEX", 128'(entry));
    entry = '0;
    entry.desc_index = '1;
    expect_field("CLA_LOG_DESC_INDEX", 128'(entry));
    entry = '0;
    entry.gen = '1;
    expect_field("CLA_LOG_GEN", 128'(entry));
    entry = '0;
    entry.syndrome = '1;
    expect_field("CLA_LOG_SYNDROME", 128'(entry));
  endtask

  task automatic check_registers();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] build0;
    logic [31:0] build1;
    logic [31:0] build2;

    expect_header("CLA_ID_VALUE", 32'h434C_4131);
    expect_read("CLA_ID", 32'(header("CLA_ID_VALUE")));

    // Build registers through the header's fields
    csr_read(12'(header("CLA_BUILD0")), build0, resp);
    csr_read(12'(header("CLA_BUILD1")), build1, resp);
    csr_read(12'(header("CLA_BUILD2")), build2, resp);
    check((build0 >> header("CLA_BUILD0_NUM_TREES_SHIFT") & header("CLA_BUILD0_NUM_TREES_MASK"
          )) == NUM_TREES, "BUILD0 NUM_TREES");
    check((build0 >> header("CLA_BUILD0_NODE_STAGES_SHIFT") & header("CLA_BUILD0_NODE_STAGES_MASK"
          )) == NODE_STAGES, "BUILD0 NODE_STAGES");
    check((build0 >> header("CLA_BUILD0_BUCKET_STAGES_SHIFT") & header(
          "CLA_BUILD0_BUCKET_STAGES_MASK")) == BUCKET_STAGES, "BUILD0 BUCKET_STAGES");
    check((build0 >> header("CLA_BUILD0_PROFILE_SHIFT") & header("CLA_BUILD0_PROFILE_MASK"
          )) == PROFILE_CODE, "BUILD0 profile");
    check((build1 >> header("CLA_BUILD1_OVF_ENTRIES_SHIFT") & header("CLA_BUILD1_OVF_ENTRIES_MASK"
          )) == OVF_ENTRIES, "BUILD1 OVF_ENTRIES");
    check((build1 >> header("CLA_BUILD1_LATENCY_SHIFT") & header("CLA_BUILD1_LATENCY_MASK"
          )) == spec_latency(), $sformatf("BUILD1 LATENCY 0x%08h", build1));
    check((build2 >> header("CLA_BUILD2_BUCKETS_SHIFT") & header("CLA_BUILD2_BUCKETS_MASK"
          )) == BUILD_SLOTS / (NUM_TREES * BUCKET_STAGES), "BUILD2 BUCKETS");
    check((build2 >> header("CLA_BUILD2_FIFO_DEPTH_SHIFT") & header("CLA_BUILD2_FIFO_DEPTH_MASK"
          )) == spec_fifo_depth(), "BUILD2 FIFO depth");

    // Reset values
    foreach (reset_zero[i]) expect_read(reset_zero[i], 32'h0);
    expect_read("CLA_UPD_SHARE", 32'(header("CLA_UPD_SHARE_RESET")));
    for (int p = 0; p < NUM_PROFILES; p++) begin
      for (int f = 0; f < MAX_FIELDS; f++) begin
        int unsigned offset;
        int unsigned width;
        offset = 0;
        for (int g = 0; g < f; g++) offset += FIELD_W[g];
        width = f < NUM_FIELDS ? FIELD_W[f] : 0;
        if (f >= NUM_FIELDS) offset = 0;
        csr_read(12'(header("CLA_PROFILE_0_0") + 32 * p + 4 * f), data, resp);
        check(resp == 0 && (data >> header("CLA_PROFILE_OFFSET_SHIFT") & header(
              "CLA_PROFILE_OFFSET_MASK")) == offset && (data >> header("CLA_PROFILE_WIDTH_SHIFT"
              ) & header("CLA_PROFILE_WIDTH_MASK")) == width, $sformatf(
              "PROFILE[%0d][%0d] reset 0x%08h", p, f, data));
      end
    end
    check(header("CLA_PROFILE_7_7") == header("CLA_PROFILE_0_0") + 7 * 32 + 7 * 4,
          "profile stride");
    check(header("CLA_SAVED_CPL3") == header("CLA_SAVED_CPL0") + 12, "saved completion stride");
    expect_header("CLA_SCRUB_CTRL", 'h0B0);
    expect_header("CLA_SCRUB_PASS", 'h0B4);
    expect_header("CLA_SCRUB_POS", 'h0B8);
    expect_header("CLA_ECC_CORR_T0", 'h100);
    expect_header("CLA_ECC_UNCORR_T0", 'h104);
    expect_header("CLA_ECC_CORR_T8", 'h140);
    expect_header("CLA_ECC_UNCORR_T8", 'h144);
    expect_header("CLA_ERR_LOG_CORR_LIMIT", 8);
    expect_read("CLA_SAVED_CPL0", 32'h0);
    expect_read("CLA_SAVED_CPL3", 32'h0);

    // Header offsets reach the intended registers
    write_reg("CLA_CMD_BASE_LO", 32'h1234_56FF);
    write_reg("CLA_CMD_BASE_HI", 32'hA5A5_0001);
    check(cmd_base == {32'hA5A5_0001, 32'h1234_56FF & 32'(header("CLA_CMD_BASE_LO_MASK"))},
          "CMD_BASE offsets or mask");
    write_reg("CLA_CPL_BASE_LO", 32'h8765_432F);
    write_reg("CLA_CPL_BASE_HI", 32'h0000_0002);
    check(cpl_base == {32'h2, 32'h8765_432F & 32'(header("CLA_CPL_BASE_LO_MASK"))},
          "CPL_BASE offsets or mask");
    write_reg("CLA_CMD_SIZE", 32'd11);
    write_reg("CLA_CMD_PROD", 32'd3);
    write_reg("CLA_CMD_CONS", 32'd2);
    write_reg("CLA_CPL_SIZE", 32'd13);
    write_reg("CLA_CPL_PROD", 32'd5);
    write_reg("CLA_CPL_CONS", 32'd4);
    check(cmd_size == 11 && cmd_prod == 3 && cmd_cons == 2, "command ring offsets");
    check(cpl_size == 13 && cpl_prod == 5 && cpl_cons == 4, "completion ring offsets");
    write_reg("CLA_UPD_SHARE", 32'd9);
    write_reg("CLA_DEFAULT_ACTION", 32'h1ABC);
    write_reg("CLA_FAIL_ACTION_LO", 32'hDEAD_BEEF);
    write_reg("CLA_FAIL_ACTION_HI", 32'h0BAD_F00D);
    write_reg("CLA_FAIL_COUNTER", 32'h0123);
    write_reg("CLA_ECC_INJECT", 32'(header("CLA_ECC_INJECT_DOUBLE")));
    check(upd_share == 9 && default_action == 13'h1ABC && fail_counter == 13'h0123,
          "action register offsets");
    check(fail_action == 64'h0BAD_F00D_DEAD_BEEF, "fail action offsets");
    check(ecc_inject == 2'd2, "ECC_INJECT offset");
    write_reg("CLA_CTRL", 32'(header("CLA_CTRL_RING_EN")));
    check(ring_en, "CTRL.RING_EN bit");
    write_reg("CLA_INT_ENABLE", 32'(header("CLA_INT_ALL")));
    expect_read("CLA_INT_ENABLE", 32'h7F);
    check(header("CLA_INT_LOG") == 32'h40, "INT_STATUS.LOG is bit 6");
    write_reg("CLA_PROFILE_7_7", 32'((45 << header("CLA_PROFILE_WIDTH_SHIFT")) | 301));
    check(profile[7][7].offset == 301 && profile[7][7].width == 45, "profile field positions");

    // Unmapped space
    csr_read(12'h098, data, resp);
    check(resp == 2'b10, "0x098 should answer SLVERR");
    csr_read(12'h3FC, data, resp);
    check(resp == 2'b10, "0x3FC should answer SLVERR");
    csr_read(12'h0BC, data, resp);
    check(resp == 2'b10, "0x0BC should answer SLVERR");
    csr_read(12'h148, data, resp);
    check(resp == 2'b10, "0x148 should answer SLVERR");
    csr_read(12'h0FC, data, resp);
    check(resp == 2'b10, "0x0FC should answer SLVERR");
  endtask


  // ---------------------------------------------------------------------------
  // Error log and per-table counts against a model of the arbitration rules
  // ---------------------------------------------------------------------------
  log_entry_t model_log[$];
  bit model_on;
  bit model_res_held;
  bit model_scrub_held;
  log_entry_t model_res_entry;
  log_entry_t model_scrub_entry;
  bit model_overflow;
  int unsigned model_pushes;
  int unsigned model_corr[NUM_TABLES];
  int unsigned model_uncorr[NUM_TABLES];
  ecc_event_t events[3];

  assign events[0] = event_lookup;
  assign events[1] = event_read;
  assign events[2] = event_scrub;

  function automatic bit corrected_code(input log_code_e code);
    return code inside {LOG_LOOKUP_CORR, LOG_READ_CORR, LOG_SCRUB_CORR};
  endfunction

  // One entry enters per cycle: engine, waiting lookup, new lookup, waiting
  // scrub, new scrub. A corrected entry needs fewer than 8 entries held.
  task automatic model_cycle();
    log_entry_t winner;
    int source;
    int unsigned held;
    held   = model_log.size();
    source = 0;
    winner = '0;
    if (log_upd_valid) begin
      source = 1;
      winner = log_upd;
    end else if (model_res_held) begin
      source = 2;
      winner = model_res_entry;
    end else if (log_res_valid) begin
      source = 3;
      winner = log_res;
    end else if (model_scrub_held) begin
      source = 4;
      winner = model_scrub_entry;
    end else if (log_scrub_valid) begin
      source = 5;
      winner = log_scrub;
    end
    if (source != 0) begin
      if ((corrected_code(winner.code) && held >= 8) || held >= 16) begin
        model_overflow = 1'b1;
      end else begin
        model_log.push_back(winner);
        model_pushes++;
      end
    end
    if (source == 2) model_res_held = 1'b0;
    if (log_res_valid && source != 3) begin
      if (model_res_held) begin
        model_overflow = 1'b1;
      end else begin
        model_res_held  = 1'b1;
        model_res_entry = log_res;
      end
    end
    if (source == 4) model_scrub_held = 1'b0;
    if (log_scrub_valid && source != 5) begin
      if (model_scrub_held) begin
        model_overflow = 1'b1;
      end else begin
        model_scrub_held  = 1'b1;
        model_scrub_entry = log_scrub;
      end
    end
    for (int e = 0; e < 3; e++) begin
      if (events[e].valid && 32'(events[e].table_sel) < NUM_TABLES) begin
        if (events[e].uncorrectable) model_uncorr[events[e].table_sel]++;
        else model_corr[events[e].table_sel]++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && model_on) model_cycle();
  end

  function automatic log_entry_t random_entry(input int kind);
    log_entry_t  entry;
    int unsigned pick;
    entry = {$urandom, $urandom};
    entry.reserved_lo = '0;
    case (kind)
      0: begin
        pick = $urandom_range(0, 4);
        entry.code = pick == 0 ? LOG_DESC_OPCODE : pick == 1 ? LOG_DESC_RANGE :
            pick == 2 ? LOG_FETCH_AXI : pick == 3 ? LOG_READ_ECC : LOG_READ_CORR;
      end
      1: begin
        pick = $urandom_range(0, 4);
        entry.code = pick == 0 ? LOG_LOOKUP_ECC : pick == 1 ? LOG_LOOKUP_BAD :
            pick == 2 ? LOG_ACTION_ECC : pick == 3 ? LOG_LOOKUP_CORR : LOG_COUNTER_ECC;
      end
      default: entry.code = $urandom_range(0, 1) == 0 ? LOG_SCRUB_CORR : LOG_SCRUB_ECC;
    endcase
    return entry;
  endfunction

  function automatic ecc_event_t random_event(input int unsigned percent);
    ecc_event_t event_word;
    event_word.valid = $urandom_range(1, 100) <= percent;
    event_word.uncorrectable = 1'($urandom_range(0, 1));
    event_word.table_sel = table_e'($urandom_range(0, NUM_TABLES - 1));
    return event_word;
  endfunction

  task automatic quiet_sources();
    log_upd_valid   = 1'b0;
    log_res_valid   = 1'b0;
    log_scrub_valid = 1'b0;
    event_lookup    = '0;
    event_read      = '0;
    event_scrub     = '0;
  endtask

  // Drive one cycle of sources from the negative edge
  task automatic offer(input bit upd, input bit res, input bit scrub, input log_code_e res_code,
                       input log_code_e scrub_code);
    @(negedge clk);
    quiet_sources();
    log_upd_valid   = upd;
    log_upd         = random_entry(0);
    log_res_valid   = res;
    log_res         = random_entry(1);
    log_res.code    = res_code;
    log_scrub_valid = scrub;
    log_scrub       = random_entry(2);
    log_scrub.code  = scrub_code;
  endtask

  // Let the last offered cycle and n more reach the model
  task automatic settle(input int unsigned cycles);
    @(posedge clk);
    @(negedge clk);
    quiet_sources();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
  endtask

  // Read the whole log back and compare it, entry by entry, with the model
  task automatic drain_log(input string what);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    logic [ 1:0] resp;
    @(negedge clk);
    quiet_sources();
    repeat (3) @(posedge clk);
    model_on = 1'b0;
    csr_read(12'(header("CLA_ERR_LOG_STATUS")), status, resp);
    check(status[4:0] == 5'(model_log.size()), $sformatf(
          "%s: log holds %0d entries, expected %0d", what, status[4:0], model_log.size()));
    check(status[31] == model_overflow, $sformatf(
          "%s: OVERFLOW %0b, expected %0b", what, status[31], model_overflow));
    while (model_log.size() != 0) begin
      log_entry_t expected;
      expected = model_log.pop_front();
      csr_read(12'(header("CLA_ERR_LOG_LO")), low, resp);
      csr_read(12'(header("CLA_ERR_LOG_HI")), high, resp);
      check({high, low} == 64'(expected), $sformatf(
            "%s: log entry %h, expected %h", what, {high, low}, 64'(expected)));
    end
    csr_read(12'(header("CLA_ERR_LOG_STATUS")), status, resp);
    check(status[4:0] == 0, $sformatf("%s: %0d entries left after the drain", what, status[4:0]));
    write_reg("CLA_ERR_LOG_STATUS", 32'(header("CLA_ERR_LOG_OVERFLOW")));
    model_overflow = 1'b0;
    model_on = 1'b1;
  endtask

  // Directed cases of the log order, the holding registers and the limit
  task automatic check_log_order();
    logic [31:0] data;
    logic [ 1:0] resp;
    model_on = 1'b1;
    write_reg("CLA_INT_STATUS", 32'(header("CLA_INT_ALL")));

    // Three sources in one cycle come out engine, lookup, scrub
    offer(1, 1, 1, LOG_LOOKUP_ECC, LOG_SCRUB_ECC);
    check_three_in_order();
    drain_log("three sources together");
    csr_read(12'(header("CLA_INT_STATUS")), data, resp);
    check((data & 32'(header("CLA_INT_LOG"))) != 0, "INT_STATUS.LOG not set by a new entry");
    write_reg("CLA_INT_STATUS", 32'(header("CLA_INT_LOG")));
    csr_read(12'(header("CLA_INT_STATUS")), data, resp);
    check((data & 32'(header("CLA_INT_LOG"))) == 0, "INT_STATUS.LOG did not clear on a write of 1");

    // A second entry of a source whose holding register is taken is dropped
    offer(1, 1, 1, LOG_LOOKUP_ECC, LOG_SCRUB_ECC);
    offer(1, 1, 1, LOG_LOOKUP_BAD, LOG_SCRUB_CORR);
    settle(2);
    check(model_overflow && model_log.size() == 4, "holding-register case: model disagrees");
    drain_log("holding registers taken");

    // Lookup entries on every cycle keep the scrub entry waiting, not lost
    offer(0, 1, 1, LOG_LOOKUP_ECC, LOG_SCRUB_ECC);
    for (int i = 0; i < 4; i++) offer(0, 1, 0, LOG_LOOKUP_BAD, LOG_SCRUB_ECC);
    drain_log("scrub entry behind lookups");

    // Corrected entries stop at 8 held, the others go on to 16
    for (int i = 0; i < 7; i++) offer(0, 0, 1, LOG_LOOKUP_ECC, LOG_SCRUB_ECC);
    for (int i = 0; i < 3; i++) offer(0, 1, 0, LOG_LOOKUP_CORR, LOG_SCRUB_ECC);
    offer(0, 0, 1, LOG_LOOKUP_ECC, LOG_SCRUB_CORR);
    for (int i = 0; i < 10; i++) begin
      offer(1, 0, 0, LOG_LOOKUP_ECC, LOG_SCRUB_ECC);
      log_upd.code = LOG_DESC_RANGE;
    end
    settle(1);
    check(model_log.size() == 16, $sformatf(
          "limit case: model holds %0d entries, expected 16", model_log.size()));
    drain_log("corrected limit and full log");
    check(model_pushes > 20, "directed log cases pushed too few entries");
  endtask

  // The model's view of the first case, written out by hand
  task automatic check_three_in_order();
    log_entry_t upd;
    log_entry_t res;
    log_entry_t scrub;
    upd   = log_upd;
    res   = log_res;
    scrub = log_scrub;
    settle(2);
    check(
        model_log.size() == 3 && model_log[0] == upd && model_log[1] == res &&
          model_log[2] == scrub,
        "model order of three sources");
  endtask

  task automatic check_log_random(input int unsigned rounds);
    for (int r = 0; r < rounds; r++) begin
      int unsigned percent;
      int unsigned cycles;
      percent = $urandom_range(5, 60);
      cycles  = $urandom_range(5, 40);
      for (int c = 0; c < cycles; c++) begin
        log_entry_t res_entry;
        log_entry_t scrub_entry;
        res_entry   = random_entry(1);
        scrub_entry = random_entry(2);
        offer($urandom_range(1, 100) <= percent / 3, $urandom_range(1, 100) <= percent,
              $urandom_range(1, 100) <= percent, res_entry.code, scrub_entry.code);
        event_lookup = random_event(percent);
        event_read   = random_event(percent);
        event_scrub  = random_event(percent);
        // Now and then all three report one table
        if ($urandom_range(0, 3) == 0) begin
          event_read.table_sel  = event_lookup.table_sel;
          event_scrub.table_sel = event_lookup.table_sel;
          event_lookup.valid    = 1'b1;
          event_read.valid      = 1'b1;
          event_scrub.valid     = 1'b1;
        end
      end
      drain_log($sformatf("random round %0d", r));
    end
  endtask

  task automatic check_table_counts();
    logic [31:0] data;
    logic [ 1:0] resp;
    model_on = 1'b0;
    for (int k = 0; k < NUM_TABLES; k++) begin
      csr_read(12'('h100 + 8 * k), data, resp);
      check(resp == 0 && data == model_corr[k], $sformatf(
            "ECC_CORR_T[%0d] reads %0d, expected %0d", k, data, model_corr[k]));
      csr_read(12'('h104 + 8 * k), data, resp);
      check(resp == 0 && data == model_uncorr[k], $sformatf(
            "ECC_UNCORR_T[%0d] reads %0d, expected %0d", k, data, model_uncorr[k]));
    end
    check(model_corr[0] + model_uncorr[8] > 0, "random rounds raised no events");

    // Three events on one table in one cycle count three
    write_reg("CLA_ECC_CORR_T8", 32'h0);
    write_reg("CLA_ECC_UNCORR_T8", 32'h0);
    write_reg("CLA_ECC_CORR_CNT", 32'h0);
    @(negedge clk);
    event_lookup = '{valid: 1'b1, uncorrectable: 1'b0, table_sel: TBL_COUNTER};
    event_read   = '{valid: 1'b1, uncorrectable: 1'b0, table_sel: TBL_COUNTER};
    event_scrub  = '{valid: 1'b1, uncorrectable: 1'b0, table_sel: TBL_COUNTER};
    @(negedge clk);
    event_scrub.uncorrectable = 1'b1;
    @(negedge clk);
    quiet_sources();
    repeat (3) @(posedge clk);
    expect_read("CLA_ECC_CORR_T8", 32'd5);
    expect_read("CLA_ECC_UNCORR_T8", 32'd1);
    expect_read("CLA_ECC_CORR_T7", 32'(model_corr[7]));

    // The events do not reach ECC_CORR_CNT, which counts the stat inputs
    expect_read("CLA_ECC_CORR_CNT", 32'd0);
  endtask

  // ECC_CORR_CNT and ECC_UNCORR_CNT count lookups and reads, so a lookup and a
  // readback that both report in one cycle add two
  task automatic check_stat_counts();
    int unsigned corr_count;
    int unsigned uncorr_count;
    int unsigned both_corr;
    int unsigned both_uncorr;
    write_reg("CLA_ECC_CORR_CNT", 32'h0);
    write_reg("CLA_ECC_UNCORR_CNT", 32'h0);
    corr_count = 0;
    uncorr_count = 0;
    both_corr = 0;
    both_uncorr = 0;

    // Every combination once, then all four together for two cycles
    for (int pattern = 1; pattern < 18; pattern++) begin
      @(negedge clk);
      {stat_corr, read_corr, stat_uncorr, read_uncorr} = pattern < 16 ? 4'(pattern) : 4'hF;
      corr_count += int'(stat_corr) + int'(read_corr);
      uncorr_count += int'(stat_uncorr) + int'(read_uncorr);
    end
    @(negedge clk);
    {stat_corr, read_corr, stat_uncorr, read_uncorr} = '0;
    repeat (3) @(posedge clk);
    expect_read("CLA_ECC_CORR_CNT", 32'(corr_count));
    expect_read("CLA_ECC_UNCORR_CNT", 32'(uncorr_count));

    // Random pulses, back to back
    write_reg("CLA_ECC_CORR_CNT", 32'h0);
    write_reg("CLA_ECC_UNCORR_CNT", 32'h0);
    corr_count   = 0;
    uncorr_count = 0;
    for (int c = 0; c < 400; c++) begin
      @(negedge clk);
      {stat_corr, read_corr, stat_uncorr, read_uncorr} = 4'($urandom);
      corr_count += int'(stat_corr) + int'(read_corr);
      uncorr_count += int'(stat_uncorr) + int'(read_uncorr);
      both_corr += int'(stat_corr && read_corr);
      both_uncorr += int'(stat_uncorr && read_uncorr);
    end
    @(negedge clk);
    {stat_corr, read_corr, stat_uncorr, read_uncorr} = '0;
    repeat (3) @(posedge clk);
    check(both_corr > 0 && both_uncorr > 0, "random pulses never met in one cycle");
    expect_read("CLA_ECC_CORR_CNT", 32'(corr_count));
    expect_read("CLA_ECC_UNCORR_CNT", 32'(uncorr_count));

    // The pulses do not reach the per-table counts, which take the events
    expect_read("CLA_ECC_CORR_T0", 32'(model_corr[0]));
    expect_read("CLA_ECC_UNCORR_T0", 32'(model_uncorr[0]));
  endtask

  task automatic check_scrub_registers();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [ 1:0] wresp;

    // SCRUB_CTRL fields and byte strobes
    write_reg("CLA_SCRUB_CTRL", 32'(header("CLA_SCRUB_CTRL_ENABLE")) | 32'((16'hBEEF & header(
              "CLA_SCRUB_CTRL_INTERVAL_MASK")) << header("CLA_SCRUB_CTRL_INTERVAL_SHIFT")));
    @(posedge clk);
    check(scrub_enable && scrub_interval == 16'hBEEF, $sformatf(
          "SCRUB_CTRL drives enable %0b interval %h", scrub_enable, scrub_interval));
    expect_read("CLA_SCRUB_CTRL", 32'hBEEF_0001);
    csr_write(12'(header("CLA_SCRUB_CTRL")), 32'h1200_FFFE, 4'b1001, wresp);
    @(posedge clk);
    check(wresp == 0 && !scrub_enable && scrub_interval == 16'h12EF, "SCRUB_CTRL byte strobes");
    expect_read("CLA_SCRUB_CTRL", 32'h12EF_0000);

    // SCRUB_POS passes the scrubber's value through and ignores writes
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      scrub_position = $urandom;
      expect_read("CLA_SCRUB_POS", scrub_position);
    end
    write_reg("CLA_SCRUB_POS", 32'hFFFF_FFFF);
    expect_read("CLA_SCRUB_POS", scrub_position);

    // SCRUB_PASS counts pulses, back to back too, and a write clears it
    for (int i = 0; i < 7; i++) begin
      @(negedge clk);
      scrub_pass = 1'b1;
      if (i == 3) begin
        @(negedge clk);
        scrub_pass = 1'b0;
      end
    end
    @(negedge clk);
    scrub_pass = 1'b0;
    expect_read("CLA_SCRUB_PASS", 32'd7);
    write_reg("CLA_SCRUB_PASS", 32'h0);
    expect_read("CLA_SCRUB_PASS", 32'd0);
    csr_read(12'(header("CLA_SCRUB_PASS")), data, resp);
    check(resp == 0 && data == 0, "SCRUB_PASS after the clear");
  endtask

  // ---------------------------------------------------------------------------
  // Partial write strobes and the ring-state rules of CMD_CONS and CPL_PROD
  // ---------------------------------------------------------------------------
  logic [31:0] rw_model[int unsigned];
  logic [31:0] rw_mask[int unsigned];
  int unsigned rw_addrs[$];
  int unsigned resume_cycles;
  int unsigned partial_writes;
  int unsigned ignored_cons;
  int unsigned ignored_prod;
  int unsigned taken_cons_halted;

  always @(posedge clk) begin
    if (rst_n && resume) resume_cycles++;
  end

  function automatic int unsigned reg_addr(input string name);
    return int'(header(name));
  endfunction

  function automatic logic [31:0] byte_lanes(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  task automatic add_rw(input int unsigned addr, input logic [31:0] mask,
                        input logic [31:0] reset_value);
    rw_model[addr] = reset_value;
    rw_mask[addr]  = mask;
    rw_addrs.push_back(addr);
  endtask

  // Writable bits and reset values of the register table
  task automatic rw_setup();
    add_rw(reg_addr("CLA_CTRL"), 32'h0000_0001, 0);
    add_rw(reg_addr("CLA_INT_ENABLE"), 32'h0000_007F, 0);
    add_rw(reg_addr("CLA_CMD_BASE_LO"), 32'hFFFF_FF80, 0);
    add_rw(reg_addr("CLA_CMD_BASE_HI"), 32'hFFFF_FFFF, 0);
    add_rw(reg_addr("CLA_CMD_SIZE"), 32'h0000_FFFF, 0);
    add_rw(reg_addr("CLA_CMD_PROD"), 32'h0000_FFFF, 0);
    add_rw(reg_addr("CLA_CMD_CONS"), 32'h0000_FFFF, 0);
    add_rw(reg_addr("CLA_CPL_BASE_LO"), 32'hFFFF_FFF0, 0);
    add_rw(reg_addr("CLA_CPL_BASE_HI"), 32'hFFFF_FFFF, 0);
    add_rw(reg_addr("CLA_CPL_SIZE"), 32'h0000_FFFF, 0);
    add_rw(reg_addr("CLA_CPL_PROD"), 32'h0000_FFFF, 0);
    add_rw(reg_addr("CLA_CPL_CONS"), 32'h0000_FFFF, 0);
    add_rw(reg_addr("CLA_UPD_SHARE"), 32'h0000_FFFF, 32);
    add_rw(reg_addr("CLA_DEFAULT_ACTION"), 32'h0000_1FFF, 0);
    add_rw(reg_addr("CLA_FAIL_ACTION_LO"), 32'hFFFF_FFFF, 0);
    add_rw(reg_addr("CLA_FAIL_ACTION_HI"), 32'hFFFF_FFFF, 0);
    add_rw(reg_addr("CLA_FAIL_COUNTER"), 32'h0000_1FFF, 0);
    add_rw(reg_addr("CLA_ECC_INJECT"), 32'h0000_0003, 0);
    add_rw(reg_addr("CLA_SCRUB_CTRL"), 32'hFFFF_0001, 0);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      for (int f = 0; f < MAX_FIELDS; f++) begin
        int unsigned offset;
        int unsigned width;
        offset = 0;
        for (int g = 0; g < f; g++) offset += FIELD_W[g];
        width = f < NUM_FIELDS ? FIELD_W[f] : 0;
        if (f >= NUM_FIELDS) offset = 0;
        add_rw(reg_addr("CLA_PROFILE_0_0") + 32 * p + 4 * f, 32'h00FF_01FF, (width << 16) | offset);
      end
    end
  endtask

  function automatic logic [31:0] rw_value(input string name);
    return rw_model[reg_addr(name)];
  endfunction

  // The register outputs against the model
  task automatic check_rw_ports(input string what);
    logic [31:0] ctrl_value;
    logic [31:0] inject_value;
    logic [31:0] scrub_value;
    bit ok;
    ctrl_value = rw_value("CLA_CTRL");
    inject_value = rw_value("CLA_ECC_INJECT");
    scrub_value = rw_value("CLA_SCRUB_CTRL");
    ok = ring_en == ctrl_value[0];
    ok &= cmd_base == {rw_value("CLA_CMD_BASE_HI"), rw_value("CLA_CMD_BASE_LO")};
    ok &= cmd_size == 16'(rw_value("CLA_CMD_SIZE"));
    ok &= cmd_prod == 16'(rw_value("CLA_CMD_PROD"));
    ok &= cmd_cons == 16'(rw_value("CLA_CMD_CONS"));
    ok &= cpl_base == {rw_value("CLA_CPL_BASE_HI"), rw_value("CLA_CPL_BASE_LO")};
    ok &= cpl_size == 16'(rw_value("CLA_CPL_SIZE"));
    ok &= cpl_prod == 16'(rw_value("CLA_CPL_PROD"));
    ok &= cpl_cons == 16'(rw_value("CLA_CPL_CONS"));
    ok &= upd_share == 16'(rw_value("CLA_UPD_SHARE"));
    ok &= default_action == ACTION_IDX_W'(rw_value("CLA_DEFAULT_ACTION"));
    ok &= fail_action == {rw_value("CLA_FAIL_ACTION_HI"), rw_value("CLA_FAIL_ACTION_LO")};
    ok &= fail_counter == ACTION_IDX_W'(rw_value("CLA_FAIL_COUNTER"));
    ok &= ecc_inject == inject_value[1:0];
    ok &= scrub_enable == scrub_value[0] && scrub_interval == scrub_value[31:16];
    for (int p = 0; p < NUM_PROFILES; p++) begin
      for (int f = 0; f < MAX_FIELDS; f++) begin
        logic [31:0] value;
        value = rw_model[reg_addr("CLA_PROFILE_0_0")+32*p+4*f];
        ok &= profile[p][f].offset == value[8:0] && profile[p][f].width == value[23:16];
      end
    end
    check(ok, $sformatf("%s: register outputs differ from the model", what));
  endtask

  // One write, its readback and the outputs. CMD_CONS takes a write only
  // while RING_EN is clear or the ring is halted, CPL_PROD only while RING_EN
  // is clear, and ECC_INJECT stores 3 as 0.
  task automatic rw_write(input int unsigned addr, input logic [31:0] data,
                          input logic [3:0] strobe);
    logic        [31:0] lanes;
    logic        [31:0] expected;
    logic        [31:0] got;
    logic        [ 1:0] resp;
    bit                 ring_on;
    bit                 taken;
    int unsigned        resumes;
    string              what;

    lanes    = byte_lanes(strobe);
    expected = rw_value("CLA_CTRL");
    ring_on  = expected[0];
    taken    = 1'b1;
    if (addr == reg_addr("CLA_CMD_CONS")) taken = !ring_on || halted;
    if (addr == reg_addr("CLA_CPL_PROD")) taken = !ring_on;
    expected = rw_model[addr];
    if (taken) expected = (expected & ~lanes) | (data & lanes);
    if (addr == reg_addr("CLA_ECC_INJECT") && expected[1:0] == 2'd3) expected[1:0] = 2'd0;
    expected &= rw_mask[addr];

    if (strobe != 4'hF) partial_writes++;
    if (addr == reg_addr("CLA_CMD_CONS") && !taken && strobe != 0) ignored_cons++;
    if (addr == reg_addr("CLA_CMD_CONS") && ring_on && halted && strobe != 0) taken_cons_halted++;
    if (addr == reg_addr("CLA_CPL_PROD") && !taken && strobe != 0) ignored_prod++;

    what = $sformatf(
        "write of 0x%03h data 0x%08h strobe %04b ring %0b halted %0b",
        addr,
        data,
        strobe,
        ring_on,
        halted
    );
    resumes = resume_cycles;
    csr_write(12'(addr), data, strobe, resp);
    check(resp == 2'b00, $sformatf("%s answered %0d", what, resp));
    rw_model[addr] = expected;
    csr_read(12'(addr), got, resp);
    check(resp == 2'b00 && got == expected, $sformatf(
          "%s: reads 0x%08h, expected 0x%08h", what, got, expected));
    check_rw_ports(what);

    // RESUME acts only with the strobe of byte 0
    if (addr == reg_addr("CLA_CTRL") && data[1]) begin
      if (!strobe[0]) check(resume_cycles == resumes, $sformatf("%s: RESUME acted", what));
      else if (halted) check(resume_cycles > resumes, $sformatf("%s: RESUME did not act", what));
    end
  endtask

  task automatic set_halted(input bit value);
    @(negedge clk);
    halted = value;
  endtask

  // Write-one-to-clear bits act only with the strobe of their byte
  task automatic check_strobes_w1c();
    logic [31:0] log_bits;
    logic [31:0] data;
    logic [ 1:0] resp;
    log_bits = 32'(header("CLA_INT_LOG")) | 32'(header("CLA_INT_LOG_OVF"));

    // Seventeen entries fill the log and drop one
    for (int i = 0; i < 17; i++) begin
      offer(1, 0, 0, LOG_LOOKUP_ECC, LOG_SCRUB_ECC);
      log_upd.code = LOG_DESC_RANGE;
    end
    settle(2);
    csr_read(12'(header("CLA_INT_STATUS")), data, resp);
    check((data & log_bits) == log_bits, $sformatf("INT_STATUS 0x%08h after a full log", data));

    csr_write(12'(header("CLA_INT_STATUS")), log_bits, 4'hE, resp);
    csr_read(12'(header("CLA_INT_STATUS")), data, resp);
    check((data & log_bits) == log_bits, $sformatf(
          "INT_STATUS 0x%08h after a clear with byte 0 off", data));
    csr_write(12'(header("CLA_INT_STATUS")), 32'(header("CLA_INT_LOG_OVF")), 4'h1, resp);
    csr_read(12'(header("CLA_INT_STATUS")), data, resp);
    check((data & log_bits) == 32'(header("CLA_INT_LOG")), $sformatf(
          "INT_STATUS 0x%08h after a clear of LOG_OVF", data));

    csr_read(12'(header("CLA_ERR_LOG_STATUS")), data, resp);
    check(data == 32'h8000_0010, $sformatf("ERR_LOG_STATUS 0x%08h with a full log", data));
    csr_write(12'(header("CLA_ERR_LOG_STATUS")), 32'h8000_0000, 4'h7, resp);
    csr_read(12'(header("CLA_ERR_LOG_STATUS")), data, resp);
    check(data == 32'h8000_0010, $sformatf(
          "ERR_LOG_STATUS 0x%08h after a clear with byte 3 off", data));
    csr_write(12'(header("CLA_ERR_LOG_STATUS")), 32'h8000_0000, 4'h8, resp);
    csr_read(12'(header("CLA_ERR_LOG_STATUS")), data, resp);
    check(data == 32'h0000_0010, $sformatf("ERR_LOG_STATUS 0x%08h after the clear", data));
  endtask

  // Gaps of the map, the word past the last profile, and unaligned offsets
  // of CTRL, CMD_CONS and a profile
  logic [11:0] unmapped_writes[] = '{
      12'h098,
      12'h0BC,
      12'h0FC,
      12'h148,
      12'h3FC,
      12'h500,
      12'h011,
      12'h032,
      12'h403
  };

  task automatic check_strobes(input int unsigned rounds);
    int unsigned ctrl;
    int unsigned scrub;
    int unsigned inject;
    int unsigned cons;
    int unsigned prod;
    int unsigned field;

    rw_setup();
    ctrl   = reg_addr("CLA_CTRL");
    scrub  = reg_addr("CLA_SCRUB_CTRL");
    inject = reg_addr("CLA_ECC_INJECT");
    cons   = reg_addr("CLA_CMD_CONS");
    prod   = reg_addr("CLA_CPL_PROD");
    check_rw_ports("after reset");

    // CTRL with byte 0 off keeps RING_EN and does not resume
    rw_write(ctrl, 32'h0000_0001, 4'hF);
    rw_write(ctrl, 32'h0000_0000, 4'hE);
    rw_write(ctrl, 32'h0000_0000, 4'hF);
    set_halted(1'b1);
    rw_write(ctrl, 32'h0000_0003, 4'hE);
    rw_write(ctrl, 32'h0000_0002, 4'h1);
    set_halted(1'b0);

    // SCRUB_CTRL with byte 0, then byte 3 off
    rw_write(scrub, 32'hFFFF_0001, 4'hE);
    rw_write(scrub, 32'h1234_0001, 4'h7);
    rw_write(scrub, 32'h0000_0000, 4'h8);

    // ECC_INJECT with byte 0 off, and 3 stored as 0
    rw_write(inject, 32'h0000_0002, 4'hE);
    rw_write(inject, 32'h0000_0001, 4'hF);
    rw_write(inject, 32'h0000_0002, 4'h0);
    rw_write(inject, 32'h0000_0003, 4'h1);

    // Profiles with one byte off at a time
    for (int b = 0; b < 3; b++) begin
      field = reg_addr("CLA_PROFILE_0_0") + 32 * (b + 2) + 4 * b;
      rw_write(field, 32'h00A5_015A, 4'hF & ~(4'h1 << b));
      rw_write(field, 32'h005A_00A5, 4'h1 << b);
    end

    // CMD_CONS while the ring runs, then halted, then with RING_EN clear
    rw_write(ctrl, 32'h0000_0001, 4'hF);
    rw_write(cons, 32'h0000_0021, 4'hF);
    rw_write(cons, 32'h0000_0100, 4'h2);
    set_halted(1'b1);
    rw_write(cons, 32'h0000_0022, 4'hF);
    set_halted(1'b0);
    rw_write(cons, 32'h0000_0023, 4'hF);

    // CPL_PROD while RING_EN is set, halted or not, then with it clear
    rw_write(prod, 32'h0000_0031, 4'hF);
    set_halted(1'b1);
    rw_write(prod, 32'h0000_0032, 4'hF);
    set_halted(1'b0);
    rw_write(ctrl, 32'h0000_0000, 4'hF);
    rw_write(cons, 32'h0000_0024, 4'hF);
    rw_write(prod, 32'h0000_0033, 4'hF);

    // Random registers, data and strobes
    for (int r = 0; r < rounds; r++) begin
      int unsigned addr;
      if ($urandom_range(0, 7) == 0) set_halted(!halted);
      case ($urandom_range(
          0, 5
      ))
        0: addr = ctrl;
        1: addr = cons;
        2: addr = prod;
        default: addr = rw_addrs[$urandom_range(0, rw_addrs.size()-1)];
      endcase
      rw_write(addr, $urandom, 4'($urandom));
    end
    set_halted(1'b0);

    // Unmapped and unaligned writes answer SLVERR and change nothing
    foreach (unmapped_writes[i]) begin
      logic [1:0] resp;
      csr_write(unmapped_writes[i], $urandom, 4'hF, resp);
      check(resp == 2'b10, $sformatf(
            "write of 0x%03h answered %0d, expected SLVERR", unmapped_writes[i], resp));
    end
    foreach (rw_addrs[i]) begin
      logic [31:0] got;
      logic [ 1:0] resp;
      csr_read(12'(rw_addrs[i]), got, resp);
      check(resp == 2'b00 && got == rw_model[rw_addrs[i]], $sformatf(
            "0x%03h reads 0x%08h after the unmapped writes, expected 0x%08h",
            rw_addrs[i],
            got,
            rw_model[rw_addrs[i]]
            ));
    end
    check_rw_ports("after the unmapped writes");

    check_strobes_w1c();

    check(
        partial_writes > rounds / 2 && ignored_cons > 3 && ignored_prod > 3 &&
          taken_cons_halted > 3,
        $sformatf(
        "random writes missed a case: %0d partial, %0d and %0d ignored, %0d taken halted",
        partial_writes,
        ignored_cons,
        ignored_prod,
        taken_cons_halted
        ));
  endtask

  function automatic string test_name();
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "regs_header";
    return name;
  endfunction

  initial begin
    events_start = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    rst_n = 1'b0;
    scrub_pass = 1'b0;
    halted = 1'b0;
    scrub_position = '0;
    stat_corr = 1'b0;
    stat_uncorr = 1'b0;
    read_corr = 1'b0;
    read_uncorr = 1'b0;
    model_on = 1'b0;
    model_res_held = 1'b0;
    model_scrub_held = 1'b0;
    model_overflow = 1'b0;
    model_pushes = 0;
    model_corr = '{default: 0};
    model_uncorr = '{default: 0};
    log_upd = '0;
    log_res = '0;
    log_scrub = '0;
    quiet_sources();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (test_name() == "regs_event_counts") begin
      events_start = 1'b1;
      wait (events_done);
      checks += events_checks;
      errors += events_errors;
    end else if (test_name() == "regs_strobes") begin
      check_strobes(800);
    end else begin
      check_package();
      check_registers();
      check_scrub_registers();
      check_log_order();
      check_log_random(30);
      check_table_counts();
      check_stat_counts();
    end

    if (errors == 0 && checks > 100) begin
      $display("PASS regs: %0d checks", checks);
    end else begin
      $error("FAIL regs: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  // The narrow counts run through their whole range, about 400,000 cycles
  initial begin
    if (test_name() == "regs_event_counts") #10ms;
    else #1ms;
    $error("FAIL regs: timeout");
    $finish;
  end

endmodule
