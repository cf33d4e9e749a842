// Bucket unit of one tree
//
// The tree hands over a merged bucket and a slot mask at B0. Stage j reads
// slot j of that bucket at B0+j when its mask bit is set, and the visibility
// word of the key's generation is read at B0 beside stage 0. The running best
// then moves from stage to stage by register, so o_best comes out at
// B0+BUCKET_STAGES+3. Table operations wait in one access register for a
// cycle in which every SRAM they touch has no lookup. A scrub reads like a
// TBL_RD and writes a corrected word back in the next free cycle.
module cla_bkt
  import cla_pkg::*;
  import cla_ecc_pkg::*;
  import cla_tree_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned TREE_ID       = 0
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  tree_out_t                                i_in,
    input  logic      [BUCKET_STAGES-1:0][KEY_W-1:0] i_stage_key,
    output best_t                                    o_best,
    input  logic                                     i_acc_valid,
    input  acc_op_t                                  i_acc_op,
    output logic                                     o_acc_ready,
    input  logic                                     i_acc_cancel,
    output logic                                     o_ret_valid,
    output acc_ret_t                                 o_ret,
    output logic                                     o_clear_done
);

  localparam int unsigned BUCKETS = buckets(NUM_TREES, BUCKET_STAGES);
  localparam int unsigned ADDR_W = BUCKETS > 1 ? $clog2(BUCKETS) : 1;
  localparam int unsigned STAGE_SEL_W = $clog2(BUCKET_STAGES);
  localparam int unsigned SLOT_WORD_W = ecc_word_w(SLOT_W);
  localparam int unsigned VIS_W = BUCKET_STAGES;
  localparam int unsigned VIS_WORD_W = ecc_word_w(VIS_W);
  localparam int unsigned VIS_CHECK_W = ecc_check_w(VIS_W);

  // ---------------------------------------------------------------------------
  // Memory clear
  // ---------------------------------------------------------------------------
  logic              clearing_r;
  logic              clear_done_r;
  logic [ADDR_W-1:0] clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b1;
      clear_done_r <= 1'b0;
      clear_addr_r <= '0;
    end else if (clearing_r) begin
      if (clear_addr_r == ADDR_W'(BUCKETS - 1)) begin
        clearing_r   <= 1'b0;
        clear_done_r <= 1'b1;
      end else begin
        clear_addr_r <= clear_addr_r + 1'b1;
      end
    end
  end

  assign o_clear_done = clear_done_r;

  // ---------------------------------------------------------------------------
  // Lookup entry at B0
  // ---------------------------------------------------------------------------
  logic                     bucket_ok;
  logic                     holds_leaf;
  logic                     bad_bucket;
  logic [BUCKET_STAGES-1:0] stage_select;
  logic                     lookup_any;
  logic                     stage_0_claim;

  assign bucket_ok = i_in.bucket < BUCKET_W'(BUCKETS);
  assign holds_leaf = i_in.valid && i_in.hit && !i_in.error && bucket_ok;
  assign bad_bucket = i_in.valid && i_in.hit && !i_in.error && !bucket_ok;
  assign stage_select = holds_leaf ? i_in.slot_mask[BUCKET_STAGES-1:0] : '0;

  // The RAMs at B0 take their address select and the free-cycle rule from the
  // raw hit and mask bits. A lookup with an error or a bad bucket then keeps
  // the RAM from an access for a cycle without reading it, and the bucket
  // compare stays off the address pins.
  assign lookup_any = i_in.valid && i_in.hit;
  assign stage_0_claim = lookup_any && i_in.slot_mask[0];

  if (BUCKET_STAGES < MASK_W) begin : g_mask_unused
    // Mask bits past the last stage are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_mask;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_mask = ^i_in.slot_mask[MASK_W-1:BUCKET_STAGES];
  end

  // Bucket of the lookup at each stage's address cycle
  logic [ADDR_W-1:0] stage_bucket[BUCKET_STAGES];

  assign stage_bucket[0] = i_in.bucket[ADDR_W-1:0];

  for (genvar j = 1; j < BUCKET_STAGES; j++) begin : g_bucket
    always_ff @(posedge i_clk) begin
      stage_bucket[j] <= stage_bucket[j-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Access register
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ACC_IDLE   = 3'd0,
    ACC_WAIT   = 3'd1,
    ACC_READ   = 3'd2,
    ACC_FIX    = 3'd3,
    ACC_ENCODE = 3'd4,
    ACC_RETURN = 3'd5
  } acc_state_e;

  acc_state_e                     acc_state_r;
  logic                           acc_to_vis_r;
  logic     [BUCKET_STAGES-1:0]   acc_stage_touch_r;
  logic     [BUCKET_STAGES-1:0]   acc_stage_write_r;
  logic                           acc_vis_write_r;
  logic                           acc_read_r;
  logic                           acc_scrub_r;
  logic                           acc_writeback_r;
  logic     [  STAGE_SEL_W-1:0]   acc_stage_r;
  logic                           acc_gen_r;
  logic     [  SLOT_WORD_W-1:0]   acc_slot_word_r;
  logic     [   VIS_WORD_W-1:0]   acc_vis_word_r;
  acc_ret_t                       ret_r;
  acc_ret_t                       ret_nxt;

  logic                           acc_load;
  logic                           acc_apply;
  logic                           acc_cancel;
  logic                           acc_writeback;
  logic     [       SLOT_W-1:0]   slot_source;
  logic     [        VIS_W-1:0]   vis_source;
  logic     [  SLOT_WORD_W-1:0]   slot_encoded;
  logic     [   VIS_WORD_W-1:0]   vis_encoded;
  logic     [  SLOT_WORD_W-1:0]   slot_flip;
  logic     [   VIS_WORD_W-1:0]   vis_flip;

  assign acc_load = i_acc_valid && o_acc_ready;

  // The clear flag belongs to counter reads and has no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_clear;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_clear = i_acc_op.clear;

  // A scrub that has not read yet gives way to a cancel
  assign acc_cancel = i_acc_cancel && acc_state_r == ACC_WAIT && acc_scrub_r &&
      !acc_writeback_r && !acc_apply;

  assign acc_writeback = acc_state_r == ACC_FIX && acc_scrub_r && ret_nxt.corrected &&
      !ret_nxt.uncorrectable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_state_r <= ACC_IDLE;
    end else begin
      case (acc_state_r)
        ACC_IDLE: if (acc_load) acc_state_r <= ACC_WAIT;
        ACC_WAIT: begin
          if (acc_cancel) acc_state_r <= ACC_RETURN;
          else if (acc_apply) acc_state_r <= acc_read_r ? ACC_READ : ACC_RETURN;
        end
        ACC_READ:   acc_state_r <= ACC_FIX;
        ACC_FIX:    acc_state_r <= acc_writeback ? ACC_ENCODE : ACC_RETURN;
        ACC_ENCODE: acc_state_r <= ACC_WAIT;
        default:    acc_state_r <= ACC_IDLE;
      endcase
    end
  end

  // The encoders take the host's data, or the corrected word of a scrub
  always_comb begin
    if (acc_state_r == ACC_ENCODE) begin
      slot_source = ret_r.data[SLOT_W-1:0];
      vis_source  = ret_r.data[VIS_W-1:0];
    end else begin
      slot_source = i_acc_op.data_a[SLOT_W-1:0];
      vis_source  = i_acc_op.data_b[VIS_W-1:0];
    end
  end

  cla_ecc_enc #(
      .DATA_W(SLOT_W)
  ) u_slot_enc (
      .i_data(slot_source),
      .o_word(slot_encoded)
  );

  cla_ecc_enc #(
      .DATA_W(VIS_W)
  ) u_vis_enc (
      .i_data(vis_source),
      .o_word(vis_encoded)
  );

  // Injected errors flip data bit 0, or bits 0 and 1, after encoding
  always_comb begin
    slot_flip = '0;
    vis_flip  = '0;
    if (acc_load && (i_acc_op.inject == INJECT_SINGLE || i_acc_op.inject == INJECT_DOUBLE)) begin
      slot_flip[0] = 1'b1;
      vis_flip[0]  = 1'b1;
    end
    if (acc_load && i_acc_op.inject == INJECT_DOUBLE) begin
      slot_flip[1] = 1'b1;
      vis_flip[1]  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_load) begin
      acc_to_vis_r     <= i_acc_op.table_sel == TBL_VIS;
      acc_vis_write_r  <= i_acc_op.write_b;
      acc_read_r       <= i_acc_op.read || i_acc_op.scrub;
      acc_stage_r      <= i_acc_op.stage[STAGE_SEL_W-1:0];
      acc_gen_r        <= i_acc_op.gen;
    end else if (acc_state_r == ACC_ENCODE) begin
      acc_vis_write_r  <= acc_to_vis_r;
      acc_read_r       <= 1'b0;
    end
    if (acc_load || acc_state_r == ACC_ENCODE) begin
      acc_slot_word_r <= slot_encoded ^ slot_flip;
      acc_vis_word_r  <= vis_encoded ^ vis_flip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_scrub_r     <= 1'b0;
      acc_writeback_r <= 1'b0;
    end else if (acc_load) begin
      acc_scrub_r     <= i_acc_op.scrub;
      acc_writeback_r <= 1'b0;
    end else if (acc_writeback) begin
      acc_writeback_r <= 1'b1;
    end
  end

  // Slot RAM that the op touches, one bit a stage. A scrub's write-back goes
  // to the RAM it read, so the flags hold until the next load.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_stage_touch_r <= '0;
    end else if (acc_load) begin
      for (int j = 0; j < BUCKET_STAGES; j++) begin
        acc_stage_touch_r[j] <= i_acc_op.table_sel == TBL_SLOT &&
            (i_acc_op.write_a || i_acc_op.read || i_acc_op.scrub) &&
            i_acc_op.stage[STAGE_SEL_W-1:0] == STAGE_SEL_W'(j);
      end
    end
  end

  // Slot write flag of each stage, low from reset until the clear is done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_stage_write_r <= '0;
    end else if (acc_load) begin
      for (int j = 0; j < BUCKET_STAGES; j++) begin
        acc_stage_write_r[j] <= i_acc_op.table_sel == TBL_SLOT && i_acc_op.write_a &&
            i_acc_op.stage[STAGE_SEL_W-1:0] == STAGE_SEL_W'(j);
      end
    end else if (acc_state_r == ACC_ENCODE) begin
      for (int j = 0; j < BUCKET_STAGES; j++) begin
        acc_stage_write_r[j] <= !acc_to_vis_r && acc_stage_r == STAGE_SEL_W'(j);
      end
    end
  end

  // Address of the clear or the access, one register per RAM (stages, then
  // the two visibility RAMs). During the clear each one steps with the
  // counter. After it, a register loads the op's index only for an op that
  // touches its RAM, so synthesis keeps the copies apart and no register
  // drives the address select of every RAM.
  localparam int unsigned RAMS = BUCKET_STAGES + 2;

  logic [  ADDR_W-1:0] other_addr_r[RAMS];
  logic [    RAMS-1:0] other_load;
  logic [  ADDR_W-1:0] clear_addr_next;

  assign clear_addr_next = clear_addr_r + 1'b1;

  always_comb begin
    for (int j = 0; j < BUCKET_STAGES; j++) begin
      other_load[j] = i_acc_op.table_sel == TBL_SLOT &&
          i_acc_op.stage[STAGE_SEL_W-1:0] == STAGE_SEL_W'(j);
    end
    for (int g = 0; g < 2; g++) begin
      other_load[BUCKET_STAGES+g] = (i_acc_op.table_sel == TBL_VIS || i_acc_op.write_b) &&
          i_acc_op.gen == 1'(g);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < RAMS; r++) begin
      if (!i_rst_n) other_addr_r[r] <= '0;
      else if (clearing_r) other_addr_r[r] <= clear_addr_next;
      else if (acc_load && other_load[r]) other_addr_r[r] <= i_acc_op.index[ADDR_W-1:0];
    end
  end

  // Free-cycle rule
  logic [BUCKET_STAGES-1:0] stage_claim;
  logic                     vis_lookup_read;
  logic                     slot_free;
  logic                     vis_read_touch;
  logic                     vis_free;
  logic [BUCKET_STAGES-1:0] stage_apply;
  logic [              1:0] vis_apply;

  assign vis_lookup_read = holds_leaf;
  assign slot_free = (acc_stage_touch_r & stage_claim) == '0;
  assign vis_read_touch = acc_to_vis_r && acc_read_r;

  // A visibility read shares the syndrome path with the lookup's read, so it
  // needs a cycle without any visibility read. A write needs only its SRAM.
  assign vis_free = vis_read_touch ? !lookup_any : !(lookup_any && i_in.gen == acc_gen_r);

  assign acc_apply = acc_state_r == ACC_WAIT
                     && slot_free
                     && (!(acc_vis_write_r || vis_read_touch) || vis_free);

  for (genvar j = 0; j < BUCKET_STAGES; j++) begin : g_stage_apply
    assign stage_apply[j] = acc_apply && acc_stage_touch_r[j];
  end

  for (genvar g = 0; g < 2; g++) begin : g_vis_apply
    assign vis_apply[g] = acc_apply && (acc_vis_write_r || vis_read_touch) && acc_gen_r == 1'(g);
  end

  // Return: a write reports in the cycle after it lands, a read once corrected
  logic     [       SLOT_W-1:0] stage_read_data          [BUCKET_STAGES];
  logic     [BUCKET_STAGES-1:0] stage_read_corrected;
  logic     [BUCKET_STAGES-1:0] stage_read_uncorrectable;
  logic     [   SYNDROME_W-1:0] stage_read_syndrome      [BUCKET_STAGES];
  logic     [        VIS_W-1:0] vis_data;
  logic                         vis_corrected;
  logic                         vis_uncorrectable;
  logic     [   SYNDROME_W-1:0] vis_first;

  always_comb begin
    ret_nxt = '0;
    if (acc_to_vis_r) begin
      ret_nxt.data[VIS_W-1:0] = vis_data;
      ret_nxt.corrected       = vis_corrected;
      ret_nxt.uncorrectable   = vis_uncorrectable;
      ret_nxt.syndrome        = vis_first;
    end else begin
      ret_nxt.data[SLOT_W-1:0] = stage_read_data[acc_stage_r];
      ret_nxt.corrected        = stage_read_corrected[acc_stage_r];
      ret_nxt.uncorrectable    = stage_read_uncorrectable[acc_stage_r];
      ret_nxt.syndrome         = stage_read_syndrome[acc_stage_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_load) begin
      ret_r <= '0;
    end else if (acc_state_r == ACC_FIX) begin
      ret_r <= ret_nxt;
    end else if (acc_cancel) begin
      ret_r.cancelled <= 1'b1;
    end
  end

  assign o_acc_ready = clear_done_r && acc_state_r == ACC_IDLE;
  assign o_ret_valid = acc_state_r == ACC_RETURN;
  assign o_ret       = ret_r;

  // ---------------------------------------------------------------------------
  // Visibility SRAMs, read with stage 0
  // ---------------------------------------------------------------------------
  logic [VIS_WORD_W-1:0] vis_rdata      [2];
  logic                  vis_read_gen_r;

  for (genvar g = 0; g < 2; g++) begin : g_vis
    logic                  ram_cs;
    logic                  ram_we;
    logic                  lookup_read;
    logic                  lookup_claim;
    logic [    ADDR_W-1:0] ram_addr;
    logic [VIS_WORD_W-1:0] ram_wdata;

    assign lookup_read = vis_lookup_read && i_in.gen == 1'(g);
    assign lookup_claim = lookup_any && i_in.gen == 1'(g);
    assign ram_cs = clearing_r || lookup_read || vis_apply[g];
    assign ram_we = clearing_r || (vis_apply[g] && acc_vis_write_r);
    assign ram_addr = lookup_claim ? i_in.bucket[ADDR_W-1:0] : other_addr_r[BUCKET_STAGES+g];
    assign ram_wdata = clearing_r ? '0 : acc_vis_word_r;

    cla_ram_sp #(
        .WIDTH(VIS_WORD_W),
        .DEPTH(BUCKETS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_cs   (ram_cs),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(vis_rdata[g])
    );

    // Assertions
