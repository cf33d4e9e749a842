// One node level of a tree
//
// A lookup whose next internal node sits at this level reads the content word
// and the base word of its generation (cycle 1, with the syndromes). Cycle 2
// corrects them, compares every endpoint against every key field in 32-bit
// chunks, keeps the field that each cut uses, and counts for every child number
// the children of its type ahead of it. Cycle 3 finishes the walk of every
// child number while the chunks combine, and the cut bits pick one. Every other
// lookup passes through untouched, so its cycle leaves the SRAMs free for the
// tree's access register.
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
  localparam int unsigned HIGH_W = LEAF_IDX_W - CHILD_W;

  function automatic logic [CHILD_W-1:0] count_ones(input logic [CHILDREN-2:0] bits);
    logic [1:0] first;
    logic [1:0] second;
    first  = 2'(bits[0]) + 2'(bits[1]) + 2'(bits[2]);
    second = 2'(bits[3]) + 2'(bits[4]) + 2'(bits[5]);
    return CHILD_W'(first) + CHILD_W'(second) + CHILD_W'(bits[6]);
  endfunction

  // Unsigned a > b as a tree of halves. Synthesis built the operator as a
  // ripple chain that filled most of cycle 2, so we spell out the tree.
  function automatic logic greater(input logic [CHUNK_W-1:0] a, input logic [CHUNK_W-1:0] b);
    logic [CHUNK_W-1:0] gt;
    logic [CHUNK_W-1:0] eq;
    gt = a & ~b;
    eq = ~(a ^ b);
    for (int span = 1; span < CHUNK_W; span *= 2) begin
      for (int i = 0; i + span < CHUNK_W; i += 2 * span) begin
        gt[i] = gt[i+span] || (eq[i+span] && gt[i]);
        eq[i] = eq[i+span] && eq[i];
      end
    end
    return gt[0];
  endfunction

  // Lookup at the SRAMs
  logic       lookup_read;
  logic       node_busy;
  logic [1:0] base_busy;

  assign lookup_read = i_walk.read_here;
  assign node_busy = lookup_read;
  assign base_busy[0] = lookup_read && !i_walk.gen;
  assign base_busy[1] = lookup_read && i_walk.gen;

  // Access in a free cycle. The lookup flag is late, so every port takes it
  // in its last gates, and a clear never meets a lookup.
  logic       acc_touch_node;
  logic       acc_touch_base;
  logic       acc_conflict;
  logic       acc_blocked;
  logic       acc_node_request;
  logic [1:0] acc_base_request;

  assign acc_touch_node = i_acc_node_write || i_acc_node_read;
  assign acc_touch_base = i_acc_base_write || i_acc_base_read;
  assign acc_node_request = i_acc_valid && acc_touch_node;
  assign acc_base_request[0] = i_acc_valid && acc_touch_base && !i_acc_gen;
  assign acc_base_request[1] = i_acc_valid && acc_touch_base && i_acc_gen;
  assign acc_conflict = acc_touch_node || (acc_touch_base && i_acc_gen == i_walk.gen);
  assign acc_blocked = lookup_read && acc_conflict;
  assign o_acc_applied = i_acc_valid && !acc_blocked;

  // SRAM ports
  logic                                    clear_cs;
  logic [     ADDR_W-1:0]                  clear_addr;
  logic [     ADDR_W-1:0]                  lookup_addr;
  logic [     ADDR_W-1:0]                  acc_addr;
  logic [     ADDR_W-1:0]                  other_addr;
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
  assign other_addr = clear_cs ? clear_addr : acc_addr;

  assign node_cs = node_busy || clear_cs || acc_node_request;
  assign node_we = clear_cs || (acc_node_request && i_acc_node_write && !acc_blocked);
  assign node_addr = node_busy ? lookup_addr : other_addr;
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
    assign base_cs[g] = base_busy[g] || clear_cs || (acc_base_request[g] && !acc_blocked);
    assign base_we[g] = clear_cs || (acc_base_request[g] && i_acc_base_write && !acc_blocked);
    assign base_addr[g] = base_busy[g] ? lookup_addr : other_addr;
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

  // Key field of every used cut
  logic [CUTS-1:0][NUM_FIELDS-1:0] field_sel;

  always_comb begin
    for (int c = 0; c < CUTS; c++) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        field_sel[c][f] = 2'(c) < node.cuts && node.field_id[c] == FIELD_ID_W'(f);
      end
    end
  end

  // Same-type children ahead of every child number. Each count is a small
  // adder tree of its own, so no count waits for the one before it.
  logic [CHILDREN-1:0][CHILDREN-2:0] same;
  logic [CHILDREN-1:0][ CHILD_W-1:0] ahead;

  always_comb begin
    for (int n = 0; n < CHILDREN; n++) begin
      same[n] = '0;
      for (int m = 0; m < n; m++) same[n][m] = node.child_type[m] == node.child_type[n];
      ahead[n] = count_ones(same[n]);
    end
  end

  // Range flags for every count k. The child level's depth is a constant per
  // level, so base + k >= depth is tested as base >= depth - k, with no add.
  logic [CHILDREN-1:0] node_over;
  logic [CHILDREN-1:0] leaf_over;
  logic                next_bad;
  logic                next_following;

  always_comb begin
    for (int unsigned k = 0; k < CHILDREN; k++) begin
      node_over[k] = 1'b1;
      for (int unsigned l = LEVEL + 1; l < NODE_STAGES; l++) begin
        if (base.node_level == LEVEL_W'(l)) begin
          node_over[k] = level_depth(NODE_STAGES, l) <= k ||
              32'(base.node_index) >= level_depth(NODE_STAGES, l) - k;
        end
      end
      leaf_over[k] = 32'(base.leaf_base) >= LEAVES_PER_TREE - k;
    end
  end

  assign next_bad = base.node_level <= LEVEL_W'(LEVEL) || base.node_level >= LEVEL_W'(NODE_STAGES);
  assign next_following = base.node_level == LEVEL_W'(LEVEL + 1);

  // Child of every child number. The count picks its range flag, and the low
  // index bits are added here. An index is a base plus a count below 8, so
  // the add is split at bit 3: the carry of the low bits picks the high part
  // or the high part plus one in cycle 3.
  logic                             node_ecc;
  logic                             node_fail;
  logic [  HIGH_W-1:0]              node_high;
  logic [  HIGH_W-1:0]              leaf_high;
  logic [CHILDREN-1:0]              child_over;
  logic [CHILDREN-1:0][CHILD_W-1:0] child_low;
  logic [CHILDREN-1:0]              child_carry;

  assign node_ecc  = o_node_uncorrectable || base_uncorrectable;
  assign node_fail = node_ecc || node_bad;
  assign node_high = HIGH_W'(base.node_index[NODE_IDX_W-1:CHILD_W]);
  assign leaf_high = base.leaf_base[LEAF_IDX_W-1:CHILD_W];

  always_comb begin
    for (int n = 0; n < CHILDREN; n++) begin
      logic [CHILD_W-1:0] low_base;

      if (node.child_type[n] == CHILD_LEAF) begin
        low_base = base.leaf_base[CHILD_W-1:0];
        child_over[n] = leaf_over[ahead[n]];
      end else begin
        low_base = base.node_index[CHILD_W-1:0];
        child_over[n] = node_over[ahead[n]];
      end
      {child_carry[n], child_low[n]} = {1'b0, low_base} + {1'b0, ahead[n]};
    end
  end

  // Cycle 3 state
  walk_t                              walk_3_r;
  logic                               active_3_r;
  logic                               node_fail_r;
  logic                               node_ecc_r;
  child_e [CHILDREN-1:0]              child_type_r;
  logic   [CHILDREN-1:0]              child_over_r;
  logic   [CHILDREN-1:0][CHILD_W-1:0] child_low_r;
  logic   [CHILDREN-1:0]              child_carry_r;
  logic   [  HIGH_W-1:0]              node_high_r;
  logic   [  HIGH_W-1:0]              node_high_up_r;
  logic   [  HIGH_W-1:0]              leaf_high_r;
  logic   [  HIGH_W-1:0]              leaf_high_up_r;
  logic                               next_bad_r;
  logic                               next_following_r;
  logic   [ LEVEL_W-1:0]              next_level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_3_r    <= '0;
      active_3_r  <= 1'b0;
      node_fail_r <= 1'b0;
      node_ecc_r  <= 1'b0;
    end else begin
      walk_3_r <= walk_2_r;
      walk_3_r.corrected <= walk_2_r.corrected ||
          (active_2_r && (o_node_corrected || base_corrected));
      walk_3_r.read_here <= walk_2_r.valid && walk_2_r.kind == WALK_NODE &&
          walk_2_r.level == LEVEL_W'(LEVEL + 1);
      active_3_r <= active_2_r;
      node_fail_r <= active_2_r && node_fail;
      node_ecc_r <= active_2_r && node_ecc;
    end
  end

  always_ff @(posedge i_clk) begin
    child_type_r     <= node.child_type;
    child_over_r     <= child_over;
    child_low_r      <= child_low;
    child_carry_r    <= child_carry;
    node_high_r      <= node_high;
    node_high_up_r   <= node_high + 1'b1;
    leaf_high_r      <= leaf_high;
    leaf_high_up_r   <= leaf_high + 1'b1;
    next_bad_r       <= next_bad;
    next_following_r <= next_following;
    next_level_r     <= base.node_level;
  end

  // Chunk compares of every endpoint against every key field, narrowed in the
  // same cycle to the field that each cut uses. A chunk of the endpoint above
  // a field's width meets zeros of the key, so there it only needs a zero
  // test, which all fields share. With one chunk a cut bit is then a register.
  logic [CUTS-1:0] child;

  for (genvar c = 0; c < CUTS; c++) begin : g_cut
    logic [CHUNKS-1:0] gt_r;
    logic [CHUNKS-1:0] combined;

    for (genvar k = 0; k < CHUNKS; k++) begin : g_chunk
      logic [   CHUNK_W-1:0] endpoint_chunk;
      logic [NUM_FIELDS-1:0] field_gt;

      assign endpoint_chunk = node.endpoint[c][k*CHUNK_W+:CHUNK_W];

      for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field
        localparam int unsigned FIELD_OFF = key_field_off(f);
        localparam int unsigned KEY_CHUNKS = (FIELD_W[f] + CHUNK_W - 1) / CHUNK_W;

        if (k < KEY_CHUNKS) begin : g_key
          localparam int unsigned KEY_BITS = FIELD_W[f] - k * CHUNK_W < CHUNK_W ?
              FIELD_W[f] - k * CHUNK_W : CHUNK_W;

          logic [CHUNK_W-1:0] key_chunk;

          always_comb begin
            key_chunk = '0;
            key_chunk[KEY_BITS-1:0] = i_key[FIELD_OFF+k*CHUNK_W+:KEY_BITS];
          end

          assign field_gt[f] = greater(key_chunk, endpoint_chunk);
        end else begin : g_zero
          assign field_gt[f] = 1'b0;
        end
      end

      always_ff @(posedge i_clk) begin
        gt_r[k] <= |(field_sel[c] & field_gt);
      end

      if (k == 0) begin : g_low
        assign combined[k] = gt_r[k];
      end else begin : g_upper
        logic [NUM_FIELDS-1:0] field_eq;
        logic                  eq_r;

        for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field_eq
          if (k < (FIELD_W[f] + CHUNK_W - 1) / CHUNK_W) begin : g_key
            assign field_eq[f] = g_field[f].g_key.key_chunk == endpoint_chunk;
          end else begin : g_zero
            assign field_eq[f] = endpoint_chunk == '0;
          end
        end

        always_ff @(posedge i_clk) begin
          eq_r <= |(field_sel[c] & field_eq);
        end

        assign combined[k] = gt_r[k] || (eq_r && combined[k-1]);
      end
    end

    assign child[c] = combined[CHUNKS-1];
  end

  // ---------------------------------------------------------------------------
  // Cycle 3: child kinds, cut bits, child select
  // ---------------------------------------------------------------------------
  // The kind of every child number is ready before the chunks combine. The cut
  // bits then select only the kind, the read flag and the low index bits, and
  // the rest of the walk follows from those. This keeps the load on the cut
  // bits small, which matters because the read flag goes on to the next
  // level's write enables.
  walk_e [CHILDREN-1:0] child_kind;
  logic  [CHILDREN-1:0] child_read;

  always_comb begin
    for (int n = 0; n < CHILDREN; n++) begin
      logic bad;

      case (child_type_r[n])
        CHILD_INTERNAL: bad = next_bad_r || child_over_r[n];
        CHILD_LEAF:     bad = child_over_r[n];
        CHILD_RSVD:     bad = 1'b1;
        default:        bad = 1'b0;
      endcase

      // An uncorrectable word is reported as such even if it also looks malformed
      if (node_fail_r || bad) begin
        child_kind[n] = WALK_ERROR;
      end else begin
        case (child_type_r[n])
          CHILD_INTERNAL: child_kind[n] = WALK_NODE;
          CHILD_LEAF:     child_kind[n] = WALK_LEAF;
          default:        child_kind[n] = WALK_MISS;
        endcase
      end
      child_read[n] = child_kind[n] == WALK_NODE && next_following_r;
    end
  end

  walk_e               kind;
  logic                carry;
  logic  [CHILD_W-1:0] low;
  logic  [ HIGH_W-1:0] high;

  assign kind  = child_kind[child];
  assign carry = child_carry_r[child];
  assign low   = child_low_r[child];

  always_comb begin
    if (kind == WALK_LEAF) high = carry ? leaf_high_up_r : leaf_high_r;
    else high = carry ? node_high_up_r : node_high_r;
  end

  always_comb begin
    o_walk = walk_3_r;
    if (active_3_r) begin
      o_walk.kind = kind;
      o_walk.read_here = child_read[child];
      o_walk.level = '0;
      o_walk.index = '0;
      case (kind)
        WALK_NODE: begin
          o_walk.level = next_level_r;
          o_walk.index = {high, low};
        end
        WALK_LEAF:  o_walk.index = {high, low};
        WALK_ERROR: o_walk.malformed = !node_ecc_r;
        default:    ;
      endcase
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Levels only go down, so a lookup never waits for a level it has passed
  a_level_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk.valid && i_walk.kind == WALK_NODE |-> 32'(i_walk.level) + 1 > LEVEL);

  a_read_here :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk.read_here == (i_walk.valid && i_walk.kind == WALK_NODE &&
                           i_walk.level == LEVEL_W'(LEVEL)));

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
