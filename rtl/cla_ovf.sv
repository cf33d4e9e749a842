// Overflow bank
//
// Every entry sits in flops and meets every key. The first compare cycle
// registers the chunk compares and fields of each entry, the second
// folds the match and keeps the better of each pair, and further pair levels
// follow at one a cycle. A delay line then holds the bank's best until the
// trees' bests reach the resolver. Table operations go through one write port
// and one read mux over all entries, one at a time.
//
// Correction: each entry keeps a corrected copy of its slot word, loaded at
// every edge from the correction of the stored word, or from the corrected
// write bus with a written word. The compare cycle starts from that copy, so
// correction and compare sit in different cycles at no cost in latency. A
// flop upset shows in the copy from the next edge on.
module cla_ovf
  import cla_pkg::*;
  import cla_ecc_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned OVF_ENTRIES   = 256
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic                 i_gen,
    input  logic     [KEY_W-1:0] i_key,
    output best_t                o_best,
    input  logic                 i_acc_valid,
    input  acc_op_t              i_acc_op,
    output logic                 o_acc_ready,
    input  logic                 i_acc_cancel,
    output logic                 o_ret_valid,
    output acc_ret_t             o_ret,
    output logic                 o_clear_done
);

  localparam int unsigned LATENCY = tree_lat(NODE_STAGES) + bkt_lat(BUCKET_STAGES);
  localparam int unsigned ENTRY_SLOTS = OVF_ENTRIES > 0 ? OVF_ENTRIES : 1;
  localparam int unsigned INDEX_W = ENTRY_SLOTS > 1 ? $clog2(ENTRY_SLOTS) : 1;
  localparam int unsigned PAIRS = (ENTRY_SLOTS + 1) / 2;
  localparam int unsigned SLOT_WORD_W = ecc_word_w(SLOT_W);
  localparam int unsigned VIS_WORD_W = ecc_word_w(1);

  // Level 0 holds the pairs of entries, each further level the pairs of the one before
  function automatic int unsigned level_width(input int unsigned level);
    int unsigned width;
    width = PAIRS;
    for (int unsigned k = 0; k < level; k++) width = (width + 1) / 2;
    return width;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels;
    levels = 0;
    while (level_width(levels) > 1) levels++;
    return levels;
  endfunction

  function automatic int unsigned level_off(input int unsigned level);
    int unsigned off;
    off = 0;
    for (int unsigned k = 0; k < level; k++) off += level_width(k);
    return off;
  endfunction

  localparam int unsigned LEVELS = tree_levels();
  localparam int unsigned NODES = level_off(LEVELS + 1);

  // Cycles after i_valid: key register, first compare, pairs, then one per level
  localparam int unsigned RESULT_CYCLE = 3 + LEVELS;
  localparam int unsigned OUT_DELAY = LATENCY - RESULT_CYCLE;

  typedef struct packed {
    logic                    hit;
    logic [PRIO_W-1:0]       prio;
    logic [RULE_ID_W-1:0]    rule_id;
    logic [ACTION_IDX_W-1:0] action;
  } candidate_t;

  // The first uncorrectable entry, else the first corrected one
  typedef struct packed {
    logic                  error;
    logic                  corrected;
    logic [INDEX_W-1:0]    index;
    logic [SYNDROME_W-1:0] syndrome;
  } fault_t;

  localparam int unsigned ORDER_W = PRIO_W + RULE_ID_W;
  localparam int unsigned HALF_W = ORDER_W / 2;

  // Greater-than over a parallel prefix of per-bit flags, so the depth grows
  // with log2 of the width. Synthesis turned a plain compare into a ripple
  // chain that missed the clock.
  function automatic logic greater(input logic [HALF_W-1:0] a, input logic [HALF_W-1:0] b);
    logic [HALF_W-1:0] gt;
    logic [HALF_W-1:0] eq;
    gt = a & ~b;
    eq = ~(a ^ b);
    for (int span = 1; span < int'(HALF_W); span *= 2) begin
      for (int i = 0; i + span < int'(HALF_W); i += 2 * span) begin
        gt[i] = gt[i+span] || (eq[i+span] && gt[i]);
        eq[i] = eq[i+span] && eq[i];
      end
    end
    return gt[0];
  endfunction

  // The first wins with the lowest {prio, rule_id} among hits and on a tie.
  // Both halves compare at once and combine at the end, where the late hit
  // flags join.
  function automatic logic first_wins(input logic first_hit, input logic [ORDER_W-1:0] first_order,
                                      input logic second_hit,
                                      input logic [ORDER_W-1:0] second_order);
    logic high_greater;
    logic high_equal;
    logic low_greater;
    logic order_greater;
    high_greater  = greater(first_order[ORDER_W-1-:HALF_W], second_order[ORDER_W-1-:HALF_W]);
    high_equal    = first_order[ORDER_W-1-:HALF_W] == second_order[ORDER_W-1-:HALF_W];
    low_greater   = greater(first_order[HALF_W-1:0], second_order[HALF_W-1:0]);
    order_greater = high_greater || (high_equal && low_greater);
    return (first_hit && !second_hit) || (first_hit == second_hit && !order_greater);
  endfunction

  function automatic candidate_t best_of_2(input candidate_t first, input candidate_t second);
    logic [ORDER_W-1:0] first_order;
    logic [ORDER_W-1:0] second_order;
    first_order  = {first.prio, first.rule_id};
    second_order = {second.prio, second.rule_id};
    return first_wins(first.hit, first_order, second.hit, second_order) ? first : second;
  endfunction

  // The flags gather over both, the index and syndrome come from one
  function automatic fault_t fault_of_2(input fault_t first, input fault_t second);
    fault_t picked;
    picked = first.error || (first.corrected && !second.error) ? first : second;
    picked.error = first.error || second.error;
    picked.corrected = first.corrected || second.corrected;
    return picked;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup line
  // ---------------------------------------------------------------------------
  logic [RESULT_CYCLE:1] look_valid_r;
  logic [RESULT_CYCLE:1] look_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) look_valid_r <= '0;
    else look_valid_r <= {look_valid_r[RESULT_CYCLE-1:1], i_valid};
    look_gen_r <= {look_gen_r[RESULT_CYCLE-1:1], i_gen};
  end

  candidate_t final_best;
  fault_t     final_fault;

  // ---------------------------------------------------------------------------
  // Bank
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ACC_IDLE       = 3'd0,
    ACC_WRITE      = 3'd1,
    ACC_READ       = 3'd2,
    ACC_CHECK      = 3'd3,
    ACC_WRITE_BACK = 3'd4,
    ACC_RETURN     = 3'd5
  } acc_state_e;

  acc_state_e state_r;
  logic       clear_done_r;
  logic       acc_load;

  assign acc_load = i_acc_valid && o_acc_ready;

  if (OVF_ENTRIES > 0) begin : g_bank
    // Fields that the bank never looks at
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_op;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_op = ^{i_acc_op.data_a[DATA_A_W-1:SLOT_W], i_acc_op.data_b[DATA_B_W-1:1],
                         i_acc_op.index[15:INDEX_W], i_acc_op.stage, i_acc_op.clear,
                         i_acc_op.table_sel};

    // -------------------------------------------------------------------------
    // Memory clear and the entry select
    // -------------------------------------------------------------------------
    // The clear walks the one-hot select over the bank and writes one zero
    // entry a cycle through the write port, so no storage flop needs a reset.
    // It ends long before the SRAM clears of the other units.
    logic                   clearing_r;
    logic [ENTRY_SLOTS-1:0] select_r;
    logic [ENTRY_SLOTS-1:0] select_load;
    logic [ENTRY_SLOTS-1:0] select_next;

    if (ENTRY_SLOTS > 1) begin : g_walk
      assign select_next = {select_r[ENTRY_SLOTS-2:0], 1'b0};
    end else begin : g_single
      assign select_next = 1'b0;
    end

    always_comb begin
      select_load = '0;
      for (int e = 0; e < int'(ENTRY_SLOTS); e++) begin
        select_load[e] = i_acc_op.index[INDEX_W-1:0] == INDEX_W'(e);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        clearing_r   <= 1'b1;
        clear_done_r <= 1'b0;
        select_r     <= ENTRY_SLOTS'(1);
      end else if (clearing_r) begin
        select_r <= select_next;
        if (select_r[ENTRY_SLOTS-1]) begin
          clearing_r   <= 1'b0;
          clear_done_r <= 1'b1;
        end
      end else if (acc_load) begin
        select_r <= select_load;
      end
    end

    // -------------------------------------------------------------------------
    // Access register
    // -------------------------------------------------------------------------
    // The write register holds data bits and the injected flips, and the
    // encoder sits on the write bus. A scrub then only corrects in its check
    // cycle and encodes on the way back.
    logic              op_writes;
    logic [       1:0] op_vis;
    logic [       1:0] flip;
    logic              scrub_r;
    logic [SLOT_W-1:0] write_data_r;
    logic [       1:0] write_vis_data_r;
    logic [       1:0] write_flip_r;

    assign op_writes = !i_acc_op.read && !i_acc_op.scrub;
    assign op_vis = {2{op_writes && i_acc_op.write_b}} & {i_acc_op.gen, !i_acc_op.gen};

    // Injected errors flip stored bit 0, or bits 0 and 1
    assign flip[0] = i_acc_op.inject == INJECT_SINGLE || i_acc_op.inject == INJECT_DOUBLE;
    assign flip[1] = i_acc_op.inject == INJECT_DOUBLE;

    // Read, correction and write-back
    logic [        SLOT_WORD_W-1:0]                     read_slot;
    logic [                    1:0][    VIS_WORD_W-1:0] read_vis;
    logic [        SLOT_WORD_W-1:0]                     read_slot_r;
    logic [                    1:0][    VIS_WORD_W-1:0] read_vis_r;
    logic [ecc_check_w(SLOT_W)-1:0]                     read_syndrome;
    logic [             SLOT_W-1:0]                     read_data;
    logic                                               read_corrected;
    logic                                               read_uncorrectable;
    logic [         SYNDROME_W-1:0]                     read_slot_syndrome;
    logic [                    1:0][ecc_check_w(1)-1:0] read_vis_syndrome;
    logic [                    1:0]                     read_vis_bit;
    logic [                    1:0]                     read_vis_corrected;
    logic [                    1:0]                     read_vis_uncorrectable;

    cla_ecc_syn #(
        .DATA_W(SLOT_W)
    ) u_read_syn (
        .i_word    (read_slot_r),
        .o_syndrome(read_syndrome)
    );

    cla_ecc_fix #(
        .DATA_W(SLOT_W)
    ) u_read_fix (
        .i_word         (read_slot_r),
        .i_syndrome     (read_syndrome),
        .o_data         (read_data),
        .o_corrected    (read_corrected),
        .o_uncorrectable(read_uncorrectable)
    );

    cla_ovf_syndrome #(
        .DATA_W(SLOT_W)
    ) u_read_report (
        .i_syndrome(read_syndrome),
        .o_syndrome(read_slot_syndrome)
    );

    for (genvar g = 0; g < 2; g++) begin : g_read_vis
      cla_ecc_syn #(
          .DATA_W(1)
      ) u_syn (
          .i_word    (read_vis_r[g]),
          .o_syndrome(read_vis_syndrome[g])
      );

      cla_ecc_fix #(
          .DATA_W(1)
      ) u_fix (
          .i_word         (read_vis_r[g]),
          .i_syndrome     (read_vis_syndrome[g]),
          .o_data         (read_vis_bit[g:g]),
          .o_corrected    (read_vis_corrected[g]),
          .o_uncorrectable(read_vis_uncorrectable[g])
      );
    end

    // Readback word and flags, reported like a lookup: slot word, then
    // visibility of generation 0, then of generation 1
    acc_ret_t       read_ret;
    logic           any_uncorrectable;
    logic           any_corrected;
    logic           slot_back;
    logic     [1:0] vis_back;

    assign any_uncorrectable = read_uncorrectable || (|read_vis_uncorrectable);
    assign any_corrected = read_corrected || (|read_vis_corrected);
    assign slot_back = read_corrected && !read_uncorrectable;
    assign vis_back = read_vis_corrected & ~read_vis_uncorrectable;

    always_comb begin
      read_ret = '0;
      read_ret.data[SLOT_W-1:0] = read_data;
      read_ret.data[OVF_VIS_OFF] = read_vis_bit[0];
      read_ret.data[OVF_VIS_OFF+1] = read_vis_bit[1];
      read_ret.corrected = any_corrected;
      read_ret.uncorrectable = any_uncorrectable;
      if (any_uncorrectable) begin
        if (read_uncorrectable) read_ret.syndrome = read_slot_syndrome;
        else if (read_vis_uncorrectable[0]) read_ret.syndrome = SYNDROME_W'(read_vis_syndrome[0]);
        else read_ret.syndrome = SYNDROME_W'(read_vis_syndrome[1]);
      end else if (any_corrected) begin
        if (read_corrected) read_ret.syndrome = read_slot_syndrome;
        else if (read_vis_corrected[0]) read_ret.syndrome = SYNDROME_W'(read_vis_syndrome[0]);
        else read_ret.syndrome = SYNDROME_W'(read_vis_syndrome[1]);
      end
    end

    // State
    acc_ret_t ret_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r <= ACC_IDLE;
      end else begin
        case (state_r)
          ACC_IDLE: begin
            if (acc_load) state_r <= op_writes ? ACC_WRITE : ACC_READ;
          end
          ACC_WRITE: state_r <= ACC_RETURN;
          ACC_READ: state_r <= scrub_r && i_acc_cancel ? ACC_RETURN : ACC_CHECK;
          ACC_CHECK: begin
            state_r <= scrub_r && (slot_back || (|vis_back)) ? ACC_WRITE_BACK : ACC_RETURN;
          end
          ACC_WRITE_BACK: state_r <= ACC_RETURN;
          default: state_r <= ACC_IDLE;
        endcase
      end
    end

    always_ff @(posedge i_clk) begin
      read_slot_r <= read_slot;
      read_vis_r  <= read_vis;
      if (acc_load) begin
        scrub_r          <= i_acc_op.scrub;
        write_data_r     <= i_acc_op.data_a[SLOT_W-1:0];
        write_vis_data_r <= {2{i_acc_op.data_b[0]}};
        write_flip_r     <= flip;
        ret_r            <= '0;
      end else if (state_r == ACC_READ && scrub_r && i_acc_cancel) begin
        ret_r.cancelled <= 1'b1;
      end else if (state_r == ACC_CHECK) begin
        write_data_r     <= read_data;
        write_vis_data_r <= read_vis_bit;
        write_flip_r     <= 2'b00;
        ret_r            <= read_ret;
      end
    end

    assign o_acc_ready = clear_done_r && state_r == ACC_IDLE;
    assign o_ret_valid = state_r == ACC_RETURN;
    assign o_ret       = ret_r;

    // -------------------------------------------------------------------------
    // Entries
    // -------------------------------------------------------------------------
    logic       [        SLOT_WORD_W-1:0]                 bus_slot_word;
    logic       [ecc_check_w(SLOT_W)-1:0]                 bus_slot_syndrome;
    logic       [                    1:0][VIS_WORD_W-1:0] bus_vis_word;
    logic       [              KEY_W-1:0]                 key_r;
    logic       [        SLOT_WORD_W-1:0]                 entry_slot_word        [OVF_ENTRIES];
    logic       [                    1:0][VIS_WORD_W-1:0] entry_vis_word         [OVF_ENTRIES];
    candidate_t                                           entry_best             [OVF_ENTRIES];
    fault_t                                               entry_fault            [OVF_ENTRIES];

    logic       [        SLOT_WORD_W-1:0]                 write_slot_word;
    logic       [        SLOT_WORD_W-1:0]                 slot_flip;
    logic       [ecc_check_w(SLOT_W)-1:0]                 flip_syndrome;
    logic       [                    1:0][VIS_WORD_W-1:0] write_vis_word;
    logic       [             SLOT_W-1:0]                 bus_slot_data;
    logic                                                 bus_slot_corrected;
    logic                                                 bus_slot_uncorrectable;
    logic       [         SYNDROME_W-1:0]                 bus_slot_report;

    cla_ecc_enc #(
        .DATA_W(SLOT_W)
    ) u_slot_enc (
        .i_data(write_data_r),
        .o_word(write_slot_word)
    );

    for (genvar g = 0; g < 2; g++) begin : g_vis_enc
      logic [VIS_WORD_W-1:0] encoded;

      cla_ecc_enc #(
          .DATA_W(1)
      ) u_enc (
          .i_data(write_vis_data_r[g:g]),
          .o_word(encoded)
      );

      assign write_vis_word[g] = encoded ^ VIS_WORD_W'(write_flip_r);
    end

    // The syndrome of an encoded word with flips is that of the flips alone,
    // which reduces to a few constants
    assign slot_flip = SLOT_WORD_W'(write_flip_r);

    cla_ecc_syn #(
        .DATA_W(SLOT_W)
    ) u_flip_syn (
        .i_word    (slot_flip),
        .o_syndrome(flip_syndrome)
    );

    // The clear stores zero words, whose check bits are zero too
    assign bus_slot_word = clearing_r ? '0 : write_slot_word ^ slot_flip;
    assign bus_slot_syndrome = clearing_r ? '0 : flip_syndrome;
    assign bus_vis_word = clearing_r ? '0 : write_vis_word;

    // Corrected form of the bus word for the entries' copies. Only the two
    // flip bits feed the correction, so it stays shallow.
    cla_ecc_fix #(
        .DATA_W(SLOT_W)
    ) u_bus_fix (
        .i_word         (bus_slot_word),
        .i_syndrome     (bus_slot_syndrome),
        .o_data         (bus_slot_data),
        .o_corrected    (bus_slot_corrected),
        .o_uncorrectable(bus_slot_uncorrectable)
    );

    cla_ovf_syndrome #(
        .DATA_W(SLOT_W)
    ) u_bus_report (
        .i_syndrome(bus_slot_syndrome),
        .o_syndrome(bus_slot_report)
    );

    always_ff @(posedge i_clk) begin
      key_r <= i_key;
    end

    // Every entry registers its own write enables a cycle ahead of the write.
    // Taken from select_r, the enable of some 450 flops sat behind a select
    // line that also drives the read mux.
    for (genvar e = 0; e < OVF_ENTRIES; e++) begin : g_entry
      logic       write_slot_r;
      logic [1:0] write_vis_r;
      logic       write_slot;
      logic [1:0] write_vis;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          write_slot_r <= e == 0;
          write_vis_r  <= {2{e == 0}};
        end else if (clearing_r) begin
          write_slot_r <= select_next[e];
          write_vis_r  <= {2{select_next[e]}};
        end else if (acc_load) begin
          write_slot_r <= select_load[e] && op_writes && i_acc_op.write_a;
          write_vis_r  <= {2{select_load[e]}} & op_vis;
        end else if (state_r == ACC_CHECK) begin
          write_slot_r <= select_r[e] && scrub_r && slot_back;
          write_vis_r  <= {2{select_r[e] && scrub_r}} & vis_back;
        end else begin
          write_slot_r <= 1'b0;
          write_vis_r  <= 2'b00;
        end
      end

      assign write_slot = write_slot_r;
      assign write_vis  = write_vis_r;

      logic                    hit;
      logic [      PRIO_W-1:0] prio;
      logic [   RULE_ID_W-1:0] rule_id;
      logic [ACTION_IDX_W-1:0] action;
      logic                    error;
      logic                    corrected;
      logic [  SYNDROME_W-1:0] syndrome;

      cla_ovf_entry u_entry (
          .i_clk               (i_clk),
          .i_gen               (look_gen_r[1]),
          .i_key               (key_r),
          .i_write_slot        (write_slot),
          .i_write_vis         (write_vis),
          .i_slot_word         (bus_slot_word),
          .i_slot_data         (bus_slot_data),
          .i_slot_corrected    (bus_slot_corrected),
          .i_slot_uncorrectable(bus_slot_uncorrectable),
          .i_slot_report       (bus_slot_report),
          .i_vis_word          (bus_vis_word),
          .o_slot_word         (entry_slot_word[e]),
          .o_vis_word          (entry_vis_word[e]),
          .o_hit               (hit),
          .o_prio              (prio),
          .o_rule_id           (rule_id),
          .o_action            (action),
          .o_error             (error),
          .o_corrected         (corrected),
          .o_syndrome          (syndrome)
      );

      assign entry_best[e] = '{hit: hit, prio: prio, rule_id: rule_id, action: action};
      assign entry_fault[e] = '{
              error: error,
              corrected: corrected,
              index: INDEX_W'(e),
              syndrome: syndrome
          };
    end

    // Read mux
    always_comb begin
      read_slot = '0;
      read_vis  = '0;
      for (int e = 0; e < int'(OVF_ENTRIES); e++) begin
        read_slot = read_slot | (entry_slot_word[e] & {SLOT_WORD_W{select_r[e]}});
        read_vis  = read_vis | (entry_vis_word[e] & {2 * VIS_WORD_W{select_r[e]}});
      end
    end

    // -------------------------------------------------------------------------
    // Minimum tree
    // -------------------------------------------------------------------------
    candidate_t tree_best [NODES];
    fault_t     tree_fault[NODES];

    // Pairs, in the second compare cycle
    for (genvar p = 0; p < PAIRS; p++) begin : g_pair
      candidate_t first;
      candidate_t second;
      fault_t     first_fault;
      fault_t     second_fault;
      candidate_t best_r;
      fault_t     fault_r;

      assign first       = entry_best[2*p];
      assign first_fault = entry_fault[2*p];

      if (2 * p + 1 < OVF_ENTRIES) begin : g_second
        assign second       = entry_best[2*p+1];
        assign second_fault = entry_fault[2*p+1];
      end else begin : g_pad
        assign second       = '0;
        assign second_fault = '0;
      end

      always_ff @(posedge i_clk) begin
        best_r  <= best_of_2(first, second);
        fault_r <= fault_of_2(first_fault, second_fault);
      end

      assign tree_best[p]  = best_r;
      assign tree_fault[p] = fault_r;
    end

    // Further pair levels
    for (genvar k = 1; k <= LEVELS; k++) begin : g_level
      localparam int unsigned WIDTH = level_width(k);
      localparam int unsigned PREV_WIDTH = level_width(k - 1);
      localparam int unsigned OFF = level_off(k);
      localparam int unsigned PREV_OFF = level_off(k - 1);

      for (genvar n = 0; n < WIDTH; n++) begin : g_node
        candidate_t second;
        fault_t     second_fault;
        candidate_t best_r;
        fault_t     fault_r;

        if (2 * n + 1 < PREV_WIDTH) begin : g_second
          assign second       = tree_best[PREV_OFF+2*n+1];
          assign second_fault = tree_fault[PREV_OFF+2*n+1];
        end else begin : g_pad
          assign second       = '0;
          assign second_fault = '0;
        end

        always_ff @(posedge i_clk) begin
          best_r  <= best_of_2(tree_best[PREV_OFF+2*n], second);
          fault_r <= fault_of_2(tree_fault[PREV_OFF+2*n], second_fault);
        end

        assign tree_best[OFF+n]  = best_r;
        assign tree_fault[OFF+n] = fault_r;
      end
    end

    assign final_best  = tree_best[NODES-1];
    assign final_fault = tree_fault[NODES-1];

    // Assertions
`ifndef SYNTHESIS
    a_op_index :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_acc_valid |-> 32'(i_acc_op.index) < OVF_ENTRIES);

    a_select_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != ACC_IDLE |-> $onehot(
        select_r
    ));

    // Write enables of all entries
    logic [OVF_ENTRIES-1:0] enable_slot;
    logic [OVF_ENTRIES-1:0] enable_vis_0;
    logic [OVF_ENTRIES-1:0] enable_vis_1;

    for (genvar e = 0; e < OVF_ENTRIES; e++) begin : g_check_enable
      assign enable_slot[e]  = g_entry[e].write_slot;
      assign enable_vis_0[e] = g_entry[e].write_vis[0];
      assign enable_vis_1[e] = g_entry[e].write_vis[1];
    end

    // An entry writes only in a write step or the clear, and only while selected
    a_write_when_selected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (enable_slot | enable_vis_0 | enable_vis_1) != '0 |->
        (clearing_r || state_r == ACC_WRITE || state_r == ACC_WRITE_BACK) &&
        ((enable_slot | enable_vis_0 | enable_vis_1) & ~select_r) == '0);

    // The clear writes the whole selected entry
    a_clear_writes_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        clearing_r |-> enable_slot == select_r &&
        enable_vis_0 == select_r && enable_vis_1 == select_r);

    // A host write of visibility touches its own generation only
    a_vis_own_gen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && acc_load && op_writes |=> {|enable_vis_1, |enable_vis_0} == (
        $past(
        i_acc_op.write_b
    ) ? 2'b01 << $past(
        i_acc_op.gen
    ) : 2'b00));

    a_no_write_back_uncorrectable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ACC_WRITE_BACK |-> !((|enable_slot) && $past(
        read_uncorrectable
    )));

    a_clear_walk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing_r |-> $onehot(
        select_r
    ) && state_r == ACC_IDLE);

    a_cancel_returns :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && state_r == ACC_READ && scrub_r && i_acc_cancel |=> o_ret_valid && o_ret.cancelled);
`endif

  end else begin : g_empty
    // No entries: nothing to clear, and an operation returns at once
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inputs;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_inputs = ^{i_key, i_acc_op, i_acc_cancel};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        clear_done_r <= 1'b0;
        state_r      <= ACC_IDLE;
      end else begin
        clear_done_r <= 1'b1;
        state_r      <= acc_load ? ACC_RETURN : ACC_IDLE;
      end
    end

    assign o_acc_ready = clear_done_r && state_r == ACC_IDLE;
    assign o_ret_valid = state_r == ACC_RETURN;
    assign o_ret       = '0;
    assign final_best  = '0;
    assign final_fault = '0;
  end

  assign o_clear_done = clear_done_r;

  // ---------------------------------------------------------------------------
  // Result and delay line
  // ---------------------------------------------------------------------------
  best_t result;

  always_comb begin
    result       = '0;
    result.valid = look_valid_r[RESULT_CYCLE];
    if (result.valid) begin
      result.error     = final_fault.error;
      result.corrected = final_fault.corrected;
      if (final_fault.error || final_fault.corrected) begin
        result.loc.table_sel = TBL_OVF;
        result.loc.gen       = look_gen_r[RESULT_CYCLE];
        result.loc.index     = 16'(final_fault.index);
        result.loc.syndrome  = final_fault.syndrome;
      end
      if (final_best.hit && !final_fault.error) begin
        result.hit     = 1'b1;
        result.prio    = final_best.prio;
        result.rule_id = final_best.rule_id;
        result.action  = final_best.action;
      end
    end
  end

  best_t best_line[OUT_DELAY];

  for (genvar d = 0; d < OUT_DELAY; d++) begin : g_delay
    best_t best_in;

    if (d == 0) begin : g_first
      assign best_in = result;
    end else begin : g_next
      assign best_in = best_line[d-1];
    end

    always_ff @(posedge i_clk) begin
      best_line[d] <= best_in;
      if (!i_rst_n) best_line[d].valid <= 1'b0;
    end
  end

  assign o_best = best_line[OUT_DELAY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (OVF_ENTRIES > 512 || NUM_TREES < 1 || NUM_TREES > MAX_TREES
      || NODE_STAGES > MAX_NODE_STAGES || BUCKET_STAGES > MAX_BUCKET_STAGES
      || LATENCY < RESULT_CYCLE + 1) begin : g_bad_params
    $error("cla_ovf: parameters out of range");
  end

`ifndef SYNTHESIS
  a_op_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> o_acc_ready);

  a_op_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> i_acc_op.table_sel == TBL_OVF);

  // Exactly one of write, read and scrub, and a write names a word
  a_op_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> $onehot(
      {i_acc_op.read, i_acc_op.scrub, i_acc_op.write_a || i_acc_op.write_b}
  ));

  a_ret_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |-> !o_acc_ready);

  a_ret_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_ret_valid |=> !o_ret_valid);

  a_ready_after_ret :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_ret_valid |=> o_acc_ready);

  a_no_lookup_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> clear_done_r);

  a_clear_done_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && clear_done_r |=> clear_done_r);

  a_best_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##(LATENCY) o_best.valid);

  /* verilator lint_off TICKCOUNT */
  a_best_from_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_best.valid |-> $past(
      i_valid, LATENCY
  ));
  /* verilator lint_on TICKCOUNT */

  a_hit_without_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_best.valid |-> !(o_best.hit && o_best.error));

  a_never_malformed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_best.valid |-> !o_best.malformed);
`endif

endmodule
