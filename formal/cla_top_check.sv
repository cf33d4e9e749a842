// Result order and the generation write rule, checked at the ports of cla_top
module cla_top_check
  import cla_pkg::*;
#(
    parameter int unsigned COUNT_W = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_key_accept,
    input logic [FLOW_TAG_W-1:0] i_key_tag,
    input logic [FLOW_TAG_W-1:0] i_tag_a,
    input logic [FLOW_TAG_W-1:0] i_tag_b,
    input logic                  i_res_leave,
    input logic [FLOW_TAG_W-1:0] i_res_tag,
    input logic                  i_res_gen,
    input logic                  i_stamp_valid,
    input logic                  i_stamp_gen,
    input logic [           1:0] i_gen_write
);

  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_PENDING,
    WATCH_LEFT
  } watch_e;

  // Results owed since the last reset
  logic [COUNT_W-1:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outstanding_r <= '0;
    else outstanding_r <= outstanding_r + COUNT_W'(i_key_accept) - COUNT_W'(i_res_leave);
  end

  // Two watched keys, a before b. In the proofs a watched key is the one
  // whose tag equals i_tag_a or i_tag_b, which the environment keeps unique.
  // The simulator picks keys at random and watches their tags, which the
  // testbench never repeats.
  logic                    pick_a;
  logic                    pick_b;
  watch_e                  a_state_r;
  watch_e                  b_state_r;
  logic   [FLOW_TAG_W-1:0] a_tag_r;
  logic   [FLOW_TAG_W-1:0] b_tag_r;
  logic   [   COUNT_W-1:0] a_ahead_r;
  logic   [   COUNT_W-1:0] b_ahead_r;
  logic                    a_leaves;
  logic                    b_leaves;
  logic   [   COUNT_W-1:0] ahead_now;

`ifdef FORMAL
  assign pick_a = i_key_accept && i_key_tag == i_tag_a && a_state_r == WATCH_IDLE;
  assign pick_b = i_key_accept && i_key_tag == i_tag_b && b_state_r == WATCH_IDLE &&
      a_state_r != WATCH_IDLE && !pick_a;
`else
  logic [1:0] dice;

  always_ff @(posedge i_clk) dice <= 2'($urandom_range(0, 3));

  assign pick_a = i_key_accept && a_state_r == WATCH_IDLE && dice == '0;
  assign pick_b = i_key_accept && b_state_r == WATCH_IDLE && a_state_r != WATCH_IDLE && !pick_a &&
      dice[0];
`endif

  assign a_leaves  = i_res_leave && a_state_r != WATCH_IDLE && i_res_tag == a_tag_r;
  assign b_leaves  = i_res_leave && b_state_r != WATCH_IDLE && i_res_tag == b_tag_r;
  assign ahead_now = outstanding_r - COUNT_W'(i_res_leave);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_state_r <= WATCH_IDLE;
      b_state_r <= WATCH_IDLE;
    end else begin
      if (pick_a) a_state_r <= WATCH_PENDING;
      else if (a_leaves) a_state_r <= WATCH_LEFT;
      if (pick_b) b_state_r <= WATCH_PENDING;
      else if (b_leaves) b_state_r <= WATCH_LEFT;
`ifndef FORMAL
      // Watch the next pair once both have left
      if (a_state_r == WATCH_LEFT && (b_state_r == WATCH_LEFT || b_leaves)) begin
        a_state_r <= WATCH_IDLE;
        b_state_r <= WATCH_IDLE;
      end
`endif
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_a) a_tag_r <= i_key_tag;
    if (pick_b) b_tag_r <= i_key_tag;
    if (pick_a) a_ahead_r <= ahead_now;
    else if (i_res_leave && a_ahead_r != '0) a_ahead_r <= a_ahead_r - 1'b1;
    if (pick_b) b_ahead_r <= ahead_now;
    else if (i_res_leave && b_ahead_r != '0) b_ahead_r <= b_ahead_r - 1'b1;
  end

  // Lookups in flight per generation, from the stamp to the result port
  logic [COUNT_W-1:0] stamped_r[2];
  logic [COUNT_W-1:0] in_flight[2];

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      in_flight[g] = stamped_r[g] + COUNT_W'(i_stamp_valid && i_stamp_gen == 1'(g));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamped_r <= '{default: '0};
    end else begin
      for (int g = 0; g < 2; g++) begin
        stamped_r[g] <= in_flight[g] - COUNT_W'(i_res_leave && i_res_gen == 1'(g));
      end
    end
  end

  // Properties
  logic a_ok;
  logic b_ok;
  logic a_kept;
  logic b_kept;

  // A watched result leaves while watched, with nothing left ahead of it, and
  // no other result leaves in its place
  assign a_ok = (!a_leaves || (a_state_r == WATCH_PENDING && a_ahead_r == '0)) &&
      !(i_res_leave && a_state_r == WATCH_PENDING && !a_leaves && a_ahead_r == '0);
  assign b_ok = (!b_leaves || (b_state_r == WATCH_PENDING && b_ahead_r == '0)) &&
      !(i_res_leave && b_state_r == WATCH_PENDING && !b_leaves && b_ahead_r == '0);

  // A watched key still owed is counted in the results owed
  assign a_kept = a_state_r != WATCH_PENDING || a_ahead_r < outstanding_r;
  assign b_kept = b_state_r != WATCH_PENDING || b_ahead_r < outstanding_r;

`ifdef FORMAL
  // The proofs watch a constant tag, so a result carrying it before its key
  // or after it has left is a second result for one key
  logic a_alone;
  logic b_alone;

  assign a_alone = !i_res_leave || i_res_tag != i_tag_a || a_state_r == WATCH_PENDING;
  assign b_alone = !i_res_leave || i_res_tag != i_tag_b || b_state_r == WATCH_PENDING;

  f_no_phantom :
  assert property (@(posedge i_clk) !i_rst_n || !i_res_leave || outstanding_r != '0);

  f_first_once :
  assert property (@(posedge i_clk) !i_rst_n || (a_ok && a_kept && a_alone));

  f_second_once :
  assert property (@(posedge i_clk) !i_rst_n || (b_ok && b_kept && b_alone));

  f_key_order :
  assert property (@(posedge i_clk) !i_rst_n || !b_leaves || a_state_r == WATCH_LEFT);

  f_gen0_write :
  assert property (@(posedge i_clk) !i_rst_n || !i_gen_write[0] || in_flight[0] == '0);

  f_gen1_write :
  assert property (@(posedge i_clk) !i_rst_n || !i_gen_write[1] || in_flight[1] == '0);
`else
  a_no_phantom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_leave |-> outstanding_r != '0);

  a_first_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_leaves |-> a_state_r == WATCH_PENDING && a_ahead_r == '0);

  a_first_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_leave && a_state_r == WATCH_PENDING && a_ahead_r == '0 |-> a_leaves);

  a_first_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_kept);

  a_second_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_leaves |-> b_state_r == WATCH_PENDING && b_ahead_r == '0);

  a_second_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_leave && b_state_r == WATCH_PENDING && b_ahead_r == '0 |-> b_leaves);

  a_second_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_kept);

  a_key_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_leaves |-> a_state_r == WATCH_LEFT);

  a_gen0_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gen_write[0] |-> in_flight[0] == '0);

  a_gen1_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gen_write[1] |-> in_flight[1] == '0);

  // Reach counts for the log: watched pairs, and writes of one generation
  // while lookups of the other are in flight
  int unsigned pairs_left = 0;
  int unsigned writes_seen[2] = '{0, 0};

  always @(posedge i_clk) begin
    if (i_rst_n && b_leaves) pairs_left++;
    for (int g = 0; g < 2; g++) begin
      if (i_rst_n && i_gen_write[g] && in_flight[1-g] != '0) writes_seen[g]++;
    end
  end

  final begin
    $display("top_check: %0d pairs left, writes beside lookups %0d (gen 0) %0d (gen 1)",
             pairs_left, writes_seen[0], writes_seen[1]);
  end
`endif

endmodule
