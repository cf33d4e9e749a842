// Completion and readback writer with the queue of kept completions
//
// Every executed descriptor holds one queue entry from execution until the
// write responses of its completion (and readback block) are OKAY. Entries
// are written in order as posted writes, and CPL_PROD advances as the oldest
// entry retires. A failed write response stops new bursts and keeps every
// entry. After the outstanding responses are in, a restart writes all kept
// entries again from the oldest.
module cla_upd_cpl
  import cla_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned VIS_W   = 8
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic       [           63:0] i_cpl_base,
    input  logic       [           15:0] i_cpl_size,
    input  logic       [           15:0] i_cpl_prod,
    input  logic       [           15:0] i_cpl_cons,
    // Reservation from the executing step
    output logic                         o_room,
    input  logic                         i_alloc,
    input  cpl_t                         i_alloc_cpl,
    input  logic                         i_alloc_wait,
    input  logic                         i_alloc_rdbk,
    input  logic                         i_alloc_read,
    input  logic       [           63:0] i_alloc_rdbk_addr,
    input  logic       [           51:0] i_alloc_page_next,
    input  log_entry_t                   i_alloc_log,
    // Op results from cla_gen, in op order
    input  logic                         i_done_valid,
    input  acc_ret_t                     i_done,
    output logic                         o_commit_done,
    // Errors and restart
    output logic                         o_err,
    output log_code_e                    o_err_code,
    output logic                         o_err_state,
    output logic                         o_quiet,
    input  logic                         i_restart,
    // AXI write
    output logic       [            3:0] o_axi_awid,
    output logic       [           63:0] o_axi_awaddr,
    output logic       [            7:0] o_axi_awlen,
    output logic       [            2:0] o_axi_awsize,
    output logic       [            1:0] o_axi_awburst,
    output logic                         o_axi_awvalid,
    input  logic                         i_axi_awready,
    output logic       [          127:0] o_axi_wdata,
    output logic       [           15:0] o_axi_wstrb,
    output logic                         o_axi_wlast,
    output logic                         o_axi_wvalid,
    input  logic                         i_axi_wready,
    // Only ID 0 is issued
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [            3:0] i_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [            1:0] i_axi_bresp,
    input  logic                         i_axi_bvalid,
    output logic                         o_axi_bready,
    // Status
    output logic                         o_cpl_inc,
    output logic       [CPL_BYTES*8-1:0] o_saved_cpl,
    output logic                         o_read_corr,
    output logic                         o_read_uncorr,
    output logic                         o_ecc_log_valid,
    output log_entry_t                   o_ecc_log,
    output ecc_event_t                   o_event,
    output logic                         o_axi_log_valid,
    output log_entry_t                   o_axi_log,
    output logic                         o_busy
);

  localparam int unsigned BEAT_W = 128;
  localparam int unsigned RDBK_BEATS = RDBK_BYTES * 8 / BEAT_W;
  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned BURST_W = 2;
  localparam int unsigned OUT_W = $clog2(3 * ENTRIES + 1);
  localparam int unsigned PAGE_BEATS = 256;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned CPL_SHIFT = $clog2(CPL_BYTES);
  localparam int unsigned HIGH_LSB = CPL_SHIFT + 16;
  localparam int unsigned HIGH_W = 64 - HIGH_LSB;
  localparam int unsigned CHUNK_W = 11;
  localparam int unsigned CHUNKS = (HIGH_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned PAD_W = CHUNKS * CHUNK_W;

  typedef enum logic [1:0] {
    P_RDBK_FIRST,
    P_RDBK_SECOND,
    P_CPL
  } phase_e;

  // Readback data bits of each table
  function automatic logic [DATA_A_W-1:0] read_mask(input table_e table_sel);
    int unsigned width;
    case (table_sel)
      TBL_NODE:   width = NODE_W;
      TBL_BASE:   width = BASE_W;
      TBL_LEAF:   width = LEAF_W;
      TBL_ROOT:   width = ROOT_W;
      TBL_SLOT:   width = SLOT_W;
      TBL_VIS:    width = VIS_W;
      TBL_ACTION: width = ACTION_W;
      TBL_OVF:    width = SLOT_W + 2;
      default:    width = COUNTER_W;
    endcase
    for (int unsigned b = 0; b < DATA_A_W; b++) read_mask[b] = b < width;
  endfunction

  // Entries
  cpl_t                       entry_cpl_r      [ENTRIES];
  logic       [ DATA_A_W-1:0] entry_data_r     [ENTRIES];
  logic       [         63:0] entry_addr_r     [ENTRIES];
  logic       [         51:0] entry_page_next_r[ENTRIES];
  logic       [         63:0] entry_cpl_addr_r [ENTRIES];
  log_entry_t                 entry_log_r      [ENTRIES];
  logic       [  BURST_W-1:0] entry_bursts_r   [ENTRIES];
  logic       [  ENTRIES-1:0] entry_ready_r;
  logic       [  ENTRIES-1:0] entry_ready_nxt;
  logic       [  ENTRIES-1:0] entry_rdbk_r;
  logic       [  ENTRIES-1:0] entry_rdbk_nxt;
  logic       [  ENTRIES-1:0] entry_read_r;
  logic       [  ENTRIES-1:0] entry_cpl_sent_r;
  logic       [  ENTRIES-1:0] entry_acked_r;
  logic       [  ENTRIES-1:0] entry_bad_r;
  logic       [  ENTRIES-1:0] entry_commit_r;
  logic       [  ENTRIES-1:0] entry_ctr_rd_r;

  logic       [    PTR_W-1:0] head_r;
  logic       [    PTR_W-1:0] tail_r;
  logic       [  COUNT_W-1:0] count_r;
  logic       [         15:0] slot_r;
  logic       [         15:0] slot_next_r;
  logic       [         15:0] slot_inc;
  logic       [         15:0] prod_inc;

  // Completion ring base, one cycle late
  logic       [CPL_SHIFT-1:0] base_offset_r;
  logic       [         15:0] base_low_r;
  logic       [    PAD_W-1:0] base_high_r;
  logic       [    PAD_W-1:0] base_high_inc_r;
  logic       [   CHUNKS-1:0] base_high_ones_r;
  logic       [   HIGH_W-1:0] cpl_addr_high;
  logic       [         16:0] cpl_low;
  logic       [         63:0] cpl_addr;

  // Op results waiting
  logic       [    PTR_W-1:0] wait_q_r         [ENTRIES];
  logic       [    PTR_W-1:0] wait_head_r;
  logic       [    PTR_W-1:0] wait_head_nxt;
  logic       [    PTR_W-1:0] wait_tail_r;
  logic       [  COUNT_W-1:0] wait_count_r;
  logic       [    PTR_W-1:0] done_entry_nxt;
  logic       [  ENTRIES-1:0] done_hot_r;
  logic       [  ENTRIES-1:0] done_hit;
  log_entry_t                 done_log;

  // Writer
  logic       [    PTR_W-1:0] write_r;
  logic       [    PTR_W-1:0] write_nxt;
  logic                       write_ready_r;
  logic                       write_rdbk_r;
  logic       [  COUNT_W-1:0] unsent_r;
  phase_e                     phase_r;
  logic                       burst_r;
  phase_e                     burst_phase_r;
  logic       [    PTR_W-1:0] burst_entry_r;
  logic                       aw_valid_r;
  logic       [         63:0] aw_addr_r;
  logic       [          7:0] aw_len_r;
  logic                       w_valid_r;
  logic       [          1:0] w_beat_r;
  logic       [          2:0] w_left_r;
  logic                       bready_r;

  // Responses
  logic       [    PTR_W-1:0] resp_r;
  logic       [    OUT_W-1:0] out_r;
  logic                       err_r;

  logic                       aw_fire;
  logic                       w_fire;
  logic                       b_fire;
  logic                       b_bad;
  logic                       b_is_cpl;
  logic                       start;
  logic                       burst_end;
  logic                       retire;
  logic       [          8:0] page_left;
  logic       [          2:0] first_beats;
  phase_e                     start_phase;
  logic       [         63:0] start_addr;
  logic       [          2:0] start_beats;
  logic       [          1:0] start_beat;

  assign aw_fire  = aw_valid_r && i_axi_awready;
  assign w_fire   = w_valid_r && i_axi_wready;
  assign b_fire   = i_axi_bvalid && bready_r;
  assign b_bad    = i_axi_bresp >= 2'b10;
  assign b_is_cpl = entry_cpl_sent_r[resp_r] && entry_bursts_r[resp_r] == BURST_W'(1);

  // Ring slot of the next reservation
  assign slot_inc = slot_next_r + 16'd1;
  assign prod_inc = i_cpl_prod + 16'd1;
  assign o_room   = count_r != COUNT_W'(ENTRIES) && slot_next_r != i_cpl_cons;

  // Bursts of the entry being written. A readback block that crosses a 4 KB
  // page is split in two, because an AXI burst must stay inside one page.
  assign page_left = 9'(PAGE_BEATS) - 9'(entry_addr_r[write_r][11:4]);
  assign first_beats = page_left < 9'(RDBK_BEATS) ? page_left[2:0] : 3'(RDBK_BEATS);

  always_comb begin
    start_phase = P_CPL;
    start_addr  = entry_cpl_addr_r[write_r];
    start_beats = 3'd1;
    start_beat  = '0;
    if (write_rdbk_r && phase_r == P_RDBK_FIRST) begin
      start_phase = P_RDBK_FIRST;
      start_addr  = entry_addr_r[write_r];
      start_beats = first_beats;
    end else if (write_rdbk_r && phase_r == P_RDBK_SECOND) begin
      start_phase = P_RDBK_SECOND;
      start_addr  = {entry_page_next_r[write_r], 12'h000};
      start_beats = 3'(RDBK_BEATS) - first_beats;
      start_beat  = first_beats[1:0];
    end
  end

  assign start = !burst_r && !err_r && unsent_r != '0 && write_ready_r;
  assign burst_end = burst_r && !aw_valid_r && !w_valid_r;
  assign retire = count_r != '0 && entry_acked_r[head_r] && !entry_bad_r[head_r];

  // The entry of the next op result is decoded a cycle ahead into done_hot_r,
  // so that each entry's write enables come from its own flops and i_done_valid.
  // Decoding wait_q_r[wait_head_r] in the same cycle put nets of about 100 loads
  // in series, and their slack changed with unrelated logic elsewhere.
  assign wait_head_nxt = i_done_valid ? wait_head_r + 1'b1 : wait_head_r;
  assign done_entry_nxt = i_alloc && i_alloc_wait && wait_tail_r == wait_head_nxt ? tail_r :
      wait_q_r[wait_head_nxt];
  assign done_hit = done_hot_r & {ENTRIES{i_done_valid}};

  // The flags of the entry at write_r get registers of their own for the same
  // reason, because start enables every burst register.
  always_comb begin
    entry_ready_nxt = entry_ready_r;
    entry_rdbk_nxt  = entry_rdbk_r;
    if (i_alloc) begin
      entry_ready_nxt[tail_r] = !i_alloc_wait;
      entry_rdbk_nxt[tail_r]  = i_alloc_rdbk;
    end
    entry_ready_nxt = entry_ready_nxt | done_hit;
  end

  always_comb begin
    write_nxt = write_r;
    if (burst_end && burst_phase_r != P_RDBK_FIRST && burst_phase_r != P_RDBK_SECOND) begin
      write_nxt = write_r + 1'b1;
    end
    if (i_restart && err_r) write_nxt = head_r;
  end

  // Queue and writer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r           <= '0;
      tail_r           <= '0;
      count_r          <= '0;
      slot_r           <= '0;
      slot_next_r      <= 16'd1;
      wait_head_r      <= '0;
      wait_tail_r      <= '0;
      wait_count_r     <= '0;
      done_hot_r       <= ENTRIES'(1);
      entry_ready_r    <= '0;
      entry_rdbk_r     <= '0;
      write_ready_r    <= 1'b0;
      write_rdbk_r     <= 1'b0;
      entry_read_r     <= '0;
      entry_cpl_sent_r <= '0;
      entry_acked_r    <= '0;
      entry_bad_r      <= '0;
      entry_commit_r   <= '0;
      entry_ctr_rd_r   <= '0;
      for (int e = 0; e < ENTRIES; e++) entry_bursts_r[e] <= '0;
      for (int e = 0; e < ENTRIES; e++) wait_q_r[e] <= '0;
      write_r    <= '0;
      unsent_r   <= '0;
      phase_r    <= P_RDBK_FIRST;
      burst_r    <= 1'b0;
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
      w_left_r   <= '0;
      bready_r   <= 1'b0;
      resp_r     <= '0;
      out_r      <= '0;
      err_r      <= 1'b0;
    end else begin
      bready_r <= 1'b1;
      count_r <= count_r + COUNT_W'(i_alloc) - COUNT_W'(retire);
      unsent_r <= unsent_r + COUNT_W'(i_alloc) -
          COUNT_W'(burst_r && burst_phase_r == P_CPL && aw_fire);
      out_r <= out_r + OUT_W'(aw_fire) - OUT_W'(b_fire);
      wait_count_r <= wait_count_r + COUNT_W'(i_alloc && i_alloc_wait) - COUNT_W'(i_done_valid);

      // Ring slots follow CPL_PROD while nothing is queued
      if (i_alloc) begin
        slot_r      <= slot_next_r;
        slot_next_r <= slot_inc == i_cpl_size ? '0 : slot_inc;
      end else if (count_r == '0) begin
        slot_r      <= i_cpl_prod;
        slot_next_r <= prod_inc == i_cpl_size ? '0 : prod_inc;
      end

      // Reservation
      if (i_alloc) begin
        tail_r                   <= tail_r + 1'b1;
        entry_read_r[tail_r]     <= i_alloc_read;
        entry_cpl_sent_r[tail_r] <= 1'b0;
        entry_acked_r[tail_r]    <= 1'b0;
        entry_bad_r[tail_r]      <= 1'b0;
        entry_commit_r[tail_r]   <= i_alloc_cpl.opcode == OP_COMMIT;
        entry_ctr_rd_r[tail_r]   <= i_alloc_cpl.opcode == OP_CTR_RD;
        if (i_alloc_wait) begin
          wait_q_r[wait_tail_r] <= tail_r;
          wait_tail_r <= wait_tail_r + 1'b1;
        end
      end

      // Op results and the writer's entry
      entry_ready_r <= entry_ready_nxt;
      entry_rdbk_r  <= entry_rdbk_nxt;
      wait_head_r   <= wait_head_nxt;
      done_hot_r    <= ENTRIES'(1) << done_entry_nxt;
      write_r       <= write_nxt;
      write_ready_r <= entry_ready_nxt[write_nxt];
      write_rdbk_r  <= entry_rdbk_nxt[write_nxt];

      if (retire) begin
        head_r <= head_r + 1'b1;
      end

      // Bursts
      if (start) begin
        burst_r       <= 1'b1;
        burst_phase_r <= start_phase;
        burst_entry_r <= write_r;
        aw_valid_r    <= 1'b1;
        aw_addr_r     <= start_addr;
        aw_len_r      <= 8'(start_beats - 3'd1);
        w_valid_r     <= 1'b1;
        w_beat_r      <= start_beat;
        w_left_r      <= start_beats;
      end else begin
        if (aw_fire) aw_valid_r <= 1'b0;
        if (w_fire) begin
          w_beat_r <= w_beat_r + 1'b1;
          w_left_r <= w_left_r - 3'd1;
          if (w_left_r == 3'd1) w_valid_r <= 1'b0;
        end
        if (burst_end) begin
          burst_r <= 1'b0;
          case (burst_phase_r)
            P_RDBK_FIRST:  phase_r <= first_beats == 3'(RDBK_BEATS) ? P_CPL : P_RDBK_SECOND;
            P_RDBK_SECOND: phase_r <= P_CPL;
            default:       phase_r <= P_RDBK_FIRST;
          endcase
        end
      end

      // Responses are counted against the entry at the time its address is sent
      for (int e = 0; e < ENTRIES; e++) begin
        entry_bursts_r[e] <= entry_bursts_r[e] +
            BURST_W'(aw_fire && burst_entry_r == PTR_W'(e)) -
            BURST_W'(b_fire && resp_r == PTR_W'(e));
      end
      if (aw_fire && burst_phase_r == P_CPL) begin
        entry_cpl_sent_r[burst_entry_r] <= 1'b1;
      end
      if (b_fire) begin
        if (b_bad) begin
          entry_bad_r[resp_r] <= 1'b1;
          err_r               <= 1'b1;
        end
        if (b_is_cpl) begin
          entry_acked_r[resp_r] <= 1'b1;
          resp_r                <= resp_r + 1'b1;
        end
      end

      // Restart after an error: rewrite every kept entry from the oldest
      if (i_restart && err_r) begin
        err_r            <= 1'b0;
        unsent_r         <= count_r;
        phase_r          <= P_RDBK_FIRST;
        resp_r           <= head_r;
        entry_cpl_sent_r <= '0;
        entry_acked_r    <= '0;
        entry_bad_r      <= '0;
        for (int e = 0; e < ENTRIES; e++) entry_bursts_r[e] <= '0;
      end
    end
  end

  // Completion address of the reserved slot, as a carry select: the base's
  // upper part is incremented a cycle ahead, so only a 16-bit add is left
  always_ff @(posedge i_clk) begin
    base_offset_r <= i_cpl_base[CPL_SHIFT-1:0];
    base_low_r    <= i_cpl_base[HIGH_LSB-1:CPL_SHIFT];
  end

  // Upper part in chunks, each with its increment and all-ones flag
  logic [PAD_W-1:0] base_high_pad;
  // Bits above HIGH_W only pad the last chunk
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAD_W-1:0] high_select;
  /* verilator lint_on UNUSEDSIGNAL */

  assign base_high_pad = PAD_W'(i_cpl_base[63:HIGH_LSB]);

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      base_high_r[c*CHUNK_W+:CHUNK_W]     <= base_high_pad[c*CHUNK_W+:CHUNK_W];
      base_high_inc_r[c*CHUNK_W+:CHUNK_W] <= base_high_pad[c*CHUNK_W+:CHUNK_W] + CHUNK_W'(1);
      base_high_ones_r[c]                 <= &base_high_pad[c*CHUNK_W+:CHUNK_W];
    end
  end

  always_comb begin
    logic carry;
    carry = cpl_low[16];
    for (int c = 0; c < CHUNKS; c++) begin
      high_select[c*CHUNK_W+:CHUNK_W] = carry ? base_high_inc_r[c*CHUNK_W+:CHUNK_W] :
          base_high_r[c*CHUNK_W+:CHUNK_W];
      carry = carry && base_high_ones_r[c];
    end
  end

  assign cpl_addr_high = high_select[HIGH_W-1:0];

  assign cpl_low = {1'b0, base_low_r} + {1'b0, slot_r};
  assign cpl_addr = {cpl_addr_high, cpl_low[15:0], base_offset_r};

  // Entry payload, with the burst addresses worked out as the entry is stored
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      entry_cpl_r[tail_r]       <= i_alloc_cpl;
      entry_addr_r[tail_r]      <= i_alloc_rdbk_addr;
      entry_page_next_r[tail_r] <= i_alloc_page_next;
      entry_cpl_addr_r[tail_r]  <= cpl_addr;
      entry_log_r[tail_r]       <= i_alloc_log;
    end

    for (int e = 0; e < ENTRIES; e++) begin
      if (done_hit[e] && entry_rdbk_r[e]) begin
        entry_data_r[e] <= i_done.data & read_mask(entry_log_r[e].table_sel);
      end
      if (done_hit[e] && entry_read_r[e]) begin
        entry_cpl_r[e].ecc_corrected     <= i_done.corrected && !i_done.uncorrectable;
        entry_cpl_r[e].ecc_uncorrectable <= i_done.uncorrectable;
      end

      // The counter sum stays in the kept completion, so a failed completion
      // write never repeats the read or the clear
      if (done_hit[e] && entry_ctr_rd_r[e]) begin
        entry_cpl_r[e].packets <= i_done.data[PKT_CNT_W-1:0];
        entry_cpl_r[e].bytes   <= i_done.data[COUNTER_W-1:PKT_CNT_W];
      end
    end
  end

  // AXI write
  assign o_axi_awid = '0;
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awlen = aw_len_r;
  assign o_axi_awsize = 3'($clog2(BEAT_W / 8));
  assign o_axi_awburst = BURST_INCR;
  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_wdata   = burst_phase_r == P_CPL ? entry_cpl_r[burst_entry_r] :
      entry_data_r[burst_entry_r][w_beat_r*BEAT_W+:BEAT_W];
  assign o_axi_wstrb = '1;
  assign o_axi_wlast = w_left_r == 3'd1;
  assign o_axi_wvalid = w_valid_r;
  assign o_axi_bready = bready_r;

  // Errors
  assign o_err = b_fire && b_bad && !err_r;
  assign o_err_code = b_is_cpl ? LOG_CPL_AXI : LOG_RDBK_AXI;
  assign o_err_state = err_r;
  assign o_quiet = err_r && !burst_r && out_r == '0;

  always_comb begin
    o_axi_log            = '0;
    o_axi_log.code       = o_err_code;
    o_axi_log.desc_index = entry_cpl_r[resp_r].desc_index;
  end

  assign o_axi_log_valid = o_err;

  // Op results
  assign o_commit_done = |(done_hit & entry_commit_r);
  assign o_read_corr = |(done_hit & entry_read_r) && i_done.corrected && !i_done.uncorrectable;
  assign o_read_uncorr = |(done_hit & entry_read_r) && i_done.uncorrectable;
  assign o_ecc_log_valid = o_read_corr || o_read_uncorr;

  always_comb begin
    done_log = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (done_hot_r[e]) done_log = done_log | entry_log_r[e];
    end
  end

  always_comb begin
    o_ecc_log          = done_log;
    o_ecc_log.code     = o_read_uncorr ? LOG_READ_ECC : LOG_READ_CORR;
    o_ecc_log.syndrome = i_done.syndrome;
  end

  always_comb begin
    o_event               = '0;
    o_event.valid         = o_ecc_log_valid;
    o_event.uncorrectable = o_read_uncorr;
    o_event.table_sel     = done_log.table_sel;
  end

  // Status
  assign o_cpl_inc = retire;
  assign o_saved_cpl = count_r != '0 ? entry_cpl_r[head_r] : '0;
  assign o_busy = count_r != '0 || out_r != '0 || burst_r;

  // Assertions
