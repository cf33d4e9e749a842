// Unit testbench of the bucket unit
//
// +TEST selects bkt_random, bkt_ecc, bkt_access_under_traffic, bkt_scrub or
// bkt_vis_stage. The reference model keeps its own copy of every slot and
// visibility word and checks each lookup by a linear pass over the selected
// slots of its bucket, following the slot layout and match rules of the
// interface specification. Stimulus is driven and outputs are sampled on the
// falling edge.
module cla_bkt_tb
  import cla_pkg::*;
  import cla_match_pkg::*;
  import cla_layout_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8
);

  localparam int unsigned BUCKETS = RULE_SLOTS / (NUM_TREES * BUCKET_STAGES);
  localparam int unsigned LAT = BUCKET_STAGES + 3;
  localparam int unsigned WIDE = 128;
  localparam int unsigned RING = 64;
  localparam int unsigned OP_TIMEOUT = 4000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  tree_out_t in;
  logic [BUCKET_STAGES-1:0][KEY_W-1:0] stage_key;
  best_t best;
  logic acc_valid;
  acc_op_t acc_op;
  logic acc_ready;
  logic acc_cancel;
  logic ret_valid;
  acc_ret_t ret;
  logic clear_done;

  cla_bkt #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .TREE_ID      (0)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_in        (in),
      .i_stage_key (stage_key),
      .o_best      (best),
      .i_acc_valid (acc_valid),
      .i_acc_op    (acc_op),
      .o_acc_ready (acc_ready),
      .i_acc_cancel(acc_cancel),
      .o_ret_valid (ret_valid),
      .o_ret       (ret),
      .o_clear_done(clear_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Checks and counts
  // ---------------------------------------------------------------------------
  string test_name;
  int unsigned checks;
  int unsigned errors;
  int unsigned count_hit;
  int unsigned count_miss;
  int unsigned count_error;
  int unsigned count_corrected;
  int unsigned count_tie;
  int unsigned count_ops;
  int unsigned longest_op;
  int unsigned count_vis_contended;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("%s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slot layout, from the specification
  // ---------------------------------------------------------------------------
  int field_a_off[MAX_FIELDS];
  int field_b_off[MAX_FIELDS];
  int field_b_w[MAX_FIELDS];
  int key_off[MAX_FIELDS];
  int prio_off;
  int rule_off;
  int action_off;
  int valid_off;
  int slot_bits;

  function automatic int len_bits(input int width);
    int bits;
    bits = 0;
    while ((1 << bits) < width + 1) bits++;
    return bits;
  endfunction

  task automatic build_layout();
    int off;
    int koff;
    off  = 0;
    koff = 0;
    for (int f = 0; f < int'(NUM_FIELDS); f++) begin
      key_off[f] = koff;
      field_a_off[f] = off;
      field_b_w[f] = FIELD_MATCH[f] == MATCH_PREFIX ? len_bits(FIELD_W[f]) : FIELD_W[f];
      field_b_off[f] = off + FIELD_W[f];
      off += FIELD_W[f] + field_b_w[f];
      koff += FIELD_W[f];
    end
    prio_off   = off;
    rule_off   = off + 16;
    action_off = off + 32;
    valid_off  = off + 45;
    slot_bits  = off + 46;
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef logic [SLOT_W-1:0] slot_word_t;
  typedef logic [BUCKET_STAGES-1:0] vis_word_t;

  // Fault of a stored word: 0 none, 1 single bit, 2 double bit
  slot_word_t model_slot[BUCKET_STAGES][BUCKETS];
  byte model_slot_fault[BUCKET_STAGES][BUCKETS];
  vis_word_t model_vis[2][BUCKETS];
  byte model_vis_fault[2][BUCKETS];

  // Syndrome of segment 0 after the injected flips of data bit 0 (position
  // 3) and data bit 1 (position 5): the Hamming bits, then the overall parity
  function automatic logic [SYNDROME_W-1:0] injected_syndrome(input int data_bits,
                                                              input int fault);
    int seg_bits;
    int hamming;
    seg_bits = data_bits < 64 ? data_bits : 64;
    hamming = 0;
    while ((1 << hamming) < seg_bits + hamming + 1) hamming++;
    if (fault == 1) return SYNDROME_W'((1 << hamming) | 3);
    if (fault == 2) return SYNDROME_W'(3 ^ 5);
    return '0;
  endfunction

  function automatic err_loc_t word_loc(input table_e table_sel, input bit gen, input int stage,
                                        input int b, input int fault, input int data_bits);
    err_loc_t loc;
    loc = '0;
    loc.table_sel = table_sel;
    loc.gen = gen;
    loc.stage = LEVEL_W'(stage);
    loc.index = 16'(b);
    loc.syndrome = injected_syndrome(data_bits, fault);
    return loc;
  endfunction

  task automatic model_clear();
    for (int s = 0; s < int'(BUCKET_STAGES); s++) begin
      for (int b = 0; b < int'(BUCKETS); b++) begin
        model_slot[s][b] = '0;
        model_slot_fault[s][b] = 0;
      end
    end
    for (int g = 0; g < 2; g++) begin
      for (int b = 0; b < int'(BUCKETS); b++) begin
        model_vis[g][b] = '0;
        model_vis_fault[g][b] = 0;
      end
    end
  endtask

  function automatic logic [WIDE-1:0] slot_bits_at(input slot_word_t slot, input int off,
                                                   input int width);
    logic [WIDE-1:0] value;
    value = '0;
    for (int i = 0; i < width; i++) value[i] = slot[off+i];
    return value;
  endfunction

  function automatic logic [WIDE-1:0] key_bits_at(input logic [KEY_W-1:0] key, input int f);
    logic [WIDE-1:0] value;
    value = '0;
    for (int i = 0; i < int'(FIELD_W[f]); i++) value[i] = key[key_off[f]+i];
    return value;
  endfunction

  function automatic bit field_matches(input slot_word_t slot, input logic [KEY_W-1:0] key,
                                       input int f);
    logic [WIDE-1:0] a;
    logic [WIDE-1:0] b;
    logic [WIDE-1:0] k;
    int width;
    int len;
    width = FIELD_W[f];
    a = slot_bits_at(slot, field_a_off[f], width);
    b = slot_bits_at(slot, field_b_off[f], field_b_w[f]);
    k = key_bits_at(key, f);
    case (FIELD_MATCH[f])
      MATCH_PREFIX: begin
        len = int'(b);
        if (len > width) len = width;
        if (len == 0) return 1'b1;
        return (k >> (width - len)) == (a >> (width - len));
      end
      MATCH_RANGE: return a <= k && k <= b;
      default: return (k & b) == (a & b);
    endcase
  endfunction

  function automatic bit slot_matches(input slot_word_t slot, input logic [KEY_W-1:0] key);
    for (int f = 0; f < int'(NUM_FIELDS); f++) begin
      if (!field_matches(slot, key, f)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Linear check of the selected slots of one bucket
  function automatic best_t model_lookup(input tree_out_t look, input logic [KEY_W-1:0] key,
                                         output bit tie);
    best_t result;
    slot_word_t slot;
    logic [31:0] order;
    logic [31:0] best_order;
    logic [WIDE-1:0] prio;
    logic [WIDE-1:0] rule;
    logic [WIDE-1:0] action;
    int b;
    result = '0;
    tie = 1'b0;
    best_order = '0;
    if (!look.valid) return result;
    result.valid = 1'b1;
    result.corrected = look.corrected;
    if (look.error || look.corrected) result.loc = look.loc;
    if (look.error) begin
      result.error = 1'b1;
      result.malformed = look.malformed;
      return result;
    end
    if (!look.hit) return result;
    if (int'(look.bucket) >= int'(BUCKETS)) begin
      result.error = 1'b1;
      result.malformed = 1'b1;
      result.loc = '0;
      result.loc.table_sel = TBL_LEAF;
      return result;
    end
    b = int'(look.bucket);
    // The tree's words come first, then the visibility word, then the slots
    // in stage order: an error location wins over a corrected one
    if (model_vis_fault[look.gen][b] == 2) begin
      result.error = 1'b1;
      result.loc = word_loc(TBL_VIS, look.gen, 0, b, 2, BUCKET_STAGES);
    end
    if (model_vis_fault[look.gen][b] == 1) begin
      if (!result.corrected) result.loc = word_loc(TBL_VIS, look.gen, 0, b, 1, BUCKET_STAGES);
      result.corrected = 1'b1;
    end
    for (int s = 0; s < int'(BUCKET_STAGES); s++) begin
      if (!look.slot_mask[s]) continue;
      if (model_slot_fault[s][b] == 2 && !result.error) begin
        result.loc = word_loc(TBL_SLOT, 1'b0, s, b, 2, SLOT_W);
      end
      if (model_slot_fault[s][b] == 1 && !result.error && !result.corrected) begin
        result.loc = word_loc(TBL_SLOT, 1'b0, s, b, 1, SLOT_W);
      end
      if (model_slot_fault[s][b] == 2) result.error = 1'b1;
      if (model_slot_fault[s][b] == 1) result.corrected = 1'b1;
      if (model_slot_fault[s][b] == 2) continue;
      slot = model_slot[s][b];
      if (!model_vis[look.gen][b][s] || !slot[valid_off]) continue;
      if (!slot_matches(slot, key)) continue;
      prio   = slot_bits_at(slot, prio_off, 16);
      rule   = slot_bits_at(slot, rule_off, 16);
      action = slot_bits_at(slot, action_off, 13);
      order  = {prio[15:0], rule[15:0]};
      if (result.hit && order == best_order) tie = 1'b1;
      if (!result.hit || order < best_order) begin
        result.hit = 1'b1;
        best_order = order;
        result.prio = order[31:16];
        result.rule_id = order[15:0];
        result.action = action[12:0];
      end
    end
    if (result.error) begin
      result.hit = 1'b0;
      result.prio = '0;
      result.rule_id = '0;
      result.action = '0;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Random contents
  // ---------------------------------------------------------------------------
  function automatic logic [WIDE-1:0] random_bits(input int width);
    logic [WIDE-1:0] value;
    for (int i = 0; i < int'(WIDE); i += 32) value[i+:32] = $urandom;
    for (int i = width; i < int'(WIDE); i++) value[i] = 1'b0;
    return value;
  endfunction

  function automatic logic [WIDE-1:0] ones(input int width);
    logic [WIDE-1:0] value;
    value = '0;
    for (int i = 0; i < width; i++) value[i] = 1'b1;
    return value;
  endfunction

  function automatic void put_bits(inout slot_word_t slot, input int off, input int width,
                                   input logic [WIDE-1:0] value);
    for (int i = 0; i < width; i++) slot[off+i] = value[i];
  endfunction

  function automatic slot_word_t random_slot();
    slot_word_t slot;
    logic [WIDE-1:0] a;
    logic [WIDE-1:0] b;
    int width;
    int pick;
    slot = '0;
    for (int f = 0; f < int'(NUM_FIELDS); f++) begin
      width = FIELD_W[f];
      a = random_bits(width);
      pick = $urandom_range(99);
      case (FIELD_MATCH[f])
        MATCH_PREFIX: begin
          if (pick < 15) b = 0;
          else if (pick < 30) b = width;
          else if (pick < 40) b = $urandom_range((1 << field_b_w[f]) - 1, width + 1);
          else b = $urandom_range(width);
        end
        MATCH_RANGE: begin
          if (pick < 25) begin
            a = '0;
            b = ones(width);
          end else if (pick < 45) begin
            b = a;
          end else if (pick < 50) begin
            b = random_bits(width);
            if (b >= a) begin
              a = b + 1;
              a = a & ones(width);
              if (a == 0) b = ones(width) - 1;
              if (a == 0) a = ones(width);
            end
          end else begin
            b = random_bits(width);
            if (b < a) begin
              logic [WIDE-1:0] swap;
              swap = a;
              a = b;
              b = swap;
            end
          end
        end
        default: begin
          if (pick < 25) b = '0;
          else if (pick < 50) b = ones(width);
          else b = random_bits(width);
        end
      endcase
      put_bits(slot, field_a_off[f], width, a);
      put_bits(slot, field_b_off[f], field_b_w[f], b);
    end
    // Small priority and rule id ranges give ties inside a bucket
    put_bits(slot, prio_off, 16, WIDE'($urandom_range(3)));
    put_bits(slot, rule_off, 16, WIDE'($urandom_range(2)));
    put_bits(slot, action_off, 13, WIDE'($urandom_range(8191)));
    slot[valid_off] = $urandom_range(99) < 90;
    return slot;
  endfunction

  // A copy of the slot one stage down with another action, sometimes with a
  // lower priority number, gives equal and overtaking rules in one bucket
  function automatic slot_word_t bucket_slot(input int stage, input int b);
    slot_word_t slot;
    logic [WIDE-1:0] prio;
    if (stage == 0 || $urandom_range(99) >= 30) return random_slot();
    slot = model_slot[stage-1][b];
    put_bits(slot, action_off, 13, WIDE'($urandom_range(8191)));
    slot[valid_off] = 1'b1;
    prio = slot_bits_at(slot, prio_off, 16);
    if ($urandom_range(3) == 0 && prio != 0) put_bits(slot, prio_off, 16, prio - 1);
    return slot;
  endfunction

  // A key inside every field of one slot
  function automatic logic [KEY_W-1:0] key_inside(input slot_word_t slot);
    logic [KEY_W-1:0] key;
    logic [WIDE-1:0] a;
    logic [WIDE-1:0] b;
    logic [WIDE-1:0] value;
    int width;
    int len;
    key = '0;
    for (int f = 0; f < int'(NUM_FIELDS); f++) begin
      width = FIELD_W[f];
      a = slot_bits_at(slot, field_a_off[f], width);
      b = slot_bits_at(slot, field_b_off[f], field_b_w[f]);
      value = random_bits(width);
      case (FIELD_MATCH[f])
        MATCH_PREFIX: begin
          len = int'(b) > width ? width : int'(b);
          for (int i = width - len; i < width; i++) value[i] = a[i];
        end
        MATCH_RANGE: begin
          if (a <= b && b - a + 1 != 0) begin
            value = a + (value % (b - a + 1));
            if ($urandom_range(9) == 0) value = $urandom_range(1) == 1 ? a : b;
          end
        end
        default: value = (a & b) | (value & ~b & ones(width));
      endcase
      for (int i = 0; i < width; i++) key[key_off[f]+i] = value[i];
    end
    return key;
  endfunction

  // Mostly visible, so that several slots of a bucket compete
  function automatic vis_word_t random_vis();
    return vis_word_t'($urandom | $urandom);
  endfunction

  // A key inside a slot with one field moved to an edge: the last bit of a
  // prefix or the first bit after it, one below or above a range, or one bit
  // of a value-mask field
  function automatic logic [KEY_W-1:0] key_near(input slot_word_t slot);
    logic [KEY_W-1:0] key;
    logic [WIDE-1:0] a;
    logic [WIDE-1:0] b;
    logic [WIDE-1:0] value;
    int f;
    int width;
    int len;
    int flip;
    key = key_inside(slot);
    f = $urandom_range(NUM_FIELDS - 1);
    width = FIELD_W[f];
    a = slot_bits_at(slot, field_a_off[f], width);
    b = slot_bits_at(slot, field_b_off[f], field_b_w[f]);
    value = key_bits_at(key, f);
    case (FIELD_MATCH[f])
      MATCH_PREFIX: begin
        len  = int'(b) > width ? width : int'(b);
        flip = width - len - int'($urandom_range(1));
        if (flip < 0) flip = 0;
        if (flip >= width) flip = width - 1;
        value[flip] = !value[flip];
      end
      MATCH_RANGE: value = ($urandom_range(1) == 1 ? a - 1 : b + 1) & ones(width);
      default: begin
        flip = $urandom_range(width - 1);
        value[flip] = !value[flip];
      end
    endcase
    for (int i = 0; i < width; i++) key[key_off[f]+i] = value[i];
    return key;
  endfunction

  function automatic logic [KEY_W-1:0] random_key();
    logic [KEY_W-1:0] key;
    for (int i = 0; i < int'(KEY_W); i++) key[i] = 1'($urandom);
    return key;
  endfunction

  // ---------------------------------------------------------------------------
  // Access bus
  // ---------------------------------------------------------------------------
  int blocked_bucket;
  bit op_busy;
  bit all_hits;
  bit vis_op_busy;
  bit vis_op_gen;

  task automatic run_op(input acc_op_t op, output acc_ret_t result);
    int waited;
    waited = 0;
    while (!acc_ready) begin
      @(negedge clk);
      waited++;
      if (waited > int'(OP_TIMEOUT)) begin
        check(0, "access register never became ready");
        return;
      end
    end
    acc_op = op;
    acc_valid = 1'b1;
    @(negedge clk);
    acc_valid = 1'b0;
    acc_op = '0;
    waited = 1;
    while (!ret_valid) begin
      check(!acc_ready, "o_acc_ready high while an operation is outstanding");
      @(negedge clk);
      waited++;
      if (waited > int'(OP_TIMEOUT)) begin
        check(0, $sformatf(
              "operation table %0d stage %0d index %0d never returned",
              op.table_sel,
              op.stage,
              op.index
              ));
        return;
      end
    end
    result = ret;
    count_ops++;
    if (waited > int'(longest_op)) longest_op = waited;
    @(negedge clk);
    check(acc_ready, "o_acc_ready low in the cycle after the return");
  endtask

  // Keep lookups off the bucket for the whole time the operation may land
  task automatic guard_bucket(input int b);
    blocked_bucket = b;
    op_busy = 1'b1;
    repeat (BUCKET_STAGES + 2) @(negedge clk);
  endtask

  task automatic release_bucket();
    op_busy = 1'b0;
    blocked_bucket = -1;
  endtask

  task automatic write_rule(input int stage, input int b, input bit write_a, input bit write_b,
                            input bit gen, input slot_word_t slot, input vis_word_t vis,
                            input inject_e inject);
    acc_op_t  op;
    acc_ret_t result;
    op = '0;
    op.table_sel = TBL_SLOT;
    op.stage = LEVEL_W'(stage);
    op.index = 16'(b);
    op.gen = gen;
    op.write_a = write_a;
    op.write_b = write_b;
    op.data_a[SLOT_W-1:0] = slot;
    op.data_b[BUCKET_STAGES-1:0] = vis;
    op.inject = inject;
    guard_bucket(b);
    run_op(op, result);
    check(result == '0, "write returned nonzero data or flags");
    if (write_a) begin
      model_slot[stage][b] = slot;
      model_slot_fault[stage][b] = byte'(inject);
    end
    if (write_b) begin
      model_vis[gen][b] = vis;
      model_vis_fault[gen][b] = byte'(inject);
    end
    release_bucket();
  endtask

  task automatic read_slot(input int stage, input int b);
    acc_op_t  op;
    acc_ret_t result;
    acc_ret_t expected;
    op = '0;
    op.table_sel = TBL_SLOT;
    op.stage = LEVEL_W'(stage);
    op.index = 16'(b);
    op.read = 1'b1;
    run_op(op, result);
    expected = '0;
    expected.data[SLOT_W-1:0] = model_slot[stage][b];
    expected.corrected = model_slot_fault[stage][b] == 1;
    expected.uncorrectable = model_slot_fault[stage][b] == 2;
    expected.syndrome = injected_syndrome(SLOT_W, model_slot_fault[stage][b]);
    if (expected.uncorrectable) begin
      check(result.uncorrectable && !result.corrected && result.syndrome === expected.syndrome,
            $sformatf("slot %0d/%0d read: uncorrectable word not flagged", stage, b));
    end else begin
      check(result == expected, $sformatf(
            "slot %0d/%0d read: got %h/%b%b want %h/%b%b",
            stage,
            b,
            result.data,
            result.uncorrectable,
            result.corrected,
            expected.data,
            expected.uncorrectable,
            expected.corrected
            ));
    end
  endtask

  task automatic read_vis(input bit gen, input int b);
    acc_op_t  op;
    acc_ret_t result;
    acc_ret_t expected;
    op = '0;
    op.table_sel = TBL_VIS;
    op.gen = gen;
    op.index = 16'(b);
    op.read = 1'b1;
    vis_op_busy = 1'b1;
    vis_op_gen = gen;
    run_op(op, result);
    vis_op_busy = 1'b0;
    expected = '0;
    expected.data[BUCKET_STAGES-1:0] = model_vis[gen][b];
    expected.corrected = model_vis_fault[gen][b] == 1;
    expected.uncorrectable = model_vis_fault[gen][b] == 2;
    expected.syndrome = injected_syndrome(BUCKET_STAGES, model_vis_fault[gen][b]);
    if (expected.uncorrectable) begin
      check(result.uncorrectable && !result.corrected && result.syndrome === expected.syndrome,
            $sformatf("visibility %0d/%0d read: uncorrectable word not flagged", gen, b));
    end else begin
      check(result == expected, $sformatf(
            "visibility %0d/%0d read: got %h/%b%b want %h/%b%b",
            gen,
            b,
            result.data,
            result.uncorrectable,
            result.corrected,
            expected.data,
            expected.uncorrectable,
            expected.corrected
            ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lookup traffic and the output check
  // ---------------------------------------------------------------------------
  int used_buckets[$];
  int load_percent;
  int full_mask_percent;
  bit traffic_on;
  longint unsigned cycle;
  best_t expect_ring[RING];
  bit expect_set[RING];
  logic [KEY_W-1:0] key_line[BUCKET_STAGES+1];

  function automatic int pick_bucket();
    int b;
    int pick;
    pick = $urandom_range(99);
    if (pick < 80 && used_buckets.size() > 0)
      b = used_buckets[$urandom_range(used_buckets.size()-1)];
    else b = $urandom_range(BUCKETS - 1);
    return b;
  endfunction

  task automatic drive_cycle();
    tree_out_t look;
    logic [KEY_W-1:0] key;
    best_t expected;
    bit tie;
    int b;
    int s;
    look = '0;
    key  = random_key();
    if (traffic_on && $urandom_range(99) < load_percent) begin
      look.valid = 1'b1;
      look.gen = 1'($urandom);
      look.hit = $urandom_range(99) < 88;
      look.error = $urandom_range(99) < 4;
      look.malformed = look.error && $urandom_range(1) == 1;
      look.corrected = $urandom_range(99) < 5;
      look.slot_mask = $urandom_range(99) < full_mask_percent ? '1 : MASK_W'($urandom);
      if (look.error || look.corrected) look.loc = err_loc_t'({$urandom, $urandom});
      if (all_hits) begin
        look.hit = 1'b1;
        look.error = 1'b0;
        look.malformed = 1'b0;
        look.slot_mask = '1;
      end
      b = pick_bucket();
      if (op_busy && b == blocked_bucket) b = (b + 1) % BUCKETS;
      if (BUCKETS < 65536 && $urandom_range(99) < 2 && !all_hits) begin
        b = $urandom_range(65535, BUCKETS);
        look.bucket = BUCKET_W'(b);
      end else begin
        look.bucket = BUCKET_W'(b);
        s = $urandom_range(BUCKET_STAGES - 1);
        case ($urandom_range(
            9
        ))
          0, 1, 2, 3, 4, 5: key = key_inside(model_slot[s][b]);
          6, 7: key = key_near(model_slot[s][b]);
          default: ;
        endcase
      end
      expected = model_lookup(look, key, tie);
      if (vis_op_busy && look.gen == vis_op_gen && look.hit && !look.error) count_vis_contended++;
      if (expected.hit) count_hit++;
      else if (expected.error) count_error++;
      else count_miss++;
      if (expected.corrected) count_corrected++;
      if (tie && expected.hit) count_tie++;
      expect_ring[(cycle+LAT)%RING] = expected;
      expect_set[(cycle+LAT)%RING]  = 1'b1;
    end else begin
      look.bucket = BUCKET_W'($urandom);
      look.slot_mask = MASK_W'($urandom);
      look.gen = 1'($urandom);
    end
    in = look;

    // Key pipe: stage j sees the key of the lookup driven j+1 cycles ago
    for (int d = BUCKET_STAGES; d > 0; d--) key_line[d] = key_line[d-1];
    key_line[0] = key;
    for (int j = 0; j < int'(BUCKET_STAGES); j++) stage_key[j] = key_line[j+1];
  endtask

  task automatic check_cycle();
    int slot;
    slot = int'(cycle % RING);
    if (expect_set[slot]) begin
      check(best === expect_ring[slot], $sformatf(
            "cycle %0d: best %p, model %p", cycle, best, expect_ring[slot]));
      expect_set[slot] = 1'b0;
    end else begin
      check(best.valid === 1'b0, $sformatf("cycle %0d: o_best.valid without a lookup", cycle));
    end
  endtask

  bit clock_run;

  initial begin
    cycle = 0;
    clock_run = 1'b0;
    traffic_on = 1'b0;
    for (int i = 0; i < int'(RING); i++) expect_set[i] = 1'b0;
    for (int d = 0; d <= int'(BUCKET_STAGES); d++) key_line[d] = '0;
    wait (clock_run);
    forever begin
      @(negedge clk);
      check_cycle();
      drive_cycle();
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  task automatic reset_and_clear();
    int waited;
    rst_n = 1'b0;
    acc_valid = 1'b0;
    acc_op = '0;
    in = '0;
    stage_key = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    model_clear();
    clock_run = 1'b1;
    waited = 0;
    while (!clear_done) begin
      check(!acc_ready, "o_acc_ready high during the memory clear");
      @(negedge clk);
      waited++;
      if (waited > int'(BUCKETS) + 16) begin
        check(0, "memory clear did not end");
        break;
      end
    end
    check(acc_ready, "o_acc_ready low after the memory clear");
  endtask

  task automatic populate(input int count, input inject_e inject);
    int b;
    for (int n = 0; n < count; n++) begin
      b = n == 0 ? 0 : (n == 1 ? int'(BUCKETS) - 1 : $urandom_range(BUCKETS - 1));
      used_buckets.push_back(b);
      for (int s = 0; s < int'(BUCKET_STAGES); s++) begin
        // Stage 0 writes the slot and one visibility word in one operation
        write_rule(s, b, 1'b1, s == 0, 1'b0, bucket_slot(s, b), random_vis(), inject);
      end
      write_rule(0, b, 1'b0, 1'b1, 1'b1, '0, random_vis(), inject);
    end
  endtask

  task automatic read_back(input int count);
    int b;
    for (int n = 0; n < count; n++) begin
      b = $urandom_range(99) < 70 && used_buckets.size() > 0 ?
          used_buckets[$urandom_range(used_buckets.size()-1)] : $urandom_range(BUCKETS - 1);
      if ($urandom_range(2) == 0) read_vis(1'($urandom), b);
      else read_slot($urandom_range(BUCKET_STAGES - 1), b);
    end
  endtask

  task automatic run_traffic(input int cycles, input int load, input int full_mask);
    load_percent = load;
    full_mask_percent = full_mask;
    traffic_on = 1'b1;
    repeat (cycles) @(negedge clk);
    traffic_on = 1'b0;
    repeat (LAT + 2) @(negedge clk);
  endtask

  // Random rewrites and reads while keys flow
  task automatic access_mix(input int count, input bit faults);
    int b;
    int s;
    inject_e inject;
    for (int n = 0; n < count; n++) begin
      b = used_buckets[$urandom_range(used_buckets.size()-1)];
      s = $urandom_range(BUCKET_STAGES - 1);
      inject = INJECT_NONE;
      if (faults && $urandom_range(3) == 0)
        inject = $urandom_range(1) == 1 ? INJECT_SINGLE : INJECT_DOUBLE;
      case ($urandom_range(
          4
      ))
        0: write_rule(s, b, 1'b1, 1'b0, 1'b0, bucket_slot(s, b), '0, inject);
        1: write_rule(s, b, 1'b0, 1'b1, 1'($urandom), '0, random_vis(), inject);
        2: write_rule(s, b, 1'b1, 1'b1, 1'($urandom), bucket_slot(s, b), random_vis(), inject);
        3: read_slot(s, b);
        default: read_vis(1'($urandom), b);
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scrubs
  // ---------------------------------------------------------------------------
  int unsigned count_scrub[3];

  function automatic acc_op_t scrub_op(input bit to_vis, input int stage, input bit gen,
                                       input int b);
    acc_op_t op;
    op = '0;
    op.table_sel = to_vis ? TBL_VIS : TBL_SLOT;
    op.stage = to_vis ? '0 : LEVEL_W'(stage);
    op.gen = to_vis && gen;
    op.index = 16'(b);
    op.scrub = 1'b1;
    return op;
  endfunction

  // A corrected word is written back clean, an uncorrectable one is left
  task automatic scrub_word(input bit to_vis, input int stage, input bit gen, input int b);
    acc_ret_t result;
    int fault;
    int bits;
    fault = to_vis ? model_vis_fault[gen][b] : model_slot_fault[stage][b];
    bits = to_vis ? BUCKET_STAGES : SLOT_W;
    guard_bucket(b);
    vis_op_busy = to_vis;
    vis_op_gen = gen;
    run_op(scrub_op(to_vis, stage, gen, b), result);
    vis_op_busy = 1'b0;
    check(result.corrected === (fault == 1) && result.uncorrectable === (fault == 2) &&
          !result.cancelled && result.syndrome === injected_syndrome(bits, fault), $sformatf(
          "scrub %s stage %0d gen %0d bucket %0d: flags %b%b%b syndrome %h, fault %0d",
          to_vis ? "vis" : "slot", stage, gen, b, result.cancelled, result.corrected,
          result.uncorrectable, result.syndrome, fault));
    count_scrub[fault]++;
    if (fault == 1) begin
      if (to_vis) model_vis_fault[gen][b] = 0;
      else model_slot_fault[stage][b] = 0;
    end
    release_bucket();
  endtask

  // A cancel in the first cycle after the scrub was taken, while lookups keep
  // every slot SRAM busy, or a cancel after the read with no lookups
  task automatic scrub_cancel(input bit to_vis, input int stage, input bit gen, input int b,
                              input bit busy);
    int waited;
    int fault;
    fault = to_vis ? model_vis_fault[gen][b] : model_slot_fault[stage][b];
    guard_bucket(b);
    all_hits = busy;
    load_percent = 100;
    traffic_on = busy;
    repeat (LAT + 2) @(negedge clk);
    while (!acc_ready) @(negedge clk);
    acc_op = scrub_op(to_vis, stage, gen, b);
    acc_valid = 1'b1;
    @(negedge clk);
    acc_valid = 1'b0;
    acc_op = '0;
    if (!busy) @(negedge clk);
    acc_cancel = 1'b1;
    @(negedge clk);
    acc_cancel = 1'b0;
    waited = 0;
    while (!ret_valid && waited < int'(OP_TIMEOUT)) begin
      @(negedge clk);
      waited++;
    end
    if (busy) begin
      check(waited <= 1 && ret.cancelled === 1'b1 && !ret.corrected && !ret.uncorrectable,
            $sformatf("cancel of a waiting scrub: return %0d cycles later, cancelled %b",
                      waited + 1, ret.cancelled));
    end else begin
      check(ret_valid && ret.cancelled === 1'b0 && ret.corrected === (fault == 1),
            $sformatf("cancel after the read: cancelled %b corrected %b, fault %0d",
                      ret.cancelled, ret.corrected, fault));
      if (fault == 1) begin
        if (to_vis) model_vis_fault[gen][b] = 0;
        else model_slot_fault[stage][b] = 0;
      end
    end
    @(negedge clk);
    traffic_on = 1'b0;
    all_hits = 1'b0;
    repeat (LAT + 2) @(negedge clk);
    release_bucket();
  endtask

  task automatic test_scrub();
    int b;
    // Twice the buckets on a build of few stages, for the same word count
    populate(BUCKET_STAGES < 8 ? 24 : 12, INJECT_NONE);
    // At least 32 faulty slot words, so that a build with few stages still
    // reaches the coverage counts below. There they go into the first half of
    // the buckets only, and the clean half keeps its ties between stages.
    for (int n = 0; n < (BUCKET_STAGES < 8 ? 32 : 4 * int'(BUCKET_STAGES)); n++) begin
      b = used_buckets[$urandom_range(BUCKET_STAGES < 8 ? used_buckets.size() / 2 - 1 :
                                                          used_buckets.size() - 1)];
      write_rule(n % BUCKET_STAGES, b, 1'b1, 1'b0, 1'b0, bucket_slot(n % BUCKET_STAGES, b), '0,
                 n % 3 == 0 ? INJECT_DOUBLE : INJECT_SINGLE);
    end
    for (int n = 0; n < 8; n++) begin
      b = used_buckets[$urandom_range(used_buckets.size()-1)];
      write_rule(0, b, 1'b0, 1'b1, 1'(n % 2), '0, random_vis(),
                 n % 3 == 0 ? INJECT_DOUBLE : INJECT_SINGLE);
    end

    // Every word of the used buckets while keys flow, then read back
    load_percent = 85;
    full_mask_percent = 40;
    traffic_on = 1'b1;
    for (int n = 0; n < used_buckets.size(); n++) begin
      for (int s = 0; s < int'(BUCKET_STAGES); s++) scrub_word(1'b0, s, 1'b0, used_buckets[n]);
      scrub_word(1'b1, 0, 1'b0, used_buckets[n]);
      scrub_word(1'b1, 0, 1'b1, used_buckets[n]);
    end
    read_back(60);
    traffic_on = 1'b0;
    repeat (LAT + 2) @(negedge clk);
    run_traffic(2000, 75, 30);

    // Host writes and scrubs of one word in the orders the block allows
    for (int n = 0; n < 4; n++) begin
      int stage;
      b = used_buckets[n];
      stage = $urandom_range(BUCKET_STAGES - 1);

      // Cancelled while waiting, the word stays as it was until the host write
      write_rule(stage, b, 1'b1, 1'b0, 1'b0, bucket_slot(stage, b), '0, INJECT_SINGLE);
      scrub_cancel(1'b0, stage, 1'b0, b, 1'b1);
      read_slot(stage, b);
      write_rule(stage, b, 1'b1, 1'b0, 1'b0, random_slot(), '0, INJECT_NONE);
      read_slot(stage, b);

      // A cancel after the read is ignored
      write_rule(0, b, 1'b0, 1'b1, 1'(n % 2), '0, random_vis(), INJECT_SINGLE);
      scrub_cancel(1'b1, 0, 1'(n % 2), b, 1'b0);
      read_vis(1'(n % 2), b);

      // Write-back first, then the host write
      write_rule(stage, b, 1'b1, 1'b0, 1'b0, bucket_slot(stage, b), '0, INJECT_SINGLE);
      scrub_word(1'b0, stage, 1'b0, b);
      write_rule(stage, b, 1'b1, 1'b0, 1'b0, random_slot(), '0, INJECT_NONE);
      read_slot(stage, b);

      // Host write first, then a scrub of the clean word
      write_rule(0, b, 1'b0, 1'b1, 1'b0, '0, random_vis(), INJECT_NONE);
      scrub_word(1'b1, 0, 1'b0, b);
      read_vis(1'b0, b);
    end
    run_traffic(BUCKET_STAGES < 8 ? 6000 : 1500, 75, 30);
    check(count_scrub[1] >= 10 && count_scrub[2] >= 5 && count_scrub[0] >= 50, $sformatf(
          "coverage: scrubs clean %0d, corrected %0d, uncorrectable %0d",
          count_scrub[0], count_scrub[1], count_scrub[2]));
  endtask

  task automatic test_random();
    int b;
    bit gen;
    read_back(20);
    populate(24, INJECT_NONE);
    run_traffic(4000, 70, 20);
    read_back(60);

    // Visibility reads and scrubs while keys of both generations keep the
    // visibility SRAMs busy, each right behind a visibility write
    load_percent = 95;
    full_mask_percent = 50;
    traffic_on = 1'b1;
    for (int n = 0; n < 24; n++) begin
      b = used_buckets[$urandom_range(used_buckets.size()-1)];
      gen = 1'($urandom);
      write_rule(0, b, 1'b0, 1'b1, gen, '0, random_vis(), INJECT_NONE);
      read_vis(gen, b);
      read_vis(!gen, used_buckets[$urandom_range(used_buckets.size()-1)]);
      write_rule(0, b, 1'b0, 1'b1, !gen, '0, random_vis(), INJECT_NONE);
      scrub_word(1'b1, 0, !gen, b);
      read_vis(!gen, b);
    end
    traffic_on = 1'b0;
    repeat (LAT + 2) @(negedge clk);
    read_back(20);
    check(count_vis_contended >= 100, $sformatf(
          "visibility reads met %0d lookups of their generation", count_vis_contended));
  endtask

  task automatic test_ecc();
    int b;
    int stage;
    populate(16, INJECT_NONE);
    // Faults in slot and visibility words of buckets that carry traffic
    for (int n = 0; n < 2 * int'(BUCKET_STAGES) + 4; n++) begin
      b = used_buckets[$urandom_range(used_buckets.size()-1)];
      stage = $urandom_range(BUCKET_STAGES - 1);
      write_rule(stage, b, 1'b1, 1'b0, 1'b0, bucket_slot(stage, b), '0,
                 n % 2 == 0 ? INJECT_SINGLE : INJECT_DOUBLE);
    end
    for (int n = 0; n < 6; n++) begin
      b = used_buckets[$urandom_range(used_buckets.size()-1)];
      write_rule(0, b, 1'b0, 1'b1, 1'($urandom), '0, random_vis(),
                 n % 2 == 0 ? INJECT_SINGLE : INJECT_DOUBLE);
    end
    run_traffic(3000, 75, 30);
    read_back(60);
    // Clean rewrites bring the words back
    for (int n = 0; n < used_buckets.size(); n++) begin
      for (int s = 0; s < int'(BUCKET_STAGES); s++) begin
        if (model_slot_fault[s][used_buckets[n]] != 0) begin
          write_rule(s, used_buckets[n], 1'b1, 1'b0, 1'b0, bucket_slot(s, used_buckets[n]), '0,
                     INJECT_NONE);
        end
      end
      for (int g = 0; g < 2; g++) begin
        if (model_vis_fault[g][used_buckets[n]] != 0) begin
          write_rule(0, used_buckets[n], 1'b0, 1'b1, 1'(g), '0, random_vis(), INJECT_NONE);
        end
      end
    end
    run_traffic(1500, 75, 30);
    read_back(30);
  endtask

  task automatic test_access_under_traffic();
    load_percent = 95;
    full_mask_percent = 50;
    traffic_on = 1'b1;
    populate(20, INJECT_NONE);
    access_mix(150, 1'b1);
    read_back(40);
    traffic_on = 1'b0;
    repeat (LAT + 2) @(negedge clk);
  endtask

  // Visibility writes whose stage field names no slot RAM: the first stage
  // past the last, the largest value of the field and any between. The op
  // carries a random slot word, so a slot RAM that took it would no longer
  // match the model.
  task automatic test_vis_stage();
    int b;
    int stage;
    bit gen;
    populate(16, INJECT_NONE);
    load_percent = 90;
    full_mask_percent = 50;
    traffic_on = 1'b1;
    for (int n = 0; n < 24; n++) begin
      b = used_buckets[$urandom_range(used_buckets.size()-1)];
      gen = 1'($urandom);
      case (n % 3)
        0: stage = BUCKET_STAGES;
        1: stage = (1 << LEVEL_W) - 1;
        default: stage = $urandom_range((1 << LEVEL_W) - 1, BUCKET_STAGES);
      endcase
      write_rule(stage, b, 1'b0, 1'b1, gen, random_slot(), random_vis(), INJECT_NONE);
      read_vis(gen, b);
      read_vis(!gen, b);
      for (int s = 0; s < int'(BUCKET_STAGES); s++) read_slot(s, b);
    end
    traffic_on = 1'b0;
    repeat (LAT + 2) @(negedge clk);
    run_traffic(3000, 75, 30);
  endtask

  initial begin
    int seed;
    checks = 0;
    errors = 0;
    count_hit = 0;
    count_miss = 0;
    count_error = 0;
    count_corrected = 0;
    count_tie = 0;
    count_ops = 0;
    longest_op = 0;
    blocked_bucket = -1;
    op_busy = 1'b0;
    all_hits = 1'b0;
    vis_op_busy = 1'b0;
    vis_op_gen = 1'b0;
    acc_cancel = 1'b0;
    foreach (count_scrub[i]) count_scrub[i] = 0;
    load_percent = 0;
    full_mask_percent = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "bkt_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    build_layout();
    check(slot_bits == int'(SLOT_W), $sformatf("slot width %0d, package %0d", slot_bits, SLOT_W));
    check(prio_off == int'(SLOT_PRIO_OFF), "prio offset differs from the package");

    reset_and_clear();
    case (test_name)
      "bkt_random": test_random();
      "bkt_ecc": test_ecc();
      "bkt_access_under_traffic": test_access_under_traffic();
      "bkt_scrub": test_scrub();
      "bkt_vis_stage": test_vis_stage();
      default: $fatal(1, "cla_bkt_tb: unknown test %s", test_name);
    endcase

    // A run that never hit, missed or failed a lookup checked too little
    check(count_hit > 0 && count_miss > 0 && count_error > 0 && count_tie > 0,
          "traffic did not reach every outcome");
    if (test_name == "bkt_ecc") check(count_corrected > 0, "no corrected lookup");
    $display("MEASURE bkt_lookup_hits %0d", count_hit);
    $display("MEASURE bkt_longest_op_cycles %0d", longest_op);
    $display("cla_bkt_tb %s: %0d hits, %0d misses, %0d errors, %0d corrected, %0d ties, %0d ops",
             test_name, count_hit, count_miss, count_error, count_corrected, count_tie, count_ops);
    $display("  %0d lookups met a visibility read or scrub of their generation",
             count_vis_contended);
    if (errors != 0) begin
      $fatal(1, "FAIL cla_bkt_tb %s: %0d of %0d checks failed", test_name, errors, checks);
    end
    $display("PASS cla_bkt_tb %s: %0d checks", test_name, checks);
    $finish;
  end

endmodule
