// Simulation model of the fakeram7_2048x39 macro: 2048 words of 39 bits, one port
//
// rd_out changes only on a read and holds through writes and idle cycles. The
// array and rd_out start random. An unknown enable, or an unknown write enable
// or address while enabled, loses the whole array.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem[2048];

  initial begin
    rd_out = 39'({$urandom, $urandom});
    for (int a = 0; a < 2048; a++) mem[a] = 39'({$urandom, $urandom});
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1 && !$isunknown({we_in, addr_in})) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
      for (int a = 0; a < 2048; a++) mem[a] <= 'x;
    end
  end

endmodule
