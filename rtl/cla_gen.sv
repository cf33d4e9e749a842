// Flow control and generations
//
// We own the key port's ready (result credits, memory clear, forced update
// slots and the counter scrub hold), stamp every key with the current
// generation C and count the keys in flight per generation until their
// results leave. Host operations go to the table units one at a time and in
// order, except that a counter read runs on a side path, so the COMMIT and
// the writes behind it need not wait for its slots to reach cla_ctr.
// Scrub operations fill in behind the host, at most one per unit. A write
// waits for LIVE[N] to reach zero, a COMMIT waits until every earlier table
// operation has returned and then flips C between two key slots, and
// completions still leave in op order.
module cla_gen
  import cla_pkg::*;
#(
    parameter int unsigned NUM_TREES = 4,
    parameter int unsigned NODE_STAGES = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    localparam int unsigned NUM_UNITS = num_units(NUM_TREES)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    output logic                        o_key_ready,
    input  logic                        i_key_accept,
    input  logic                        i_key_valid,
    input  logic        [    KEY_W-1:0] i_key,
    input  meta_t                       i_key_meta,
    output logic                        o_lk_valid,
    output logic        [    KEY_W-1:0] o_lk_key,
    output meta_t                       o_lk_meta,
    input  logic                        i_leave_valid,
    input  logic                        i_leave_gen,
    input  logic                        i_clear_done,
    input  logic        [         15:0] i_upd_share,
    input  logic                        i_host_pending,
    input  logic                        i_op_valid,
    output logic                        o_op_ready,
    input  host_op_t                    i_op,
    output logic                        o_done_valid,
    output acc_ret_t                    o_done,
    input  logic                        i_scrub_valid,
    output logic                        o_scrub_ready,
    input  host_op_t                    i_scrub_op,
    output logic                        o_scrub_done_valid,
    output scrub_done_t                 o_scrub_done,
    input  logic                        i_ctr_scrub_wait,
    input  logic                        i_ctr_scrub_copy,
    output logic        [NUM_UNITS-1:0] o_acc_valid,
    output acc_op_t                     o_acc_op,
    input  logic        [NUM_UNITS-1:0] i_acc_ready,
    output logic        [NUM_UNITS-1:0] o_acc_cancel,
    input  logic        [NUM_UNITS-1:0] i_ret_valid,
    input  acc_ret_t                    i_ret             [NUM_UNITS],
    output logic                        o_gen,
    output logic        [         15:0] o_live0,
    output logic        [         15:0] o_live1
);

  localparam int unsigned CREDITS = result_fifo_depth(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SHARE_W = 16;
  localparam int unsigned CTR_UNIT = ctr_unit(NUM_TREES);
  // The engine keeps four completions, so no more than three ops can ever
  // be behind one counter read
  localparam int unsigned PASS_MAX = 3;
  localparam int unsigned PASS_W = $clog2(PASS_MAX + 1);

  // Every key accepted in one pass of the credit loop must find a credit
  if (CREDITS < latency(NODE_STAGES, BUCKET_STAGES) + CREDIT_LOOP + 1) begin : g_depth_check
    $error("result FIFO depth %0d is below latency plus credit loop", CREDITS);
  end

  if (NUM_UNITS > 2 ** UNIT_W) begin : g_unit_check
    $error("%0d table units do not fit the unit field", NUM_UNITS);
  end

  // ---------------------------------------------------------------------------
  // Generation, live counts and stamping
  // ---------------------------------------------------------------------------
  logic                gen_r;
  logic [CREDIT_W-1:0] live_r    [2];
  logic [CREDIT_W-1:0] live_nxt  [2];
  logic                commit_go;

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      live_nxt[g] = live_r[g];
      if (i_key_valid && gen_r == 1'(g)) live_nxt[g] = live_nxt[g] + 1'b1;
      if (i_leave_valid && i_leave_gen == 1'(g)) live_nxt[g] = live_nxt[g] - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r      <= 1'b0;
      live_r     <= '{default: '0};
      o_lk_valid <= 1'b0;
    end else begin
      if (commit_go) gen_r <= ~gen_r;
      live_r     <= live_nxt;
      o_lk_valid <= i_key_valid;
    end
  end

  meta_t stamp_meta;

  always_comb begin
    stamp_meta       = i_key_meta;
    stamp_meta.gen   = gen_r;
    stamp_meta.valid = i_key_valid;
  end

  // Key and metadata carry no reset; o_lk_valid qualifies them
  always_ff @(posedge i_clk) begin
    o_lk_key  <= i_key;
    o_lk_meta <= stamp_meta;
  end

  // ---------------------------------------------------------------------------
  // Operation queue
  // ---------------------------------------------------------------------------
  host_op_t               queue_r         [QUEUE_DEPTH];
  logic     [QUEUE_W-1:0] queue_count_r;
  logic                   queue_ready_r;
  logic                   op_push;
  logic                   op_pop;
  logic     [QUEUE_W-1:0] queue_count_nxt;
  logic     [QUEUE_W-1:0] push_slot;

  assign op_push = i_op_valid && queue_ready_r;
  assign queue_count_nxt = queue_count_r + QUEUE_W'(op_push) - QUEUE_W'(op_pop);
  assign push_slot = queue_count_r - QUEUE_W'(op_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
      queue_ready_r <= 1'b0;
    end else begin
      queue_count_r <= queue_count_nxt;
      queue_ready_r <= queue_count_nxt != QUEUE_W'(QUEUE_DEPTH);
    end
  end

  // Shift on pop, then write the new op behind the ones that stay
  always_ff @(posedge i_clk) begin
    if (op_pop) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) queue_r[i] <= queue_r[i+1];
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (op_push && push_slot == QUEUE_W'(i)) queue_r[i] <= i_op;
    end
  end

  assign o_op_ready = queue_ready_r;

  // ---------------------------------------------------------------------------
  // Host dispatch: one table operation outstanding, plus one counter read on
  // the side path
  // ---------------------------------------------------------------------------
  host_op_t                    head;
  logic                        head_valid;
  logic                        head_write;
  logic                        head_side;
  logic                        passing;
  logic                        pass_room;
  logic                        head_go;
  logic                        unit_ready;
  logic                        live_n_zero;
  logic                        dispatch;
  logic        [NUM_UNITS-1:0] head_sel;
  logic        [NUM_UNITS-1:0] head_wants;
  logic                        outstanding_r;
  logic        [NUM_UNITS-1:0] outstanding_sel_r;
  logic        [NUM_UNITS-1:0] host_ret;
  logic                        ret_hit;
  acc_ret_t                    ret_data;

  // Side path and the completions that passed it
  logic                        side_out_r;
  logic                        side_ret;
  logic                        outstanding_pass_r;
  logic        [   PASS_W-1:0] passed_r;
  logic        [   PASS_W-1:0] held_r;
  logic                        held_emit;
  logic                        direct_emit;

  // Scrub state per unit: sent and not returned, returned and not reported
  logic        [NUM_UNITS-1:0] scrub_out_r;
  logic        [NUM_UNITS-1:0] scrub_held_r;
  logic        [NUM_UNITS-1:0] cancel_sent_r;
  logic        [NUM_UNITS-1:0] cancel_nxt;
  logic        [NUM_UNITS-1:0] scrub_ret;
  logic        [NUM_UNITS-1:0] scrub_sel;
  logic                        scrub_dispatch;
  scrub_done_t                 scrub_record_r    [NUM_UNITS];

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      head_sel[u]  = head.unit == UNIT_W'(u);
      scrub_sel[u] = i_scrub_op.unit == UNIT_W'(u);
    end
  end

  assign head = queue_r[0];
  assign head_valid = queue_count_r != '0;
  assign head_write = head.op.write_a || head.op.write_b;
  assign head_side = head.unit == UNIT_W'(CTR_UNIT) && !head_write;
  assign live_n_zero = live_r[~gen_r] == '0;

  // An op that goes while a counter read is out, or while completions that
  // passed one are still held, passes it. Its completion is held until the
  // read's has left. Only writes and COMMITs pass, because their
  // completions carry no data, so a count is enough to hold them.
  assign passing  = side_out_r || passed_r != '0;
  assign pass_room = passed_r != PASS_W'(PASS_MAX);

  // The head would go now if its unit were free
  assign head_go = head_valid && !head.commit && !outstanding_r &&
      (head_write ? live_n_zero && pass_room : !passing);

  assign head_wants = head_go ? head_sel : '0;
  assign unit_ready = (head_sel & i_acc_ready & ~scrub_out_r) != '0;

  assign dispatch = head_go && unit_ready;
  assign commit_go = head_valid && head.commit && !outstanding_r && pass_room;
  assign op_pop = dispatch || commit_go;

  // Scrubs take what the host leaves, one per unit. A unit the head wants is
  // either busy or taken by the host in this cycle.
  assign scrub_dispatch = i_scrub_valid && !dispatch &&
      (scrub_sel & i_acc_ready & ~scrub_out_r & ~scrub_held_r) != '0;
  assign o_scrub_ready = scrub_dispatch;

  assign o_acc_valid = dispatch ? head_sel : scrub_dispatch ? scrub_sel : '0;

  // A scrub carries no data, so the data fields stay on the host op and the
  // wide data bus gets no multiplexer
  always_comb begin
    o_acc_op = head.op;
    if (!dispatch) begin
      o_acc_op.inject    = i_scrub_op.op.inject;
      o_acc_op.index     = i_scrub_op.op.index;
      o_acc_op.stage     = i_scrub_op.op.stage;
      o_acc_op.gen       = i_scrub_op.op.gen;
      o_acc_op.write_b   = i_scrub_op.op.write_b;
      o_acc_op.write_a   = i_scrub_op.op.write_a;
      o_acc_op.read      = i_scrub_op.op.read;
      o_acc_op.clear     = i_scrub_op.op.clear;
      o_acc_op.scrub     = i_scrub_op.op.scrub;
      o_acc_op.table_sel = i_scrub_op.op.table_sel;
    end
  end

  // Returns: a unit holding a scrub returns the scrub, any other return is
  // the host op's
  assign scrub_ret = i_ret_valid & scrub_out_r;
  assign host_ret  = outstanding_r ? i_ret_valid & outstanding_sel_r & ~scrub_out_r : '0;
  assign ret_hit   = host_ret != '0;
  assign side_ret  = side_out_r && i_ret_valid[CTR_UNIT] && !scrub_out_r[CTR_UNIT];

  // Completion order: the side read's return, then the held ones, one a cycle.
  // A return or COMMIT that did not pass goes straight out; it can only meet
  // an idle side path with nothing held.
  assign held_emit   = held_r != '0 && !side_out_r;
  assign direct_emit = (ret_hit && !outstanding_pass_r) || (commit_go && !passing);

  always_comb begin
    ret_data = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (outstanding_sel_r[u]) ret_data = ret_data | i_ret[u];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r      <= 1'b0;
      outstanding_sel_r  <= '0;
      outstanding_pass_r <= 1'b0;
      side_out_r         <= 1'b0;
      passed_r           <= '0;
      held_r             <= '0;
      o_done_valid       <= 1'b0;
    end else begin
      if (dispatch && !head_side) begin
        outstanding_r      <= 1'b1;
        outstanding_sel_r  <= head_sel;
        outstanding_pass_r <= passing;
      end else if (ret_hit) begin
        outstanding_r <= 1'b0;
      end

      if (dispatch && head_side) side_out_r <= 1'b1;
      else if (side_ret) side_out_r <= 1'b0;

      passed_r <= passed_r + PASS_W'((dispatch || commit_go) && passing) - PASS_W'(held_emit);
      held_r <= held_r + PASS_W'(ret_hit && outstanding_pass_r) + PASS_W'(commit_go && passing) -
          PASS_W'(held_emit);
      o_done_valid <= direct_emit || side_ret || held_emit;
    end
  end

  // A COMMIT and every held completion carry zero data
  always_ff @(posedge i_clk) begin
    if (side_ret) o_done <= i_ret[CTR_UNIT];
    else if (ret_hit && !outstanding_pass_r) o_done <= ret_data;
    else o_done <= '0;
  end

  // ---------------------------------------------------------------------------
  // Scrub cancel and report
  // ---------------------------------------------------------------------------
  // One cancel per scrub, and none in the cycle its return arrives, so the
  // registered pulse always meets the scrub it was meant for
  assign cancel_nxt = scrub_out_r & ~cancel_sent_r & head_wants & ~i_ret_valid;

  logic        [NUM_UNITS-1:0] report_sel;
  logic                        report_any;
  scrub_done_t                 report_record;
  logic        [NUM_UNITS-1:0] report_after_r;
  logic        [NUM_UNITS-1:0] held_after;
  logic        [NUM_UNITS-1:0] below_after;
  logic        [NUM_UNITS-1:0] below_held;
  logic                        any_after;

  // Round robin from the unit after the last report. Idle units turn a scrub
  // around in a few cycles, and on an eight-tree build their reports alone
  // fill every cycle, so a fixed order would hold back the last units
  // (actions, counters, bank) for as long as keys run.
  //
  // The units after the last report are kept as a mask register, and the
  // first held unit is found with a prefix OR of log depth. The ripple form
  // of both steps had about 30 gates in series on eight-tree builds.
  function automatic logic [NUM_UNITS-1:0] below(input logic [NUM_UNITS-1:0] bits);
    logic [NUM_UNITS-1:0] any_below;
    any_below = bits << 1;
    for (int step = 1; step < NUM_UNITS; step = step * 2) begin
      any_below = any_below | (any_below << step);
    end
    return any_below;
  endfunction

  assign held_after  = scrub_held_r & report_after_r;
  assign below_after = below(held_after);
  assign below_held  = below(scrub_held_r);
  assign any_after   = held_after != '0;
  assign report_any  = scrub_held_r != '0;
  assign report_sel  = any_after ? held_after & ~below_after : scrub_held_r & ~below_held;

  always_comb begin
    report_record = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (report_sel[u]) report_record = report_record | scrub_record_r[u];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_out_r        <= '0;
      scrub_held_r       <= '0;
      cancel_sent_r      <= '0;
      o_acc_cancel       <= '0;
      o_scrub_done_valid <= 1'b0;
      report_after_r     <= '0;
    end else begin
      scrub_out_r        <= (scrub_out_r & ~scrub_ret) | (scrub_dispatch ? scrub_sel : '0);
      scrub_held_r       <= (scrub_held_r & ~report_sel) | scrub_ret;
      cancel_sent_r      <= (cancel_sent_r | cancel_nxt) & ~scrub_ret;
      o_acc_cancel       <= cancel_nxt;
      o_scrub_done_valid <= report_any;
      if (report_any) report_after_r <= any_after ? below_after : below_held;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (scrub_ret[u]) begin
        scrub_record_r[u].unit          <= UNIT_W'(u);
        scrub_record_r[u].cancelled     <= i_ret[u].cancelled;
        scrub_record_r[u].corrected     <= i_ret[u].corrected;
        scrub_record_r[u].uncorrectable <= i_ret[u].uncorrectable;
        scrub_record_r[u].syndrome      <= i_ret[u].syndrome;
      end
    end
    o_scrub_done <= report_record;
  end

  // ---------------------------------------------------------------------------
  // Credits, forced share and key ready
  // ---------------------------------------------------------------------------
  logic [CREDIT_W-1:0] credits_r;
  logic [CREDIT_W-1:0] credits_nxt;
  logic                waiting;
  logic                ctr_waiting;
  logic [ SHARE_W-1:0] share_count_r;
  logic [ SHARE_W-1:0] share_last_r;
  logic                share_on_r;
  logic                force_nxt;
  logic                force_second_r;
  logic                parity_r;
  logic                parity_hold;
  logic                ready_r;

  assign credits_nxt = credits_r - CREDIT_W'(i_key_accept) + CREDIT_W'(i_leave_valid);
  assign waiting = i_host_pending || head_valid || outstanding_r || side_out_r;
  // The compare is a bound, not a match, so a smaller UPD_SHARE written
  // during a wait takes effect at once
  assign force_nxt = waiting && share_on_r && share_count_r >= share_last_r;

  // A counter op needs a free slot of each copy, so its forced slot is two
  // adjacent key slots. Both queue entries count: a slot takes about
  // ctr_lookup_delay cycles to reach the counters, so pairs made while the op
  // still queues behind another are the ones it will use.
  always_comb begin
    ctr_waiting = side_out_r || outstanding_r && outstanding_sel_r[CTR_UNIT];
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (32'(queue_count_r) > i && !queue_r[i].commit && queue_r[i].unit == UNIT_W'(CTR_UNIT)) begin
        ctr_waiting = 1'b1;
      end
    end
  end

  // parity_r is the parity of the coming edge, counted from edge 0, the
  // first edge that samples i_rst_n high. A key accepted at an even edge
  // counts in copy A. A counter scrub waiting for copy p turns a natural gap
  // at the other parity into a pair by closing the port for the next edge.
  assign parity_hold = i_ctr_scrub_wait && i_ctr_scrub_copy != parity_r && !i_key_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r      <= CREDIT_W'(CREDITS);
      share_count_r  <= '0;
      share_last_r   <= '0;
      share_on_r     <= 1'b0;
      force_second_r <= 1'b0;
      parity_r       <= 1'b0;
      ready_r        <= 1'b0;
    end else begin
      credits_r      <= credits_nxt;
      share_last_r   <= i_upd_share - 1'b1;
      share_on_r     <= i_upd_share != '0;
      force_second_r <= force_nxt && ctr_waiting;
      parity_r       <= ~parity_r;
      if (!waiting || !share_on_r || force_nxt) share_count_r <= '0;
      else share_count_r <= share_count_r + 1'b1;
      ready_r <= i_clear_done && credits_nxt != '0 && !force_nxt && !force_second_r && !parity_hold;
    end
  end

  // The reset term keeps the port closed in the first cycle of a reset
  assign o_key_ready = ready_r && i_rst_n;

  assign o_gen = gen_r;
  assign o_live0 = 16'(live_r[0]);
  assign o_live1 = 16'(live_r[1]);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Write interlock, host writes only
  a_interlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dispatch && head_write |-> live_r[~gen_r] == '0);

  // The command engine has checked the tag already
  a_write_b_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dispatch && head.op.write_b |-> head.op.gen == ~gen_r);

  a_live_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_leave_valid |-> live_r[i_leave_gen] != '0);

  a_live_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_key_valid |-> 32'(live_r[gen_r]) < CREDITS);

  // Keys between the port and the stamp hold a credit but no live count
  a_live_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(live_r[0]) + 32'(live_r[1]) + 32'(credits_r) <= CREDITS);

  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credits_r) <= CREDITS);

  a_credit_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_key_accept |-> credits_r != '0);

  a_accept_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_key_accept |-> o_key_ready);

  a_commit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_go |-> !outstanding_r);

  a_dispatch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_acc_valid & ~i_acc_ready) == '0);

  a_dispatch_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_acc_valid));

  a_head_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && !head.commit |-> 32'(head.unit) < NUM_UNITS);

  a_host_not_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && !head.commit |-> !head.op.scrub);

  // Every return belongs to a host op or to a scrub in that unit
  logic [NUM_UNITS-1:0] side_sel;

  always_comb begin
    side_sel = '0;
    side_sel[CTR_UNIT] = side_out_r;
  end

  a_ret_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ret_valid & ~scrub_out_r & ~(outstanding_r ? outstanding_sel_r : '0) & ~side_sel) == '0);

  a_side_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dispatch && head_side |-> !side_out_r && !outstanding_r && passed_r == '0);

  a_side_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      side_out_r |-> !(outstanding_r && outstanding_sel_r[CTR_UNIT]));

  // Only writes and COMMITs pass a counter read
  a_pass_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch && passing |-> head_write);

  a_held_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= passed_r);

  a_passed_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      passed_r != '0 |-> side_out_r || held_r != '0 || outstanding_r && outstanding_pass_r);

  a_emit_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({direct_emit, side_ret, held_emit}));

  a_host_ret_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(host_ret));

  a_host_not_cancelled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_hit |-> !ret_data.cancelled);

  a_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) <= QUEUE_DEPTH);

  // Scrub port: a read-only op for a unit of this build, held until taken
  a_scrub_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scrub_valid |-> i_scrub_op.op.scrub && !i_scrub_op.op.write_a &&
      !i_scrub_op.op.write_b && !i_scrub_op.commit && 32'(i_scrub_op.unit) < NUM_UNITS);

  a_scrub_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_scrub_valid && !o_scrub_ready |=> i_scrub_valid && $stable(
      i_scrub_op
  ));

  a_scrub_behind_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_dispatch |-> !dispatch);

  a_scrub_one_per_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_dispatch |-> (scrub_sel & (scrub_out_r | scrub_held_r)) == '0);

  a_scrub_not_head_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_dispatch |-> (scrub_sel & head_wants) == '0);

  a_host_not_on_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dispatch |-> (head_sel & scrub_out_r) == '0);

  a_cancel_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_acc_cancel & ~scrub_out_r) == '0);

  a_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_any |-> (report_sel & scrub_held_r) == report_sel && $onehot(
      report_sel
  ));

  a_scrub_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (scrub_out_r & scrub_held_r) == '0);

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_report_bound
    a_report_in_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $rose(scrub_held_r[u]) |-> ##[1:NUM_UNITS] !scrub_held_r[u]);
  end

  // The held slot has the parity of the copy the scrub waits for
  a_parity_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && parity_hold |=> !ready_r && parity_r == $past(
      i_ctr_scrub_copy
  ));

  a_second_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) force_second_r |-> !ready_r);

  // In-order done: one completion per op, none ahead of its op
  int unsigned ops_taken;
  int unsigned ops_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ops_taken <= 0;
      ops_done  <= 0;
    end else begin
      ops_taken <= ops_taken + 32'(op_push);
      ops_done  <= ops_done + 32'(o_done_valid);
    end
  end

  a_done_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> ops_done < ops_taken);

  // Queue, side op, passed ops and the done register
  a_done_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ops_taken - ops_done <= QUEUE_DEPTH + PASS_MAX + 2);