`ifndef SYNTHESIS
    a_one_user :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(lookup_read && vis_apply[g]) && !(clearing_r && (lookup_read || vis_apply[g])));

    a_claim_no_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lookup_claim |-> !vis_apply[g] && !clearing_r);
`endif
  end

  always_ff @(posedge i_clk) begin
    vis_read_gen_r <= vis_lookup_read ? i_in.gen : acc_gen_r;
  end

  // Syndrome at B0+1, correction at B0+2
  logic [ VIS_WORD_W-1:0] vis_word;
  logic [VIS_CHECK_W-1:0] vis_syndrome;
  logic [VIS_CHECK_W-1:0] vis_syndrome_r;
  logic [      VIS_W-1:0] vis_stored_r;

  assign vis_word = vis_read_gen_r ? vis_rdata[1] : vis_rdata[0];

  cla_ecc_syn #(
      .DATA_W(VIS_W)
  ) u_vis_syn (
      .i_word    (vis_word),
      .o_syndrome(vis_syndrome)
  );

  always_ff @(posedge i_clk) begin
    vis_syndrome_r <= vis_syndrome;
    vis_stored_r   <= vis_word[VIS_W-1:0];
  end

  cla_ecc_fix #(
      .DATA_W(VIS_W)
  ) u_vis_fix (
      .i_word         ({VIS_CHECK_W'(0), vis_stored_r}),
      .i_syndrome     (vis_syndrome_r),
      .o_data         (vis_data),
      .o_corrected    (vis_corrected),
      .o_uncorrectable(vis_uncorrectable)
  );

  assign vis_first = first_syndrome(VIS_W, 64'(vis_syndrome_r));

  // ---------------------------------------------------------------------------
  // Lookup head, B0 to B0+3
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic              leaf;
    logic              error;
    logic              malformed;
    logic              corrected;
    logic              gen;
    logic [ADDR_W-1:0] bucket;
    err_loc_t          loc;
  } head_t;

  head_t             head_1_r;
  head_t             head_2_r;
  best_t             head_best_r;
  logic  [VIS_W-1:0] head_visible_r;
  head_t             head_in;
  best_t             head_best_nxt;
  err_loc_t          vis_loc;

  always_comb begin
    head_in.valid     = i_in.valid;
    head_in.leaf      = holds_leaf;
    head_in.error     = i_in.valid && (i_in.error || bad_bucket);
    head_in.malformed = i_in.valid && (i_in.error ? i_in.malformed : bad_bucket);
    head_in.corrected = i_in.valid && i_in.corrected;
    head_in.gen       = i_in.gen;
    head_in.bucket    = i_in.bucket[ADDR_W-1:0];
    head_in.loc       = i_in.loc;
    if (bad_bucket) begin
      head_in.loc = '0;
      head_in.loc.table_sel = TBL_LEAF;
    end
  end

  // The tree's words come before the visibility word
  always_comb begin
    vis_loc           = '0;
    vis_loc.table_sel = TBL_VIS;
    vis_loc.gen       = head_2_r.gen;
    vis_loc.index     = 16'(head_2_r.bucket);
    vis_loc.syndrome  = vis_first;

    head_best_nxt           = '0;
    head_best_nxt.valid     = head_2_r.valid;
    head_best_nxt.error     = head_2_r.error || (head_2_r.leaf && vis_uncorrectable);
    head_best_nxt.malformed = head_2_r.malformed;
    head_best_nxt.corrected = head_2_r.corrected || (head_2_r.leaf && vis_corrected);
    if (head_2_r.error || head_2_r.corrected) head_best_nxt.loc = head_2_r.loc;
    if (head_2_r.leaf && !head_2_r.error &&
        (vis_uncorrectable || (vis_corrected && !head_2_r.corrected))) begin
      head_best_nxt.loc = vis_loc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_1_r <= '0;
      head_2_r <= '0;
    end else begin
      head_1_r <= head_in;
      head_2_r <= head_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    head_best_r <= head_best_nxt;
    if (!i_rst_n) head_best_r.valid <= 1'b0;
    head_visible_r <= vis_data;
  end

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  best_t chain[BUCKET_STAGES+1];

  assign chain[0] = head_best_r;

  for (genvar j = 0; j < BUCKET_STAGES; j++) begin : g_stage
    cla_bkt_stage #(
        .STAGE(j),
        .DEPTH(BUCKETS)
    ) u_stage (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_select            (stage_select[j]),
        .i_bucket            (stage_bucket[j]),
        .i_key               (i_stage_key[j]),
        .i_visible           (head_visible_r[j]),
        .i_prev              (chain[j]),
        .o_best              (chain[j+1]),
        .i_claim             (stage_0_claim),
        .o_claim             (stage_claim[j]),
        .i_clear             (clearing_r),
        .i_other_addr        (other_addr_r[j]),
        .i_acc_apply         (stage_apply[j]),
        .i_acc_write         (acc_stage_write_r[j]),
        .i_acc_word          (acc_slot_word_r),
        .o_read_data         (stage_read_data[j]),
        .o_read_corrected    (stage_read_corrected[j]),
        .o_read_uncorrectable(stage_read_uncorrectable[j]),
        .o_read_syndrome     (stage_read_syndrome[j])
    );
  end

  assign o_best = chain[BUCKET_STAGES];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (BUCKET_STAGES < 2 || BUCKET_STAGES > MAX_BUCKET_STAGES || NUM_TREES < 1
      || NUM_TREES > MAX_TREES || TREE_ID >= NUM_TREES || NODE_STAGES > MAX_NODE_STAGES)
  begin : g_bad_params
    $error("cla_bkt: parameters out of range");
  end

`ifndef SYNTHESIS
  a_op_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> o_acc_ready);

  a_op_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> i_acc_op.table_sel inside {TBL_SLOT, TBL_VIS});

  // A write of the visibility word alone reaches no slot RAM, and its stage is free
  a_op_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid && i_acc_op.table_sel == TBL_SLOT &&
      (i_acc_op.write_a || i_acc_op.read || i_acc_op.scrub) |->
      32'(i_acc_op.stage) < BUCKET_STAGES);

  a_op_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> 32'(i_acc_op.index) < BUCKETS);

  // One kind per op, and a visibility op names no slot word
  a_op_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> $onehot({i_acc_op.read, i_acc_op.write_a || i_acc_op.write_b, i_acc_op.scrub})
                      && !(i_acc_op.table_sel == TBL_VIS && i_acc_op.write_a));

  // Every RAM that an op reaches holds the op's index
  logic [ADDR_W-1:0] check_index_r;

  always_ff @(posedge i_clk) begin
    if (acc_load) check_index_r <= i_acc_op.index[ADDR_W-1:0];
  end

  for (genvar j = 0; j < BUCKET_STAGES; j++) begin : g_check_stage_addr
    a_stage_address :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_apply[j] |-> other_addr_r[j] == check_index_r);
  end

  for (genvar g = 0; g < 2; g++) begin : g_check_vis_addr
    a_vis_address :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        vis_apply[g] |-> g_vis[g].ram_addr == check_index_r);
  end

  a_malformed_is_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in.valid && i_in.malformed |-> i_in.error);

  a_no_lookup_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in.valid |-> clear_done_r);

  a_clear_done_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && clear_done_r |=> clear_done_r);

  a_ret_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_ret_valid |=> !o_ret_valid);

  a_writeback_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_writeback |-> !acc_writeback_r);

  a_cancel_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && acc_cancel |=> o_ret_valid && o_ret.cancelled);

  a_best_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in.valid |-> ##(bkt_lat(
      BUCKET_STAGES
  )) o_best.valid);

  a_miss_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in.valid && !i_in.hit && !i_in.error |-> ##(bkt_lat(
      BUCKET_STAGES
  )) o_best.valid && !o_best.hit && !o_best.error);
`endif

endmodule
