// Formal stand-in for cla_ram_1r1w: flops at every size
//
// The macro models of the wrapper are written for the simulator only. This
// keeps the same timing: a read returns its word on the next cycle and holds
// it until the next read, and a read of the address being written returns the
// old word.
module cla_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) mem[i_waddr] <= i_wdata;
    if (i_re) rdata_r <= 32'(i_raddr) < DEPTH ? mem[i_raddr] : '0;
  end

  assign o_rdata = rdata_r;

endmodule
