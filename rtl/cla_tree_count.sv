// Range flag and low index sum of every child number of a node
//
// The children of each kind ahead of a child number are counted on the types
// as stored, which are ready at the start of cycle 2, beside the syndrome
// decode. The corrected types then only pick between the stored count, one
// more and one less. Counts are thermometer codes and picks are AND-OR
// selects, so no adder sits on the path.
module cla_tree_count
  import cla_pkg::*;
#(
    parameter  int unsigned NODE_STAGES = 12,
    parameter  int unsigned LEVEL       = 0,
    localparam int unsigned CHILDREN    = 8,
    localparam int unsigned CHILD_W     = 3
) (
    // The last child's type counts for no later child
    input  child_e [CHILDREN-2:0]              i_stored_type,
    input  child_e [CHILDREN-1:0]              i_fixed_type,
    input  base_t                              i_base,
    // The same low bits of the base, on nets of their own for the sums
    input  logic   [ CHILD_W-1:0]              i_node_low,
    input  logic   [ CHILD_W-1:0]              i_leaf_low,
    output logic   [CHILDREN-1:0]              o_child_over,
    output logic   [CHILDREN-1:0][CHILD_W-1:0] o_child_low,
    output logic   [CHILDREN-1:0]              o_child_carry
);

  // Thermometer code of how many of the given bits are set: bit k is set
  // when at least k are. Counts are built by merging the codes of halves,
  // which needs no adder. Synthesis made the counts of full adders, whose
  // carry chain took most of cycle 2.
  localparam int unsigned THERMO_W = CHILDREN + 1;

  typedef logic [THERMO_W-1:0] thermo_t;

  function automatic thermo_t thermo_merge(input thermo_t a, input thermo_t b);
    thermo_t c;
    c = '0;
    for (int i = 0; i < THERMO_W; i++) begin
      for (int j = 0; i + j < THERMO_W; j++) begin
        c[i+j] = c[i+j] | (a[i] & b[j]);
      end
    end
    return c;
  endfunction

  function automatic thermo_t thermo_bit(input logic value);
    thermo_t code;
    code = '0;
    code[0] = 1'b1;
    code[1] = value;
    return code;
  endfunction

  // Bits 0 to n-1 of seven, as pairs, a quad and the rest
  function automatic thermo_t thermo_prefix(input logic [CHILDREN-2:0] bits, input int n);
    thermo_t pair_low;
    thermo_t pair_high;
    thermo_t quad;
    thermo_t rest;
    pair_low = thermo_merge(thermo_bit(bits[0] && n > 0), thermo_bit(bits[1] && n > 1));
    pair_high = thermo_merge(thermo_bit(bits[2] && n > 2), thermo_bit(bits[3] && n > 3));
    quad = thermo_merge(pair_low, pair_high);
    rest = thermo_merge(thermo_merge(thermo_bit(bits[4] && n > 4), thermo_bit(bits[5] && n > 5)),
                        thermo_bit(bits[6] && n > 6));
    return thermo_merge(quad, rest);
  endfunction

  // Counts ahead of every child number, and whether the correction moves them
  logic  [CHILDREN-2:0]             stored_internal;
  logic  [CHILDREN-2:0]             stored_leaf;
  logic  [CHILDREN-2:0]             fixed_internal;
  logic  [CHILDREN-1:0]             fixed_leaf;
  thermo_t [CHILDREN-1:0]            internal_ahead;
  thermo_t [CHILDREN-1:0]            leaf_ahead;
  logic  [CHILDREN-1:0]             internal_up;
  logic  [CHILDREN-1:0]             internal_down;
  logic  [CHILDREN-1:0]             leaf_up;
  logic  [CHILDREN-1:0]             leaf_down;

  always_comb begin
    for (int m = 0; m < CHILDREN - 1; m++) begin
      stored_internal[m] = i_stored_type[m] == CHILD_INTERNAL;
      stored_leaf[m]     = i_stored_type[m] == CHILD_LEAF;
      fixed_internal[m]  = i_fixed_type[m] == CHILD_INTERNAL;
    end
    for (int m = 0; m < CHILDREN; m++) fixed_leaf[m] = i_fixed_type[m] == CHILD_LEAF;
    for (int n = 0; n < CHILDREN; n++) begin
      logic [CHILDREN-2:0] below;
      below = (CHILDREN - 1)'((1 << n) - 1);
      internal_ahead[n] = thermo_prefix(stored_internal, n);
      leaf_ahead[n]     = thermo_prefix(stored_leaf, n);
      internal_up[n]    = |(fixed_internal & ~stored_internal & below);
      internal_down[n]  = |(~fixed_internal & stored_internal & below);
      leaf_up[n]        = |(fixed_leaf[CHILDREN-2:0] & ~stored_leaf & below);
      leaf_down[n]      = |(~fixed_leaf[CHILDREN-2:0] & stored_leaf & below);
    end
  end

  // Range flags for every count k up to 8: index + k >= depth. We test the
  // index once against depth and once against depth - 8, and between the two
  // the low three bits of index - (depth - 8) give the flags of all k. Nine
  // full compares per depth gave the corrected base bits fan-outs of 30 and
  // more, late in cycle 2.
  function automatic logic [CHILDREN:0] over_flags(input logic [LEAF_IDX_W-1:0] index,
                                                   input int unsigned depth);
    logic [CHILDREN:0] flags;
    logic              at_depth;
    logic              near_depth;
    logic [CHILD_W-1:0] offset;
    int                start;
    start      = int'(depth) - CHILDREN;
    at_depth   = 32'(index) >= depth;
    near_depth = start <= 0 || 32'(index) >= start;
    offset     = index[CHILD_W-1:0] - CHILD_W'(start);
    for (int k = 0; k <= CHILDREN; k++) begin
      flags[k] = at_depth || (near_depth && 32'(offset) + k >= CHILDREN);
    end
    return flags;
  endfunction

  // Child levels in classes of one depth: levels 1 and 2 have their own,
  // and every level from 3 on has the same. Each class tests the index once.
  // A test per level, picked in a chain, put a long chain of selects behind
  // the corrected level bits.
  localparam int unsigned CLASSES = 3;

  function automatic int unsigned class_first(input int unsigned c);
    int unsigned first;
    first = c == 0 ? 1 : c == 1 ? 2 : 3;
    return first > LEVEL + 1 ? first : LEVEL + 1;
  endfunction

  function automatic int unsigned class_last(input int unsigned c);
    int unsigned last;
    last = c == 0 ? 1 : c == 1 ? 2 : (1 << LEVEL_W) - 1;
    return last < NODE_STAGES - 1 ? last : NODE_STAGES - 1;
  endfunction

  logic [CLASSES-1:0]             in_class;
  logic [CLASSES-1:0][CHILDREN:0] class_over;
  logic [CHILDREN:0]              node_over;
  logic [CHILDREN:0]              leaf_over;

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    localparam int unsigned FIRST = class_first(c);
    localparam int unsigned LAST = class_last(c);

    if (FIRST <= LAST) begin : g_used
      assign in_class[c] = i_base.node_level >= LEVEL_W'(FIRST) &&
          i_base.node_level <= LEVEL_W'(LAST);
      assign class_over[c] = over_flags(
          LEAF_IDX_W'(i_base.node_index), level_depth(NODE_STAGES, FIRST)
      );

      for (genvar l = FIRST + 1; l <= LAST; l++) begin : g_level
        if (level_depth(NODE_STAGES, l) != level_depth(NODE_STAGES, FIRST)) begin : g_bad_depth
          $error("cla_tree_count: levels of one class must have one depth");
        end
      end
    end else begin : g_unused
      assign in_class[c]   = 1'b0;
      assign class_over[c] = '0;
    end
  end

  // The last level has no internal children and never looks at their level
  // or their base
  if (LEVEL + 1 >= NODE_STAGES) begin : g_last_level
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_level;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_level = ^{i_base.node_level, i_base.node_index};
  end

  // A level outside every class is out of range
  always_comb begin
    node_over = {(CHILDREN + 1) {in_class == '0}};
    for (int c = 0; c < CLASSES; c++) begin
      node_over = node_over | ({(CHILDREN + 1) {in_class[c]}} & class_over[c]);
    end
    leaf_over = over_flags(i_base.leaf_base, LEAVES_PER_TREE);
  end

  // Range flag and {carry, low index} of a count, for the count as stored and
  // one more and one less. The count is one-hot here, so each is an AND-OR
  // over the constants k and the sums low + k.
  typedef enum int unsigned {
    COUNT_SAME = 0,
    COUNT_MORE = 1,
    COUNT_LESS = 2
  } count_e;

  function automatic logic [THERMO_W-1:0] count_select(input thermo_t count, input count_e shift);
    logic [THERMO_W:0] extended;
    logic [THERMO_W-1:0] exact;
    extended = {1'b0, count};
    for (int k = 0; k < THERMO_W; k++) exact[k] = extended[k] && !extended[k+1];
    if (shift == COUNT_MORE) return {exact[THERMO_W-2:0], 1'b0};
    if (shift == COUNT_LESS) return {1'b0, exact[THERMO_W-1:1]};
    return exact;
  endfunction

  function automatic logic [CHILD_W:0] select_sum(input logic [CHILD_W-1:0] low_base,
                                                  input logic [THERMO_W-1:0] select);
    logic [CHILD_W:0] sum;
    sum = '0;
    for (int k = 0; k < THERMO_W; k++) begin
      sum = sum | ({(CHILD_W + 1) {select[k]}} & ({1'b0, low_base} + (CHILD_W + 1)'(k)));
    end
    return sum;
  endfunction

  logic [CHILDREN-1:0][2:0]            internal_child_over;
  logic [CHILDREN-1:0][2:0]            leaf_child_over;
  logic [CHILDREN-1:0][2:0][CHILD_W:0] internal_child_sum;
  logic [CHILDREN-1:0][2:0][CHILD_W:0] leaf_child_sum;

  // The three variants first, then the corrected types pick, last in the cone
  always_comb begin
    for (int n = 0; n < CHILDREN; n++) begin
      for (int v = 0; v < 3; v++) begin
        logic [THERMO_W-1:0] internal_select;
        logic [THERMO_W-1:0] leaf_select;
        internal_select = count_select(internal_ahead[n], count_e'(v));
        leaf_select = count_select(leaf_ahead[n], count_e'(v));
        internal_child_over[n][v] = |(node_over & internal_select);
        leaf_child_over[n][v] = |(leaf_over & leaf_select);
        internal_child_sum[n][v] = select_sum(i_node_low, internal_select);
        leaf_child_sum[n][v] = select_sum(i_leaf_low, leaf_select);
      end
    end
  end

  always_comb begin
    for (int n = 0; n < CHILDREN; n++) begin
      count_e internal_shift;
      count_e leaf_shift;
      internal_shift = internal_up[n] ? COUNT_MORE : internal_down[n] ? COUNT_LESS : COUNT_SAME;
      leaf_shift = leaf_up[n] ? COUNT_MORE : leaf_down[n] ? COUNT_LESS : COUNT_SAME;
      if (fixed_leaf[n]) begin
        o_child_over[n] = leaf_child_over[n][leaf_shift];
        {o_child_carry[n], o_child_low[n]} = leaf_child_sum[n][leaf_shift];
      end else begin
        o_child_over[n] = internal_child_over[n][internal_shift];
        {o_child_carry[n], o_child_low[n]} = internal_child_sum[n][internal_shift];
      end
    end
  end

endmodule
