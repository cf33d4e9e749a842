// Scrubs, host writes and upsets on the overflow entries of cla_ovf
module cla_scrub_ovf_fv
  import cla_pkg::*;
  import cla_ecc_pkg::*;
#(
    parameter  int unsigned OVF_ENTRIES = 2,
    parameter  int unsigned DATA_SEEDS  = 4,
    localparam int unsigned INDEX_W     = $clog2(OVF_ENTRIES),
    localparam int unsigned SLOT_WORD_W = ecc_word_w(SLOT_W),
    localparam int unsigned VIS_WORD_W  = ecc_word_w(1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    // Lookups
    input logic               i_valid,
    input logic               i_gen,
    input logic [  KEY_W-1:0] i_key,
    // Access bus
    input logic               i_op_valid,
    input logic [        1:0] i_op_kind,
    input logic [INDEX_W-1:0] i_op_index,
    input logic               i_op_write_a,
    input logic               i_op_write_b,
    input logic               i_op_gen,
    input logic [ SLOT_W-1:0] i_op_slot,
    input logic               i_op_vis,
    input logic [        1:0] i_op_inject,
    input logic               i_cancel,
    // Upset of one stored bit
    input logic               i_upset,
    input logic [INDEX_W-1:0] i_upset_entry,
    input logic [        1:0] i_upset_part,
    input logic [        7:0] i_upset_bit,
    // Watched entry, taken at reset
    input logic [INDEX_W-1:0] i_watch
);

  localparam logic [1:0] KIND_WRITE = 2'd0;
  localparam logic [1:0] KIND_READ = 2'd1;

  // Parts of an entry: slot word, visibility of generation 0, of generation 1
  localparam int unsigned PARTS = 3;

  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Legal operations
  // ---------------------------------------------------------------------------
  logic    acc_ready;
  logic    acc_valid;
  acc_op_t acc_op;
  logic    clear_done;
  logic    op_write;
  logic    op_scrub;

  assign op_write = i_op_kind == KIND_WRITE;
  assign op_scrub = i_op_kind[1];

  // The proof writes words built from a few free bits, each repeated across
  // the whole word. Every stored bit still takes both values, and the SECDED
  // parity over a word then has few free terms, which the solvers need.
  logic [SLOT_W-1:0] op_slot;

`ifdef FORMAL
  always_comb begin
    for (int i = 0; i < int'(SLOT_W); i++) op_slot[i] = i_op_slot[i%DATA_SEEDS];
  end
`else
  assign op_slot = i_op_slot;
