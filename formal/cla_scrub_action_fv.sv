// Scrubs, host writes, lookups and upsets on the action table of cla_res
module cla_scrub_action_fv
  import cla_pkg::*;
  import cla_ecc_pkg::*;
#(
    parameter  int unsigned DATA_SEEDS = 4,
    localparam int unsigned WORD_W     = ecc_word_w(ACTION_W),
    localparam int unsigned ADDR_W     = ACTIONS > 1 ? $clog2(ACTIONS) : 1
) (
    input logic                i_clk,
    input logic                i_rst_n,
    // Lookups
    input logic                i_lk_read,
    input logic [  ADDR_W-1:0] i_lk_index,
    // Access bus
    input logic                i_op_valid,
    input logic [         1:0] i_op_kind,
    input logic [  ADDR_W-1:0] i_op_index,
    input logic [ACTION_W-1:0] i_op_data,
    input logic [         1:0] i_op_inject,
    input logic                i_cancel,
    // Watched word, taken at reset
    input logic [  ADDR_W-1:0] i_watch
);

  localparam logic [1:0] KIND_WRITE = 2'd0;
  localparam logic [1:0] KIND_READ = 2'd1;

  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Legal operations
  // ---------------------------------------------------------------------------
  // The proof writes words built from a few free bits, each repeated across
  // the word. Every stored bit still takes both values, and the SECDED parity
  // over a word then has few free terms, which the solvers need.
  logic [ACTION_W-1:0] op_data;

`ifdef FORMAL
  always_comb begin
    for (int i = 0; i < int'(ACTION_W); i++) op_data[i] = i_op_data[i%DATA_SEEDS];
  end
`else
  assign op_data = i_op_data;
