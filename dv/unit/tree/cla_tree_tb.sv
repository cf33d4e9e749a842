// Unit testbench of cla_tree
//
// +TEST selects tree_random, tree_malformed, tree_ecc, tree_access_under_traffic
// or tree_scrub. The walk model below follows the tree walk and
// malformed-table rules of the interface specification and decodes every word
// from its documented bit positions, so it shares no code with the RTL. The
// layout comes from the package of the file list.
`timescale 1ns / 1ps

module cla_tree_tb
  import cla_pkg::*;
  import cla_layout_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned OVF_ENTRIES   = 256
);

  localparam int unsigned TREE_LAT = 3 * NODE_STAGES + 3;
  localparam int unsigned KEY_TAPS = 3 * NODE_STAGES + 2;
  localparam int unsigned WIDE = 512;
  localparam int unsigned CLEAR_CYCLES_MAX = 8400;
  localparam int unsigned OP_TIMEOUT = 2000;

  // Spec constants, restated. The layout build shrinks the depths with the
  // defines of the RTL package.
`ifdef CLA_LEAVES_PER_TREE
  localparam int unsigned SPEC_LEAVES = `CLA_LEAVES_PER_TREE;
`else
  localparam int unsigned SPEC_LEAVES = 8192;
`endif
`ifdef CLA_RULE_SLOTS
  localparam int unsigned SPEC_SLOTS = `CLA_RULE_SLOTS;
`else
  localparam int unsigned SPEC_SLOTS = 49152;
`endif
`ifdef CLA_NODES_PER_TREE
  localparam int unsigned SPEC_NODES = `CLA_NODES_PER_TREE;
`else
  localparam int unsigned SPEC_NODES = 4096;
