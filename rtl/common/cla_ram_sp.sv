// Single-port RAM: flops up to FLOP_BITS_MAX bits, fakeram7 macros above
//
// A read returns its word on the next cycle, and o_rdata holds it until the
// next read. Large arrays are tiled from one macro type, picked at elaboration
// for the fewest unused bits and then the fewest macros. The row of the last
// read selects the read data.
//
// With WRITE_ADDR set, the flop form decodes a write from i_waddr, so a late
// read address stays off the enables of its words. The macros have one
// address, so i_addr must carry the write address too. The flop form
// registers the read address and selects the word after the edge, as a macro
// does, so a later write to the word last read shows on o_rdata. A macro
// output keeps the old word. READ_ONE_HOT keeps that address one-hot, which
// moves the decode ahead of the register. ROW_GATES gives every macro row its
// own address and write enable, masked by the row's decode, for an array whose
// address arrives late.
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

  localparam int unsigned FLOP_BITS_MAX = 4096;

  // Macros the wrapper may use, all 1-port without a write mask. The 64-word
  // fakeram7 macros are left out because a deep array tiled from them needs a
  // read select of up to 128 inputs ahead of the syndrome tree.
  localparam int unsigned MACROS = 5;
  localparam int unsigned MACRO_2048X39 = 0;
  localparam int unsigned MACRO_256X256 = 1;
  localparam int unsigned MACRO_256X34 = 2;
  localparam int unsigned MACRO_256X32 = 3;
  localparam int unsigned MACRO_128X64 = 4;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{2048, 256, 256, 256, 128};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{39, 256, 34, 32, 64};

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

  localparam bit FLOPS = WIDTH * DEPTH <= FLOP_BITS_MAX;

  if (WIDTH < 1 || DEPTH < 1) begin : g_bad_size
    $error("cla_ram_sp needs WIDTH and DEPTH of at least 1");
  end

  logic [ADDR_W-1:0] write_addr;

  if (WRITE_ADDR) begin : g_write_addr
    assign write_addr = i_waddr;
  end else begin : g_shared_addr
    assign write_addr = i_addr;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_waddr;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_waddr = ^i_waddr;
  end

  if (FLOPS) begin : g_flops
    logic [ WIDTH-1:0] mem        [DEPTH];
    logic              write_r;
    logic [ADDR_W-1:0] write_addr_r;
    logic [ WIDTH-1:0] write_data_r;

    // A write lands one cycle after its request, so a late write enable
    // drives one register and not the enable of every word. A read in the
    // next cycle still finds the new word, because the word is selected after
    // the edge that lands it.
    always_ff @(posedge i_clk) begin
      write_r      <= i_cs && i_we;
      write_addr_r <= write_addr;
      write_data_r <= i_wdata;
      if (write_r) mem[write_addr_r] <= write_data_r;
    end

    // An address past DEPTH reads zero, so the netlist has a defined value
    if (READ_ONE_HOT) begin : g_hot
      logic [DEPTH-1:0] read_hot_r;

      // A decoded address line drove some 35 select gates and took over a
      // third of the read cycle with ideal clocks
      always_ff @(posedge i_clk) begin
        if (i_cs && !i_we) begin
          for (int a = 0; a < DEPTH; a++) read_hot_r[a] <= i_addr == ADDR_W'(a);
        end
      end

      always_comb begin
        o_rdata = '0;
        for (int a = 0; a < DEPTH; a++) o_rdata = o_rdata | ({WIDTH{read_hot_r[a]}} & mem[a]);
      end
    end else begin : g_binary
      logic [ADDR_W-1:0] read_addr_r;

      always_ff @(posedge i_clk) begin
        if (i_cs && !i_we) read_addr_r <= i_addr;
      end

      assign o_rdata = 32'(read_addr_r) < DEPTH ? mem[read_addr_r] : '0;
    end

  end else begin : g_macros
    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned MACRO_D = MACRO_DEPTH[MACRO];
    localparam int unsigned MACRO_W = MACRO_WIDTH[MACRO];
    localparam int unsigned MACRO_AW = $clog2(MACRO_D);
    localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int unsigned PAD_W = COLS * MACRO_W;

    logic [MACRO_AW-1:0] macro_addr;
    logic [   PAD_W-1:0] wdata;
    logic [    ROWS-1:0] row_cs;
    logic [MACRO_AW-1:0] row_addr   [ROWS];
    logic [    ROWS-1:0] row_we;
    // Columns past WIDTH are written with zeros and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PAD_W-1:0] row_rdata  [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */
