// Cover points of the requirements' corner cases and of the invariant checks
//
// The modules below are bound into the design and the testbench, so no RTL
// file changes. Each cover point is named in dv/tests/cover_points.txt, and
// make coverage reads its count from the coverage data.

// COMMIT while the consumer stalls and both generations have keys in flight
module cla_cover_top (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_gen,
    input logic [15:0] i_live0,
    input logic [15:0] i_live1,
    input logic        i_res_tvalid,
    input logic        i_res_tready
);

  logic gen_r;

  always_ff @(posedge i_clk) gen_r <= i_gen;

  c_commit_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gen != gen_r && i_live0 != '0 && i_live1 != '0 && i_res_tvalid && !i_res_tready);

endmodule

// Write interlock: a write checked against LIVE[N] while keys of generation C
// are in flight, and a scrub write-back that meets a host write to its word
module cla_cover_gen
  import cla_pkg::*;
#(
    parameter int unsigned NUM_UNITS = 11,
    parameter int unsigned CREDIT_W  = 8
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_gen,
    input logic [CREDIT_W-1:0]  i_live0,
    input logic [CREDIT_W-1:0]  i_live1,
    input logic                 i_dispatch,
    input logic                 i_head_write,
    input host_op_t             i_head,
    input logic                 i_scrub_dispatch,
    input host_op_t             i_scrub_op,
    input logic [NUM_UNITS-1:0] i_scrub_ret,
    input acc_ret_t             i_ret           [NUM_UNITS]
);

  // A host write this close to a correcting write-back of its word races it
  localparam longint RACE_WINDOW = 64;

  logic    live_current;
  logic    host_write;
  acc_op_t scrub_word_r   [NUM_UNITS];
  longint  write_back_r   [NUM_UNITS];
  longint  cycle_r;
  logic    race;

  assign live_current = i_gen ? i_live1 != '0 : i_live0 != '0;
  assign host_write   = i_dispatch && i_head_write;

  c_interlock_checked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) host_write && live_current);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
      for (int u = 0; u < NUM_UNITS; u++) write_back_r[u] <= -1;
    end else begin
      cycle_r <= cycle_r + 1;
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (i_scrub_dispatch && i_scrub_op.unit == UNIT_W'(u)) scrub_word_r[u] <= i_scrub_op.op;
        if (i_scrub_ret[u] && i_ret[u].corrected && !i_ret[u].cancelled) write_back_r[u] <= cycle_r;
      end
    end
  end

  always_comb begin
    race = 1'b0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (host_write && i_head.unit == UNIT_W'(u) && write_back_r[u] >= 0 &&
          cycle_r - write_back_r[u] <= RACE_WINDOW &&
          scrub_word_r[u].table_sel == i_head.op.table_sel &&
          scrub_word_r[u].stage == i_head.op.stage && scrub_word_r[u].index == i_head.op.index)
        race = 1'b1;
    end
  end

  c_scrub_host_race :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) race);

endmodule

// Hit, read-and-clear and hit on one counter in one copy, each taking the
// value of the one before from the forwarding path
module cla_cover_ctr (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_s1_valid,
    input logic i_s1_lookup,
    input logic i_s3_lookup,
    input logic i_s5_lookup,
    input logic i_clear_op,
    input logic i_forward_near,
    input logic i_forward_far
);

  logic clear_after_hit;
  logic [3:0] clear_line_r;
  logic hit_after_clear;

  assign clear_after_hit = i_s1_valid && !i_s1_lookup && i_clear_op &&
      (i_forward_near ? i_s3_lookup : i_forward_far && i_s5_lookup);

  // Stage 3 holds what stage 1 held two cycles ago, stage 5 four cycles ago
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clear_line_r <= '0;
    else clear_line_r <= {clear_line_r[2:0], clear_after_hit};
  end

  assign hit_after_clear = i_s1_valid && i_s1_lookup &&
      (i_forward_near ? clear_line_r[1] : i_forward_far && clear_line_r[3]);

  c_ctr_hit_clear_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_after_clear);

endmodule

// Keys of the last tree that reach a leaf at level 0, and so pass every later
// level as a no-op. Walks keep their order, so one bit per walk goes from the
// root to the tree output, and from there to the scoreboard, which pairs it
// with the result and the model's winning rule.
module cla_cover_tree
  import cla_tree_pkg::*;
  import cla_tb_pkg::*;
