// One tree pipeline: root select, NODE_STAGES node levels and the leaf read
//
// A lookup takes the root of its generation in T0 and walks one level every
// three cycles. Levels that do not hold its next node pass it through, so
// internal children may sit several levels down. The access register applies
// one table operation at a time in a cycle where the SRAMs it touches have no
// lookup, and answers three cycles later.
module cla_tree
  import cla_pkg::*;
  import cla_layout_pkg::*;
  import cla_ecc_pkg::*;
  import cla_tree_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned TREE_ID       = 0
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    input  logic                                   i_gen,
    input  logic      [NODE_STAGES-1:0][KEY_W-1:0] i_level_key,
    output tree_out_t                              o_out,
    input  logic                                   i_acc_valid,
    // Only the fields and low data bits of this unit's tables are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  acc_op_t                                i_acc_op,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   o_acc_ready,
    output logic                                   o_ret_valid,
    output acc_ret_t                               o_ret,
    output logic                                   o_clear_done
);

  localparam int unsigned NODE_WORD_W = ecc_word_w(NODE_W);
  localparam int unsigned BASE_WORD_W = ecc_word_w(BASE_W);
  localparam int unsigned LEAF_WORD_W = ecc_word_w(LEAF_W);

  if (TREE_ID >= NUM_TREES) begin : g_bad_id
    $error("cla_tree: TREE_ID %0d is not below NUM_TREES %0d", TREE_ID, NUM_TREES);
  end

  // ---------------------------------------------------------------------------
  // Memory clear
  // ---------------------------------------------------------------------------
  logic                  clearing_r;
  logic                  clear_done_r;
  logic [LEAF_IDX_W-1:0] clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b1;
      clear_done_r <= 1'b0;
      clear_addr_r <= '0;
    end else if (clearing_r) begin
      clear_addr_r <= clear_addr_r + 1'b1;
      if (clear_addr_r == LEAF_IDX_W'(LEAVES_PER_TREE - 1)) begin
        clearing_r   <= 1'b0;
        clear_done_r <= 1'b1;
      end
    end
  end

  assign o_clear_done = clear_done_r;

  // ---------------------------------------------------------------------------
  // Access register
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ACC_IDLE   = 3'd0,
    ACC_ENCODE = 3'd1,
    ACC_APPLY  = 3'd2,
    ACC_READ   = 3'd3,
    ACC_FIX    = 3'd4,
    ACC_RETURN = 3'd5
  } acc_state_e;

  acc_state_e                   acc_state_r;
  table_e                       acc_table_r;
  logic       [    LEVEL_W-1:0] acc_stage_r;
  logic       [ LEAF_IDX_W-1:0] acc_index_r;
  logic                         acc_gen_r;
  logic                         acc_write_a_r;
  logic                         acc_write_b_r;
  logic                         acc_read_r;
  inject_e                      acc_inject_r;
  logic       [     NODE_W-1:0] acc_data_a_r;
  logic       [     BASE_W-1:0] acc_data_b_r;
  logic       [NODE_WORD_W-1:0] acc_node_word_r;
  logic       [BASE_WORD_W-1:0] acc_base_word_r;
  logic       [LEAF_WORD_W-1:0] acc_leaf_word_r;
  logic                         acc_applied;
  logic                         acc_is_level;
  logic                         acc_is_leaf;

  assign o_acc_ready  = clear_done_r && acc_state_r == ACC_IDLE;
  assign acc_is_level = acc_table_r == TBL_NODE || acc_table_r == TBL_BASE;
  assign acc_is_leaf  = acc_table_r == TBL_LEAF;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_state_r <= ACC_IDLE;
    end else begin
      case (acc_state_r)
        ACC_IDLE:   if (i_acc_valid) acc_state_r <= ACC_ENCODE;
        ACC_ENCODE: acc_state_r <= ACC_APPLY;
        ACC_APPLY:  if (acc_applied) acc_state_r <= ACC_READ;
        ACC_READ:   acc_state_r <= ACC_FIX;
        ACC_FIX:    acc_state_r <= ACC_RETURN;
        default:    acc_state_r <= ACC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_state_r == ACC_IDLE && i_acc_valid) begin
      acc_table_r   <= i_acc_op.table_sel;
      acc_stage_r   <= i_acc_op.stage;
      acc_index_r   <= i_acc_op.index[LEAF_IDX_W-1:0];
      acc_gen_r     <= i_acc_op.gen;
      acc_write_a_r <= i_acc_op.write_a;
      acc_write_b_r <= i_acc_op.write_b;
      acc_read_r    <= i_acc_op.read;
      acc_inject_r  <= i_acc_op.inject;
      acc_data_a_r  <= i_acc_op.data_a[NODE_W-1:0];
      acc_data_b_r  <= i_acc_op.data_b[BASE_W-1:0];
    end
  end

  // Encoding, then the injected flips of the test aid
  logic [NODE_WORD_W-1:0] node_encoded;
  logic [BASE_WORD_W-1:0] base_encoded;
  logic [LEAF_WORD_W-1:0] leaf_encoded;
  logic [            1:0] inject_flip;

  cla_ecc_enc #(
      .DATA_W(NODE_W)
  ) u_node_enc (
      .i_data(acc_data_a_r),
      .o_word(node_encoded)
  );

  cla_ecc_enc #(
      .DATA_W(BASE_W)
  ) u_base_enc (
      .i_data(acc_data_b_r),
      .o_word(base_encoded)
  );

  cla_ecc_enc #(
      .DATA_W(LEAF_W)
  ) u_leaf_enc (
      .i_data(acc_data_a_r[LEAF_W-1:0]),
      .o_word(leaf_encoded)
  );

  always_comb begin
    case (acc_inject_r)
      INJECT_SINGLE: inject_flip = 2'b01;
      INJECT_DOUBLE: inject_flip = 2'b11;
      default:       inject_flip = 2'b00;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (acc_state_r == ACC_ENCODE) begin
      acc_node_word_r <= node_encoded ^ NODE_WORD_W'(inject_flip);
      acc_base_word_r <= base_encoded ^ BASE_WORD_W'(inject_flip);
      acc_leaf_word_r <= leaf_encoded ^ LEAF_WORD_W'(inject_flip);
    end
  end

  // Root registers, written at once. The first walk of each root is decoded
  // as it is written, so T0 only selects it.
  root_t [1:0] root_r;
  walk_t [1:0] root_walk_r;

  function automatic walk_t start_walk(input root_t root);
    walk_t walk;
    walk = '0;
    if (!root.valid) begin
      walk.kind = WALK_MISS;
    end else if (root.is_leaf) begin
      walk.kind  = WALK_LEAF;
      walk.index = root.index;
    end else if (root.level >= LEVEL_W'(NODE_STAGES) || root.index >= level_size(
            NODE_STAGES, root.level
        )) begin
      walk.kind = WALK_ERROR;
      walk.malformed = 1'b1;
    end else begin
      walk.kind      = WALK_NODE;
      walk.level     = root.level;
      walk.index     = root.index;
      walk.read_here = root.level == '0;
    end
    return walk;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_r      <= '0;
      root_walk_r <= {2{start_walk('0)}};
    end else if (acc_state_r == ACC_APPLY && acc_table_r == TBL_ROOT && acc_write_b_r) begin
      root_r[acc_gen_r]      <= root_t'(acc_data_b_r[ROOT_W-1:0]);
      root_walk_r[acc_gen_r] <= start_walk(root_t'(acc_data_b_r[ROOT_W-1:0]));
    end
  end

  // ---------------------------------------------------------------------------
  // Root select in T0
  // ---------------------------------------------------------------------------
  walk_t walk_0;

  always_comb begin
    walk_0 = '0;
    walk_0.kind = WALK_MISS;
    if (i_valid) walk_0 = root_walk_r[i_gen];
    walk_0.valid = i_valid;
    walk_0.gen   = i_gen;
  end

  // ---------------------------------------------------------------------------
  // Node levels
  // ---------------------------------------------------------------------------
  // The per-level returns are padded to a power of two, so the access
  // select never reads past the array.
  localparam int unsigned LEVEL_SEL_W = NODE_STAGES > 1 ? $clog2(NODE_STAGES) : 1;
  localparam int unsigned LEVEL_SLOTS = 1 << LEVEL_SEL_W;

  walk_t [  NODE_STAGES:0]                         walk_link;
  logic  [LEVEL_SLOTS-1:0]                         level_applied;
  logic  [LEVEL_SLOTS-1:0][NODE_W-1:0]             level_node_data;
  logic  [LEVEL_SLOTS-1:0]                         level_node_corrected;
  logic  [LEVEL_SLOTS-1:0]                         level_node_uncorrectable;
  logic  [LEVEL_SLOTS-1:0][       1:0][BASE_W-1:0] level_base_data;
  logic  [LEVEL_SLOTS-1:0][       1:0]             level_base_corrected;
  logic  [LEVEL_SLOTS-1:0][       1:0]             level_base_uncorrectable;

  for (genvar l = NODE_STAGES; l < LEVEL_SLOTS; l++) begin : g_level_pad
    assign level_applied[l]            = 1'b0;
    assign level_node_data[l]          = '0;
    assign level_node_corrected[l]     = 1'b0;
    assign level_node_uncorrectable[l] = 1'b0;
    assign level_base_data[l]          = '0;
    assign level_base_corrected[l]     = '0;
    assign level_base_uncorrectable[l] = '0;
  end

  assign walk_link[0] = walk_0;

  // Level access strobes, decoded in the encode cycle. The small levels keep
  // their words in flops, where these strobes fan out to every bit.
  logic [NODE_STAGES-1:0] level_target_r;
  logic                   level_node_write_r;
  logic                   level_node_read_r;
  logic                   level_base_write_r;
  logic                   level_base_read_r;

  always_ff @(posedge i_clk) begin
    if (acc_state_r == ACC_ENCODE) begin
      for (int l = 0; l < NODE_STAGES; l++) begin
        level_target_r[l] <= acc_is_level && acc_stage_r == LEVEL_W'(l);
      end
      level_node_write_r <= acc_table_r == TBL_NODE && acc_write_a_r;
      level_node_read_r  <= acc_table_r == TBL_NODE && acc_read_r;
      level_base_write_r <= acc_table_r == TBL_NODE && acc_write_b_r;
      level_base_read_r  <= acc_table_r == TBL_BASE && acc_read_r;
    end
  end

  for (genvar l = 0; l < NODE_STAGES; l++) begin : g_level
    logic acc_valid;

    assign acc_valid = acc_state_r == ACC_APPLY && level_target_r[l];

    cla_tree_level #(
        .NODE_STAGES(NODE_STAGES),
        .LEVEL      (l)
    ) u_level (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_walk              (walk_link[l]),
        .i_key               (i_level_key[l]),
        .o_walk              (walk_link[l+1]),
        .i_clear             (clearing_r),
        .i_clear_addr        (clear_addr_r),
        .i_acc_valid         (acc_valid),
        .i_acc_node_write    (level_node_write_r),
        .i_acc_node_read     (level_node_read_r),
        .i_acc_base_write    (level_base_write_r),
        .i_acc_base_read     (level_base_read_r),
        .i_acc_gen           (acc_gen_r),
        .i_acc_index         (acc_index_r[NODE_IDX_W-1:0]),
        .i_acc_node_word     (acc_node_word_r),
        .i_acc_base_word     (acc_base_word_r),
        .o_acc_applied       (level_applied[l]),
        .o_node_data         (level_node_data[l]),
        .o_node_corrected    (level_node_corrected[l]),
        .o_node_uncorrectable(level_node_uncorrectable[l]),
        .o_base_data         (level_base_data[l]),
        .o_base_corrected    (level_base_corrected[l]),
        .o_base_uncorrectable(level_base_uncorrectable[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Leaf
  // ---------------------------------------------------------------------------
  logic              leaf_acc_valid;
  logic              leaf_applied;
  logic [LEAF_W-1:0] leaf_data;
  logic              leaf_corrected;
  logic              leaf_uncorrectable;

  assign leaf_acc_valid = acc_state_r == ACC_APPLY && acc_is_leaf;

  cla_tree_leaf #(
      .NUM_TREES    (NUM_TREES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_leaf (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_walk              (walk_link[NODE_STAGES]),
      .o_out               (o_out),
      .i_clear             (clearing_r),
      .i_clear_addr        (clear_addr_r),
      .i_acc_valid         (leaf_acc_valid),
      .i_acc_write         (acc_write_a_r),
      .i_acc_index         (acc_index_r),
      .i_acc_word          (acc_leaf_word_r),
      .o_acc_applied       (leaf_applied),
      .o_leaf_data         (leaf_data),
      .o_leaf_corrected    (leaf_corrected),
      .o_leaf_uncorrectable(leaf_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Apply and return
  // ---------------------------------------------------------------------------
  logic                   level_hit;
  logic [LEVEL_SEL_W-1:0] level_sel;

  assign level_hit = acc_stage_r < LEVEL_W'(NODE_STAGES);
  assign level_sel = acc_stage_r[LEVEL_SEL_W-1:0];

  always_comb begin
    acc_applied = 1'b1;
    if (acc_is_level) acc_applied = level_hit && level_applied[level_sel];
    if (acc_is_leaf) acc_applied = leaf_applied;
  end

  // Read data is corrected in the unit two cycles after the read
  acc_ret_t ret;

  always_comb begin
    ret = '0;
    if (acc_read_r) begin
      case (acc_table_r)
        TBL_NODE: begin
          if (level_hit) begin
            ret.data = DATA_A_W'(level_node_data[level_sel]);
            ret.corrected = level_node_corrected[level_sel];
            ret.uncorrectable = level_node_uncorrectable[level_sel];
          end
        end
        TBL_BASE: begin
          if (level_hit) begin
            ret.data = DATA_A_W'(level_base_data[level_sel][acc_gen_r]);
            ret.corrected = level_base_corrected[level_sel][acc_gen_r];
            ret.uncorrectable = level_base_uncorrectable[level_sel][acc_gen_r];
          end
        end
        TBL_LEAF: begin
          ret.data = DATA_A_W'(leaf_data);
          ret.corrected = leaf_corrected;
          ret.uncorrectable = leaf_uncorrectable;
        end
        TBL_ROOT: ret.data = DATA_A_W'(root_r[acc_gen_r]);
        default:  ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_state_r == ACC_FIX) o_ret <= ret;
  end

  assign o_ret_valid = acc_state_r == ACC_RETURN;

  // Assertions
`ifndef SYNTHESIS
  a_acc_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> o_acc_ready);

  a_acc_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> i_acc_op.table_sel inside {TBL_NODE, TBL_BASE, TBL_LEAF, TBL_ROOT});

  a_acc_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid && i_acc_op.table_sel inside {TBL_NODE, TBL_BASE} |->
      32'(i_acc_op.stage) < NODE_STAGES &&
      32'(i_acc_op.index) < level_depth(
      NODE_STAGES, 32'(i_acc_op.stage)
  ));

  a_acc_leaf_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid && i_acc_op.table_sel == TBL_LEAF |-> 32'(i_acc_op.index) < LEAVES_PER_TREE);

  a_acc_read_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> i_acc_op.read != (i_acc_op.write_a || i_acc_op.write_b));

  a_no_lookup_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_done_r |-> !i_valid);

  a_ret_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |=> !o_ret_valid);

  a_clear_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear_done |=> o_clear_done);
`endif

endmodule
