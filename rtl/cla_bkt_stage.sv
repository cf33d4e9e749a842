// One bucket stage: a slot SRAM, its SECDED check, the rule match and the
// merge into the running best
//
// A lookup selected for this stage at B0 addresses the SRAM at B0+STAGE. The
// word comes out in the next cycle, where its syndrome and the stage key are
// registered. The cycle after corrects the word and runs the chunk compares,
// and the last cycle folds the match and merges the slot with the best of the
// previous stage. Access reads use the same syndrome and correction path and
// find the corrected word on o_read_* two cycles after the read.
module cla_bkt_stage
  import cla_pkg::*;
  import cla_ecc_pkg::*;
  import cla_tree_pkg::*;
#(
    parameter  int unsigned STAGE       = 0,
    parameter  int unsigned DEPTH       = 1536,
    localparam int unsigned ADDR_W      = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int unsigned SLOT_WORD_W = ecc_word_w(SLOT_W)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Lookup side
    input  logic                    i_select,
    input  logic  [     ADDR_W-1:0] i_bucket,
    input  logic  [      KEY_W-1:0] i_key,
    input  logic                    i_visible,
    input  best_t                   i_prev,
    output best_t                   o_best,
    // Stage 0 only: raw hit and mask of the lookup at B0
    input  logic                    i_claim,
    output logic                    o_claim,
    // Memory clear and table access
    input  logic                    i_clear,
    input  logic  [     ADDR_W-1:0] i_other_addr,
    input  logic                    i_acc_apply,
    input  logic                    i_acc_write,
    input  logic  [SLOT_WORD_W-1:0] i_acc_word,
    output logic  [     SLOT_W-1:0] o_read_data,
    output logic                    o_read_corrected,
    output logic                    o_read_uncorrectable,
    output logic  [ SYNDROME_W-1:0] o_read_syndrome
);

  localparam int unsigned CHECK_W = ecc_check_w(SLOT_W);
  localparam int unsigned SELECT_DEPTH = STAGE + 3;

  // Select and visibility delays
  logic select_line  [SELECT_DEPTH+1];
  logic visible_line [       STAGE+1];
  logic lookup_read;
  logic merge_select;
  logic visible;

  assign select_line[0]  = i_select;
  assign visible_line[0] = i_visible;

  for (genvar d = 1; d <= SELECT_DEPTH; d++) begin : g_select
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) select_line[d] <= 1'b0;
      else select_line[d] <= select_line[d-1];
    end
  end

  for (genvar d = 1; d <= STAGE; d++) begin : g_visible
    always_ff @(posedge i_clk) begin
      visible_line[d] <= visible_line[d-1];
    end
  end

  assign lookup_read   = select_line[STAGE];
  assign merge_select  = select_line[SELECT_DEPTH];
  assign visible       = visible_line[STAGE];

  // Cycles in which a lookup may hold the RAM. Stage 0 takes the raw bits
  // from the unit, a later stage its registered select.
  logic claim;

  if (STAGE == 0) begin : g_first_claim
    assign claim = i_claim;
  end else begin : g_line_claim
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_claim;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_claim = i_claim;
    assign claim = lookup_read;
  end

  assign o_claim = claim;

  // Slot SRAM
  logic                   ram_cs;
  logic                   ram_we;
  logic [     ADDR_W-1:0] ram_addr;
  logic [SLOT_WORD_W-1:0] ram_wdata;
  logic [SLOT_WORD_W-1:0] ram_rdata;

  assign ram_cs = i_clear || lookup_read || i_acc_apply;
  assign ram_we = i_clear || (i_acc_apply && i_acc_write);
  assign ram_addr = claim ? i_bucket : i_other_addr;

  // The zero word of the clear comes from the write flag, which stays low
  // while the clear runs. The flag is this stage's own register, so the one
  // clear register does not fan out to the data pins of every macro.
  assign ram_wdata = i_acc_word & {SLOT_WORD_W{i_acc_write}};

  cla_ram_sp #(
      .WIDTH    (SLOT_WORD_W),
      .DEPTH    (DEPTH),
      .ROW_GATES(1'b1)
  ) u_ram (
      .i_clk  (i_clk),
      .i_cs   (ram_cs),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Syndrome
  logic [CHECK_W-1:0] syndrome;
  logic [CHECK_W-1:0] syndrome_r;
  logic [ SLOT_W-1:0] stored_r;
  logic [  KEY_W-1:0] key_r;

  cla_ecc_syn #(
      .DATA_W(SLOT_W)
  ) u_syn (
      .i_word    (ram_rdata),
      .o_syndrome(syndrome)
  );

  // Bucket of the lookup, kept for the error location at the merge
  logic [ADDR_W-1:0] bucket_1_r;
  logic [ADDR_W-1:0] bucket_2_r;
  logic [ADDR_W-1:0] bucket_3_r;

  always_ff @(posedge i_clk) begin
    syndrome_r <= syndrome;
    stored_r   <= ram_rdata[SLOT_W-1:0];
    key_r      <= i_key;
    bucket_1_r <= i_bucket;
    bucket_2_r <= bucket_1_r;
    bucket_3_r <= bucket_2_r;
  end

  // Correction and chunk compares
  logic [SLOT_W-1:0] slot;
  logic              corrected;
  logic              uncorrectable;

  cla_ecc_fix #(
      .DATA_W(SLOT_W)
  ) u_fix (
      .i_word         ({CHECK_W'(0), stored_r}),
      .i_syndrome     (syndrome_r),
      .o_data         (slot),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  assign o_read_data          = slot;
  assign o_read_corrected     = corrected;
  assign o_read_uncorrectable = uncorrectable;
  assign o_read_syndrome      = first_syndrome(SLOT_W, 64'(syndrome_r));

  logic match;

  cla_rule_match u_match (
      .i_clk  (i_clk),
      .i_match(slot[SLOT_MATCH_W-1:0]),
      .i_key  (key_r),
      .o_match(match)
  );

  logic [      PRIO_W-1:0] prio_r;
  logic [   RULE_ID_W-1:0] rule_id_r;
  logic [ACTION_IDX_W-1:0] action_r;
  logic                    valid_r;
  logic                    corrected_r;
  logic                    uncorrectable_r;
  logic [  SYNDROME_W-1:0] syndrome_first_r;

  always_ff @(posedge i_clk) begin
    prio_r          <= slot[SLOT_PRIO_OFF+:PRIO_W];
    rule_id_r       <= slot[SLOT_RULE_OFF+:RULE_ID_W];
    action_r        <= slot[SLOT_ACTION_OFF+:ACTION_IDX_W];
    valid_r         <= slot[SLOT_VALID_OFF];
    corrected_r     <= corrected;
    uncorrectable_r <= uncorrectable;
    syndrome_first_r <= o_read_syndrome;
  end

  // Merge; on equal {prio, rule_id} the earlier stage keeps the best
  logic     candidate;
  logic     better;
  err_loc_t here_loc;
  best_t    best_nxt;
  best_t    best_r;

  always_comb begin
    here_loc           = '0;
    here_loc.table_sel = TBL_SLOT;
    here_loc.stage     = LEVEL_W'(STAGE);
    here_loc.index     = 16'(bucket_3_r);
    here_loc.syndrome  = syndrome_first_r;
  end

  assign candidate = merge_select && visible && valid_r && match && !uncorrectable_r;
  assign better = !i_prev.hit || {prio_r, rule_id_r} < {i_prev.prio, i_prev.rule_id};

  always_comb begin
    best_nxt = i_prev;
    if (merge_select) begin
      best_nxt.error     = i_prev.error || uncorrectable_r;
      best_nxt.corrected = i_prev.corrected || corrected_r;
      if (!i_prev.error && (uncorrectable_r || (corrected_r && !i_prev.corrected))) begin
        best_nxt.loc = here_loc;
      end
    end
    if (candidate && better) begin
      best_nxt.hit     = 1'b1;
      best_nxt.prio    = prio_r;
      best_nxt.rule_id = rule_id_r;
      best_nxt.action  = action_r;
    end
    if (best_nxt.error) begin
      best_nxt.hit     = 1'b0;
      best_nxt.prio    = '0;
      best_nxt.rule_id = '0;
      best_nxt.action  = '0;
    end
  end

  // Only the valid bit is control state
  always_ff @(posedge i_clk) begin
    best_r <= best_nxt;
    if (!i_rst_n) best_r.valid <= 1'b0;
  end

  assign o_best = best_r;

  // Assertions
`ifndef SYNTHESIS
  a_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(lookup_read && i_acc_apply) && !(i_clear && (lookup_read || i_acc_apply)));

  a_hit_without_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_best.valid |-> !(o_best.hit && o_best.error));

  a_claim_covers_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_read |-> claim);

  a_claim_no_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim |-> !i_acc_apply && !i_clear);

  a_no_write_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !i_acc_write);

  a_select_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_select |-> i_prev.valid);
`endif

endmodule