`endif
  localparam int unsigned SPEC_BUCKETS = SPEC_SLOTS / (NUM_TREES * BUCKET_STAGES);
  localparam int unsigned ENDPOINT_OFF = 27;

  typedef logic [WIDE-1:0] wide_t;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                   dut_valid;
  logic                                   dut_gen;
  logic      [NODE_STAGES-1:0][KEY_W-1:0] dut_level_key;
  tree_out_t                              dut_out;
  logic                                   dut_acc_valid;
  acc_op_t                                dut_acc_op;
  logic                                   dut_acc_ready;
  logic                                   dut_acc_cancel;
  logic                                   dut_ret_valid;
  acc_ret_t                               dut_ret;
  logic                                   dut_clear_done;

  cla_tree #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .TREE_ID      (0)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (dut_valid),
      .i_gen       (dut_gen),
      .i_level_key (dut_level_key),
      .o_out       (dut_out),
      .i_acc_valid (dut_acc_valid),
      .i_acc_op    (dut_acc_op),
      .o_acc_ready (dut_acc_ready),
      .i_acc_cancel(dut_acc_cancel),
      .o_ret_valid (dut_ret_valid),
      .o_ret       (dut_ret),
      .o_clear_done(dut_clear_done)
  );

  // ---------------------------------------------------------------------------
  // Checks and counters
  // ---------------------------------------------------------------------------
  string       test_name;
  int unsigned checks;
  int unsigned errors;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR: %s", what);
    end
  endtask

  function automatic wide_t random_bits(input int unsigned width);
    wide_t value;
    value = '0;
    for (int b = 0; b < WIDE; b += 32) value[b+:32] = $urandom;
    for (int b = width; b < WIDE; b++) value[b] = 1'b0;
    return value;
  endfunction

  function automatic wide_t low_mask(input int unsigned width);
    wide_t value;
    value = '0;
    for (int b = 0; b < width; b++) value[b] = 1'b1;
    return value;
  endfunction

  function automatic int unsigned pick(input int unsigned range);
    return $urandom % range;
  endfunction

  // ---------------------------------------------------------------------------
  // Layout and sizes, from the specification
  // ---------------------------------------------------------------------------
  int unsigned field_off [MAX_FIELDS];
  int unsigned node_bits;

  initial begin
    int unsigned off;
    off = 0;
    for (int f = 0; f < MAX_FIELDS; f++) begin
      field_off[f] = off;
      if (f < NUM_FIELDS) off += FIELD_W[f];
    end
    node_bits = ENDPOINT_OFF + 3 * FIELD_MAX_W;
  end

  function automatic int unsigned depth_of(input int unsigned level);
    if (level >= NODE_STAGES) return 0;
    if (level == 0) return 4;
    if (level == 1) return 32;
    if (level == 2) return 128;
    return (SPEC_NODES - 164) / (NODE_STAGES - 3);
  endfunction

  function automatic wide_t key_field(input wide_t key, input int unsigned field);
    return (key >> field_off[field]) & low_mask(FIELD_W[field]);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference tables: data bits and the injection each word was written with
  // ---------------------------------------------------------------------------
  wide_t       node_mem   [int];
  int unsigned node_inject[int];
  int unsigned node_flip  [int];
  wide_t       base_mem   [int];
  int unsigned base_inject[int];
  int unsigned base_flip  [int];
  wide_t       leaf_mem   [int];
  int unsigned leaf_inject[int];
  wide_t       root_mem   [2];
  int unsigned root_inject[2];

  // Data widths of the words, from the specification
  localparam int unsigned BASE_BITS = 30;
  localparam int unsigned LEAF_BITS = 32;
  localparam int unsigned ROOT_BITS = 20;

  // Syndrome of segment 0 after the injected flips of data bit 0 (position
  // 3) and data bit 1 (position 5): the Hamming bits, then the overall parity
  function automatic int unsigned injected_syndrome(input int unsigned data_bits,
                                                    input int unsigned inject);
    int unsigned seg_bits;
    int unsigned hamming;
    seg_bits = data_bits < 64 ? data_bits : 64;
    hamming = 0;
    while ((1 << hamming) < seg_bits + hamming + 1) hamming++;
    if (inject == 1) return (1 << hamming) | 3;
    if (inject == 2) return 3 ^ 5;
    return 0;
  endfunction

  // Position code of data bit i of a segment: the i-th integer from 3 upward
  // that is not a power of two
  function automatic int unsigned bit_position(input int unsigned bit_index);
    int unsigned position;
    int unsigned seen;
    position = 2;
    seen = 0;
    while (seen <= bit_index) begin
      position++;
      if ((position & (position - 1)) != 0) seen++;
    end
    return position;
  endfunction

  // Content words may carry a single flip at another data bit of segment 0
  function automatic int unsigned content_syndrome(input int key, input int unsigned inject);
    int unsigned flip;
    int unsigned hamming;
    flip = node_flip.exists(key) ? node_flip[key] : 0;
    if (inject != 1 || flip == 0) return injected_syndrome(node_bits, inject);
    hamming = 0;
    while ((1 << hamming) < 64 + hamming + 1) hamming++;
    return (1 << hamming) | bit_position(flip);
  endfunction

  function automatic int unsigned base_syndrome(input int key, input int unsigned inject);
    int unsigned flip;
    int unsigned hamming;
    flip = base_flip.exists(key) ? base_flip[key] : 0;
    if (inject != 1 || flip == 0) return injected_syndrome(BASE_BITS, inject);
    hamming = 0;
    while ((1 << hamming) < BASE_BITS + hamming + 1) hamming++;
    return (1 << hamming) | bit_position(flip);
  endfunction

  function automatic int node_key(input int unsigned level, input int unsigned index);
    return int'(level * 8192 + index);
  endfunction

  function automatic int base_key(input int unsigned gen, input int unsigned level,
                                  input int unsigned index);
    return int'(gen * 8192 * 32 + level * 8192 + index);
  endfunction

  function automatic wide_t stored(ref wide_t mem[int], input int key);
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic int unsigned stored_inject(ref int unsigned mem[int], input int key);
    if (mem.exists(key)) return mem[key];
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Walk model
  // ---------------------------------------------------------------------------
  typedef enum int {
    END_MISS,
    END_HIT,
    END_ECC,
    END_ROOT_BAD,
    END_CUTS_ZERO,
    END_FIELD_BAD,
    END_RESERVED,
    END_LAST_LEVEL,
    END_LEVEL_BAD,
    END_INDEX_BAD,
    END_LEAF_BAD,
    END_BUCKET_BAD,
    END_KINDS
  } end_e;

  typedef struct {
    bit          hit;
    bit          error;
    bit          corrected;
    int unsigned bucket;
    int unsigned mask;
    end_e        how;
    int unsigned nodes;
    bit          type_fixed;
    err_loc_t    loc;
  } walk_result_t;

  function automatic walk_result_t no_result();
    walk_result_t result;
    result.hit = 0;
    result.error = 0;
    result.corrected = 0;
    result.bucket = 0;
    result.mask = 0;
    result.how = END_MISS;
    result.nodes = 0;
    result.type_fixed = 0;
    result.loc = '0;
    return result;
  endfunction

  function automatic err_loc_t make_loc(input table_e table_sel, input bit gen,
                                        input int unsigned stage, input int unsigned index,
                                        input int unsigned syndrome);
    err_loc_t loc;
    loc.table_sel = table_sel;
    loc.gen = gen;
    loc.stage = LEVEL_W'(stage);
    loc.index = 16'(index);
    loc.syndrome = SYNDROME_W'(syndrome);
    return loc;
  endfunction

  // The first corrected word stays the location unless an error comes later
  function automatic void note_corrected(ref walk_result_t result, input err_loc_t loc);
    if (!result.corrected) result.loc = loc;
    result.corrected = 1;
  endfunction

  function automatic void note_error(ref walk_result_t result, input end_e how,
                                     input err_loc_t loc);
    result.error = 1;
    result.how = how;
    result.loc = loc;
  endfunction

  function automatic walk_result_t model_walk(input wide_t key, input bit gen);
    walk_result_t result;
    wide_t root;
    int unsigned level;
    int unsigned index;
    int unsigned leaf_index;
    bit at_leaf;

    result = no_result();
    root   = root_mem[gen];
    if (root_inject[gen] == 2) begin
      note_error(result, END_ECC, make_loc(TBL_ROOT, gen, 0, 0, injected_syndrome(ROOT_BITS, 2)));
      return result;
    end
    if (root_inject[gen] == 1) begin
      note_corrected(result, make_loc(TBL_ROOT, gen, 0, 0, injected_syndrome(ROOT_BITS, 1)));
    end
    if (!root[19]) return result;

    at_leaf = root[18];
    index = root[12:0];
    level = root[17:13];
    leaf_index = index;
    if (!at_leaf && (level >= NODE_STAGES || index >= depth_of(level))) begin
      note_error(result, END_ROOT_BAD, make_loc(TBL_ROOT, gen, 0, 0, 0));
      return result;
    end

    while (!at_leaf) begin
      wide_t content;
      wide_t base;
      int unsigned content_inject;
      int unsigned base_inject_now;
      int unsigned cuts;
      int unsigned child;
      int unsigned kind;
      int unsigned same_before;
      err_loc_t node_at;
      err_loc_t base_at;

      result.nodes++;
      content = stored(node_mem, node_key(level, index));
      content_inject = stored_inject(node_inject, node_key(level, index));
      base = stored(base_mem, base_key(gen, level, index));
      base_inject_now = stored_inject(base_inject, base_key(gen, level, index));
      node_at = make_loc(TBL_NODE, 0, level, index, 0);
      base_at = make_loc(TBL_BASE, gen, level, index, 0);
      // Both words are read together, so a corrected word counts even when
      // the other one fails
      if (content_inject == 1) begin
        node_at.syndrome = SYNDROME_W'(content_syndrome(node_key(level, index), 1));
        if (node_flip.exists(node_key(level, index)) && node_flip[node_key(level, index)] >= 11)
          result.type_fixed = 1;
        note_corrected(result, node_at);
        node_at.syndrome = '0;
      end
      if (base_inject_now == 1) begin
        base_at.syndrome = SYNDROME_W'(base_syndrome(base_key(gen, level, index), 1));
        note_corrected(result, base_at);
        base_at.syndrome = '0;
      end
      if (content_inject == 2) begin
        node_at.syndrome = SYNDROME_W'(content_syndrome(node_key(level, index), 2));
        note_error(result, END_ECC, node_at);
        return result;
      end
      if (base_inject_now == 2) begin
        base_at.syndrome = SYNDROME_W'(injected_syndrome(BASE_BITS, 2));
        note_error(result, END_ECC, base_at);
        return result;
      end

      cuts = content[1:0];
      if (cuts == 0) begin
        note_error(result, END_CUTS_ZERO, node_at);
        return result;
      end
      child = 0;
      for (int c = 0; c < 3; c++) begin
        int unsigned field;
        wide_t endpoint;
        if (c < cuts) begin
          field = (content >> (2 + 3 * c)) & 7;
          if (field >= NUM_FIELDS) begin
            note_error(result, END_FIELD_BAD, node_at);
            return result;
          end
          endpoint = (content >> (ENDPOINT_OFF + c * FIELD_MAX_W)) & low_mask(FIELD_MAX_W);
          if (key_field(key, field) > endpoint) child += 1 << c;
        end
      end

      kind = (content >> (11 + 2 * child)) & 3;
      same_before = 0;
      for (int m = 0; m < child; m++) begin
        if (((content >> (11 + 2 * m)) & 3) == kind) same_before++;
      end

      case (kind)
        0: return result;
        1: begin
          int unsigned next_level;
          int unsigned next_index;
          if (level == NODE_STAGES - 1) begin
            note_error(result, END_LAST_LEVEL, node_at);
            return result;
          end
          next_level = base[4:0];
          next_index = base[16:5] + same_before;
          if (next_level <= level || next_level >= NODE_STAGES) begin
            note_error(result, END_LEVEL_BAD, base_at);
            return result;
          end
          if (next_index >= depth_of(next_level)) begin
            note_error(result, END_INDEX_BAD, base_at);
            return result;
          end
          level = next_level;
          index = next_index;
        end
        2: begin
          leaf_index = base[29:17] + same_before;
          if (leaf_index >= SPEC_LEAVES) begin
            note_error(result, END_LEAF_BAD, base_at);
            return result;
          end
          at_leaf = 1;
        end
        default: begin
          note_error(result, END_RESERVED, node_at);
          return result;
        end
      endcase
    end

    begin
      wide_t leaf;
      int unsigned inject;
      leaf   = stored(leaf_mem, int'(leaf_index));
      inject = stored_inject(leaf_inject, int'(leaf_index));
      if (inject == 2) begin
        note_error(result, END_ECC, make_loc(TBL_LEAF, 0, 0, leaf_index,
                                             injected_syndrome(LEAF_BITS, 2)));
        return result;
      end
      if (inject == 1) begin
        note_corrected(result, make_loc(TBL_LEAF, 0, 0, leaf_index,
                                        injected_syndrome(LEAF_BITS, 1)));
      end
      if (leaf[15:0] >= SPEC_BUCKETS) begin
        note_error(result, END_BUCKET_BAD, make_loc(TBL_LEAF, 0, 0, leaf_index, 0));
        return result;
      end
      result.hit = 1;
      result.how = END_HIT;
      result.bucket = leaf[15:0];
      result.mask = leaf[31:16] & ((1 << BUCKET_STAGES) - 1);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup driver and output checker
  // ---------------------------------------------------------------------------
  int unsigned  traffic_percent;
  int           traffic_gen;
  bit           running;
  longint       cycle;
  wide_t        key_pipe        [KEY_TAPS+1];
  walk_result_t expect_pipe     [         $];
  bit           expect_valid    [         $];
  bit           expect_gen      [         $];
  int unsigned  lookups;
  int unsigned  outcome_count   [ END_KINDS];
  int unsigned  corrected_count;
  int unsigned  type_fixed_count;
  int unsigned  deep_count;
  int unsigned  ret_expected;
  wide_t        endpoint_pool   [         $];

  function automatic wide_t make_key();
    wide_t key;
    key = '0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      wide_t value;
      value = random_bits(FIELD_W[f]);
      // Near an endpoint: equal, one off, or equal in the upper chunks only
      if (endpoint_pool.size() > 0 && pick(3) == 0) begin
        wide_t endpoint;
        endpoint = endpoint_pool[pick(endpoint_pool.size())];
        case (pick(
            4
        ))
          0: value = endpoint;
          1: value = endpoint + 1;
          2: value = endpoint - 1;
          default: value = endpoint ^ random_bits(32 * pick(FIELD_MAX_W / 32 + 1));
        endcase
        value &= low_mask(FIELD_W[f]);
      end
      key |= value << field_off[f];
    end
    return key;
  endfunction

  always @(negedge clk) begin
    if (running) begin
      cycle++;

      // Output of the lookup sent TREE_LAT cycles ago
      if (expect_pipe.size() == TREE_LAT) begin
        walk_result_t want;
        bit want_valid;
        bit want_gen;
        want = expect_pipe.pop_front();
        want_valid = expect_valid.pop_front();
        want_gen = expect_gen.pop_front();
        check(dut_out.valid === want_valid, $sformatf(
              "cycle %0d: valid %b, expected %b", cycle, dut_out.valid, want_valid));
        if (want_valid) begin
          check(
              dut_out.gen === want_gen && dut_out.hit === want.hit &&
                dut_out.error === want.error && dut_out.corrected === want.corrected &&
                dut_out.loc === want.loc &&
                (!want.hit || (dut_out.bucket === BUCKET_W'(want.bucket) &&
                               dut_out.slot_mask === MASK_W'(want.mask))),
              $sformatf(
              {
                "cycle %0d: out gen %b hit %b error %b corrected %b bucket %0d ",
                "mask %h loc %h, expected gen %b hit %b error %b corrected %b bucket %0d ",
                "mask %h loc %h (%s)"
              },
              cycle,
              dut_out.gen,
              dut_out.hit,
              dut_out.error,
              dut_out.corrected,
              dut_out.bucket,
              dut_out.slot_mask,
              dut_out.loc,
              want_gen,
              want.hit,
              want.error,
              want.corrected,
              want.bucket,
              want.mask,
              want.loc,
              want.how.name()
              ));
        end
      end

      // Next lookup and the key taps of every level
      for (int d = KEY_TAPS; d > 0; d--) key_pipe[d] = key_pipe[d-1];
      key_pipe[0] = make_key();
      dut_valid = pick(100) < traffic_percent;
      dut_gen = traffic_gen < 0 ? 1'(pick(2)) : 1'(traffic_gen);
      for (int l = 0; l < NODE_STAGES; l++) dut_level_key[l] = KEY_W'(key_pipe[3*l+2]);
      begin
        walk_result_t want;
        want = no_result();
        if (dut_valid) begin
          want = model_walk(key_pipe[0], dut_gen);
          lookups++;
          outcome_count[want.how]++;
          if (want.corrected) corrected_count++;
          if (want.type_fixed) type_fixed_count++;
          if (want.nodes >= 3) deep_count++;
        end
        expect_pipe.push_back(want);
        expect_valid.push_back(dut_valid);
        expect_gen.push_back(dut_gen);
      end
    end

    // Access bus protocol
    if (rst_n) begin
      if (!dut_clear_done) check(!dut_acc_ready, "access ready same_before the memory clear ended");
      if (dut_ret_valid) begin
        check(ret_expected > 0, "return pulse without an operation");
        if (ret_expected > 0) ret_expected--;
      end
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Lets every lookup in flight come out and be checked
  task automatic drain();
    traffic_percent = 0;
    wait_cycles(TREE_LAT + 2);
  endtask

  // ---------------------------------------------------------------------------
  // Access bus driver, one operation at a time as the engine does
  // ---------------------------------------------------------------------------
  task automatic access (input acc_op_t op, output acc_ret_t ret);
    int unsigned waited;
    while (!dut_acc_ready) @(negedge clk);
    dut_acc_valid = 1'b1;
    dut_acc_op = op;
    ret_expected++;
    @(negedge clk);
    dut_acc_valid = 1'b0;
    dut_acc_op = '0;
    waited = 0;
    while (!dut_ret_valid) begin
      @(negedge clk);
      waited++;
      if (waited > OP_TIMEOUT)
        $fatal(1, "FAIL cla_tree_tb %s: no return for table %0d", test_name, op.table_sel);
    end
    ret = dut_ret;
  endtask

  function automatic acc_op_t new_op(input table_e table_sel, input int unsigned stage,
                                     input int unsigned index, input bit gen);
    acc_op_t op;
    op = '0;
    op.table_sel = table_sel;
    op.stage = LEVEL_W'(stage);
    op.index = 16'(index);
    op.gen = gen;
    return op;
  endfunction

  function automatic inject_e inject_of(input int unsigned inject);
    if (inject == 1) return INJECT_SINGLE;
    if (inject == 2) return INJECT_DOUBLE;
    return INJECT_NONE;
  endfunction

  // Content and the base of one generation in one operation
  task automatic write_node(input int unsigned level, input int unsigned index, input bit gen,
                            input bit write_content, input wide_t content, input bit write_base,
                            input wide_t base, input int unsigned inject);
    acc_op_t  op;
    acc_ret_t ret;
    op = new_op(TBL_NODE, level, index, gen);
    op.write_a = write_content;
    op.write_b = write_base;
    op.data_a = DATA_A_W'(content);
    op.data_b = DATA_B_W'(base);
    op.inject = inject_of(inject);
    if (write_content) begin
      node_mem[node_key(level, index)] = content;
      node_inject[node_key(level, index)] = inject;
      node_flip[node_key(level, index)] = 0;
    end
    if (write_base) begin
      base_mem[base_key(gen, level, index)] = base;
      base_inject[base_key(gen, level, index)] = inject;
      base_flip[base_key(gen, level, index)] = 0;
    end
    access (op, ret);
    check(ret == '0, "write returned data");
  endtask

  task automatic write_leaf(input int unsigned index, input wide_t leaf, input int unsigned inject);
    acc_op_t  op;
    acc_ret_t ret;
    op = new_op(TBL_LEAF, 0, index, 0);
    op.write_a = 1'b1;
    op.data_a = DATA_A_W'(leaf);
    op.inject = inject_of(inject);
    leaf_mem[int'(index)] = leaf;
    leaf_inject[int'(index)] = inject;
    access (op, ret);
    check(ret == '0, "write returned data");
  endtask

  task automatic write_root(input bit gen, input wide_t root, input int unsigned inject);
    acc_op_t  op;
    acc_ret_t ret;
    op = new_op(TBL_ROOT, 0, 0, gen);
    op.write_b = 1'b1;
    op.data_b = DATA_B_W'(root);
    op.inject = inject_of(inject);
    root_mem[gen] = root;
    root_inject[gen] = inject;
    access (op, ret);
    check(ret == '0, "write returned data");
  endtask

  task automatic read_check(input table_e table_sel, input int unsigned stage,
                            input int unsigned index, input bit gen);
    acc_op_t op;
    acc_ret_t ret;
    wide_t want;
    int unsigned inject;
    int unsigned width;
    op = new_op(table_sel, stage, index, gen);
    op.read = 1'b1;
    case (table_sel)
      TBL_NODE: begin
        want   = stored(node_mem, node_key(stage, index));
        inject = stored_inject(node_inject, node_key(stage, index));
        width  = node_bits;
      end
      TBL_BASE: begin
        want   = stored(base_mem, base_key(gen, stage, index));
        inject = stored_inject(base_inject, base_key(gen, stage, index));
        width  = 30;
      end
      TBL_LEAF: begin
        want   = stored(leaf_mem, int'(index));
        inject = stored_inject(leaf_inject, int'(index));
        width  = 32;
      end
      default: begin
        want   = root_mem[gen];
        inject = root_inject[gen];
        width  = ROOT_BITS;
      end
    endcase
    want &= low_mask(width);
    access (op, ret);
    check(ret.corrected === (inject == 1) && ret.uncorrectable === (inject == 2) &&
          !ret.cancelled && ret.syndrome === SYNDROME_W'(table_sel == TBL_NODE ?
          content_syndrome(node_key(stage, index), inject) : table_sel == TBL_BASE ?
          base_syndrome(base_key(gen, stage, index), inject) : injected_syndrome(width, inject)),
          $sformatf(
          "read %s stage %0d index %0d gen %0d: flags %b%b syndrome %h, injected %0d",
          table_sel.name(),
          stage,
          index,
          gen,
          ret.corrected,
          ret.uncorrectable,
          ret.syndrome,
          inject
          ));
    // The data of an uncorrectable word is not defined
    if (inject != 2) begin
      check(wide_t'(ret.data) === want, $sformatf(
            "read %s stage %0d index %0d gen %0d: data %h, expected %h",
            table_sel.name(),
            stage,
            index,
            gen,
            ret.data,
            want
            ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random trees
  // ---------------------------------------------------------------------------
  // Words in use per level and leaves in use; a region is half of each
  localparam int unsigned FILL_MAX = 48;
  localparam int unsigned LEAF_FILL = 256;

  int unsigned malformed_percent;
  int unsigned inject_percent;

  function automatic int unsigned fill_of(input int unsigned level);
    return depth_of(level) < FILL_MAX ? depth_of(level) : FILL_MAX;
  endfunction

  // Region 2 is the whole fill, regions 0 and 1 are its halves
  function automatic int unsigned region_lo(input int unsigned size, input int unsigned region);
    return region == 1 ? size / 2 : 0;
  endfunction

  function automatic int unsigned region_hi(input int unsigned size, input int unsigned region);
    return region == 0 ? size / 2 : size;
  endfunction

  function automatic int unsigned random_inject();
    if (pick(100) >= inject_percent) return 0;
    return 1 + pick(2);
  endfunction

  // Malformed words of one kind, or of every kind when malformed_kind is END_KINDS
  end_e malformed_kind;

  function automatic bit malformed_roll(input end_e kind);
    return (malformed_kind == END_KINDS || malformed_kind == kind) && pick(100) < malformed_percent;
  endfunction

  function automatic wide_t make_content(input int unsigned level);
    wide_t word;
    int unsigned cuts;
    cuts = 1 + pick(3);
    word = '0;
    word[1:0] = 2'(cuts);
    for (int c = 0; c < 3; c++) begin
      int unsigned field;
      wide_t endpoint;
      // Unused cuts may name any field, which must not count as malformed
      field = c < cuts ? pick(NUM_FIELDS) : pick(8);
      word[2+3*c+:3] = 3'(field);
      endpoint = pick(10) == 0 ? random_bits(FIELD_MAX_W) : random_bits(FIELD_W[field%NUM_FIELDS]);
      if (pick(4) == 0)
        endpoint = endpoint_pool.size() > 0 ? endpoint_pool[pick(endpoint_pool.size())] : endpoint;
      if (endpoint_pool.size() < 512) endpoint_pool.push_back(endpoint);
      word |= endpoint << (ENDPOINT_OFF + c * FIELD_MAX_W);
    end
    for (int n = 0; n < 8; n++) begin
      int unsigned roll;
      int unsigned kind;
      roll = pick(100);
      kind = roll < 15 ? 0 : roll < 60 ? 1 : 2;
      if (level == NODE_STAGES - 1 && kind == 1) kind = 2;
      word[11+2*n+:2] = 2'(kind);
    end
    if (malformed_roll(END_CUTS_ZERO)) word[1:0] = 2'd0;
    if (malformed_roll(END_FIELD_BAD))
      word[2+3*pick(cuts)+:3] = 3'(NUM_FIELDS + pick(8 - NUM_FIELDS));
    if (malformed_roll(END_RESERVED)) word[11+2*pick(8)+:2] = 2'd3;
    if (level == NODE_STAGES - 1 && malformed_roll(END_LAST_LEVEL)) begin
      for (int n = 0; n < 8; n++) if (pick(2) == 0) word[11+2*n+:2] = 2'd1;
    end
    return word;
  endfunction

  function automatic wide_t make_base(input int unsigned level, input wide_t content,
                                      input int unsigned region);
    wide_t word;
    int unsigned internal_count;
    int unsigned leaf_count;
    int unsigned next_level;
    int unsigned lo;
    int unsigned hi;
    int unsigned node_index;
    int unsigned leaf_base;

    internal_count = 0;
    leaf_count = 0;
    for (int n = 0; n < 8; n++) begin
      if (content[11+2*n+:2] == 2'd1) internal_count++;
      if (content[11+2*n+:2] == 2'd2) leaf_count++;
    end

    next_level = level + 1 + pick(3);
    if (pick(4) == 0 && level + 1 < NODE_STAGES)
      next_level = level + 1 + pick(NODE_STAGES - 1 - level);
    if (pick(6) == 0) next_level = NODE_STAGES - 1;
    if (next_level >= NODE_STAGES) next_level = NODE_STAGES - 1;
    if (level == NODE_STAGES - 1) next_level = pick(32);
    lo = region_lo(fill_of(next_level), region);
    hi = region_hi(fill_of(next_level), region);
    node_index = hi - lo >= internal_count ? lo + pick(hi - lo - internal_count + 1) : lo;
    lo = region_lo(LEAF_FILL, region);
    hi = region_hi(LEAF_FILL, region);
    leaf_base = lo + pick(hi - lo - leaf_count + 1);

    if (malformed_roll(END_LEVEL_BAD)) begin
      next_level = pick(2) == 0 ? pick(level + 1) : NODE_STAGES + pick(32 - NODE_STAGES);
    end
    if (malformed_roll(END_INDEX_BAD)) begin
      node_index = pick(2) == 0 ? 4095 - pick(3) : depth_of(next_level) - pick(2);
    end
    if (malformed_roll(END_LEAF_BAD)) leaf_base = 8191;

    word = '0;
    word[4:0] = 5'(next_level);
    word[16:5] = 12'(node_index);
    word[29:17] = 13'(leaf_base);
    return word;
  endfunction

  function automatic wide_t make_leaf();
    wide_t word;
    word = '0;
    word[15:0] = malformed_roll(END_BUCKET_BAD) ? 16'(SPEC_BUCKETS + pick(65536 - SPEC_BUCKETS)) :
        16'(pick(SPEC_BUCKETS));
    word[31:16] = 16'($urandom);
    return word;
  endfunction

  // Roots in levels 0 to 2 only, for tests that set each root once
  bit shallow_roots;

  function automatic wide_t make_root(input int unsigned region);
    wide_t word;
    int unsigned roll;
    int unsigned level;
    word = '0;
    roll = shallow_roots ? 100 : pick(100);
    word[19] = roll >= 5;
    if (roll < 15) begin
      word[18] = 1'b1;
      word[12:0] = 13'(region_lo(LEAF_FILL, region) +
                       pick(region_hi(LEAF_FILL, region) - region_lo(LEAF_FILL, region)));
    end else begin
      level = pick(2) == 0 || shallow_roots ? pick(3) : pick(NODE_STAGES);
      word[17:13] = 5'(level);
      word[12:0] = 13'(region_lo(fill_of(level), region) +
                       pick(region_hi(fill_of(level), region) - region_lo(fill_of(level), region)));
    end
    if (malformed_roll(END_ROOT_BAD)) begin
      word[19:18] = 2'b10;
      if (pick(2) == 0) word[17:13] = 5'(NODE_STAGES + pick(32 - NODE_STAGES));
      else word[12:0] = 13'(depth_of(word[17:13]) + pick(SPEC_LEAVES - depth_of(word[17:13])));
    end
    return word;
  endfunction

  // Content and bases of generation gen in one operation per node, over a
  // region of every level, then its leaves and root
  task automatic build_tree(input bit gen, input int unsigned region, input bit leaves);
    for (int unsigned l = 0; l < NODE_STAGES; l++) begin
      for (
          int unsigned i = region_lo(fill_of(l), region); i < region_hi(fill_of(l), region); i++
      ) begin
        wide_t content;
        content = make_content(l);
        write_node(l, i, gen, 1'b1, content, 1'b1, make_base(l, content, region), random_inject());
      end
    end
    if (leaves) begin
      for (
          int unsigned i = region_lo(LEAF_FILL, region); i < region_hi(LEAF_FILL, region); i++
      ) begin
        write_leaf(i, make_leaf(), random_inject());
      end
    end
    write_root(gen, make_root(region), random_inject());
  endtask

  // Bases of the other generation over the content already written
  task automatic build_bases(input bit gen, input int unsigned region);
    for (int unsigned l = 0; l < NODE_STAGES; l++) begin
      for (
          int unsigned i = region_lo(fill_of(l), region); i < region_hi(fill_of(l), region); i++
      ) begin
        write_node(l, i, gen, 1'b0, '0, 1'b1, make_base(l, stored(node_mem, node_key(l, i)), region
                   ), random_inject());
      end
    end
    write_root(gen, make_root(region), random_inject());
  endtask

  // Every word in use, plus a few cleared ones past the fill
  task automatic read_all(input int unsigned region);
    for (int unsigned l = 0; l < NODE_STAGES; l++) begin
      for (
          int unsigned i = region_lo(fill_of(l), region); i < region_hi(fill_of(l), region); i++
      ) begin
        read_check(TBL_NODE, l, i, 0);
        read_check(TBL_BASE, l, i, 0);
        read_check(TBL_BASE, l, i, 1);
      end
      read_check(TBL_NODE, l, depth_of(l) - 1, 0);
      read_check(TBL_BASE, l, depth_of(l) - 1, 1);
    end
    for (int unsigned i = region_lo(LEAF_FILL, region); i < region_hi(LEAF_FILL, region); i++) begin
      read_check(TBL_LEAF, 0, i, 0);
    end
    read_check(TBL_LEAF, 0, SPEC_LEAVES - 1, 0);
    read_check(TBL_ROOT, 0, 0, 0);
    read_check(TBL_ROOT, 0, 0, 1);
  endtask

  task automatic run_traffic(input int unsigned count, input int unsigned percent, input int gen);
    int unsigned start;
    start = lookups;
    traffic_gen = gen;
    traffic_percent = percent;
    while (lookups - start < count) @(negedge clk);
    traffic_percent = 0;
  endtask

  // Traffic in chunks with a new root of one generation before each
  task automatic traffic_new_roots(input int unsigned chunks, input int unsigned count,
                                   input int unsigned percent);
    for (int r = 0; r < chunks; r++) begin
      write_root(r % 2, make_root(2), random_inject());
      run_traffic(count, percent, -1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_random();
    for (int round = 0; round < 2; round++) begin
      build_tree(0, 2, 1);
      build_bases(1, 2);
      read_all(2);
      traffic_new_roots(8, 500, 70 + 15 * round);
      run_traffic(1000, 100, -1);
      drain();
    end
  endtask

  task automatic test_malformed();
    // One kind at a time, so that walks reach the deep kinds too
    malformed_percent = 40;
    for (int k = END_ROOT_BAD; k < END_KINDS; k++) begin
      int unsigned before_round;
      malformed_kind = end_e'(k);
      before_round   = outcome_count[k];
      build_tree(0, 2, 1);
      build_bases(1, 2);
      traffic_new_roots(16, 80, 85);
      drain();
      $display("malformed round %s: %0d lookups of that kind", malformed_kind.name(),
               outcome_count[k] - before_round);
    end
    malformed_percent = 8;
    malformed_kind = END_KINDS;
    build_tree(0, 2, 1);
    build_bases(1, 2);
    read_all(2);
    traffic_new_roots(6, 500, 85);
    last_level_walks();
  endtask

  // Walks into a node of the last level whose children are all internal,
  // placed on purpose because random trees reach the last level of a deep
  // build too seldom. Root 0 is a level-0 node whose eight children are the
  // last-level nodes 0 to 7, and root 1 is one of those nodes.
  task automatic last_level_walks();
    int unsigned last;
    int unsigned outcomes_before;
    int unsigned lookups_before;
    wide_t content;
    wide_t root;
    last = NODE_STAGES - 1;
    malformed_percent = 0;
    drain();

    for (int unsigned i = 0; i < 8; i++) begin
      content = make_content(last);
      for (int n = 0; n < 8; n++) content[11+2*n+:2] = 2'd1;
      write_node(last, i, 0, 1'b1, content, 1'b1, make_base(last, content, 2), 0);
      write_node(last, i, 1, 1'b0, '0, 1'b1, make_base(last, content, 2), 0);
    end
    content = make_content(0);
    for (int n = 0; n < 8; n++) content[11+2*n+:2] = 2'd1;
    write_node(0, 0, 0, 1'b1, content, 1'b1, wide_t'(last), 0);
    write_node(0, 0, 1, 1'b0, '0, 1'b1, wide_t'(last), 0);

    root = '0;
    root[19] = 1'b1;
    write_root(0, root, 0);
    root[17:13] = 5'(last);
    root[12:0] = 13'(pick(8));
    write_root(1, root, 0);

    outcomes_before = outcome_count[END_LAST_LEVEL];
    lookups_before = lookups;
    run_traffic(200, 85, -1);
    drain();
    require(outcome_count[END_LAST_LEVEL] - outcomes_before == lookups - lookups_before,
            "every walk of the placed tree ends at the last level");
  endtask

  // Flips a type bit of child 0 or 1 in a clean content word of level 0,
  // whose words are flops. Every later child's count includes those types, so
  // lookups must correct the type before they count.
  task automatic flip_child_type(input int unsigned index);
    int key;
    int unsigned flip;
    key = node_key(0, index);
    if (stored_inject(node_inject, key) != 0) return;
    flip = 11 + pick(4);
    @(negedge clk);
    u_dut.g_level[0].u_level.u_node_ram.g_flops.mem[index][flip] =
        !u_dut.g_level[0].u_level.u_node_ram.g_flops.mem[index][flip];
    node_inject[key] = 1;
    node_flip[key] = flip;
  endtask

  int unsigned base_low_flips = 0;

  task automatic flip_base_low(input int unsigned index, input bit gen);
    int key;
    int unsigned flip;
    key = base_key(gen, 0, index);
    if (stored_inject(base_inject, key) != 0) return;
    flip = pick(2) ? 5 + pick(3) : 17 + pick(3);
    @(negedge clk);
    if (gen) begin
      u_dut.g_level[0].u_level.g_base_ram[1].u_base_ram.g_flops.mem[index][flip] =
          !u_dut.g_level[0].u_level.g_base_ram[1].u_base_ram.g_flops.mem[index][flip];
    end else begin
      u_dut.g_level[0].u_level.g_base_ram[0].u_base_ram.g_flops.mem[index][flip] =
          !u_dut.g_level[0].u_level.g_base_ram[0].u_base_ram.g_flops.mem[index][flip];
    end
    base_inject[key] = 1;
    base_flip[key] = flip;
    base_low_flips++;
  endtask


  task automatic test_ecc();
    inject_percent = 8;
    for (int round = 0; round < 2; round++) begin
      build_tree(0, 2, 1);
      build_bases(1, 2);
      // A read of the next word moves the RAM's read address off the word
      // that is flipped, whose read data would change under the RAM's checks
      for (int unsigned i = 0; i < depth_of(0); i++) begin
        read_check(TBL_NODE, 0, (i + 1) % depth_of(0), 0);
        flip_child_type(i);
      end
      for (int unsigned i = 0; i < depth_of(0); i++) begin
        for (int g = 0; g < 2; g++) begin
          read_check(TBL_BASE, 0, (i + 1) % depth_of(0), g);
          flip_base_low(i, g);
        end
      end
      $display("base low bit flips %0d", base_low_flips);
      read_all(2);
      traffic_new_roots(10, 500, 80);
      drain();
    end
  endtask

  // Generation g lives in region g. While keys of one generation run, the
  // other generation's region is rebuilt and every table is read back.
  task automatic test_access_under_traffic();
    shallow_roots = 1'b1;
    build_tree(0, 0, 1);
    build_tree(1, 1, 1);
    for (int round = 0; round < 4; round++) begin
      bit live;
      live = round % 2;
      traffic_gen = live;
      traffic_percent = 90 + 5 * (round / 2);
      build_tree(!live, !live, 1);
      read_all(2);
      traffic_percent = 0;
      wait_cycles(TREE_LAT + 2);
    end
    run_traffic(2000, 100, -1);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Scrubs
  // ---------------------------------------------------------------------------
  int unsigned scrub_count[3];

  // Data bits and injection of one word, from the reference tables
  task automatic word_state(input table_e table_sel, input int unsigned stage,
                            input int unsigned index, input bit gen, output wide_t want,
                            output int unsigned inject, output int unsigned width);
    case (table_sel)
      TBL_NODE: begin
        want   = stored(node_mem, node_key(stage, index));
        inject = stored_inject(node_inject, node_key(stage, index));
        width  = node_bits;
      end
      TBL_BASE: begin
        want   = stored(base_mem, base_key(gen, stage, index));
        inject = stored_inject(base_inject, base_key(gen, stage, index));
        width  = BASE_BITS;
      end
      TBL_LEAF: begin
        want   = stored(leaf_mem, int'(index));
        inject = stored_inject(leaf_inject, int'(index));
        width  = LEAF_BITS;
      end
      default: begin
        want   = root_mem[gen];
        inject = root_inject[gen];
        width  = ROOT_BITS;
      end
    endcase
  endtask

  // A corrected word is written back clean, an uncorrectable one is left
  task automatic clear_inject(input table_e table_sel, input int unsigned stage,
                              input int unsigned index, input bit gen);
    case (table_sel)
      TBL_NODE: node_inject[node_key(stage, index)] = 0;
      TBL_BASE: base_inject[base_key(gen, stage, index)] = 0;
      TBL_LEAF: leaf_inject[int'(index)] = 0;
      default:  root_inject[gen] = 0;
    endcase
  endtask

  task automatic scrub_check(input table_e table_sel, input int unsigned stage,
                             input int unsigned index, input bit gen);
    acc_op_t op;
    acc_ret_t ret;
    wide_t want;
    int unsigned inject;
    int unsigned width;
    word_state(table_sel, stage, index, gen, want, inject, width);
    op = new_op(table_sel, stage, index, gen);
    op.scrub = 1'b1;
    access (op, ret);
    check(ret.corrected === (inject == 1) && ret.uncorrectable === (inject == 2) &&
          !ret.cancelled && ret.syndrome === SYNDROME_W'(table_sel == TBL_NODE ?
          content_syndrome(node_key(stage, index), inject) : table_sel == TBL_BASE ?
          base_syndrome(base_key(gen, stage, index), inject) : injected_syndrome(width, inject)),
          $sformatf(
          "scrub %s stage %0d index %0d gen %0d: flags %b%b%b syndrome %h, injected %0d",
          table_sel.name(),
          stage,
          index,
          gen,
          ret.cancelled,
          ret.corrected,
          ret.uncorrectable,
          ret.syndrome,
          inject
          ));
    scrub_count[inject]++;
    if (inject == 1) clear_inject(table_sel, stage, index, gen);
  endtask

  // Every word of one region, both bases, and the root of that generation
  task automatic scrub_region(input int unsigned region, input bit do_read);
    for (int unsigned l = 0; l < NODE_STAGES; l++) begin
      for (
          int unsigned i = region_lo(fill_of(l), region); i < region_hi(fill_of(l), region); i++
      ) begin
        scrub_check(TBL_NODE, l, i, 0);
        scrub_check(TBL_BASE, l, i, 0);
        scrub_check(TBL_BASE, l, i, 1);
        if (do_read) begin
          read_check(TBL_NODE, l, i, 0);
          read_check(TBL_BASE, l, i, 0);
          read_check(TBL_BASE, l, i, 1);
        end
      end
    end
    for (int unsigned i = region_lo(LEAF_FILL, region); i < region_hi(LEAF_FILL, region); i++) begin
      scrub_check(TBL_LEAF, 0, i, 0);
      if (do_read) read_check(TBL_LEAF, 0, i, 0);
    end
    scrub_check(TBL_ROOT, 0, 0, region % 2);
    if (do_read) read_check(TBL_ROOT, 0, 0, region % 2);
  endtask

  // A scrub with a cancel a given number of cycles after it was taken. The
  // cancel counts while the scrub has not read, which without traffic is only
  // the encode cycle.
  task automatic scrub_cancel(input table_e table_sel, input int unsigned stage,
                              input int unsigned index, input bit gen, input int unsigned delay,
                              input bit expect_cancel);
    acc_op_t op;
    wide_t want;
    int unsigned inject;
    int unsigned width;
    int unsigned waited;
    word_state(table_sel, stage, index, gen, want, inject, width);
    op = new_op(table_sel, stage, index, gen);
    op.scrub = 1'b1;
    while (!dut_acc_ready) @(negedge clk);
    dut_acc_valid = 1'b1;
    dut_acc_op = op;
    ret_expected++;
    @(negedge clk);
    dut_acc_valid = 1'b0;
    dut_acc_op = '0;
    waited = 0;
    for (int d = 1; d < delay && !dut_ret_valid; d++) begin
      @(negedge clk);
      waited++;
    end
    dut_acc_cancel = 1'b1;
    @(negedge clk);
    dut_acc_cancel = 1'b0;
    waited = 0;
    while (!dut_ret_valid) begin
      @(negedge clk);
      waited++;
      if (waited > OP_TIMEOUT) $fatal(1, "FAIL cla_tree_tb %s: no return after a cancel", test_name);
    end
    if (expect_cancel) begin
      check(waited <= 1 && dut_ret.cancelled === 1'b1 && !dut_ret.corrected,
            $sformatf("cancel after %0d cycles: return %0d cycles later, cancelled %b",
                      delay, waited + 1, dut_ret.cancelled));
    end else begin
      check(dut_ret.cancelled === 1'b0 && dut_ret.corrected === (inject == 1), $sformatf(
            "cancel after %0d cycles: cancelled %b corrected %b, expected a finished scrub",
            delay, dut_ret.cancelled, dut_ret.corrected));
      if (inject == 1) clear_inject(table_sel, stage, index, gen);
    end
  endtask

  // Host writes and scrubs of one word in the orders the block allows: the
  // host's word must survive in each.
  task automatic scrub_races();
    for (int unsigned l = 0; l < NODE_STAGES; l += 3) begin
      wide_t content;
      wide_t base;
      int unsigned i;
      i = pick(depth_of(l));

      // Corrected word, scrub cancelled before its read, then the host write
      content = make_content(l);
      write_node(l, i, 0, 1'b1, content, 1'b1, make_base(l, content, 2), 1);
      scrub_cancel(TBL_NODE, l, i, 0, 1, 1'b1);
      read_check(TBL_NODE, l, i, 0);
      content = make_content(l);
      write_node(l, i, 0, 1'b1, content, 1'b0, '0, 0);
      read_check(TBL_NODE, l, i, 0);

      // Cancel after the read is ignored and the word is written back
      base = make_base(l, content, 2);
      write_node(l, i, 1, 1'b0, '0, 1'b1, base, 1);
      scrub_cancel(TBL_BASE, l, i, 1, 2, 1'b0);
      read_check(TBL_BASE, l, i, 1);

      // Write-back first, then the host write
      write_node(l, i, 0, 1'b0, '0, 1'b1, make_base(l, content, 2), 1);
      scrub_check(TBL_BASE, l, i, 0);
      write_node(l, i, 0, 1'b0, '0, 1'b1, make_base(l, content, 2), 0);
      read_check(TBL_BASE, l, i, 0);

      // Host write first, then the scrub, which finds a clean word
      write_node(l, i, 0, 1'b1, make_content(l), 1'b0, '0, 0);
      scrub_check(TBL_NODE, l, i, 0);
      read_check(TBL_NODE, l, i, 0);
    end

    // Leaf and root, cancelled and not
    write_leaf(7, make_leaf(), 1);
    scrub_cancel(TBL_LEAF, 0, 7, 0, 1, 1'b1);
    read_check(TBL_LEAF, 0, 7, 0);
    scrub_cancel(TBL_LEAF, 0, 7, 0, 2, 1'b0);
    read_check(TBL_LEAF, 0, 7, 0);
    write_root(1, root_mem[1], 1);
    scrub_cancel(TBL_ROOT, 0, 0, 1, 1, 1'b1);
    read_check(TBL_ROOT, 0, 0, 1);
    scrub_check(TBL_ROOT, 0, 0, 1);
    read_check(TBL_ROOT, 0, 0, 1);
  endtask

  // A test that sets each root once depends on that root for all its walks.
  // We try clean roots of the region until the model walks some keys through
  // three or more nodes, because a random root (or an error in it) can leave
  // every walk shallow.
  task automatic write_deep_root(input bit gen, input int unsigned region);
    for (int attempt = 0; attempt < 50; attempt++) begin
      int unsigned deep;
      write_root(gen, make_root(region), 0);
      deep = 0;
      for (int k = 0; k < 64; k++) begin
        walk_result_t walk;
        walk = model_walk(make_key(), gen);
        if (walk.nodes >= 3) deep++;
      end
      if (deep >= 4) return;
    end
  endtask

  // Generation g lives in region g. While keys of one generation run, every
  // word of the other region is scrubbed and read back.
  task automatic test_scrub();
    shallow_roots = 1'b1;
    inject_percent = 30;
    build_tree(0, 0, 1);
    build_tree(1, 1, 1);
    write_deep_root(0, 0);
    write_deep_root(1, 1);
    for (int round = 0; round < 2; round++) begin
      bit live;
      live = round % 2;
      traffic_gen = live;
      traffic_percent = 90;
      scrub_region(!live, 1'b1);
      traffic_percent = 0;
      wait_cycles(TREE_LAT + 2);
    end
    run_traffic(2000, 100, -1);
    drain();
    inject_percent = 0;
    scrub_races();
    run_traffic(1000, 100, -1);
    drain();

    // Root scrubs of a corrected and an uncorrectable word, with no traffic
    for (int unsigned inject = 1; inject <= 2; inject++) begin
      write_root(1'(inject), make_root(inject % 2), inject);
      scrub_check(TBL_ROOT, 0, 0, 1'(inject));
    end
  endtask

  task automatic require(input bit ok, input string what);
    check(ok, {"coverage: ", what});
  endtask

  initial begin
    int unsigned waited;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tree_random";
    running = 1'b0;
    cycle = 0;
    checks = 0;
    errors = 0;
    lookups = 0;
    corrected_count = 0;
    type_fixed_count = 0;
    deep_count = 0;
    ret_expected = 0;
    traffic_percent = 0;
    traffic_gen = 0;
    malformed_percent = 0;
    malformed_kind = END_KINDS;
    shallow_roots = 1'b0;
    inject_percent = 0;
    foreach (scrub_count[i]) scrub_count[i] = 0;
    foreach (outcome_count[i]) outcome_count[i] = 0;
    foreach (key_pipe[i]) key_pipe[i] = '0;
    root_mem[0] = '0;
    root_mem[1] = '0;
    root_inject[0] = 0;
    root_inject[1] = 0;
    dut_acc_cancel = 1'b0;

    dut_valid = 1'b0;
    dut_gen = 1'b0;
    dut_level_key = '0;
    dut_acc_valid = 1'b0;
    dut_acc_op = '0;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n   = 1'b1;
    running = 1'b1;

    waited  = 0;
    while (!dut_clear_done) begin
      @(negedge clk);
      waited++;
      if (waited > CLEAR_CYCLES_MAX)
        $fatal(1, "FAIL cla_tree_tb %s: memory clear did not end", test_name);
    end
    check(waited >= SPEC_LEAVES, $sformatf("memory clear took only %0d cycles", waited));

    // A cleared tree misses in both generations
    run_traffic(200, 50, -1);
    drain();

    case (test_name)
      "tree_random": test_random();
      "tree_malformed": test_malformed();
      "tree_ecc": test_ecc();
      "tree_access_under_traffic": test_access_under_traffic();
      "tree_scrub": test_scrub();
      default: $fatal(1, "FAIL cla_tree_tb: unknown test %s", test_name);
    endcase
    drain();
    check(ret_expected == 0, "operation without a return");

    $display("cla_tree_tb %s: NODE_STAGES %0d, layout %s, %0d lookups, %0d deep, %0d corrected",
             test_name, NODE_STAGES, LAYOUT_NAME, lookups, deep_count, corrected_count);
    $display("  %0d lookups through a corrected child type", type_fixed_count);
    for (int k = 0; k < END_KINDS; k++) begin
      end_e kind;
      kind = end_e'(k);
      $display("  %-16s %0d", kind.name(), outcome_count[k]);
    end

    // Each test must have reached what it is about
    require(outcome_count[END_HIT] >= 100, "hits");
    require(outcome_count[END_MISS] >= 100, "misses");
    require(deep_count >= 20, "walks through three or more nodes");
    case (test_name)
      "tree_malformed": begin
        for (int k = END_ROOT_BAD; k < END_KINDS; k++) begin
          end_e kind;
          kind = end_e'(k);
          require(outcome_count[k] >= 3, kind.name());
        end
      end
      "tree_ecc": begin
        require(corrected_count >= 20, "corrected lookups");
        require(outcome_count[END_ECC] >= 20, "uncorrectable lookups");
        require(type_fixed_count >= 20, "lookups through a corrected child type");
      end
      "tree_scrub": begin
        require(scrub_count[0] >= 100, "scrubs of clean words");
        require(scrub_count[1] >= 20, "scrubs with a write-back");
        require(scrub_count[2] >= 20, "scrubs of uncorrectable words");
      end
      default: begin
        for (int k = END_ECC; k < END_KINDS; k++) begin
          check(outcome_count[k] == 0, "unexpected malformed outcome in the model");
        end
      end
    endcase

    if (errors != 0) begin
      $fatal(1, "FAIL cla_tree_tb %s: %0d of %0d checks failed", test_name, errors, checks);
    end
    $display("PASS cla_tree_tb %s: %0d checks", test_name, checks);
    $finish;
  end

endmodule
