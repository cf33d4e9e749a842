// Simulation model of the fakeregfile_64x64 macro: 64 words of 64 bits, one
// read port and one write port with a bit mask
//
// A read of the word being written in the same cycle returns the old word.
// rdata_out changes only on a read. The array and rdata_out start random, and
// an unknown enable, address or mask while enabled loses the whole array.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[64];

  initial begin
    rdata_out = {$urandom, $urandom};
    for (int a = 0; a < 64; a++) mem[a] = {$urandom, $urandom};
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) rdata_out <= mem[raddr_in];
    else if (ren_in !== 1'b0) rdata_out <= 'x;
  end

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown({waddr_in, wmask_in})) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int a = 0; a < 64; a++) mem[a] <= 'x;
    end
  end

endmodule