`endif

  // One-expression forms of the key properties for the formal flow
`ifdef FORMAL
  f_interlock :
  assert property (@(posedge i_clk) !i_rst_n || !(dispatch && head_write) || live_n_zero);

  // No write of generation g's storage while keys of g are in flight
  f_gen_storage :
  assert property (@(posedge i_clk)
      !i_rst_n || !(dispatch && head.op.write_b) || live_r[head.op.gen] == '0);

  f_commit_idle :
  assert property (@(posedge i_clk) !i_rst_n || !commit_go || !outstanding_r);

  f_live_credits :
  assert property (@(posedge i_clk)
      !i_rst_n || 32'(live_r[0]) + 32'(live_r[1]) + 32'(credits_r) <= CREDITS);

  f_live_underflow :
  assert property (@(posedge i_clk) !i_rst_n || !i_leave_valid || live_r[i_leave_gen] != '0);

  f_credit_taken :
  assert property (@(posedge i_clk) !i_rst_n || !i_key_accept || credits_r != '0);

  f_one_outstanding :
  assert property (@(posedge i_clk) !i_rst_n || !dispatch || !outstanding_r);

  f_emit_one :
  assert property (@(posedge i_clk)
      !i_rst_n || (32'(direct_emit) + 32'(side_ret) + 32'(held_emit) <= 1));

  f_pass_write :
  assert property (@(posedge i_clk) !i_rst_n || !(dispatch && passing) || head_write);

  f_scrub_behind_host :
  assert property (@(posedge i_clk) !i_rst_n || !(dispatch && scrub_dispatch));

  f_scrub_one_per_unit :
  assert property (@(posedge i_clk)
      !i_rst_n || !scrub_dispatch || (scrub_sel & (scrub_out_r | scrub_held_r)) == '0);
`endif

endmodule
