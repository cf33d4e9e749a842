// Simulation model of the fakeram7_128x64 macro: 128 words of 64 bits, one port
//
// rd_out changes only on a read and holds through writes and idle cycles. The
// array and rd_out start random. An unknown enable, or an unknown write enable
// or address while enabled, loses the whole array.
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[128];

  initial begin
    rd_out = {$urandom, $urandom};
    for (int a = 0; a < 128; a++) mem[a] = {$urandom, $urandom};
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1 && !$isunknown({we_in, addr_in})) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
      for (int a = 0; a < 128; a++) mem[a] <= 'x;
    end
  end

endmodule
