// Scrubber
//
// One walker per table unit steps through every word that unit holds, with
// at most one scrub in flight per unit. A round-robin pick, made one cycle
// ahead into pick_r, loads the next walker's word into a two-entry queue,
// whose head is offered to cla_gen at most once every INTERVAL cycles. A
// cancelled scrub is offered again from the same word, and a pass ends when
// every walker has finished its walk and gone idle.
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

  // Next word of a walk, back to the first word after the last
  function automatic word_t step_word(input word_t word, input int unsigned unit);
    word_t next;
    logic  last;
    next = next_word(word, last);
    return last ? first_word(unit) : next;
  endfunction

  // The lowest set bit and every bit above it
  function automatic logic [2*NUM_UNITS-1:0] prefix_or(input logic [2*NUM_UNITS-1:0] bits);
    logic [2*NUM_UNITS-1:0] sum;
    sum = bits;
    for (int span = 1; span < 2 * NUM_UNITS; span *= 2) sum = sum | (sum << span);
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Walkers
  // ---------------------------------------------------------------------------
  word_t                 word_r     [NUM_UNITS];
  word_t                 step_r     [NUM_UNITS];
  logic  [NUM_UNITS-1:0] waiting_r;
  logic  [NUM_UNITS-1:0] out_r;
  logic                  pass_end_r;
  logic  [NUM_UNITS-1:0] pick_r;
  logic                  running;
  logic                  load;
  logic  [NUM_UNITS-1:0] walk_last;
  logic  [NUM_UNITS-1:0] done_sel;
  logic  [NUM_UNITS-1:0] done_bid;
  word_t                 done_word;

  assign running = i_enable && i_clear_done;

  // A walker whose step has wrapped holds its last word
  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      walk_last[u] = step_r[u] == first_word(u);
      done_sel[u]  = i_scrub_done_valid && i_scrub_done.unit == UNIT_W'(u);
      done_bid[u]  = done_sel[u] && !i_scrub_done.cancelled && !walk_last[u];
    end
  end

  always_comb begin
    done_word = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (done_sel[u]) done_word = done_word | word_r[u];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        word_r[u]    <= first_word(u);
        step_r[u]    <= step_word(first_word(u), u);
        waiting_r[u] <= has_words(u);
      end
      out_r <= '0;
    end else begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (done_sel[u]) begin
          out_r[u] <= 1'b0;
          if (i_scrub_done.cancelled) begin
            waiting_r[u] <= 1'b1;
          end else begin
            word_r[u]    <= step_r[u];
            step_r[u]    <= step_word(step_r[u], u);
            waiting_r[u] <= !walk_last[u];
          end
        end
        if (load && pick_r[u]) begin
          waiting_r[u] <= 1'b0;
          out_r[u]     <= 1'b1;
        end
        if (pass_end_r) waiting_r[u] <= has_words(u);
      end
    end
  end

  // The pass ends one cycle after the last walker went idle. The restart
  // keeps every walker busy in the next cycle, so a pass counts once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_end_r <= 1'b0;
    end else begin
      pass_end_r <= !pass_end_r && waiting_r == '0 && out_r == '0;
    end
  end

  assign o_pass = pass_end_r;

  // ---------------------------------------------------------------------------
  // Round-robin pick, one cycle ahead
  // ---------------------------------------------------------------------------
  // Two picks are worked out side by side, one for a cycle that loads pick_r
  // and one for a cycle that does not, so that load only selects between
  // them. A returned walker does not go through the round robin. It takes
  // the pick only if no waiting walker comes before it in turn.
  logic [  NUM_UNITS-1:0] after_load_r;
  logic [  NUM_UNITS-1:0] after_pick_r;
  logic [  NUM_UNITS-1:0] done_above;
  logic [2*NUM_UNITS-1:0] bids         [2];
  logic [2*NUM_UNITS-1:0] from_bids    [2];
  logic [2*NUM_UNITS-1:0] lowest       [2];
  logic [  NUM_UNITS-1:0] from_first   [2];
  logic [  NUM_UNITS-1:0] from_wrap    [2];
  logic [  NUM_UNITS-1:0] turn         [2];
  logic [  NUM_UNITS-1:0] grant        [2];
  logic [  NUM_UNITS-1:0] after_grant  [2];
  logic [  NUM_UNITS-1:0] ahead        [2];
  logic                   takeover     [2];
  logic [  NUM_UNITS-1:0] pick_next    [2];
  logic [  NUM_UNITS-1:0] after_next   [2];

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) done_above[u] = i_scrub_done.unit < UNIT_W'(u);
  end

  // Outcome 0 keeps the pick, outcome 1 loads it. The bids above the turn
  // come first, then every bid again from unit 0, so one prefix OR finds the
  // winner and the units ahead of it. A loaded pick is never above itself,
  // so only the wrapped copy has to leave it out.
  assign turn[0] = after_load_r;
  assign turn[1] = after_pick_r;
  assign bids[0] = {waiting_r, waiting_r & after_load_r};
  assign bids[1] = {waiting_r & ~pick_r, waiting_r & after_pick_r};

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      from_bids[k]   = prefix_or(bids[k]);
      from_first[k]  = from_bids[k][NUM_UNITS-1:0];
      from_wrap[k]   = from_bids[k][2*NUM_UNITS-1:NUM_UNITS];
      lowest[k]      = from_bids[k] & ~(from_bids[k] << 1);
      grant[k]       = lowest[k][NUM_UNITS-1:0] | lowest[k][2*NUM_UNITS-1:NUM_UNITS];
      after_grant[k] = (from_first[k][NUM_UNITS-1] ? from_first[k] : from_wrap[k]) << 1;
      ahead[k]       = (turn[k] & ~from_first[k]) | (~turn[k] & ~from_wrap[k]);
      takeover[k]    = (done_bid & ahead[k]) != '0;
      pick_next[k]   = takeover[k] ? done_bid : grant[k];
      after_next[k]  = takeover[k] ? done_above : after_grant[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r       <= '0;
      after_pick_r <= '0;
      after_load_r <= '0;
    end else begin
      pick_r       <= load ? pick_next[1] : pick_next[0];
      after_pick_r <= load ? after_next[1] : after_next[0];
      if (load) after_load_r <= after_pick_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // Two entries let a new word load while the head is still offered, since
  // load only sees the count at the start of the cycle. i_scrub_ready reaches
  // only the read side: the pointer, the count, the offer and the spacing.
  localparam int unsigned QUEUE_DEPTH = 2;

  logic  [       1:0] count_r;
  logic               read_ptr_r;
  logic               write_ptr;
  logic  [UNIT_W-1:0] entry_unit_r[QUEUE_DEPTH];
  word_t              entry_word_r[QUEUE_DEPTH];
  logic               out_valid_r;
  logic  [      15:0] hold_r;
  logic               issue;
  logic               spaced;
  logic  [       1:0] count_nxt;
  logic  [UNIT_W-1:0] pick_unit;
  word_t              pick_word;

  always_comb begin
    pick_unit = '0;
    pick_word = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (pick_r[u]) begin
        pick_unit = pick_unit | UNIT_W'(u);
        pick_word = pick_word | word_r[u];
      end
    end
  end

  assign load      = running && pick_r != '0 && count_r != 2'(QUEUE_DEPTH);
  assign write_ptr = read_ptr_r ^ count_r[0];
  assign issue     = out_valid_r && i_scrub_ready;
  assign count_nxt = count_r + 2'(load) - 2'(issue);

  always_ff @(posedge i_clk) begin
    if (load) begin
      entry_unit_r[write_ptr] <= pick_unit;
      entry_word_r[write_ptr] <= pick_word;
    end
  end

  // hold_r counts down the cycles before the next offer, so that two issues
  // are at least INTERVAL cycles apart; 0 and 1 both allow one per cycle
  assign spaced = issue ? i_interval <= 16'd1 : hold_r == '0;

  // A held offer stays. A new one needs the scrubber running.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= '0;
      read_ptr_r  <= 1'b0;
      out_valid_r <= 1'b0;
      hold_r      <= '0;
    end else begin
      count_r     <= count_nxt;
      read_ptr_r  <= read_ptr_r ^ issue;
      out_valid_r <= (out_valid_r && !issue) || (running && spaced && count_nxt != '0);
      if (issue) hold_r <= i_interval >= 16'd2 ? i_interval - 16'd2 : '0;
      else if (hold_r != '0) hold_r <= hold_r - 1'b1;
    end
  end

  always_comb begin
    o_scrub_op              = '0;
    o_scrub_op.unit         = entry_unit_r[read_ptr_r];
    o_scrub_op.op.scrub     = 1'b1;
    o_scrub_op.op.table_sel = entry_word_r[read_ptr_r].table_sel;
    o_scrub_op.op.gen       = entry_word_r[read_ptr_r].gen;
    o_scrub_op.op.stage     = entry_word_r[read_ptr_r].stage;
    o_scrub_op.op.index     = entry_word_r[read_ptr_r].index;
  end

  assign o_scrub_valid = out_valid_r;

  // ---------------------------------------------------------------------------
  // Position, log and events
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] position_of(input word_t word, input logic [UNIT_W-1:0] unit);
    return {word.table_sel, unit_tree(unit), 2'b00, word.gen, word.stage, word.index};
  endfunction

  logic [31:0] position_r;

  // position_r keeps the pick's word for when the queue is empty
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
    end else if (pick_r != '0) begin
      position_r <= position_of(pick_word, pick_unit);
    end
  end

  logic [31:0] head_position;

  assign head_position = position_of(entry_word_r[read_ptr_r], entry_unit_r[read_ptr_r]);
  assign o_position    = count_r != '0 ? head_position : position_r;

  logic report;

  assign report = i_scrub_done_valid && !i_scrub_done.cancelled &&
      (i_scrub_done.corrected || i_scrub_done.uncorrectable);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_log_valid <= 1'b0;
      o_event     <= '0;
    end else begin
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
  logic [16:0] since_issue_r;
  logic [15:0] issue_interval_r;
  logic        issued_r;
  logic [31:0] pushes_r;
  logic [31:0] pops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushes_r <= '0;
      pops_r   <= '0;
    end else begin
      pushes_r <= pushes_r + 32'(load);
      pops_r   <= pops_r + 32'(issue);
    end
  end

  // Cycles since the last issue and the interval in force at it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= 1'b0;
    end else if (issue) begin
      issued_r         <= 1'b1;
      since_issue_r    <= 17'd1;
      issue_interval_r <= i_interval;
    end else if (since_issue_r[16] == 1'b0) begin
      since_issue_r <= since_issue_r + 1'b1;
    end
  end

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

  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick_r));

  a_pick_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_r & ~waiting_r) == '0);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'(QUEUE_DEPTH));

  a_count_pushes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == pushes_r - pops_r);

  a_offer_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_scrub_valid |-> count_r != '0);

  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scrub_valid && issued_r |->
      since_issue_r >= (issue_interval_r > 16'd1 ? 17'(issue_interval_r) : 17'd1));

  a_issued_unit_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scrub_valid |-> ((out_r >> o_scrub_op.unit) & NUM_UNITS'(1)) != '0);

  a_pass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_end_r |-> waiting_r == '0 && out_r == '0);

  a_pass_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_pass |=> !o_pass);

  a_no_issue_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_enable && i_clear_done);

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_walker_check
    if (has_words(u)) begin : g_words
      a_step_next :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r[u] == step_word(
          word_r[u], u
      ));
    end
  end
`endif

endmodule
