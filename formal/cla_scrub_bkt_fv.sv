// Scrub and host writes of one bucket unit: a slot of one stage and the visibility words
module cla_scrub_bkt_fv
  import cla_pkg::*;
  import cla_ecc_pkg::*;
#(
    parameter int unsigned BUCKET_STAGES = 2,
    parameter int unsigned STAGE         = 1
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input tree_out_t                                i_in,
    input logic      [BUCKET_STAGES-1:0][KEY_W-1:0] i_stage_key,
    input logic                                     i_op_valid,
    input acc_op_t                                  i_op,
    input logic                                     i_cancel,
    input logic      [             15:0]            i_watch
);

  localparam int unsigned NUM_TREES = 1;
  localparam int unsigned NODE_STAGES = 4;
  localparam int unsigned BUCKETS = buckets(NUM_TREES, BUCKET_STAGES);
  localparam int unsigned ADDR_W = BUCKETS > 1 ? $clog2(BUCKETS) : 1;
  localparam int unsigned VIS_W = BUCKET_STAGES;

  // Reset in the first cycle, and whenever the input asks for it
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && i_rst_n;

  // Legal ops, as cla_gen sends them to a bucket unit. The stage counts only
  // for an op that reaches a slot RAM.
  function automatic logic op_legal(input acc_op_t op);
    return op.inject == INJECT_NONE && 32'(op.index) < BUCKETS &&
        2'(op.read) + 2'(op.write_a || op.write_b) + 2'(op.scrub) == 2'd1 &&
        (op.table_sel == TBL_VIS ? !op.write_a :
         op.table_sel == TBL_SLOT &&
         (32'(op.stage) < BUCKET_STAGES || !(op.write_a || op.read || op.scrub)));
  endfunction

  // Bucket unit
  logic      clear_done;
  logic      acc_ready;
  logic      acc_valid;
  logic      ret_valid;
  acc_ret_t  ret;
  best_t     best;
  tree_out_t lookup;

  assign acc_valid = i_op_valid && acc_ready;

  always_comb begin
    lookup = i_in;
    lookup.valid = i_in.valid && clear_done;
  end

  cla_bkt #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .TREE_ID      (0)
  ) u_bkt (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_in        (lookup),
      .i_stage_key (i_stage_key),
      .o_best      (best),
      .i_acc_valid (acc_valid),
      .i_acc_op    (i_op),
      .o_acc_ready (acc_ready),
      .i_acc_cancel(i_cancel),
      .o_ret_valid (ret_valid),
      .o_ret       (ret),
      .o_clear_done(clear_done)
  );

  // Watched bucket, chosen at reset
  logic [ADDR_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) watch_r <= i_watch[ADDR_W-1:0];
  end

  // Op held by the access register, from dispatch to return
  logic    op_held_r;
  acc_op_t op_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) op_held_r <= 1'b0;
    else if (acc_valid) op_held_r <= 1'b1;
    else if (ret_valid) op_held_r <= 1'b0;
    if (acc_valid) op_r <= i_op;
  end

  // Ops that name a watched word
  function automatic logic names_slot(input acc_op_t op, input logic [ADDR_W-1:0] watch);
    return op.table_sel == TBL_SLOT && 32'(op.stage) == STAGE && op.index == 16'(watch);
  endfunction

  logic       slot_host;
  logic       slot_scrub;
  logic       slot_read;
  logic       slot_offer;
  logic [1:0] vis_host;
  logic [1:0] vis_scrub;
  logic [1:0] vis_read;
  logic [1:0] vis_offer;

  assign slot_host  = op_held_r && op_r.write_a && names_slot(op_r, watch_r);
  assign slot_scrub = op_held_r && op_r.scrub && names_slot(op_r, watch_r);
  assign slot_read  = op_held_r && op_r.read && names_slot(op_r, watch_r);
  assign slot_offer = i_op_valid && !acc_ready && i_op.write_a && names_slot(i_op, watch_r);

  for (genvar g = 0; g < 2; g++) begin : g_vis_op
    assign vis_host[g] = op_held_r && op_r.write_b && op_r.gen == 1'(g) &&
        op_r.index == 16'(watch_r);
    assign vis_scrub[g] = op_held_r && op_r.table_sel == TBL_VIS && op_r.scrub &&
        op_r.gen == 1'(g) && op_r.index == 16'(watch_r);
    assign vis_read[g] = op_held_r && op_r.table_sel == TBL_VIS && op_r.read &&
        op_r.gen == 1'(g) && op_r.index == 16'(watch_r);
    assign vis_offer[g] = i_op_valid && !acc_ready && i_op.write_b && i_op.gen == 1'(g) &&
        i_op.index == 16'(watch_r);
  end

  // Shadow of the watched slot
  localparam int unsigned SLOT_WORD_W = ecc_word_w(SLOT_W);
  localparam int unsigned VIS_WORD_W = ecc_word_w(VIS_W);

  logic                   slot_read_known;
  logic [SLOT_WORD_W-1:0] slot_read_word;
  logic                   slot_access_known;
  logic [SLOT_WORD_W-1:0] slot_access_word;

  cla_scrub_word_fv #(
      .DATA_W(SLOT_W),
      .ADDR_W(ADDR_W)
  ) u_slot_word (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_clear        (!clear_done),
      .i_watch        (watch_r),
      .i_cs           (u_bkt.g_stage[STAGE].u_stage.u_ram.i_cs),
      .i_we           (u_bkt.g_stage[STAGE].u_stage.u_ram.i_we),
      .i_addr         (u_bkt.g_stage[STAGE].u_stage.u_ram.i_addr),
      .i_wdata        (u_bkt.g_stage[STAGE].u_stage.u_ram.i_wdata),
      .i_rdata        (u_bkt.g_stage[STAGE].u_stage.u_ram.o_rdata),
      .i_stored       (u_bkt.g_stage[STAGE].u_stage.u_ram.mem[watch_r]),
      .i_upset_held   (u_bkt.g_stage[STAGE].u_stage.u_ram.upset_held[watch_r]),
      .i_lookup       (u_bkt.g_stage[STAGE].u_stage.lookup_read),
      .i_host_write   (slot_host),
      .i_host_data    (op_r.data_a[SLOT_W-1:0]),
      .i_scrub        (slot_scrub),
      .i_read         (slot_read),
      .i_offer_write  (slot_offer),
      .i_ret_valid    (ret_valid),
      .i_ret_cancelled(ret.cancelled),
      .o_read_known   (slot_read_known),
      .o_read_word    (slot_read_word),
      .o_access_known (slot_access_known),
      .o_access_word  (slot_access_word)
  );

  // Shadows of the watched visibility words
  logic [1:0]                 vis_read_known;
  logic [1:0][VIS_WORD_W-1:0] vis_read_word;
  logic [1:0]                 vis_access_known;
  logic [1:0][VIS_WORD_W-1:0] vis_access_word;

  for (genvar g = 0; g < 2; g++) begin : g_vis_word
    cla_scrub_word_fv #(
        .DATA_W(VIS_W),
        .ADDR_W(ADDR_W)
    ) u_vis_word (
        .i_clk          (i_clk),
        .i_rst_n        (rst_n),
        .i_clear        (!clear_done),
        .i_watch        (watch_r),
        .i_cs           (u_bkt.g_vis[g].u_ram.i_cs),
        .i_we           (u_bkt.g_vis[g].u_ram.i_we),
        .i_addr         (u_bkt.g_vis[g].u_ram.i_addr),
        .i_wdata        (u_bkt.g_vis[g].u_ram.i_wdata),
        .i_rdata        (u_bkt.g_vis[g].u_ram.o_rdata),
        .i_stored       (u_bkt.g_vis[g].u_ram.mem[watch_r]),
        .i_upset_held   (u_bkt.g_vis[g].u_ram.upset_held[watch_r]),
        .i_lookup       (u_bkt.g_vis[g].lookup_read),
        .i_host_write   (vis_host[g]),
        .i_host_data    (op_r.data_b[VIS_W-1:0]),
        .i_scrub        (vis_scrub[g]),
        .i_read         (vis_read[g]),
        .i_offer_write  (vis_offer[g]),
        .i_ret_valid    (ret_valid),
        .i_ret_cancelled(ret.cancelled),
        .o_read_known   (vis_read_known[g]),
        .o_read_word    (vis_read_word[g]),
        .o_access_known (vis_access_known[g]),
        .o_access_word  (vis_access_word[g])
    );
  end

  // Lookups and access reads of the watched words, followed to the data
  // registers that the units correct. Those hold the data bits of the word.
  logic              slot_lookup_r;
  logic              slot_check_r;
  logic              slot_known_r;
  logic [SLOT_W-1:0] slot_expect_r;
  logic              vis_lookup_r;
  logic              vis_gen_r;
  logic              vis_check_r;
  logic              vis_known_r;
  logic [ VIS_W-1:0] vis_expect_r;
  logic              fix_state;

  assign fix_state = u_bkt.acc_state_r == 3'd3 && !u_bkt.acc_writeback_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      slot_lookup_r <= 1'b0;
      slot_check_r  <= 1'b0;
      vis_lookup_r  <= 1'b0;
      vis_check_r   <= 1'b0;
    end else begin
      slot_lookup_r <= u_bkt.g_stage[STAGE].u_stage.lookup_read &&
          u_bkt.g_stage[STAGE].u_stage.i_bucket == watch_r;
      slot_check_r <= slot_lookup_r;
      vis_lookup_r <= u_bkt.vis_lookup_read && lookup.bucket == BUCKET_W'(watch_r);
      vis_check_r <= vis_lookup_r;
    end
    vis_gen_r <= lookup.gen;
    if (slot_lookup_r) begin
      slot_known_r  <= slot_read_known;
      slot_expect_r <= slot_read_word[SLOT_W-1:0];
    end
    if (vis_lookup_r) begin
      vis_known_r  <= vis_read_known[vis_gen_r];
      vis_expect_r <= vis_read_word[vis_gen_r][VIS_W-1:0];
    end
  end

  // Zero, or a single bit
  function automatic logic near_slot(input logic [SLOT_W-1:0] a, input logic [SLOT_W-1:0] b);
    logic [SLOT_W-1:0] delta;
    logic seen;
    logic near_ok;
    delta = a ^ b;
    seen = 1'b0;
    near_ok = 1'b1;
    for (int i = 0; i < $bits(delta); i++) begin
      if (delta[i] && seen) near_ok = 1'b0;
      seen = seen || delta[i];
    end
    return near_ok;
  endfunction

  function automatic logic near_vis(input logic [VIS_W-1:0] a, input logic [VIS_W-1:0] b);
    logic [VIS_W-1:0] delta;
    logic seen;
    logic near_ok;
    delta = a ^ b;
    seen = 1'b0;
    near_ok = 1'b1;
    for (int i = 0; i < $bits(delta); i++) begin
      if (delta[i] && seen) near_ok = 1'b0;
      seen = seen || delta[i];
    end
    return near_ok;
  endfunction

  logic slot_lookup_ok;
  logic vis_lookup_ok;
  logic slot_fix_ok;
  logic vis_fix_ok;

  assign slot_lookup_ok = !slot_check_r || !slot_known_r || near_slot(
      u_bkt.g_stage[STAGE].u_stage.stored_r, slot_expect_r
  );
  assign vis_lookup_ok = !vis_check_r || !vis_known_r || near_vis(u_bkt.vis_stored_r, vis_expect_r);
  assign slot_fix_ok = !fix_state || !(slot_read || slot_scrub) || !slot_access_known || near_slot(
      u_bkt.g_stage[STAGE].u_stage.stored_r, slot_access_word[SLOT_W-1:0]
  );
  always_comb begin
    vis_fix_ok = 1'b1;
    for (int g = 0; g < 2; g++) begin
      if (fix_state && (vis_read[g] || vis_scrub[g]) && vis_access_known[g] && !near_vis(
              u_bkt.vis_stored_r, vis_access_word[g][VIS_W-1:0]
          ))
        vis_fix_ok = 1'b0;
    end
  end

  // Corrected words of the access path. A correction register that holds a
  // read of a watched word gives that word's data. The provers take this as
  // an assumption on cut decoder outputs, because proving SECDED for every
  // data word in every step did not fit the time. The simulator checks it on
  // the real decoders.
  logic                   slot_holds_r;
  logic [SLOT_WORD_W-1:0] slot_holds_word_r;
  logic                   vis_holds_r;
  logic [ VIS_WORD_W-1:0] vis_holds_word_r;
  logic                   slot_fixed;
  logic                   vis_fixed;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      slot_holds_r <= 1'b0;
      vis_holds_r  <= 1'b0;
    end else begin
      slot_holds_r <= slot_read_known;
      vis_holds_r  <= u_bkt.vis_read_gen_r ? vis_read_known[1] : vis_read_known[0];
    end
    slot_holds_word_r <= slot_read_word;
    vis_holds_word_r  <= u_bkt.vis_read_gen_r ? vis_read_word[1] : vis_read_word[0];
  end

  assign slot_fixed = !slot_holds_r ||
      u_bkt.g_stage[STAGE].u_stage.slot == slot_holds_word_r[SLOT_W-1:0];
  assign vis_fixed = !vis_holds_r || u_bkt.vis_data == vis_holds_word_r[VIS_W-1:0];

