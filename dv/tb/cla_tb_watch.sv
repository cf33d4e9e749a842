// Access bus observer for the scrub and host write race tests
//
// Bound into cla_top, it follows one unit's access register through the
// bus handshakes and records the events of the words named in tb_watch. A
// unit takes one operation at a time and answers it on the return bus, so
// the register is held from the handshake to the return.
module cla_tb_watch
  import cla_pkg::*;
  import cla_tb_env_pkg::*;
#(
    parameter int unsigned NUM_UNITS = 11
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_UNITS-1:0] i_acc_valid,
    input acc_op_t              i_acc_op,
    input logic [NUM_UNITS-1:0] i_acc_ready,
    input logic [NUM_UNITS-1:0] i_acc_cancel,
    input logic [NUM_UNITS-1:0] i_ret_valid,
    input acc_ret_t             i_ret       [NUM_UNITS]
);

  typedef enum int {
    HELD_NONE,
    HELD_OTHER,
    HELD_SCRUB,
    HELD_HOST
  } held_e;

  held_e held;
  int    held_index;
  bit    offered;
  bit    cancel_seen;

  function automatic bit word_match(acc_op_t op);
    return int'(op.index) >= tb_watch::first && int'(op.index) <= tb_watch::last &&
        (tb_watch::gen < 0 || int'(op.gen) == tb_watch::gen);
  endfunction

  function automatic bit scrub_match(acc_op_t op);
    return op.scrub && word_match(op) && int'(op.table_sel) == tb_watch::table_sel &&
        int'(op.stage) == tb_watch::stage;
  endfunction

  // A visibility word comes from RULE_WR as the second data word of a slot
  // operation, at the slot's stage, so only the table and that half count
  function automatic bit host_write(acc_op_t op);
    return !op.scrub && word_match(op) && int'(op.table_sel) == tb_watch::host_table &&
        (tb_watch::host_second ? op.write_b : op.write_a);
  endfunction

  function automatic void record(watch_kind_e kind, int index, acc_ret_t ret = '0);
    watch_event_t event_item;
    event_item.cycle = tb_env::cycle;
    event_item.kind = kind;
    event_item.index = index;
    event_item.corrected = ret.corrected;
    event_item.uncorrectable = ret.uncorrectable;
    event_item.cancelled = ret.cancelled;
    tb_watch::events.push_back(event_item);
    if (tb_watch::trace)
      $display("watch: cycle %0d word %0d %s%s%s", tb_env::cycle, index, kind.name(),
               ret.corrected ? " corrected" : "", ret.cancelled ? " cancelled" : "");
  endfunction

  always @(posedge i_clk) begin
    int unit;
    unit = tb_watch::unit;
    if (!i_rst_n || !tb_watch::on || unit < 0 || unit >= NUM_UNITS) begin
      held = HELD_NONE;
      offered = 1'b0;
      cancel_seen = 1'b0;
    end else begin
      // First cancel of a held scrub, the cycle of its return included
      if (i_acc_cancel[unit] && held == HELD_SCRUB && !cancel_seen) begin
        record(WATCH_CANCEL, held_index);
        cancel_seen = 1'b1;
      end

      // Return of what the register holds
      if (i_ret_valid[unit] && held != HELD_NONE) begin
        if (held == HELD_SCRUB) record(WATCH_SCRUB_DONE, held_index, i_ret[unit]);
        if (held == HELD_HOST) record(WATCH_HOST_DONE, held_index, i_ret[unit]);
        held = HELD_NONE;
        cancel_seen = 1'b0;
      end

      // A host write to a watched word, first offered
      if (i_acc_valid[unit] && host_write(i_acc_op) && !offered) begin
        record(WATCH_HOST_OFFERED, int'(i_acc_op.index));
        offered = 1'b1;
      end
      if (i_acc_valid[unit] && i_acc_ready[unit]) begin
        if (tb_watch::trace)
          $display("watch: cycle %0d taken table %0d stage %0d gen %0d index %0d%s%s%s%s",
                   tb_env::cycle, i_acc_op.table_sel, i_acc_op.stage, i_acc_op.gen,
                   i_acc_op.index, i_acc_op.scrub ? " scrub" : "", i_acc_op.read ? " read" : "",
                   i_acc_op.write_a ? " write_a" : "", i_acc_op.write_b ? " write_b" : "");
        offered = 1'b0;
        held_index = int'(i_acc_op.index);
        if (scrub_match(i_acc_op)) held = HELD_SCRUB;
        else if (host_write(i_acc_op)) held = HELD_HOST;
        else held = HELD_OTHER;
        if (held == HELD_SCRUB) record(WATCH_SCRUB_TAKEN, held_index);
        if (held == HELD_HOST) record(WATCH_HOST_TAKEN, held_index);
      end
    end
  end

endmodule

// A netlist has no access bus, so the gate-level run leaves the observer out
`ifndef CLA_NETLIST
bind cla_top cla_tb_watch #(
    .NUM_UNITS(NUM_UNITS)
) u_watch (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_acc_valid (acc_valid),
    .i_acc_op    (acc_op),
    .i_acc_ready (acc_ready),
    .i_acc_cancel(acc_cancel),
    .i_ret_valid (ret_valid),
    .i_ret       (ret)
);
`endif