`endif

  always_comb begin
    acc_op           = '0;
    acc_op.table_sel = TBL_OVF;
    acc_op.index     = 32'(i_op_index) < OVF_ENTRIES ? 16'(i_op_index) : '0;
    acc_op.read      = i_op_kind == KIND_READ;
    acc_op.scrub     = op_scrub;
    if (op_write) begin
      acc_op.write_a            = i_op_write_a;
      acc_op.write_b            = i_op_write_b || !i_op_write_a;
      acc_op.gen                = i_op_gen;
      acc_op.data_a[SLOT_W-1:0] = op_slot;
      acc_op.data_b[0]          = i_op_vis;
      acc_op.inject             = i_op_inject == 2'd3 ? INJECT_NONE : inject_e'(i_op_inject);
    end
  end

  assign acc_valid = i_op_valid && acc_ready;

  // The operation in the unit, from its load to its return
  logic                   ret_valid;
  acc_ret_t               ret;
  logic                   busy_r;
  logic                   cancel_sent_r;
  logic                   held_read_r;
  logic                   held_scrub_r;
  logic                   held_write_a_r;
  logic                   held_write_b_r;
  logic                   held_gen_r;
  logic     [INDEX_W-1:0] held_index_r;
  logic     [ SLOT_W-1:0] held_slot_r;
  logic                   held_vis_r;
  inject_e                held_inject_r;
  logic                   cancel;
  logic                   held_write;
  logic                   held_scrub;
  logic                   held_read;
  logic     [  PARTS-1:0] held_parts;
  logic     [        1:0] held_weight;

  assign held_write = busy_r && (held_write_a_r || held_write_b_r);
  assign held_scrub = busy_r && held_scrub_r;
  assign held_read = busy_r && held_read_r;
  assign held_parts = {held_write_b_r && held_gen_r, held_write_b_r && !held_gen_r, held_write_a_r};
  assign held_weight = held_inject_r == INJECT_DOUBLE ? 2'd2 :
      held_inject_r == INJECT_SINGLE ? 2'd1 : 2'd0;

  // A cancel only meets a scrub after its load, once, as cla_gen sends it
  assign cancel = i_cancel && held_scrub && !cancel_sent_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r        <= 1'b0;
      cancel_sent_r <= 1'b0;
    end else if (acc_valid) begin
      busy_r        <= 1'b1;
      cancel_sent_r <= 1'b0;
    end else begin
      if (ret_valid) busy_r <= 1'b0;
      if (cancel) cancel_sent_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_valid) begin
      held_read_r    <= acc_op.read;
      held_scrub_r   <= acc_op.scrub;
      held_write_a_r <= acc_op.write_a;
      held_write_b_r <= acc_op.write_b;
      held_gen_r     <= acc_op.gen;
      held_index_r   <= INDEX_W'(acc_op.index);
      held_slot_r    <= acc_op.data_a[SLOT_W-1:0];
      held_vis_r     <= acc_op.data_b[0];
      held_inject_r  <= acc_op.inject;
    end
  end

  // Lookups wait for the clear, as the key port does. Their results are not
  // checked here.
  best_t best;

  cla_ovf #(
      .NUM_TREES    (1),
      .NODE_STAGES  (4),
      .BUCKET_STAGES(2),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) u_ovf (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_valid     (i_valid && clear_done),
      .i_gen       (i_gen),
      .i_key       (i_key),
      .o_best      (best),
      .i_acc_valid (acc_valid),
      .i_acc_op    (acc_op),
      .o_acc_ready (acc_ready),
      .i_acc_cancel(cancel),
      .o_ret_valid (ret_valid),
      .o_ret       (ret),
      .o_clear_done(clear_done)
  );

  // ---------------------------------------------------------------------------
  // Stored words, with upsets
  // ---------------------------------------------------------------------------
  // The proof cuts the entries' storage flops and rebuilds them here from the
  // unit's own write enables and write bus, with the upset mask on top. The
  // simulation flips the real flop instead and checks the rebuilt word
  // against it.
  logic [SLOT_WORD_W-1:0]                                  bus_slot;
  logic [            1:0][ VIS_WORD_W-1:0]                 bus_vis;
  logic [OVF_ENTRIES-1:0][      PARTS-1:0]                 writing;
  logic [OVF_ENTRIES-1:0][SLOT_WORD_W-1:0]                 real_slot;
  logic [OVF_ENTRIES-1:0][            1:0][VIS_WORD_W-1:0] real_vis;
  logic [OVF_ENTRIES-1:0][SLOT_WORD_W-1:0]                 model_slot_r;
  logic [OVF_ENTRIES-1:0][            1:0][VIS_WORD_W-1:0] model_vis_r;
  logic [OVF_ENTRIES-1:0][SLOT_WORD_W-1:0]                 mask_slot_r = '0;
  logic [OVF_ENTRIES-1:0][            1:0][VIS_WORD_W-1:0] mask_vis_r = '0;
  logic [OVF_ENTRIES-1:0][SLOT_WORD_W-1:0]                 stored_slot;
  logic [OVF_ENTRIES-1:0][            1:0][VIS_WORD_W-1:0] stored_vis;
  logic [OVF_ENTRIES-1:0][      PARTS-1:0][           1:0] flips_r;

  assign bus_slot = u_ovf.g_bank.bus_slot_word;
  assign bus_vis  = u_ovf.g_bank.bus_vis_word;

  // The entry's corrected copy, which the compare starts from, and the
  // fields it registers for the pair level
  localparam int unsigned FIELDS_W = PRIO_W + RULE_ID_W + ACTION_IDX_W;

  logic [OVF_ENTRIES-1:0][  SLOT_W-1:0] copy_data;
  logic [OVF_ENTRIES-1:0]               copy_uncorrectable;
  logic [OVF_ENTRIES-1:0][         1:0] copy_vis;
  logic [OVF_ENTRIES-1:0][FIELDS_W-1:0] compare_fields;

  for (genvar e = 0; e < OVF_ENTRIES; e++) begin : g_tap
    assign writing[e] = {u_ovf.g_bank.g_entry[e].write_vis, u_ovf.g_bank.g_entry[e].write_slot};
    assign real_slot[e] = u_ovf.g_bank.g_entry[e].u_entry.slot_word_r;
    assign real_vis[e] = u_ovf.g_bank.g_entry[e].u_entry.vis_word_r;
    assign copy_data[e] = u_ovf.g_bank.g_entry[e].u_entry.slot_r;
    assign copy_uncorrectable[e] = u_ovf.g_bank.g_entry[e].u_entry.slot_uncorrectable_r;
    assign copy_vis[e] = u_ovf.g_bank.g_entry[e].u_entry.vis_bit;
    assign compare_fields[e] = {
      u_ovf.g_bank.g_entry[e].prio, u_ovf.g_bank.g_entry[e].rule_id, u_ovf.g_bank.g_entry[e].action
    };
  end

  // One upset at a time, on a part that holds no flip since its last write
  // and is not written at this edge
  logic                   upset;
  logic                   upset_part_ok;
  logic [    INDEX_W-1:0] upset_entry;
  logic [SLOT_WORD_W-1:0] upset_flip;

`ifdef FORMAL
  assign upset_part_ok = i_upset_part != 2'd3;
