// Coloane-ACL packet classifier top level.
//
// Keys from the parser pass the profile extractor (cla_key), are stamped with
// the current generation (cla_gen) and walk NUM_TREES tree pipelines, each
// followed by its bucket unit, while the overflow bank compares them against
// its entries. cla_res picks the best candidate, reads the action record, has
// cla_ctr count the hit and queues the result. One key pipe feeds every tree
// level and bucket stage. Host operations from the command ring (cla_upd) and
// scrubs from cla_ecc reach the table units over the access bus that cla_gen
// drives.
module cla_top
  import cla_pkg::*;
  import cla_layout_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned OVF_ENTRIES   = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // Key stream
    input  logic                  i_key_tvalid,
    output logic                  o_key_tready,
    input  logic [     HDR_W-1:0] i_key_tdata,
    input  logic [KEY_USER_W-1:0] i_key_tuser,

    // Result stream
    output logic                o_res_tvalid,
    input  logic                i_res_tready,
    output logic [RESULT_W-1:0] o_res_tdata,

    // Host memory
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    // Registers
    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,
    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic                  i_csr_wvalid,
    output logic                  o_csr_wready,
    input  logic [          31:0] i_csr_wdata,
    input  logic [           3:0] i_csr_wstrb,
    output logic                  o_csr_bvalid,
    input  logic                  i_csr_bready,
    output logic [           1:0] o_csr_bresp,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,
    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    output logic                  o_csr_rvalid,
    input  logic                  i_csr_rready,
    output logic [          31:0] o_csr_rdata,
    output logic [           1:0] o_csr_rresp,

    output logic o_irq
);

  localparam int unsigned NUM_UNITS = num_units(NUM_TREES);
  localparam int unsigned ACTION_UNIT = action_unit(NUM_TREES);
  localparam int unsigned CTR_UNIT = ctr_unit(NUM_TREES);
  localparam int unsigned OVF_UNIT = ovf_unit(NUM_TREES);
  localparam int unsigned TREE_LAT = tree_lat(NODE_STAGES);
  localparam int unsigned BKT_LAT = bkt_lat(BUCKET_STAGES);
  localparam int unsigned PIPE_DEPTH = TREE_LAT + BKT_LAT;
  localparam int unsigned PROFILE_CODE = (LAYOUT_NAME == "min") ? 0 : (LAYOUT_NAME == "ipv4") ? 1 : 2;

  // Key path
  logic                                       key_accept;
  logic                                       key_valid;
  logic        [        KEY_W-1:0]            key_value;
  meta_t                                      key_meta;

  logic                                       lk_valid;
  logic        [        KEY_W-1:0]            lk_key;
  meta_t                                      lk_meta;

  logic        [        KEY_W-1:0]            key_taps         [PIPE_DEPTH+1];
  logic        [$bits(meta_t)-1:0]            meta_taps        [PIPE_DEPTH+1];

  logic        [  NODE_STAGES-1:0][KEY_W-1:0] level_key;
  logic        [BUCKET_STAGES-1:0][KEY_W-1:0] stage_key;

  tree_out_t   [    NUM_TREES-1:0]            tree_out;
  best_t       [    NUM_TREES-1:0]            tree_best;
  best_t                                      ovf_best;
  meta_t                                      res_meta;

  // Counters
  logic                                       ctr_req_valid;
  logic        [ ACTION_IDX_W-1:0]            ctr_req_index;
  logic        [    PKT_LEN_W-1:0]            ctr_req_bytes;
  logic                                       ctr_count_valid;
  logic        [    PKT_CNT_W-1:0]            ctr_count;
  logic                                       ctr_corrected;
  logic                                       ctr_error;
  err_loc_t                                   ctr_loc;
  logic                                       ctr_scrub_wait;
  logic                                       ctr_scrub_copy;

  // Access bus
  logic        [    NUM_UNITS-1:0]            acc_valid;
  acc_op_t                                    acc_op;
  logic        [    NUM_UNITS-1:0]            acc_ready;
  logic        [    NUM_UNITS-1:0]            acc_cancel;
  logic        [    NUM_UNITS-1:0]            ret_valid;
  acc_ret_t                                   ret              [   NUM_UNITS];
  logic        [    NUM_UNITS-1:0]            unit_clear_done;
  logic                                       clear_done;

  // Engine to cla_gen
  logic                                       op_valid;
  logic                                       op_ready;
  host_op_t                                   op;
  logic                                       done_valid;
  acc_ret_t                                   done;
  logic                                       host_pending;

  // Scrubber to cla_gen
  logic                                       scrub_valid;
  logic                                       scrub_ready;
  host_op_t                                   scrub_op;
  logic                                       scrub_done_valid;
  scrub_done_t                                scrub_done;

  // Status and configuration
  logic                                       cur_gen;
  logic        [             15:0]            live0;
  logic        [             15:0]            live1;
  logic                                       leave_valid;
  logic                                       leave_gen;
  profile_t    [ NUM_PROFILES-1:0]            profile;
  logic        [ ACTION_IDX_W-1:0]            default_action;
  logic        [     ACTION_W-1:0]            fail_action;
  logic        [ ACTION_IDX_W-1:0]            fail_counter;
  logic        [             15:0]            upd_share;
  logic                                       stat_lookup;
  logic                                       stat_hit;
  logic                                       stat_miss;
  logic                                       stat_corr;
  logic                                       stat_uncorr;
  logic                                       log_res_valid;
  log_entry_t                                 log_res;
  ecc_event_t                                 event_lookup;

  // Scrubber and its registers
  logic                                       scrub_enable;
  logic        [             15:0]            scrub_interval;
  logic                                       scrub_pass;
  logic        [             31:0]            scrub_position;
  logic                                       log_scrub_valid;
  log_entry_t                                 log_scrub;
  ecc_event_t                                 event_scrub;

  // Engine and registers
  logic                                       ring_en;
  logic                                       resume;
  logic        [             63:0]            cmd_base;
  logic        [             15:0]            cmd_size;
  logic        [             15:0]            cmd_prod;
  logic        [             15:0]            cmd_cons;
  logic        [             63:0]            cpl_base;
  logic        [             15:0]            cpl_size;
  logic        [             15:0]            cpl_prod;
  logic        [             15:0]            cpl_cons;
  logic        [              1:0]            ecc_inject;
  logic                                       inject_clear;
  logic                                       cmd_cons_inc;
  logic                                       cpl_prod_inc;
  logic                                       halt;
  logic                                       halted;
  logic        [              7:0]            halt_code;
  logic                                       busy;
  logic        [  CPL_BYTES*8-1:0]            saved_cpl;
  logic                                       read_corr;
  logic                                       read_uncorr;
  logic                                       log_upd_valid;
  log_entry_t                                 log_upd;
  ecc_event_t                                 event_read;

  assign key_accept = i_key_tvalid && o_key_tready;
  assign clear_done = &unit_clear_done;

  // Profile extraction
  cla_key u_key (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (key_accept),
      .i_hdr    (i_key_tdata),
      .i_user   (i_key_tuser),
      .i_profile(profile),
      .o_valid  (key_valid),
      .o_key    (key_value),
      .o_meta   (key_meta)
  );

  // Generations, credits and table access
  cla_gen #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_gen (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_key_ready       (o_key_tready),
      .i_key_accept      (key_accept),
      .i_key_valid       (key_valid),
      .i_key             (key_value),
      .i_key_meta        (key_meta),
      .o_lk_valid        (lk_valid),
      .o_lk_key          (lk_key),
      .o_lk_meta         (lk_meta),
      .i_leave_valid     (leave_valid),
      .i_leave_gen       (leave_gen),
      .i_clear_done      (clear_done),
      .i_upd_share       (upd_share),
      .i_host_pending    (host_pending),
      .i_op_valid        (op_valid),
      .o_op_ready        (op_ready),
      .i_op              (op),
      .o_done_valid      (done_valid),
      .o_done            (done),
      .o_acc_valid       (acc_valid),
      .o_acc_op          (acc_op),
      .i_acc_ready       (acc_ready),
      .i_ret_valid       (ret_valid),
      .i_ret             (ret),
      .o_gen             (cur_gen),
      .o_live0           (live0),
      .o_live1           (live1),
      .o_acc_cancel      (acc_cancel),
      .i_scrub_valid     (scrub_valid),
      .o_scrub_ready     (scrub_ready),
      .i_scrub_op        (scrub_op),
      .o_scrub_done_valid(scrub_done_valid),
      .o_scrub_done      (scrub_done),
      .i_ctr_scrub_wait  (ctr_scrub_wait),
      .i_ctr_scrub_copy  (ctr_scrub_copy)
  );

  // Key pipe
  cla_delay #(
      .WIDTH(KEY_W),
      .DEPTH(PIPE_DEPTH)
  ) u_key_pipe (
      .i_clk (i_clk),
      .i_data(lk_key),
      .o_taps(key_taps)
  );

  cla_delay #(
      .WIDTH($bits(meta_t)),
      .DEPTH(PIPE_DEPTH)
  ) u_meta_pipe (
      .i_clk (i_clk),
      .i_data(lk_meta),
      .o_taps(meta_taps)
  );

  always_comb begin
    for (int unsigned level = 0; level < NODE_STAGES; level++) begin
      level_key[level] = key_taps[tree_key_tap(level)];
    end
    for (int unsigned stage = 0; stage < BUCKET_STAGES; stage++) begin
      stage_key[stage] = key_taps[bkt_key_tap(NODE_STAGES, stage)];
    end
  end

  // The meta pipe has no reset, so its valid bit is unknown until the pipe has
  // filled after reset. The trees' valid bits are reset and stay in step.
  always_comb begin
    res_meta       = meta_t'(meta_taps[PIPE_DEPTH]);
    res_meta.valid = tree_best[0].valid;
  end

  // Tree pipelines and their buckets
  for (genvar tree = 0; tree < NUM_TREES; tree++) begin : g_tree
    cla_tree #(
        .NUM_TREES    (NUM_TREES),
        .NODE_STAGES  (NODE_STAGES),
        .BUCKET_STAGES(BUCKET_STAGES),
        .TREE_ID      (tree)
    ) u_tree (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (lk_valid),
        .i_gen       (lk_meta.gen),
        .i_level_key (level_key),
        .o_out       (tree_out[tree]),
        .i_acc_valid (acc_valid[tree]),
        .i_acc_op    (acc_op),
        .o_acc_ready (acc_ready[tree]),
        .i_acc_cancel(acc_cancel[tree]),
        .o_ret_valid (ret_valid[tree]),
        .o_ret       (ret[tree]),
        .o_clear_done(unit_clear_done[tree])
    );

    cla_bkt #(
        .NUM_TREES    (NUM_TREES),
        .NODE_STAGES  (NODE_STAGES),
        .BUCKET_STAGES(BUCKET_STAGES),
        .TREE_ID      (tree)
    ) u_bkt (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_in        (tree_out[tree]),
        .i_stage_key (stage_key),
        .o_best      (tree_best[tree]),
        .i_acc_valid (acc_valid[NUM_TREES+tree]),
        .i_acc_op    (acc_op),
        .o_acc_ready (acc_ready[NUM_TREES+tree]),
        .i_acc_cancel(acc_cancel[NUM_TREES+tree]),
        .o_ret_valid (ret_valid[NUM_TREES+tree]),
        .o_ret       (ret[NUM_TREES+tree]),
        .o_clear_done(unit_clear_done[NUM_TREES+tree])
    );
  end

  // Overflow bank, compared beside the trees
  cla_ovf #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) u_ovf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (lk_valid),
      .i_gen       (lk_meta.gen),
      .i_key       (lk_key),
      .o_best      (ovf_best),
      .i_acc_valid (acc_valid[OVF_UNIT]),
      .i_acc_op    (acc_op),
      .o_acc_ready (acc_ready[OVF_UNIT]),
      .i_acc_cancel(acc_cancel[OVF_UNIT]),
      .o_ret_valid (ret_valid[OVF_UNIT]),
      .o_ret       (ret[OVF_UNIT]),
      .o_clear_done(unit_clear_done[OVF_UNIT])
  );

  // Resolve, actions and result FIFO
  cla_res #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_res (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_best          (tree_best),
      .i_ovf_best      (ovf_best),
      .i_meta          (res_meta),
      .i_default_action(default_action),
      .i_fail_action   (fail_action),
      .i_fail_counter  (fail_counter),
      .o_res_tvalid    (o_res_tvalid),
      .i_res_tready    (i_res_tready),
      .o_res_tdata     (o_res_tdata),
      .o_leave_valid   (leave_valid),
      .o_leave_gen     (leave_gen),
      .o_ctr_valid     (ctr_req_valid),
      .o_ctr_index     (ctr_req_index),
      .o_ctr_bytes     (ctr_req_bytes),
      .i_ctr_valid     (ctr_count_valid),
      .i_ctr_count     (ctr_count),
      .i_ctr_corrected (ctr_corrected),
      .i_ctr_error     (ctr_error),
      .i_ctr_loc       (ctr_loc),
      .i_acc_valid     (acc_valid[ACTION_UNIT]),
      .i_acc_op        (acc_op),
      .o_acc_ready     (acc_ready[ACTION_UNIT]),
      .i_acc_cancel    (acc_cancel[ACTION_UNIT]),
      .o_ret_valid     (ret_valid[ACTION_UNIT]),
      .o_ret           (ret[ACTION_UNIT]),
      .o_clear_done    (unit_clear_done[ACTION_UNIT]),
      .o_stat_lookup   (stat_lookup),
      .o_stat_hit      (stat_hit),
      .o_stat_miss     (stat_miss),
      .o_stat_corr     (stat_corr),
      .o_stat_uncorr   (stat_uncorr),
      .o_log_valid     (log_res_valid),
      .o_log           (log_res),
      .o_event         (event_lookup)
  );

  // Counters
  cla_ctr #(
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_ctr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lk_valid    (ctr_req_valid),
      .i_lk_index    (ctr_req_index),
      .i_lk_bytes    (ctr_req_bytes),
      .o_lk_valid    (ctr_count_valid),
      .o_lk_count    (ctr_count),
      .o_lk_corrected(ctr_corrected),
      .o_lk_error    (ctr_error),
      .o_lk_loc      (ctr_loc),
      .i_acc_valid   (acc_valid[CTR_UNIT]),
      .i_acc_op      (acc_op),
      .o_acc_ready   (acc_ready[CTR_UNIT]),
      .i_acc_cancel  (acc_cancel[CTR_UNIT]),
      .o_ret_valid   (ret_valid[CTR_UNIT]),
      .o_ret         (ret[CTR_UNIT]),
      .o_clear_done  (unit_clear_done[CTR_UNIT]),
      .o_scrub_wait  (ctr_scrub_wait),
      .o_scrub_copy  (ctr_scrub_copy)
  );

  // Scrubber
  cla_ecc #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) u_ecc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear_done      (clear_done),
      .i_enable          (scrub_enable),
      .i_interval        (scrub_interval),
      .o_scrub_valid     (scrub_valid),
      .i_scrub_ready     (scrub_ready),
      .o_scrub_op        (scrub_op),
      .i_scrub_done_valid(scrub_done_valid),
      .i_scrub_done      (scrub_done),
      .o_pass            (scrub_pass),
      .o_position        (scrub_position),
      .o_log_valid       (log_scrub_valid),
      .o_log             (log_scrub),
      .o_event           (event_scrub)
  );

  // Command engine
  cla_upd #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) u_upd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .o_op_valid    (op_valid),
      .i_op_ready    (op_ready),
      .o_op          (op),
      .i_done_valid  (done_valid),
      .i_done        (done),
      .o_host_pending(host_pending),
      .i_gen         (cur_gen),
      .i_clear_done  (clear_done),
      .i_ring_en     (ring_en),
      .i_resume      (resume),
      .i_cmd_base    (cmd_base),
      .i_cmd_size    (cmd_size),
      .i_cmd_prod    (cmd_prod),
      .i_cmd_cons    (cmd_cons),
      .i_cpl_base    (cpl_base),
      .i_cpl_size    (cpl_size),
      .i_cpl_prod    (cpl_prod),
      .i_cpl_cons    (cpl_cons),
      .i_ecc_inject  (ecc_inject),
      .o_inject_clear(inject_clear),
      .o_cmd_cons_inc(cmd_cons_inc),
      .o_cpl_prod_inc(cpl_prod_inc),
      .o_halt        (halt),
      .o_halted      (halted),
      .o_halt_code   (halt_code),
      .o_busy        (busy),
      .o_saved_cpl   (saved_cpl),
      .o_read_corr   (read_corr),
      .o_read_uncorr (read_uncorr),
      .o_log_valid   (log_upd_valid),
      .o_log         (log_upd),
      .o_event       (event_read)
  );

  // Registers
  cla_csr #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES),
      .PROFILE_CODE (PROFILE_CODE)
  ) u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_csr_awvalid    (i_csr_awvalid),
      .o_csr_awready    (o_csr_awready),
      .i_csr_awaddr     (i_csr_awaddr),
      .i_csr_wvalid     (i_csr_wvalid),
      .o_csr_wready     (o_csr_wready),
      .i_csr_wdata      (i_csr_wdata),
      .i_csr_wstrb      (i_csr_wstrb),
      .o_csr_bvalid     (o_csr_bvalid),
      .i_csr_bready     (i_csr_bready),
      .o_csr_bresp      (o_csr_bresp),
      .i_csr_arvalid    (i_csr_arvalid),
      .o_csr_arready    (o_csr_arready),
      .i_csr_araddr     (i_csr_araddr),
      .o_csr_rvalid     (o_csr_rvalid),
      .i_csr_rready     (i_csr_rready),
      .o_csr_rdata      (o_csr_rdata),
      .o_csr_rresp      (o_csr_rresp),
      .o_irq            (o_irq),
      .o_profile        (profile),
      .o_default_action (default_action),
      .o_fail_action    (fail_action),
      .o_fail_counter   (fail_counter),
      .o_upd_share      (upd_share),
      .i_clear_done     (clear_done),
      .i_gen            (cur_gen),
      .i_live0          (live0),
      .i_live1          (live1),
      .i_stat_lookup    (stat_lookup),
      .i_stat_hit       (stat_hit),
      .i_stat_miss      (stat_miss),
      .i_stat_corr      (stat_corr),
      .i_stat_uncorr    (stat_uncorr),
      .i_log_res_valid  (log_res_valid),
      .i_log_res        (log_res),
      .o_ring_en        (ring_en),
      .o_resume         (resume),
      .o_cmd_base       (cmd_base),
      .o_cmd_size       (cmd_size),
      .o_cmd_prod       (cmd_prod),
      .o_cmd_cons       (cmd_cons),
      .o_cpl_base       (cpl_base),
      .o_cpl_size       (cpl_size),
      .o_cpl_prod       (cpl_prod),
      .o_cpl_cons       (cpl_cons),
      .o_ecc_inject     (ecc_inject),
      .i_inject_clear   (inject_clear),
      .i_cmd_cons_inc   (cmd_cons_inc),
      .i_cpl_prod_inc   (cpl_prod_inc),
      .i_halt           (halt),
      .i_halted         (halted),
      .i_halt_code      (halt_code),
      .i_busy           (busy),
      .i_saved_cpl      (saved_cpl),
      .i_read_corr      (read_corr),
      .i_read_uncorr    (read_uncorr),
      .i_log_upd_valid  (log_upd_valid),
      .i_log_upd        (log_upd),
      .o_scrub_enable   (scrub_enable),
      .o_scrub_interval (scrub_interval),
      .i_scrub_pass     (scrub_pass),
      .i_scrub_position (scrub_position),
      .i_log_scrub_valid(log_scrub_valid),
      .i_log_scrub      (log_scrub),
      .i_event_lookup   (event_lookup),
      .i_event_read     (event_read),
      .i_event_scrub    (event_scrub)
  );

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (NUM_TREES >= 1 && NUM_TREES <= MAX_TREES)
    else $fatal(1, "NUM_TREES out of range");
    assert (NODE_STAGES >= 4 && NODE_STAGES <= MAX_NODE_STAGES)
    else $fatal(1, "NODE_STAGES out of range");
    assert (BUCKET_STAGES >= 2 && BUCKET_STAGES <= MAX_BUCKET_STAGES)
    else $fatal(1, "BUCKET_STAGES out of range");
    assert (OVF_ENTRIES <= 512)
    else $fatal(1, "OVF_ENTRIES out of range");
  end

  a_res_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_res_tvalid && !i_res_tready |=> o_res_tvalid && $stable(
      o_res_tdata
  ));

  a_no_ready_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_done |-> !o_key_tready);

  // The bank's best reaches cla_res in the same cycle as the trees'
  a_bank_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ovf_best.valid == tree_best[0].valid);

  a_one_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(acc_valid));
`endif

endmodule
