// Action table of the resolver: the SRAM, its clear, host operations and scrubs
//
// The lookup read has the port whenever it wants it. A host read, write or
// scrub waits in the access register for the first cycle without a lookup
// read. A scrub that corrects a bit stays in the register and writes the
// corrected word back in the next free cycle, so no host write can slip in
// between its read and its write-back.
module cla_res_action
  import cla_pkg::*;
  import cla_ecc_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_lk_read,
    input  logic     [ACTION_IDX_W-1:0] i_lk_index,
    output logic     [    ACTION_W-1:0] o_lk_data,
    output logic                        o_lk_corrected,
    output logic                        o_lk_uncorrectable,
    output logic                        o_lk_uncorrectable_early,
    output logic     [  SYNDROME_W-1:0] o_lk_syndrome,
    input  logic                        i_acc_valid,
    // Only the fields of an action operation are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  acc_op_t                     i_acc_op,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_acc_ready,
    input  logic                        i_acc_cancel,
    output logic                        o_ret_valid,
    output acc_ret_t                    o_ret,
    output logic                        o_clear_done
);

  localparam int unsigned ACTION_WORD_W = ecc_word_w(ACTION_W);
  localparam int unsigned ACTION_CHECK_W = ecc_check_w(ACTION_W);
  localparam int unsigned ACTION_ADDR_W = ACTIONS > 1 ? $clog2(ACTIONS) : 1;

  // Clear after reset
  logic                    clear_done_r;
  logic [ACTION_IDX_W-1:0] clear_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_done_r  <= 1'b0;
      clear_index_r <= '0;
    end else if (!clear_done_r) begin
      clear_index_r <= clear_index_r + 1'b1;
      if (clear_index_r == ACTION_IDX_W'(ACTIONS - 1)) clear_done_r <= 1'b1;
    end
  end

  assign o_clear_done = clear_done_r;

  // ---------------------------------------------------------------------------
  // Access register
  // ---------------------------------------------------------------------------
  logic                         acc_busy_r;
  logic                         acc_pending_r;
  logic                         acc_read_r;
  logic                         acc_scrub_r;
  logic                         acc_write_back_r;
  logic    [  ACTION_IDX_W-1:0] acc_index_r;
  logic    [      ACTION_W-1:0] acc_data_r;
  inject_e                      acc_inject_r;
  logic    [    SYNDROME_W-1:0] acc_syndrome_r;
  logic                         acc_load;
  logic                         acc_apply;
  logic                         cancel_take;
  logic                         write_back_load;

  // Read pipeline of host reads and scrubs
  logic                         data_host_r;
  logic                         data_scrub_r;
  logic                         fix_host_r;
  logic                         fix_scrub_r;
  logic    [ ACTION_WORD_W-1:0] fix_word_r;
  logic    [ACTION_CHECK_W-1:0] fix_syndrome_r;
  logic    [      ACTION_W-1:0] fix_data;
  logic                         fix_corrected;
  logic                         fix_uncorrectable;

  assign acc_load = i_acc_valid && o_acc_ready;
  assign acc_apply = acc_pending_r && !i_lk_read;
  assign cancel_take = i_acc_cancel && acc_pending_r && acc_scrub_r && acc_read_r && !acc_apply;
  assign write_back_load = fix_scrub_r && fix_corrected && !fix_uncorrectable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_busy_r       <= 1'b0;
      acc_pending_r    <= 1'b0;
      acc_write_back_r <= 1'b0;
    end else begin
      if (acc_load) begin
        acc_busy_r       <= 1'b1;
        acc_pending_r    <= 1'b1;
        acc_write_back_r <= 1'b0;
      end
      if (acc_apply || cancel_take) acc_pending_r <= 1'b0;
      if (write_back_load) begin
        acc_pending_r    <= 1'b1;
        acc_write_back_r <= 1'b1;
      end
      if (o_ret_valid) acc_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_load) begin
      acc_read_r   <= i_acc_op.read || i_acc_op.scrub;
      acc_scrub_r  <= i_acc_op.scrub;
      acc_index_r  <= i_acc_op.index[ACTION_IDX_W-1:0];
      acc_data_r   <= i_acc_op.data_a[ACTION_W-1:0];
      acc_inject_r <= i_acc_op.scrub ? INJECT_NONE : i_acc_op.inject;
    end
    if (write_back_load) begin
      acc_read_r     <= 1'b0;
      acc_data_r     <= fix_data;
      acc_syndrome_r <= fix_syndrome_r;
    end
  end

  assign o_acc_ready = clear_done_r && !acc_busy_r;

  // ---------------------------------------------------------------------------
  // SRAM port: the clear, then the lookup read, then the access register
  // ---------------------------------------------------------------------------
  logic                      ram_cs;
  logic                      ram_we;
  // A build with fewer actions reads only the low bits of the index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  ACTION_IDX_W-1:0] ram_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ ACTION_WORD_W-1:0] ram_wdata;
  logic [ ACTION_WORD_W-1:0] ram_rdata;
  logic [ ACTION_WORD_W-1:0] host_word;
  logic [ ACTION_WORD_W-1:0] inject_mask;
  logic [ACTION_CHECK_W-1:0] syndrome;

  cla_ecc_enc #(
      .DATA_W(ACTION_W)
  ) u_encode (
      .i_data(acc_data_r),
      .o_word(host_word)
  );

  // The injected error goes onto the stored word after encoding
  always_comb begin
    inject_mask    = '0;
    inject_mask[0] = acc_inject_r != INJECT_NONE;
    inject_mask[1] = acc_inject_r == INJECT_DOUBLE;
  end

  always_comb begin
    ram_cs    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = acc_index_r;
    ram_wdata = host_word ^ inject_mask;
    if (!clear_done_r) begin
      ram_cs    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = clear_index_r;
      ram_wdata = '0;
    end else if (i_lk_read) begin
      ram_cs   = 1'b1;
      ram_addr = i_lk_index;
    end else if (acc_apply) begin
      ram_cs = 1'b1;
      ram_we = !acc_read_r;
    end
  end

  cla_ram_sp #(
      .WIDTH(ACTION_WORD_W),
      .DEPTH(ACTIONS)
  ) u_actions (
      .i_clk  (i_clk),
      .i_cs   (ram_cs),
      .i_we   (ram_we),
      .i_addr (ram_addr[ACTION_ADDR_W-1:0]),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Syndrome at the SRAM output, correction a cycle later
  cla_ecc_syn #(
      .DATA_W(ACTION_W)
  ) u_syndrome (
      .i_word    (ram_rdata),
      .o_syndrome(syndrome)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_host_r  <= 1'b0;
      data_scrub_r <= 1'b0;
      fix_host_r   <= 1'b0;
      fix_scrub_r  <= 1'b0;
    end else begin
      data_host_r  <= acc_apply && acc_read_r;
      data_scrub_r <= acc_apply && acc_read_r && acc_scrub_r;
      fix_host_r   <= data_host_r;
      fix_scrub_r  <= data_scrub_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fix_word_r     <= ram_rdata;
    fix_syndrome_r <= syndrome;
  end

  // The same uncorrectable decode a cycle early, on the syndrome at the SRAM
  // output. The resolver registers the counter index with it, because the
  // decode after the correction register left no time for the counter unit's
  // address select.
  localparam int unsigned HAMMING_W = ecc_hamming_w(ACTION_W);
  localparam int unsigned CHECK_LO = ecc_check_off(ACTION_W, 0);
  localparam int unsigned POS_MAX = ecc_position(ACTION_W - 1);

  logic [HAMMING_W-1:0] early_hamming;
  logic                 early_parity;
  logic                 early_named;

  assign early_hamming = syndrome[CHECK_LO+:HAMMING_W];
  assign early_parity  = syndrome[CHECK_LO+HAMMING_W];

  if (POS_MAX + 1 >= (1 << HAMMING_W)) begin : g_all_named
    assign early_named = 1'b1;
  end else begin : g_named
    assign early_named = early_hamming <= HAMMING_W'(POS_MAX);
  end

  assign o_lk_uncorrectable_early = early_parity ? !early_named : early_hamming != '0;

  cla_ecc_fix #(
      .DATA_W(ACTION_W)
  ) u_fix (
      .i_word         (fix_word_r),
      .i_syndrome     (fix_syndrome_r),
      .o_data         (fix_data),
      .o_corrected    (fix_corrected),
      .o_uncorrectable(fix_uncorrectable)
  );

  assign o_lk_data          = fix_data;
  assign o_lk_corrected     = fix_corrected;
  assign o_lk_uncorrectable = fix_uncorrectable;
  assign o_lk_syndrome      = fix_syndrome_r;

  // ---------------------------------------------------------------------------
  // Return: writes and write-backs a cycle after they land, reads after the
  // correction, cancelled scrubs a cycle after the cancel
  // ---------------------------------------------------------------------------
  logic     ret_valid_r;
  acc_ret_t ret_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= (acc_apply && !acc_read_r) || (fix_host_r && !write_back_load) || cancel_take;
    end
  end

  always_ff @(posedge i_clk) begin
    ret_r <= '0;
    if (fix_host_r) begin
      ret_r.data[ACTION_W-1:0] <= fix_data;
      ret_r.corrected          <= fix_corrected;
      ret_r.uncorrectable      <= fix_uncorrectable;
      ret_r.syndrome           <= fix_syndrome_r;
    end
    if (acc_apply && acc_write_back_r) begin
      ret_r.data[ACTION_W-1:0] <= acc_data_r;
      ret_r.corrected          <= 1'b1;
      ret_r.syndrome           <= acc_syndrome_r;
    end
    if (cancel_take) ret_r.cancelled <= 1'b1;
  end

  assign o_ret_valid = ret_valid_r;
  assign o_ret = ret_r;

  // Build checks
  if (ecc_segments(ACTION_W) != 1 || ACTION_CHECK_W != SYNDROME_W) begin : g_bad_syndrome
    $error("cla_res_action: the action word must be one ECC segment");
  end

  // Assertions
