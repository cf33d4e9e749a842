// Write interlock of cla_gen against the lookups really in flight
module cla_interlock_fv
  import cla_pkg::*;
#(
    parameter int unsigned NUM_TREES = 1,
    parameter int unsigned NODE_STAGES = 4,
    parameter int unsigned BUCKET_STAGES = 2,
    localparam int unsigned NUM_UNITS = num_units(NUM_TREES)
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_key_offer,
    input logic                     i_leave,
    input logic                     i_leave_gen,
    input logic                     i_clear_done,
    input logic     [         15:0] i_upd_share,
    input logic                     i_host_pending,
    input logic                     i_op_valid,
    input host_op_t                 i_op,
    input logic                     i_scrub_valid,
    input host_op_t                 i_scrub_op,
    input logic                     i_ctr_scrub_wait,
    input logic                     i_ctr_scrub_copy,
    input logic     [NUM_UNITS-1:0] i_unit_ready,
    input logic     [NUM_UNITS-1:0] i_unit_return,
    input logic     [NUM_UNITS-1:0] i_unit_read,
    input acc_ret_t                 i_unit_data
);

  localparam int unsigned CREDITS = result_fifo_depth(NODE_STAGES, BUCKET_STAGES);
  localparam int unsigned COUNT_W = $clog2(CREDITS + 1);

  // Reset in the first cycle, and whenever the input asks for it
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && i_rst_n;

  // Key port and the cla_key delay
  logic                key_ready;
  logic                key_accept;
  logic  [KEY_LAT-1:0] key_pipe_r;
  logic                lk_valid;
  meta_t               lk_meta;
  logic  [  KEY_W-1:0] lk_key;

  assign key_accept = i_key_offer && key_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) key_pipe_r <= '0;
    else key_pipe_r <= {key_pipe_r[KEY_LAT-2:0], key_accept};
  end

  // Lookups in flight per generation, from the stamp to the result port
  logic [COUNT_W-1:0] stamped_r   [2];
  logic [COUNT_W-1:0] in_flight   [2];
  logic               leave_valid;

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      in_flight[g] = stamped_r[g] + COUNT_W'(lk_valid && lk_meta.gen == 1'(g));
    end
  end

  assign leave_valid = i_leave && in_flight[i_leave_gen] != '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      stamped_r <= '{default: '0};
    end else begin
      for (int g = 0; g < 2; g++) begin
        stamped_r[g] <= in_flight[g] - COUNT_W'(leave_valid && i_leave_gen == 1'(g));
      end
    end
  end

  // Memory clear: done stays done until the next reset
  logic clear_done_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) clear_done_r <= 1'b0;
    else if (i_clear_done) clear_done_r <= 1'b1;
  end

  // Command engine: per-generation writes carry N in ring order
  logic     op_ready;
  logic     ring_gen_r;
  host_op_t host_op;

  always_comb begin
    host_op = i_op;
    host_op.op.scrub = 1'b0;
    if (32'(i_op.unit) >= NUM_UNITS) host_op.unit = '0;
    if (i_op.op.write_b) host_op.op.gen = ~ring_gen_r;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) ring_gen_r <= 1'b0;
    else if (i_op_valid && op_ready && i_op.commit) ring_gen_r <= ~ring_gen_r;
  end

  // Scrubber: read-only ops, held until taken
  logic     scrub_ready;
  logic     scrub_valid_r;
  host_op_t scrub_held_r;
  host_op_t scrub_op;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      scrub_valid_r <= 1'b0;
    end else if (!scrub_valid_r || scrub_ready) begin
      scrub_valid_r <= i_scrub_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!scrub_valid_r || scrub_ready) scrub_held_r <= i_scrub_op;
  end

  always_comb begin
    scrub_op            = scrub_held_r;
    scrub_op.commit     = 1'b0;
    scrub_op.op.scrub   = 1'b1;
    scrub_op.op.write_a = 1'b0;
    scrub_op.op.write_b = 1'b0;
    if (32'(scrub_held_r.unit) >= NUM_UNITS) scrub_op.unit = '0;
  end

  // Table units: one op each, returned when the input says so; a scrub that
  // has not read yet returns cancelled after a cancel
  logic     [NUM_UNITS-1:0] acc_valid;
  acc_op_t                  acc_op;
  logic     [NUM_UNITS-1:0] acc_cancel;
  logic     [NUM_UNITS-1:0] busy_r;
  logic     [NUM_UNITS-1:0] holds_scrub_r;
  logic     [NUM_UNITS-1:0] has_read_r;
  logic     [NUM_UNITS-1:0] cancelled_r;
  logic     [NUM_UNITS-1:0] ret_valid;
  acc_ret_t                 ret           [NUM_UNITS];

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      ret_valid[u] = busy_r[u] &&
          (cancelled_r[u] || (i_unit_return[u] && (!holds_scrub_r[u] || has_read_r[u])));
      ret[u] = i_unit_data;
      ret[u].cancelled = cancelled_r[u];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r        <= '0;
      holds_scrub_r <= '0;
      has_read_r    <= '0;
      cancelled_r   <= '0;
    end else begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (acc_valid[u]) begin
          busy_r[u]        <= 1'b1;
          holds_scrub_r[u] <= acc_op.scrub;
          has_read_r[u]    <= 1'b0;
          cancelled_r[u]   <= 1'b0;
        end else if (ret_valid[u]) begin
          busy_r[u]      <= 1'b0;
          cancelled_r[u] <= 1'b0;
        end else begin
          if (i_unit_read[u]) has_read_r[u] <= 1'b1;
          if (acc_cancel[u] && holds_scrub_r[u] && !has_read_r[u]) cancelled_r[u] <= 1'b1;
        end
      end
    end
  end

  // Design
  logic               done_valid;
  acc_ret_t           done;
  logic               scrub_done_valid;
  scrub_done_t        scrub_done;
  logic               gen;
  logic        [15:0] live0;
  logic        [15:0] live1;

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
      .i_leave_gen       (i_leave_gen),
      .i_clear_done      (clear_done_r),
      .i_upd_share       (i_upd_share),
      .i_host_pending    (i_host_pending),
      .i_op_valid        (i_op_valid),
      .o_op_ready        (op_ready),
      .i_op              (host_op),
      .o_done_valid      (done_valid),
      .o_done            (done),
      .i_scrub_valid     (scrub_valid_r),
      .o_scrub_ready     (scrub_ready),
      .i_scrub_op        (scrub_op),
      .o_scrub_done_valid(scrub_done_valid),
      .o_scrub_done      (scrub_done),
      .i_ctr_scrub_wait  (i_ctr_scrub_wait),
      .i_ctr_scrub_copy  (i_ctr_scrub_copy),
      .o_acc_valid       (acc_valid),
      .o_acc_op          (acc_op),
      .i_acc_ready       (i_unit_ready & ~busy_r),
      .o_acc_cancel      (acc_cancel),
      .i_ret_valid       (ret_valid),
      .i_ret             (ret),
      .o_gen             (gen),
      .o_live0           (live0),
      .o_live1           (live1)
  );

  // Properties
  logic write_sent;
  logic scrub_sent;

  assign write_sent = acc_valid != '0 && (acc_op.write_a || acc_op.write_b) && !acc_op.scrub;
  assign scrub_sent = acc_valid != '0 && acc_op.scrub;

