// Formal stand-in for cla_ram_sp: read data is free in every cycle
//
// The proofs at the top level take it in place of the RAM wrapper, so a
// lookup or an access may see any word. The script turns the undriven read
// word into a free input. The write pins stay as in the wrapper, and the
// harness watches them by hierarchical name.
module cla_ram_sp #(
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned DEPTH        = 256,
    parameter  bit          WRITE_ADDR   = 1'b0,
    parameter  bit          READ_ONE_HOT = 1'b0,
    parameter  bit          ROW_GATES    = 1'b0,
    localparam int unsigned ADDR_W       = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_cs,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ADDR_W-1:0] i_waddr = '0,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] read_free;

  assign o_rdata = read_free;

endmodule
