// Scrubber
//
// One walker per table unit steps through every word that unit holds and
// hands one scrub operation at a time to cla_gen, so each unit has at most
// one scrub in flight and all units are scrubbed side by side. The walkers
// share one output register, filled round-robin and at most once every
// INTERVAL cycles. A cancelled scrub is offered again from the same word, a
// corrected or uncorrectable one is logged, and a pass ends when every
// walker has reached the end of its unit.
module cla_ecc
  import cla_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned OVF_ENTRIES   = 256
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear_done,
    input  logic               i_enable,
    input  logic        [15:0] i_interval,
    output logic               o_scrub_valid,
    input  logic               i_scrub_ready,
    output host_op_t           o_scrub_op,
    input  logic               i_scrub_done_valid,
    input  scrub_done_t        i_scrub_done,
    output logic               o_pass,
    output logic        [31:0] o_position,
    output logic               o_log_valid,
    output log_entry_t         o_log,
    output ecc_event_t         o_event
);

  localparam int unsigned NUM_UNITS = num_units(NUM_TREES);
  localparam int unsigned ACTION_UNIT = action_unit(NUM_TREES);
  localparam int unsigned CTR_UNIT = ctr_unit(NUM_TREES);
  localparam int unsigned OVF_UNIT = ovf_unit(NUM_TREES);
  localparam int unsigned BUCKET_COUNT = buckets(NUM_TREES, BUCKET_STAGES);
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned LOG_TREE_W = 4;

  typedef logic [INDEX_W-1:0] index_t;

  // Last word index of every node level, one entry for every stage code
  localparam int unsigned STAGE_CODES = 2 ** LEVEL_W;

  function automatic index_t [STAGE_CODES-1:0] level_lasts();
    index_t [STAGE_CODES-1:0] lasts;
    lasts = '0;
    for (int unsigned l = 0; l < NODE_STAGES; l++) begin
      lasts[l] = INDEX_W'(level_depth(NODE_STAGES, l) - 1);
    end
    return lasts;
  endfunction

  localparam index_t [STAGE_CODES-1:0] LEVEL_LAST = level_lasts();
  localparam logic [LEVEL_W-1:0] LAST_LEVEL = LEVEL_W'(NODE_STAGES - 1);
  localparam logic [LEVEL_W-1:0] LAST_STAGE = LEVEL_W'(BUCKET_STAGES - 1);

  if (NUM_UNITS > 2 ** UNIT_W) begin : g_unit_check
    $error("%0d table units do not fit the unit field", NUM_UNITS);
  end

  // One table word
  typedef struct packed {
    table_e             table_sel;
    logic               gen;
    logic [LEVEL_W-1:0] stage;
    index_t             index;
  } word_t;

  function automatic word_t first_word(input int unsigned unit);
    word_t word;
    word = '0;
    if (unit < NUM_TREES) word.table_sel = TBL_NODE;
    else if (unit < 2 * NUM_TREES) word.table_sel = TBL_SLOT;
    else if (unit == ACTION_UNIT) word.table_sel = TBL_ACTION;
    else if (unit == CTR_UNIT) word.table_sel = TBL_COUNTER;
    else word.table_sel = TBL_OVF;
    return word;
  endfunction

  function automatic logic has_words(input int unsigned unit);
    return unit != OVF_UNIT || OVF_ENTRIES != 0;
  endfunction

  function automatic index_t last_index(input table_e table_sel, input logic [LEVEL_W-1:0] stage);
    case (table_sel)
      TBL_NODE, TBL_BASE: return LEVEL_LAST[stage];
      TBL_LEAF:           return INDEX_W'(LEAVES_PER_TREE - 1);
      TBL_SLOT, TBL_VIS:  return INDEX_W'(BUCKET_COUNT - 1);
      TBL_ACTION:         return INDEX_W'(ACTIONS - 1);
      TBL_COUNTER:        return INDEX_W'(ACTIONS - 1);
      TBL_OVF:            return INDEX_W'(OVF_ENTRIES > 0 ? OVF_ENTRIES - 1 : 0);
      default:            return '0;
    endcase
  endfunction

  // Pass order of a tree: node content level by level, BASE of generation 0
  // then 1, leaves, roots of generation 0 then 1. A bucket unit: slots stage
  // by stage, then VIS of generation 0 and 1. Counters: copy A, then copy B.
  function automatic word_t next_word(input word_t word, output logic last);
    word_t next;
    next = word;
    last = 1'b0;
    if (word.index != last_index(word.table_sel, word.stage)) begin
      next.index = word.index + 1'b1;
    end else begin
      next.index = '0;
      case (word.table_sel)
        TBL_NODE: begin
          if (word.stage != LAST_LEVEL) begin
            next.stage = word.stage + 1'b1;
          end else begin
            next.table_sel = TBL_BASE;
            next.stage     = '0;
          end
        end
        TBL_BASE: begin
          if (word.stage != LAST_LEVEL) begin
            next.stage = word.stage + 1'b1;
          end else if (!word.gen) begin
            next.gen   = 1'b1;
            next.stage = '0;
          end else begin
            next.table_sel = TBL_LEAF;
            next.gen       = 1'b0;
            next.stage     = '0;
          end
        end
        TBL_LEAF: next.table_sel = TBL_ROOT;
        TBL_ROOT: begin
          next.gen = 1'b1;
          last     = word.gen;
        end
        TBL_SLOT: begin
          if (word.stage != LAST_STAGE) begin
            next.stage = word.stage + 1'b1;
          end else begin
            next.table_sel = TBL_VIS;
            next.stage     = '0;
          end
        end
        TBL_VIS: begin
          next.gen = 1'b1;
          last     = word.gen;
        end
        TBL_COUNTER: begin
          next.stage = CTR_COPY_B;
          last       = word.stage == CTR_COPY_B;
        end
        default:  last = 1'b1;
      endcase
    end
    return next;
  endfunction

  // The bank counts as the tree after the last, as in lookup entries
  function automatic logic [LOG_TREE_W-1:0] unit_tree(input logic [UNIT_W-1:0] unit);
    if (32'(unit) < NUM_TREES) return LOG_TREE_W'(unit);
    if (32'(unit) < 2 * NUM_TREES) return LOG_TREE_W'(32'(unit) - NUM_TREES);
    if (32'(unit) == OVF_UNIT) return LOG_TREE_W'(NUM_TREES);
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Walkers
  // ---------------------------------------------------------------------------
  word_t                 word_r     [NUM_UNITS];
  logic  [NUM_UNITS-1:0] waiting_r;
  logic  [NUM_UNITS-1:0] out_r;
  logic                  pass_end;
  logic                  running;
  logic                  issue;
  logic                  load;
  logic  [NUM_UNITS-1:0] grant;
  logic                  grant_any;
  word_t                 grant_word;
  logic  [NUM_UNITS-1:0] done_sel;
  logic                  done_last;
  word_t                 done_next;
  word_t                 done_word;

  assign running  = i_enable && i_clear_done;
  assign pass_end = waiting_r == '0 && out_r == '0;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      done_sel[u] = i_scrub_done_valid && i_scrub_done.unit == UNIT_W'(u);
    end
  end

  always_comb begin
    done_word = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (done_sel[u]) done_word = done_word | word_r[u];
    end
    done_next = next_word(done_word, done_last);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        word_r[u]    <= first_word(u);
        waiting_r[u] <= has_words(u);
      end
      out_r <= '0;
    end else if (pass_end) begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        word_r[u]    <= first_word(u);
        waiting_r[u] <= has_words(u);
      end
    end else begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (done_sel[u]) begin
          out_r[u] <= 1'b0;
          if (i_scrub_done.cancelled) begin
            waiting_r[u] <= 1'b1;
          end else begin
            word_r[u]    <= done_next;
            waiting_r[u] <= !done_last;
          end
        end
        if (load && grant[u]) begin
          waiting_r[u] <= 1'b0;
          out_r[u]     <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round-robin pick into the output register
  // ---------------------------------------------------------------------------
  logic  [NUM_UNITS-1:0] last_grant_r;
  logic  [NUM_UNITS-1:0] after_last;
  logic  [NUM_UNITS-1:0] request_after;
  logic                  out_valid_r;
  logic  [   UNIT_W-1:0] out_unit_r;
  word_t                 out_word_r;
  logic  [         15:0] hold_r;
  logic                  spaced;

  // Units above the last grant come first
  always_comb begin
    after_last = '0;
    for (int u = 1; u < NUM_UNITS; u++) after_last[u] = after_last[u-1] | last_grant_r[u-1];
  end

  assign request_after = waiting_r & after_last;

  always_comb begin
    grant     = '0;
    grant_any = 1'b0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (request_after[u] && !grant_any) begin
        grant[u]  = 1'b1;
        grant_any = 1'b1;
      end
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (waiting_r[u] && !grant_any) begin
        grant[u]  = 1'b1;
        grant_any = 1'b1;
      end
    end
  end

  always_comb begin
    grant_word = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (grant[u]) grant_word = grant_word | word_r[u];
    end
  end

  // hold_r counts down the cycles before the next load, so that two issues
  // are at least INTERVAL cycles apart; 0 and 1 both allow one per cycle
  assign issue  = out_valid_r && i_scrub_ready;
  assign spaced = issue ? i_interval <= 16'd1 : hold_r == '0;
  assign load   = running && grant_any && !pass_end && (!out_valid_r || issue) && spaced;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      last_grant_r <= '0;
      hold_r       <= '0;
    end else begin
      if (load) begin
        out_valid_r  <= 1'b1;
        last_grant_r <= grant;
      end else if (issue) begin
        out_valid_r <= 1'b0;
      end
      if (issue) hold_r <= i_interval >= 16'd2 ? i_interval - 16'd2 : '0;
      else if (hold_r != '0) hold_r <= hold_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_unit_r <= '0;
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (grant[u]) out_unit_r <= UNIT_W'(u);
      end
      out_word_r <= grant_word;
    end
  end

  always_comb begin
    o_scrub_op              = '0;
    o_scrub_op.unit         = out_unit_r;
    o_scrub_op.op.scrub     = 1'b1;
    o_scrub_op.op.table_sel = out_word_r.table_sel;
    o_scrub_op.op.gen       = out_word_r.gen;
    o_scrub_op.op.stage     = out_word_r.stage;
    o_scrub_op.op.index     = out_word_r.index;
  end

  assign o_scrub_valid = out_valid_r;

  // ---------------------------------------------------------------------------
  // Position, pass, log and events
  // ---------------------------------------------------------------------------
  logic  [      31:0] position_r;
  logic  [UNIT_W-1:0] grant_unit;
  word_t              position_word;
  logic  [UNIT_W-1:0] position_unit;

  always_comb begin
    grant_unit = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (grant[u]) grant_unit = UNIT_W'(u);
    end
  end

  // The word that waits in the output register, else the one picked next
  assign position_word = out_valid_r && !issue ? out_word_r : grant_word;
  assign position_unit = out_valid_r && !issue ? out_unit_r : grant_unit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
    end else if ((out_valid_r && !issue) || grant_any) begin
      position_r <= {
        position_word.table_sel,
        unit_tree(position_unit),
        2'b00,
        position_word.gen,
        position_word.stage,
        position_word.index
      };
    end
  end

  assign o_position = position_r;

  logic report;

  assign report = i_scrub_done_valid && !i_scrub_done.cancelled &&
      (i_scrub_done.corrected || i_scrub_done.uncorrectable);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pass      <= 1'b0;
      o_log_valid <= 1'b0;
      o_event     <= '0;
    end else begin
      o_pass                <= pass_end;
      o_log_valid           <= report;
      o_event.valid         <= report;
      o_event.uncorrectable <= i_scrub_done.uncorrectable;
      o_event.table_sel     <= done_word.table_sel;
    end
  end

  // An uncorrectable segment outranks a corrected one in the same word
  always_ff @(posedge i_clk) begin
    o_log.code        <= i_scrub_done.uncorrectable ? LOG_SCRUB_ECC : LOG_SCRUB_CORR;
    o_log.tree        <= unit_tree(i_scrub_done.unit);
    o_log.table_sel   <= done_word.table_sel;
    o_log.stage       <= done_word.stage;
    o_log.gen         <= done_word.gen;
    o_log.reserved_lo <= '0;
    o_log.index       <= done_word.index;
    o_log.desc_index  <= '0;
    o_log.syndrome    <= i_scrub_done.syndrome;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_scrub_valid && !i_scrub_ready |=> o_scrub_valid && $stable(
      o_scrub_op
  ));

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scrub_done_valid |-> 32'(i_scrub_done.unit) < NUM_UNITS && (done_sel & out_r) == done_sel);

  a_one_per_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (waiting_r & out_r) == '0);

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_issued_unit_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scrub_valid |-> ((out_r >> out_unit_r) & NUM_UNITS'(1)) != '0);

  a_pass_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_pass |=> !o_pass);

  a_no_issue_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_enable && i_clear_done);
`endif

endmodule
