// Unit testbench of the overflow bank
//
// +TEST selects ovf_random, ovf_ties, ovf_ecc or ovf_reset. The reference
// model keeps its own copy of every entry and checks each lookup by a linear
// pass over the entries visible in the key's generation, with its own slot
// layout, match rules and SECDED syndromes. One process runs every cycle on
// the falling edge. It checks the outputs, issues queued table operations and
// drives a key.
module cla_ovf_tb;
  import cla_pkg::*;
  import cla_match_pkg::*;
  import cla_layout_pkg::*;
  import cla_ecc_pkg::*;

  parameter int unsigned NUM_TREES = 4;
  parameter int unsigned NODE_STAGES = 12;
  parameter int unsigned BUCKET_STAGES = 8;
  parameter int unsigned OVF_ENTRIES = 256;

  localparam int unsigned ENTRIES = OVF_ENTRIES > 0 ? OVF_ENTRIES : 1;
  localparam int unsigned LAT = (1 + 3 * NODE_STAGES + 2) + (BUCKET_STAGES + 3);
  localparam int unsigned WIDE = 128;
  localparam int unsigned RING = 128;
  localparam int unsigned OP_TIMEOUT = 64;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic valid;
  logic gen;
  logic [KEY_W-1:0] key;
  best_t best;
  logic acc_valid;
  acc_op_t acc_op;
  logic acc_ready;
  logic acc_cancel;
  logic ret_valid;
  acc_ret_t ret;
  logic clear_done;

  cla_ovf #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (valid),
      .i_gen       (gen),
      .i_key       (key),
      .o_best      (best),
      .i_acc_valid (acc_valid),
      .i_acc_op    (acc_op),
      .o_acc_ready (acc_ready),
      .i_acc_cancel(acc_cancel),
      .o_ret_valid (ret_valid),
      .o_ret       (ret),
      .o_clear_done(clear_done)
  );

  // A bank built with no entries runs beside the DUT in every test, so the
  // zero-entry unit is checked on every build and not only on the corner
  // build that sets OVF_ENTRIES to 0
  logic empty_valid;
  logic empty_gen;
  logic [KEY_W-1:0] empty_key;
  best_t empty_best;
  logic empty_acc_valid;
  acc_op_t empty_acc_op;
  logic empty_acc_ready;
  logic empty_acc_cancel;
  logic empty_ret_valid;
  acc_ret_t empty_ret;
  logic empty_clear_done;

  cla_ovf #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (0)
  ) u_empty (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (empty_valid),
      .i_gen       (empty_gen),
      .i_key       (empty_key),
      .o_best      (empty_best),
      .i_acc_valid (empty_acc_valid),
      .i_acc_op    (empty_acc_op),
      .o_acc_ready (empty_acc_ready),
      .i_acc_cancel(empty_acc_cancel),
      .o_ret_valid (empty_ret_valid),
      .o_ret       (empty_ret),
      .o_clear_done(empty_clear_done)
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
  int unsigned count_rule_decided;
  logic [31:0] decided_bits;
  int unsigned count_either;
  int unsigned count_writes;
  int unsigned count_reads;
  int unsigned count_scrubs;
  int unsigned count_cancelled;
  int unsigned count_write_back;
  int unsigned count_upset;
  int unsigned count_empty_ops;
  int unsigned count_empty_returns;
  int unsigned count_empty_cancels;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("%s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slot layout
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
  // SECDED syndromes of the injected faults
  // ---------------------------------------------------------------------------
  // Position code of data bit i: the i-th integer from 3 up that is not a power of two
  function automatic int position(input int bit_index);
    int pos;
    int seen;
    pos  = 2;
    seen = -1;
    while (seen < bit_index) begin
      pos++;
      if ((pos & (pos - 1)) != 0) seen++;
    end
    return pos;
  endfunction

  // Injection flips stored bits 0 and 1, data bits first. Both sit in segment 0.
  function automatic logic [7:0] fault_syndrome(input int data_w, input int kind);
    int seg_w;
    int hamming_w;
    int hamming;
    int parity;
    seg_w = data_w > 64 ? 64 : data_w;
    hamming_w = 0;
    while ((1 << hamming_w) < seg_w + hamming_w + 1) hamming_w++;
    hamming = position(0);
    parity  = 1;
    if (kind == 2) begin
      // The second flip is data bit 1, or Hamming bit 0 of a one-bit word
      hamming = hamming ^ (data_w > 1 ? position(1) : 1);
      parity  = 0;
    end
    return 8'(hamming | (parity << hamming_w));
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef logic [SLOT_W-1:0] slot_word_t;

  // Fault codes of a word: 0 none, 1 single bit, 2 double bit
  typedef struct {
    slot_word_t slot;
    int         slot_fault;
    bit         vis[2];
    int         vis_fault[2];
  } entry_t;

  entry_t model[ENTRIES];
  bit touched[ENTRIES];
  int touched_list[$];

  function automatic entry_t zero_entry();
    entry_t entry;
    entry.slot = '0;
    entry.slot_fault = 0;
    for (int g = 0; g < 2; g++) begin
      entry.vis[g] = 1'b0;
      entry.vis_fault[g] = 0;
    end
    return entry;
  endfunction

  task automatic model_clear();
    for (int e = 0; e < int'(ENTRIES); e++) begin
      model[e]   = zero_entry();
      touched[e] = 1'b0;
    end
    touched_list.delete();
  endtask

  task automatic model_set(input int e, input entry_t entry);
    model[e] = entry;
    if (!touched[e]) begin
      touched[e] = 1'b1;
      touched_list.push_back(e);
    end
  endtask

  function automatic logic [WIDE-1:0] slot_bits_at(input slot_word_t slot, input int off,
                                                   input int width);
    logic [WIDE-1:0] value;
    value = '0;
    for (int i = 0; i < width; i++) value[i] = slot[off+i];
    return value;
  endfunction

  function automatic logic [WIDE-1:0] key_bits_at(input logic [KEY_W-1:0] look, input int f);
    logic [WIDE-1:0] value;
    value = '0;
    for (int i = 0; i < int'(FIELD_W[f]); i++) value[i] = look[key_off[f]+i];
    return value;
  endfunction

  function automatic bit field_matches(input slot_word_t slot, input logic [KEY_W-1:0] look,
                                       input int f);
    logic [WIDE-1:0] a;
    logic [WIDE-1:0] b;
    logic [WIDE-1:0] k;
    int width;
    int len;
    width = FIELD_W[f];
    a = slot_bits_at(slot, field_a_off[f], width);
    b = slot_bits_at(slot, field_b_off[f], field_b_w[f]);
    k = key_bits_at(look, f);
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

  function automatic bit slot_matches(input slot_word_t slot, input logic [KEY_W-1:0] look);
    for (int f = 0; f < int'(NUM_FIELDS); f++) begin
      if (!field_matches(slot, look, f)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Reported syndrome of an entry: the first uncorrectable word, else the
  // first corrected one, in the order slot, visibility 0, visibility 1
  function automatic logic [7:0] entry_syndrome(input entry_t entry, input int kind);
    if (entry.slot_fault == kind) return fault_syndrome(SLOT_W, kind);
    if (entry.vis_fault[0] == kind) return fault_syndrome(1, kind);
    if (entry.vis_fault[1] == kind) return fault_syndrome(1, kind);
    return '0;
  endfunction

  function automatic bit entry_has(input entry_t entry, input int kind);
    return entry.slot_fault == kind || entry.vis_fault[0] == kind || entry.vis_fault[1] == kind;
  endfunction

  function automatic logic [31:0] top_bit(input logic [31:0] value);
    for (int b = 31; b >= 0; b--) if (value[b]) return 32'(1) << b;
    return '0;
  endfunction

  // Linear pass over the entries. Entry over_index comes from over_entry
  // instead, the state before a write that may not have landed yet.
  function automatic best_t model_lookup(input logic [KEY_W-1:0] look, input bit look_gen,
                                         input int over_index, input entry_t over_entry,
                                         output bit tie, output logic [31:0] decided);
    best_t result;
    entry_t entry;
    logic [31:0] order;
    logic [31:0] best_order;
    int error_at;
    int corrected_at;
    bit seen;
    result = '0;
    result.valid = 1'b1;
    tie = 1'b0;
    decided = '0;
    best_order = '0;
    error_at = -1;
    corrected_at = -1;
    for (int e = 0; e < int'(OVF_ENTRIES); e++) begin
      if (!touched[e] && e != over_index) continue;
      entry = e == over_index ? over_entry : model[e];
      seen  = entry.vis[look_gen] || entry.vis_fault[look_gen] == 2;
      if (!seen) continue;
      if (entry_has(entry, 1) && corrected_at < 0) corrected_at = e;
      if (entry_has(entry, 2)) begin
        if (error_at < 0) error_at = e;
        continue;
      end
      if (!entry.vis[look_gen] || !entry.slot[valid_off]) continue;
      if (!slot_matches(entry.slot, look)) continue;
      order = {entry.slot[prio_off+:16], entry.slot[rule_off+:16]};
      if (result.hit && order == best_order) tie = 1'b1;
      if (result.hit && order != best_order) decided |= top_bit(order ^ best_order);
      if (!result.hit || order < best_order) begin
        result.hit = 1'b1;
        best_order = order;
        result.prio = order[31:16];
        result.rule_id = order[15:0];
        result.action = entry.slot[action_off+:13];
      end
    end
    if (error_at >= 0) begin
      result.error = 1'b1;
      result.hit = 1'b0;
      result.prio = '0;
      result.rule_id = '0;
      result.action = '0;
      entry = error_at == over_index ? over_entry : model[error_at];
      result.loc.index = 16'(error_at);
      result.loc.syndrome = entry_syndrome(entry, 2);
    end else if (corrected_at >= 0) begin
      entry = corrected_at == over_index ? over_entry : model[corrected_at];
      result.loc.index = 16'(corrected_at);
      result.loc.syndrome = entry_syndrome(entry, 1);
    end
    result.corrected = corrected_at >= 0;
    if (error_at >= 0 || corrected_at >= 0) begin
      result.loc.table_sel = TBL_OVF;
      result.loc.gen = look_gen;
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

  // Priorities and rule ids over their whole 16-bit range. A draw reuses a
  // value from a small pool of earlier ones in reuse_percent of the cases,
  // so that equal priorities and equal records keep turning up for the tie
  // rule. A new value is 0, 0xffff, an earlier value with one bit flipped
  // (which leaves the compare to that bit) or any value.
  logic [15:0] prio_pool[$];
  logic [15:0] rule_pool[$];
  int unsigned pool_size;
  int unsigned reuse_percent;

  function automatic void order_pools(input int unsigned size, input int unsigned reuse);
    prio_pool.delete();
    rule_pool.delete();
    pool_size = size;
    reuse_percent = reuse;
  endfunction

  function automatic logic [15:0] new_order_value(input logic [15:0] earlier,
                                                  input bit has_earlier);
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 10) return 16'h0000;
    if (pick < 20) return 16'hffff;
    if (pick < 50 && has_earlier) return earlier ^ (16'h1 << $urandom_range(15));
    return 16'($urandom);
  endfunction

  function automatic logic [15:0] draw_prio();
    logic [15:0] value;
    int unsigned at;
    at = prio_pool.size() > 0 ? $urandom_range(prio_pool.size() - 1) : 0;
    if (prio_pool.size() > 0 && $urandom_range(99) < reuse_percent) return prio_pool[at];
    value = new_order_value(prio_pool.size() > 0 ? prio_pool[at] : '0, prio_pool.size() > 0);
    if (prio_pool.size() < pool_size) prio_pool.push_back(value);
    else prio_pool[at] = value;
    return value;
  endfunction

  function automatic logic [15:0] draw_rule();
    logic [15:0] value;
    int unsigned at;
    at = rule_pool.size() > 0 ? $urandom_range(rule_pool.size() - 1) : 0;
    if (rule_pool.size() > 0 && $urandom_range(99) < reuse_percent) return rule_pool[at];
    value = new_order_value(rule_pool.size() > 0 ? rule_pool[at] : '0, rule_pool.size() > 0);
    if (rule_pool.size() < pool_size) rule_pool.push_back(value);
    else rule_pool[at] = value;
    return value;
  endfunction

  // Equal to the given value half of the time, else one bit away
  function automatic int near_value(input int value);
    if ($urandom_range(1) == 0) return value;
    return value ^ (1 << $urandom_range(15));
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
          if (pick < 20) b = 0;
          else if (pick < 35) b = WIDE'(width);
          else if (pick < 42) b = WIDE'($urandom_range((1 << field_b_w[f]) - 1, width + 1));
          else b = WIDE'($urandom_range(width));
        end
        MATCH_RANGE: begin
          if (pick < 30) begin
            a = '0;
            b = ones(width);
          end else if (pick < 45) begin
            b = a;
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
          if (pick < 30) b = '0;
          else if (pick < 50) b = ones(width);
          else b = random_bits(width);
        end
      endcase
      put_bits(slot, field_a_off[f], width, a);
      put_bits(slot, field_b_off[f], field_b_w[f], b);
    end
    put_bits(slot, prio_off, 16, WIDE'(draw_prio()));
    put_bits(slot, rule_off, 16, WIDE'(draw_rule()));
    put_bits(slot, action_off, 13, WIDE'($urandom_range(8191)));
    slot[valid_off] = $urandom_range(99) < 92;
    return slot;
  endfunction

  // A rule that every key matches
  function automatic slot_word_t wide_slot(input int prio, input int rule, input int action);
    slot_word_t slot;
    slot = '0;
    for (int f = 0; f < int'(NUM_FIELDS); f++) begin
      if (FIELD_MATCH[f] == MATCH_RANGE)
        put_bits(slot, field_b_off[f], field_b_w[f], ones(FIELD_W[f]));
    end
    put_bits(slot, prio_off, 16, WIDE'(prio));
    put_bits(slot, rule_off, 16, WIDE'(rule));
    put_bits(slot, action_off, 13, WIDE'(action));
    slot[valid_off] = 1'b1;
    return slot;
  endfunction

  // Field 0 of the rule made exact, so that a flip of stored bit 0 changes
  // which keys match when it is not corrected
  function automatic slot_word_t exact_slot();
    slot_word_t slot;
    logic [WIDE-1:0] a;
    slot = random_slot();
    a = slot_bits_at(slot, field_a_off[0], FIELD_W[0]);
    case (FIELD_MATCH[0])
      MATCH_PREFIX: put_bits(slot, field_b_off[0], field_b_w[0], WIDE'(FIELD_W[0]));
      MATCH_RANGE: put_bits(slot, field_b_off[0], field_b_w[0], a);
      default: put_bits(slot, field_b_off[0], field_b_w[0], ones(FIELD_W[0]));
    endcase
    slot[valid_off] = 1'b1;
    return slot;
  endfunction

  function automatic logic [KEY_W-1:0] key_inside(input slot_word_t slot);
    logic [KEY_W-1:0] look;
    logic [WIDE-1:0] a;
    logic [WIDE-1:0] b;
    logic [WIDE-1:0] value;
    int width;
    int len;
    look = '0;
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
      for (int i = 0; i < width; i++) look[key_off[f]+i] = value[i];
    end
    return look;
  endfunction

  // One field moved to an edge of the rule: the last bit of a prefix or the
  // first after it, one below or above a range, or one bit of a value-mask field
  function automatic logic [KEY_W-1:0] key_near(input slot_word_t slot);
    logic [KEY_W-1:0] look;
    logic [WIDE-1:0] a;
    logic [WIDE-1:0] b;
    logic [WIDE-1:0] value;
    int f;
    int width;
    int len;
    int flip;
    look = key_inside(slot);
    f = $urandom_range(NUM_FIELDS - 1);
    width = FIELD_W[f];
    a = slot_bits_at(slot, field_a_off[f], width);
    b = slot_bits_at(slot, field_b_off[f], field_b_w[f]);
    value = key_bits_at(look, f);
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
    for (int i = 0; i < width; i++) look[key_off[f]+i] = value[i];
    return look;
  endfunction

  function automatic logic [KEY_W-1:0] random_key();
    logic [KEY_W-1:0] look;
    for (int i = 0; i < int'(KEY_W); i++) look[i] = 1'($urandom);
    return look;
  endfunction

  // ---------------------------------------------------------------------------
  // Operation queue
  // ---------------------------------------------------------------------------
  typedef enum int {
    OP_KIND_WRITE,
    OP_KIND_READ,
    OP_KIND_SCRUB
  } op_kind_e;

  typedef struct {
    op_kind_e   kind;
    int         index;
    bit         write_a;
    bit         write_b;
    bit         gen;
    slot_word_t slot;
    bit         vis;
    inject_e    inject;
    int         cancel_delay;
  } op_t;

  op_t op_queue[$];
  bit op_outstanding;
  op_t op_now;
  int op_age;
  acc_ret_t op_expect;
  bit window_open;
  int window_index;
  entry_t window_old;

  task automatic queue_write(input int e, input bit write_a, input bit write_b, input bit g,
                             input slot_word_t slot, input bit vis, input inject_e inject);
    op_t op;
    op.kind = OP_KIND_WRITE;
    op.index = e;
    op.write_a = write_a;
    op.write_b = write_b;
    op.gen = g;
    op.slot = slot;
    op.vis = vis;
    op.inject = inject;
    op.cancel_delay = -1;
    op_queue.push_back(op);
  endtask

  task automatic queue_read(input int e, input op_kind_e kind, input int cancel_delay);
    op_t op;
    op.kind = kind;
    op.index = e;
    op.write_a = 1'b0;
    op.write_b = 1'b0;
    op.gen = 1'b0;
    op.slot = '0;
    op.vis = 1'b0;
    op.inject = INJECT_NONE;
    op.cancel_delay = cancel_delay;
    op_queue.push_back(op);
  endtask

  task automatic wait_ops();
    while (op_queue.size() != 0 || op_outstanding) @(negedge clk);
  endtask

  function automatic acc_op_t bus_op(input op_t op);
    acc_op_t bus;
    bus = '0;
    bus.table_sel = TBL_OVF;
    bus.index = 16'(op.index);
    bus.gen = op.gen;
    bus.read = op.kind == OP_KIND_READ;
    bus.scrub = op.kind == OP_KIND_SCRUB;
    bus.write_a = op.kind == OP_KIND_WRITE && op.write_a;
    bus.write_b = op.kind == OP_KIND_WRITE && op.write_b;
    bus.data_a[SLOT_W-1:0] = op.slot;
    bus.data_b[0] = op.vis;
    bus.inject = op.inject;
    // Fields the bank ignores carry noise
    bus.stage = LEVEL_W'($urandom);
    bus.clear = 1'($urandom);
    return bus;
  endfunction

  // Return of a read or scrub as the model sees it
  function automatic acc_ret_t read_expect(input entry_t entry);
    acc_ret_t expected;
    expected = '0;
    expected.data[SLOT_W-1:0] = entry.slot;
    expected.data[OVF_VIS_OFF] = entry.vis[0];
    expected.data[OVF_VIS_OFF+1] = entry.vis[1];
    expected.corrected = entry_has(entry, 1);
    expected.uncorrectable = entry_has(entry, 2);
    if (expected.uncorrectable) expected.syndrome = entry_syndrome(entry, 2);
    else if (expected.corrected) expected.syndrome = entry_syndrome(entry, 1);
    return expected;
  endfunction

  // The data of an uncorrectable word is undefined
  function automatic acc_ret_t read_mask(input entry_t entry);
    acc_ret_t mask;
    mask = '1;
    if (entry.slot_fault == 2) mask.data[SLOT_W-1:0] = '0;
    if (entry.vis_fault[0] == 2) mask.data[OVF_VIS_OFF] = 1'b0;
    if (entry.vis_fault[1] == 2) mask.data[OVF_VIS_OFF+1] = 1'b0;
    return mask;
  endfunction

  acc_ret_t op_mask;

  task automatic issue_op(input op_t op);
    entry_t entry;
    op_now = op;
    op_age = 0;
    op_outstanding = 1'b1;
    acc_valid = 1'b1;
    acc_op = bus_op(op);
    op_expect = '0;
    op_mask = '1;
    if (OVF_ENTRIES == 0) return;
    entry = model[op.index];
    case (op.kind)
      OP_KIND_WRITE: begin
        count_writes++;
        window_open  = 1'b1;
        window_index = op.index;
        window_old   = entry;
        if (op.write_a) begin
          entry.slot = op.slot;
          entry.slot_fault = int'(op.inject);
        end
        if (op.write_b) begin
          entry.vis[op.gen] = op.vis;
          entry.vis_fault[op.gen] = int'(op.inject);
        end
        model_set(op.index, entry);
      end
      OP_KIND_READ: begin
        count_reads++;
        op_expect = read_expect(entry);
        op_mask   = read_mask(entry);
      end
      default: begin
        // A scrub writes back the corrected words, unless it is cancelled
        count_scrubs++;
        op_expect = read_expect(entry);
        op_mask = '0;
        op_mask.corrected = 1'b1;
        op_mask.uncorrectable = 1'b1;
        op_mask.syndrome = '1;
        op_mask.cancelled = 1'b1;
        window_open = 1'b1;
        window_index = op.index;
        window_old = entry;
        if (entry.slot_fault == 1) entry.slot_fault = 0;
        for (int g = 0; g < 2; g++) begin
          if (entry.vis_fault[g] == 1) entry.vis_fault[g] = 0;
        end
        model_set(op.index, entry);
      end
    endcase
  endtask

  task automatic finish_op();
    acc_ret_t cancelled;
    bit may_cancel;
    op_outstanding = 1'b0;
    window_open = 1'b0;
    if (OVF_ENTRIES == 0) check(op_age == 1, $sformatf("return after %0d cycles", op_age));

    // A cancel in the cycle after the acceptance may find the scrub not yet read
    may_cancel = op_now.kind == OP_KIND_SCRUB && op_now.cancel_delay == 1;
    if (ret.cancelled) begin
      cancelled = '0;
      cancelled.cancelled = 1'b1;
      check(may_cancel, $sformatf("entry %0d: cancelled without a cancel in time", op_now.index));
      check(ret === cancelled, "cancelled return carries data or flags");
      count_cancelled++;
      if (OVF_ENTRIES > 0) model_set(op_now.index, window_old);
      return;
    end
    if (op_now.kind == OP_KIND_SCRUB && op_expect.corrected) count_write_back++;
    check((ret & op_mask) === (op_expect & op_mask), $sformatf(
          "entry %0d op %s: return %h c%b u%b s%h, model %h c%b u%b s%h",
          op_now.index,
          op_now.kind.name(),
          ret.data[SLOT_W+1:0],
          ret.corrected,
          ret.uncorrectable,
          ret.syndrome,
          op_expect.data[SLOT_W+1:0],
          op_expect.corrected,
          op_expect.uncorrectable,
          op_expect.syndrome
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Bank without entries: every lookup misses, and every operation returns
  // once, in the cycle after it was taken, with no data and no flags
  // ---------------------------------------------------------------------------
  bit empty_outstanding;
  int empty_age;
  bit empty_expect[RING];

  task automatic empty_quiet();
    empty_valid = 1'b0;
    empty_gen = 1'b0;
    empty_key = '0;
    empty_acc_valid = 1'b0;
    empty_acc_op = '0;
    empty_acc_cancel = 1'b0;
    empty_outstanding = 1'b0;
    for (int i = 0; i < int'(RING); i++) empty_expect[i] = 1'b0;
  endtask

  task automatic empty_check();
    best_t miss;
    int slot;
    slot = int'(cycle % longint'(RING));
    miss = '0;
    miss.valid = 1'b1;
    if (empty_expect[slot]) begin
      check(empty_best === miss, $sformatf("cycle %0d: empty bank best %p", cycle, empty_best));
      empty_expect[slot] = 1'b0;
    end else begin
      check(empty_best.valid === 1'b0, $sformatf(
            "cycle %0d: empty bank o_best.valid without a lookup", cycle));
    end
    check(empty_clear_done === 1'b1 || empty_acc_ready !== 1'b1,
          "empty bank ready before its clear ended");

    if (empty_outstanding) begin
      empty_age++;
      if (empty_ret_valid === 1'b1) begin
        check(empty_age == 1, $sformatf("empty bank returned after %0d cycles", empty_age));
        check(empty_ret === '0, $sformatf("empty bank return carries %p", empty_ret));
        empty_outstanding = 1'b0;
        count_empty_returns++;
      end else begin
        check(empty_acc_ready === 1'b0, "empty bank ready while an operation is outstanding");
        if (empty_age > int'(OP_TIMEOUT)) begin
          check(0, $sformatf("cycle %0d: empty bank operation never returned", cycle));
          empty_outstanding = 1'b0;
        end
      end
    end else begin
      check(empty_ret_valid === 1'b0, $sformatf(
            "cycle %0d: empty bank return without an operation", cycle));
    end
  endtask

  task automatic empty_drive();
    op_t op;
    empty_acc_valid  = 1'b0;
    empty_acc_cancel = 1'b0;
    if (!empty_outstanding && empty_acc_ready === 1'b1 && $urandom_range(99) < 40) begin
      op.kind = op_kind_e'($urandom_range(2));
      op.index = $urandom_range(ENTRIES - 1);
      op.write_a = 1'($urandom);
      op.write_b = !op.write_a || 1'($urandom);
      op.gen = 1'($urandom);
      op.slot = random_slot();
      op.vis = 1'($urandom);
      op.inject = inject_e'($urandom_range(2));
      empty_acc_op = bus_op(op);
      empty_acc_valid = 1'b1;
      empty_outstanding = 1'b1;
      empty_age = 0;
      count_empty_ops++;
    end else if (!empty_outstanding && $urandom_range(9) == 0) begin
      // A cancel that meets no operation must not start a return
      empty_acc_cancel = 1'b1;
      count_empty_cancels++;
    end

    empty_valid = traffic_on && empty_clear_done === 1'b1 && $urandom_range(99) < 70;
    empty_gen = 1'($urandom);
    empty_key = random_key();
    if (empty_valid) empty_expect[int'((cycle + longint'(LAT)) % longint'(RING))] = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // The cycle process
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  bit running;
  bit upset_request;
  event upset_event;
  bit last_gen;
  bit last_valid;
  bit traffic_on;
  int load_percent;
  int hit_percent;
  best_t expect_ring[RING][2];
  int expect_count[RING];

  function automatic int pick_entry();
    if (touched_list.size() > 0 && $urandom_range(99) < 85) begin
      return touched_list[$urandom_range(touched_list.size()-1)];
    end
    return $urandom_range(ENTRIES - 1);
  endfunction

  task automatic check_output();
    int slot;
    bit ok;
    slot = int'(cycle % longint'(RING));
    if (expect_count[slot] > 0) begin
      ok = best === expect_ring[slot][0];
      if (expect_count[slot] > 1) ok = ok || best === expect_ring[slot][1];
      check(ok, $sformatf("cycle %0d: best %p, model %p", cycle, best, expect_ring[slot][0]));
      expect_count[slot] = 0;
    end else begin
      check(best.valid === 1'b0, $sformatf("cycle %0d: o_best.valid without a lookup", cycle));
    end
  endtask

  task automatic run_ops();
    acc_valid  = 1'b0;
    acc_op     = '0;
    acc_cancel = 1'b0;
    if (op_outstanding) begin
      op_age++;
      if (ret_valid === 1'b1) begin
        finish_op();
      end else begin
        check(acc_ready === 1'b0, "o_acc_ready high while an operation is outstanding");
        if (op_age > int'(OP_TIMEOUT)) begin
          check(0, $sformatf("entry %0d: operation never returned", op_now.index));
          op_outstanding = 1'b0;
          window_open = 1'b0;
        end
        acc_cancel = op_now.cancel_delay == op_age;
      end
    end else begin
      check(ret_valid === 1'b0, $sformatf("cycle %0d: return without an operation", cycle));
    end
    if (!op_outstanding && op_queue.size() > 0 && acc_ready === 1'b1) begin
      issue_op(op_queue.pop_front());
    end
  endtask

  task automatic drive_key();
    best_t expected;
    best_t earlier;
    bit tie;
    bit tie_before;
    logic [31:0] decided;
    logic [31:0] decided_before;
    int slot;
    int e;
    valid = 1'b0;
    gen = 1'($urandom);
    key = random_key();
    last_valid = 1'b0;
    if (!(traffic_on && clear_done === 1'b1 && $urandom_range(99) < load_percent)) return;
    valid = 1'b1;
    if (OVF_ENTRIES > 0 && window_open && $urandom_range(99) < hit_percent) begin
      // Keys aimed at the entry under write, inside its old or its new rule
      key = key_inside($urandom_range(1) == 1 ? window_old.slot : model[window_index].slot);
    end else if (OVF_ENTRIES > 0 && $urandom_range(99) < hit_percent) begin
      e   = pick_entry();
      key = $urandom_range(3) == 0 ? key_near(model[e].slot) : key_inside(model[e].slot);
    end
    last_valid = 1'b1;
    last_gen = gen;
    slot = int'((cycle + longint'(LAT)) % longint'(RING));
    expected = model_lookup(key, gen, -1, zero_entry(), tie, decided);
    expect_ring[slot][0] = expected;
    expect_count[slot] = 1;
    if (window_open) begin
      earlier = model_lookup(key, gen, window_index, window_old, tie_before, decided_before);
      if (earlier != expected) begin
        expect_ring[slot][1] = earlier;
        expect_count[slot]   = 2;
        count_either++;
      end
    end
    if (expected.error) count_error++;
    else if (expected.hit) count_hit++;
    else count_miss++;
    if (expected.corrected) count_corrected++;
    if (expected.hit && tie) count_tie++;
    if (expected.hit) begin
      decided_bits |= decided;
      if (decided[15:0] != '0) count_rule_decided++;
    end
  endtask

  // Flop upset of entry 0: the key driven in the cycle before is in its first
  // compare cycle and keeps the result of the word from before the upset,
  // which drive_key expected already. Every later key sees a corrected entry.
  task automatic apply_upset();
    entry_t entry;
    upset_request = 1'b0;
    ->upset_event;
    entry = model[0];
    if (last_valid && (entry.vis[last_gen] || entry.vis_fault[last_gen] == 2)) count_upset++;
    entry.slot_fault = 1;
    model_set(0, entry);
  endtask

  if (OVF_ENTRIES > 0) begin : g_upset
    logic [ecc_word_w(SLOT_W)-1:0] upset_word;

    initial begin
      forever begin
        @(upset_event);
        upset_word = u_dut.g_bank.g_entry[0].u_entry.slot_word_r ^ 1;
        force u_dut.g_bank.g_entry[0].u_entry.slot_word_r = upset_word;
        @(negedge clk);
        #1 release u_dut.g_bank.g_entry[0].u_entry.slot_word_r;
      end
    end
  end

  initial begin
    cycle = 0;
    upset_request = 1'b0;
    last_valid = 1'b0;
    running = 1'b0;
    traffic_on = 1'b0;
    op_outstanding = 1'b0;
    window_open = 1'b0;
    for (int i = 0; i < int'(RING); i++) expect_count[i] = 0;
    empty_quiet();
    wait (running);
    forever begin
      @(negedge clk);
      if (rst_n) begin
        if (upset_request && !op_outstanding && op_queue.size() == 0) apply_upset();
        check_output();
        run_ops();
        drive_key();
        empty_check();
        empty_drive();
      end
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  task automatic start_reset();
    rst_n = 1'b0;
    valid = 1'b0;
    gen = 1'b0;
    key = '0;
    acc_valid = 1'b0;
    acc_op = '0;
    acc_cancel = 1'b0;
    traffic_on = 1'b0;
    op_outstanding = 1'b0;
    window_open = 1'b0;
    op_queue.delete();
    for (int i = 0; i < int'(RING); i++) expect_count[i] = 0;
    empty_quiet();
    model_clear();
    repeat (3) @(negedge clk);
  endtask

  task automatic end_reset();
    int waited;
    rst_n   = 1'b1;
    running = 1'b1;
    waited  = 0;
    while (clear_done !== 1'b1) begin
      check(acc_ready !== 1'b1, "o_acc_ready high during the memory clear");
      check(best.valid !== 1'b1, "o_best.valid during the memory clear");
      @(negedge clk);
      waited++;
      if (waited > int'(ENTRIES) + 8) begin
        check(0, "memory clear did not end");
        break;
      end
    end
    check(acc_ready === 1'b1 || op_outstanding, "o_acc_ready low after the memory clear");
  endtask

  task automatic run_traffic(input int cycles, input int load, input int hits);
    load_percent = load;
    hit_percent  = hits;
    traffic_on   = 1'b1;
    repeat (cycles) @(negedge clk);
    traffic_on = 1'b0;
    repeat (LAT + 2) @(negedge clk);
  endtask

  // Random entries, mostly visible in both generations, some in one
  task automatic populate(input int count);
    int e;
    int pick;
    if (OVF_ENTRIES == 0) return;
    for (int n = 0; n < count; n++) begin
      e = n == 0 ? 0 : (n == 1 ? int'(OVF_ENTRIES) - 1 : $urandom_range(OVF_ENTRIES - 1));
      pick = $urandom_range(9);
      queue_write(e, 1'b1, 1'b1, 1'b0, random_slot(), pick != 0, INJECT_NONE);
      queue_write(e, 1'b0, 1'b1, 1'b1, '0, pick != 1, INJECT_NONE);
    end
    wait_ops();
  endtask

  // Rewrites, visibility changes and reads of random entries
  task automatic random_ops(input int count, input bit faults);
    int e;
    inject_e inject;
    for (int n = 0; n < count; n++) begin
      e = OVF_ENTRIES == 0 ? 0 : pick_entry();
      inject = INJECT_NONE;
      if (faults && $urandom_range(4) == 0) begin
        inject = $urandom_range(1) == 1 ? INJECT_SINGLE : INJECT_DOUBLE;
      end
      case ($urandom_range(
          5
      ))
        0, 1: queue_write(e, 1'b1, 1'b0, 1'($urandom), random_slot(), 1'b0, inject);
        2: queue_write(e, 1'b0, 1'b1, 1'($urandom), '0, $urandom_range(3) != 0, inject);
        3: queue_write(e, 1'b1, 1'b1, 1'($urandom), random_slot(), $urandom_range(3) != 0, inject);
        4: queue_read(e, OP_KIND_READ, -1);
        default: queue_read(e, OP_KIND_SCRUB, $urandom_range(3) == 0 ? $urandom_range(1, 3) : -1);
      endcase
    end
  endtask

  task automatic read_all_touched();
    for (int n = 0; n < touched_list.size(); n++) queue_read(touched_list[n], OP_KIND_READ, -1);
    wait_ops();
  endtask

  task automatic test_random();
    populate(OVF_ENTRIES > 64 ? 48 : int'(OVF_ENTRIES));
    run_traffic(1500, 80, 70);
    read_all_touched();

    // Operations back to back while keys arrive on every cycle
    load_percent = 100;
    hit_percent  = 75;
    traffic_on   = 1'b1;
    random_ops(300, 1'b0);
    wait_ops();
    traffic_on = 1'b0;
    repeat (LAT + 2) @(negedge clk);
    read_all_touched();
  endtask

  // Rules that every key matches, so the tie rules decide each result
  task automatic tie_round(input int first, input int second, input int first_prio,
                           input int second_prio, input int first_rule, input int second_rule);
    if (first == second || first < 0 || second < 0) return;
    if (first >= int'(OVF_ENTRIES) || second >= int'(OVF_ENTRIES)) return;
    queue_write(first, 1'b1, 1'b1, 1'b0, wide_slot(first_prio, first_rule, 100 + first), 1'b1,
                INJECT_NONE);
    queue_write(first, 1'b0, 1'b1, 1'b1, '0, 1'b1, INJECT_NONE);
    queue_write(second, 1'b1, 1'b1, 1'b0, wide_slot(second_prio, second_rule, 100 + second), 1'b1,
                INJECT_NONE);
    queue_write(second, 1'b0, 1'b1, 1'b1, '0, 1'($urandom_range(1)), INJECT_NONE);
    wait_ops();
    run_traffic(60, 90, 0);
    queue_write(first, 1'b0, 1'b1, 1'b0, '0, 1'b0, INJECT_NONE);
    queue_write(first, 1'b0, 1'b1, 1'b1, '0, 1'b0, INJECT_NONE);
    queue_write(second, 1'b0, 1'b1, 1'b0, '0, 1'b0, INJECT_NONE);
    queue_write(second, 1'b0, 1'b1, 1'b1, '0, 1'b0, INJECT_NONE);
    wait_ops();
  endtask

  task automatic test_ties();
    int last;
    int a;
    int b;
    last = int'(OVF_ENTRIES) - 1;
    if (OVF_ENTRIES == 0) return;

    // Equal {prio, rule_id}: the lower entry, across pairs, quads and the whole bank
    tie_round(0, 1, 5, 5, 9, 9);
    tie_round(1, 2, 5, 5, 9, 9);
    tie_round(3, 4, 5, 5, 9, 9);
    tie_round(15, 16, 5, 5, 9, 9);
    tie_round(0, last, 5, 5, 9, 9);
    tie_round(last - 1, last, 5, 5, 9, 9);
    // Equal prio: the lower rule id, in either entry order
    tie_round(0, last, 5, 5, 9, 8);
    tie_round(2, 7, 5, 5, 3, 4);
    // Lower prio wins from a higher entry
    tie_round(1, last, 6, 5, 0, 9);
    // The same where only the top bits differ
    tie_round(0, 1, 'hffff, 'hffff, 'hffff, 'hffff);
    tie_round(0, last, 'h8000, 'h8000, 'h8000, 'h7fff);
    tie_round(2, 7, 'h7fff, 'h8000, 'hffff, 0);
    tie_round(1, last, 'h8000, 'h7fff, 0, 'hffff);
    for (int n = 0; n < 12; n++) begin
      int prio;
      int rule;
      a = $urandom_range(last);
      b = $urandom_range(last);
      prio = $urandom_range(65535);
      rule = $urandom_range(65535);
      tie_round(a < b ? a : b, a < b ? b : a, prio, near_value(prio), rule, near_value(rule));
    end

    // Many equal rules at once, from two values of each, then random traffic
    // over small key ranges
    order_pools(2, 90);
    populate(OVF_ENTRIES > 64 ? 64 : int'(OVF_ENTRIES));
    run_traffic(1000, 90, 80);
  endtask

  // Faults in the slot word and in each visibility word of entries with traffic
  task automatic test_ecc();
    int e;
    int picks[$];
    populate(OVF_ENTRIES > 32 ? 24 : int'(OVF_ENTRIES));
    run_traffic(300, 80, 70);
    if (OVF_ENTRIES == 0) return;

    // Several faulty words in one entry, for the order of the reported syndrome
    for (int n = 0; n < 4; n++) begin
      e = touched_list[$urandom_range(touched_list.size()-1)];
      picks.push_back(e);
      queue_write(e, 1'b1, 1'b1, 1'b0, exact_slot(), 1'b1,
                  n % 2 == 0 ? INJECT_SINGLE : INJECT_NONE);
      queue_write(e, 1'b0, 1'b1, 1'b1, '0, 1'b1, n < 2 ? INJECT_SINGLE : INJECT_DOUBLE);
      if (n == 3) queue_write(e, 1'b0, 1'b1, 1'b0, '0, 1'b1, INJECT_DOUBLE);
      wait_ops();
      queue_read(e, OP_KIND_READ, -1);
      wait_ops();
      run_traffic(100, 85, 70);
    end

    for (int n = 0; n < 12; n++) begin
      e = touched_list[$urandom_range(touched_list.size()-1)];
      picks.push_back(e);
      case (n % 6)
        0: queue_write(e, 1'b1, 1'b0, 1'b0, exact_slot(), 1'b0, INJECT_SINGLE);
        1: queue_write(e, 1'b1, 1'b0, 1'b0, exact_slot(), 1'b0, INJECT_DOUBLE);
        2: queue_write(e, 1'b0, 1'b1, 1'b0, '0, n % 4 == 2, INJECT_SINGLE);
        3: queue_write(e, 1'b0, 1'b1, 1'b1, '0, 1'b1, INJECT_DOUBLE);
        4: queue_write(e, 1'b0, 1'b1, 1'b1, '0, 1'b1, INJECT_SINGLE);
        default: queue_write(e, 1'b0, 1'b1, 1'b0, '0, 1'b0, INJECT_DOUBLE);
      endcase
      wait_ops();
      run_traffic(150, 85, 70);
    end
    read_all_touched();

    // Scrubs: a cancel right after the acceptance, later cancels that come too
    // late, and plain scrubs
    for (int n = 0; n < picks.size(); n++) begin
      queue_read(picks[n], OP_KIND_SCRUB, n % 3 == 0 ? 1 : (n % 3 == 1 ? 2 : -1));
    end
    load_percent = 85;
    hit_percent  = 70;
    traffic_on   = 1'b1;
    wait_ops();
    for (int n = 0; n < picks.size(); n++) queue_read(picks[n], OP_KIND_SCRUB, -1);
    wait_ops();
    traffic_on = 1'b0;
    repeat (LAT + 2) @(negedge clk);
    read_all_touched();
    run_traffic(400, 85, 70);

    // Random faults under traffic, then clean rewrites of every entry
    traffic_on = 1'b1;
    random_ops(200, 1'b1);
    wait_ops();
    for (int n = 0; n < touched_list.size(); n++) begin
      e = touched_list[n];
      queue_write(e, 1'b1, 1'b1, 1'b0, random_slot(), 1'b1, INJECT_NONE);
      queue_write(e, 1'b0, 1'b1, 1'b1, '0, 1'b1, INJECT_NONE);
    end
    wait_ops();
    traffic_on = 1'b0;
    repeat (LAT + 2) @(negedge clk);
    read_all_touched();
    run_traffic(300, 85, 70);

    // Upsets of entry 0 while keys aimed at it flow, each found by a read and
    // cleaned by a scrub
    for (int n = 0; n < 4; n++) begin
      queue_write(0, 1'b1, 1'b1, 1'b0, wide_slot(0, 0, 7), 1'b1, INJECT_NONE);
      queue_write(0, 1'b0, 1'b1, 1'b1, '0, 1'b1, INJECT_NONE);
      wait_ops();
      load_percent = 100;
      hit_percent  = 50;
      traffic_on   = 1'b1;
      repeat (10) @(negedge clk);
      upset_request = 1'b1;
      repeat (LAT + 4) @(negedge clk);
      queue_read(0, OP_KIND_READ, -1);
      queue_read(0, OP_KIND_SCRUB, -1);
      queue_read(0, OP_KIND_READ, -1);
      wait_ops();
      traffic_on = 1'b0;
      repeat (LAT + 2) @(negedge clk);
    end
  endtask

  // Reset in mid-traffic with an operation outstanding, then operations queued
  // before the clear ends, so the first goes out in its first ready cycle
  task automatic test_reset();
    populate(OVF_ENTRIES > 32 ? 24 : int'(OVF_ENTRIES));
    load_percent = 90;
    hit_percent  = 70;
    traffic_on   = 1'b1;
    random_ops(20, 1'b0);
    repeat ($urandom_range(20, 40)) @(negedge clk);
    start_reset();
    queue_write(0, 1'b1, 1'b1, 1'b1, wide_slot(3, 3, 33), 1'b1, INJECT_NONE);
    queue_read(0, OP_KIND_READ, -1);
    queue_read(int'(ENTRIES) - 1, OP_KIND_READ, -1);
    traffic_on = 1'b1;
    end_reset();
    wait_ops();
    traffic_on = 1'b0;
    repeat (LAT + 2) @(negedge clk);
    populate(OVF_ENTRIES > 32 ? 16 : int'(OVF_ENTRIES));
    run_traffic(800, 90, 70);
    read_all_touched();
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
    count_rule_decided = 0;
    decided_bits = '0;
    order_pools(8, 50);
    count_either = 0;
    count_writes = 0;
    count_reads = 0;
    count_scrubs = 0;
    count_cancelled = 0;
    count_write_back = 0;
    count_upset = 0;
    count_empty_ops = 0;
    count_empty_returns = 0;
    count_empty_cancels = 0;
    load_percent = 0;
    hit_percent = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ovf_random";
    // A second seed of a test runs under the name <test>_seed<n>
    for (int i = 0; i + 5 <= test_name.len(); i++) begin
      if (test_name.substr(i, i + 4) == "_seed") begin
        test_name = test_name.substr(0, i - 1);
        break;
      end
    end
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    build_layout();
    check(slot_bits == int'(SLOT_W), $sformatf("slot width %0d, package %0d", slot_bits, SLOT_W));
    check(prio_off == int'(SLOT_PRIO_OFF), "prio offset differs from the package");

    start_reset();
    end_reset();
    // Keys on the empty bank first, so that every run sees misses
    run_traffic(100, 90, 0);
    case (test_name)
      "ovf_random": test_random();
      "ovf_ties": test_ties();
      "ovf_ecc": test_ecc();
      "ovf_reset": test_reset();
      default: $fatal(1, "cla_ovf_tb: unknown test %s", test_name);
    endcase

    // A run that never reached the outcomes it is about checked too little
    check(count_miss > 0, "no lookup missed");
    check(count_empty_ops > 0 && count_empty_cancels > 0,
          "empty bank saw no operation or no stray cancel");
    if (OVF_ENTRIES > 0) begin
      check(count_hit > 0, "no lookup hit");
      if (test_name == "ovf_random") check(count_either > 0, "no key met a write in flight");
      if (test_name == "ovf_ties" && OVF_ENTRIES > 1) check(count_tie > 0, "no lookup met a tie");
      // Random rules seldom overlap, so only the tie test must have decided
      // the record compare in the upper byte of both halves, and by the rule
      // id at equal priority
      if (test_name == "ovf_ties" && OVF_ENTRIES > 1) begin
        check(count_rule_decided > 0, "no lookup decided by the rule id at equal priority");
        check(decided_bits[31:24] != '0 && decided_bits[15:8] != '0, $sformatf(
              "no compare decided in the upper byte of a half (bits 0x%08h)", decided_bits));
      end
      if (test_name == "ovf_ecc") begin
        check(count_error > 0 && count_corrected > 0, "no failed or corrected lookup");
        check(count_cancelled > 0, "no scrub was cancelled");
        check(count_write_back > 0, "no scrub wrote a word back");
        check(count_upset > 0, "no key met a flop upset");
      end
    end
    $display("MEASURE ovf_lookup_hits %0d", count_hit);
    $display("cla_ovf_tb %s: %0d hits, %0d misses, %0d errors, %0d corrected, %0d ties,",
             test_name, count_hit, count_miss, count_error, count_corrected, count_tie);
    $display("  %0d keys during a write, %0d writes, %0d reads, %0d scrubs, %0d cancelled,",
             count_either, count_writes, count_reads, count_scrubs, count_cancelled);
    $display("  %0d keys met a flop upset in their first compare cycle", count_upset);
    $display("  %0d lookups decided by the rule id, compares decided at bits 0x%08h",
             count_rule_decided, decided_bits);
    $display("  empty bank: %0d operations, %0d returns, %0d stray cancels", count_empty_ops,
             count_empty_returns, count_empty_cancels);
    if (errors != 0) begin
      $fatal(1, "FAIL cla_ovf_tb %s: %0d of %0d checks failed", test_name, errors, checks);
    end
    $display("PASS cla_ovf_tb %s: %0d checks", test_name, checks);
    $finish;
  end

endmodule
