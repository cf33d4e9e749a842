// Result order and the generation write rule on the whole of cla_top
module cla_top_fv
  import cla_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 1,
    parameter int unsigned NODE_STAGES   = 4,
    parameter int unsigned BUCKET_STAGES = 2,
    parameter int unsigned OVF_ENTRIES   = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_key_tvalid,
    input logic [     HDR_W-1:0] i_key_tdata,
    input logic [KEY_USER_W-1:0] i_key_tuser,
    input logic                  i_res_tready,
    input logic [FLOW_TAG_W-1:0] i_tag_a,
    input logic [FLOW_TAG_W-1:0] i_tag_b,

    input logic                  i_axi_awready,
    input logic                  i_axi_wready,
    input logic [  AXI_ID_W-1:0] i_axi_bid,
    input logic [           1:0] i_axi_bresp,
    input logic                  i_axi_bvalid,
    input logic                  i_axi_arready,
    input logic [  AXI_ID_W-1:0] i_axi_rid,
    input logic [AXI_DATA_W-1:0] i_axi_rdata,
    input logic [           1:0] i_axi_rresp,
    input logic                  i_axi_rlast,
    input logic                  i_axi_rvalid,

    input logic                  i_csr_awvalid,
    input logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input logic                  i_csr_wvalid,
    input logic [          31:0] i_csr_wdata,
    input logic [           3:0] i_csr_wstrb,
    input logic                  i_csr_bready,
    input logic                  i_csr_arvalid,
    input logic [CSR_ADDR_W-1:0] i_csr_araddr,
    input logic                  i_csr_rready
);

  // Reset in the first cycle, and whenever the input asks for it
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && i_rst_n;

  // Design, every output left open except the streams
  logic                   key_tready;
  logic                   res_tvalid;
  logic    [RESULT_W-1:0] res_tdata;
  result_t                result;

  /* verilator lint_off PINCONNECTEMPTY */
  cla_top #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) u_top (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_key_tvalid (i_key_tvalid),
      .o_key_tready (key_tready),
      .i_key_tdata  (i_key_tdata),
      .i_key_tuser  (i_key_tuser),
      .o_res_tvalid (res_tvalid),
      .i_res_tready (i_res_tready),
      .o_res_tdata  (res_tdata),
      .o_axi_awid   (),
      .o_axi_awaddr (),
      .o_axi_awlen  (),
      .o_axi_awsize (),
      .o_axi_awburst(),
      .o_axi_awvalid(),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata  (),
      .o_axi_wstrb  (),
      .o_axi_wlast  (),
      .o_axi_wvalid (),
      .i_axi_wready (i_axi_wready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (),
      .o_axi_arid   (),
      .o_axi_araddr (),
      .o_axi_arlen  (),
      .o_axi_arsize (),
      .o_axi_arburst(),
      .o_axi_arvalid(),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (),
      .i_csr_awvalid(i_csr_awvalid),
      .o_csr_awready(),
      .i_csr_awaddr (i_csr_awaddr),
      .i_csr_wvalid (i_csr_wvalid),
      .o_csr_wready (),
      .i_csr_wdata  (i_csr_wdata),
      .i_csr_wstrb  (i_csr_wstrb),
      .o_csr_bvalid (),
      .i_csr_bready (i_csr_bready),
      .o_csr_bresp  (),
      .i_csr_arvalid(i_csr_arvalid),
      .o_csr_arready(),
      .i_csr_araddr (i_csr_araddr),
      .o_csr_rvalid (),
      .i_csr_rready (i_csr_rready),
      .o_csr_rdata  (),
      .o_csr_rresp  (),
      .o_irq        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign result = result_t'(res_tdata);

  // Writes of per-generation fields: child bases, visibility, roots and the
  // bank's visible bits. Scrub write-backs are left out, because they put
  // back the word just read with its error corrected. The state codes are
  // those of the units' access registers (apply in cla_tree, write-back in
  // cla_ovf).
  localparam logic [2:0] TREE_APPLY = 3'd2;
  localparam logic [2:0] OVF_WRITE_BACK = 3'd4;

  logic [1:0] tree_write [  NUM_TREES];
  logic [1:0] entry_write[OVF_ENTRIES];
  logic [1:0] gen_write;

  for (genvar t = 0; t < NUM_TREES; t++) begin : g_tree_write
    for (genvar g = 0; g < 2; g++) begin : g_gen
      logic [NODE_STAGES-1:0] base_write;
      logic                   root_write;
      logic                   vis_write;

      for (genvar l = 0; l < NODE_STAGES; l++) begin : g_level
        assign base_write[l] = u_top.g_tree[t].u_tree.g_level[l].u_level.base_cs[g] &&
            u_top.g_tree[t].u_tree.g_level[l].u_level.base_we[g];
      end

      assign root_write = u_top.g_tree[t].u_tree.acc_state_r == TREE_APPLY &&
          u_top.g_tree[t].u_tree.acc_table_r == TBL_ROOT && u_top.g_tree[t].u_tree.acc_write_b_r &&
          u_top.g_tree[t].u_tree.acc_gen_r == 1'(g);
      assign vis_write = u_top.g_tree[t].u_bkt.g_vis[g].ram_cs &&
          u_top.g_tree[t].u_bkt.g_vis[g].ram_we && !u_top.g_tree[t].u_bkt.acc_scrub_r;
      assign tree_write[t][g] = ((base_write != '0 || root_write) &&
          !u_top.g_tree[t].u_tree.acc_scrub_r) || vis_write;
    end
  end

  for (genvar e = 0; e < OVF_ENTRIES; e++) begin : g_entry_write
    assign entry_write[e] = u_top.u_ovf.g_bank.g_entry[e].write_vis &
        {2{u_top.u_ovf.state_r != OVF_WRITE_BACK}};
  end

  always_comb begin
    gen_write = '0;
    for (int t = 0; t < NUM_TREES; t++) gen_write |= tree_write[t];
    for (int e = 0; e < OVF_ENTRIES; e++) gen_write |= entry_write[e];
  end

  // Environment: the two watched tags are constant and distinct, the first is
  // given to one key and the second to one later key, until the next reset
  logic [FLOW_TAG_W-1:0] tag_a_r;
  logic [FLOW_TAG_W-1:0] tag_b_r;
  logic [FLOW_TAG_W-1:0] key_tag;

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      tag_a_r <= i_tag_a;
      tag_b_r <= i_tag_b;
    end
  end

  assign key_tag = i_key_tuser[KEY_USER_W-1-:FLOW_TAG_W];

  // Checker
  logic key_accept;
  logic res_leave;

  assign key_accept = i_key_tvalid && key_tready;
  assign res_leave  = res_tvalid && i_res_tready;

  cla_top_check u_check (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_key_accept (key_accept),
      .i_key_tag    (key_tag),
      .i_tag_a      (tag_a_r),
      .i_tag_b      (tag_b_r),
      .i_res_leave  (res_leave),
      .i_res_tag    (result.flow_tag),
      .i_res_gen    (result.gen),
      .i_stamp_valid(u_top.lk_valid),
      .i_stamp_gen  (u_top.lk_meta.gen),
      .i_gen_write  (gen_write)
  );

  // The watched keys' tags
  always_comb begin
    assume (tag_a_r != tag_b_r);
    if (key_accept && key_tag == tag_a_r) assume (u_check.a_state_r == 2'd0);
    if (key_accept && key_tag == tag_b_r)
      assume (u_check.b_state_r == 2'd0 && u_check.a_state_r != 2'd0);
  end

endmodule
