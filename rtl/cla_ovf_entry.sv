// One overflow entry: its flops, its registered syndrome and the first
// compare cycle
//
// The syndrome register takes the write bus's syndrome with a written word
// and the stored word's own syndrome otherwise, so from every edge on it
// describes the stored word. The first compare cycle corrects the word with
// it, runs the chunk compares and registers every flag and field that the
// lookup needs, and the rule match folds one cycle later. A flop upset between
// two edges leaves a register that no longer fits the word, and the entry then
// fails closed for that lookup.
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
    input  logic [     CHECK_W-1:0]                 i_slot_syndrome,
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
  // Storage
  // ---------------------------------------------------------------------------
  logic [SLOT_WORD_W-1:0]                 slot_word_r;
  logic [    CHECK_W-1:0]                 syndrome_r;
  logic [    CHECK_W-1:0]                 stored_syndrome;
  logic [            1:0][VIS_WORD_W-1:0] vis_word_r;

  cla_ecc_syn #(
      .DATA_W(SLOT_W)
  ) u_slot_syn (
      .i_word    (slot_word_r),
      .o_syndrome(stored_syndrome)
  );

  always_ff @(posedge i_clk) begin
    if (i_write_slot) begin
      slot_word_r <= i_slot_word;
      syndrome_r  <= i_slot_syndrome;
    end else begin
      syndrome_r <= stored_syndrome;
    end
    for (int g = 0; g < 2; g++) begin
      if (i_write_vis[g]) vis_word_r[g] <= i_vis_word[g];
    end
  end

  assign o_slot_word = slot_word_r;
  assign o_vis_word  = vis_word_r;

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  logic [SLOT_W-1:0] slot;
  logic              slot_corrected;
  logic              slot_uncorrectable;
  logic              stale;

  cla_ecc_fix #(
      .DATA_W(SLOT_W)
  ) u_slot_fix (
      .i_word         (slot_word_r),
      .i_syndrome     (syndrome_r),
      .o_data         (slot),
      .o_corrected    (slot_corrected),
      .o_uncorrectable(slot_uncorrectable)
  );

  // The register holds the syndrome of the word as it was at the last edge,
  // so a difference is an upset since then
  assign stale = stored_syndrome != syndrome_r;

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

  // Syndrome of the lowest failing segment
  logic [SYNDROME_W-1:0] slot_syndrome;

  cla_ovf_syndrome #(
      .DATA_W(SLOT_W)
  ) u_slot_report (
      .i_syndrome(syndrome_r),
      .o_syndrome(slot_syndrome)
  );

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
  assign any_uncorrectable = slot_uncorrectable || (|vis_uncorrectable);
  assign any_corrected = slot_corrected || (|vis_corrected);
  assign candidate = vis_bit[i_gen] && slot[SLOT_VALID_OFF] && !any_uncorrectable && !stale;

  // Order: slot word, visibility of generation 0, then of generation 1. The
  // stale check stays out of it, which keeps the stored word's syndrome tree
  // off this path, so an upset reports the syndrome from before it.
  always_comb begin
    if (any_uncorrectable) begin
      if (slot_uncorrectable) syndrome = slot_syndrome;
      else if (vis_uncorrectable[0]) syndrome = SYNDROME_W'(vis_syndrome[0]);
      else syndrome = SYNDROME_W'(vis_syndrome[1]);
    end else begin
      if (slot_corrected) syndrome = slot_syndrome;
      else if (vis_corrected[0]) syndrome = SYNDROME_W'(vis_syndrome[0]);
      else syndrome = SYNDROME_W'(vis_syndrome[1]);
    end
  end

  logic match;

  cla_rule_match u_match (
      .i_clk  (i_clk),
      .i_match(slot[SLOT_MATCH_W-1:0]),
      .i_key  (i_key),
      .o_match(match)
  );

  logic candidate_r;

  always_ff @(posedge i_clk) begin
    candidate_r <= candidate;
    o_error     <= seen && (any_uncorrectable || stale);
    o_corrected <= seen && any_corrected;
    o_syndrome  <= syndrome;
    o_prio      <= slot[SLOT_PRIO_OFF+:PRIO_W];
    o_rule_id   <= slot[SLOT_RULE_OFF+:RULE_ID_W];
    o_action    <= slot[SLOT_ACTION_OFF+:ACTION_IDX_W];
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

  // An upset entry never offers its rule
  a_stale_no_candidate :
  assert property (@(posedge i_clk) stale |-> !candidate);
`endif

endmodule
