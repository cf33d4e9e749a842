// Formal stand-in for cla_ram_sp: a few words with macro read timing and single-bit upsets
//
// A read loads o_rdata at the edge of its request and o_rdata holds until the
// next read, even when the word just read is written, as a fakeram macro does.
// Writes take i_addr, as the macros do. A free upset may flip one bit of one
// word in any cycle. A word takes a second upset only after a write, so it
// never holds more than one flipped bit and SECDED can always correct it.
// Under FORMAL the upset wires are left undriven, and the script must cut
// them free before its first opt pass, or the constant folds them away:
//   cutpoint w:*upset_request w:*upset_addr w:*upset_bit
// In simulation a random process drives them, at +UPSET_RATE upsets per
// thousand cycles (10 by default).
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

  localparam int unsigned BIT_W = WIDTH > 1 ? $clog2(WIDTH) : 1;

  logic [ DEPTH-1:0] upset_held;
  logic [ WIDTH-1:0] rdata_r;

  // Free upset request
  logic              upset_request;
  logic [ADDR_W-1:0] upset_addr;
  logic [ BIT_W-1:0] upset_bit;

  logic              write;
  logic              read;
  logic              upset;
  logic [ WIDTH-1:0] upset_mask;

  assign write = i_cs && i_we;
  assign read = i_cs && !i_we;

  // A write in the same cycle wins over an upset of its word
  assign upset = upset_request && 32'(upset_addr) < DEPTH && 32'(upset_bit) < WIDTH &&
      !upset_held[upset_addr] && !(write && i_addr == upset_addr);
  assign upset_mask = WIDTH'(1) << upset_bit;

  // The provers get packed words and a loop over them, so that none of them
  // maps a memory. The simulator gets an array, which it indexes directly.
`ifdef FORMAL
  logic [DEPTH-1:0][WIDTH-1:0] mem;

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < DEPTH; w++) begin
      if (write && i_addr == ADDR_W'(w)) begin
        mem[w] <= i_wdata;
        upset_held[w] <= 1'b0;
      end else if (upset && upset_addr == ADDR_W'(w)) begin
        mem[w] <= mem[w] ^ upset_mask;
        upset_held[w] <= 1'b1;
      end
    end
  end

  // The word read is the one stored before this edge
  always_ff @(posedge i_clk) begin
    if (read) begin
      rdata_r <= '0;
      for (int w = 0; w < DEPTH; w++) begin
        if (i_addr == ADDR_W'(w)) rdata_r <= mem[w];
      end
    end
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (write && 32'(i_addr) < DEPTH) begin
      mem[i_addr] <= i_wdata;
      upset_held[i_addr] <= 1'b0;
    end
    if (upset) begin
      mem[upset_addr] <= mem[upset_addr] ^ upset_mask;
      upset_held[upset_addr] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) rdata_r <= 32'(i_addr) < DEPTH ? mem[i_addr] : '0;
  end
`endif

  assign o_rdata = rdata_r;

`ifndef FORMAL
  int unsigned upset_rate;

  initial begin
    if (!$value$plusargs("UPSET_RATE=%d", upset_rate)) upset_rate = 10;
  end

  always_ff @(posedge i_clk) begin
    upset_request <= $urandom_range(999) < upset_rate;
    upset_addr    <= ADDR_W'($urandom_range(DEPTH - 1));
    upset_bit     <= BIT_W'($urandom_range(WIDTH - 1));
  end
`endif

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_options;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_options = ^i_waddr || WRITE_ADDR || READ_ONE_HOT || ROW_GATES;

endmodule
