// Scrub and host writes of one tree: the words of one level and of the leaf
module cla_scrub_tree_fv
  import cla_pkg::*;
  import cla_ecc_pkg::*;
  import cla_tree_pkg::*;
#(
    parameter int unsigned NODE_STAGES = 4,
    parameter int unsigned LEVEL       = 0
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_valid,
    input logic                                 i_gen,
    input logic    [NODE_STAGES-1:0][KEY_W-1:0] i_level_key,
    input logic                                 i_op_valid,
    input acc_op_t                              i_op,
    input logic                                 i_cancel,
    input logic    [           15:0]            i_watch_node,
    input logic    [           15:0]            i_watch_leaf
);

  localparam int unsigned NUM_TREES = 1;
  localparam int unsigned BUCKET_STAGES = 2;
  localparam int unsigned LEVEL_DEPTH = level_depth(NODE_STAGES, LEVEL);
  localparam int unsigned NODE_ADDR_W = LEVEL_DEPTH > 1 ? $clog2(LEVEL_DEPTH) : 1;
  localparam int unsigned LEAF_ADDR_W = LEAVES_PER_TREE > 1 ? $clog2(LEAVES_PER_TREE) : 1;

  // Reset in the first cycle, and whenever the input asks for it
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && i_rst_n;

  // Legal ops, as cla_gen sends them to a tree
  function automatic logic op_legal(input acc_op_t op);
    logic legal;
    legal = op.inject == INJECT_NONE && !op.clear &&
        2'(op.read) + 2'(op.write_a || op.write_b) + 2'(op.scrub) == 2'd1;
    case (op.table_sel)
      TBL_NODE, TBL_BASE:
      legal = legal && 32'(op.stage) < NODE_STAGES &&
          32'(op.index) < level_depth(NODE_STAGES, 32'(op.stage));
      TBL_LEAF: legal = legal && 32'(op.index) < LEAVES_PER_TREE;
      TBL_ROOT: ;
      default: legal = 1'b0;
    endcase
    return legal;
  endfunction

  // Tree
  logic      clear_done;
  logic      acc_ready;
  logic      acc_valid;
  logic      ret_valid;
  acc_ret_t  ret;
  tree_out_t out;

  assign acc_valid = i_op_valid && acc_ready;

  cla_tree #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .TREE_ID      (0)
  ) u_tree (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_valid     (i_valid && clear_done),
      .i_gen       (i_gen),
      .i_level_key (i_level_key),
      .o_out       (out),
      .i_acc_valid (acc_valid),
      .i_acc_op    (i_op),
      .o_acc_ready (acc_ready),
      .i_acc_cancel(i_cancel),
      .o_ret_valid (ret_valid),
      .o_ret       (ret),
      .o_clear_done(clear_done)
  );

  // Watched words, chosen at reset
  logic [NODE_ADDR_W-1:0] watch_node_r;
  logic [LEAF_ADDR_W-1:0] watch_leaf_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_node_r <= i_watch_node[NODE_ADDR_W-1:0];
      watch_leaf_r <= i_watch_leaf[LEAF_ADDR_W-1:0];
    end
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
  function automatic logic names_level(input acc_op_t op, input logic [NODE_ADDR_W-1:0] watch);
    return 32'(op.stage) == LEVEL && op.index == 16'(watch);
  endfunction

  function automatic logic names_leaf(input acc_op_t op, input logic [LEAF_ADDR_W-1:0] watch);
    return op.table_sel == TBL_LEAF && op.index == 16'(watch);
  endfunction

  logic       node_host;
  logic       node_scrub;
  logic       node_read;
  logic       node_offer;
  logic [1:0] base_host;
  logic [1:0] base_scrub;
  logic [1:0] base_read;
  logic [1:0] base_offer;
  logic       leaf_host;
  logic       leaf_scrub;
  logic       leaf_read;
  logic       leaf_offer;

  assign node_host = op_held_r && op_r.table_sel == TBL_NODE && op_r.write_a && names_level(
      op_r, watch_node_r
  );
  assign node_scrub = op_held_r && op_r.table_sel == TBL_NODE && op_r.scrub && names_level(
      op_r, watch_node_r
  );
  assign node_read = op_held_r && op_r.table_sel == TBL_NODE && op_r.read && names_level(
      op_r, watch_node_r
  );
  assign node_offer = i_op_valid && !acc_ready && i_op.table_sel == TBL_NODE && i_op.write_a &&
      names_level(
      i_op, watch_node_r
  );

  for (genvar g = 0; g < 2; g++) begin : g_base_op
    assign base_host[g] = op_held_r && op_r.table_sel inside {TBL_NODE, TBL_BASE} &&
        op_r.write_b && op_r.gen == 1'(g) && names_level(
        op_r, watch_node_r
    );
    assign base_scrub[g] = op_held_r && op_r.table_sel == TBL_BASE && op_r.scrub &&
        op_r.gen == 1'(g) && names_level(
        op_r, watch_node_r
    );
    assign base_read[g] = op_held_r && op_r.table_sel == TBL_BASE && op_r.read &&
        op_r.gen == 1'(g) && names_level(
        op_r, watch_node_r
    );
    assign base_offer[g] = i_op_valid && !acc_ready && i_op.table_sel inside {TBL_NODE, TBL_BASE} &&
        i_op.write_b && i_op.gen == 1'(g) && names_level(
        i_op, watch_node_r
    );
  end

  assign leaf_host  = op_held_r && op_r.write_a && names_leaf(op_r, watch_leaf_r);
  assign leaf_scrub = op_held_r && op_r.scrub && names_leaf(op_r, watch_leaf_r);
  assign leaf_read  = op_held_r && op_r.read && names_leaf(op_r, watch_leaf_r);
  assign leaf_offer = i_op_valid && !acc_ready && i_op.write_a && names_leaf(i_op, watch_leaf_r);

  // Shadows of the watched level's content and bases
  localparam int unsigned NODE_WORD_W = ecc_word_w(NODE_W);
  localparam int unsigned BASE_WORD_W = ecc_word_w(BASE_W);
  localparam int unsigned LEAF_WORD_W = ecc_word_w(LEAF_W);

  logic                                    node_read_known;
  logic [NODE_WORD_W-1:0]                  node_read_word;
  logic                                    node_access_known;
  logic [NODE_WORD_W-1:0]                  node_access_word;
  logic [            1:0]                  base_read_known;
  logic [            1:0][BASE_WORD_W-1:0] base_read_word;
  logic [            1:0]                  base_access_known;
  logic [            1:0][BASE_WORD_W-1:0] base_access_word;

  cla_scrub_word_fv #(
      .DATA_W(NODE_W),
      .ADDR_W(NODE_ADDR_W)
  ) u_node_word (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_clear        (!clear_done),
      .i_watch        (watch_node_r),
      .i_cs           (u_tree.g_level[LEVEL].u_level.u_node_ram.i_cs),
      .i_we           (u_tree.g_level[LEVEL].u_level.u_node_ram.i_we),
      .i_addr         (u_tree.g_level[LEVEL].u_level.u_node_ram.i_addr),
      .i_wdata        (u_tree.g_level[LEVEL].u_level.u_node_ram.i_wdata),
      .i_rdata        (u_tree.g_level[LEVEL].u_level.u_node_ram.o_rdata),
      .i_stored       (u_tree.g_level[LEVEL].u_level.u_node_ram.mem[watch_node_r]),
      .i_upset_held   (u_tree.g_level[LEVEL].u_level.u_node_ram.upset_held[watch_node_r]),
      .i_lookup       (u_tree.g_level[LEVEL].u_level.node_busy),
      .i_host_write   (node_host),
      .i_host_data    (op_r.data_a[NODE_W-1:0]),
      .i_scrub        (node_scrub),
      .i_read         (node_read),
      .i_offer_write  (node_offer),
      .i_ret_valid    (ret_valid),
      .i_ret_cancelled(ret.cancelled),
      .o_read_known   (node_read_known),
      .o_read_word    (node_read_word),
      .o_access_known (node_access_known),
      .o_access_word  (node_access_word)
  );

  cla_scrub_word_fv #(
      .DATA_W(BASE_W),
      .ADDR_W(NODE_ADDR_W)
  ) u_base0_word (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_clear(!clear_done),
      .i_watch(watch_node_r),
      .i_cs(u_tree.g_level[LEVEL].u_level.g_base_ram[0].u_base_ram.i_cs),
      .i_we(u_tree.g_level[LEVEL].u_level.g_base_ram[0].u_base_ram.i_we),
      .i_addr(u_tree.g_level[LEVEL].u_level.g_base_ram[0].u_base_ram.i_addr),
      .i_wdata(u_tree.g_level[LEVEL].u_level.g_base_ram[0].u_base_ram.i_wdata),
      .i_rdata(u_tree.g_level[LEVEL].u_level.g_base_ram[0].u_base_ram.o_rdata),
      .i_stored(u_tree.g_level[LEVEL].u_level.g_base_ram[0].u_base_ram.mem[watch_node_r]),
      .i_upset_held
      (u_tree.g_level[LEVEL].u_level.g_base_ram[0].u_base_ram.upset_held[watch_node_r]),
      .i_lookup(u_tree.g_level[LEVEL].u_level.base_busy[0]),
      .i_host_write(base_host[0]),
      .i_host_data(op_r.data_b[BASE_W-1:0]),
      .i_scrub(base_scrub[0]),
      .i_read(base_read[0]),
      .i_offer_write(base_offer[0]),
      .i_ret_valid(ret_valid),
      .i_ret_cancelled(ret.cancelled),
      .o_read_known(base_read_known[0]),
      .o_read_word(base_read_word[0]),
      .o_access_known(base_access_known[0]),
      .o_access_word(base_access_word[0])
  );

  cla_scrub_word_fv #(
      .DATA_W(BASE_W),
      .ADDR_W(NODE_ADDR_W)
  ) u_base1_word (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_clear(!clear_done),
      .i_watch(watch_node_r),
      .i_cs(u_tree.g_level[LEVEL].u_level.g_base_ram[1].u_base_ram.i_cs),
      .i_we(u_tree.g_level[LEVEL].u_level.g_base_ram[1].u_base_ram.i_we),
      .i_addr(u_tree.g_level[LEVEL].u_level.g_base_ram[1].u_base_ram.i_addr),
      .i_wdata(u_tree.g_level[LEVEL].u_level.g_base_ram[1].u_base_ram.i_wdata),
      .i_rdata(u_tree.g_level[LEVEL].u_level.g_base_ram[1].u_base_ram.o_rdata),
      .i_stored(u_tree.g_level[LEVEL].u_level.g_base_ram[1].u_base_ram.mem[watch_node_r]),
      .i_upset_held
      (u_tree.g_level[LEVEL].u_level.g_base_ram[1].u_base_ram.upset_held[watch_node_r]),
      .i_lookup(u_tree.g_level[LEVEL].u_level.base_busy[1]),
      .i_host_write(base_host[1]),
      .i_host_data(op_r.data_b[BASE_W-1:0]),
      .i_scrub(base_scrub[1]),
      .i_read(base_read[1]),
      .i_offer_write(base_offer[1]),
      .i_ret_valid(ret_valid),
      .i_ret_cancelled(ret.cancelled),
      .o_read_known(base_read_known[1]),
      .o_read_word(base_read_word[1]),
      .o_access_known(base_access_known[1]),
      .o_access_word(base_access_word[1])
  );

  // Shadow of the watched leaf
  logic                   leaf_read_known;
  logic [LEAF_WORD_W-1:0] leaf_read_word;
  logic                   leaf_access_known;
  logic [LEAF_WORD_W-1:0] leaf_access_word;

  cla_scrub_word_fv #(
      .DATA_W(LEAF_W),
      .ADDR_W(LEAF_ADDR_W)
  ) u_leaf_word (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_clear        (!clear_done),
      .i_watch        (watch_leaf_r),
      .i_cs           (u_tree.u_leaf.u_leaf_ram.i_cs),
      .i_we           (u_tree.u_leaf.u_leaf_ram.i_we),
      .i_addr         (u_tree.u_leaf.u_leaf_ram.i_addr),
      .i_wdata        (u_tree.u_leaf.u_leaf_ram.i_wdata),
      .i_rdata        (u_tree.u_leaf.u_leaf_ram.o_rdata),
      .i_stored       (u_tree.u_leaf.u_leaf_ram.mem[watch_leaf_r]),
      .i_upset_held   (u_tree.u_leaf.u_leaf_ram.upset_held[watch_leaf_r]),
      .i_lookup       (u_tree.u_leaf.lookup_read),
      .i_host_write   (leaf_host),
      .i_host_data    (op_r.data_a[LEAF_W-1:0]),
      .i_scrub        (leaf_scrub),
      .i_read         (leaf_read),
      .i_offer_write  (leaf_offer),
      .i_ret_valid    (ret_valid),
      .i_ret_cancelled(ret.cancelled),
      .o_read_known   (leaf_read_known),
      .o_read_word    (leaf_read_word),
      .o_access_known (leaf_access_known),
      .o_access_word  (leaf_access_word)
  );

  // Lookups and access reads of the watched words, followed to the word
  // registers that the units correct
  walk_t                   level_walk;
  walk_t                   leaf_walk;
  logic                    level_lookup_r;
  logic                    level_gen_r;
  logic                    level_check_r;
  logic                    level_node_known_r;
  logic  [NODE_WORD_W-1:0] level_node_word_r;
  logic                    level_base_known_r;
  logic  [BASE_WORD_W-1:0] level_base_word_r;
  logic  [            1:0] leaf_lookup_r;
  logic                    leaf_known_r;
  logic  [LEAF_WORD_W-1:0] leaf_word_r;
  logic                    fix_state;

  assign level_walk = u_tree.walk_link[LEVEL];
  assign leaf_walk  = u_tree.walk_link[NODE_STAGES];
  assign fix_state  = u_tree.acc_state_r == 3'd4 && !u_tree.acc_writeback_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      level_lookup_r <= 1'b0;
      level_check_r  <= 1'b0;
      leaf_lookup_r  <= '0;
    end else begin
      level_lookup_r <= level_walk.read_here && level_walk.index == LEAF_IDX_W'(watch_node_r);
      level_check_r <= level_lookup_r;
      leaf_lookup_r <= {
        leaf_lookup_r[0],
        leaf_walk.valid && leaf_walk.kind == WALK_LEAF &&
                         leaf_walk.index == LEAF_IDX_W'(watch_leaf_r)
      };
    end
    level_gen_r <= level_walk.gen;
    if (level_lookup_r) begin
      level_node_known_r <= node_read_known;
      level_node_word_r  <= node_read_word;
      level_base_known_r <= base_read_known[level_gen_r];
      level_base_word_r  <= base_read_word[level_gen_r];
    end
    if (leaf_lookup_r[0]) begin
      leaf_known_r <= leaf_read_known;
      leaf_word_r  <= leaf_read_word;
    end
  end

  // Zero, or a single bit
  function automatic logic near_node(input logic [NODE_WORD_W-1:0] a,
                                     input logic [NODE_WORD_W-1:0] b);
    logic [NODE_WORD_W-1:0] delta;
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

  function automatic logic near_base(input logic [BASE_WORD_W-1:0] a,
                                     input logic [BASE_WORD_W-1:0] b);
    logic [BASE_WORD_W-1:0] delta;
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

  function automatic logic near_leaf(input logic [LEAF_WORD_W-1:0] a,
                                     input logic [LEAF_WORD_W-1:0] b);
    logic [LEAF_WORD_W-1:0] delta;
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

  // Properties of the lookups and reads
  logic level_node_ok;
  logic level_base_ok;
  logic leaf_lookup_ok;
  logic node_fix_ok;
  logic base_fix_ok;
  logic leaf_fix_ok;

  assign level_node_ok = !level_check_r || !level_node_known_r || near_node(
      u_tree.g_level[LEVEL].u_level.node_word_r, level_node_word_r
  );
  assign level_base_ok = !level_check_r || !level_base_known_r || near_base(
      u_tree.g_level[LEVEL].u_level.lookup_base_word_r, level_base_word_r
  );
  assign leaf_lookup_ok = !leaf_lookup_r[1] || !leaf_known_r || near_leaf(
      u_tree.u_leaf.leaf_word_r, leaf_word_r
  );
  assign node_fix_ok = !fix_state || !(node_read || node_scrub) || !node_access_known || near_node(
      u_tree.g_level[LEVEL].u_level.node_word_r, node_access_word
  );
  always_comb begin
    base_fix_ok = 1'b1;
    for (int g = 0; g < 2; g++) begin
      if (fix_state && (base_read[g] || base_scrub[g]) && base_access_known[g] && !near_base(
              u_tree.g_level[LEVEL].u_level.base_word_r[g], base_access_word[g]
          ))
        base_fix_ok = 1'b0;
    end
  end
  assign leaf_fix_ok = !fix_state || !(leaf_read || leaf_scrub) || !leaf_access_known || near_leaf(
      u_tree.u_leaf.leaf_word_r, leaf_access_word
  );

  // Corrected words of the access path. Each correction register that holds a
  // read of a watched word gives that word's data. The provers take this as
  // an assumption on cut decoder outputs, because proving SECDED for every
  // data word in every step did not fit the time. The simulator checks it on
  // the real decoders.
  logic                                    node_holds_r;
  logic [NODE_WORD_W-1:0]                  node_holds_word_r;
  logic [            1:0]                  base_holds_r;
  logic [            1:0][BASE_WORD_W-1:0] base_holds_word_r;
  logic                                    leaf_holds_r;
  logic [LEAF_WORD_W-1:0]                  leaf_holds_word_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      node_holds_r <= 1'b0;
      base_holds_r <= '0;
      leaf_holds_r <= 1'b0;
    end else begin
      if (u_tree.g_level[LEVEL].u_level.node_read_r) begin
        node_holds_r      <= node_read_known;
        node_holds_word_r <= node_read_word;
      end
      for (int g = 0; g < 2; g++) begin
        if (u_tree.g_level[LEVEL].u_level.base_read_r[g]) begin
          base_holds_r[g]      <= base_read_known[g];
          base_holds_word_r[g] <= base_read_word[g];
        end
      end
      if (u_tree.u_leaf.leaf_read_r) begin
        leaf_holds_r      <= leaf_read_known;
        leaf_holds_word_r <= leaf_read_word;
      end
    end
  end

  logic node_fixed;
  logic base_fixed;
  logic leaf_fixed;

  assign node_fixed = !node_holds_r ||
      u_tree.g_level[LEVEL].u_level.o_node_data == node_holds_word_r[NODE_W-1:0];
  assign base_fixed = (!base_holds_r[0] ||
      u_tree.g_level[LEVEL].u_level.o_base_data[0] == base_holds_word_r[0][BASE_W-1:0]) &&
      (!base_holds_r[1] ||
      u_tree.g_level[LEVEL].u_level.o_base_data[1] == base_holds_word_r[1][BASE_W-1:0]);
  assign leaf_fixed = !leaf_holds_r || u_tree.u_leaf.o_leaf_data == leaf_holds_word_r[LEAF_W-1:0];

  // Environment: lookups only after the clear, at indices inside their SRAM
  logic env_level_walk;
  logic env_leaf_walk;

  assign env_level_walk = (clear_done || !level_walk.valid && !level_walk.read_here) &&
      (!level_walk.read_here || (level_walk.valid && level_walk.kind == WALK_NODE &&
       32'(level_walk.level) == LEVEL && 32'(level_walk.index) < LEVEL_DEPTH));
  assign env_leaf_walk = (clear_done || !leaf_walk.valid) &&
      (!(leaf_walk.valid && leaf_walk.kind == WALK_LEAF) ||
       32'(leaf_walk.index) < LEAVES_PER_TREE);

`ifdef FORMAL
  always_comb begin
    if (!rst_n) begin
      assume (32'(i_watch_node[NODE_ADDR_W-1:0]) < LEVEL_DEPTH);
      assume (32'(i_watch_leaf[LEAF_ADDR_W-1:0]) < LEAVES_PER_TREE);
    end
    if (i_op_valid) assume (op_legal(i_op));
    if (rst_n) begin
      assume (env_level_walk);
      assume (env_leaf_walk);
      assume (node_fixed);
      assume (base_fixed);
      assume (leaf_fixed);
    end
  end

  // Lookups and reads correct from words within one bit of the shadow
  f_level_lookup_node :
  assert property (@(posedge i_clk) !rst_n || level_node_ok);

  f_level_lookup_base :
  assert property (@(posedge i_clk) !rst_n || level_base_ok);

  f_level_read_node :
  assert property (@(posedge i_clk) !rst_n || node_fix_ok);

  f_level_read_base :
  assert property (@(posedge i_clk) !rst_n || base_fix_ok);

  f_leaf_lookup :
  assert property (@(posedge i_clk) !rst_n || leaf_lookup_ok);

  f_leaf_read :
  assert property (@(posedge i_clk) !rst_n || leaf_fix_ok);
`else
  a_env_op :
  assume property (@(posedge i_clk) disable iff (!rst_n) i_op_valid |-> op_legal(i_op));

  a_env_level_walk :
  assume property (@(posedge i_clk) disable iff (!rst_n) env_level_walk);

  a_env_leaf_walk :
  assume property (@(posedge i_clk) disable iff (!rst_n) env_leaf_walk);

  a_node_fixed :
  assume property (@(posedge i_clk) disable iff (!rst_n) node_fixed);

  a_base_fixed :
  assume property (@(posedge i_clk) disable iff (!rst_n) base_fixed);

  a_leaf_fixed :
  assume property (@(posedge i_clk) disable iff (!rst_n) leaf_fixed);

  a_level_lookup_node :
  assert property (@(posedge i_clk) disable iff (!rst_n) level_node_ok);

  a_level_lookup_base :
  assert property (@(posedge i_clk) disable iff (!rst_n) level_base_ok);

  a_level_read_node :
  assert property (@(posedge i_clk) disable iff (!rst_n) node_fix_ok);

  a_level_read_base :
  assert property (@(posedge i_clk) disable iff (!rst_n) base_fix_ok);

  a_leaf_lookup :
  assert property (@(posedge i_clk) disable iff (!rst_n) leaf_lookup_ok);

  a_leaf_read :
  assert property (@(posedge i_clk) disable iff (!rst_n) leaf_fix_ok);
`endif

endmodule
