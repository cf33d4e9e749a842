// Record compare of cla_ovf against the plain order of {prio, rule_id}
module cla_ovf_order_fv
  import cla_pkg::*;
(
    // Clocks the simulation form only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                    i_clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    i_first_hit,
    input logic [      PRIO_W-1:0] i_first_prio,
    input logic [   RULE_ID_W-1:0] i_first_rule_id,
    input logic [ACTION_IDX_W-1:0] i_first_action,
    input logic                    i_second_hit,
    input logic [      PRIO_W-1:0] i_second_prio,
    input logic [   RULE_ID_W-1:0] i_second_rule_id,
    input logic [ACTION_IDX_W-1:0] i_second_action
);

  localparam int unsigned CANDIDATE_W = 1 + PRIO_W + RULE_ID_W + ACTION_IDX_W;

  // The bank is here only for its compare functions, which we call through
  // the instance so that the proof runs the RTL's own text. Nothing reads its
  // outputs, so synthesis removes the rest of it.
  cla_ovf #(
      .NUM_TREES    (1),
      .NODE_STAGES  (4),
      .BUCKET_STAGES(2),
      .OVF_ENTRIES  (2)
  ) u_ovf (
      .i_clk       (1'b0),
      .i_rst_n     (1'b0),
      .i_valid     (1'b0),
      .i_gen       (1'b0),
      .i_key       ('0),
      .o_best      (),
      .i_acc_valid (1'b0),
      .i_acc_op    ('0),
      .o_acc_ready (),
      .i_acc_cancel(1'b0),
      .o_ret_valid (),
      .o_ret       (),
      .o_clear_done()
  );

  logic [CANDIDATE_W-1:0] first;
  logic [CANDIDATE_W-1:0] second;
  logic [CANDIDATE_W-1:0] best;
  logic [CANDIDATE_W-1:0] best_plain;
  logic                   first_wins;
  logic                   first_wins_plain;

  assign first = {i_first_hit, i_first_prio, i_first_rule_id, i_first_action};
  assign second = {i_second_hit, i_second_prio, i_second_rule_id, i_second_action};

  // The compare as it was before the timing change: the lowest
  // {!hit, prio, rule_id}, the first on a tie
  assign first_wins_plain = {!i_first_hit, i_first_prio, i_first_rule_id} <=
      {!i_second_hit, i_second_prio, i_second_rule_id};
  assign best_plain = first_wins_plain ? first : second;

  assign first_wins = u_ovf.first_wins(
      i_first_hit, {i_first_prio, i_first_rule_id}, i_second_hit, {i_second_prio, i_second_rule_id}
  );
  assign best = CANDIDATE_W'(u_ovf.best_of_2(first, second));

`ifdef FORMAL
  always_comb begin
    f_first_wins : assert (first_wins == first_wins_plain);
    f_best : assert (best == best_plain);
  end
`else
  // Sampled on the clock, because the immediate form would also see the
  // inputs half changed within a time step
  a_first_wins :
  assert property (@(posedge i_clk) first_wins == first_wins_plain);

  a_best :
  assert property (@(posedge i_clk) best == best_plain);
`endif

endmodule
