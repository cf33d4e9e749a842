// RAM with one read and one write port: flops up to FLOP_BITS_MAX bits,
// fakeregfile macros above
//
// A read returns its word on the next cycle, and o_rdata holds it until the
// next read. A read of the address written in the same cycle returns the old
// word, in flops and in the macros alike. Large arrays are tiled from one
// macro type, picked at elaboration for the fewest unused bits and then the
// fewest macros.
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

  localparam int unsigned FLOP_BITS_MAX = 4096;

  // Macros the wrapper may use
  localparam int unsigned MACROS = 3;
  localparam int unsigned MACRO_128X64 = 0;
  localparam int unsigned MACRO_64X64 = 1;
  localparam int unsigned MACRO_32X46 = 2;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{64, 64, 46};

  function automatic int unsigned tile_count(input int unsigned depth, input int unsigned width);
    return ((WIDTH + width - 1) / width) * ((DEPTH + depth - 1) / depth);
  endfunction

  function automatic int unsigned pick_macro();
    longint unsigned waste;
    longint unsigned best_waste;
    int unsigned count;
    int unsigned best_count;
    int unsigned best;
    best = 0;
    best_waste = 0;
    best_count = 0;
    for (int unsigned m = 0; m < MACROS; m++) begin
      count = tile_count(MACRO_DEPTH[m], MACRO_WIDTH[m]);
      waste = longint'(count) * MACRO_DEPTH[m] * MACRO_WIDTH[m] - longint'(WIDTH) * DEPTH;
      if (m == 0 || waste < best_waste || (waste == best_waste && count < best_count)) begin
        best = m;
        best_waste = waste;
        best_count = count;
      end
    end
    return best;
  endfunction

  if (WIDTH < 1 || DEPTH < 1) begin : g_bad_size
    $error("cla_ram_1r1w needs WIDTH and DEPTH of at least 1");
  end

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // An address past DEPTH reads zero, so the netlist has a defined value
    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= i_wdata;
      if (i_re) rdata_r <= 32'(i_raddr) < DEPTH ? mem[i_raddr] : '0;
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned MACRO_D = MACRO_DEPTH[MACRO];
    localparam int unsigned MACRO_W = MACRO_WIDTH[MACRO];
    localparam int unsigned MACRO_AW = $clog2(MACRO_D);
    localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int unsigned PAD_W = COLS * MACRO_W;
    localparam int unsigned ROW_SLOTS = ROWS == 1 ? 1 : 1 << (ADDR_W - MACRO_AW);

    logic [MACRO_AW-1:0] macro_waddr;
    logic [MACRO_AW-1:0] macro_raddr;
    logic [   PAD_W-1:0] wdata;
    logic [    ROWS-1:0] row_we;
    logic [    ROWS-1:0] row_re;
    // Columns past WIDTH are written with zeros and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PAD_W-1:0] row_rdata   [ROW_SLOTS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Zero-padded address and data
    if (ADDR_W >= MACRO_AW) begin : g_addr
      assign macro_waddr = i_waddr[MACRO_AW-1:0];
      assign macro_raddr = i_raddr[MACRO_AW-1:0];
    end else begin : g_addr_pad
      assign macro_waddr = {{(MACRO_AW - ADDR_W) {1'b0}}, i_waddr};
      assign macro_raddr = {{(MACRO_AW - ADDR_W) {1'b0}}, i_raddr};
    end

    always_comb begin
      wdata = '0;
      wdata[WIDTH-1:0] = i_wdata;
    end

    // Row decode and read select
    if (ROWS == 1) begin : g_one_row
      assign row_we  = i_we;
      assign row_re  = i_re;
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end else begin : g_rows
      localparam int unsigned ROW_W = ADDR_W - MACRO_AW;

      logic [ROW_W-1:0] write_row;
      logic [ROW_W-1:0] read_row;
      logic [ROW_W-1:0] read_row_r;

      assign write_row = i_waddr[ADDR_W-1:MACRO_AW];
      assign read_row  = i_raddr[ADDR_W-1:MACRO_AW];

      for (genvar r = 0; r < ROWS; r++) begin : g_enable
        assign row_we[r] = i_we && (write_row == ROW_W'(r));
        assign row_re[r] = i_re && (read_row == ROW_W'(r));
      end

      always_ff @(posedge i_clk) begin
        if (i_re) read_row_r <= read_row;
      end

      assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];
    end

    // Rows past the last one read as zero, to give the select a value for
    // every address
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_empty_row
      assign row_rdata[r] = '0;
    end

    // Macro tiles, written whole
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_re[r]),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W]),
              .wclk     (i_clk),
              .wen_in   (row_we[r]),
              .waddr_in (macro_waddr),
              .wdata_in (wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else if (MACRO == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_re[r]),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W]),
              .wclk     (i_clk),
              .wen_in   (row_we[r]),
              .waddr_in (macro_waddr),
              .wdata_in (wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else if (MACRO == MACRO_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_re[r]),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W]),
              .wclk     (i_clk),
              .wen_in   (row_we[r]),
              .waddr_in (macro_waddr),
              .wdata_in (wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The owner's control state is random until its first reset edge, so the
  // checks start at the second clock edge.
  bit checking;

  initial checking = 1'b0;

  always @(posedge i_clk) checking <= 1'b1;

  a_waddr_range :
  assert property (@(posedge i_clk) checking && i_we |-> 32'(i_waddr) < DEPTH);

  a_raddr_range :
  assert property (@(posedge i_clk) checking && i_re |-> 32'(i_raddr) < DEPTH);

  a_read_hold :
  assert property (@(posedge i_clk) checking && !i_re |=> $stable(o_rdata));
`endif

endmodule