`endif

  logic    acc_ready;
  logic    acc_valid;
  acc_op_t acc_op;
  logic    op_write;
  logic    clear_done;

  assign op_write = i_op_kind == KIND_WRITE;

  always_comb begin
    acc_op           = '0;
    acc_op.table_sel = TBL_ACTION;
    acc_op.index     = 16'(i_op_index);
    acc_op.read      = i_op_kind == KIND_READ;
    acc_op.scrub     = i_op_kind[1];
    if (op_write) begin
      acc_op.write_a              = 1'b1;
      acc_op.data_a[ACTION_W-1:0] = op_data;
      acc_op.inject               = i_op_inject == 2'd3 ? INJECT_NONE : inject_e'(i_op_inject);
    end
  end

  assign acc_valid = i_op_valid && acc_ready;

  // The operation in the unit, from its load to its return
  logic                    ret_valid;
  acc_ret_t                ret;
  logic                    busy_r;
  logic                    cancel_sent_r;
  logic                    held_write_r;
  logic                    held_read_r;
  logic                    held_scrub_r;
  logic     [  ADDR_W-1:0] held_index_r;
  logic     [ACTION_W-1:0] held_data_r;
  inject_e                 held_inject_r;
  logic                    cancel;

  // A cancel only meets a scrub after its load, once, as cla_gen sends it
  assign cancel = i_cancel && busy_r && held_scrub_r && !cancel_sent_r;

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
      held_write_r  <= acc_op.write_a;
      held_read_r   <= acc_op.read;
      held_scrub_r  <= acc_op.scrub;
      held_index_r  <= i_op_index;
      held_data_r   <= op_data;
      held_inject_r <= acc_op.inject;
    end
  end

  // Lookups wait for the clear, as the key port does
  logic                    lk_read;
  logic [ACTION_IDX_W-1:0] lk_index;
  logic [    ACTION_W-1:0] lk_data;
  logic                    lk_uncorrectable;

  assign lk_read  = i_lk_read && clear_done;
  assign lk_index = ACTION_IDX_W'(i_lk_index);

  cla_res_action u_action (
      .i_clk                   (i_clk),
      .i_rst_n                 (rst_n),
      .i_lk_read               (lk_read),
      .i_lk_index              (lk_index),
      .o_lk_data               (lk_data),
      .o_lk_corrected          (),
      .o_lk_uncorrectable      (lk_uncorrectable),
      .o_lk_uncorrectable_early(),
      .o_lk_syndrome           (),
      .i_acc_valid             (acc_valid),
      .i_acc_op                (acc_op),
      .o_acc_ready             (acc_ready),
      .i_acc_cancel            (cancel),
      .o_ret_valid             (ret_valid),
      .o_ret                   (ret),
      .o_clear_done            (clear_done)
  );

  // ---------------------------------------------------------------------------
  // Shadow of the watched word
  // ---------------------------------------------------------------------------
  logic [ADDR_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) watch_r <= i_watch;
  end

  // RAM pins and the stand-in's upsets
  logic              ram_write;
  logic              ram_read;
  logic [ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic              upset_watch;

  assign ram_write = u_action.ram_cs && u_action.ram_we;
  assign ram_read = u_action.ram_cs && !u_action.ram_we;
  assign ram_addr = ADDR_W'(u_action.ram_addr);
  assign ram_wdata = u_action.ram_wdata;
  assign upset_watch = u_action.u_actions.upset && ADDR_W'(u_action.u_actions.upset_addr) == watch_r;

  // Writes of the watched word after the clear, sorted by what owns them
  logic write_watch;
  logic write_host;
  logic write_scrub;
  logic write_stray;

  assign write_watch = clear_done && ram_write && ram_addr == watch_r;
  assign write_host  = write_watch && busy_r && held_write_r && held_index_r == watch_r;
  assign write_scrub = write_watch && busy_r && held_scrub_r && held_index_r == watch_r;
  assign write_stray = write_watch && !write_host && !write_scrub;

  // Shadow word and the flips it holds
  logic [ACTION_W-1:0] shadow_r;
  logic [         1:0] flips_r;

  // The read of the scrub in the unit, the flips it saw, and host writes of
  // the watched word since
  logic                scrub_read_r;
  logic [         1:0] scrub_flips_r;
  logic                host_since_read_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || acc_valid) begin
      scrub_read_r      <= 1'b0;
      host_since_read_r <= 1'b0;
    end else begin
      if (ram_read && !lk_read && busy_r && held_scrub_r && ram_addr == watch_r) begin
        scrub_read_r  <= 1'b1;
        scrub_flips_r <= flips_r;
      end
      if (write_host && scrub_read_r) host_since_read_r <= 1'b1;
    end
  end

  // The host write in the unit has landed
  logic host_landed_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || acc_valid) host_landed_r <= 1'b0;
    else if (write_host) host_landed_r <= 1'b1;
  end

  // Flips since the last write, injected ones first. Three may pass for one,
  // and a scrub may then write back a wrong word, so three stays until the
  // next host write and the word goes unchecked.
  logic [1:0] held_weight;
  logic       good;

  assign held_weight = held_inject_r == INJECT_DOUBLE ? 2'd2 :
      held_inject_r == INJECT_SINGLE ? 2'd1 : 2'd0;
  assign good = clear_done && flips_r <= 2'd1;

  // After the clear every word is zero with clean check bits
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      shadow_r <= '0;
      flips_r  <= '0;
    end else if (write_host) begin
      shadow_r <= held_data_r;
      flips_r  <= held_weight;
    end else if (ram_write && ram_addr == watch_r && !clear_done) begin
      flips_r <= '0;
    end else if (write_scrub && !(scrub_read_r && scrub_flips_r == 2'd3)) begin
      flips_r <= '0;
    end else if (upset_watch && flips_r != 2'd3) begin
      flips_r <= flips_r + 2'd1;
    end
  end

  // Expected words: the host word with its injected flips, and the clean
  // word of the shadow
  logic [WORD_W-1:0] host_word;
  logic [WORD_W-1:0] host_flips;
  logic [WORD_W-1:0] shadow_word;

  cla_ecc_enc #(
      .DATA_W(ACTION_W)
  ) u_host_enc (
      .i_data(held_data_r),
      .o_word(host_word)
  );

  cla_ecc_enc #(
      .DATA_W(ACTION_W)
  ) u_shadow_enc (
      .i_data(shadow_r),
      .o_word(shadow_word)
  );

  always_comb begin
    host_flips    = '0;
    host_flips[0] = held_inject_r != INJECT_NONE;
    host_flips[1] = held_inject_r == INJECT_DOUBLE;
  end

  // Lookups of the watched word, checked two cycles after their read
  logic [1:0]               lk_watch_r;
  logic [1:0]               lk_good_r;
  logic [1:0][ACTION_W-1:0] lk_expect_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      lk_watch_r <= '0;
    end else begin
      lk_watch_r <= {lk_watch_r[0], lk_read && ADDR_W'(lk_index) == watch_r};
    end
    lk_good_r      <= {lk_good_r[0], good};
    lk_expect_r[0] <= shadow_r;
    lk_expect_r[1] <= lk_expect_r[0];
  end

  // Returns of host writes, readbacks and scrubs of the watched word
  logic ret_write;
  logic ret_watch;

  assign ret_write = ret_valid && clear_done && busy_r && held_write_r && held_index_r == watch_r;

  assign ret_watch = ret_valid && clear_done && busy_r && (held_read_r || held_scrub_r) &&
      held_index_r == watch_r && !ret.cancelled;

`ifdef FORMAL
  // One flip per word between writes, the injected ones counted
  always_comb begin
    if (flips_r != 2'd0) assume (!upset_watch);
  end

  // A host write lands its own word, and nothing else writes the word but
  // the write-back of a scrub of it
  f_write_owned :
  assert property (@(posedge i_clk) !rst_n || !write_stray);

  f_host_landed :
  assert property (@(posedge i_clk) !rst_n || !ret_write || host_landed_r || write_host);

  f_host_word :
  assert property (@(posedge i_clk) !rst_n || !write_host || ram_wdata == (host_word ^ host_flips));

  // A scrub writes back only the correction of what it read, and never
  // after a host write of the word that landed after its read
  f_scrub_word :
  assert property (@(posedge i_clk) !rst_n || !write_scrub ||
      (scrub_read_r && scrub_flips_r <= 2'd1 && ram_wdata == shadow_word));

  f_scrub_order :
  assert property (@(posedge i_clk) !rst_n || !write_scrub || !host_since_read_r);

  // The word reads as the last host write, in lookups, readbacks and scrubs
  f_lookup :
  assert property (@(posedge i_clk) !rst_n || !lk_watch_r[1] || !lk_good_r[1] ||
      (lk_data == lk_expect_r[1] && !lk_uncorrectable));

  f_ret :
  assert property (@(posedge i_clk) !rst_n || !ret_watch || !good ||
      (ret.data[ACTION_W-1:0] == shadow_r && !ret.uncorrectable));

  // A write-back of the watched word while a host write to it waits
  c_race :
  cover property (@(posedge i_clk) rst_n && write_scrub && i_op_valid && op_write &&
      i_op_index == watch_r);
`else
  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!rst_n) !write_stray);

  a_host_landed :
  assert property (@(posedge i_clk) disable iff (!rst_n) ret_write |-> host_landed_r || write_host);

  a_host_word :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      write_host |-> ram_wdata == (host_word ^ host_flips));

  a_scrub_word :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      write_scrub && !(scrub_read_r && scrub_flips_r == 2'd3) |->
      scrub_read_r && scrub_flips_r <= 2'd1 && ram_wdata == shadow_word);

  a_scrub_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) write_scrub |-> !host_since_read_r);

  a_lookup :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      lk_watch_r[1] && lk_good_r[1] |-> lk_data == lk_expect_r[1] && !lk_uncorrectable);

  a_ret :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      ret_watch && good |-> ret.data[ACTION_W-1:0] == shadow_r && !ret.uncorrectable);
`endif

endmodule
