// Saturating 32-bit event count of the register block
//
// The count adds up to three events a cycle and sticks at all ones. Only the
// low LOW_W bits add in the cycle, and the bits above flip by the carry out of
// them through a mask that is registered from the count of the cycle before.
// After a carry the low bits need at least four cycles to carry again, so the
// upper bits never change in the cycle before a carry and the mask is current.
module cla_csr_count #(
    parameter int unsigned ADD_W   = 2,
    parameter int unsigned COUNT_W = 32
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic [  ADD_W-1:0] i_add,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned LOW_W = 4;
  localparam int unsigned HIGH_W = COUNT_W - LOW_W;

  if (ADD_W < 1 || 2 * ((1 << ADD_W) - 1) >= (1 << LOW_W) ||
      COUNT_W <= LOW_W + 1) begin : g_bad_size
    $error("cla_csr_count: ADD_W or COUNT_W out of range");
  end

  logic [COUNT_W-1:0] count_r;
  logic [ HIGH_W-1:0] step_r;
  logic               full_r;
  logic [    LOW_W:0] low_sum;
  logic               carry;
  logic               saturate;
  logic [ HIGH_W-1:0] high_ones;

  // Upper bits that a carry would flip
  always_comb begin
    high_ones = {count_r[COUNT_W-2:LOW_W], 1'b1};
    for (int span = 1; span < HIGH_W; span *= 2) begin
      for (int i = HIGH_W - 1; i >= span; i--) high_ones[i] = high_ones[i] && high_ones[i-span];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
      full_r <= 1'b0;
    end else begin
      full_r <= &count_r[COUNT_W-1:LOW_W];
      step_r <= &count_r[COUNT_W-1:LOW_W] ? '0 : high_ones;
    end
  end

  // Low add and carry
  assign low_sum  = (LOW_W + 1)'(count_r[LOW_W-1:0]) + (LOW_W + 1)'(i_add);
  assign carry    = low_sum[LOW_W];
  assign saturate = carry && full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_clear) begin
      count_r <= COUNT_W'(i_add);
    end else begin
      count_r[LOW_W-1:0] <= saturate ? '1 : low_sum[LOW_W-1:0];
      count_r[COUNT_W-1:LOW_W] <= count_r[COUNT_W-1:LOW_W] ^ ({HIGH_W{carry}} & step_r);
    end
  end

  assign o_count = count_r;

  // Assertions
`ifndef SYNTHESIS
  logic [HIGH_W-1:0] step_now;

  always_comb begin
    step_now = '0;
    for (int i = 0; i < HIGH_W; i++) begin
      step_now[i] = &(count_r[COUNT_W-1:LOW_W] | ~HIGH_W'((1 << i) - 1));
    end
    if (&count_r[COUNT_W-1:LOW_W]) step_now = '0;
  end

  a_flags_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      carry |-> step_r == step_now && full_r == &count_r[COUNT_W-1:LOW_W]);

  a_saturated_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && &count_r && !i_clear |=> &count_r);
`endif

endmodule
