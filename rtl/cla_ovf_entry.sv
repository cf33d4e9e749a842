// One overflow entry: its flops, its corrected copy and the first compare
// cycle
//
// Besides the stored word, the entry keeps a corrected copy of its data with
// the ECC flags and the reported syndrome. A write loads the copy from the
// corrected form of the write bus, and every other edge loads it from the
// correction of the stored word, so the copy always shows the word as it was
// at the last edge. The first compare cycle then starts from flops, and the
// correction runs in the cycle before. The rule match folds one cycle later.
module cla_ovf_entry
  import cla_pkg::*;
  import cla_ecc_pkg::*;
#(
    localparam int unsigned SLOT_WORD_W = ecc_word_w(SLOT_W),
    localparam int unsigned CHECK_W     = ecc_check_w(SLOT_W),
    localparam int unsigned VIS_WORD_W  = ecc_word_w(1)
) (
    input  logic                                    i_clk,
    // First compare cycle
    input  logic                                    i_gen,
    input  logic [       KEY_W-1:0]                 i_key,
    // Write port and stored words
    input  logic                                    i_write_slot,
    input  logic [             1:0]                 i_write_vis,
    input  logic [ SLOT_WORD_W-1:0]                 i_slot_word,
    input  logic [      SLOT_W-1:0]                 i_slot_data,
    input  logic                                    i_slot_corrected,
    input  logic                                    i_slot_uncorrectable,
    input  logic [  SYNDROME_W-1:0]                 i_slot_report,
    input  logic [             1:0][VIS_WORD_W-1:0] i_vis_word,
    output logic [ SLOT_WORD_W-1:0]                 o_slot_word,
    output logic [             1:0][VIS_WORD_W-1:0] o_vis_word,
    // Second compare cycle
    output logic                                    o_hit,
    output logic [      PRIO_W-1:0]                 o_prio,
    output logic [   RULE_ID_W-1:0]                 o_rule_id,
    output logic [ACTION_IDX_W-1:0]                 o_action,
    output logic                                    o_error,
    output logic                                    o_corrected,
    output logic [  SYNDROME_W-1:0]                 o_syndrome
);

  localparam int unsigned VIS_CHECK_W = ecc_check_w(1);

  // ---------------------------------------------------------------------------
  // Storage and corrected copy
  // ---------------------------------------------------------------------------
  logic [SLOT_WORD_W-1:0]                 slot_word_r;
  logic [            1:0][VIS_WORD_W-1:0] vis_word_r;
  logic [    CHECK_W-1:0]                 stored_syndrome;
  logic [     SLOT_W-1:0]                 stored_data;
  logic                                   stored_corrected;
  logic                                   stored_uncorrectable;
  logic [ SYNDROME_W-1:0]                 stored_report;

  cla_ecc_syn #(
      .DATA_W(SLOT_W)
  ) u_slot_syn (
      .i_word    (slot_word_r),
      .o_syndrome(stored_syndrome)
  );

  cla_ecc_fix #(
      .DATA_W(SLOT_W)
  ) u_slot_fix (
      .i_word         (slot_word_r),
      .i_syndrome     (stored_syndrome),
      .o_data         (stored_data),
      .o_corrected    (stored_corrected),
      .o_uncorrectable(stored_uncorrectable)
  );

  cla_ovf_syndrome #(
      .DATA_W(SLOT_W)
  ) u_slot_report (
      .i_syndrome(stored_syndrome),
      .o_syndrome(stored_report)
  );

  logic [    SLOT_W-1:0] slot_r;
  logic                  slot_corrected_r;
  logic                  slot_uncorrectable_r;
  logic [SYNDROME_W-1:0] slot_syndrome_r;

  // The write select comes last, ahead of the copy, to keep the entry's
  // high-fanout enable off the syndrome tree
  always_ff @(posedge i_clk) begin
    if (i_write_slot) begin
      slot_word_r          <= i_slot_word;
      slot_r               <= i_slot_data;
      slot_corrected_r     <= i_slot_corrected;
      slot_uncorrectable_r <= i_slot_uncorrectable;
      slot_syndrome_r      <= i_slot_report;
    end else begin
      slot_r               <= stored_data;
      slot_corrected_r     <= stored_corrected;
      slot_uncorrectable_r <= stored_uncorrectable;
      slot_syndrome_r      <= stored_report;
    end
    for (int g = 0; g < 2; g++) begin
      if (i_write_vis[g]) vis_word_r[g] <= i_vis_word[g];
    end
  end

  assign o_slot_word = slot_word_r;
  assign o_vis_word  = vis_word_r;

  // Visibility correction
  logic [1:0]                  vis_bit;
  logic [1:0]                  vis_corrected;
  logic [1:0]                  vis_uncorrectable;
  logic [1:0][VIS_CHECK_W-1:0] vis_syndrome;

  for (genvar g = 0; g < 2; g++) begin : g_vis
    cla_ecc_syn #(
        .DATA_W(1)
    ) u_syn (
        .i_word    (vis_word_r[g]),
        .o_syndrome(vis_syndrome[g])
    );

    cla_ecc_fix #(
        .DATA_W(1)
    ) u_fix (
        .i_word         (vis_word_r[g]),
        .i_syndrome     (vis_syndrome[g]),
        .o_data         (vis_bit[g:g]),
        .o_corrected    (vis_corrected[g]),
        .o_uncorrectable(vis_uncorrectable[g])
    );
  end

  // ---------------------------------------------------------------------------
  // First compare cycle
  // ---------------------------------------------------------------------------
  // An uncorrectable visibility bit counts as visible
  logic                  seen;
  logic                  any_uncorrectable;
  logic                  any_corrected;
  logic                  candidate;
  logic [SYNDROME_W-1:0] syndrome;

  assign seen = vis_bit[i_gen] || vis_uncorrectable[i_gen];
  assign any_uncorrectable = slot_uncorrectable_r || (|vis_uncorrectable);
  assign any_corrected = slot_corrected_r || (|vis_corrected);
  assign candidate = vis_bit[i_gen] && slot_r[SLOT_VALID_OFF] && !any_uncorrectable;

  // Order: slot word, visibility of generation 0, then of generation 1
  always_comb begin
    if (any_uncorrectable) begin
      if (slot_uncorrectable_r) syndrome = slot_syndrome_r;
      else if (vis_uncorrectable[0]) syndrome = SYNDROME_W'(vis_syndrome[0]);
      else syndrome = SYNDROME_W'(vis_syndrome[1]);
    end else begin
      if (slot_corrected_r) syndrome = slot_syndrome_r;
      else if (vis_corrected[0]) syndrome = SYNDROME_W'(vis_syndrome[0]);
      else syndrome = SYNDROME_W'(vis_syndrome[1]);
    end
  end

  logic match;

  cla_rule_match u_match (
      .i_clk  (i_clk),
      .i_match(slot_r[SLOT_MATCH_W-1:0]),
      .i_key  (i_key),
      .o_match(match)
  );

  logic candidate_r;

  always_ff @(posedge i_clk) begin
    candidate_r <= candidate;
    o_error     <= seen && any_uncorrectable;
    o_corrected <= seen && any_corrected;
    o_syndrome  <= syndrome;
    o_prio      <= slot_r[SLOT_PRIO_OFF+:PRIO_W];
    o_rule_id   <= slot_r[SLOT_RULE_OFF+:RULE_ID_W];
    o_action    <= slot_r[SLOT_ACTION_OFF+:ACTION_IDX_W];
  end

  assign o_hit = candidate_r && match;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar g = 0; g < 2; g++) begin : g_check_vis
    a_vis_own_write :
    assert property (@(posedge i_clk) !$isunknown(
        vis_word_r[g]
    ) && !i_write_vis[g] |=> $stable(
        vis_word_r[g]
    ));
  end

  a_candidate_seen :
  assert property (@(posedge i_clk) candidate |-> seen);

  // A two-state simulator starts the word and its copy from unrelated
  // values, so the check waits for the first edge to load the copy
  logic copy_loaded = 1'b0;
  always_ff @(posedge i_clk) copy_loaded <= 1'b1;

  // The copy is the correction of the stored word, unless the word changed
  // between edges (an upset), which the copy shows only after the next edge
  a_copy_current :
  assert property (@(posedge i_clk) copy_loaded && !$isunknown(
      slot_word_r
  ) && (slot_word_r == $past(
      slot_word_r
  ) || $past(
      i_write_slot
  )) |-> {slot_r, slot_corrected_r, slot_uncorrectable_r, slot_syndrome_r} ==
      {stored_data, stored_corrected, stored_uncorrectable, stored_report});
`endif

endmodule
