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
    input  logic                                i_clear_next,
    input  logic  [ LEAF_IDX_W-1:0]             i_clear_addr_next,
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
    output logic  [ SYNDROME_W-1:0]             o_node_syndrome,
    output logic  [            1:0][BASE_W-1:0] o_base_data,
    output logic  [            1:0]             o_base_corrected,
    output logic  [            1:0]             o_base_uncorrectable,
    output logic  [            1:0][SYNDROME_W-1:0] o_base_syndrome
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

  // Greater-than of a whole field from its chunk flags, chunk 0 lowest, merged
  // in pairs the same way. The equal flag of chunk 0 is never read.
  function automatic logic chunks_greater(input logic [CHUNKS-1:0] gt_in,
                                          input logic [CHUNKS-1:0] eq_in);
    logic [CHUNKS-1:0] gt;
    logic [CHUNKS-1:0] eq;
    gt = gt_in;
    eq = eq_in;
    for (int span = 1; span < CHUNKS; span *= 2) begin
      for (int i = 0; i + span < CHUNKS; i += 2 * span) begin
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

  // Clear select and write address
  //
  // The tree hands over its clear counter one cycle early and every level
  // keeps its own copy, so the macro pins see a flop and one select. A shared
  // counter with the depth compare behind it missed the clock by 300 ps. The
  // access index is copied too: it is held from the encode state on, so the
  // copy is current by the apply state.
  logic              clear_r;
  logic              clear_cs_r;
  logic [ADDR_W-1:0] other_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r      <= 1'b1;
      clear_cs_r   <= 1'b1;
      other_addr_r <= '0;
    end else begin
      clear_r      <= i_clear_next;
      clear_cs_r   <= i_clear_next && i_clear_addr_next < LEAF_IDX_W'(DEPTH);
      other_addr_r <= i_clear_next ? i_clear_addr_next[ADDR_W-1:0] : i_acc_index[ADDR_W-1:0];
    end
  end

  // SRAM ports
  logic                                    clear_cs;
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

  assign clear_cs = clear_cs_r;
  assign lookup_addr = i_walk.index[ADDR_W-1:0];
  assign acc_addr = i_acc_index[ADDR_W-1:0];
  assign other_addr = other_addr_r;

  assign node_cs = node_busy || clear_cs || acc_node_request;
  assign node_we = clear_cs || (acc_node_request && i_acc_node_write && !acc_blocked);
  assign node_addr = node_busy ? lookup_addr : other_addr;
  assign node_wdata = i_acc_node_word;

  cla_ram_sp #(
      .WIDTH       (NODE_WORD_W),
      .DEPTH       (DEPTH),
      .WRITE_ADDR  (1'b1),
      .READ_ONE_HOT(1'b1)
  ) u_node_ram (
      .i_clk  (i_clk),
      .i_cs   (node_cs),
      .i_we   (node_we),
      .i_addr (node_addr),
      .i_waddr(other_addr),
      .i_wdata(node_wdata),
      .o_rdata(node_rdata)
  );

  for (genvar g = 0; g < 2; g++) begin : g_base_ram
    assign base_cs[g] = base_busy[g] || clear_cs || (acc_base_request[g] && !acc_blocked);
    assign base_we[g] = clear_cs || (acc_base_request[g] && i_acc_base_write && !acc_blocked);
    assign base_addr[g] = base_busy[g] ? lookup_addr : other_addr;
    assign base_wdata[g] = i_acc_base_word;

    cla_ram_sp #(
        .WIDTH       (BASE_WORD_W),
        .DEPTH       (DEPTH),
        .WRITE_ADDR  (1'b1),
        .READ_ONE_HOT(1'b1)
    ) u_base_ram (
        .i_clk  (i_clk),
        .i_cs   (base_cs[g]),
        .i_we   (base_we[g]),
        .i_addr (base_addr[g]),
        .i_waddr(other_addr),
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

  // Flips of the child type bits, decoded from the segment 0 syndrome here,
  // so cycle 2 starts from one flop per type bit: odd parity and the syndrome
  // naming the bit, as in the full correction. All types sit in segment 0.
  // Decoding the flips in cycle 2 from one-hot syndrome halves put three
  // gates ahead of the counts' prefix ORs, and that cone missed cycle 2 by
  // 11.6 ps on the eight-tree build of four levels.
  localparam int unsigned TYPE_HAMMING_W = ecc_hamming_w(ecc_seg_data_w(NODE_W, 0));
  localparam int unsigned CHILD_TYPE_OFF = CUTS * FIELD_ID_W + 2;

  logic [2*CHILDREN-1:0] type_flip_r;

  always_ff @(posedge i_clk) begin
    if (node_read_r) begin
      for (int i = 0; i < 2 * CHILDREN; i++) begin
        type_flip_r[i] <= node_syndrome[TYPE_HAMMING_W] &&
            node_syndrome[TYPE_HAMMING_W-1:0] ==
            TYPE_HAMMING_W'(ecc_position(CHILD_TYPE_OFF + i));
      end
    end
  end

  // The lookup's own base word is picked by its generation here, where the
  // cycle has time, and not after the correction
  logic [ BASE_WORD_W-1:0] lookup_base_word_r;
  logic [BASE_CHECK_W-1:0] lookup_base_syndrome_r;

  always_ff @(posedge i_clk) begin
    if (active_1_r) begin
      lookup_base_word_r     <= base_rdata[walk_1_r.gen];
      lookup_base_syndrome_r <= base_syndrome[walk_1_r.gen];
    end
  end

  // Its syndrome is decoded into two one-hot halves, for the copy of the base
  // that feeds the child counts. The high half is zero unless the parity is
  // odd, so cycle 2 corrects a bit with one AND.
  localparam int unsigned SYNDROME_LOW_W = 3;
  localparam int unsigned BASE_HAMMING_W = ecc_hamming_w(BASE_W);
  localparam int unsigned BASE_HIGH_W = BASE_HAMMING_W - SYNDROME_LOW_W;

  logic [ (1 << SYNDROME_LOW_W)-1:0] base_syndrome_low_r;
  logic [(1 << BASE_HIGH_W)-1:0]     base_syndrome_high_r;

  always_ff @(posedge i_clk) begin
    if (active_1_r) begin
      base_syndrome_low_r  <= (1 << SYNDROME_LOW_W)'(1) <<
          base_syndrome[walk_1_r.gen][SYNDROME_LOW_W-1:0];
      base_syndrome_high_r <= {(1 << BASE_HIGH_W) {base_syndrome[walk_1_r.gen][BASE_HAMMING_W]}} &
          ((1 << BASE_HIGH_W)'(1) << base_syndrome[walk_1_r.gen][BASE_HAMMING_W-1:SYNDROME_LOW_W]);
    end
  end

  // Low three bits of both child bases, corrected here for the sums of the
  // child counts alone. Cycle 2 corrects the same bits again for the range
  // flags, so the two loads sit on separate nets. One copy drove some 30 gates
  // and missed cycle 2 by 90 ps.
  localparam int unsigned NODE_LOW_OFF = LEVEL_W;
  localparam int unsigned LEAF_LOW_OFF = LEVEL_W + NODE_IDX_W;

  function automatic logic base_bit_flip(input logic [BASE_CHECK_W-1:0] syndrome,
                                         input int unsigned bit_index);
    return syndrome[BASE_HAMMING_W] &&
        syndrome[BASE_HAMMING_W-1:0] == BASE_HAMMING_W'(ecc_position(bit_index));
  endfunction

  logic [CHILD_W-1:0] sum_node_low_r;
  logic [CHILD_W-1:0] sum_leaf_low_r;

  always_ff @(posedge i_clk) begin
    if (active_1_r) begin
      for (int i = 0; i < CHILD_W; i++) begin
        sum_node_low_r[i] <= base_rdata[walk_1_r.gen][NODE_LOW_OFF+i] ^ base_bit_flip(
            base_syndrome[walk_1_r.gen], NODE_LOW_OFF + i
        );
        sum_leaf_low_r[i] <= base_rdata[walk_1_r.gen][LEAF_LOW_OFF+i] ^ base_bit_flip(
            base_syndrome[walk_1_r.gen], LEAF_LOW_OFF + i
        );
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

  assign o_node_syndrome = first_syndrome(NODE_W, 64'(node_syndrome_r));
  for (genvar g = 0; g < 2; g++) begin : g_base_first
    assign o_base_syndrome[g] = first_syndrome(BASE_W, 64'(base_syndrome_r[g]));
  end

  node_t                  node;
  logic  [      BASE_W-1:0] base_data;
  base_t                  base;
  logic                   base_corrected;
  logic                   base_uncorrectable;
  logic  [  SYNDROME_W-1:0] base_first;

  cla_ecc_fix #(
      .DATA_W(BASE_W)
  ) u_lookup_base_fix (
      .i_word         (lookup_base_word_r),
      .i_syndrome     (lookup_base_syndrome_r),
      .o_data         (base_data),
      .o_corrected    (base_corrected),
      .o_uncorrectable(base_uncorrectable)
  );

  assign node       = node_t'(o_node_data);
  assign base       = base_t'(base_data);
  assign base_first = first_syndrome(BASE_W, 64'(lookup_base_syndrome_r));

  // Base for the child counts, corrected with one AND per bit. The full
  // correction above fed the counts through a syndrome compare with a fanout
  // of 30 and missed cycle 2 by 12 ps in the tree alone.
  logic  [BASE_W-1:0] base_flip;
  base_t              count_base;

  always_comb begin
    for (int i = 0; i < BASE_W; i++) begin
      int unsigned position;
      position = ecc_position(i);
      base_flip[i] = base_syndrome_low_r[position%(1<<SYNDROME_LOW_W)] &&
          base_syndrome_high_r[position>>SYNDROME_LOW_W];
    end
  end

  assign count_base = base_t'(lookup_base_word_r[BASE_W-1:0] ^ base_flip);

  if (ecc_segments(BASE_W) != 1 || BASE_HAMMING_W <= SYNDROME_LOW_W) begin : g_bad_base
    $error("cla_tree_level: the base word must be one ECC segment");
  end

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

  // Child types as stored, and corrected with the flips of cycle 1. At most
  // one of them changes.
  child_e [CHILDREN-1:0] stored_type;
  child_e [CHILDREN-1:0] fixed_type;

  assign stored_type = node_word_r[CHILD_TYPE_OFF+:2*CHILDREN];
  assign fixed_type = stored_type ^ type_flip_r;

  // Range flag, low index bits and carry of every child number. An index is
  // a base plus a count below 8, so the add is split at bit 3: the carry of
  // the low bits picks the high part or the high part plus one in cycle 3.
  logic                             next_bad;
  logic                             next_following;
  logic                             node_ecc;
  logic                             node_fail;
  logic [  HIGH_W-1:0]              node_high;
  logic [  HIGH_W-1:0]              leaf_high;
  logic [CHILDREN-1:0]              child_over;
  logic [CHILDREN-1:0][CHILD_W-1:0] child_low;
  logic [CHILDREN-1:0]              child_carry;

  cla_tree_count #(
      .NODE_STAGES(NODE_STAGES),
      .LEVEL      (LEVEL)
  ) u_count (
      .i_stored_type(stored_type[CHILDREN-2:0]),
      .i_fixed_type (fixed_type),
      .i_base       (count_base),
      .i_node_low   (sum_node_low_r),
      .i_leaf_low   (sum_leaf_low_r),
      .o_child_over (child_over),
      .o_child_low  (child_low),
      .o_child_carry(child_carry)
  );

  assign next_bad = base.node_level <= LEVEL_W'(LEVEL) || base.node_level >= LEVEL_W'(NODE_STAGES);
  assign next_following = base.node_level == LEVEL_W'(LEVEL + 1);
  assign node_ecc  = o_node_uncorrectable || base_uncorrectable;
  assign node_fail = node_ecc || node_bad;
  assign node_high = HIGH_W'(base.node_index[NODE_IDX_W-1:CHILD_W]);
  assign leaf_high = base.leaf_base[LEAF_IDX_W-1:CHILD_W];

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
  walk_loc_t                          fail_loc_r;
  walk_loc_t                          node_bad_loc_r;
  walk_loc_t                          base_bad_loc_r;

  // Words of this level for the walk's location: an uncorrectable word
  // before a malformed one, the content before the base
  walk_loc_t node_loc;
  walk_loc_t base_loc;
  walk_loc_t fail_loc;
  walk_loc_t kept_loc;

  always_comb begin
    node_loc          = '0;
    node_loc.word     = LOC_NODE;
    node_loc.level    = LEVEL_W'(LEVEL);
    node_loc.index    = walk_2_r.index;
    node_loc.syndrome = o_node_syndrome;
    base_loc          = node_loc;
    base_loc.word     = LOC_BASE;
    base_loc.syndrome = base_first;

    if (o_node_uncorrectable) begin
      fail_loc = node_loc;
    end else if (base_uncorrectable) begin
      fail_loc = base_loc;
    end else begin
      fail_loc          = node_loc;
      fail_loc.syndrome = '0;
    end

    kept_loc = walk_2_r.loc;
    if (active_2_r && !walk_2_r.corrected) begin
      if (o_node_corrected) kept_loc = node_loc;
      else if (base_corrected) kept_loc = base_loc;
    end
  end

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
      walk_3_r.loc <= kept_loc;
      walk_3_r.read_here <= walk_2_r.valid && walk_2_r.kind == WALK_NODE &&
          walk_2_r.level == LEVEL_W'(LEVEL + 1);
      active_3_r <= active_2_r;
      node_fail_r <= active_2_r && node_fail;
      node_ecc_r <= active_2_r && node_ecc;
    end
  end

  always_ff @(posedge i_clk) begin
    child_type_r     <= fixed_type;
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
    fail_loc_r       <= fail_loc;
    node_bad_loc_r   <= node_loc;
    node_bad_loc_r.syndrome <= '0;
    base_bad_loc_r   <= base_loc;
    base_bad_loc_r.syndrome <= '0;
  end

  // Chunk compares of every endpoint against every key field, narrowed in the
  // same cycle to the field that each cut uses. A chunk of the endpoint above
  // a field's width meets zeros of the key, so there it only needs a zero
  // test, which all fields share.
  logic [    CUTS-1:0]              cut_gt;
  logic [    CUTS-1:0][CHUNKS-1:0] chunk_gt;
  logic [    CUTS-1:0][CHUNKS-1:0] chunk_eq;
  logic [CHILDREN-1:0]              child_hot;

  for (genvar c = 0; c < CUTS; c++) begin : g_cut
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

      assign chunk_gt[c][k] = |(field_sel[c] & field_gt);

      if (k > 0) begin : g_upper
        logic [NUM_FIELDS-1:0] field_eq;

        for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field_eq
          if (k < (FIELD_W[f] + CHUNK_W - 1) / CHUNK_W) begin : g_key
            assign field_eq[f] = g_field[f].g_key.key_chunk == endpoint_chunk;
          end else begin : g_zero
            assign field_eq[f] = endpoint_chunk == '0;
          end
        end

        assign chunk_eq[c][k] = |(field_sel[c] & field_eq);
      end else begin : g_lowest
        assign chunk_eq[c][k] = 1'b0;
      end
    end

    assign cut_gt[c] = chunks_greater(chunk_gt[c], chunk_eq[c]);
  end

  // With one chunk the child number is registered one-hot, so each cut bit
  // does not have to drive every child's select. Wider fields register the
  // cut bits and decode them in cycle 3. Their chunks combine here, as pairs
  // in a tree like the compares: a chain of three chunks in cycle 3 left the
  // child select 34 ps short at 128-bit fields.
  if (CHUNKS == 1) begin : g_child_hot
    logic [CHILDREN-1:0] child_hot_r;

    always_ff @(posedge i_clk) begin
      for (int n = 0; n < CHILDREN; n++) child_hot_r[n] <= cut_gt == CUTS'(n);
    end

    assign child_hot = child_hot_r;
  end else begin : g_child_combine
    logic [CUTS-1:0] cut_gt_r;

    always_ff @(posedge i_clk) begin
      cut_gt_r <= cut_gt;
    end

    always_comb begin
      for (int n = 0; n < CHILDREN; n++) child_hot[n] = cut_gt_r == CUTS'(n);
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 3: child kinds, cut bits, child select
  // ---------------------------------------------------------------------------
  // The kind of every child number is ready before the chunks combine. The cut
  // bits then select only the kind, the read flag and the low index bits, and
  // the rest of the walk follows from those. This keeps the load on the cut
  // bits small, which matters because the read flag goes on to the next
  // level's write enables.
  // A reserved child and an internal child of the last level are faults of
  // the content word, a bad level or an index out of range of the base word.
  localparam bit LAST_LEVEL = LEVEL + 1 == NODE_STAGES;

  walk_e [CHILDREN-1:0] child_kind;
  logic  [CHILDREN-1:0] child_read;
  logic  [CHILDREN-1:0] child_base_bad;
  logic  [CHILDREN-1:0] child_indexed;
  logic  [CHILDREN-1:0] child_leaf;

  always_comb begin
    for (int n = 0; n < CHILDREN; n++) begin
      logic bad;

      case (child_type_r[n])
        CHILD_INTERNAL: bad = next_bad_r || child_over_r[n];
        CHILD_LEAF:     bad = child_over_r[n];
        CHILD_RSVD:     bad = 1'b1;
        default:        bad = 1'b0;
      endcase
      child_base_bad[n] = child_type_r[n] == CHILD_LEAF ||
          (child_type_r[n] == CHILD_INTERNAL && !LAST_LEVEL);
      child_indexed[n] = !bad && (child_type_r[n] == CHILD_INTERNAL ||
                                  child_type_r[n] == CHILD_LEAF);
      child_leaf[n] = child_type_r[n] == CHILD_LEAF;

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

  walk_e                  kind;
  logic                   read;
  logic                   base_bad;
  logic                   carry;
  logic                   indexed;
  logic                   leaf;
  logic  [   CHILD_W-1:0] low;
  logic  [    HIGH_W-1:0] high;
  logic  [LEAF_IDX_W-1:0] index;

  always_comb begin
    logic [1:0] kind_bits;
    kind_bits = '0;
    read      = 1'b0;
    base_bad  = 1'b0;
    carry     = 1'b0;
    indexed   = 1'b0;
    leaf      = 1'b0;
    low       = '0;
    for (int n = 0; n < CHILDREN; n++) begin
      kind_bits = kind_bits | ({2{child_hot[n]}} & child_kind[n]);
      read      = read | (child_hot[n] & child_read[n]);
      base_bad  = base_bad | (child_hot[n] & child_base_bad[n]);
      carry     = carry | (child_hot[n] & child_carry_r[n]);
      indexed   = indexed | (child_hot[n] & child_indexed[n]);
      leaf      = leaf | (child_hot[n] & child_leaf[n]);
      low       = low | ({CHILD_W{child_hot[n]}} & child_low_r[n]);
    end
    kind = walk_e'(kind_bits);
  end

  // The index of a node or leaf walk, and zero for any other. The failed flag
  // of the word comes in at the last gate, because its fan-out to every
  // child's kind ahead of the index missed the clock by 6 ps at 20 levels.
  always_comb begin
    if (leaf) high = carry ? leaf_high_up_r : leaf_high_r;
    else high = carry ? node_high_up_r : node_high_r;
    index = {LEAF_IDX_W{indexed && !node_fail_r}} & {high, low};
  end

  always_comb begin
    o_walk = walk_3_r;
    if (active_3_r) begin
      o_walk.kind = kind;
      o_walk.read_here = read;
      o_walk.level = '0;
      o_walk.index = index;
      case (kind)
        WALK_NODE: o_walk.level = next_level_r;
        WALK_ERROR: begin
          o_walk.malformed = !node_ecc_r;
          if (node_fail_r) o_walk.loc = fail_loc_r;
          else if (base_bad) o_walk.loc = base_bad_loc_r;
          else o_walk.loc = node_bad_loc_r;
        end
        default:   ;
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
      clear_r |-> !lookup_read && !i_acc_valid);

  // A clear writes the access words as they are, which the tree holds at zero
  a_clear_zero_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_cs |-> i_acc_node_word == '0 && i_acc_base_word == '0);

  a_acc_addr_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> other_addr == acc_addr);

  a_type_fix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_2_r && !o_node_uncorrectable |-> fixed_type == node.child_type);

  a_count_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_2_r && !base_uncorrectable |-> count_base == base);

  a_sum_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_2_r |-> sum_node_low_r == count_base.node_index[CHILD_W-1:0] &&
                     sum_leaf_low_r == count_base.leaf_base[CHILD_W-1:0]);

  a_child_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_3_r |-> !$isunknown(child_hot) && $onehot(child_hot));

  a_index_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_3_r |-> (indexed && !node_fail_r) == (kind == WALK_NODE || kind == WALK_LEAF) &&
                     (kind != WALK_LEAF || leaf) && (kind != WALK_NODE || !leaf));
`endif

endmodule