`ifndef SYNTHESIS
  a_acc_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> o_acc_ready);

  a_acc_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> i_acc_op.table_sel == TBL_ACTION && 32'(i_acc_op.index) < ACTIONS);

  a_acc_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> i_acc_op.scrub ? !i_acc_op.write_a && !i_acc_op.read :
      i_acc_op.read != i_acc_op.write_a);

  a_pending_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_pending_r |-> clear_done_r);

  a_ret_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_ret_valid |=> !o_ret_valid);

  a_ret_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |-> acc_busy_r);

  logic data_lookup_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) data_lookup_r <= 1'b0;
    else data_lookup_r <= i_lk_read;
  end

  a_host_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(data_host_r && data_lookup_r));

  logic fix_lookup_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fix_lookup_r <= 1'b0;
    else fix_lookup_r <= data_lookup_r;
  end

  a_early_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fix_lookup_r |-> o_lk_uncorrectable == $past(o_lk_uncorrectable_early));

  // A scrub holds the unit from its read to its write-back
  a_write_back_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_back_load |-> acc_busy_r && !acc_pending_r && !o_ret_valid);

  a_write_back_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_write_back_r && acc_pending_r |->
      acc_scrub_r && !acc_read_r);

  a_no_cancelled_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cancel_take |-> !data_host_r && !fix_host_r);
`endif

endmodule
