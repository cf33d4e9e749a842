// Unit testbench of the counter unit
//
// Two benches run side by side, the build's own and one whose lookup delay
// has the other parity, so both copy phases are covered. Each bench keeps a
// model of both copies, applies every lookup and host read at the edge where
// it takes the slot, and checks every count, flag, location and return
// against it. Host reads of a copy are placed from the ports alone: the first
// slot of that copy without a lookup after the operation is taken.
`timescale 1ns / 1ps

module cla_ctr_tb #(
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8
);

  localparam int BENCHES = 2;

  // The second bench differs by one bucket stage, which flips the parity of
  // the lookup delay
  localparam int unsigned OTHER_STAGES = BUCKET_STAGES < 16 ? BUCKET_STAGES + 1 : BUCKET_STAGES - 1;

  logic        clk;
  logic        done      [BENCHES];
  int unsigned checks    [BENCHES];
  int unsigned errors    [BENCHES];
  string       test_name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cla_ctr_bench #(
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_build (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  cla_ctr_bench #(
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(OTHER_STAGES)
  ) u_other (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ctr_random";
    @(posedge clk);
    wait (done[0] === 1'b1 && done[1] === 1'b1);
    total_checks = 0;
    total_errors = 0;
    for (int b = 0; b < BENCHES; b++) begin
      total_checks += checks[b];
      total_errors += errors[b];
    end
    if (total_errors != 0 || total_checks == 0) begin
      $fatal(1, "FAIL cla_ctr_tb %s: %0d of %0d checks failed", test_name, total_errors,
             total_checks);
    end
    $display("PASS cla_ctr_tb %s: %0d checks", test_name, total_checks);
    $finish;
  end

endmodule

module cla_ctr_bench #(
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8
) (
    input  logic        clk,
    output logic        done,
    output int unsigned checks,
    output int unsigned errors
);
  import cla_pkg::*;

  localparam int DELAY = int'(ctr_lookup_delay(NODE_STAGES, BUCKET_STAGES));
  localparam int CLEAR_EDGES = int'(ACTIONS);
  localparam int HOT = 8;
  localparam int FILLERS = 64;
  localparam int FILL_BASE = int'(ACTIONS) / 2;
  localparam int RET_TIMEOUT = 2000;
  localparam int READY_TIMEOUT = 20000;
  localparam int SHARE_WAIT = 24;

  // Split of the unit's add, which the preload route writes into its third
  // stage: packets in halves, bytes in three parts above the packet length
  localparam int PKT_LO_W = PKT_CNT_W / 2;
  localparam int BYTE_LO_W = PKT_LEN_W;
  localparam int BYTE_HI_LO = BYTE_LO_W + (BYTE_CNT_W - BYTE_LO_W) / 2;

  // Edges from the unit's last read to the edge that sees its return
  localparam int RET_EDGES = 7;

  // Injected flips hit data bits 0 and 1 of segment 0, whose Hamming positions
  // are 3 and 5. One flip gives syndrome 3 with the parity bit (bit 7) set, two
  // give 3 xor 5 = 6 with even parity.
  localparam logic [SYNDROME_W-1:0] SINGLE_SYNDROME = 8'h83;
  localparam logic [SYNDROME_W-1:0] DOUBLE_SYNDROME = 8'h06;

  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_FILL,
    MODE_PARITY
  } mode_e;

  typedef enum int {
    SLOT_GAP,
    SLOT_HIT,
    SLOT_FILL
  } slot_kind_e;

  typedef struct {
    slot_kind_e kind;
    int         align;
    int         index;
    int         bytes;
    bit         cancel;
    bit         preload;
    counter_t   value;
  } slot_t;

  typedef struct {
    longint               due;
    logic [PKT_CNT_W-1:0] count;
    bit                   corrected;
    bit                   error;
    err_loc_t             loc;
  } lookup_expect_t;

  typedef struct {
    longint   at;
    counter_t value;
  } preload_t;

  // DUT ports
  logic                        rst_n;
  logic                        lk_valid;
  logic     [ACTION_IDX_W-1:0] lk_index;
  logic     [   PKT_LEN_W-1:0] lk_bytes;
  logic                        lk_out_valid;
  logic     [   PKT_CNT_W-1:0] lk_count;
  logic                        lk_corrected;
  logic                        lk_error;
  err_loc_t                    lk_loc;
  logic                        acc_valid;
  acc_op_t                     acc_op;
  logic                        acc_ready;
  logic                        acc_cancel;
  logic                        ret_valid;
  acc_ret_t                    ret;
  logic                        clear_done;
  logic                        scrub_wait;
  logic                        scrub_copy;

  cla_ctr #(
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_lk_valid    (lk_valid),
      .i_lk_index    (lk_index),
      .i_lk_bytes    (lk_bytes),
      .o_lk_valid    (lk_out_valid),
      .o_lk_count    (lk_count),
      .o_lk_corrected(lk_corrected),
      .o_lk_error    (lk_error),
      .o_lk_loc      (lk_loc),
      .i_acc_valid   (acc_valid),
      .i_acc_op      (acc_op),
      .o_acc_ready   (acc_ready),
      .i_acc_cancel  (acc_cancel),
      .o_ret_valid   (ret_valid),
      .o_ret         (ret),
      .o_clear_done  (clear_done),
      .o_scrub_wait  (scrub_wait),
      .o_scrub_copy  (scrub_copy)
  );

  // Model of both copies: value and the injected error of each word
  counter_t              model_value       [      2] [ACTIONS];
  byte                   model_fault       [      2] [ACTIONS];
  longint                last_read         [      2] [ACTIONS];

  // Conservation: every hit lands in exactly one clearing read
  longint unsigned       hit_packets       [ACTIONS];
  longint unsigned       hit_bytes         [ACTIONS];
  longint unsigned       cleared_packets   [ACTIONS];
  longint unsigned       cleared_bytes     [ACTIONS];
  bit                    tainted           [ACTIONS];
  bit                    touched           [ACTIONS];

  // Held host operation
  bit                    held;
  bit                    held_scrub;
  bit                    held_both;
  bit                    held_clear;
  inject_e               held_inject;
  int                    held_index;
  bit              [1:0] held_want;
  bit              [1:0] held_need;
  counter_t              held_part         [      2];
  bit                    held_corrected    [      2];
  bit                    held_bad          [      2];
  bit                    ret_expected;
  longint                ret_due;
  acc_ret_t              ret_expect;
  bit                    ret_check_data;

  // Stimulus state
  mode_e                 mode;
  int                    lookup_percent;
  int                    hot_percent;
  int                    parity_copy;
  int                    hot_index         [    HOT];
  slot_t                 plan              [      $];
  bit                    cancel_request;
  int                    waiting;
  bit                    presented_preload;
  counter_t              presented_value;
  preload_t              preload_q         [      $];
  lookup_expect_t        lookup_q          [      $];

  // Edge bookkeeping: edge_n is the index of the next edge, counted from the
  // first edge that samples reset high
  longint                edge_n;
  longint                neg_count;

  // Coverage of the cases the directed tests aim at
  int unsigned           lookups;
  int unsigned           host_reads;
  int unsigned           forwards;
  int unsigned           far_forwards;
  int unsigned           host_forwards;
  int unsigned           cancels;
  int unsigned           scrub_waits;
  int unsigned           restarts;
  int unsigned           wraps;
  int unsigned           long_carries;
  int unsigned           inject_wait_forwards;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("delay %0d: %s", DELAY, what);
    end
  endtask

  function automatic bit slot_copy(input longint edge_index);
    return 1'((edge_index - longint'(DELAY)) & 1);
  endfunction

  function automatic void reset_model();
    for (int i = 0; i < int'(ACTIONS); i++) begin
      for (int c = 0; c < 2; c++) begin
        model_value[c][i] = '0;
        model_fault[c][i] = 0;
        last_read[c][i]   = -10;
      end
      hit_packets[i]     = 0;
      hit_bytes[i]       = 0;
      cleared_packets[i] = 0;
      cleared_bytes[i]   = 0;
      tainted[i]         = 1'b0;
      touched[i]         = 1'b0;
    end
    held         = 1'b0;
    held_need    = '0;
    ret_expected = 1'b0;
    lookup_q.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Model of one read-modify-write at the edge it takes its slot
  // ---------------------------------------------------------------------------
  function automatic void note_read(input longint edge_index, input bit copy, input int index,
                                    input bit host);
    // The unit forwards from the read two edges back, else from the one four
    // edges back, whose writes land after this read
    if (last_read[copy][index] == edge_index - 2) begin
      forwards++;
      if (host) host_forwards++;
      if (!host && held && held_inject != INJECT_NONE) inject_wait_forwards++;
    end else if (last_read[copy][index] == edge_index - 4) begin
      far_forwards++;
      if (host) host_forwards++;
    end
    last_read[copy][index] = edge_index;
  endfunction

  function automatic void model_lookup(input longint edge_index, input bit copy, input int index,
                                       input int bytes, input bit preload, input counter_t value);
    lookup_expect_t               wanted;
    counter_t                     word;
    byte                          fault;
    logic           [BYTE_LO_W:0] low_sum;
    note_read(edge_index, copy, index, 1'b0);
    word  = model_value[copy][index];
    fault = model_fault[copy][index];
    if (preload) begin
      word = value;
      fault = 0;
      tainted[index] = 1'b1;
    end else if (fault == 2) begin
      word.packets = PKT_CNT_W'(1);
      word.bytes = BYTE_CNT_W'(bytes);
      tainted[index] = 1'b1;
      restarts++;
    end else begin
      if (word.packets == '1 || word.bytes > '1 - BYTE_CNT_W'(bytes)) wraps++;
      low_sum = {1'b0, word.bytes[BYTE_LO_W-1:0]} + (BYTE_LO_W + 1)'(bytes);
      if (low_sum[BYTE_LO_W] && &word.bytes[BYTE_HI_LO-1:BYTE_LO_W]) long_carries++;
      word.packets = word.packets + 1'b1;
      word.bytes   = word.bytes + BYTE_CNT_W'(bytes);
    end
    model_value[copy][index] = word;
    model_fault[copy][index] = 0;
    hit_packets[index] += 1;
    hit_bytes[index] += longint'(bytes);
    touched[index] = 1'b1;
    lookups++;

    wanted.due           = edge_index + CTR_LAT;
    wanted.count         = word.packets;
    wanted.corrected     = fault == 1;
    wanted.error         = fault == 2;
    wanted.loc           = '0;
    wanted.loc.table_sel = TBL_COUNTER;
    wanted.loc.stage     = LEVEL_W'(copy);
    wanted.loc.index     = 16'(index);
    wanted.loc.syndrome  = fault == 2 ? DOUBLE_SYNDROME : fault == 1 ? SINGLE_SYNDROME : '0;
    lookup_q.push_back(wanted);
  endfunction

  function automatic void model_host_read(input longint edge_index, input bit copy);
    counter_t word;
    byte      fault;
    note_read(edge_index, copy, held_index, 1'b1);
    word = model_value[copy][held_index];
    fault = model_fault[copy][held_index];
    held_need[copy] = 1'b0;
    held_corrected[copy] = fault == 1;
    held_bad[copy] = fault == 2;
    host_reads++;
    if (held_both) begin
      held_part[copy] = fault == 2 ? '0 : word;
      model_value[copy][held_index] = held_clear ? '0 : held_part[copy];
      model_fault[copy][held_index] = byte'(held_inject);
      if (fault == 2 || held_inject == INJECT_DOUBLE) tainted[held_index] = 1'b1;
      if (held_clear) begin
        cleared_packets[held_index] += longint'(held_part[copy].packets);
        cleared_bytes[held_index] += longint'(held_part[copy].bytes);
      end
    end else begin
      held_part[copy] = word;
      if (fault == 1) model_fault[copy][held_index] = 0;
    end
    if (held_need == '0) expect_return(edge_index + RET_EDGES);
  endfunction

  function automatic void expect_return(input longint due);
    counter_t sum;
    sum = '0;
    ret_expect = '0;
    for (int c = 0; c < 2; c++) begin
      if (held_want[c]) begin
        sum.packets = sum.packets + held_part[c].packets;
        sum.bytes   = sum.bytes + held_part[c].bytes;
        if (held_corrected[c]) ret_expect.corrected = 1'b1;
        if (held_bad[c]) ret_expect.uncorrectable = 1'b1;
      end
    end
    ret_expect.data[COUNTER_W-1:0] = sum;
    ret_expect.syndrome = ret_expect.uncorrectable ? DOUBLE_SYNDROME :
        ret_expect.corrected ? SINGLE_SYNDROME : '0;
    // The data of a word that a table read or scrub could not decode is not defined
    ret_check_data = held_both || !ret_expect.uncorrectable;
    ret_expected = 1'b1;
    ret_due = due;
  endfunction

  function automatic void model_load(input acc_op_t op);
    held        = 1'b1;
    held_scrub  = op.scrub;
    held_both   = !op.scrub && op.stage == CTR_BOTH;
    held_clear  = held_both && op.clear;
    held_inject = held_both ? op.inject : INJECT_NONE;
    held_index  = int'(op.index);
    held_want   = held_both ? 2'b11 : op.stage[0] ? 2'b10 : 2'b01;
    held_need   = held_want;
  endfunction

  // ---------------------------------------------------------------------------
  // Checker, at every edge: outputs first, then the inputs the edge samples
  // ---------------------------------------------------------------------------
  task automatic check_outputs(input longint x);
    check(clear_done === (x >= CLEAR_EDGES), $sformatf("clear_done %b at edge %0d", clear_done, x));
    check(acc_ready === (x >= CLEAR_EDGES && !held), $sformatf(
          "acc_ready %b at edge %0d, held %b", acc_ready, x, held));
    check(scrub_wait === (held && held_scrub && held_need != '0), $sformatf(
          "scrub_wait %b at edge %0d", scrub_wait, x));
    if (held && held_scrub && held_need != '0) begin
      check(scrub_copy === held_need[1], "scrub_copy differs from the copy the scrub needs");
      scrub_waits++;
    end

    if (lookup_q.size() != 0 && lookup_q[0].due == x) begin
      lookup_expect_t wanted;
      wanted = lookup_q.pop_front();
      check(lk_out_valid === 1'b1, $sformatf("no lookup output at edge %0d", x));
      check(lk_count === wanted.count, $sformatf(
            "count %0d at edge %0d, expected %0d", lk_count, x, wanted.count));
      check(lk_corrected === wanted.corrected && lk_error === wanted.error, $sformatf(
            "flags corrected %b error %b at edge %0d, expected %b %b",
            lk_corrected,
            lk_error,
            x,
            wanted.corrected,
            wanted.error
            ));
      if (wanted.corrected || wanted.error) begin
        check(lk_loc === wanted.loc, $sformatf("location %h, expected %h", lk_loc, wanted.loc));
      end
    end else begin
      check(lk_out_valid === 1'b0, $sformatf("lookup output without a lookup at edge %0d", x));
    end

    if (ret_expected && ret_due == x) begin
      check(ret_valid === 1'b1, $sformatf("no return at edge %0d", x));
      check(
          ret.cancelled === ret_expect.cancelled &&
            ret.corrected === ret_expect.corrected &&
            ret.uncorrectable === ret_expect.uncorrectable,
          $sformatf(
          "return flags c%b/%b/%b, expected %b/%b/%b",
          ret.cancelled,
          ret.corrected,
          ret.uncorrectable,
          ret_expect.cancelled,
          ret_expect.corrected,
          ret_expect.uncorrectable
          ));
      check(ret.syndrome === ret_expect.syndrome, $sformatf(
            "return syndrome %h, expected %h", ret.syndrome, ret_expect.syndrome));
      if (ret_check_data) begin
        check(ret.data[COUNTER_W-1:0] === ret_expect.data[COUNTER_W-1:0], $sformatf(
              "return data %h, expected %h (index %0d)",
              ret.data[COUNTER_W-1:0],
              ret_expect.data[COUNTER_W-1:0],
              held_index
              ));
      end
      ret_expected = 1'b0;
      held = 1'b0;
    end else begin
      check(ret_valid === 1'b0, $sformatf("return without an operation at edge %0d", x));
    end
  endtask

  task automatic apply_inputs(input longint x);
    bit copy;
    bit drop;
    copy = slot_copy(x);
    drop = acc_cancel && held && held_scrub && held_need != '0;
    if (lk_valid) begin
      check(x >= CLEAR_EDGES, "bench sent a lookup during the clear");
      model_lookup(x, copy, int'(lk_index), int'(lk_bytes), presented_preload, presented_value);
    end else if (held && held_need[copy] && !drop) begin
      model_host_read(x, copy);
    end
    if (drop) begin
      held_need = '0;
      ret_expect = '0;
      ret_expect.cancelled = 1'b1;
      ret_check_data = 1'b0;
      ret_expected = 1'b1;
      ret_due = x + 1;
      cancels++;
    end
    if (acc_valid) model_load(acc_op);
  endtask

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_model();
      edge_n = 0;
    end else begin
      check_outputs(edge_n);
      apply_inputs(edge_n);
      edge_n++;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup driver, on the falling edge before the edge that samples it
  // ---------------------------------------------------------------------------
  function automatic int random_index();
    if ($urandom_range(99) < hot_percent) return hot_index[$urandom_range(HOT-1)];
    return $urandom_range(ACTIONS - 1);
  endfunction

  function automatic int random_bytes();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 65535;
      default: return $urandom_range(1600, 40);
    endcase
  endfunction

  function automatic slot_t mode_slot(input bit copy);
    slot_t slot;
    slot = '{
        kind: SLOT_GAP,
        align: -1,
        index: 0,
        bytes: 0,
        cancel: 0,
        preload: 0,
        value: '0
    };
    case (mode)
      MODE_RANDOM: begin
        // Stand-in for the forced share: two adjacent free slots now and then
        // for a waiting host operation, and a cancel for a scrub that waited long
        if (held && held_need != '0) waiting++;
        else waiting = 0;
        if (waiting >= SHARE_WAIT && held_scrub) begin
          cancel_request = 1'b1;
          waiting = 0;
        end
        if (waiting >= SHARE_WAIT && !held_scrub && waiting < SHARE_WAIT + 2) begin
          if (waiting == SHARE_WAIT + 1) waiting = 0;
        end else if ($urandom_range(99) < lookup_percent) begin
          slot.kind  = SLOT_HIT;
          slot.index = random_index();
          slot.bytes = random_bytes();
        end
      end
      MODE_FILL: slot.kind = SLOT_FILL;
      MODE_PARITY: begin
        if (int'(copy) == parity_copy) slot.kind = SLOT_FILL;
        else if ($urandom_range(1) == 1) slot.kind = SLOT_FILL;
      end
      default:   ;
    endcase
    if (slot.kind == SLOT_FILL) begin
      slot.index = FILL_BASE + $urandom_range(FILLERS - 1);
      slot.bytes = random_bytes();
    end
    return slot;
  endfunction

  function automatic slot_t next_slot(input bit copy);
    if (plan.size() != 0 && (plan[0].align < 0 || plan[0].align == int'(copy))) begin
      slot_t slot;
      slot = plan.pop_front();
      if (slot.kind == SLOT_FILL) begin
        slot.index = FILL_BASE + $urandom_range(FILLERS - 1);
        slot.bytes = random_bytes();
      end
      return slot;
    end
    return mode_slot(copy);
  endfunction

  always @(negedge clk) begin
    slot_t slot;
    bit    open;
    neg_count++;

    // Preload route: while a preload lookup sits in the unit's third stage,
    // the bench overwrites that stage with the pair to write, split as the
    // unit splits its add. The next edge takes it as the new pair, which the
    // copy gets two edges later, and reports its packets as the count.
    if (preload_q.size() != 0 && preload_q[0].at == neg_count) begin
      counter_t value;
      value = preload_q[0].value;
      void'(preload_q.pop_front());
      u_dut.s3_packet_lo_r     = value.packets[PKT_LO_W-1:0];
      u_dut.s3_packet_hi_r     = value.packets[PKT_CNT_W-1:PKT_LO_W];
      u_dut.s3_packet_hi_up_r  = value.packets[PKT_CNT_W-1:PKT_LO_W] + 1'b1;
      u_dut.s3_packet_carry_r  = 1'b0;
      u_dut.s3_byte_lo_r       = value.bytes[BYTE_LO_W-1:0];
      u_dut.s3_byte_carry_r    = 1'b0;
      u_dut.s3_byte_mid_r      = value.bytes[BYTE_HI_LO-1:BYTE_LO_W];
      u_dut.s3_byte_mid_up_r   = value.bytes[BYTE_HI_LO-1:BYTE_LO_W] + 1'b1;
      u_dut.s3_byte_mid_ones_r = &value.bytes[BYTE_HI_LO-1:BYTE_LO_W];
      u_dut.s3_byte_hi_r       = value.bytes[BYTE_CNT_W-1:BYTE_HI_LO];
      u_dut.s3_byte_hi_up_r    = value.bytes[BYTE_CNT_W-1:BYTE_HI_LO] + 1'b1;
      u_dut.s3_bad_r           = 1'b0;
      u_dut.s3_corrected_r     = 1'b0;
      u_dut.s3_syndrome_r      = '0;
    end

    open = rst_n === 1'b1 && edge_n >= CLEAR_EDGES;
    slot = open ? next_slot(slot_copy(edge_n)) : mode_slot(1'b0);
    lk_valid = open && slot.kind != SLOT_GAP;
    lk_index = lk_valid ? ACTION_IDX_W'(slot.index) : ACTION_IDX_W'($urandom);
    lk_bytes = lk_valid ? PKT_LEN_W'(slot.bytes) : PKT_LEN_W'($urandom);
    presented_preload = lk_valid && slot.preload;
    presented_value = slot.value;
    if (presented_preload) preload_q.push_back('{at: neg_count + 3, value: slot.value});
    acc_cancel = (open && slot.cancel) || cancel_request;
    cancel_request = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Plan and host helpers
  // ---------------------------------------------------------------------------
  function automatic void plan_slot(input slot_kind_e kind, input int align, input int index,
                                    input int bytes);
    plan.push_back('{kind: kind, align: align, index: index, bytes: bytes, cancel: 0,
                   preload: 0, value: '0});
  endfunction

  function automatic void plan_fill(input int count);
    for (int n = 0; n < count; n++) plan_slot(SLOT_FILL, -1, 0, 0);
  endfunction

  function automatic void plan_preload(input int align, input int index, input counter_t value);
    plan.push_back('{kind: SLOT_HIT, align: align, index: index, bytes: 0, cancel: 0,
                   preload: 1, value: value});
  endfunction

  task automatic wait_plan();
    while (plan.size() != 0) @(negedge clk);
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (held || plan.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited == RET_TIMEOUT) begin
        check(1'b0, "host operation did not return");
        return;
      end
    end
  endtask

  task automatic send_op(input bit scrub, input logic [LEVEL_W-1:0] stage, input int index,
                         input bit clear, input inject_e inject);
    int waited;
    waited = 0;
    while (acc_ready !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited == READY_TIMEOUT) begin
        check(1'b0, "access port never ready");
        return;
      end
    end
    acc_op           = '0;
    acc_op.table_sel = TBL_COUNTER;
    acc_op.index     = 16'(index);
    acc_op.stage     = stage;
    acc_op.read      = 1'b1;
    acc_op.clear     = clear;
    acc_op.scrub     = scrub;
    acc_op.inject    = inject;
    acc_valid        = 1'b1;
    @(negedge clk);
    acc_valid    = 1'b0;
    acc_op.index = 16'($urandom);
    acc_op.stage = LEVEL_W'($urandom);
  endtask

  task automatic counter_read(input int index, input bit clear,
                              input inject_e inject = INJECT_NONE);
    send_op(1'b0, CTR_BOTH, index, clear, inject);
  endtask

  task automatic table_read(input int index, input bit copy);
    send_op(1'b0, LEVEL_W'(copy), index, 1'b0, INJECT_NONE);
  endtask

  task automatic scrub(input int index, input bit copy);
    send_op(1'b1, LEVEL_W'(copy), index, 1'b0, INJECT_NONE);
  endtask

  task automatic idle(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic start_reset(input bit wait_clear = 1'b1);
    rst_n = 1'b0;
    mode  = MODE_IDLE;
    plan.delete();
    acc_valid = 1'b0;
    idle(3);
    rst_n = 1'b1;
    if (wait_clear) begin
      while (edge_n < CLEAR_EDGES) @(negedge clk);
    end
  endtask

  // Quiet end: clear-read every counter that was hit and check that every hit
  // landed in exactly one clearing read
  task automatic drain_and_check();
    mode = MODE_IDLE;
    wait_idle();
    idle(8);
    for (int i = 0; i < int'(ACTIONS); i++) begin
      if (touched[i]) begin
        counter_read(i, 1'b1);
        wait_idle();
      end
    end
    for (int i = 0; i < int'(ACTIONS); i++) begin
      if (touched[i] && !tainted[i]) begin
        check(cleared_packets[i] == hit_packets[i] && cleared_bytes[i] == hit_bytes[i], $sformatf(
              "counter %0d: cleared %0d packets %0d bytes, hits %0d packets %0d bytes",
              i,
              cleared_packets[i],
              cleared_bytes[i],
              hit_packets[i],
              hit_bytes[i]
              ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic random_host(input int operations);
    for (int n = 0; n < operations; n++) begin
      int index;
      int pick;
      index = $urandom_range(99) < 70 ? hot_index[$urandom_range(HOT-1)] :
          $urandom_range(ACTIONS - 1);
      pick = $urandom_range(99);
      if (pick < 35) begin
        counter_read(index, $urandom_range(1), INJECT_NONE);
      end else if (pick < 45) begin
        counter_read(index, $urandom_range(1), $urandom_range(1) ? INJECT_SINGLE : INJECT_DOUBLE);
      end else if (pick < 65) begin
        table_read(index, 1'($urandom_range(1)));
      end else begin
        scrub(index, 1'($urandom_range(1)));
        if ($urandom_range(2) == 0) begin
          idle($urandom_range(4));
          cancel_request = 1'b1;
        end
      end
      // Cancels that meet no waiting scrub are ignored
      if ($urandom_range(9) == 0) cancel_request = 1'b1;
      idle($urandom_range(6));
    end
  endtask

  task automatic random_preloads(input int count);
    for (int n = 0; n < count; n++) begin
      counter_t value;
      value.packets = PKT_CNT_W'(1 << PKT_LO_W) - PKT_CNT_W'($urandom_range(3));
      value.bytes = BYTE_CNT_W'(longint'(1) << ($urandom_range(1) ? BYTE_HI_LO : BYTE_LO_W)) -
          BYTE_CNT_W'($urandom_range(3000));
      if ($urandom_range(1) == 1) begin
        value.packets = '1 - PKT_CNT_W'($urandom_range(3));
        value.bytes   = '1 - BYTE_CNT_W'($urandom_range(3000));
      end
      plan_preload(-1, hot_index[$urandom_range(HOT-1)], value);
      plan_fill(1);
    end
  endtask

  task automatic test_random(input int cycles);
    longint stop;
    stop = neg_count + cycles;
    mode = MODE_RANDOM;
    while (neg_count < stop) begin
      lookup_percent = $urandom_range(3) == 0 ? 100 : $urandom_range(95, 30);
      hot_percent = $urandom_range(95, 40);
      if ($urandom_range(3) == 0) random_preloads(2);
      random_host($urandom_range(40, 10));
    end
    drain_and_check();
    check(forwards > 100 && far_forwards > 20 && host_forwards > 0 && restarts > 0 && cancels > 0,
          $sformatf(
          "too little coverage: %0d forwards, %0d far, %0d host forwards, %0d restarts, %0d cancels",
          forwards,
          far_forwards,
          host_forwards,
          restarts,
          cancels
          ));
  endtask

  // A hit, a clearing read g slots later and a hit h slots after it, all in
  // copy c and with every other slot busy, then the same with no clear
  task automatic forward_case(input int index, input int copy, input int g, input int h);
    mode = MODE_FILL;
    idle(2);
    counter_read(index, 1'b1);
    plan_slot(SLOT_HIT, copy, index, 100 + g);
    plan_slot(SLOT_GAP, -1, 0, 0);
    plan_fill(2 * g - 2);
    plan_slot(SLOT_GAP, -1, 0, 0);
    plan_fill(2 * h - 1);
    plan_slot(SLOT_HIT, -1, index, 200 + h);
    plan_slot(SLOT_HIT, -1, index, 300);
    plan_fill(6);
    wait_idle();
  endtask

  task automatic test_forward();
    int index;
    index = hot_index[0];
    for (int copy = 0; copy < 2; copy++) begin
      for (int g = 1; g <= 3; g++) begin
        for (int h = 1; h <= 3; h++) forward_case(index, copy, g, h);
      end
    end

    // Hits on one counter at raw distances 1 to 8 cycles, no host read between
    mode = MODE_FILL;
    for (int k = 1; k <= 8; k++) begin
      plan_slot(SLOT_HIT, -1, index, k);
      plan_fill(k - 1);
      plan_slot(SLOT_HIT, -1, index, 10 * k);
      plan_fill(8);
    end
    // Every slot on one counter for a while
    for (int n = 0; n < 40; n++) plan_slot(SLOT_HIT, -1, index, n);
    wait_plan();
    mode = MODE_IDLE;
    drain_and_check();
    check(forwards >= 40 && far_forwards >= 12 && host_forwards >= 6, $sformatf(
          "forwarding not covered: %0d forwards, %0d far, %0d host forwards",
          forwards,
          far_forwards,
          host_forwards
          ));
  endtask

  task automatic test_wrap();
    counter_t near;
    for (int copy = 0; copy < 2; copy++) begin
      near.packets = '1 - PKT_CNT_W'(2);
      near.bytes = '1 - BYTE_CNT_W'(70000);
      mode = MODE_IDLE;
      plan_preload(copy, hot_index[1], near);
      plan_slot(SLOT_GAP, -1, 0, 0);
      // Then hits at distance 1 and further, across the wrap
      for (int n = 0; n < 6; n++) plan_slot(SLOT_HIT, copy, hot_index[1], 65535);
      plan_fill(4);
      // Carries out of the low part of the add, alone and through the middle
      // byte part
      for (int part = 0; part < 2; part++) begin
        near.packets = PKT_CNT_W'(1 << PKT_LO_W) - 1'b1;
        near.bytes = BYTE_CNT_W'(longint'(1) << (part == 0 ? BYTE_LO_W : BYTE_HI_LO)) -
            BYTE_CNT_W'(10);
        plan_preload(copy, hot_index[2], near);
        plan_slot(SLOT_HIT, copy, hot_index[2], 9);
        plan_slot(SLOT_HIT, copy, hot_index[2], 1);
        plan_slot(SLOT_HIT, copy, hot_index[2], 65535);
        wait_plan();
        idle(6);
      end
    end
    // Sums of two copies near the limit wrap too
    counter_read(hot_index[1], 1'b0);
    wait_idle();
    counter_read(hot_index[2], 1'b1);
    wait_idle();
    counter_read(hot_index[1], 1'b1);
    wait_idle();
    check(
        wraps >= 4 && long_carries >= 4, $sformatf(
        "wrap not covered: %0d wraps, %0d carries through the middle byte part", wraps, long_carries
        ));
  endtask

  task automatic inject_wait_case(input int index, input int other, input inject_e inject,
                                  input int copy, input bit own_hits);
    mode = MODE_FILL;
    idle(2);
    counter_read(index, 1'b0, inject);
    for (int n = 0; n < 12; n++) plan_slot(SLOT_HIT, -1, other, 40 + n);
    plan_slot(SLOT_GAP, copy, 0, 0);
    plan_slot(SLOT_GAP, -1, 0, 0);
    for (int n = 0; n < 2; n++) plan_slot(SLOT_HIT, -1, own_hits ? index : other, 20 + n);
    for (int n = 0; n < 8; n++) plan_slot(SLOT_HIT, -1, other, 60 + n);
    plan_fill(4);
    wait_idle();

    mode = MODE_IDLE;
    idle(4);
    table_read(index, 1'b0);
    wait_idle();
    table_read(index, 1'b1);
    wait_idle();
    table_read(other, 1'b0);
    wait_idle();
    table_read(other, 1'b1);
    wait_idle();
    counter_read(index, 1'b0);
    wait_idle();
  endtask

  task automatic test_ecc();
    int index;
    index = hot_index[3];
    mode  = MODE_IDLE;
    for (int n = 0; n < 6; n++) plan_slot(SLOT_HIT, -1, index, 64);
    wait_plan();
    idle(6);

    // Single flips: corrected by a hit in A and a table read of B, then clean
    counter_read(index, 1'b0, INJECT_SINGLE);
    wait_idle();
    plan_slot(SLOT_HIT, 0, index, 1);
    wait_plan();
    table_read(index, 1'b1);
    wait_idle();
    table_read(index, 1'b1);
    wait_idle();
    counter_read(index, 1'b0);
    wait_idle();

    // Double flips: a hit restarts A, a table read and a scrub leave B bad,
    // then the counter read adds zero for B and rewrites it
    counter_read(index, 1'b1, INJECT_DOUBLE);
    wait_idle();
    plan_slot(SLOT_HIT, 0, index, 77);
    wait_plan();
    table_read(index, 1'b1);
    wait_idle();
    scrub(index, 1'b1);
    wait_idle();
    table_read(index, 1'b1);
    wait_idle();
    counter_read(index, 1'b0);
    wait_idle();
    table_read(index, 1'b1);
    wait_idle();

    // A scrub writes back a corrected word
    counter_read(index, 1'b0, INJECT_SINGLE);
    wait_idle();
    scrub(index, 1'b0);
    wait_idle();
    scrub(index, 1'b0);
    wait_idle();
    scrub(index, 1'b1);
    wait_idle();
    scrub(index, 1'b1);
    wait_idle();

    // Hits at distance 1 after an injecting read take the error along
    for (int copy = 0; copy < 2; copy++) begin
      for (int kind = 1; kind <= 2; kind++) begin
        mode = MODE_FILL;
        idle(2);
        counter_read(index, 1'b0, inject_e'(kind));
        plan_slot(SLOT_GAP, copy, 0, 0);
        plan_slot(SLOT_GAP, -1, 0, 0);
        plan_slot(SLOT_HIT, -1, index, 5);
        plan_slot(SLOT_HIT, -1, index, 6);
        plan_fill(6);
        wait_idle();
      end
    end

    // An injecting counter read waits while hits on another counter forward
    // from each other, then hits on its own counter follow its reads of both
    // copies, or the other counter keeps forwarding. Only the words that the
    // read wrote carry the flips, which table reads of each copy then show.
    for (int kind = 0; kind <= 2; kind++) begin
      for (int copy = 0; copy < 2; copy++) begin
        for (int own_hits = 0; own_hits < 2; own_hits++) begin
          inject_wait_case(index, hot_index[4], inject_e'(kind), copy, own_hits);
        end
      end
    end

    // A table read or scrub that finds a bad word does not write it, so a hit
    // two or four edges behind it must still see the error
    for (int copy = 0; copy < 2; copy++) begin
      for (int use_scrub = 0; use_scrub < 2; use_scrub++) begin
        for (int distance = 2; distance <= 4; distance += 2) begin
          mode = MODE_IDLE;
          counter_read(index, 1'b0, INJECT_DOUBLE);
          wait_idle();
          mode = MODE_FILL;
          idle(2);
          send_op(1'(use_scrub), LEVEL_W'(copy), index, 1'b0, INJECT_NONE);
          plan_slot(SLOT_GAP, copy, 0, 0);
          plan_fill(distance - 1);
          plan_slot(SLOT_HIT, -1, index, 8);
          plan_fill(6);
          wait_idle();
        end
      end
    end
    mode = MODE_IDLE;
    drain_and_check();
    check(restarts >= 7, $sformatf("restart not covered: %0d restarts", restarts));
    check(inject_wait_forwards >= 40, $sformatf(
          "forwarding behind a waiting injecting read not covered: %0d", inject_wait_forwards));
  endtask

  task automatic test_reset();
    mode = MODE_RANDOM;
    lookup_percent = 80;
    hot_percent = 80;
    random_host(20);
    wait_idle();

    // Reset with lookups in flight and a counter read waiting for a slot
    mode = MODE_FILL;
    idle(2);
    counter_read(hot_index[4], 1'b0);
    for (int n = 0; n < 8; n++) plan_slot(SLOT_HIT, -1, hot_index[4], n);
    idle(5);
    check(held, "counter read did not wait");
    start_reset(1'b0);

    // The first slot after the clear takes a lookup and the first ready
    // cycle an operation, and every counter reads zero again
    plan_slot(SLOT_HIT, -1, hot_index[4], 1);
    plan_slot(SLOT_GAP, -1, 0, 0);
    plan_slot(SLOT_GAP, -1, 0, 0);
    counter_read(hot_index[5], 1'b1);
    check(edge_n == CLEAR_EDGES + 1, $sformatf("first operation at edge %0d", edge_n - 1));
    wait_idle();
    for (int h = 0; h < HOT; h++) begin
      counter_read(hot_index[h], 1'b0);
      wait_idle();
    end
    mode = MODE_RANDOM;
    random_host(30);
    drain_and_check();
  endtask

  task automatic test_scrub_wait();
    for (int copy = 0; copy < 2; copy++) begin
      int index;
      index = hot_index[6];
      mode = MODE_PARITY;
      parity_copy = copy;
      idle(4);

      // Waits while every slot of its copy carries a key, then takes the
      // one free slot that a parity hold would leave
      scrub(index, 1'(copy));
      idle(20);
      check(held && held_need != '0, "scrub read with no free slot of its copy");
      plan_slot(SLOT_GAP, copy, 0, 0);
      wait_idle();

      // A scrub of the other copy goes at once
      scrub(index, 1'(!copy));
      wait_idle();

      // A cancel drops a waiting scrub
      scrub(index, 1'(copy));
      idle(6);
      cancel_request = 1'b1;
      wait_idle();

      // A cancel and a free slot in the same cycle: the cancel wins
      scrub(index, 1'(copy));
      idle(3);
      plan.push_back('{kind: SLOT_GAP, align: copy, index: 0, bytes: 0, cancel: 1, preload: 0,
                     value: '0});
      wait_idle();

      // A cancel after the read, or while a counter read waits, is ignored
      scrub(index, 1'(copy));
      idle(2);
      plan_slot(SLOT_GAP, copy, 0, 0);
      wait_plan();
      cancel_request = 1'b1;
      wait_idle();
      counter_read(index, 1'b0);
      idle(5);
      cancel_request = 1'b1;
      idle(5);
      plan_slot(SLOT_GAP, copy, 0, 0);
      wait_idle();
    end
    mode = MODE_IDLE;
    drain_and_check();
    check(scrub_waits >= 40 && cancels >= 4, $sformatf(
          "scrub wait not covered: %0d waiting cycles, %0d cancels", scrub_waits, cancels));
  endtask

  // Sequences of the pipeline model, edge 0 being a copy A slot: two hits two
  // edges apart, two hits on adjacent edges, hits at distance one on both
  // sides of a clearing read of copy B, a clearing read four edges after a hit
  // and a hit four edges after it, and two hits four edges apart around a
  // scrub that writes nothing
  task automatic test_model_cases();
    mode = MODE_IDLE;
    plan_slot(SLOT_GAP, 0, 0, 0);
    plan_slot(SLOT_HIT, -1, 0, 10);
    plan_slot(SLOT_GAP, -1, 0, 0);
    plan_slot(SLOT_HIT, -1, 0, 20);
    plan_slot(SLOT_GAP, -1, 0, 0);
    plan_slot(SLOT_GAP, -1, 0, 0);
    wait_plan();
    idle(6);
    counter_read(0, 1'b0);
    wait_idle();

    plan_slot(SLOT_HIT, 0, 0, 30);
    plan_slot(SLOT_HIT, -1, 0, 40);
    plan_slot(SLOT_GAP, -1, 0, 0);
    plan_slot(SLOT_GAP, -1, 0, 0);
    wait_plan();
    idle(6);
    counter_read(0, 1'b0);
    wait_idle();

    mode = MODE_FILL;
    idle(2);
    counter_read(0, 1'b1);
    plan_slot(SLOT_FILL, 0, 0, 0);
    plan_slot(SLOT_HIT, -1, 0, 50);
    plan_slot(SLOT_FILL, -1, 0, 0);
    plan_slot(SLOT_GAP, -1, 0, 0);
    plan_slot(SLOT_GAP, -1, 0, 0);
    plan_slot(SLOT_HIT, -1, 0, 60);
    plan_fill(6);
    wait_idle();
    mode = MODE_IDLE;
    table_read(0, 1'b1);
    wait_idle();

    mode = MODE_FILL;
    idle(2);
    counter_read(0, 1'b1);
    plan_slot(SLOT_HIT, 0, 0, 70);
    plan_fill(2);
    plan_slot(SLOT_GAP, -1, 0, 0);
    plan_slot(SLOT_GAP, -1, 0, 0);
    plan_fill(3);
    plan_slot(SLOT_HIT, -1, 0, 80);
    plan_fill(6);
    wait_idle();

    idle(2);
    scrub(0, 1'b0);
    plan_slot(SLOT_HIT, 0, 0, 90);
    plan_fill(1);
    plan_slot(SLOT_GAP, -1, 0, 0);
    plan_fill(1);
    plan_slot(SLOT_HIT, -1, 0, 100);
    plan_fill(6);
    wait_idle();
    mode = MODE_IDLE;
    drain_and_check();
    check(forwards >= 4 && far_forwards >= 2 && host_forwards >= 2, $sformatf(
          "model cases not covered: %0d forwards, %0d far, %0d host forwards",
          forwards,
          far_forwards,
          host_forwards
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test_name;
    int    cycles;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ctr_random";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 40000;
    done           = 1'b0;
    checks         = 0;
    errors         = 0;
    rst_n          = 1'b0;
    lk_valid       = 1'b0;
    lk_index       = '0;
    lk_bytes       = '0;
    acc_valid      = 1'b0;
    acc_op         = '0;
    acc_cancel     = 1'b0;
    cancel_request = 1'b0;
    waiting        = 0;
    mode           = MODE_IDLE;
    lookup_percent = 0;
    hot_percent    = 0;
    parity_copy    = 0;
    edge_n         = 0;
    neg_count      = 0;
    hot_index[0]   = 0;
    hot_index[1]   = int'(ACTIONS) - 1;
    for (int h = 2; h < HOT; h++) hot_index[h] = 1 + $urandom_range(FILL_BASE - 2);
    reset_model();

    idle(2);
    start_reset();
    case (test_name)
      "ctr_forward": test_forward();
      "ctr_wrap": test_wrap();
      "ctr_ecc": test_ecc();
      "ctr_reset": test_reset();
      "ctr_scrub_wait": test_scrub_wait();
      "ctr_model_cases": test_model_cases();
      default: test_random(cycles);
    endcase
    idle(10);
    check(lookups > 0 && host_reads > 0, $sformatf(
          "nothing ran: %0d lookups, %0d host reads", lookups, host_reads));
    $display(
        "delay %0d: %0d lookups, %0d host reads, %0d forwards, %0d far, %0d checks, %0d errors",
        DELAY, lookups, host_reads, forwards, far_forwards, checks, errors);
    $display("delay %0d: %0d forwards behind a waiting injecting read", DELAY,
             inject_wait_forwards);
    done = 1'b1;
  end

endmodule
