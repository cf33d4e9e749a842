// Keeps include/cla_regs.h in step with the RTL package and cla_csr
//
// The header's values come in through DPI-C (regs_check.c). Package types
// give the descriptor, completion and log layouts; register reads and writes
// through the header's offsets give the map. Build values are computed here
// from the formulas of the specification.
`timescale 1ns / 1ps

module cla_regs_tb;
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

  localparam int unsigned NUM_TREES = 4;
  localparam int unsigned NODE_STAGES = 12;
  localparam int unsigned BUCKET_STAGES = 8;
  localparam int unsigned OVF_ENTRIES = 256;
  localparam int unsigned PROFILE_CODE = LAYOUT_NAME == "min" ? 0 : LAYOUT_NAME == "ipv4" ? 1 : 2;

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
  logic ring_en, resume, inject_clear;
  logic [63:0] cmd_base, cpl_base;
  logic [15:0] cmd_size, cmd_prod, cmd_cons, cpl_size, cpl_prod, cpl_cons, upd_share;
  logic [1:0] ecc_inject;
  profile_t [NUM_PROFILES-1:0] profile;
  logic [ACTION_IDX_W-1:0] default_action, fail_counter;
  logic [ACTION_W-1:0] fail_action;

  cla_csr #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES),
      .PROFILE_CODE (PROFILE_CODE)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_csr_awvalid   (awvalid),
      .o_csr_awready   (awready),
      .i_csr_awaddr    (awaddr),
      .i_csr_wvalid    (wvalid),
      .o_csr_wready    (wready),
      .i_csr_wdata     (wdata),
      .i_csr_wstrb     (wstrb),
      .o_csr_bvalid    (bvalid),
      .i_csr_bready    (bready),
      .o_csr_bresp     (bresp),
      .i_csr_arvalid   (arvalid),
      .o_csr_arready   (arready),
      .i_csr_araddr    (araddr),
      .o_csr_rvalid    (rvalid),
      .i_csr_rready    (rready),
      .o_csr_rdata     (rdata),
      .o_csr_rresp     (rresp),
      .o_irq           (irq),
      .o_profile       (profile),
      .o_default_action(default_action),
      .o_fail_action   (fail_action),
      .o_fail_counter  (fail_counter),
      .o_upd_share     (upd_share),
      .i_clear_done    (1'b0),
      .i_gen           (1'b0),
      .i_live0         (16'h0),
      .i_live1         (16'h0),
      .i_stat_lookup   (1'b0),
      .i_stat_hit      (1'b0),
      .i_stat_miss     (1'b0),
      .i_stat_corr     (1'b0),
      .i_stat_uncorr   (1'b0),
      .i_log_res_valid (1'b0),
      .i_log_res       ('0),
      .o_ring_en       (ring_en),
      .o_resume        (resume),
      .o_cmd_base      (cmd_base),
      .o_cmd_size      (cmd_size),
      .o_cmd_prod      (cmd_prod),
      .o_cmd_cons      (cmd_cons),
      .o_cpl_base      (cpl_base),
      .o_cpl_size      (cpl_size),
      .o_cpl_prod      (cpl_prod),
      .o_cpl_cons      (cpl_cons),
      .o_ecc_inject    (ecc_inject),
      .i_inject_clear  (1'b0),
      .i_cmd_cons_inc  (1'b0),
      .i_cpl_prod_inc  (1'b0),
      .i_halt          (1'b0),
      .i_halted        (1'b0),
      .i_halt_code     (8'h0),
      .i_busy          (1'b0),
      .i_saved_cpl     ('0),
      .i_read_corr     (1'b0),
      .i_read_uncorr   (1'b0),
      .i_log_upd_valid (1'b0),
      .i_log_upd       ('0)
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
      "CLA_MISS_CNT_HI"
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
    return 3 * NODE_STAGES + BUCKET_STAGES + 16;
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
    expect_header("CLA_LOG_READ_ECC", LOG_READ_ECC);
    expect_header("CLA_NODES_PER_TREE", NODES_PER_TREE);
    expect_header("CLA_LEAVES_PER_TREE", LEAVES_PER_TREE);
    expect_header("CLA_RULE_SLOTS", RULE_SLOTS);
    expect_header("CLA_ACTIONS", ACTIONS);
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
          )) == 49152 / (NUM_TREES * BUCKET_STAGES), "BUILD2 BUCKETS");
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
    expect_read("CLA_INT_ENABLE", 32'h3F);
    write_reg("CLA_PROFILE_7_7", 32'((45 << header("CLA_PROFILE_WIDTH_SHIFT")) | 301));
    check(profile[7][7].offset == 301 && profile[7][7].width == 45, "profile field positions");

    // Unmapped space
    csr_read(12'h098, data, resp);
    check(resp == 2'b10, "0x098 should answer SLVERR");
    csr_read(12'h3FC, data, resp);
    check(resp == 2'b10, "0x3FC should answer SLVERR");
  endtask


  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    araddr  = '0;
    wdata   = '0;
    wstrb   = '0;
    rst_n   = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    check_package();
    check_registers();

    if (errors == 0 && checks > 100) begin
      $display("PASS regs: %0d checks", checks);
    end else begin
      $error("FAIL regs: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  initial begin
    #1ms;
    $error("FAIL regs: timeout");
    $finish;
  end

endmodule