`ifndef SYNTHESIS
  if (ENTRIES < 2 || (ENTRIES & (ENTRIES - 1)) != 0) begin : g_bad_entries
    $error("cla_upd_cpl needs a power of two of at least 2 entries");
  end

  a_no_alloc_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_room);

  a_rdbk_is_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc && i_alloc_rdbk |-> i_alloc_read);

  // Host operations are never cancelled, only scrubs
  a_done_not_cancelled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> !i_done.cancelled);

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> wait_count_r != '0);

  a_done_hot_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(done_hot_r));

  a_done_hot_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_hot_r == ENTRIES'(1) << wait_q_r[wait_head_r]);

  a_write_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_ready_r == entry_ready_r[write_r] && write_rdbk_r == entry_rdbk_r[write_r]);

  // The opcode flags stand for the stored completion while the entry is kept
  for (genvar e = 0; e < ENTRIES; e++) begin : g_flag_check
    logic [PTR_W-1:0] age;
    assign age = PTR_W'(e) - head_r;

    a_opcode_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        COUNT_W'(age) < count_r |->
        entry_commit_r[e] == (entry_cpl_r[e].opcode == OP_COMMIT) &&
        entry_ctr_rd_r[e] == (entry_cpl_r[e].opcode == OP_CTR_RD));
  end

  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> out_r != '0);

  a_restart_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart && err_r |-> o_quiet);

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && aw_valid_r && !i_axi_awready |=> aw_valid_r && $stable(
      aw_addr_r
  ) && $stable(
      aw_len_r
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && w_valid_r && !i_axi_wready |=> w_valid_r && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= ENTRIES);

  a_tail_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r == head_r + PTR_W'(count_r));

  a_page_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_fire |-> 32'(aw_addr_r[11:4]) + 32'(aw_len_r) < PAGE_BEATS);

  // A restart sets the unsent count from the kept entries alone, so a
  // reservation in that cycle would never be written. The engine makes none
  // while it is halted.
  a_no_alloc_at_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart && err_r |-> !i_alloc);
`endif

`ifdef FORMAL
  f_no_alloc_at_restart :
  assert property (@(posedge i_clk) !i_rst_n || !(i_restart && err_r && i_alloc));

  // The proof cannot read an array inside an assertion, so the head is read out first
  logic [PTR_W-1:0] proof_head_entry;
  assign proof_head_entry = wait_q_r[wait_head_r];

  f_done_hot_head :
  assert property (@(posedge i_clk) !i_rst_n || done_hot_r == ENTRIES'(1) << proof_head_entry);

  f_write_flags :
  assert property (@(posedge i_clk) !i_rst_n ||
      write_ready_r == entry_ready_r[write_r] && write_rdbk_r == entry_rdbk_r[write_r]);
`endif

endmodule
