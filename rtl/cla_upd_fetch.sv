// Descriptor prefetch of the command ring
//
// We keep up to SLOTS descriptors fetched or in flight, one 8-beat read per
// descriptor, and hand them out in ring order. Read data returns in order on
// the one read ID, so beats fill the oldest waiting slot. When i_run drops
// (halt, ring disabled) every slot is dropped at once and the fetch index
// reloads from CMD_CONS. Reads already issued cannot be cancelled, so their
// bursts are counted and discarded as they return, and no new read starts
// until they have all come back. An error response on a discarded burst is
// still reported with the burst's descriptor index so that a halt can log it.
module cla_upd_fetch
  import cla_pkg::*;
#(
    parameter int unsigned SLOTS = 4
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_run,
    input  logic      [        63:0] i_cmd_base,
    input  logic      [        15:0] i_cmd_size,
    input  logic      [        15:0] i_cmd_prod,
    input  logic      [        15:0] i_cmd_cons,
    output logic      [         3:0] o_axi_arid,
    output logic      [        63:0] o_axi_araddr,
    output logic      [         7:0] o_axi_arlen,
    output logic      [         2:0] o_axi_arsize,
    output logic      [         1:0] o_axi_arburst,
    output logic                     o_axi_arvalid,
    input  logic                     i_axi_arready,
    // Only ID 0 is issued
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [         3:0] i_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [       127:0] i_axi_rdata,
    input  logic      [         1:0] i_axi_rresp,
    input  logic                     i_axi_rlast,
    input  logic                     i_axi_rvalid,
    output logic                     o_axi_rready,
    output logic                     o_desc_valid,
    input  logic                     i_desc_pop,
    output desc_hdr_t                o_desc_hdr,
    output logic      [DATA_A_W-1:0] o_desc_data_a,
    output logic      [DATA_B_W-1:0] o_desc_data_b,
    output logic                     o_desc_err,
    output logic      [        15:0] o_desc_index,
    output logic                     o_drop_err,
    output logic      [        15:0] o_drop_index,
    output logic                     o_busy
);

  localparam int unsigned BEAT_W = 128;
  localparam int unsigned BEATS = DESC_BYTES * 8 / BEAT_W;
  localparam int unsigned KEEP_BEATS = 6;
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS);
  localparam int unsigned PTR_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned INDEX_SHIFT = $clog2(DESC_BYTES);
  localparam int unsigned HIGH_LSB = INDEX_SHIFT + 16;
  localparam int unsigned HIGH_W = 64 - HIGH_LSB;
  localparam int unsigned CHUNK_W = 11;
  localparam int unsigned CHUNKS = (HIGH_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned PAD_W = CHUNKS * CHUNK_W;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic [ KEEP_BEATS-1:0][BEAT_W-1:0] slot_data_r      [SLOTS];
  logic [           15:0]             slot_index_r     [SLOTS];
  logic [      SLOTS-1:0]             slot_ready_r;
  logic [      SLOTS-1:0]             slot_err_r;
  logic [      PTR_W-1:0]             head_r;
  logic [      PTR_W-1:0]             tail_r;
  logic [      PTR_W-1:0]             fill_r;
  logic [    COUNT_W-1:0]             used_r;
  logic [    COUNT_W-1:0]             used_nxt;

  logic [           15:0]             fetch_index_r;
  logic [           15:0]             fetch_index_inc;
  logic                               fetch_err_r;
  logic                               ar_valid_r;
  logic [           63:0]             ar_addr_r;
  logic [           15:0]             ar_index_r;
  logic [INDEX_SHIFT-1:0]             base_offset_r;
  logic [           15:0]             base_low_r;
  logic [      PAD_W-1:0]             base_high_r;
  logic [      PAD_W-1:0]             base_high_inc_r;
  logic [     CHUNKS-1:0]             base_high_ones_r;
  logic [     HIGH_W-1:0]             fetch_addr_high;
  logic [           16:0]             fetch_low;
  logic [           63:0]             fetch_addr;
  logic                               ar_stale_r;
  logic                               rready_r;

  logic [    COUNT_W-1:0]             out_r;
  logic [    COUNT_W-1:0]             out_nxt;
  logic [    COUNT_W-1:0]             drop_r;
  logic [    COUNT_W-1:0]             drop_nxt;
  logic [ BEAT_IDX_W-1:0]             beat_r;
  logic [           15:0]             burst_index_r    [SLOTS];
  logic [      PTR_W-1:0]             burst_wr_r;
  logic [      PTR_W-1:0]             burst_rd_r;

  logic                               flush;
  logic                               issue;
  logic                               ar_fire;
  logic                               r_fire;
  logic                               r_end;
  logic                               r_keep;
  logic                               pop;

  // Handshakes
  assign flush = !i_run;
  assign ar_fire = ar_valid_r && i_axi_arready;
  assign r_fire = i_axi_rvalid && rready_r;
  assign r_end = r_fire && i_axi_rlast;
  assign r_keep = r_fire && drop_r == '0;
  assign pop = o_desc_valid && i_desc_pop;

  // Fetch decision
  assign fetch_index_inc = fetch_index_r + 16'd1;
  assign issue = i_run && !ar_valid_r && !ar_stale_r && drop_r == '0 && !fetch_err_r &&
      used_r != COUNT_W'(SLOTS) && fetch_index_r != i_cmd_prod;

  // Outstanding and discarded bursts
  assign out_nxt = out_r + COUNT_W'(ar_fire) - COUNT_W'(r_end);

  always_comb begin
    if (flush) begin
      drop_nxt = out_nxt;
    end else begin
      drop_nxt = drop_r + COUNT_W'(ar_fire && ar_stale_r) - COUNT_W'(r_end && drop_r != '0);
    end
  end

  assign used_nxt = used_r + COUNT_W'(issue) - COUNT_W'(pop);

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r        <= '0;
      tail_r        <= '0;
      fill_r        <= '0;
      used_r        <= '0;
      slot_ready_r  <= '0;
      slot_err_r    <= '0;
      fetch_index_r <= '0;
      fetch_err_r   <= 1'b0;
      ar_valid_r    <= 1'b0;
      ar_stale_r    <= 1'b0;
      rready_r      <= 1'b0;
      out_r         <= '0;
      drop_r        <= '0;
      beat_r        <= '0;
      burst_wr_r    <= '0;
      burst_rd_r    <= '0;
    end else begin
      rready_r <= 1'b1;
      out_r    <= out_nxt;
      drop_r   <= drop_nxt;

      if (r_fire) beat_r <= i_axi_rlast ? '0 : beat_r + 1'b1;
      if (ar_fire) burst_wr_r <= burst_wr_r + 1'b1;
      if (r_end) burst_rd_r <= burst_rd_r + 1'b1;

      // Address channel
      if (issue) begin
        ar_valid_r <= 1'b1;
      end else if (ar_fire) begin
        ar_valid_r <= 1'b0;
      end

      if (ar_fire) begin
        ar_stale_r <= 1'b0;
      end else if (flush && ar_valid_r) begin
        ar_stale_r <= 1'b1;
      end

      if (flush) begin
        head_r        <= '0;
        tail_r        <= '0;
        fill_r        <= '0;
        used_r        <= '0;
        slot_ready_r  <= '0;
        slot_err_r    <= '0;
        fetch_index_r <= i_cmd_cons;
        fetch_err_r   <= 1'b0;
      end else begin
        used_r <= used_nxt;

        if (issue) begin
          tail_r             <= tail_r + 1'b1;
          slot_err_r[tail_r] <= 1'b0;
          fetch_index_r      <= fetch_index_inc == i_cmd_size ? '0 : fetch_index_inc;
        end

        // A failed beat stops further reads; the halt will drop them anyway
        if (r_keep) begin
          if (i_axi_rresp >= 2'b10) begin
            slot_err_r[fill_r] <= 1'b1;
            fetch_err_r        <= 1'b1;
          end
          if (i_axi_rlast) begin
            slot_ready_r[fill_r] <= 1'b1;
            fill_r               <= fill_r + 1'b1;
          end
        end

        if (pop) begin
          slot_ready_r[head_r] <= 1'b0;
          head_r               <= head_r + 1'b1;
        end
      end
    end
  end

  // Descriptor address as a carry select. The ring base is taken one cycle
  // late with its upper part already incremented, so only the 16-bit add of
  // the index remains before ar_addr_r.
  always_ff @(posedge i_clk) begin
    base_offset_r <= i_cmd_base[INDEX_SHIFT-1:0];
    base_low_r    <= i_cmd_base[HIGH_LSB-1:INDEX_SHIFT];
  end

  // Upper part in chunks, each with its increment and all-ones flag
  logic [PAD_W-1:0] base_high_pad;
  // Bits above HIGH_W only pad the last chunk
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAD_W-1:0] high_select;
  /* verilator lint_on UNUSEDSIGNAL */

  assign base_high_pad = PAD_W'(i_cmd_base[63:HIGH_LSB]);

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      base_high_r[c*CHUNK_W+:CHUNK_W]     <= base_high_pad[c*CHUNK_W+:CHUNK_W];
      base_high_inc_r[c*CHUNK_W+:CHUNK_W] <= base_high_pad[c*CHUNK_W+:CHUNK_W] + CHUNK_W'(1);
      base_high_ones_r[c]                 <= &base_high_pad[c*CHUNK_W+:CHUNK_W];
    end
  end

  always_comb begin
    logic carry;
    carry = fetch_low[16];
    for (int c = 0; c < CHUNKS; c++) begin
      high_select[c*CHUNK_W+:CHUNK_W] = carry ? base_high_inc_r[c*CHUNK_W+:CHUNK_W] :
          base_high_r[c*CHUNK_W+:CHUNK_W];
      carry = carry && base_high_ones_r[c];
    end
  end

  assign fetch_addr_high = high_select[HIGH_W-1:0];

  assign fetch_low = {1'b0, base_low_r} + {1'b0, fetch_index_r};
  assign fetch_addr = {fetch_addr_high, fetch_low[15:0], base_offset_r};

  // Payload
  always_ff @(posedge i_clk) begin
    if (issue) begin
      slot_index_r[tail_r] <= fetch_index_r;
      ar_addr_r            <= fetch_addr;
      ar_index_r           <= fetch_index_r;
    end
    if (ar_fire) burst_index_r[burst_wr_r] <= ar_index_r;
    if (r_keep && 32'(beat_r) < KEEP_BEATS) begin
      slot_data_r[fill_r][beat_r] <= i_axi_rdata;
    end
  end

  assign o_axi_arid = '0;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = 8'(BEATS - 1);
  assign o_axi_arsize = 3'($clog2(BEAT_W / 8));
  assign o_axi_arburst = BURST_INCR;
  assign o_axi_arvalid = ar_valid_r;
  assign o_axi_rready = rready_r;

  // Head descriptor
  assign o_desc_valid = i_run && used_r != '0 && slot_ready_r[head_r];
  assign o_desc_hdr = desc_hdr_t'(slot_data_r[head_r][0]);
  assign o_desc_data_a = {
    slot_data_r[head_r][4], slot_data_r[head_r][3], slot_data_r[head_r][2], slot_data_r[head_r][1]
  };
  assign o_desc_data_b = slot_data_r[head_r][5][DATA_B_W-1:0];
  assign o_desc_err = slot_err_r[head_r];
  assign o_desc_index = slot_index_r[head_r];

  // Discarded bursts
  assign o_drop_err = r_fire && i_axi_rresp >= 2'b10 && (flush || drop_r != '0);
  assign o_drop_index = burst_index_r[burst_rd_r];

  assign o_busy = used_r != '0 || out_r != '0 || ar_valid_r;

  // Assertions
`ifndef SYNTHESIS
  if (SLOTS < 2 || (SLOTS & (SLOTS - 1)) != 0) begin : g_bad_slots
    $error("cla_upd_fetch needs a power of two of at least 2 slots");
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && ar_valid_r && !i_axi_arready |=> ar_valid_r && $stable(
      ar_addr_r
  ));

  a_out_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(out_r) <= SLOTS);

  a_drop_in_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_r <= out_r);

  a_burst_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_wr_r - burst_rd_r == PTR_W'(out_r));

  a_kept_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_keep && !flush |-> burst_index_r[burst_rd_r] == slot_index_r[fill_r]);

  a_no_stray_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> out_r != '0);

  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_fire |-> i_axi_rlast == (32'(beat_r) == BEATS - 1));

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) <= SLOTS);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !slot_ready_r[tail_r]);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_pop |-> o_desc_valid);
`endif

endmodule
