// Synchronous FIFO with valid/ready on both sides and a first-word-fall-through
// output
//
// The words sit in a 1R1W RAM behind a two-word head buffer, so the output
// comes straight from flops. A push goes directly into the head buffer when
// the RAM holds nothing older and the buffer has room, which makes a word
// visible the cycle after it was pushed into an empty FIFO. Otherwise it is
// written to the RAM, which is read ahead whenever the buffer will have room
// for the word one cycle later. That keeps one push and one pop every cycle
// without a bubble. o_in_ready comes from a register, so it rises one cycle
// after reset ends.
module cla_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_in_valid,
    output logic               o_in_ready,
    input  logic [  WIDTH-1:0] i_in_data,
    output logic               o_out_valid,
    input  logic               i_out_ready,
    output logic [  WIDTH-1:0] o_out_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned HEAD_WORDS = 2;

  logic               push;
  logic               pop;
  logic               in_ready_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] ram_count_nxt;
  logic [ ADDR_W-1:0] write_ptr_r;
  logic [ ADDR_W-1:0] read_ptr_r;
  logic               ram_write;
  logic               ram_read;
  logic               read_pending_r;
  logic [  WIDTH-1:0] ram_rdata;

  logic [        1:0] head_count_r;
  logic [        1:0] head_count_nxt;
  logic [        1:0] head_base;
  logic [        1:0] head_fill;
  logic               head_room;
  logic               bypass;
  logic [  WIDTH-1:0] head_r         [HEAD_WORDS];
  logic [  WIDTH-1:0] head_nxt       [HEAD_WORDS];

  // Handshakes
  assign push = i_in_valid && in_ready_r;
  assign pop = o_out_valid && i_out_ready;

  // Head buffer occupancy after this cycle's pop and RAM word
  assign head_base = head_count_r - {1'b0, pop};
  assign head_fill = head_base + {1'b0, read_pending_r};
  assign head_room = head_fill < 2'(HEAD_WORDS);

  // Route of the pushed word and the read-ahead
  assign bypass = push && ram_count_r == '0 && head_room;
  assign ram_write = push && !bypass;
  assign ram_read = ram_count_r != '0 && head_room;

  // Head buffer, the RAM word ahead of the bypassed push
  always_comb begin
    head_nxt = head_r;
    if (pop) head_nxt[0] = head_r[1];
    for (int k = 0; k < HEAD_WORDS; k++) begin
      if (read_pending_r && head_base == 2'(k)) head_nxt[k] = ram_rdata;
      if (bypass && head_fill == 2'(k)) head_nxt[k] = i_in_data;
    end
  end

  assign head_count_nxt = head_fill + {1'b0, bypass};

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  // Storage
  cla_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_write),
      .i_waddr(write_ptr_r),
      .i_wdata(i_in_data),
      .i_re   (ram_read),
      .i_raddr(read_ptr_r),
      .o_rdata(ram_rdata)
  );

  // Counts and pointers
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) count_nxt = count_r + 1'b1;
    if (pop && !push) count_nxt = count_r - 1'b1;

    ram_count_nxt = ram_count_r;
    if (ram_write && !ram_read) ram_count_nxt = ram_count_r + 1'b1;
    if (ram_read && !ram_write) ram_count_nxt = ram_count_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_ready_r     <= 1'b0;
      count_r        <= '0;
      ram_count_r    <= '0;
      write_ptr_r    <= '0;
      read_ptr_r     <= '0;
      read_pending_r <= 1'b0;
      head_count_r   <= '0;
    end else begin
      in_ready_r     <= count_nxt != COUNT_W'(DEPTH);
      count_r        <= count_nxt;
      ram_count_r    <= ram_count_nxt;
      read_pending_r <= ram_read;
      head_count_r   <= head_count_nxt;
      if (ram_write) begin
        write_ptr_r <= write_ptr_r == ADDR_W'(DEPTH - 1) ? '0 : write_ptr_r + 1'b1;
      end
      if (ram_read) begin
        read_ptr_r <= read_ptr_r == ADDR_W'(DEPTH - 1) ? '0 : read_ptr_r + 1'b1;
      end
    end
  end

  assign o_in_ready  = in_ready_r;
  assign o_out_valid = head_count_r != '0;
  assign o_out_data  = head_r[0];
  assign o_count     = count_r;

  // Assertions
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> 32'(count_r) < DEPTH);

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  // o_in_ready follows the count from one cycle after reset
  logic out_of_reset;
  logic ready_expected;

  always @(posedge i_clk) out_of_reset <= i_rst_n;

  assign ready_expected = 32'(count_r) < DEPTH;

  a_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_of_reset |-> o_in_ready == ready_expected);

  // Words are counted once, in the RAM, in flight or in the head buffer
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) == 32'(ram_count_r) + 32'(read_pending_r) + 32'(head_count_r));

  a_head_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(head_count_r) <= HEAD_WORDS);

  // No bubble: the output is valid whenever the FIFO holds a word
  a_no_bubble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_valid == (count_r != '0));

  a_empty_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && count_r == '0 |=> o_out_valid);

  // Data out in order
  logic [WIDTH-1:0] expected_q[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_q.delete();
    end else begin
      if (pop) begin
        a_order : assert (expected_q.size() != 0 && o_out_data === expected_q[0]);
        if (expected_q.size() != 0) void'(expected_q.pop_front());
      end
      if (push) expected_q.push_back(i_in_data);
    end
  end
`endif

endmodule