`else
  // The simulation flips slot words only, because the entry's own
  // a_vis_own_write takes any change of a visibility word without a write
  // for a fault
  assign upset_part_ok = i_upset_part == 2'd0;
`endif

  assign upset_entry = 32'(i_upset_entry) < OVF_ENTRIES ? i_upset_entry : '0;
  assign upset_flip = SLOT_WORD_W'(1) << i_upset_bit;
  assign upset = i_upset && clear_done && upset_part_ok &&
      32'(i_upset_bit) < (i_upset_part == 2'd0 ? SLOT_WORD_W : VIS_WORD_W) &&
      flips_r[upset_entry][i_upset_part] == 2'd0 && !writing[upset_entry][i_upset_part];

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < int'(OVF_ENTRIES); e++) begin
      if (writing[e][0]) begin
        model_slot_r[e] <= bus_slot;
        mask_slot_r[e]  <= '0;
      end else if (upset && upset_entry == INDEX_W'(e) && i_upset_part == 2'd0) begin
        mask_slot_r[e] <= mask_slot_r[e] ^ upset_flip;
      end
      for (int g = 0; g < 2; g++) begin
        if (writing[e][1+g]) begin
          model_vis_r[e][g] <= bus_vis[g];
          mask_vis_r[e][g]  <= '0;
        end else if (upset && upset_entry == INDEX_W'(e) && 32'(i_upset_part) == 1 + g) begin
          mask_vis_r[e][g] <= mask_vis_r[e][g] ^ VIS_WORD_W'(upset_flip);
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < int'(OVF_ENTRIES); e++) begin
      stored_slot[e] = model_slot_r[e] ^ mask_slot_r[e];
      stored_vis[e]  = model_vis_r[e] ^ mask_vis_r[e];
    end
  end

