// One node level of a tree
//
// A lookup whose next internal node sits at this level reads the content word
// and the base word of its generation (cycle 1, with the syndromes), corrects
// them and compares every endpoint against every key field in 32-bit chunks
// (cycle 2), then combines the chunks and picks the child (cycle 3). Every
// other lookup passes through untouched, so its cycle leaves the SRAMs free
// for the tree's access register.
module cla_tree_level
  import cla_pkg::*;
  import cla_layout_pkg::*;
  import cla_ecc_pkg::*;
  import cla_tree_pkg::*;
#(
    parameter  int unsigned NODE_STAGES = 12,
    parameter  int unsigned LEVEL       = 0,
    localparam int unsigned NODE_WORD_W = ecc_word_w(NODE_W),
    localparam int unsigned BASE_WORD_W = ecc_word_w(BASE_W)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  walk_t                               i_walk,
    input  logic  [      KEY_W-1:0]             i_key,
    output walk_t                               o_walk,
    input  logic                                i_clear,
    input  logic  [ LEAF_IDX_W-1:0]             i_clear_addr,
    input  logic                                i_acc_valid,
    input  logic                                i_acc_node_write,
    input  logic                                i_acc_node_read,
    input  logic                                i_acc_base_write,
    input  logic                                i_acc_base_read,
    input  logic                                i_acc_gen,
    input  logic  [ NODE_IDX_W-1:0]             i_acc_index,
    input  logic  [NODE_WORD_W-1:0]             i_acc_node_word,
    input  logic  [BASE_WORD_W-1:0]             i_acc_base_word,
    output logic                                o_acc_applied,
    output logic  [     NODE_W-1:0]             o_node_data,
    output logic                                o_node_corrected,
    output logic                                o_node_uncorrectable,
    output logic  [            1:0][BASE_W-1:0] o_base_data,
    output logic  [            1:0]             o_base_corrected,
    output logic  [            1:0]             o_base_uncorrectable
);

  localparam int unsigned DEPTH = level_depth(NODE_STAGES, LEVEL);
  localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned NODE_CHECK_W = ecc_check_w(NODE_W);
  localparam int unsigned BASE_CHECK_W = ecc_check_w(BASE_W);
  localparam int unsigned CHUNKS = (FIELD_MAX_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned CUTS = 3;
  localparam int unsigned CHILDREN = 8;
  localparam int unsigned CHILD_W = 3;

  // Lookup at the SRAMs
  logic       lookup_read;
  logic       node_busy;
  logic [1:0] base_busy;

  assign lookup_read = i_walk.valid && i_walk.kind == WALK_NODE && i_walk.level == LEVEL_W'(LEVEL);
  assign node_busy = lookup_read;
  assign base_busy[0] = lookup_read && !i_walk.gen;
  assign base_busy[1] = lookup_read && i_walk.gen;

  // Access in a free cycle
  logic       acc_touch_node;
  logic       acc_touch_base;
  logic       acc_node_cs;
  logic [1:0] acc_base_cs;

  assign acc_touch_node = i_acc_node_write || i_acc_node_read;
  assign acc_touch_base = i_acc_base_write || i_acc_base_read;
  assign o_acc_applied = i_acc_valid && !(acc_touch_node && node_busy) &&
      !(acc_touch_base && base_busy[i_acc_gen]);
  assign acc_node_cs = o_acc_applied && acc_touch_node;
  assign acc_base_cs[0] = o_acc_applied && acc_touch_base && !i_acc_gen;
  assign acc_base_cs[1] = o_acc_applied && acc_touch_base && i_acc_gen;

  // SRAM ports
  logic                                    clear_cs;
  logic [     ADDR_W-1:0]                  clear_addr;
  logic [     ADDR_W-1:0]                  lookup_addr;
  logic [     ADDR_W-1:0]                  acc_addr;
  logic                                    node_cs;
  logic                                    node_we;
  logic [     ADDR_W-1:0]                  node_addr;
  logic [NODE_WORD_W-1:0]                  node_wdata;
  logic [NODE_WORD_W-1:0]                  node_rdata;
  logic [            1:0]                  base_cs;
  logic [            1:0]                  base_we;
  logic [            1:0][     ADDR_W-1:0] base_addr;
  logic [            1:0][BASE_WORD_W-1:0] base_wdata;
  logic [            1:0][BASE_WORD_W-1:0] base_rdata;

  assign clear_cs = i_clear && i_clear_addr < LEAF_IDX_W'(DEPTH);
  assign clear_addr = i_clear_addr[ADDR_W-1:0];
  assign lookup_addr = i_walk.index[ADDR_W-1:0];
  assign acc_addr = i_acc_index[ADDR_W-1:0];

  assign node_cs = clear_cs || lookup_read || acc_node_cs;
  assign node_we = clear_cs || (acc_node_cs && i_acc_node_write);
  assign node_addr = clear_cs ? clear_addr : lookup_read ? lookup_addr : acc_addr;
  assign node_wdata = clear_cs ? '0 : i_acc_node_word;

  cla_ram_sp #(
      .WIDTH(NODE_WORD_W),
      .DEPTH(DEPTH)
  ) u_node_ram (
      .i_clk  (i_clk),
      .i_cs   (node_cs),
      .i_we   (node_we),
      .i_addr (node_addr),
      .i_wdata(node_wdata),
      .o_rdata(node_rdata)
  );

  for (genvar g = 0; g < 2; g++) begin : g_base_ram
    assign base_cs[g] = clear_cs || base_busy[g] || acc_base_cs[g];
    assign base_we[g] = clear_cs || (acc_base_cs[g] && i_acc_base_write);
    assign base_addr[g] = clear_cs ? clear_addr : base_busy[g] ? lookup_addr : acc_addr;
    assign base_wdata[g] = clear_cs ? '0 : i_acc_base_word;

    cla_ram_sp #(
        .WIDTH(BASE_WORD_W),
        .DEPTH(DEPTH)
    ) u_base_ram (
        .i_clk  (i_clk),
        .i_cs   (base_cs[g]),
        .i_we   (base_we[g]),
        .i_addr (base_addr[g]),
        .i_wdata(base_wdata[g]),
        .o_rdata(base_rdata[g])
    );
  end

  // ---------------------------------------------------------------------------
  // Cycle 1: read and syndromes
  // ---------------------------------------------------------------------------
  walk_t                                      walk_1_r;
  logic                                       active_1_r;
  logic                                       node_read_r;
  logic  [             1:0]                   base_read_r;
  logic  [NODE_CHECK_W-1:0]                   node_syndrome;
  logic  [             1:0][BASE_CHECK_W-1:0] base_syndrome;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_1_r    <= '0;
      active_1_r  <= 1'b0;
      node_read_r <= 1'b0;
      base_read_r <= '0;
    end else begin
      walk_1_r    <= i_walk;
      active_1_r  <= lookup_read;
      node_read_r <= node_cs && !node_we;
      base_read_r <= base_cs & ~base_we;
    end
  end

  cla_ecc_syn #(
      .DATA_W(NODE_W)
  ) u_node_syn (
      .i_word    (node_rdata),
      .o_syndrome(node_syndrome)
  );

  for (genvar g = 0; g < 2; g++) begin : g_base_syn
    cla_ecc_syn #(
        .DATA_W(BASE_W)
    ) u_base_syn (
        .i_word    (base_rdata[g]),
        .o_syndrome(base_syndrome[g])
    );
  end

  // ---------------------------------------------------------------------------
  // Cycle 2: correction, chunk compares, child addresses
  // ---------------------------------------------------------------------------
  walk_t                                      walk_2_r;
  logic                                       active_2_r;
  logic  [ NODE_WORD_W-1:0]                   node_word_r;
  logic  [NODE_CHECK_W-1:0]                   node_syndrome_r;
  logic  [             1:0][ BASE_WORD_W-1:0] base_word_r;
  logic  [             1:0][BASE_CHECK_W-1:0] base_syndrome_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_2_r   <= '0;
      active_2_r <= 1'b0;
    end else begin
      walk_2_r   <= walk_1_r;
      active_2_r <= active_1_r;
    end
  end

  // The SRAM output changes with the next read, so the word is held here
  always_ff @(posedge i_clk) begin
    if (node_read_r) begin
      node_word_r     <= node_rdata;
      node_syndrome_r <= node_syndrome;
    end
    for (int g = 0; g < 2; g++) begin
      if (base_read_r[g]) begin
        base_word_r[g]     <= base_rdata[g];
        base_syndrome_r[g] <= base_syndrome[g];
      end
    end
  end

  cla_ecc_fix #(
      .DATA_W(NODE_W)
  ) u_node_fix (
      .i_word         (node_word_r),
      .i_syndrome     (node_syndrome_r),
      .o_data         (o_node_data),
      .o_corrected    (o_node_corrected),
      .o_uncorrectable(o_node_uncorrectable)
  );

  for (genvar g = 0; g < 2; g++) begin : g_base_fix
    cla_ecc_fix #(
        .DATA_W(BASE_W)
    ) u_base_fix (
        .i_word         (base_word_r[g]),
        .i_syndrome     (base_syndrome_r[g]),
        .o_data         (o_base_data[g]),
        .o_corrected    (o_base_corrected[g]),
        .o_uncorrectable(o_base_uncorrectable[g])
    );
  end

  node_t node;
  base_t base;
  logic  base_corrected;
  logic  base_uncorrectable;

  assign node = node_t'(o_node_data);
  assign base = base_t'(o_base_data[walk_2_r.gen]);
  assign base_corrected = o_base_corrected[walk_2_r.gen];
  assign base_uncorrectable = o_base_uncorrectable[walk_2_r.gen];

  // Node checks that do not depend on the child
  logic node_bad;

  always_comb begin
    node_bad = node.cuts == 2'd0;
    for (int c = 0; c < CUTS; c++) begin
      if (2'(c) < node.cuts && node.field_id[c] >= FIELD_ID_W'(NUM_FIELDS)) node_bad = 1'b1;
    end
  end

  // Child addresses for every child number. Same-type children before each
  // child are counted, and the base plus every possible count is added ahead,
  // so the count only selects.
  logic [CHILDREN-1:0][CHILD_W-1:0] internal_before;
  logic [CHILDREN-1:0][CHILD_W-1:0] leaf_before;
  logic [CHILDREN-1:0][LEAF_IDX_W-1:0] node_next;
  logic [CHILDREN-1:0] node_over;
  logic [CHILDREN-1:0][LEAF_IDX_W:0] leaf_next;
  logic [LEAF_IDX_W-1:0] next_depth;
  logic next_level_bad;
  logic [CHILDREN-1:0][LEAF_IDX_W-1:0] child_index;
  logic [CHILDREN-1:0] child_bad;

  always_comb begin
    logic [CHILD_W-1:0] internal_count;
    logic [CHILD_W-1:0] leaf_count;
    internal_count = '0;
    leaf_count = '0;
    for (int n = 0; n < CHILDREN; n++) begin
      internal_before[n] = internal_count;
      leaf_before[n] = leaf_count;
      if (n < CHILDREN - 1) begin
        internal_count += CHILD_W'(node.child_type[n] == CHILD_INTERNAL);
        leaf_count += CHILD_W'(node.child_type[n] == CHILD_LEAF);
      end
    end
  end

  assign next_depth = level_size(NODE_STAGES, base.node_level);
  assign next_level_bad = base.node_level <= LEVEL_W'(LEVEL) ||
      base.node_level >= LEVEL_W'(NODE_STAGES);

  for (genvar j = 0; j < CHILDREN; j++) begin : g_next
    assign node_next[j] = LEAF_IDX_W'(base.node_index) + LEAF_IDX_W'(j);
    assign node_over[j] = node_next[j] >= next_depth;
    assign leaf_next[j] = (LEAF_IDX_W + 1)'(base.leaf_base) + (LEAF_IDX_W + 1)'(j);
  end

  always_comb begin
    for (int n = 0; n < CHILDREN; n++) begin
      child_index[n] = '0;
      child_bad[n]   = 1'b0;
      case (node.child_type[n])
        CHILD_INTERNAL: begin
          child_index[n] = node_next[internal_before[n]];
          child_bad[n]   = next_level_bad || node_over[internal_before[n]];
        end
        CHILD_LEAF: begin
          child_index[n] = leaf_next[leaf_before[n]][LEAF_IDX_W-1:0];
          child_bad[n]   = leaf_next[leaf_before[n]][LEAF_IDX_W];
        end
        CHILD_RSVD: child_bad[n] = 1'b1;
        default: ;
      endcase
    end
  end

  // Cycle 3 state
  walk_t                                 walk_3_r;
  logic                                  active_3_r;
  logic                                  node_error_r;
  logic                                  node_ecc_r;
  logic   [         1:0]                 cuts_r;
  logic   [    CUTS-1:0][FIELD_ID_W-1:0] field_id_r;
  child_e [CHILDREN-1:0]                 child_type_r;
  logic   [CHILDREN-1:0][LEAF_IDX_W-1:0] child_index_r;
  logic   [CHILDREN-1:0]                 child_bad_r;
  logic   [ LEVEL_W-1:0]                 next_level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_3_r     <= '0;
      active_3_r   <= 1'b0;
      node_error_r <= 1'b0;
      node_ecc_r   <= 1'b0;
    end else begin
      walk_3_r <= walk_2_r;
      walk_3_r.corrected <= walk_2_r.corrected ||
          (active_2_r && (o_node_corrected || base_corrected));
      active_3_r <= active_2_r;
      node_error_r <= active_2_r && (o_node_uncorrectable || base_uncorrectable || node_bad);
      node_ecc_r   <= active_2_r && (o_node_uncorrectable || base_uncorrectable);
    end
  end

  always_ff @(posedge i_clk) begin
    cuts_r        <= node.cuts;
    field_id_r    <= node.field_id;
    child_type_r  <= node.child_type;
    child_index_r <= child_index;
    child_bad_r   <= child_bad;
    next_level_r  <= base.node_level;
  end

  // Chunk compares of every endpoint against every key field. A chunk of the
  // endpoint above the field's width meets zeros of the key, so those chunks
  // only need a zero test, which all fields share.
  logic [CUTS-1:0][NUM_FIELDS-1:0] field_gt;

  if (CHUNKS > 1) begin : g_high
    logic [CUTS-1:0][CHUNKS-1:1] endpoint_zero_r;

    always_ff @(posedge i_clk) begin
      for (int c = 0; c < CUTS; c++) begin
        for (int k = 1; k < CHUNKS; k++) begin
          endpoint_zero_r[c][k] <= node.endpoint[c][k*CHUNK_W+:CHUNK_W] == '0;
        end
      end
    end
  end

  for (genvar c = 0; c < CUTS; c++) begin : g_cut
    for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field
      localparam int unsigned FIELD_OFF = key_field_off(f);
      localparam int unsigned KEY_CHUNKS = (FIELD_W[f] + CHUNK_W - 1) / CHUNK_W;

      logic [KEY_CHUNKS-1:0] gt_r;
      logic [KEY_CHUNKS-1:0] combined;

      for (genvar k = 0; k < KEY_CHUNKS; k++) begin : g_chunk
        localparam int unsigned KEY_BITS = FIELD_W[f] - k * CHUNK_W < CHUNK_W ?
            FIELD_W[f] - k * CHUNK_W : CHUNK_W;

        logic [CHUNK_W-1:0] key_chunk;
        logic [CHUNK_W-1:0] endpoint_chunk;

        always_comb begin
          key_chunk = '0;
          key_chunk[KEY_BITS-1:0] = i_key[FIELD_OFF+k*CHUNK_W+:KEY_BITS];
        end
        assign endpoint_chunk = node.endpoint[c][k*CHUNK_W+:CHUNK_W];

        always_ff @(posedge i_clk) begin
          gt_r[k] <= key_chunk > endpoint_chunk;
        end

        if (k == 0) begin : g_low
          assign combined[k] = gt_r[k];
        end else begin : g_upper
          logic eq_r;

          always_ff @(posedge i_clk) begin
            eq_r <= key_chunk == endpoint_chunk;
          end

          assign combined[k] = gt_r[k] || (eq_r && combined[k-1]);
        end
      end

      if (KEY_CHUNKS < CHUNKS) begin : g_zero_top
        assign field_gt[c][f] = combined[KEY_CHUNKS-1] &&
            (&g_high.endpoint_zero_r[c][CHUNKS-1:KEY_CHUNKS]);
      end else begin : g_full
        assign field_gt[c][f] = combined[KEY_CHUNKS-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 3: cut bits, child select
  // ---------------------------------------------------------------------------
  logic [CHILD_W-1:0] child;

  always_comb begin
    child = '0;
    for (int c = 0; c < CUTS; c++) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        if (2'(c) < cuts_r && field_id_r[c] == FIELD_ID_W'(f)) child[c] = field_gt[c][f];
      end
    end
  end

  always_comb begin
    o_walk = walk_3_r;
    if (active_3_r) begin
      o_walk.level = '0;
      o_walk.index = '0;
      // An uncorrectable word is reported as such even if it also looks malformed
      if (node_error_r || child_bad_r[child]) begin
        o_walk.kind = WALK_ERROR;
        o_walk.malformed = !node_ecc_r;
      end else begin
        case (child_type_r[child])
          CHILD_INTERNAL: begin
            o_walk.kind  = WALK_NODE;
            o_walk.level = next_level_r;
            o_walk.index = child_index_r[child];
          end
          CHILD_LEAF: begin
            o_walk.kind  = WALK_LEAF;
            o_walk.index = child_index_r[child];
          end
          default: o_walk.kind = WALK_MISS;
        endcase
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Levels only go down, so a lookup never waits for a level it has passed
  a_level_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk.valid && i_walk.kind == WALK_NODE |-> 32'(i_walk.level) + 1 > LEVEL);

  a_lookup_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lookup_read |-> i_walk.index < LEAF_IDX_W'(DEPTH));

  a_acc_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> 32'(i_acc_index) < DEPTH);

  a_acc_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> !((i_acc_node_read || i_acc_base_read) &&
                        (i_acc_node_write || i_acc_base_write)));

  a_no_clear_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> !lookup_read && !i_acc_valid);

  a_child_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_3_r |-> !$isunknown(child));
`endif

endmodule