`ifdef FORMAL
  // Helper invariants on cla_gen's registers, so that induction closes
  localparam int unsigned QUEUE_DEPTH = 2;

  logic [7:0] keys_unstamped;
  logic       queue_ok;
  logic       ring_gen;

  always_comb begin
    keys_unstamped = '0;
    for (int k = 0; k < KEY_LAT; k++) keys_unstamped += 8'(key_pipe_r[k]);
  end

  // Queued ops are host ops for a unit of the build, and a per-generation
  // write carries the N that will be in force when it leaves the queue
  always_comb begin
    queue_ok = 32'(u_gen.queue_count_r) <= QUEUE_DEPTH;
    ring_gen = u_gen.gen_r;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (i < 32'(u_gen.queue_count_r)) begin
        if (u_gen.queue_r[i].op.scrub || 32'(u_gen.queue_r[i].unit) >= NUM_UNITS) queue_ok = 1'b0;
        if (!u_gen.queue_r[i].commit && u_gen.queue_r[i].op.write_b &&
            u_gen.queue_r[i].op.gen == ring_gen)
          queue_ok = 1'b0;
        if (u_gen.queue_r[i].commit) ring_gen = ~ring_gen;
      end
    end
  end

  h_credits :
  assert property (@(posedge i_clk) !rst_n ||
      32'(u_gen.credits_r) + 32'(u_gen.live_r[0]) + 32'(u_gen.live_r[1]) +
      32'(keys_unstamped) == CREDITS);

  h_queue :
  assert property (@(posedge i_clk) !rst_n || (queue_ok && ring_gen == ring_gen_r));

  h_queue_ready :
  assert property (@(posedge i_clk) !rst_n || !started_r ||
      u_gen.queue_ready_r == (32'(u_gen.queue_count_r) != QUEUE_DEPTH) || !$past(
      rst_n
  ));

  // No table write while a lookup of the other generation is in flight
  f_write_interlock :
  assert property (@(posedge i_clk) !rst_n || !write_sent || in_flight[~gen] == '0);

  // No write of generation g storage while a lookup of g is in flight
  f_gen_storage :
  assert property (@(posedge i_clk) !rst_n || !write_sent || !acc_op.write_b ||
      in_flight[acc_op.gen] == '0);

  // The exception for scrubs holds only because they write no data
  f_scrub_read_only :
  assert property (@(posedge i_clk) !rst_n || !scrub_sent || !(acc_op.write_a || acc_op.write_b));

  f_live :
  assert property (@(posedge i_clk) !rst_n ||
      (32'(live0) == 32'(in_flight[0]) && 32'(live1) == 32'(in_flight[1])));
`else
  a_write_interlock :
  assert property (@(posedge i_clk) disable iff (!rst_n) write_sent |-> in_flight[~gen] == '0);

  a_gen_storage :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      write_sent && acc_op.write_b |-> in_flight[acc_op.gen] == '0);

  a_scrub_read_only :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      scrub_sent |-> !(acc_op.write_a || acc_op.write_b));

  a_live :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      32'(live0) == 32'(in_flight[0]) && 32'(live1) == 32'(in_flight[1]));
`endif

endmodule
