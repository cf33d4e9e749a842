// Random run of the formal harnesses for their concurrent SVA
module cla_fv_tb;
  import cla_pkg::*;

  localparam int unsigned NUM_UNITS = num_units(1);

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // Interlock harness
  logic                     il_rst_n;
  logic                     il_key_offer;
  logic                     il_leave;
  logic                     il_leave_gen;
  logic                     il_clear_done;
  logic     [         15:0] il_upd_share;
  logic                     il_host_pending;
  logic                     il_op_valid;
  host_op_t                 il_op;
  logic                     il_scrub_valid;
  host_op_t                 il_scrub_op;
  logic                     il_ctr_scrub_wait;
  logic                     il_ctr_scrub_copy;
  logic     [NUM_UNITS-1:0] il_unit_ready;
  logic     [NUM_UNITS-1:0] il_unit_return;
  logic     [NUM_UNITS-1:0] il_unit_read;
  acc_ret_t                 il_unit_data;

  cla_interlock_fv u_interlock (
      .i_clk           (clk),
      .i_rst_n         (il_rst_n),
      .i_key_offer     (il_key_offer),
      .i_leave         (il_leave),
      .i_leave_gen     (il_leave_gen),
      .i_clear_done    (il_clear_done),
      .i_upd_share     (il_upd_share),
      .i_host_pending  (il_host_pending),
      .i_op_valid      (il_op_valid),
      .i_op            (il_op),
      .i_scrub_valid   (il_scrub_valid),
      .i_scrub_op      (il_scrub_op),
      .i_ctr_scrub_wait(il_ctr_scrub_wait),
      .i_ctr_scrub_copy(il_ctr_scrub_copy),
      .i_unit_ready    (il_unit_ready),
      .i_unit_return   (il_unit_return),
      .i_unit_read     (il_unit_read),
      .i_unit_data     (il_unit_data)
  );

  // Credit loop harness
  logic        cr_rst_n;
  logic        cr_key_offer;
  logic        cr_consumer_ready;
  logic        cr_clear_done;
  logic [15:0] cr_upd_share;
  logic        cr_host_pending;
  logic        cr_ctr_scrub_wait;
  logic        cr_ctr_scrub_copy;

  cla_credit_fv u_credit (
      .i_clk           (clk),
      .i_rst_n         (cr_rst_n),
      .i_key_offer     (cr_key_offer),
      .i_consumer_ready(cr_consumer_ready),
      .i_clear_done    (cr_clear_done),
      .i_upd_share     (cr_upd_share),
      .i_host_pending  (cr_host_pending),
      .i_ctr_scrub_wait(cr_ctr_scrub_wait),
      .i_ctr_scrub_copy(cr_ctr_scrub_copy)
  );

  // FIFO harness at a small depth and at the result FIFO's depth
  logic [1:0] ff_rst_n;
  logic [1:0] ff_in_valid;
  logic [1:0] ff_in_data;
  logic [1:0] ff_out_ready;
  logic [1:0] ff_watch;

  cla_fifo_fv #(
      .DEPTH(5)
  ) u_fifo_small (
      .i_clk      (clk),
      .i_rst_n    (ff_rst_n[0]),
      .i_in_valid (ff_in_valid[0]),
      .i_in_data  (ff_in_data[0]),
      .i_out_ready(ff_out_ready[0]),
      .i_watch    (ff_watch[0])
  );

  cla_fifo_fv #(
      .DEPTH(result_fifo_depth(12, 8))
  ) u_fifo_result (
      .i_clk      (clk),
      .i_rst_n    (ff_rst_n[1]),
      .i_in_valid (ff_in_valid[1]),
      .i_in_data  (ff_in_data[1]),
      .i_out_ready(ff_out_ready[1]),
      .i_watch    (ff_watch[1])
  );

  // Completion harness
  logic            cp_rst_n;
  logic     [63:0] cp_base;
  logic     [ 2:0] cp_size;
  logic     [ 2:0] cp_prod_start;
  logic            cp_cons_step;
  logic            cp_alloc_try;
  cpl_t            cp_alloc_cpl;
  logic            cp_alloc_wait;
  logic            cp_alloc_rdbk;
  logic     [63:0] cp_alloc_rdbk_addr;
  logic            cp_done_try;
  acc_ret_t        cp_done;
  logic            cp_restart;
  logic            cp_awready;
  logic            cp_wready;
  logic            cp_bvalid_try;
  logic     [ 1:0] cp_bresp;
  logic            cp_watch;

  cla_cpl_fv u_cpl (
      .i_clk            (clk),
      .i_rst_n          (cp_rst_n),
      .i_base           (cp_base),
      .i_size           (cp_size),
      .i_prod_start     (cp_prod_start),
      .i_cons_step      (cp_cons_step),
      .i_alloc_try      (cp_alloc_try),
      .i_alloc_cpl      (cp_alloc_cpl),
      .i_alloc_wait     (cp_alloc_wait),
      .i_alloc_rdbk     (cp_alloc_rdbk),
      .i_alloc_rdbk_addr(cp_alloc_rdbk_addr),
      .i_done_try       (cp_done_try),
      .i_done           (cp_done),
      .i_restart        (cp_restart),
      .i_awready        (cp_awready),
      .i_wready         (cp_wready),
      .i_bvalid_try     (cp_bvalid_try),
      .i_bresp          (cp_bresp),
      .i_watch          (cp_watch)
  );

  // Engine halt harness
  logic             hl_rst_n;
  logic             hl_ring_en;
  logic             hl_resume;
  logic             hl_desc_valid;
  desc_hdr_t        hl_desc_hdr;
  logic             hl_desc_err;
  logic      [15:0] hl_desc_index;
  logic             hl_op_ready;
  logic             hl_done_try;
  acc_ret_t         hl_done;
  logic             hl_cons_step;
  logic             hl_awready;
  logic             hl_wready;
  logic             hl_bvalid_try;
  logic      [ 1:0] hl_bresp;

  cla_cpl_halt_fv u_halt (
      .i_clk       (clk),
      .i_rst_n     (hl_rst_n),
      .i_ring_en   (hl_ring_en),
      .i_resume    (hl_resume),
      .i_desc_valid(hl_desc_valid),
      .i_desc_hdr  (hl_desc_hdr),
      .i_desc_err  (hl_desc_err),
      .i_desc_index(hl_desc_index),
      .i_op_ready  (hl_op_ready),
      .i_done_try  (hl_done_try),
      .i_done      (hl_done),
      .i_cons_step (hl_cons_step),
      .i_awready   (hl_awready),
      .i_wready    (hl_wready),
      .i_bvalid_try(hl_bvalid_try),
      .i_bresp     (hl_bresp)
  );

  // Record compare of the overflow bank
  logic                    or_first_hit;
  logic [      PRIO_W-1:0] or_first_prio;
  logic [   RULE_ID_W-1:0] or_first_rule_id;
  logic [ACTION_IDX_W-1:0] or_first_action;
  logic                    or_second_hit;
  logic [      PRIO_W-1:0] or_second_prio;
  logic [   RULE_ID_W-1:0] or_second_rule_id;
  logic [ACTION_IDX_W-1:0] or_second_action;

  cla_ovf_order_fv u_ovf_order (
      .i_clk           (clk),
      .i_first_hit     (or_first_hit),
      .i_first_prio    (or_first_prio),
      .i_first_rule_id (or_first_rule_id),
      .i_first_action  (or_first_action),
      .i_second_hit    (or_second_hit),
      .i_second_prio   (or_second_prio),
      .i_second_rule_id(or_second_rule_id),
      .i_second_action (or_second_action)
  );

  // Scrub and host writes of a tree and of a bucket unit
  localparam int unsigned ST_STAGES = 4;

  logic                               st_rst_n;
  logic                               st_valid;
  logic                               st_gen;
  logic    [ST_STAGES-1:0][KEY_W-1:0] st_level_key;
  logic                               st_op_valid;
  acc_op_t                            st_op;
  logic                               st_cancel;
  logic    [         15:0]            st_watch_node;
  logic    [         15:0]            st_watch_leaf;

  cla_scrub_tree_fv #(
      .NODE_STAGES(ST_STAGES),
      .LEVEL      (0)
  ) u_scrub_tree (
      .i_clk       (clk),
      .i_rst_n     (st_rst_n),
      .i_valid     (st_valid),
      .i_gen       (st_gen),
      .i_level_key (st_level_key),
      .i_op_valid  (st_op_valid),
      .i_op        (st_op),
      .i_cancel    (st_cancel),
      .i_watch_node(st_watch_node),
      .i_watch_leaf(st_watch_leaf)
  );

  localparam int unsigned SB_STAGES = 2;

  logic                                 sb_rst_n;
  tree_out_t                            sb_in;
  logic      [SB_STAGES-1:0][KEY_W-1:0] sb_stage_key;
  logic                                 sb_op_valid;
  acc_op_t                              sb_op;
  logic                                 sb_cancel;
  logic      [         15:0]            sb_watch;

  cla_scrub_bkt_fv #(
      .BUCKET_STAGES(SB_STAGES),
      .STAGE        (1)
  ) u_scrub_bkt (
      .i_clk      (clk),
      .i_rst_n    (sb_rst_n),
      .i_in       (sb_in),
      .i_stage_key(sb_stage_key),
      .i_op_valid (sb_op_valid),
      .i_op       (sb_op),
      .i_cancel   (sb_cancel),
      .i_watch    (sb_watch)
  );

  // Counter copies with scrubs, host reads and upsets
  logic                    sc_rst_n;
  logic [ACTION_IDX_W-1:0] sc_watch;
  logic                    sc_lk_valid;
  logic [ACTION_IDX_W-1:0] sc_lk_index;
  logic [   PKT_LEN_W-1:0] sc_lk_bytes;
  logic                    sc_acc_valid;
  logic [             1:0] sc_acc_kind;
  logic                    sc_acc_copy;
  logic                    sc_acc_clear;
  logic [ACTION_IDX_W-1:0] sc_acc_index;
  logic                    sc_cancel;

  cla_scrub_ctr_fv u_scrub_ctr (
      .i_clk      (clk),
      .i_rst_n    (sc_rst_n),
      .i_watch    (sc_watch),
      .i_lk_valid (sc_lk_valid),
      .i_lk_index (sc_lk_index),
      .i_lk_bytes (sc_lk_bytes),
      .i_acc_valid(sc_acc_valid),
      .i_acc_kind (sc_acc_kind),
      .i_acc_copy (sc_acc_copy),
      .i_acc_clear(sc_acc_clear),
      .i_acc_index(sc_acc_index),
      .i_cancel   (sc_cancel)
  );

  // Overflow entries under scrubs, host writes and upsets
  logic              so_rst_n;
  logic              so_valid;
  logic              so_gen;
  logic [ KEY_W-1:0] so_key;
  logic              so_op_valid;
  logic [       1:0] so_op_kind;
  logic              so_op_index;
  logic              so_op_write_a;
  logic              so_op_write_b;
  logic              so_op_gen;
  logic [SLOT_W-1:0] so_op_slot;
  logic              so_op_vis;
  logic [       1:0] so_op_inject;
  logic              so_cancel;
  logic              so_upset;
  logic              so_upset_entry;
  logic [       1:0] so_upset_part;
  logic [       7:0] so_upset_bit;
  logic              so_watch;

  cla_scrub_ovf_fv #(
      .OVF_ENTRIES(2)
  ) u_scrub_ovf (
      .i_clk        (clk),
      .i_rst_n      (so_rst_n),
      .i_valid      (so_valid),
      .i_gen        (so_gen),
      .i_key        (so_key),
      .i_op_valid   (so_op_valid),
      .i_op_kind    (so_op_kind),
      .i_op_index   (so_op_index),
      .i_op_write_a (so_op_write_a),
      .i_op_write_b (so_op_write_b),
      .i_op_gen     (so_op_gen),
      .i_op_slot    (so_op_slot),
      .i_op_vis     (so_op_vis),
      .i_op_inject  (so_op_inject),
      .i_cancel     (so_cancel),
      .i_upset      (so_upset),
      .i_upset_entry(so_upset_entry),
      .i_upset_part (so_upset_part),
      .i_upset_bit  (so_upset_bit),
      .i_watch      (so_watch)
  );

  // Action table under scrubs, host writes, lookups and upsets of the RAM
  // stand-in, which draws its own upsets
  localparam int unsigned ACTION_ADDR_W = $clog2(ACTIONS);

  logic                     sa_rst_n;
  logic                     sa_lk_read;
  logic [ACTION_ADDR_W-1:0] sa_lk_index;
  logic                     sa_op_valid;
  logic [              1:0] sa_op_kind;
  logic [ACTION_ADDR_W-1:0] sa_op_index;
  logic [     ACTION_W-1:0] sa_op_data;
  logic [              1:0] sa_op_inject;
  logic                     sa_cancel;
  logic [ACTION_ADDR_W-1:0] sa_watch;

  cla_scrub_action_fv u_scrub_action (
      .i_clk      (clk),
      .i_rst_n    (sa_rst_n),
      .i_lk_read  (sa_lk_read),
      .i_lk_index (sa_lk_index),
      .i_op_valid (sa_op_valid),
      .i_op_kind  (sa_op_kind),
      .i_op_index (sa_op_index),
      .i_op_data  (sa_op_data),
      .i_op_inject(sa_op_inject),
      .i_cancel   (sa_cancel),
      .i_watch    (sa_watch)
  );

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Slow phases let the FIFOs and the credits run full and empty
  int unsigned phase_cycles;
  int unsigned offer_percent;
  int unsigned drain_percent;

  task automatic drive_interlock();
    il_rst_n               = ($urandom % 4000) != 0;
    il_key_offer           = chance(offer_percent);
    il_leave               = chance(drain_percent);
    il_leave_gen           = chance(50);
    il_clear_done          = chance(2);
    il_upd_share           = 16'($urandom % 6);
    il_host_pending        = chance(10);
    il_op_valid            = chance(30);
    il_op                  = '0;
    il_op.commit           = chance(25);
    il_op.unit             = UNIT_W'($urandom % NUM_UNITS);
    il_op.op.write_a       = chance(50);
    il_op.op.write_b       = chance(50);
    il_op.op.gen           = chance(50);
    il_op.op.read          = chance(30);
    il_scrub_valid         = chance(40);
    il_scrub_op            = '0;
    il_scrub_op.unit       = UNIT_W'($urandom % NUM_UNITS);
    il_ctr_scrub_wait      = chance(20);
    il_ctr_scrub_copy      = chance(50);
    il_unit_ready          = NUM_UNITS'($urandom) | NUM_UNITS'($urandom);
    il_unit_return         = NUM_UNITS'($urandom) & NUM_UNITS'($urandom);
    il_unit_read           = NUM_UNITS'($urandom);
    il_unit_data           = '0;
    il_unit_data.corrected = chance(10);
  endtask

  task automatic drive_credit();
    cr_rst_n          = ($urandom % 6000) != 0;
    cr_key_offer      = chance(offer_percent);
    cr_consumer_ready = chance(drain_percent);
    cr_clear_done     = chance(2);
    cr_upd_share      = 16'($urandom % 6);
    cr_host_pending   = chance(10);
    cr_ctr_scrub_wait = chance(20);
    cr_ctr_scrub_copy = chance(50);
  endtask

  task automatic drive_fifos();
    for (int f = 0; f < 2; f++) begin
      ff_rst_n[f]     = ($urandom % 5000) != 0;
      ff_in_valid[f]  = chance(offer_percent);
      ff_in_data[f]   = chance(50);
      ff_out_ready[f] = chance(drain_percent);
      ff_watch[f]     = chance(5);
    end
  endtask

  task automatic drive_cpl();
    cp_rst_n           = ($urandom % 5000) != 0;
    cp_base            = {$urandom, $urandom};
    cp_size            = 3'($urandom);
    cp_prod_start      = 3'($urandom);
    cp_cons_step       = chance(drain_percent);
    cp_alloc_try       = chance(offer_percent);
    cp_alloc_cpl       = {$urandom, $urandom, $urandom, $urandom};
    cp_alloc_wait      = chance(40);
    cp_alloc_rdbk      = chance(15);
    cp_alloc_rdbk_addr = {$urandom, $urandom};
    cp_done_try        = chance(30);
    cp_done            = '0;
    cp_done.data       = {$urandom, $urandom, $urandom, $urandom};
    cp_restart         = chance(5);
    cp_awready         = chance(60);
    cp_wready          = chance(60);
    cp_bvalid_try      = chance(50);
    cp_bresp           = chance(3) ? 2'b10 : 2'b00;
    cp_watch           = chance(5);
  endtask

  // Mostly legal descriptors of one tree, with bad opcodes, ranges and
  // live-generation tags now and then, each of which halts the ring
  task automatic drive_halt();
    hl_rst_n = ($urandom % 5000) != 0;
    hl_ring_en = !chance(2);
    hl_resume = chance(5);
    hl_desc_valid = chance(offer_percent);
    hl_desc_hdr = '0;
    hl_desc_hdr.opcode = chance(3) ? opcode_e'(8'd10 + 8'($urandom % 4)) :
        opcode_e'(8'd1 + 8'($urandom % 9));
    hl_desc_hdr.gen = chance(50);
    hl_desc_hdr.write_a = chance(70);
    hl_desc_hdr.write_b = chance(50);
    hl_desc_hdr.clear = chance(50);
    hl_desc_hdr.table_sel = table_e'($urandom % 9);
    hl_desc_hdr.stage = LEVEL_W'($urandom % 2);
    hl_desc_hdr.index = chance(3) ? 16'hffff : 16'($urandom % 4);
    hl_desc_hdr.rdbk_addr = {$urandom, $urandom & 32'hffff_fff0};
    hl_desc_err = chance(1);
    hl_desc_index = 16'($urandom);
    hl_op_ready = chance(50);
    hl_done_try = chance(30);
    hl_done = '0;
    hl_done.corrected = chance(5);
    hl_cons_step = chance(drain_percent);
    hl_awready = chance(60);
    hl_wready = chance(60);
    hl_bvalid_try = chance(50);
    hl_bresp = chance(3) ? 2'b10 : 2'b00;
  endtask

  // Priorities and rule ids from a few values kept per phase, so that equal
  // priorities and equal records come up often
  logic [PRIO_W-1:0] order_pool[4];

  task automatic drive_order();
    or_first_hit = chance(85);
    or_second_hit = chance(85);
    or_first_prio = chance(50) ? order_pool[$urandom%4] : PRIO_W'($urandom);
    or_second_prio = chance(40) ? or_first_prio : order_pool[$urandom%4];
    or_first_rule_id = chance(50) ? order_pool[$urandom%4] : RULE_ID_W'($urandom);
    or_second_rule_id = RULE_ID_W'($urandom);
    if (chance(30)) or_second_rule_id = or_first_rule_id;
    else if (chance(30)) or_second_rule_id = or_first_rule_id ^ (RULE_ID_W'(1) << ($urandom % 16));
    or_first_action  = ACTION_IDX_W'($urandom);
    or_second_action = ACTION_IDX_W'($urandom);
  endtask

  // Ops and lookups on the first few words, where the watched ones are. Roots
  // point at level 0 or straight at a leaf, so lookups reach both.
  task automatic drive_scrub_tree();
    int unsigned pick;
    root_t       root;
    st_rst_n = ($urandom % 40000) != 0;
    st_valid = chance(offer_percent);
    st_gen   = chance(50);
    foreach (st_level_key[l]) st_level_key[l] = KEY_W'({$urandom, $urandom});
    st_op_valid = chance(40);
    st_op = '0;
    pick = $urandom % 100;
    st_op.table_sel = pick < 35 ? TBL_NODE : pick < 55 ? TBL_BASE : pick < 80 ? TBL_LEAF : TBL_ROOT;
    st_op.stage = chance(80) ? '0 : LEVEL_W'($urandom % ST_STAGES);
    st_op.index = 16'($urandom % 4);
    st_op.gen = chance(50);
    pick = $urandom % 100;
    if (pick < 40) begin
      st_op.write_a = chance(70);
      st_op.write_b = !st_op.write_a || chance(50);
    end else if (pick < 60) begin
      st_op.read = 1'b1;
    end else begin
      st_op.scrub = 1'b1;
    end
    for (int w = 0; w < 8; w++) st_op.data_a[w*32+:32] = $urandom;
    st_op.data_b = {$urandom, $urandom};
    if (st_op.table_sel == TBL_ROOT) begin
      root = '0;
      root.valid = chance(90);
      root.is_leaf = chance(40);
      root.index = LEAF_IDX_W'($urandom % 4);
      st_op.data_b = DATA_B_W'(root);
    end
    st_cancel = chance(10);
    st_watch_node = 16'($urandom % 4);
    st_watch_leaf = 16'($urandom % 4);
  endtask

  task automatic drive_scrub_bkt();
    int unsigned pick;
    sb_rst_n = ($urandom % 60000) != 0;
    sb_in = '0;
    sb_in.valid = chance(offer_percent);
    sb_in.gen = chance(50);
    sb_in.hit = chance(80);
    sb_in.error = chance(5);
    sb_in.malformed = sb_in.error && chance(50);
    sb_in.corrected = chance(5);
    sb_in.bucket = BUCKET_W'($urandom % 4);
    sb_in.slot_mask = MASK_W'($urandom);
    foreach (sb_stage_key[j]) sb_stage_key[j] = KEY_W'({$urandom, $urandom});
    sb_op_valid = chance(40);
    sb_op = '0;
    sb_op.table_sel = chance(60) ? TBL_SLOT : TBL_VIS;
    sb_op.stage = LEVEL_W'($urandom % SB_STAGES);
    sb_op.index = 16'($urandom % 4);
    sb_op.gen = chance(50);
    pick = $urandom % 100;
    if (pick < 40) begin
      sb_op.write_a = sb_op.table_sel == TBL_SLOT && chance(70);
      sb_op.write_b = !sb_op.write_a || chance(50);
    end else if (pick < 60) begin
      sb_op.read = 1'b1;
    end else begin
      sb_op.scrub = 1'b1;
    end
    // A visibility op may carry any stage
    if (chance(30) && !sb_op.write_a && (sb_op.table_sel == TBL_VIS || sb_op.write_b)) begin
      sb_op.stage = LEVEL_W'($urandom);
    end
    for (int w = 0; w < 8; w++) sb_op.data_a[w*32+:32] = $urandom;
    sb_op.data_b = {$urandom, $urandom};
    sb_cancel = chance(10);
    sb_watch = 16'($urandom % 4);
  endtask

  // Lookups and ops on a few counters, the watched one often. It is one of
  // the first four, so that upsets kept on the first words still reach it.
  // A reset lasts a few cycles, so that the unit's pipeline registers, which
  // have no reset, hold known values by the end of its short memory clear.
  int unsigned sc_reset_left;

  function automatic logic [ACTION_IDX_W-1:0] sc_index();
    return chance(60) ? u_scrub_ctr.watch_r : ACTION_IDX_W'($urandom % ACTIONS);
  endfunction

  task automatic drive_scrub_ctr();
    if (sc_reset_left == 0 && ($urandom % 8000) == 0) sc_reset_left = 1 + $urandom % 8;
    sc_rst_n = sc_reset_left == 0;
    if (sc_reset_left != 0) sc_reset_left--;
    sc_watch     = ACTION_IDX_W'($urandom % 4);
    sc_lk_valid  = chance(offer_percent) && chance(90);
    sc_lk_index  = chance(50) ? sc_index() : ACTION_IDX_W'($urandom % ACTIONS);
    sc_lk_bytes  = PKT_LEN_W'($urandom);
    sc_acc_valid = chance(60);
    sc_acc_kind  = chance(70) ? 2'd0 : 2'($urandom);
    sc_acc_copy  = chance(50);
    sc_acc_clear = chance(50);
    sc_acc_index = sc_index();
    sc_cancel    = chance(15);
  endtask

  // Injected flips now and then, and a double one rarely
  function automatic logic [1:0] inject_draw();
    if (chance(2)) return 2'd2;
    if (chance(8)) return 2'd1;
    return 2'd0;
  endfunction

  task automatic drive_scrub_ovf();
    so_rst_n       = ($urandom % 5000) != 0;
    so_valid       = chance(offer_percent);
    so_gen         = chance(50);
    so_key         = KEY_W'({$urandom, $urandom});
    so_op_valid    = chance(40);
    so_op_kind     = 2'($urandom);
    so_op_index    = 1'($urandom);
    so_op_write_a  = chance(60);
    so_op_write_b  = chance(50);
    so_op_gen      = chance(50);
    so_op_slot     = SLOT_W'({$urandom, $urandom, $urandom, $urandom});
    so_op_vis      = chance(50);
    so_op_inject   = inject_draw();
    so_cancel      = chance(20);
    so_upset       = chance(3);
    so_upset_entry = 1'($urandom);
    so_upset_part  = 2'($urandom);
    so_upset_bit   = 8'($urandom % 140);
    so_watch       = 1'($urandom);
  endtask

  // Lookups come in phases, so that write-backs wait behind them
  task automatic drive_scrub_action();
    sa_rst_n     = ($urandom % 5000) != 0;
    sa_lk_read   = chance(offer_percent);
    sa_lk_index  = ACTION_ADDR_W'($urandom);
    sa_op_valid  = chance(40);
    sa_op_kind   = 2'($urandom);
    sa_op_index  = ACTION_ADDR_W'($urandom);
    sa_op_data   = {$urandom, $urandom};
    sa_op_inject = inject_draw();
    sa_cancel    = chance(20);
    sa_watch     = ACTION_ADDR_W'($urandom);
  endtask

  // Events that show the properties were exercised
  int unsigned writes_sent;
  int unsigned writes_pergen;
  int unsigned scrubs_sent;
  int unsigned commits;
  int unsigned credits_out;
  int unsigned watched_pops[2];
  int unsigned cpl_retired;
  int unsigned cpl_restarts;
  int unsigned cpl_watched;
  int unsigned halt_allocs;
  int unsigned halt_restarts;
  int unsigned halt_error_cycles;
  int unsigned order_compares;
  int unsigned order_rule_decided;
  int unsigned order_equal;
  int unsigned scrub_writes[2];
  int unsigned scrub_writebacks[2];
  int unsigned scrub_lookups[2];
  int unsigned scrub_returns[2];
  int unsigned scrub_races[2];
  int unsigned ctr_watched_hits;
  int unsigned ctr_watched_reads;
  int unsigned ctr_scrubs_fixed;
  int unsigned ctr_hit_in_scrub;
  int unsigned ctr_host_in_scrub;
  int unsigned ctr_clear_meets_hit;
  int unsigned ctr_hit_meets_clear;
  int unsigned ovf_host_writes;
  int unsigned ovf_write_backs;
  int unsigned ovf_reads;
  int unsigned ovf_upsets;
  int unsigned ovf_cancels;
  int unsigned action_host_writes;
  int unsigned action_write_backs;
  int unsigned action_lookups;
  int unsigned action_reads;
  int unsigned action_upsets;
  int unsigned action_cancels;

  always @(posedge clk) begin
    if (u_interlock.rst_n && u_interlock.write_sent) writes_sent++;
    if (u_interlock.rst_n && u_interlock.write_sent && u_interlock.acc_op.write_b) writes_pergen++;
    if (u_interlock.rst_n && u_interlock.scrub_sent) scrubs_sent++;
    if (u_interlock.rst_n && u_interlock.u_gen.commit_go) commits++;
    if (u_credit.rst_n && !u_credit.key_ready && u_credit.u_gen.credits_r == '0) credits_out++;
    if (u_fifo_small.pop && u_fifo_small.watched_r && u_fifo_small.ahead_r == '0) watched_pops[0]++;
    if (u_fifo_result.pop && u_fifo_result.watched_r && u_fifo_result.ahead_r == '0)
      watched_pops[1]++;
    if (u_cpl.rst_n && u_cpl.cpl_inc) cpl_retired++;
    if (u_cpl.rst_n && u_cpl.restart_taken) cpl_restarts++;
    if (u_cpl.rst_n && u_cpl.pair && u_cpl.pair_cpl && u_cpl.watching_r &&
        u_cpl.pair_ord == u_cpl.watch_n_r)
      cpl_watched++;
    if (u_halt.rst_n && u_halt.alloc) halt_allocs++;
    if (u_halt.rst_n && u_halt.restart_taken) halt_restarts++;
    if (u_halt.rst_n && u_halt.err_state) halt_error_cycles++;
    if (or_first_hit && or_second_hit) begin
      order_compares++;
      if (or_first_prio == or_second_prio && or_first_rule_id != or_second_rule_id)
        order_rule_decided++;
      if (or_first_prio == or_second_prio && or_first_rule_id == or_second_rule_id) order_equal++;
    end
    if (u_scrub_tree.rst_n) begin
      scrub_writes[0] += u_scrub_tree.u_node_word.host_lands + u_scrub_tree.u_base0_word.host_lands +
          u_scrub_tree.u_base1_word.host_lands + u_scrub_tree.u_leaf_word.host_lands;
      scrub_writebacks[0] += u_scrub_tree.u_node_word.writeback +
          u_scrub_tree.u_base0_word.writeback + u_scrub_tree.u_base1_word.writeback +
          u_scrub_tree.u_leaf_word.writeback;
      scrub_lookups[0] += (u_scrub_tree.level_check_r && u_scrub_tree.level_node_known_r) +
          (u_scrub_tree.leaf_lookup_r[1] && u_scrub_tree.leaf_known_r);
      scrub_returns[0] += u_scrub_tree.ret_valid && (u_scrub_tree.node_read ||
          u_scrub_tree.base_read != '0 || u_scrub_tree.leaf_read);
      scrub_races[0] += (u_scrub_tree.u_node_word.writeback && u_scrub_tree.u_node_word.offered_r) +
          (u_scrub_tree.u_leaf_word.writeback && u_scrub_tree.u_leaf_word.offered_r);
    end
    if (u_scrub_bkt.rst_n) begin
      scrub_writes[1] += u_scrub_bkt.u_slot_word.host_lands +
          u_scrub_bkt.g_vis_word[0].u_vis_word.host_lands +
          u_scrub_bkt.g_vis_word[1].u_vis_word.host_lands;
      scrub_writebacks[1] += u_scrub_bkt.u_slot_word.writeback +
          u_scrub_bkt.g_vis_word[0].u_vis_word.writeback +
          u_scrub_bkt.g_vis_word[1].u_vis_word.writeback;
      scrub_lookups[1] += (u_scrub_bkt.slot_check_r && u_scrub_bkt.slot_known_r) +
          (u_scrub_bkt.vis_check_r && u_scrub_bkt.vis_known_r);
      scrub_returns[1] += u_scrub_bkt.ret_valid && (u_scrub_bkt.slot_read ||
          u_scrub_bkt.vis_read != '0);
      scrub_races[1] += (u_scrub_bkt.u_slot_word.writeback && u_scrub_bkt.u_slot_word.offered_r) +
          (u_scrub_bkt.g_vis_word[0].u_vis_word.writeback &&
           u_scrub_bkt.g_vis_word[0].u_vis_word.offered_r) +
          (u_scrub_bkt.g_vis_word[1].u_vis_word.writeback &&
           u_scrub_bkt.g_vis_word[1].u_vis_word.offered_r);
    end
    if (u_scrub_ctr.rst_n) begin
      if (u_scrub_ctr.watched_hit) ctr_watched_hits++;
      if (u_scrub_ctr.ret_valid && !u_scrub_ctr.ret.cancelled && !u_scrub_ctr.op_scrub_r &&
          u_scrub_ctr.op_index_r == u_scrub_ctr.watch_r)
        ctr_watched_reads++;
      if (u_scrub_ctr.scrub_fixed) ctr_scrubs_fixed++;
      if (u_scrub_ctr.scrub_fixed && u_scrub_ctr.scrub_hit_r) ctr_hit_in_scrub++;
      if (u_scrub_ctr.scrub_fixed && u_scrub_ctr.scrub_host_r) ctr_host_in_scrub++;
      if (u_scrub_ctr.clear_meets_hit) ctr_clear_meets_hit++;
      if (u_scrub_ctr.hit_meets_clear) ctr_hit_meets_clear++;
    end
    if (u_scrub_ovf.rst_n && u_scrub_ovf.write_host != '0) ovf_host_writes++;
    if (u_scrub_ovf.rst_n && u_scrub_ovf.write_scrub != '0) ovf_write_backs++;
    if (u_scrub_ovf.rst_n && u_scrub_ovf.ret_watch && u_scrub_ovf.good == '1) ovf_reads++;
    if (u_scrub_ovf.rst_n && u_scrub_ovf.upset) ovf_upsets++;
    if (u_scrub_ovf.rst_n && u_scrub_ovf.ret_valid && u_scrub_ovf.ret.cancelled) ovf_cancels++;
    if (u_scrub_action.rst_n && u_scrub_action.write_host) action_host_writes++;
    if (u_scrub_action.rst_n && u_scrub_action.write_scrub) action_write_backs++;
    if (u_scrub_action.rst_n && u_scrub_action.lk_watch_r[1] && u_scrub_action.lk_good_r[1])
      action_lookups++;
    if (u_scrub_action.rst_n && u_scrub_action.ret_watch && u_scrub_action.good) action_reads++;
    if (u_scrub_action.rst_n && u_scrub_action.upset_watch) action_upsets++;
    if (u_scrub_action.rst_n && u_scrub_action.ret_valid && u_scrub_action.ret.cancelled)
      action_cancels++;
  end

  initial begin
    int unsigned cycles;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 200000;
    phase_cycles  = 0;
    offer_percent = 70;
    drain_percent = 50;
    il_rst_n      = 1'b0;
    cr_rst_n      = 1'b0;
    ff_rst_n      = '0;
    cp_rst_n      = 1'b0;
    hl_rst_n      = 1'b0;
    st_rst_n      = 1'b0;
    sb_rst_n      = 1'b0;
    st_watch_node = '0;
    st_watch_leaf = '0;
    sb_watch      = '0;
    sc_rst_n      = 1'b0;
    sc_reset_left = 8;
    drive_scrub_ovf();
    drive_scrub_action();
    so_rst_n = 1'b0;
    sa_rst_n = 1'b0;
    foreach (order_pool[i]) order_pool[i] = PRIO_W'($urandom);
    drive_order();
    repeat (cycles) begin
      @(negedge clk);
      if (phase_cycles == 0) begin
        phase_cycles  = 200 + $urandom % 2000;
        offer_percent = $urandom % 101;
        drain_percent = $urandom % 101;
        foreach (order_pool[i]) order_pool[i] = PRIO_W'($urandom);
      end
      phase_cycles--;
      drive_interlock();
      drive_credit();
      drive_fifos();
      drive_cpl();
      drive_halt();
      drive_order();
      drive_scrub_tree();
      drive_scrub_bkt();
      drive_scrub_ctr();
      drive_scrub_ovf();
      drive_scrub_action();
    end

    $display("writes %0d (per-generation %0d), scrubs %0d, commits %0d, credits out %0d",
             writes_sent, writes_pergen, scrubs_sent, commits, credits_out);
    $display("watched words out: %0d at depth 5, %0d at depth %0d", watched_pops[0],
             watched_pops[1], result_fifo_depth(12, 8));
    $display("completions retired %0d, restarts %0d, watched completions written %0d", cpl_retired,
             cpl_restarts, cpl_watched);
    $display("halt: reservations %0d, restarts after a write error %0d, cycles in error %0d",
             halt_allocs, halt_restarts, halt_error_cycles);
    $display("records compared %0d, equal priority %0d, equal records %0d", order_compares,
             order_rule_decided, order_equal);
    for (int u = 0; u < 2; u++) begin
      $display(
          "scrub %s: host writes %0d, write-backs %0d (%0d racing a host write), lookups %0d, readbacks %0d",
          u == 0 ? "tree" : "bucket", scrub_writes[u], scrub_writebacks[u], scrub_races[u],
          scrub_lookups[u], scrub_returns[u]);
      if (scrub_writes[u] == 0 || scrub_writebacks[u] == 0 || scrub_lookups[u] == 0 ||
          scrub_returns[u] == 0)
        $error(
            "the scrub harness of the %s did not reach every property", u == 0 ? "tree" : "bucket"
        );
    end
    $display("counters: watched hits %0d, watched host reads %0d, scrubs corrected %0d",
             ctr_watched_hits, ctr_watched_reads, ctr_scrubs_fixed);
    $display("counters: a hit %0d and a host op %0d in a scrub's window, clear and hit %0d and %0d",
             ctr_hit_in_scrub, ctr_host_in_scrub, ctr_clear_meets_hit, ctr_hit_meets_clear);
    $display("scrub ovf: host writes %0d, write-backs %0d, reads %0d, upsets %0d, cancels %0d",
             ovf_host_writes, ovf_write_backs, ovf_reads, ovf_upsets, ovf_cancels);
    $display(
        "scrub action: host writes %0d, write-backs %0d, lookups %0d, reads %0d, upsets %0d, cancels %0d",
        action_host_writes, action_write_backs, action_lookups, action_reads, action_upsets,
        action_cancels);
    if (writes_pergen == 0 || scrubs_sent == 0 || commits == 0 || credits_out == 0 ||
        watched_pops[0] == 0 || watched_pops[1] == 0 || cpl_retired == 0 || cpl_restarts == 0 ||
        cpl_watched == 0 || halt_allocs == 0 || halt_restarts == 0 || order_rule_decided == 0 ||
        order_equal == 0 || ctr_watched_reads == 0 || ctr_hit_in_scrub == 0 ||
        ctr_host_in_scrub == 0 || ctr_clear_meets_hit == 0 || ctr_hit_meets_clear == 0 ||
        ovf_host_writes == 0 || ovf_write_backs == 0 || ovf_reads == 0 ||
        ovf_upsets == 0 || ovf_cancels == 0 || action_host_writes == 0 || action_write_backs == 0 ||
        action_lookups == 0 || action_reads == 0 || action_upsets == 0 || action_cancels == 0) begin
      $error("the run did not reach every property");
    end
    $finish;
  end

endmodule
