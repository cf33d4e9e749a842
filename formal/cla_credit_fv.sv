// Credit loop of cla_gen against the result FIFO
module cla_credit_fv
  import cla_pkg::*;
#(
    parameter int unsigned NUM_TREES = 1,
    parameter int unsigned NODE_STAGES = 4,
    parameter int unsigned BUCKET_STAGES = 2,
    localparam int unsigned NUM_UNITS = num_units(NUM_TREES)
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_key_offer,
    input logic        i_consumer_ready,
    input logic        i_clear_done,
    input logic [15:0] i_upd_share,
    input logic        i_host_pending,
    input logic        i_ctr_scrub_wait,
    input logic        i_ctr_scrub_copy
);

  localparam int unsigned CREDITS = result_fifo_depth(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned COUNT_W = $clog2(CREDITS + 1);
  localparam int unsigned SEARCH_LAT = tree_lat(
      NODE_STAGES
  ) + bkt_lat(
      BUCKET_STAGES
  ) + RES_LAT + CTR_LAT;

  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && i_rst_n;

  // Key port, cla_key delay and the search
  logic                   key_ready;
  logic                   key_accept;
  logic  [   KEY_LAT-1:0] key_pipe_r;
  logic                   lk_valid;
  meta_t                  lk_meta;
  logic  [     KEY_W-1:0] lk_key;
  logic  [SEARCH_LAT-1:0] search_valid_r;
  logic  [SEARCH_LAT-1:0] search_gen_r;

  assign key_accept = i_key_offer && key_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      key_pipe_r     <= '0;
      search_valid_r <= '0;
    end else begin
      key_pipe_r     <= {key_pipe_r[KEY_LAT-2:0], key_accept};
      search_valid_r <= {search_valid_r[SEARCH_LAT-2:0], lk_valid};
    end
  end

  always_ff @(posedge i_clk) search_gen_r <= {search_gen_r[SEARCH_LAT-2:0], lk_meta.gen};

  logic clear_done_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) clear_done_r <= 1'b0;
    else if (i_clear_done) clear_done_r <= 1'b1;
  end

  // Result FIFO and consumer
  logic               result_valid;
  logic               fifo_ready;
  logic               out_valid;
  logic               out_gen;
  logic [COUNT_W-1:0] fifo_count;
  logic               leave_valid;

  assign result_valid = search_valid_r[SEARCH_LAT-1];
  assign leave_valid  = out_valid && i_consumer_ready;

  cla_fifo #(
      .WIDTH(1),
      .DEPTH(CREDITS)
  ) u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_in_valid (result_valid),
      .o_in_ready (fifo_ready),
      .i_in_data  (search_gen_r[SEARCH_LAT-1]),
      .o_out_valid(out_valid),
      .i_out_ready(i_consumer_ready),
      .o_out_data (out_gen),
      .o_count    (fifo_count)
  );

  // cla_gen with no host ops and no scrubs
  logic                        op_ready;
  logic                        done_valid;
  acc_ret_t                    done;
  logic                        scrub_ready;
  logic                        scrub_done_valid;
  scrub_done_t                 scrub_done;
  logic        [NUM_UNITS-1:0] acc_valid;
  acc_op_t                     acc_op;
  logic        [NUM_UNITS-1:0] acc_cancel;
  acc_ret_t                    ret              [NUM_UNITS];
  logic                        gen;
  logic        [         15:0] live0;
  logic        [         15:0] live1;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) ret[u] = '0;
  end

  cla_gen #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_gen (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .o_key_ready       (key_ready),
      .i_key_accept      (key_accept),
      .i_key_valid       (key_pipe_r[KEY_LAT-1]),
      .i_key             ('0),
      .i_key_meta        ('0),
      .o_lk_valid        (lk_valid),
      .o_lk_key          (lk_key),
      .o_lk_meta         (lk_meta),
      .i_leave_valid     (leave_valid),
      .i_leave_gen       (out_gen),
      .i_clear_done      (clear_done_r),
      .i_upd_share       (i_upd_share),
      .i_host_pending    (i_host_pending),
      .i_op_valid        (1'b0),
      .o_op_ready        (op_ready),
      .i_op              ('0),
      .o_done_valid      (done_valid),
      .o_done            (done),
      .i_scrub_valid     (1'b0),
      .o_scrub_ready     (scrub_ready),
      .i_scrub_op        ('0),
      .o_scrub_done_valid(scrub_done_valid),
      .o_scrub_done      (scrub_done),
      .i_ctr_scrub_wait  (i_ctr_scrub_wait),
      .i_ctr_scrub_copy  (i_ctr_scrub_copy),
      .o_acc_valid       (acc_valid),
      .o_acc_op          (acc_op),
      .i_acc_ready       ('1),
      .o_acc_cancel      (acc_cancel),
      .i_ret_valid       ('0),
      .i_ret             (ret),
      .o_gen             (gen),
      .o_live0           (live0),
      .o_live1           (live1)
  );

  // Keys between the port and the FIFO
  logic [7:0] keys_in_search;

  always_comb begin
    keys_in_search = 8'(lk_valid);
    for (int k = 0; k < KEY_LAT; k++) keys_in_search += 8'(key_pipe_r[k]);
    for (int k = 0; k < SEARCH_LAT; k++) keys_in_search += 8'(search_valid_r[k]);
  end

`ifdef FORMAL
  // Every result finds room in the FIFO
  f_no_drop :
  assert property (@(posedge i_clk) !rst_n || !result_valid || fifo_ready);

  // A credit is held by exactly one key, from the port to the result port
  f_credits :
  assert property (@(posedge i_clk) !rst_n ||
      32'(u_gen.credits_r) + 32'(keys_in_search) + 32'(fifo_count) == CREDITS);

  // Helpers on the FIFO's registers
  h_fifo_count :
  assert property (@(posedge i_clk) !rst_n ||
      32'(u_fifo.count_r) == 32'(u_fifo.ram_count_r) + 32'(u_fifo.read_pending_r) +
      32'(u_fifo.head_count_r));

  h_fifo_head :
  assert property (@(posedge i_clk) !rst_n || 32'(u_fifo.head_count_r) <= 2);

  h_fifo_ready :
  assert property (@(posedge i_clk) !rst_n || !started_r || !$past(
      rst_n
  ) || u_fifo.in_ready_r == (32'(u_fifo.count_r) != CREDITS));
`else
  a_no_drop :
  assert property (@(posedge i_clk) disable iff (!rst_n) result_valid |-> fifo_ready);

  a_credits :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      32'(u_gen.credits_r) + 32'(keys_in_search) + 32'(fifo_count) == CREDITS);
`endif

endmodule