`ifdef FORMAL
  always_comb begin
    if (!rst_n) assume (32'(i_watch[ADDR_W-1:0]) < BUCKETS);
    if (i_op_valid) assume (op_legal(i_op));
    if (i_in.malformed) assume (i_in.error);
    if (rst_n) begin
      assume (slot_fixed);
      assume (vis_fixed);
    end
  end

  // Lookups and reads correct from words within one bit of the shadow
  f_slot_lookup :
  assert property (@(posedge i_clk) !rst_n || slot_lookup_ok);

  f_vis_lookup :
  assert property (@(posedge i_clk) !rst_n || vis_lookup_ok);

  f_slot_read :
  assert property (@(posedge i_clk) !rst_n || slot_fix_ok);

  f_vis_read :
  assert property (@(posedge i_clk) !rst_n || vis_fix_ok);
`else
  a_env_op :
  assume property (@(posedge i_clk) disable iff (!rst_n) i_op_valid |-> op_legal(i_op));

  a_env_malformed :
  assume property (@(posedge i_clk) disable iff (!rst_n) i_in.malformed |-> i_in.error);

  a_slot_fixed :
  assume property (@(posedge i_clk) disable iff (!rst_n) slot_fixed);

  a_vis_fixed :
  assume property (@(posedge i_clk) disable iff (!rst_n) vis_fixed);

  a_slot_lookup :
  assert property (@(posedge i_clk) disable iff (!rst_n) slot_lookup_ok);

  a_vis_lookup :
  assert property (@(posedge i_clk) disable iff (!rst_n) vis_lookup_ok);

  a_slot_read :
  assert property (@(posedge i_clk) disable iff (!rst_n) slot_fix_ok);

  a_vis_read :
  assert property (@(posedge i_clk) disable iff (!rst_n) vis_fix_ok);
`endif

endmodule
