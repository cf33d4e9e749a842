// Error log of the register block
//
// Entries of the command engine, the lookups and the scrubber enter a FIFO, at
// most one per cycle and in that order. A lookup or scrub entry that loses its
// turn waits in a holding register of its source. An entry is dropped, and
// OVERFLOW set, when that register is taken and not emptying, when it is a
// corrected entry and the log holds CORR_LIMIT or more, or when the log is full.
module cla_csr_log
  import cla_pkg::*;
#(
    parameter  int unsigned DEPTH      = 16,
    parameter  int unsigned CORR_LIMIT = 8,
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Sources
    input  logic                     i_log_upd_valid,
    input  log_entry_t               i_log_upd,
    input  logic                     i_log_res_valid,
    input  log_entry_t               i_log_res,
    input  logic                     i_log_scrub_valid,
    input  log_entry_t               i_log_scrub,
    // Register side
    input  logic                     i_pop,
    input  logic                     i_clear_overflow,
    output logic                     o_valid,
    output log_entry_t               o_entry,
    output logic       [COUNT_W-1:0] o_count,
    output logic                     o_overflow,
    output logic                     o_enter,
    output logic                     o_drop
);

  localparam int unsigned LOG_W = $bits(log_entry_t);

  typedef enum logic [2:0] {
    FROM_NONE,
    FROM_UPD,
    FROM_RES_HELD,
    FROM_RES,
    FROM_SCRUB_HELD,
    FROM_SCRUB
  } log_source_e;

  function automatic logic corrected_code(input log_code_e code);
    return code inside {LOG_LOOKUP_CORR, LOG_READ_CORR, LOG_SCRUB_CORR};
  endfunction

  logic                      overflow_r;
  logic                      res_held_r;
  log_entry_t                res_held_entry_r;
  logic                      scrub_held_r;
  log_entry_t                scrub_held_entry_r;
  log_source_e               from;
  log_entry_t                push_entry;
  logic                      offer;
  logic                      corr_refused;
  logic                      push;
  logic                      ready;
  logic                      pop;
  logic                      drop;
  logic                      res_lost;
  logic                      scrub_lost;
  logic                      res_hold;
  logic                      scrub_hold;
  logic                      fifo_valid;
  logic        [  LOG_W-1:0] fifo_data;
  logic        [COUNT_W-1:0] count;

  // Arbitration
  always_comb begin
    from       = FROM_NONE;
    push_entry = i_log_upd;
    if (i_log_upd_valid) begin
      from = FROM_UPD;
    end else if (res_held_r) begin
      from       = FROM_RES_HELD;
      push_entry = res_held_entry_r;
    end else if (i_log_res_valid) begin
      from       = FROM_RES;
      push_entry = i_log_res;
    end else if (scrub_held_r) begin
      from       = FROM_SCRUB_HELD;
      push_entry = scrub_held_entry_r;
    end else if (i_log_scrub_valid) begin
      from       = FROM_SCRUB;
      push_entry = i_log_scrub;
    end
  end

  // A corrected entry takes its turn and is dropped while the log holds CORR_LIMIT or more
  assign offer = from != FROM_NONE;
  assign corr_refused = offer && corrected_code(push_entry.code) && 32'(count) >= CORR_LIMIT;
  assign push = offer && !corr_refused;
  assign res_lost = i_log_res_valid && res_held_r && from != FROM_RES_HELD;
  assign scrub_lost = i_log_scrub_valid && scrub_held_r && from != FROM_SCRUB_HELD;
  assign res_hold = i_log_res_valid && from != FROM_RES && !res_lost;
  assign scrub_hold = i_log_scrub_valid && from != FROM_SCRUB && !scrub_lost;

  assign drop = (push && !ready) || corr_refused || res_lost || scrub_lost;
  assign pop = i_pop && fifo_valid;

  // Holding registers and overflow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_held_r   <= 1'b0;
      scrub_held_r <= 1'b0;
      overflow_r   <= 1'b0;
    end else begin
      res_held_r   <= (res_held_r && from != FROM_RES_HELD) || res_hold;
      scrub_held_r <= (scrub_held_r && from != FROM_SCRUB_HELD) || scrub_hold;
      if (i_clear_overflow) begin
        overflow_r <= drop;
      end else if (drop) begin
        overflow_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_hold) res_held_entry_r <= i_log_res;
    if (scrub_hold) scrub_held_entry_r <= i_log_scrub;
  end

  // Storage
  cla_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (push),
      .o_in_ready (ready),
      .i_in_data  (push_entry),
      .o_out_valid(fifo_valid),
      .i_out_ready(pop),
      .o_out_data (fifo_data),
      .o_count    (count)
  );

  assign o_valid    = fifo_valid;
  assign o_entry    = fifo_data;
  assign o_count    = count;
  assign o_overflow = overflow_r;
  assign o_enter    = push && ready;
  assign o_drop     = drop;

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH < 2 || CORR_LIMIT > DEPTH) begin : g_bad_depth
    $error("cla_csr_log: DEPTH or CORR_LIMIT out of range");
  end

  logic fifo_write;

  assign fifo_write = push && ready;

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) <= DEPTH);

  a_no_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_write |-> 32'(count) < DEPTH);

  a_no_read_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count != '0);

  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (count != '0));

  // The oldest entry stays until it is read
  a_entry_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_valid && !i_pop |=> o_valid && $stable(
      o_entry
  ));

  a_corr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_write && corrected_code(
      push_entry.code
  ) |-> 32'(count) < CORR_LIMIT);

  // Each source takes the turn when nothing ahead of it is offered
  a_upd_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_log_upd_valid |-> from == FROM_UPD);

  a_res_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_log_res_valid && !i_log_upd_valid && !res_held_r |-> from == FROM_RES);

  a_scrub_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_log_scrub_valid && !i_log_upd_valid && !res_held_r && !i_log_res_valid && !scrub_held_r |->
      from == FROM_SCRUB);

  // A waiting entry leaves before any newer one of its source and stays as it is
  a_res_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_held_r |-> from != FROM_RES);

  a_scrub_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_held_r |-> from != FROM_SCRUB);

  a_res_held_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && res_held_r && from != FROM_RES_HELD |=> res_held_r && $stable(
      res_held_entry_r
  ));

  a_scrub_held_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && scrub_held_r && from != FROM_SCRUB_HELD |=> scrub_held_r && $stable(
      scrub_held_entry_r
  ));

  // Each source's entries, new or waiting, either enter the FIFO, wait in the
  // holding register in the next cycle or are dropped with o_drop. Counting
  // them per source shows that none is lost without o_drop, and none is
  // written twice or both written and kept.
  logic res_written;
  logic scrub_written;
  logic checked_r;
  logic drop_r;
  int   res_left_r;
  int   scrub_left_r;

  assign res_written   = fifo_write && from inside {FROM_RES_HELD, FROM_RES};
  assign scrub_written = fifo_write && from inside {FROM_SCRUB_HELD, FROM_SCRUB};

  always @(posedge i_clk) begin
    checked_r    <= i_rst_n;
    drop_r       <= o_drop;
    res_left_r   <= int'(res_held_r) + int'(i_log_res_valid) - int'(res_written);
    scrub_left_r <= int'(scrub_held_r) + int'(i_log_scrub_valid) - int'(scrub_written);
  end

  a_upd_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_log_upd_valid && !fifo_write |-> o_drop);

  a_res_no_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r |-> res_left_r >= int'(res_held_r));

  a_res_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r && res_left_r > int'(res_held_r) |-> drop_r);

  a_scrub_no_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r |-> scrub_left_r >= int'(scrub_held_r));

  a_scrub_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked_r && scrub_left_r > int'(scrub_held_r) |-> drop_r);

  // OVERFLOW follows every drop and rises only on one
  a_overflow_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_drop |=> o_overflow);

  a_overflow_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checked_r && $rose(
      o_overflow
  ) |-> drop_r);

  a_overflow_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_clear_overflow && !o_drop |=> !o_overflow);
`endif

endmodule
