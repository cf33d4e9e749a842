// Tapped delay line; tap d is the input delayed by d cycles
module cla_delay #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 1
) (
    // Unused when DEPTH is 0, where the line is a wire
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             i_clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_taps[DEPTH+1]
);

  assign o_taps[0] = i_data;

  for (genvar d = 1; d <= DEPTH; d++) begin : g_stage
    logic [WIDTH-1:0] data_r;

    always_ff @(posedge i_clk) begin
      data_r <= o_taps[d-1];
    end

    assign o_taps[d] = data_r;
  end

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH > 0) begin : g_check
    // Count cycles so the check starts once the line has filled
    int unsigned cycles;

    initial cycles = 0;

    always @(posedge i_clk) begin
      if (cycles < DEPTH) cycles <= cycles + 1;
    end

    // The check delays only the parity of the word. $past of the whole word
    // kept a second copy of every tap, which doubled the line in the
    // simulator's model.
    /* verilator lint_off TICKCOUNT */
    a_last_tap :
    assert property (@(posedge i_clk) cycles >= DEPTH |-> (^o_taps[DEPTH]) === $past(^i_data, DEPTH));
    /* verilator lint_on TICKCOUNT */
  end
`endif

endmodule
