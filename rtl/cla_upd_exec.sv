// Descriptor decode, checks and hand-over to cla_gen
//
// A descriptor moves through three steps: it is taken from the prefetch
// buffer, its static checks are registered, and it executes once the
// completion queue and the completion ring have room. Executing means
// reserving its completion and, for a table operation, handing the op to
// cla_gen. The generation check uses the generation that will be current
// when the op runs, so we count COMMITs handed over and not yet done.
module cla_upd_exec
  import cla_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned OVF_ENTRIES   = 256
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_ring_en,
    input  logic                      i_clear_done,
    input  logic                      i_resume,
    input  logic       [        15:0] i_cmd_size,
    input  logic       [        15:0] i_cpl_size,
    input  logic                      i_gen,
    input  logic       [         1:0] i_ecc_inject,
    output logic                      o_inject_clear,
    // Prefetch buffer
    output logic                      o_run,
    input  logic                      i_desc_valid,
    output logic                      o_desc_pop,
    input  desc_hdr_t                 i_desc_hdr,
    input  logic       [DATA_A_W-1:0] i_desc_data_a,
    input  logic       [DATA_B_W-1:0] i_desc_data_b,
    input  logic                      i_desc_err,
    input  logic       [        15:0] i_desc_index,
    // Ops to cla_gen
    output logic                      o_op_valid,
    input  logic                      i_op_ready,
    output host_op_t                  o_op,
    input  logic                      i_commit_done,
    // Completion queue
    input  logic                      i_cpl_room,
    output logic                      o_alloc,
    output cpl_t                      o_alloc_cpl,
    output logic                      o_alloc_wait,
    output logic                      o_alloc_rdbk,
    output logic                      o_alloc_read,
    output logic       [        63:0] o_alloc_rdbk_addr,
    output logic       [        51:0] o_alloc_page_next,
    output log_entry_t                o_alloc_log,
    input  logic                      i_cpl_err,
    input  log_code_e                 i_cpl_err_code,
    input  logic                      i_cpl_err_state,
    input  logic                      i_cpl_quiet,
    output logic                      o_restart,
    // Status
    output logic                      o_cons_inc,
    output logic                      o_halt,
    output logic                      o_halted,
    output logic       [         7:0] o_halt_code,
    output logic                      o_busy,
    output logic                      o_host_pending,
    output logic                      o_log_valid,
    output log_entry_t                o_log
);

  localparam int unsigned TREE_UNIT_W = UNIT_W;
  localparam logic [UNIT_W-1:0] ACTION_UNIT = UNIT_W'(action_unit(NUM_TREES));
  localparam logic [UNIT_W-1:0] CTR_UNIT = UNIT_W'(ctr_unit(NUM_TREES));
  localparam logic [UNIT_W-1:0] OVF_UNIT = UNIT_W'(ovf_unit(NUM_TREES));
  localparam int unsigned BUCKETS = buckets(NUM_TREES, BUCKET_STAGES);
  localparam int unsigned LEVELS = 1 << LEVEL_W;
  localparam int unsigned PENDING_W = 3;

  typedef enum logic [1:0] {
    S_IDLE,
    S_CHECK,
    S_ISSUE,
    S_HAND
  } state_e;

  function automatic logic [LEVELS-1:0][15:0] depth_table();
    logic [LEVELS-1:0][15:0] table_out;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      table_out[level] = 16'(level_depth(NODE_STAGES, level));
    end
    return table_out;
  endfunction

  localparam logic [LEVELS-1:0][15:0] LEVEL_DEPTH = depth_table();

  state_e                    state_r;
  // Reserved header bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  desc_hdr_t                 hdr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ DATA_A_W-1:0] data_a_r;
  logic      [ DATA_B_W-1:0] data_b_r;
  logic                      err_r;
  logic      [         15:0] index_r;

  status_e                   static_status_r;
  logic                      per_gen_r;
  logic                      is_commit_r;
  logic                      to_gen_r;
  logic                      takes_inject_r;
  logic                      is_read_r;
  host_op_t                  op_r;
  table_e                    log_table_r;
  logic      [         51:0] page_next_r;

  logic                      halted_r;
  logic      [          7:0] halt_code_r;
  logic                      resume_pending_r;
  logic      [PENDING_W-1:0] commits_r;
  logic                      gen_track_r;

  // Decode of the loaded descriptor
  logic                      known;
  logic                      tree_bad;
  logic                      level_bad;
  logic                      leaf_bad;
  logic                      bucket_stage_bad;
  logic                      bucket_bad;
  logic                      action_bad;
  logic                      ovf_bad;
  logic                      copy_bad;
  logic                      no_word;
  logic                      per_gen_table;
  logic                      range_bad;
  logic      [   UNIT_W-1:0] tree_unit;
  logic      [   UNIT_W-1:0] bucket_unit;
  host_op_t                  op_build;
  table_e                    log_table;

  // Issue step
  logic                      run;
  logic                      gen_now;
  status_e                   status;
  logic                      execute;
  logic                      desc_error;
  logic                      fetch_error;
  logic                      issue_commit;

  // Static checks
  assign known = hdr_r.opcode <= OP_TBL_RD;
  assign tree_bad = 32'(hdr_r.tree) >= NUM_TREES;
  assign level_bad = 32'(hdr_r.stage) >= NODE_STAGES || hdr_r.index >= LEVEL_DEPTH[hdr_r.stage];
  assign leaf_bad = 32'(hdr_r.index) >= LEAVES_PER_TREE;
  assign bucket_stage_bad = 32'(hdr_r.stage) >= BUCKET_STAGES;
  assign bucket_bad = 32'(hdr_r.index) >= BUCKETS;
  assign action_bad = 32'(hdr_r.index) >= ACTIONS;

  // Without a bank every overflow address is out of range
  if (OVF_ENTRIES == 0) begin : g_no_bank
    assign ovf_bad = 1'b1;
  end else begin : g_bank
    assign ovf_bad = 32'(hdr_r.index) >= OVF_ENTRIES;
  end

  assign copy_bad = hdr_r.stage != CTR_COPY_A && hdr_r.stage != CTR_COPY_B;
  assign no_word = !hdr_r.write_a && !hdr_r.write_b;
  assign per_gen_table = log_table_r inside {TBL_BASE, TBL_ROOT, TBL_VIS};

  // Counters share the action index range
  always_comb begin
    range_bad = 1'b0;
    case (hdr_r.opcode)
      OP_NODE_WR: range_bad = tree_bad || level_bad || no_word;
      OP_LEAF_WR: range_bad = tree_bad || leaf_bad;
      OP_RULE_WR:
      range_bad = tree_bad || (hdr_r.write_a && bucket_stage_bad) || bucket_bad || no_word;
      OP_ROOT_WR: range_bad = tree_bad;
      OP_OVF_WR: range_bad = ovf_bad || no_word;
      OP_ACT_WR: range_bad = action_bad;
      OP_CTR_RD: range_bad = action_bad;
      OP_TBL_RD: begin
        case (hdr_r.table_sel)
          TBL_NODE, TBL_BASE: range_bad = tree_bad || level_bad;
          TBL_LEAF:           range_bad = tree_bad || leaf_bad;
          TBL_ROOT:           range_bad = tree_bad;
          TBL_SLOT:           range_bad = tree_bad || bucket_stage_bad || bucket_bad;
          TBL_VIS:            range_bad = tree_bad || bucket_bad;
          TBL_ACTION:         range_bad = action_bad;
          TBL_OVF:            range_bad = ovf_bad;
          TBL_COUNTER:        range_bad = action_bad || copy_bad;
          default:            range_bad = 1'b1;
        endcase
        range_bad = range_bad || hdr_r.rdbk_addr[3:0] != '0;
      end
      default: ;
    endcase
  end

  // Unit numbers and the op
  assign tree_unit   = UNIT_W'(hdr_r.tree);
  assign bucket_unit = UNIT_W'(NUM_TREES) + UNIT_W'(hdr_r.tree);

  always_comb begin
    op_build              = '0;
    op_build.op.data_a    = data_a_r;
    op_build.op.data_b    = data_b_r;
    op_build.op.index     = hdr_r.index;
    op_build.op.stage     = hdr_r.stage;
    op_build.op.gen       = hdr_r.gen;
    op_build.op.table_sel = TBL_NODE;
    log_table             = TBL_NODE;
    case (hdr_r.opcode)
      OP_NODE_WR: begin
        op_build.unit       = tree_unit;
        op_build.op.write_a = hdr_r.write_a;
        op_build.op.write_b = hdr_r.write_b;
        log_table           = hdr_r.write_a ? TBL_NODE : TBL_BASE;
      end
      OP_LEAF_WR: begin
        op_build.unit         = tree_unit;
        op_build.op.table_sel = TBL_LEAF;
        op_build.op.write_a   = 1'b1;
        log_table             = TBL_LEAF;
      end
      OP_RULE_WR: begin
        op_build.unit         = bucket_unit;
        op_build.op.table_sel = TBL_SLOT;
        op_build.op.write_a   = hdr_r.write_a;
        op_build.op.write_b   = hdr_r.write_b;
        log_table             = hdr_r.write_a ? TBL_SLOT : TBL_VIS;
      end
      OP_ROOT_WR: begin
        op_build.unit         = tree_unit;
        op_build.op.table_sel = TBL_ROOT;
        op_build.op.write_b   = 1'b1;
        log_table             = TBL_ROOT;
      end
      OP_OVF_WR: begin
        op_build.unit         = OVF_UNIT;
        op_build.op.table_sel = TBL_OVF;
        op_build.op.write_a   = hdr_r.write_a;
        op_build.op.write_b   = hdr_r.write_b;
        log_table             = TBL_OVF;
      end
      OP_ACT_WR: begin
        op_build.unit         = ACTION_UNIT;
        op_build.op.table_sel = TBL_ACTION;
        op_build.op.write_a   = 1'b1;
        log_table             = TBL_ACTION;
      end
      OP_COMMIT: begin
        op_build.commit = 1'b1;
      end
      OP_CTR_RD: begin
        op_build.unit         = CTR_UNIT;
        op_build.op.table_sel = TBL_COUNTER;
        op_build.op.stage     = CTR_BOTH;
        op_build.op.read      = 1'b1;
        op_build.op.clear     = hdr_r.clear;
        log_table             = TBL_COUNTER;
      end
      OP_TBL_RD: begin
        op_build.op.table_sel = hdr_r.table_sel;
        op_build.op.read      = 1'b1;
        log_table             = hdr_r.table_sel;
        case (hdr_r.table_sel)
          TBL_SLOT, TBL_VIS: op_build.unit = bucket_unit;
          TBL_ACTION:        op_build.unit = ACTION_UNIT;
          TBL_OVF:           op_build.unit = OVF_UNIT;
          TBL_COUNTER:       op_build.unit = CTR_UNIT;
          default:           op_build.unit = tree_unit;
        endcase
      end
      default: ;
    endcase
  end

  // Issue decision
  assign run = i_ring_en && !halted_r && i_clear_done && i_cmd_size >= 16'd2 && i_cpl_size >= 16'd2;
  assign gen_now = commits_r == '0 ? i_gen : gen_track_r;

  always_comb begin
    status = static_status_r;
    if (static_status_r == ST_OK && per_gen_r && hdr_r.gen == gen_now) status = ST_LIVE_GEN;
  end

  // A completion error in this cycle stops execution as well
  assign fetch_error = state_r == S_ISSUE && run && !i_cpl_err && err_r;
  assign execute = state_r == S_ISSUE && run && !i_cpl_err && !err_r && i_cpl_room;
  assign desc_error = execute && status inside {ST_OPCODE, ST_RANGE, ST_LIVE_GEN};
  assign issue_commit = execute && status == ST_OK && is_commit_r;

  // Sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= S_IDLE;
      halted_r         <= 1'b0;
      halt_code_r      <= '0;
      resume_pending_r <= 1'b0;
      commits_r        <= '0;
      gen_track_r      <= 1'b0;
    end else begin
      case (state_r)
        S_IDLE:  if (run && i_desc_valid) state_r <= S_CHECK;
        S_CHECK: state_r <= run ? S_ISSUE : S_IDLE;
        S_ISSUE: begin
          if (!run || fetch_error || desc_error) begin
            state_r <= S_IDLE;
          end else if (execute) begin
            state_r <= status == ST_OK && to_gen_r ? S_HAND : S_IDLE;
          end
        end
        S_HAND:  if (i_op_ready) state_r <= S_IDLE;
        default: state_r <= S_IDLE;
      endcase

      // Halts and resume
      if (!halted_r && (desc_error || fetch_error || i_cpl_err)) begin
        halted_r <= 1'b1;
        if (i_cpl_err) begin
          halt_code_r <= i_cpl_err_code;
        end else if (fetch_error) begin
          halt_code_r <= LOG_FETCH_AXI;
        end else begin
          halt_code_r <= status;
        end
      end else if (o_restart) begin
        halted_r    <= 1'b0;
        halt_code_r <= '0;
      end

      if (o_restart || !halted_r) begin
        resume_pending_r <= 1'b0;
      end else if (i_resume) begin
        resume_pending_r <= 1'b1;
      end

      // Generation after every COMMIT handed over
      commits_r   <= commits_r + PENDING_W'(issue_commit) - PENDING_W'(i_commit_done);
      gen_track_r <= issue_commit ? !gen_now : gen_now;
    end
  end

  // Page after a readback block's page, as a carry select over three parts.
  // Synthesis built the 52-bit increment as one ripple chain, which missed
  // the clock by 39.4 ps on the 20-level build.
  function automatic logic [51:0] page_after(input logic [51:0] page);
    logic [17:0] low;
    logic [17:0] middle;
    logic [15:0] high;
    logic        low_full;
    logic        middle_full;
    {high, middle, low} = page;
    low_full    = &low;
    middle_full = &middle;
    return {low_full && middle_full ? high + 16'd1 : high, low_full ? middle + 18'd1 : middle,
            low + 18'd1};
  endfunction

  // Location of the word a read reports, from the table kind. Fields that
  // the table does not have are ignored by the checks, so they may hold
  // anything and must stay out of the log.
  logic [        3:0] word_tree;
  logic [LEVEL_W-1:0] word_stage;
  logic               word_gen;
  logic [       15:0] word_index;
  logic [        3:0] word_tree_r;
  logic [LEVEL_W-1:0] word_stage_r;
  logic               word_gen_r;
  logic [       15:0] word_index_r;

  always_comb begin
    word_tree  = 4'(hdr_r.tree);
    word_stage = '0;
    word_index = hdr_r.index;
    case (log_table)
      TBL_NODE, TBL_BASE, TBL_SLOT: word_stage = hdr_r.stage;
      TBL_ROOT:                     word_index = '0;
      TBL_ACTION:                   word_tree = '0;
      TBL_OVF:                      word_tree = 4'(NUM_TREES);
      TBL_COUNTER: begin
        word_tree  = '0;
        word_stage = hdr_r.opcode == OP_CTR_RD ? CTR_BOTH : hdr_r.stage;
      end
      default:                      ;
    endcase
  end

  assign word_gen = log_table inside {TBL_BASE, TBL_ROOT, TBL_VIS} && hdr_r.gen;

  // Descriptor and check registers
  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && run && i_desc_valid) begin
      hdr_r    <= i_desc_hdr;
      data_a_r <= i_desc_data_a;
      data_b_r <= i_desc_data_b;
      err_r    <= i_desc_err;
      index_r  <= i_desc_index;
    end
    if (state_r == S_CHECK) begin
      if (!known) begin
        static_status_r <= ST_OPCODE;
      end else if (range_bad) begin
        static_status_r <= ST_RANGE;
      end else begin
        static_status_r <= ST_OK;
      end
      per_gen_r <= (hdr_r.opcode inside {OP_NODE_WR, OP_RULE_WR, OP_OVF_WR} && hdr_r.write_b) ||
          hdr_r.opcode == OP_ROOT_WR;
      is_commit_r <= hdr_r.opcode == OP_COMMIT;
      to_gen_r <= hdr_r.opcode inside {OP_NODE_WR, OP_LEAF_WR, OP_RULE_WR, OP_ROOT_WR, OP_OVF_WR,
                                       OP_ACT_WR, OP_COMMIT, OP_CTR_RD, OP_TBL_RD};
      takes_inject_r <= hdr_r.opcode inside {OP_NODE_WR, OP_LEAF_WR, OP_RULE_WR, OP_ROOT_WR,
                                             OP_OVF_WR, OP_ACT_WR, OP_CTR_RD};
      is_read_r <= hdr_r.opcode inside {OP_CTR_RD, OP_TBL_RD};
      op_r <= op_build;
      log_table_r <= log_table;
      word_tree_r <= word_tree;
      word_stage_r <= word_stage;
      word_gen_r <= word_gen;
      word_index_r <= word_index;
      page_next_r <= page_after(hdr_r.rdbk_addr[63:12]);
    end
    if (execute) begin
      op_r.op.inject <= takes_inject_r && i_ecc_inject inside {2'd1, 2'd2} ?
          inject_e'(i_ecc_inject) : INJECT_NONE;
    end
  end

  assign o_run = run;
  assign o_desc_pop = state_r == S_IDLE && run && i_desc_valid;
  assign o_inject_clear = execute && status == ST_OK && takes_inject_r &&
      i_ecc_inject inside {2'd1, 2'd2};

  // Ops
  assign o_op_valid = state_r == S_HAND;
  assign o_op = op_r;

  // Completion reservation
  always_comb begin
    o_alloc_cpl            = '0;
    o_alloc_cpl.desc_index = index_r;
    o_alloc_cpl.opcode     = hdr_r.opcode;
    o_alloc_cpl.status     = status;
    o_alloc_log            = '0;
    o_alloc_log.code       = LOG_READ_ECC;
    o_alloc_log.tree       = word_tree_r;
    o_alloc_log.table_sel  = log_table_r;
    o_alloc_log.stage      = word_stage_r;
    o_alloc_log.gen        = word_gen_r;
    o_alloc_log.index      = word_index_r;
    o_alloc_log.desc_index = index_r;
  end

  assign o_alloc = execute;
  assign o_alloc_wait = status == ST_OK && to_gen_r;
  assign o_alloc_rdbk = status == ST_OK && hdr_r.opcode == OP_TBL_RD;
  assign o_alloc_read = status == ST_OK && is_read_r;
  assign o_alloc_rdbk_addr = hdr_r.rdbk_addr;
  assign o_alloc_page_next = page_next_r;
  assign o_restart = halted_r && resume_pending_r && !i_cpl_err &&
      (!i_cpl_err_state || i_cpl_quiet);

  // Status and log
  assign o_cons_inc = execute && !desc_error;
  assign o_halt = !halted_r && (desc_error || fetch_error || i_cpl_err);
  assign o_halted = halted_r;
  assign o_halt_code = halt_code_r;
  assign o_busy = state_r != S_IDLE || commits_r != '0;
  assign o_host_pending = state_r != S_IDLE || i_desc_valid;

  // A refused descriptor is logged with its own fields
  always_comb begin
    o_log            = '0;
    o_log.code       = log_code_e'(status);
    o_log.tree       = 4'(hdr_r.tree);
    o_log.table_sel  = log_table_r;
    o_log.stage      = hdr_r.stage;
    o_log.gen        = per_gen_table && hdr_r.gen;
    o_log.index      = hdr_r.index;
    o_log.desc_index = index_r;
    if (fetch_error) begin
      o_log            = '0;
      o_log.code       = LOG_FETCH_AXI;
      o_log.desc_index = index_r;
    end
  end

  assign o_log_valid = desc_error || fetch_error;

  // Assertions
