// Flow control and generations
//
// We own the key port's ready (result credits, memory clear and forced update
// slots), stamp every key with the current generation C and count the keys in
// flight per generation until their results leave. Host operations from the
// command engine go to the table units one at a time and in order. A write
// waits for LIVE[N] to reach zero, and a COMMIT waits until every earlier
// operation has returned, then flips C between two key slots.
module cla_gen
  import cla_pkg::*;
#(
    parameter int unsigned NUM_TREES = 4,
    parameter int unsigned NODE_STAGES = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    localparam int unsigned NUM_UNITS = num_units(NUM_TREES)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    output logic                     o_key_ready,
    input  logic                     i_key_accept,
    input  logic                     i_key_valid,
    input  logic     [    KEY_W-1:0] i_key,
    input  meta_t                    i_key_meta,
    output logic                     o_lk_valid,
    output logic     [    KEY_W-1:0] o_lk_key,
    output meta_t                    o_lk_meta,
    input  logic                     i_leave_valid,
    input  logic                     i_leave_gen,
    input  logic                     i_clear_done,
    input  logic     [         15:0] i_upd_share,
    input  logic                     i_host_pending,
    input  logic                     i_op_valid,
    output logic                     o_op_ready,
    input  host_op_t                 i_op,
    output logic                     o_done_valid,
    output acc_ret_t                 o_done,
    output logic     [NUM_UNITS-1:0] o_acc_valid,
    output acc_op_t                  o_acc_op,
    input  logic     [NUM_UNITS-1:0] i_acc_ready,
    input  logic     [NUM_UNITS-1:0] i_ret_valid,
    input  acc_ret_t                 i_ret         [NUM_UNITS],
    output logic                     o_gen,
    output logic     [         15:0] o_live0,
    output logic     [         15:0] o_live1
);

  localparam int unsigned CREDITS = result_fifo_depth(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SHARE_W = 16;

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
  // Dispatch, one operation outstanding at a time
  // ---------------------------------------------------------------------------
  host_op_t                 head;
  logic                     head_valid;
  logic                     head_write;
  logic                     unit_ready;
  logic                     live_n_zero;
  logic                     dispatch;
  logic     [NUM_UNITS-1:0] head_sel;
  logic                     outstanding_r;
  logic     [NUM_UNITS-1:0] outstanding_sel_r;
  logic                     ret_hit;
  acc_ret_t                 ret_data;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) head_sel[u] = head.unit == UNIT_W'(u);
  end

  assign head = queue_r[0];
  assign head_valid = queue_count_r != '0;
  assign head_write = head.op.write_a || head.op.write_b;
  assign unit_ready = (head_sel & i_acc_ready) != '0;
  assign live_n_zero = live_r[~gen_r] == '0;

  assign dispatch = head_valid && !head.commit && !outstanding_r && unit_ready &&
      (!head_write || live_n_zero);
  assign commit_go = head_valid && head.commit && !outstanding_r;
  assign op_pop = dispatch || commit_go;

  assign o_acc_valid = dispatch ? head_sel : '0;

  assign o_acc_op = head.op;

  // Return of the outstanding operation
  assign ret_hit = outstanding_r && (i_ret_valid & outstanding_sel_r) != '0;

  always_comb begin
    ret_data = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (outstanding_sel_r[u]) ret_data = ret_data | i_ret[u];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r     <= 1'b0;
      outstanding_sel_r <= '0;
      o_done_valid      <= 1'b0;
    end else begin
      if (dispatch) begin
        outstanding_r     <= 1'b1;
        outstanding_sel_r <= head_sel;
      end else if (ret_hit) begin
        outstanding_r <= 1'b0;
      end
      o_done_valid <= ret_hit || commit_go;
    end
  end

  // A COMMIT completes with zero data
  always_ff @(posedge i_clk) begin
    o_done <= ret_hit ? ret_data : '0;
  end

  // ---------------------------------------------------------------------------
  // Credits, forced share and key ready
  // ---------------------------------------------------------------------------
  logic [CREDIT_W-1:0] credits_r;
  logic [CREDIT_W-1:0] credits_nxt;
  logic                waiting;
  logic [ SHARE_W-1:0] share_count_r;
  logic [ SHARE_W-1:0] share_last_r;
  logic                share_on_r;
  logic                force_nxt;
  logic                ready_r;

  assign credits_nxt = credits_r - CREDIT_W'(i_key_accept) + CREDIT_W'(i_leave_valid);
  assign waiting = i_host_pending || head_valid || outstanding_r;
  // The compare is a bound, not a match, so a smaller UPD_SHARE written
  // during a wait takes effect at once
  assign force_nxt = waiting && share_on_r && share_count_r >= share_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r     <= CREDIT_W'(CREDITS);
      share_count_r <= '0;
      share_last_r  <= '0;
      share_on_r    <= 1'b0;
      ready_r       <= 1'b0;
    end else begin
      credits_r    <= credits_nxt;
      share_last_r <= i_upd_share - 1'b1;
      share_on_r   <= i_upd_share != '0;
      if (!waiting || !share_on_r || force_nxt) share_count_r <= '0;
      else share_count_r <= share_count_r + 1'b1;
      ready_r <= i_clear_done && credits_nxt != '0 && !force_nxt;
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
  // Write interlock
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

  a_ret_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ret_valid == '0 || (outstanding_r && i_ret_valid == outstanding_sel_r));

  a_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) <= QUEUE_DEPTH);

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

  a_done_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ops_taken - ops_done <= QUEUE_DEPTH + 1);
`endif

  // One-expression forms of the key properties for the formal flow
`ifdef FORMAL
  f_interlock :
  assert property (@(posedge i_clk) !i_rst_n || !(dispatch && head_write) || live_n_zero);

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
`endif

endmodule