`ifndef SYNTHESIS
    // Read only by the check at the end, through a hierarchical name
    /* verilator lint_off UNUSEDSIGNAL */
    logic row_pins_match;
    /* verilator lint_on UNUSEDSIGNAL */
`endif

    // Zero-padded address and data
    if (ADDR_W >= MACRO_AW) begin : g_addr
      assign macro_addr = i_addr[MACRO_AW-1:0];
    end else begin : g_addr_pad
      assign macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, i_addr};
    end

    always_comb begin
      wdata = '0;
      wdata[WIDTH-1:0] = i_wdata;
    end

    // Row decode and read select
    if (ROWS == 1) begin : g_one_row
      assign row_cs      = i_cs;
      assign row_addr[0] = macro_addr;
      assign row_we      = i_we;
      assign o_rdata     = row_rdata[0][WIDTH-1:0];
    end else begin : g_rows
      localparam int unsigned ROW_W = ADDR_W - MACRO_AW;

      logic [ROW_W-1:0] row;
      logic [ ROWS-1:0] row_hot;
      logic [ ROWS-1:0] read_row_r;

      assign row = i_addr[ADDR_W-1:MACRO_AW];

      for (genvar r = 0; r < ROWS; r++) begin : g_cs
        assign row_hot[r] = row == ROW_W'(r);
        assign row_cs[r]  = i_cs && row_hot[r];
      end

      // One shared address and write enable reached all ROWS * COLS macros,
      // some 50 pins on one small gate in the bucket stages. A masked copy per
      // row differs from its neighbours, so synthesis keeps them apart. A
      // macro ignores both pins while its chip select is low.
      for (genvar r = 0; r < ROWS; r++) begin : g_row_pins
        if (ROW_GATES) begin : g_gated
          assign row_addr[r] = macro_addr & {MACRO_AW{row_hot[r]}};
          assign row_we[r]   = i_we && row_hot[r];
        end else begin : g_shared
          assign row_addr[r] = macro_addr;
          assign row_we[r]   = i_we;
        end
      end

      // The read row is kept one-hot, as the chip selects decode it anyway.
      // A binary row put its decode and a select line of some 250 loads
      // ahead of the syndrome tree.
      always_ff @(posedge i_clk) begin
        if (i_cs && !i_we) read_row_r <= row_hot;
      end

      always_comb begin
        o_rdata = '0;
        for (int r = 0; r < ROWS; r++) begin
          o_rdata = o_rdata | ({WIDTH{read_row_r[r]}} & row_rdata[r][WIDTH-1:0]);
        end
      end
    end

`ifndef SYNTHESIS
    // Every row whose chip select is up sees the shared address and write
    // enable, for the check at the end
    always_comb begin
      row_pins_match = 1'b1;
      for (int r = 0; r < ROWS; r++) begin
        if (row_cs[r] && (row_addr[r] != macro_addr || row_we[r] != i_we)) row_pins_match = 1'b0;
      end
    end
`endif

    // Macro tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == MACRO_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_cs[r]),
              .we_in  (row_we[r]),
              .addr_in(row_addr[r]),
              .wd_in  (wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO == MACRO_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_cs[r]),
              .we_in  (row_we[r]),
              .addr_in(row_addr[r]),
              .wd_in  (wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO == MACRO_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (row_cs[r]),
              .we_in  (row_we[r]),
              .addr_in(row_addr[r]),
              .wd_in  (wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO == MACRO_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_cs[r]),
              .we_in  (row_we[r]),
              .addr_in(row_addr[r]),
              .wd_in  (wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO == MACRO_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_cs[r]),
              .we_in  (row_we[r]),
              .addr_in(row_addr[r]),
              .wd_in  (wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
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

  a_addr_range :
  assert property (@(posedge i_clk) checking && i_cs |-> 32'(i_addr) < DEPTH);

  a_write_addr :
  assert property (@(posedge i_clk) checking && i_cs && i_we |-> write_addr == i_addr);

  if (FLOPS) begin : g_flops_hold
    logic rewrite;

    if (READ_ONE_HOT) begin : g_hot
      assign rewrite = g_flops.write_r && g_flops.g_hot.read_hot_r[g_flops.write_addr_r];
    end else begin : g_binary
      assign rewrite = g_flops.write_r && g_flops.write_addr_r == g_flops.g_binary.read_addr_r;
    end

    a_read_hold :
    assert property (@(posedge i_clk) checking && !(i_cs && !i_we) && !rewrite |=> $stable(o_rdata));
  end else begin : g_macros_hold
    a_read_hold :
    assert property (@(posedge i_clk) checking && !(i_cs && !i_we) |=> $stable(o_rdata));

    // A selected row must see the address and write enable of the port
    if (ROW_GATES) begin : g_row_gates
      a_row_pins :
      assert property (@(posedge i_clk) checking |-> g_macros.row_pins_match);
    end
  end
`endif

endmodule