`ifndef SYNTHESIS
  if (NUM_TREES < 1 || NUM_TREES > MAX_TREES) begin : g_bad_trees
    $error("cla_upd_exec: NUM_TREES out of range");
  end
  if (NODE_STAGES < 4 || NODE_STAGES > MAX_NODE_STAGES || NODE_STAGES > LEVELS) begin : g_bad_levels
    $error("cla_upd_exec: NODE_STAGES out of range");
  end
  if (TREE_UNIT_W < $clog2(num_units(NUM_TREES))) begin : g_bad_unit
    $error("cla_upd_exec: unit number too narrow");
  end

  a_op_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_op_valid && !i_op_ready |=> o_op_valid && $stable(
      o_op
  ));

  a_commits_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commits_r <= PENDING_W'(4));

  a_commit_done_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_done |-> commits_r != '0);

  // cla_gen shows C switched once the last pending COMMIT is done
  a_gen_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && commits_r == PENDING_W'(1) && i_commit_done && !issue_commit |=> i_gen == gen_track_r);

  // The page after a readback block is added up in the check step, so the
  // completion queue only stores it
  a_page_next_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_ISSUE |-> page_next_r == hdr_r.rdbk_addr[63:12] + 52'd1);

  a_no_execute_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) execute |-> !halted_r);
`endif

endmodule
