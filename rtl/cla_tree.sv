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
    input  logic                                   i_acc_cancel,
    output logic                                   o_ret_valid,
    output acc_ret_t                               o_ret,
    output logic                                   o_clear_done
);

  localparam int unsigned NODE_WORD_W = ecc_word_w(NODE_W);
  localparam int unsigned BASE_WORD_W = ecc_word_w(BASE_W);
  localparam int unsigned LEAF_WORD_W = ecc_word_w(LEAF_W);
  localparam int unsigned ROOT_WORD_W = ecc_word_w(ROOT_W);
  localparam int unsigned ROOT_CHECK_W = ecc_check_w(ROOT_W);

  if (TREE_ID >= NUM_TREES) begin : g_bad_id
    $error("cla_tree: TREE_ID %0d is not below NUM_TREES %0d", TREE_ID, NUM_TREES);
  end

  // ---------------------------------------------------------------------------
  // Memory clear
  // ---------------------------------------------------------------------------
  logic                  clearing_r;
  logic                  clearing_nxt;
  logic                  clear_done_r;
  logic [LEAF_IDX_W-1:0] clear_addr_r;
  logic [LEAF_IDX_W-1:0] clear_addr_nxt;
  logic                  clear_last;

  assign clear_last = clear_addr_r == LEAF_IDX_W'(LEAVES_PER_TREE - 1);
  assign clearing_nxt = clearing_r && !clear_last;
  assign clear_addr_nxt = clearing_r ? clear_addr_r + 1'b1 : clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b1;
      clear_done_r <= 1'b0;
      clear_addr_r <= '0;
    end else begin
      clearing_r   <= clearing_nxt;
      clear_addr_r <= clear_addr_nxt;
      if (clearing_r && clear_last) begin
        clear_done_r <= 1'b1;
      end
    end
  end

  assign o_clear_done = clear_done_r;

  // ---------------------------------------------------------------------------
  // Access register
  // ---------------------------------------------------------------------------
  // A scrub reads like a TBL_RD. When it corrected a bit, the corrected data
  // goes back through the encode and apply states as a write, and the return
  // keeps the flags of the read.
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
  logic                         acc_scrub_r;
  logic                         acc_writeback_r;
  inject_e                      acc_inject_r;
  logic       [     NODE_W-1:0] acc_data_a_r;
  logic       [     BASE_W-1:0] acc_data_b_r;
  logic       [LEAF_WORD_W-1:0] acc_leaf_word_r;
  logic       [ROOT_WORD_W-1:0] acc_root_word_r;
  logic                         acc_applied;
  logic                         acc_is_level;
  logic                         acc_is_leaf;
  logic                         acc_cancel;
  logic                         acc_writeback;
  logic                         acc_fix_scrub;
  acc_ret_t                     ret;
  logic                         scrub_corrected_r;
  logic                         scrub_uncorrectable_r;
  logic       [ SYNDROME_W-1:0] scrub_syndrome_r;

  assign o_acc_ready  = clear_done_r && acc_state_r == ACC_IDLE;
  assign acc_is_level = acc_table_r == TBL_NODE || acc_table_r == TBL_BASE;
  assign acc_is_leaf  = acc_table_r == TBL_LEAF;

  // A scrub that has not read yet gives way to a cancel. Once the read is
  // applied the cancel is ignored.
  assign acc_cancel = i_acc_cancel && acc_scrub_r && !acc_writeback_r &&
      (acc_state_r == ACC_ENCODE || (acc_state_r == ACC_APPLY && !acc_applied));

  assign acc_fix_scrub = acc_state_r == ACC_FIX && acc_scrub_r && !acc_writeback_r;
  assign acc_writeback = acc_fix_scrub && ret.corrected && !ret.uncorrectable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_state_r <= ACC_IDLE;
    end else if (acc_cancel) begin
      acc_state_r <= ACC_RETURN;
    end else begin
      case (acc_state_r)
        ACC_IDLE:   if (i_acc_valid) acc_state_r <= ACC_ENCODE;
        ACC_ENCODE: acc_state_r <= ACC_APPLY;
        ACC_APPLY:  if (acc_applied) acc_state_r <= ACC_READ;
        ACC_READ:   acc_state_r <= ACC_FIX;
        ACC_FIX:    acc_state_r <= acc_writeback ? ACC_ENCODE : ACC_RETURN;
        default:    acc_state_r <= ACC_IDLE;
      endcase
    end
  end

  // A scrub in its fix state loads the flags of a write-back whether or not
  // it writes back, because the corrected flag comes too late for their
  // enables. Without a write-back the op returns and never reads them again.
  always_ff @(posedge i_clk) begin
    if (acc_state_r == ACC_IDLE && i_acc_valid) begin
      acc_table_r     <= i_acc_op.table_sel;
      acc_stage_r     <= i_acc_op.stage;
      acc_index_r     <= i_acc_op.index[LEAF_IDX_W-1:0];
      acc_gen_r       <= i_acc_op.gen;
      acc_write_a_r   <= i_acc_op.write_a;
      acc_write_b_r   <= i_acc_op.write_b;
      acc_read_r      <= i_acc_op.read || i_acc_op.scrub;
      acc_inject_r    <= i_acc_op.inject;
    end else if (acc_fix_scrub) begin
      acc_write_a_r   <= acc_table_r == TBL_NODE || acc_table_r == TBL_LEAF;
      acc_write_b_r   <= acc_table_r == TBL_BASE || acc_table_r == TBL_ROOT;
      acc_read_r      <= 1'b0;
      acc_inject_r    <= INJECT_NONE;
    end
  end

  // A scrub takes its read data in the fix state whether or not it writes it
  // back, because the corrected flag came too late for the enable of every
  // data bit. Without a write-back the data is not used again.
  always_ff @(posedge i_clk) begin
    if (acc_state_r == ACC_IDLE && i_acc_valid) begin
      acc_data_a_r <= i_acc_op.data_a[NODE_W-1:0];
      acc_data_b_r <= i_acc_op.data_b[BASE_W-1:0];
    end else if (acc_state_r == ACC_FIX && acc_scrub_r && !acc_writeback_r) begin
      acc_data_a_r <= ret.data[NODE_W-1:0];
      acc_data_b_r <= ret.data[BASE_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_scrub_r     <= 1'b0;
      acc_writeback_r <= 1'b0;
    end else if (acc_state_r == ACC_IDLE && i_acc_valid) begin
      acc_scrub_r     <= i_acc_op.scrub;
      acc_writeback_r <= 1'b0;
    end else if (acc_fix_scrub) begin
      acc_writeback_r <= 1'b1;
    end
  end

  // Encoding, then the injected flips of the test aid
  logic [NODE_WORD_W-1:0] node_encoded;
  logic [BASE_WORD_W-1:0] base_encoded;
  logic [LEAF_WORD_W-1:0] leaf_encoded;
  logic [ROOT_WORD_W-1:0] root_encoded;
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

  cla_ecc_enc #(
      .DATA_W(ROOT_W)
  ) u_root_enc (
      .i_data(acc_data_b_r[ROOT_W-1:0]),
      .o_word(root_encoded)
  );

  always_comb begin
    case (acc_inject_r)
      INJECT_SINGLE: inject_flip = 2'b01;
      INJECT_DOUBLE: inject_flip = 2'b11;
      default:       inject_flip = 2'b00;
    endcase
  end

  // The level words are reset to zero and stay zero until the clear is done,
  // so the levels write them during the clear without a select. A clear select
  // in front of the data pins fanned out to every level's macros.
  //
  // Each level keeps its own node and base words, loaded only for an op at
  // that level, so a word register drives the pins of one level. One shared
  // register drove some 40 macro pins and its own hold through a single net,
  // which missed the clock by 217 ps for the base word at 12 levels and for
  // the node word at 20.
  logic [NODE_STAGES-1:0][NODE_WORD_W-1:0] level_node_word_r;
  logic [NODE_STAGES-1:0][BASE_WORD_W-1:0] level_base_word_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NODE_STAGES; l++) begin
      if (!i_rst_n) begin
        level_node_word_r[l] <= '0;
        level_base_word_r[l] <= '0;
      end else if (acc_state_r == ACC_ENCODE && acc_is_level && acc_stage_r == LEVEL_W'(l)) begin
        level_node_word_r[l] <= node_encoded ^ NODE_WORD_W'(inject_flip);
        level_base_word_r[l] <= base_encoded ^ BASE_WORD_W'(inject_flip);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_state_r == ACC_ENCODE) begin
      acc_leaf_word_r <= leaf_encoded ^ LEAF_WORD_W'(inject_flip);
      acc_root_word_r <= root_encoded ^ ROOT_WORD_W'(inject_flip);
    end
  end

  // ---------------------------------------------------------------------------
  // Root registers
  // ---------------------------------------------------------------------------
  // The stored words are checked all the time, one cycle for the syndromes
  // and one for the correction and the first walk of each root, so T0 only
  // selects a register. A new root reaches the walk two cycles after it is
  // written, well before its write returns.
  logic [1:0][ROOT_WORD_W-1:0] root_word_r;
  logic [1:0][ROOT_WORD_W-1:0] root_stored_r;
  logic [1:0][ROOT_CHECK_W-1:0] root_syndrome_r;
  logic [1:0][ROOT_W-1:0] root_data;
  logic [1:0] root_corrected;
  logic [1:0] root_uncorrectable;
  logic [1:0][SYNDROME_W-1:0] root_first;
  root_t [1:0] root_r;
  logic [1:0] root_corrected_r;
  logic [1:0] root_uncorrectable_r;
  logic [1:0][SYNDROME_W-1:0] root_syndrome_first_r;
  walk_t [1:0] root_walk_r;

  function automatic walk_t start_walk(input root_t root, input logic corrected,
                                       input logic uncorrectable,
                                       input logic [SYNDROME_W-1:0] syndrome);
    walk_t walk;
    walk = '0;
    walk.loc.word = LOC_ROOT;
    walk.loc.syndrome = syndrome;
    if (uncorrectable) begin
      walk.kind = WALK_ERROR;
    end else if (!root.valid) begin
      walk.kind = WALK_MISS;
    end else if (root.is_leaf) begin
      walk.kind  = WALK_LEAF;
      walk.index = root.index;
    end else if (root.level >= LEVEL_W'(NODE_STAGES) || root.index >= level_size(
            NODE_STAGES, root.level
        )) begin
      walk.kind = WALK_ERROR;
      walk.malformed = 1'b1;
      walk.loc.syndrome = '0;
    end else begin
      walk.kind      = WALK_NODE;
      walk.level     = root.level;
      walk.index     = root.index;
      walk.read_here = root.level == '0;
    end
    walk.corrected = corrected && !uncorrectable;
    if (!corrected && !uncorrectable && walk.kind != WALK_ERROR) walk.loc = '0;
    return walk;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_word_r <= '0;
    end else if (acc_state_r == ACC_APPLY && acc_table_r == TBL_ROOT && acc_write_b_r) begin
      root_word_r[acc_gen_r] <= acc_root_word_r;
    end
  end

  for (genvar g = 0; g < 2; g++) begin : g_root
    logic [ROOT_CHECK_W-1:0] syndrome;

    cla_ecc_syn #(
        .DATA_W(ROOT_W)
    ) u_root_syn (
        .i_word    (root_word_r[g]),
        .o_syndrome(syndrome)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        root_stored_r[g]   <= '0;
        root_syndrome_r[g] <= '0;
      end else begin
        root_stored_r[g]   <= root_word_r[g];
        root_syndrome_r[g] <= syndrome;
      end
    end

    cla_ecc_fix #(
        .DATA_W(ROOT_W)
    ) u_root_fix (
        .i_word         (root_stored_r[g]),
        .i_syndrome     (root_syndrome_r[g]),
        .o_data         (root_data[g]),
        .o_corrected    (root_corrected[g]),
        .o_uncorrectable(root_uncorrectable[g])
    );

    assign root_first[g] = first_syndrome(ROOT_W, 64'(root_syndrome_r[g]));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        root_r[g]                <= '0;
        root_corrected_r[g]      <= 1'b0;
        root_uncorrectable_r[g]  <= 1'b0;
        root_syndrome_first_r[g] <= '0;
        root_walk_r[g]           <= start_walk('0, 1'b0, 1'b0, '0);
      end else begin
        root_r[g]                <= root_t'(root_data[g]);
        root_corrected_r[g]      <= root_corrected[g];
        root_uncorrectable_r[g]  <= root_uncorrectable[g];
        root_syndrome_first_r[g] <= root_first[g];
        root_walk_r[g] <= start_walk(
            root_t'(root_data[g]), root_corrected[g], root_uncorrectable[g], root_first[g]
        );
      end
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
  logic  [LEVEL_SLOTS-1:0][SYNDROME_W-1:0]         level_node_syndrome;
  logic  [LEVEL_SLOTS-1:0][       1:0][BASE_W-1:0] level_base_data;
  logic  [LEVEL_SLOTS-1:0][       1:0]             level_base_corrected;
  logic  [LEVEL_SLOTS-1:0][       1:0]             level_base_uncorrectable;
  logic  [LEVEL_SLOTS-1:0][       1:0][SYNDROME_W-1:0] level_base_syndrome;

  for (genvar l = NODE_STAGES; l < LEVEL_SLOTS; l++) begin : g_level_pad
    assign level_applied[l]            = 1'b0;
    assign level_node_data[l]          = '0;
    assign level_node_corrected[l]     = 1'b0;
    assign level_node_uncorrectable[l] = 1'b0;
    assign level_node_syndrome[l]      = '0;
    assign level_base_data[l]          = '0;
    assign level_base_corrected[l]     = '0;
    assign level_base_uncorrectable[l] = '0;
    assign level_base_syndrome[l]      = '0;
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
      level_base_write_r <= acc_is_level && acc_write_b_r;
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
        .i_clear_next        (clearing_nxt),
        .i_clear_addr_next   (clear_addr_nxt),
        .i_acc_valid         (acc_valid),
        .i_acc_node_write    (level_node_write_r),
        .i_acc_node_read     (level_node_read_r),
        .i_acc_base_write    (level_base_write_r),
        .i_acc_base_read     (level_base_read_r),
        .i_acc_gen           (acc_gen_r),
        .i_acc_index         (acc_index_r[NODE_IDX_W-1:0]),
        .i_acc_node_word     (level_node_word_r[l]),
        .i_acc_base_word     (level_base_word_r[l]),
        .o_acc_applied       (level_applied[l]),
        .o_node_data         (level_node_data[l]),
        .o_node_corrected    (level_node_corrected[l]),
        .o_node_uncorrectable(level_node_uncorrectable[l]),
        .o_node_syndrome     (level_node_syndrome[l]),
        .o_base_data         (level_base_data[l]),
        .o_base_corrected    (level_base_corrected[l]),
        .o_base_uncorrectable(level_base_uncorrectable[l]),
        .o_base_syndrome     (level_base_syndrome[l])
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
  logic [SYNDROME_W-1:0] leaf_syndrome;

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
      .o_leaf_uncorrectable(leaf_uncorrectable),
      .o_leaf_syndrome     (leaf_syndrome)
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

  // Read data is corrected in the unit two cycles after the read. The return
  // register loads every cycle and is only looked at with o_ret_valid.
  always_comb begin
    ret = '0;
    if (acc_read_r) begin
      case (acc_table_r)
        TBL_NODE: begin
          if (level_hit) begin
            ret.data = DATA_A_W'(level_node_data[level_sel]);
            ret.corrected = level_node_corrected[level_sel];
            ret.uncorrectable = level_node_uncorrectable[level_sel];
            ret.syndrome = level_node_syndrome[level_sel];
          end
        end
        TBL_BASE: begin
          if (level_hit) begin
            ret.data = DATA_A_W'(level_base_data[level_sel][acc_gen_r]);
            ret.corrected = level_base_corrected[level_sel][acc_gen_r];
            ret.uncorrectable = level_base_uncorrectable[level_sel][acc_gen_r];
            ret.syndrome = level_base_syndrome[level_sel][acc_gen_r];
          end
        end
        TBL_LEAF: begin
          ret.data = DATA_A_W'(leaf_data);
          ret.corrected = leaf_corrected;
          ret.uncorrectable = leaf_uncorrectable;
          ret.syndrome = leaf_syndrome;
        end
        TBL_ROOT: begin
          ret.data = DATA_A_W'(root_r[acc_gen_r]);
          ret.corrected = root_corrected_r[acc_gen_r];
          ret.uncorrectable = root_uncorrectable_r[acc_gen_r];
          ret.syndrome = root_syndrome_first_r[acc_gen_r];
        end
        default: ;
      endcase
    end
    if (acc_writeback_r) begin
      ret.corrected = scrub_corrected_r;
      ret.uncorrectable = scrub_uncorrectable_r;
      ret.syndrome = scrub_syndrome_r;
    end
  end

  // The cancel is late, so it reaches the flags of the return and not its data
  always_ff @(posedge i_clk) begin
    o_ret <= ret;
    if (acc_cancel) begin
      o_ret.syndrome      <= '0;
      o_ret.cancelled     <= 1'b1;
      o_ret.uncorrectable <= 1'b0;
      o_ret.corrected     <= 1'b0;
    end
    if (acc_writeback) begin
      scrub_corrected_r     <= ret.corrected;
      scrub_uncorrectable_r <= ret.uncorrectable;
      scrub_syndrome_r      <= ret.syndrome;
    end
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

  a_acc_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> $onehot({i_acc_op.read, i_acc_op.write_a || i_acc_op.write_b, i_acc_op.scrub}));

  a_writeback_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_writeback |-> !acc_writeback_r);

  a_cancel_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && acc_cancel |=> o_ret_valid && o_ret.cancelled);

  a_no_lookup_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_done_r |-> !i_valid);

  a_ret_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_ret_valid |=> !o_ret_valid);

  a_clear_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_clear_done |=> o_clear_done);
`endif

endmodule