`ifndef FORMAL
  // Upset of the real flop, between edges
  logic                   upset_r;
  logic [    INDEX_W-1:0] upset_entry_r;
  logic [SLOT_WORD_W-1:0] upset_flip_r;

  always_ff @(posedge i_clk) begin
    upset_r       <= upset;
    upset_entry_r <= upset_entry;
    upset_flip_r  <= upset_flip;
  end

  for (genvar e = 0; e < OVF_ENTRIES; e++) begin : g_upset
    logic [SLOT_WORD_W-1:0] flipped;

    always @(negedge i_clk) begin
      if (upset_r && upset_entry_r == INDEX_W'(e)) begin
        flipped = u_ovf.g_bank.g_entry[e].u_entry.slot_word_r ^ upset_flip_r;
        force u_ovf.g_bank.g_entry[e].u_entry.slot_word_r = flipped;
        release u_ovf.g_bank.g_entry[e].u_entry.slot_word_r;
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Shadow of the watched entry
  // ---------------------------------------------------------------------------
  logic [INDEX_W-1:0] watch_r;
  logic [ SLOT_W-1:0] shadow_slot_r;
  logic [        1:0] shadow_vis_r;
  logic               host_since_scrub_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) watch_r <= 32'(i_watch) < OVF_ENTRIES ? i_watch : '0;
  end

  // Writes at this edge, sorted by what owns them
  logic [PARTS-1:0] write_watch;
  logic [PARTS-1:0] write_host;
  logic [PARTS-1:0] write_scrub;

  assign write_watch = clear_done ? writing[watch_r] : '0;
  assign write_host  = held_write && held_index_r == watch_r ? write_watch & held_parts : '0;
  assign write_scrub = held_scrub && held_index_r == watch_r ? write_watch : '0;

  // After the clear every word is zero with clean check bits
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      shadow_slot_r <= '0;
      shadow_vis_r  <= '0;
    end else begin
      if (write_host[0]) shadow_slot_r <= held_slot_r;
      for (int g = 0; g < 2; g++) begin
        if (write_host[1+g]) shadow_vis_r[g] <= held_vis_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || acc_valid) host_since_scrub_r <= 1'b0;
    else if (write_host != '0) host_since_scrub_r <= 1'b1;
  end

  // Parts of the watched entry that the host write in the unit has landed
  logic [PARTS-1:0] landed_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || acc_valid) landed_r <= '0;
    else landed_r <= landed_r | write_host;
  end

  // Flips since each part's last write: injected, then upsets
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < int'(OVF_ENTRIES); e++) begin
      for (int p = 0; p < int'(PARTS); p++) begin
        if (!rst_n) begin
          flips_r[e][p] <= '0;
        end else if (writing[e][p]) begin
          flips_r[e][p] <= held_write && held_index_r == INDEX_W'(e) && held_parts[p] ?
              held_weight : 2'd0;
        end else if (upset && upset_entry == INDEX_W'(e) && 32'(i_upset_part) == p) begin
          flips_r[e][p] <= flips_r[e][p] + 2'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // What leaves the unit for the watched entry
  // ---------------------------------------------------------------------------
  logic [PARTS-1:0] good;

  always_comb begin
    for (int p = 0; p < int'(PARTS); p++) good[p] = clear_done && flips_r[watch_r][p] <= 2'd1;
  end

  // Stored words through SECDED
  logic [ecc_check_w(SLOT_W)-1:0]                     stored_syndrome;
  logic [             SLOT_W-1:0]                     stored_data;
  logic                                               stored_uncorrectable;
  logic [                    1:0][ecc_check_w(1)-1:0] stored_vis_syndrome;
  logic [                    1:0]                     stored_vis_bit;
  logic [                    1:0]                     stored_vis_uncorrectable;

  cla_ecc_syn #(
      .DATA_W(SLOT_W)
  ) u_stored_syn (
      .i_word    (stored_slot[watch_r]),
      .o_syndrome(stored_syndrome)
  );

  cla_ecc_fix #(
      .DATA_W(SLOT_W)
  ) u_stored_fix (
      .i_word         (stored_slot[watch_r]),
      .i_syndrome     (stored_syndrome),
      .o_data         (stored_data),
      .o_corrected    (),
      .o_uncorrectable(stored_uncorrectable)
  );

  for (genvar g = 0; g < 2; g++) begin : g_stored_vis
    cla_ecc_syn #(
        .DATA_W(1)
    ) u_syn (
        .i_word    (stored_vis[watch_r][g]),
        .o_syndrome(stored_vis_syndrome[g])
    );

    cla_ecc_fix #(
        .DATA_W(1)
    ) u_fix (
        .i_word         (stored_vis[watch_r][g]),
        .i_syndrome     (stored_vis_syndrome[g]),
        .o_data         (stored_vis_bit[g:g]),
        .o_corrected    (),
        .o_uncorrectable(stored_vis_uncorrectable[g])
    );
  end

  // The written word through SECDED
  logic [ecc_check_w(SLOT_W)-1:0]                     bus_syndrome;
  logic [             SLOT_W-1:0]                     bus_data;
  logic                                               bus_uncorrectable;
  logic [                    1:0][ecc_check_w(1)-1:0] bus_vis_syndrome;
  logic [                    1:0]                     bus_vis_bit;

  cla_ecc_syn #(
      .DATA_W(SLOT_W)
  ) u_bus_syn (
      .i_word    (bus_slot),
      .o_syndrome(bus_syndrome)
  );

  cla_ecc_fix #(
      .DATA_W(SLOT_W)
  ) u_bus_fix (
      .i_word         (bus_slot),
      .i_syndrome     (bus_syndrome),
      .o_data         (bus_data),
      .o_corrected    (),
      .o_uncorrectable(bus_uncorrectable)
  );

  for (genvar g = 0; g < 2; g++) begin : g_bus_vis
    cla_ecc_syn #(
        .DATA_W(1)
    ) u_syn (
        .i_word    (bus_vis[g]),
        .o_syndrome(bus_vis_syndrome[g])
    );

    cla_ecc_fix #(
        .DATA_W(1)
    ) u_fix (
        .i_word         (bus_vis[g]),
        .i_syndrome     (bus_vis_syndrome[g]),
        .o_data         (bus_vis_bit[g:g]),
        .o_corrected    (),
        .o_uncorrectable()
    );
  end


  // Fields registered from the copy a cycle ago
  logic [  SLOT_W-1:0] last_shadow_r;
  logic                last_good_r;
  logic [FIELDS_W-1:0] last_fields;

  always_ff @(posedge i_clk) begin
    last_shadow_r <= shadow_slot_r;
    last_good_r   <= rst_n && good[0];
  end

  assign last_fields = {
    last_shadow_r[SLOT_PRIO_OFF+:PRIO_W],
    last_shadow_r[SLOT_RULE_OFF+:RULE_ID_W],
    last_shadow_r[SLOT_ACTION_OFF+:ACTION_IDX_W]
  };

  // Returns of host writes, readbacks and scrubs of the watched entry
  logic ret_write;
  logic ret_watch;

  assign ret_write = ret_valid && clear_done && held_write && held_index_r == watch_r;

  assign ret_watch = ret_valid && clear_done && (held_read || held_scrub) &&
      held_index_r == watch_r && !ret.cancelled;

  // Writes of the watched entry after the clear
  logic [PARTS-1:0] write_stray;
  logic             host_vis_ok;
  logic             scrub_vis_ok;

  assign write_stray = write_watch & ~(write_host | write_scrub);

  always_comb begin
    host_vis_ok  = 1'b1;
    scrub_vis_ok = 1'b1;
    for (int g = 0; g < 2; g++) begin
      if (write_host[1+g] && held_weight <= 2'd1 && bus_vis_bit[g] != held_vis_r)
        host_vis_ok = 1'b0;
      if (write_host[1+g] && held_weight == 2'd0 && bus_vis_syndrome[g] != '0) host_vis_ok = 1'b0;
      if (write_scrub[1+g] && (flips_r[watch_r][1+g] > 2'd1 || bus_vis_syndrome[g] != '0 ||
                               bus_vis_bit[g] != shadow_vis_r[g]))
        scrub_vis_ok = 1'b0;
    end
  end

`ifdef FORMAL
  // The cut storage flops hold the rebuilt words
  always_comb begin
    for (int e = 0; e < int'(OVF_ENTRIES); e++) begin
      assume (real_slot[e] == stored_slot[e]);
      assume (real_vis[e] == stored_vis[e]);
    end
  end

  // A host write lands its own data, and nothing else writes the entry but
  // the write-back of a scrub of it
  f_write_owned :
  assert property (@(posedge i_clk) !rst_n || write_stray == '0);

  f_host_landed :
  assert property (@(posedge i_clk) !rst_n || !ret_write || (landed_r | write_host) == held_parts);

  f_host_slot :
  assert property (@(posedge i_clk) !rst_n || !write_host[0] || held_weight > 2'd1 ||
      (bus_data == held_slot_r && !bus_uncorrectable &&
       (held_weight != 2'd0 || bus_syndrome == '0)));

  f_host_vis :
  assert property (@(posedge i_clk) !rst_n || host_vis_ok);

  // A scrub writes back only the correction of what it read, and never
  // after a host write of the entry that landed after its read
  f_scrub_slot :
  assert property (@(posedge i_clk) !rst_n || !write_scrub[0] ||
      (flips_r[watch_r][0] <= 2'd1 && bus_syndrome == '0 && bus_data == shadow_slot_r));

  f_scrub_vis :
  assert property (@(posedge i_clk) !rst_n || scrub_vis_ok);

  f_scrub_order :
  assert property (@(posedge i_clk) !rst_n || write_scrub == '0 || !host_since_scrub_r);

  // The entry reads as the last host write, in the stored word, the
  // corrected copy, the compare fields, readbacks and scrub reads
  f_stored_slot :
  assert property (@(posedge i_clk) !rst_n || !good[0] ||
      (stored_data == shadow_slot_r && !stored_uncorrectable));

  f_stored_vis :
  assert property (@(posedge i_clk) !rst_n ||
      ((!good[1] || (stored_vis_bit[0] == shadow_vis_r[0] && !stored_vis_uncorrectable[0])) &&
       (!good[2] || (stored_vis_bit[1] == shadow_vis_r[1] && !stored_vis_uncorrectable[1]))));

  f_copy :
  assert property (@(posedge i_clk) !rst_n || !good[0] ||
      (copy_data[watch_r] == shadow_slot_r && !copy_uncorrectable[watch_r]));

  f_copy_vis :
  assert property (@(posedge i_clk) !rst_n ||
      ((!good[1] || copy_vis[watch_r][0] == shadow_vis_r[0]) &&
       (!good[2] || copy_vis[watch_r][1] == shadow_vis_r[1])));

  f_fields :
  assert property (@(posedge i_clk) !rst_n || !last_good_r ||
      compare_fields[watch_r] == last_fields);

  f_ret_slot :
  assert property (@(posedge i_clk) !rst_n || !ret_watch || !good[0] ||
      ret.data[SLOT_W-1:0] == shadow_slot_r);

  f_ret_vis :
  assert property (@(posedge i_clk) !rst_n || !ret_watch ||
      ((!good[1] || ret.data[OVF_VIS_OFF] == shadow_vis_r[0]) &&
       (!good[2] || ret.data[OVF_VIS_OFF+1] == shadow_vis_r[1])));

  f_ret_flag :
  assert property (@(posedge i_clk) !rst_n || !ret_watch || good != '1 || !ret.uncorrectable);

  // A write-back of the watched entry while a host write to it waits
  c_race :
  cover property (@(posedge i_clk) rst_n && write_scrub[0] && i_op_valid && op_write &&
      i_op_index == watch_r);
`else
  for (genvar e = 0; e < OVF_ENTRIES; e++) begin : g_check_model
    a_model :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        clear_done |-> real_slot[e] == stored_slot[e] && real_vis[e] == stored_vis[e]);
  end

  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!rst_n) write_stray == '0);

  a_host_landed :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      ret_write |-> (landed_r | write_host) == held_parts);

  a_host_slot :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      write_host[0] && held_weight <= 2'd1 |->
      bus_data == held_slot_r && !bus_uncorrectable &&
      (held_weight != 2'd0 || bus_syndrome == '0));

  a_host_vis :
  assert property (@(posedge i_clk) disable iff (!rst_n) host_vis_ok);

  a_scrub_slot :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      write_scrub[0] |->
      flips_r[watch_r][0] <= 2'd1 && bus_syndrome == '0 && bus_data == shadow_slot_r);

  a_scrub_vis :
  assert property (@(posedge i_clk) disable iff (!rst_n) scrub_vis_ok);

  a_scrub_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) write_scrub != '0 |-> !host_since_scrub_r);

  a_stored_slot :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      good[0] |-> stored_data == shadow_slot_r && !stored_uncorrectable);

  for (genvar g = 0; g < 2; g++) begin : g_check_vis
    a_stored_vis :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        good[1+g] |-> stored_vis_bit[g] == shadow_vis_r[g] && !stored_vis_uncorrectable[g]);

    a_copy_vis :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        good[1+g] |-> copy_vis[watch_r][g] == shadow_vis_r[g]);

    a_ret_vis :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        ret_watch && good[1+g] |-> ret.data[OVF_VIS_OFF+g] == shadow_vis_r[g]);
  end

  a_copy :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      good[0] |-> copy_data[watch_r] == shadow_slot_r && !copy_uncorrectable[watch_r]);

  a_fields :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      last_good_r |-> compare_fields[watch_r] == last_fields);

  a_ret_slot :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      ret_watch && good[0] |-> ret.data[SLOT_W-1:0] == shadow_slot_r);

  a_ret_flag :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      ret_watch && good == '1 |-> !ret.uncorrectable);
`endif

endmodule