#(
    parameter int unsigned NUM_TREES = 4,
    parameter int unsigned TREE_ID   = 0
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input walk_t i_walk_root,
    input walk_t i_walk_first,
    input logic  i_out_valid
);

  if (TREE_ID == NUM_TREES - 1) begin : g_last
    bit root_node[$];
    bit leaf_first[$];

    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        root_node.delete();
        leaf_first.delete();
      end else begin
        if (i_walk_first.valid && root_node.size() > 0)
          leaf_first.push_back(root_node.pop_front() && i_walk_first.kind == WALK_LEAF);
        if (i_walk_root.valid) root_node.push_back(i_walk_root.kind == WALK_NODE);
        if (i_out_valid && leaf_first.size() > 0)
          tb_scoreboard::depth_one_walks.push_back(leaf_first.pop_front());
      end
    end
  end

endmodule

// An uncorrectable slot word merged between two keys at the same stage
module cla_cover_bkt_stage (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_prev_valid,
    input logic i_merge,
    input logic i_uncorrectable
);

  logic before_r;
  logic error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      before_r <= 1'b0;
      error_r  <= 1'b0;
    end else begin
      before_r <= i_prev_valid;
      error_r  <= before_r && i_prev_valid && i_merge && i_uncorrectable;
    end
  end

  c_bucket_error_mid_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_r && i_prev_valid);

endmodule

// Checks of the scoreboard that compared something, from its counts
module cla_cover_tb (
    input logic i_clk
);
  import cla_tb_env_pkg::*;

  // The counts start at zero in the scoreboard, and so must their copies,
  // which would otherwise start from random values in Verilator
  longint generation_choices_r = 0;
  longint order_choices_r = 0;
  longint wildcard_leaf_hits_r = 0;
  longint counter_sum_checks_r = 0;
  logic   generation_checked = 1'b0;
  logic   order_checked = 1'b0;
  logic   wildcard_checked = 1'b0;
  logic   sums_checked = 1'b0;

  always @(posedge i_clk) begin
    generation_checked <= 1'b0;
    order_checked      <= 1'b0;
    wildcard_checked   <= 1'b0;
    sums_checked       <= 1'b0;
    if (tb_env::sb != null) begin
      generation_checked   <= tb_env::sb.generation_choices > generation_choices_r;
      order_checked        <= tb_env::sb.order_choices > order_choices_r;
      wildcard_checked     <= tb_env::sb.wildcard_leaf_hits > wildcard_leaf_hits_r;
      sums_checked         <= tb_env::sb.counter_sum_checks > counter_sum_checks_r;
      generation_choices_r <= tb_env::sb.generation_choices;
      order_choices_r      <= tb_env::sb.order_choices;
      wildcard_leaf_hits_r <= tb_env::sb.wildcard_leaf_hits;
      counter_sum_checks_r <= tb_env::sb.counter_sum_checks;
    end
  end

  c_result_generation : cover property (@(posedge i_clk) generation_checked);
  c_result_order : cover property (@(posedge i_clk) order_checked);
  c_wildcard_depth_one : cover property (@(posedge i_clk) wildcard_checked);
  c_counter_sums : cover property (@(posedge i_clk) sums_checked);

endmodule

bind cla_top cla_cover_top u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_gen       (cur_gen),
    .i_live0     (live0),
    .i_live1     (live1),
    .i_res_tvalid(o_res_tvalid),
    .i_res_tready(i_res_tready)
);

bind cla_gen cla_cover_gen #(
    .NUM_UNITS(NUM_UNITS),
    .CREDIT_W (CREDIT_W)
) u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_gen           (gen_r),
    .i_live0         (live_r[0]),
    .i_live1         (live_r[1]),
    .i_dispatch      (dispatch),
    .i_head_write    (head_write),
    .i_head          (head),
    .i_scrub_dispatch(scrub_dispatch),
    .i_scrub_op      (i_scrub_op),
    .i_scrub_ret     (scrub_ret),
    .i_ret           (i_ret)
);

bind cla_ctr cla_cover_ctr u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_s1_valid    (s1_valid_r),
    .i_s1_lookup   (s1_lookup_r),
    .i_s3_lookup   (s3_lookup_r),
    .i_s5_lookup   (s5_lookup_r),
    .i_clear_op    (acc_clear_r),
    .i_forward_near(forward_near),
    .i_forward_far (forward_far)
);

bind cla_tree cla_cover_tree #(
    .NUM_TREES(NUM_TREES),
    .TREE_ID  (TREE_ID)
) u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_walk_root (walk_link[0]),
    .i_walk_first(walk_link[1]),
    .i_out_valid (o_out.valid)
);

bind cla_bkt_stage cla_cover_bkt_stage u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_prev_valid   (i_prev.valid),
    .i_merge        (merge_select),
    .i_uncorrectable(uncorrectable_r)
);

bind cla_tb cla_cover_tb u_cover (.i_clk(clk));
