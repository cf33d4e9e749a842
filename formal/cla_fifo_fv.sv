// Order of cla_fifo, following one word chosen at its push
module cla_fifo_fv #(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_in_valid,
    input logic i_in_data,
    input logic i_out_ready,
    input logic i_watch
);

  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && i_rst_n;

  logic               in_ready;
  logic               out_valid;
  logic               out_data;
  logic [COUNT_W-1:0] count;

  cla_fifo #(
      .WIDTH(1),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_in_valid (i_in_valid),
      .o_in_ready (in_ready),
      .i_in_data  (i_in_data),
      .o_out_valid(out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data (out_data),
      .o_count    (count)
  );

  // Words held, counted from the handshakes
  logic       push;
  logic       pop;
  logic [7:0] held_r;
  logic       was_reset_r;

  assign push = i_in_valid && in_ready;
  assign pop  = out_valid && i_out_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) held_r <= '0;
    else held_r <= held_r + 8'(push) - 8'(pop);
  end

  always_ff @(posedge i_clk) was_reset_r <= !rst_n;

  // The watched word and the words still ahead of it
  logic       watched_r;
  logic       watched_data_r;
  logic [7:0] ahead_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watched_r <= 1'b0;
    end else if (watched_r) begin
      if (pop && ahead_r == '0) watched_r <= 1'b0;
      else if (pop) ahead_r <= ahead_r - 1'b1;
    end else if (push && i_watch) begin
      watched_r      <= 1'b1;
      watched_data_r <= i_in_data;
      ahead_r        <= held_r - 8'(pop);
    end
  end

`ifdef FORMAL
  // Words leave in push order, each once
  f_order :
  assert property (@(posedge i_clk) !rst_n || !(pop && watched_r && ahead_r == '0) ||
      out_data == watched_data_r);

  f_watched_held :
  assert property (@(posedge i_clk) !rst_n || !watched_r || ahead_r < held_r);

  f_count :
  assert property (@(posedge i_clk) !rst_n || 32'(count) == 32'(held_r));

  // No bubble, and no push refused below the depth
  f_out_valid :
  assert property (@(posedge i_clk) !rst_n || out_valid == (held_r != '0));

  f_in_ready :
  assert property (@(posedge i_clk) !rst_n || was_reset_r || in_ready == (32'(held_r) < DEPTH));
`else
  a_order :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      pop && watched_r && ahead_r == '0 |-> out_data == watched_data_r);

  a_watched_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) watched_r |-> ahead_r < held_r);

  a_count :
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(count) == 32'(held_r));

  a_out_valid :
  assert property (@(posedge i_clk) disable iff (!rst_n) out_valid == (held_r != '0));

  a_in_ready :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !was_reset_r |-> in_ready == (32'(held_r) < DEPTH));
`endif

endmodule
