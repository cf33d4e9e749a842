// Counter unit: two single-port copies (A and B) of the counter pairs
//
// Slots alternate between the copies by cycle, key or no key. A copy reads in
// its own slots and writes the updated pair five cycles later, in a slot of
// the other copy, from registers that sit right at the macro pins. An
// operation that reads a pair whose update in the same copy has not been
// written yet takes the in-flight value instead. Host reads, table reads and
// scrubs ride the same pipe in slots that carry no lookup.
module cla_ctr
  import cla_pkg::*;
  import cla_ecc_pkg::*;
#(
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_lk_valid,
    input  logic     [ACTION_IDX_W-1:0] i_lk_index,
    input  logic     [   PKT_LEN_W-1:0] i_lk_bytes,
    output logic                        o_lk_valid,
    output logic     [   PKT_CNT_W-1:0] o_lk_count,
    output logic                        o_lk_corrected,
    output logic                        o_lk_error,
    output err_loc_t                    o_lk_loc,
    input  logic                        i_acc_valid,
    // Only the fields of a counter operation are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  acc_op_t                     i_acc_op,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_acc_ready,
    input  logic                        i_acc_cancel,
    output logic                        o_ret_valid,
    output acc_ret_t                    o_ret,
    output logic                        o_clear_done,
    output logic                        o_scrub_wait,
    output logic                        o_scrub_copy
);

  localparam int unsigned WORD_W = ecc_word_w(COUNTER_W);
  localparam int unsigned CHECK_W = ecc_check_w(COUNTER_W);
  localparam int unsigned SEGMENTS = ecc_segments(COUNTER_W);
  localparam int unsigned LOOKUP_DELAY = ctr_lookup_delay(NODE_STAGES, BUCKET_STAGES);
  localparam logic FIRST_COPY = 1'(LOOKUP_DELAY % 2);
  localparam int unsigned RAM_ADDR_W = ACTIONS > 1 ? $clog2(ACTIONS) : 1;

  // The add is split at these widths. The low parts are added in one cycle
  // beside the upper parts plus one, and the next cycle only picks by carry.
  // Bytes split in three, with the low part as wide as the packet length, to
  // keep the carry chain behind the correction short.
  localparam int unsigned PKT_LO_W = PKT_CNT_W / 2;
  localparam int unsigned PKT_HI_W = PKT_CNT_W - PKT_LO_W;
  localparam int unsigned BYTE_LO_W = PKT_LEN_W;
  localparam int unsigned BYTE_MID_W = (BYTE_CNT_W - BYTE_LO_W) / 2;
  localparam int unsigned BYTE_HI_W = BYTE_CNT_W - BYTE_LO_W - BYTE_MID_W;
  localparam int unsigned BYTE_HI_LO = BYTE_LO_W + BYTE_MID_W;

  localparam logic [WORD_W-1:0] LOW_HALF = (WORD_W'(1) << (WORD_W / 2)) - 1'b1;

  localparam int unsigned COPIES = 2;
  localparam logic COPY_A = 1'b0;
  localparam logic COPY_B = 1'b1;

  // Syndrome of segment 0 after an injected flip of data bit 0, or of data
  // bits 0 and 1. Forwarded values report these, as a read of the stored word
  // would have.
  function automatic logic [SYNDROME_W-1:0] inject_syndrome(input logic two_bits);
    int unsigned hamming_w;
    int unsigned hamming;
    hamming_w = ecc_hamming_w(ecc_seg_data_w(COUNTER_W, 0));
    hamming   = ecc_position(0);
    if (two_bits) hamming = hamming ^ ecc_position(1);
    return SYNDROME_W'(two_bits ? hamming : hamming | (1 << hamming_w));
  endfunction

  localparam logic [SYNDROME_W-1:0] SINGLE_SYNDROME = inject_syndrome(1'b0);
  localparam logic [SYNDROME_W-1:0] DOUBLE_SYNDROME = inject_syndrome(1'b1);

  // Syndrome of the lowest segment that has one
  function automatic logic [SYNDROME_W-1:0] lowest_syndrome(input logic [CHECK_W-1:0] syndrome);
    logic [SYNDROME_W-1:0] segment;
    for (int unsigned s = 0; s < SEGMENTS; s++) begin
      segment = '0;
      for (int unsigned b = 0; b < ecc_seg_check_w(ecc_seg_data_w(COUNTER_W, s)); b++) begin
        segment[b] = syndrome[ecc_check_off(COUNTER_W, s)+b];
      end
      if (segment != '0) return segment;
    end
    return '0;
  endfunction

  // Hamming bits of every segment, without the parity bits
  function automatic logic [CHECK_W-1:0] hamming_bits();
    logic [CHECK_W-1:0] bits;
    bits = '0;
    for (int unsigned s = 0; s < SEGMENTS; s++) begin
      for (int unsigned b = 0; b < ecc_hamming_w(ecc_seg_data_w(COUNTER_W, s)); b++) begin
        bits[ecc_check_off(COUNTER_W, s)+b] = 1'b1;
      end
    end
    return bits;
  endfunction

  localparam logic [CHECK_W-1:0] HAMMING_BITS = hamming_bits();

  // ---------------------------------------------------------------------------
  // Slot copy and memory clear
  // ---------------------------------------------------------------------------
  logic                    slot_copy_r;
  logic                    clear_done_r;
  logic [ACTION_IDX_W-1:0] clear_index_r;
  logic                    clear_done_nxt;

  assign clear_done_nxt = clear_done_r || clear_index_r == ACTION_IDX_W'(ACTIONS - 1);

  // The slot sampled at edge x belongs to copy (x - LOOKUP_DELAY) mod 2,
  // counting from the first edge out of reset, so the phase restarts there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_copy_r <= FIRST_COPY;
    end else begin
      slot_copy_r <= !slot_copy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_done_r  <= 1'b0;
      clear_index_r <= '0;
    end else if (!clear_done_r) begin
      clear_index_r <= clear_index_r + 1'b1;
      clear_done_r  <= clear_done_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Access register
  // ---------------------------------------------------------------------------
  logic                       acc_busy_r;
  logic                       acc_scrub_r;
  logic                       acc_both_r;
  logic                       acc_clear_r;
  inject_e                    acc_inject_r;
  logic    [ACTION_IDX_W-1:0] acc_index_r;
  logic    [      COPIES-1:0] acc_want_r;
  logic    [      COPIES-1:0] acc_need_r;
  logic    [      COPIES-1:0] acc_done_r;
  logic                       acc_load;
  logic                       acc_drop;
  logic                       acc_finish;
  logic    [      COPIES-1:0] acc_want;
  logic                       issue;

  logic                       s5_valid_r;
  logic                       s5_lookup_r;
  logic                       s5_copy_r;
  logic                       ret_valid_r;

  assign acc_load = i_acc_valid && o_acc_ready;

  always_comb begin
    acc_want = '0;
    if (!i_acc_op.scrub && i_acc_op.stage == CTR_BOTH) acc_want = 2'b11;
    else acc_want[i_acc_op.stage[0]] = 1'b1;
  end

  // A cancel meets a scrub that has not read: it does not read at that edge
  assign acc_drop = i_acc_cancel && acc_busy_r && acc_scrub_r && acc_need_r != '0;
  assign acc_finish = acc_busy_r && !ret_valid_r && acc_need_r == '0 && acc_done_r == acc_want_r;

  // Free slot of a copy the held operation still needs
  assign issue = clear_done_r && !i_lk_valid && acc_busy_r && acc_need_r[slot_copy_r] && !acc_drop;

  // A copy counts as done at the edge that writes it back, so the unit stays
  // busy from the first read to the last write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_busy_r   <= 1'b0;
      acc_scrub_r  <= 1'b0;
      acc_both_r   <= 1'b0;
      acc_clear_r  <= 1'b0;
      acc_inject_r <= INJECT_NONE;
      acc_want_r   <= '0;
      acc_need_r   <= '0;
      acc_done_r   <= '0;
    end else begin
      if (acc_load) begin
        acc_busy_r   <= 1'b1;
        acc_scrub_r  <= i_acc_op.scrub;
        acc_both_r   <= acc_want == 2'b11;
        acc_clear_r  <= acc_want == 2'b11 && i_acc_op.clear;
        acc_inject_r <= acc_want == 2'b11 ? i_acc_op.inject : INJECT_NONE;
        acc_want_r   <= acc_want;
        acc_need_r   <= acc_want;
        acc_done_r   <= '0;
      end
      if (issue) acc_need_r[slot_copy_r] <= 1'b0;
      if (acc_drop) acc_need_r <= '0;
      if (s5_valid_r && !s5_lookup_r) acc_done_r[s5_copy_r] <= 1'b1;
      if (ret_valid_r) acc_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_load) acc_index_r <= i_acc_op.index[ACTION_IDX_W-1:0];
  end

  assign o_acc_ready  = clear_done_r && !acc_busy_r;
  assign o_scrub_wait = acc_busy_r && acc_scrub_r && acc_need_r != '0;
  assign o_scrub_copy = acc_need_r[COPY_B];

  // ---------------------------------------------------------------------------
  // Stage 1: read of the slot's copy
  // ---------------------------------------------------------------------------
  logic                    s1_valid_r;
  logic                    s1_lookup_r;
  logic                    s1_copy_r;
  logic [ACTION_IDX_W-1:0] s1_index_r;
  logic [   PKT_LEN_W-1:0] s1_bytes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_lk_valid || issue;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_lookup_r <= i_lk_valid;
    s1_copy_r   <= slot_copy_r;
    s1_index_r  <= i_lk_valid ? i_lk_index : acc_index_r;
    s1_bytes_r  <= i_lk_bytes;
  end

  // ---------------------------------------------------------------------------
  // Counter SRAMs. Copy c reads only in its own slots and writes only in the
  // other copy's slots, with the write address, data and select taken from
  // registers of its own. The clear writes both.
  // ---------------------------------------------------------------------------
  logic [      COPIES-1:0]                   read_slot_r;
  logic [      COPIES-1:0]                   write_cs_r;
  logic [      COPIES-1:0][ACTION_IDX_W-1:0] write_index_r;
  logic [      COPIES-1:0][      WORD_W-1:0] write_word_r;

  logic                                      read_cs;
  logic [      COPIES-1:0][ACTION_IDX_W-1:0] register_index;
  logic [      COPIES-1:0]                   ram_cs;
  logic [      COPIES-1:0]                   ram_we;
  logic [      WORD_W-1:0]                   ram_rdata      [COPIES];
  // A build with fewer actions reads only the low bits of the index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACTION_IDX_W-1:0]                   ram_addr       [COPIES];
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_cs = i_lk_valid || issue;

  // Copy c reads in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_slot_r <= '0;
    end else begin
      for (int c = 0; c < COPIES; c++) begin
        read_slot_r[c] <= clear_done_nxt && slot_copy_r != 1'(c);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      ram_cs[c] = read_slot_r[c] ? read_cs : write_cs_r[c];
      ram_we[c] = !read_slot_r[c];
      // The lookup index comes last, one select away from the macros
      register_index[c] = read_slot_r[c] ? acc_index_r : write_index_r[c];
      ram_addr[c] = read_slot_r[c] && i_lk_valid ? i_lk_index : register_index[c];
    end
  end

  // Every macro row gets its own address and write enable, masked by its row
  // decode. read_slot_r selects all three pins, and with shared pins one gate
  // drove the same pin of every macro of a copy, far too slow at 24 macros.
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    cla_ram_sp #(
        .WIDTH    (WORD_W),
        .DEPTH    (ACTIONS),
        .ROW_GATES(1'b1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_cs   (ram_cs[c]),
        .i_we   (ram_we[c]),
        .i_addr (ram_addr[c][RAM_ADDR_W-1:0]),
        .i_wdata(write_word_r[c]),
        .o_rdata(ram_rdata[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 2: stored word and its syndrome
  // ---------------------------------------------------------------------------
  logic                        s2_valid_r;
  logic                        s2_lookup_r;
  logic                        s2_copy_r;
  logic     [ACTION_IDX_W-1:0] s2_index_r;
  logic     [   PKT_LEN_W-1:0] s2_bytes_r;
  logic                        s2_zero_r;
  logic     [      WORD_W-1:0] s2_word_r;
  logic     [     CHECK_W-1:0] s2_syndrome_low_r;
  logic     [     CHECK_W-1:0] s2_syndrome_high_r;
  counter_t                    s2_forward_value_r;
  logic                        s2_forward_r;
  logic                        s2_forward_single_r;
  logic                        s2_forward_double_r;
  logic     [      WORD_W-1:0] read_word;
  logic     [     CHECK_W-1:0] read_syndrome_low;
  logic     [     CHECK_W-1:0] read_syndrome_high;

  logic                        s3_valid_r;
  logic     [ACTION_IDX_W-1:0] s3_index_r;
  logic                        s3_write_r;
  logic                        s3_inject;
  logic     [ACTION_IDX_W-1:0] s5_index_r;
  logic                        s5_write_r;
  counter_t                    s5_value_r;
  logic                        s5_inject_single_r;
  logic                        s5_inject_double_r;
  counter_t                    new_value;
  logic                        forward_near;
  logic                        forward_far;

  assign read_word = ram_rdata[s1_copy_r];

  // The syndrome is linear in the word, so each half of the word gets its own
  // tree and the last XOR waits for the next cycle, out of the read path.
  cla_ecc_syn #(
      .DATA_W(COUNTER_W)
  ) u_syndrome_low (
      .i_word    (read_word & LOW_HALF),
      .o_syndrome(read_syndrome_low)
  );

  cla_ecc_syn #(
      .DATA_W(COUNTER_W)
  ) u_syndrome_high (
      .i_word    (read_word & ~LOW_HALF),
      .o_syndrome(read_syndrome_high)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  // Stages 3 and 5 hold the operations read two and four slots earlier in
  // the same copy, whose writes land after this read. A match takes the
  // nearer one's value, which already holds the farther one's.
  //
  // A forwarded operation registers a zero word and zero Hamming bits, so the
  // next stage ORs its value in without a wide select. The parity bits close
  // the read path and are left alone, and the corrected flag they may raise
  // is masked in the next stage.
  assign forward_near = s1_valid_r && s3_valid_r && s3_write_r && s3_index_r == s1_index_r;
  assign forward_far  = s1_valid_r && s5_valid_r && s5_write_r && s5_index_r == s1_index_r;

  always_ff @(posedge i_clk) begin
    s2_lookup_r <= s1_lookup_r;
    s2_copy_r <= s1_copy_r;
    s2_index_r <= s1_index_r;
    s2_bytes_r <= s1_bytes_r;
    s2_zero_r <= s1_valid_r && !s1_lookup_r && acc_clear_r;
    s2_word_r <= forward_near || forward_far ? '0 : read_word;
    s2_syndrome_low_r <= read_syndrome_low & ~(forward_near || forward_far ? HAMMING_BITS : '0);
    s2_syndrome_high_r <= read_syndrome_high & ~(forward_near || forward_far ? HAMMING_BITS : '0);
    s2_forward_r <= forward_near || forward_far;
    s2_forward_value_r <= forward_near ? new_value : forward_far ? s5_value_r : '0;
    s2_forward_single_r <= forward_near ? s3_inject && acc_inject_r == INJECT_SINGLE :
        forward_far && s5_inject_single_r;
    s2_forward_double_r <= forward_near ? s3_inject && acc_inject_r == INJECT_DOUBLE :
        forward_far && s5_inject_double_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: correction or forwarding, low parts of the add
  // ---------------------------------------------------------------------------
  counter_t                  fixed;
  logic                      fixed_corrected;
  logic                      fixed_bad;
  counter_t                  base;
  logic                      base_corrected;
  logic                      base_bad;
  logic     [SYNDROME_W-1:0] base_syndrome;
  logic     [   CHECK_W-1:0] stored_syndrome;
  logic                      s2_host;
  logic     [  PKT_LO_W-1:0] packet_increment;
  logic     [ PKT_LEN_W-1:0] byte_increment;
  logic     [    PKT_LO_W:0] packet_low_sum;
  logic     [   BYTE_LO_W:0] byte_low_sum;

  logic                      s3_lookup_r;
  logic                      s3_copy_r;
  logic                      s3_bad_r;
  logic                      s3_corrected_r;
  logic     [SYNDROME_W-1:0] s3_syndrome_r;
  logic     [ PKT_LEN_W-1:0] s3_bytes_r;
  logic                      s3_zero_r;
  logic     [  PKT_LO_W-1:0] s3_packet_lo_r;
  logic     [  PKT_HI_W-1:0] s3_packet_hi_r;
  logic     [  PKT_HI_W-1:0] s3_packet_hi_up_r;
  logic                      s3_packet_carry_r;
  logic     [ BYTE_LO_W-1:0] s3_byte_lo_r;
  logic                      s3_byte_carry_r;
  logic     [BYTE_MID_W-1:0] s3_byte_mid_r;
  logic     [BYTE_MID_W-1:0] s3_byte_mid_up_r;
  logic                      s3_byte_mid_ones_r;
  logic     [ BYTE_HI_W-1:0] s3_byte_hi_r;
  logic     [ BYTE_HI_W-1:0] s3_byte_hi_up_r;

  assign stored_syndrome = s2_syndrome_low_r ^ s2_syndrome_high_r;

  cla_ecc_fix #(
      .DATA_W(COUNTER_W)
  ) u_fix (
      .i_word         (s2_word_r),
      .i_syndrome     (stored_syndrome),
      .o_data         (fixed),
      .o_corrected    (fixed_corrected),
      .o_uncorrectable(fixed_bad)
  );

  assign s2_host = s2_valid_r && !s2_lookup_r;

  // A forwarded value was never read from the SRAM; it carries the error
  // that its own write injected, if any. Its zero word and zero Hamming bits
  // leave the fix data at zero and never uncorrectable.
  always_comb begin
    base           = fixed | s2_forward_value_r;
    base_corrected = (fixed_corrected && !s2_forward_r) || s2_forward_single_r;
    base_bad       = fixed_bad || s2_forward_double_r;
    base_syndrome  = lowest_syndrome(stored_syndrome);
    if (s2_forward_r) begin
      base_syndrome = s2_forward_double_r ? DOUBLE_SYNDROME :
          s2_forward_single_r ? SINGLE_SYNDROME : '0;
    end
  end

  // A clearing read adds to the pair as read, and stage 4 drops the sum
  always_comb begin
    packet_increment = PKT_LO_W'(s2_lookup_r);
    byte_increment   = s2_lookup_r ? s2_bytes_r : '0;
    packet_low_sum   = {1'b0, base.packets[PKT_LO_W-1:0]} + {1'b0, packet_increment};
    byte_low_sum     = {1'b0, base.bytes[BYTE_LO_W-1:0]} + {1'b0, byte_increment};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  // Lookups and counter reads always write back. A table read writes back a
  // word it could decode, a scrub only a word it corrected.
  always_ff @(posedge i_clk) begin
    s3_lookup_r <= s2_lookup_r;
    s3_copy_r <= s2_copy_r;
    s3_index_r <= s2_index_r;
    s3_bytes_r <= s2_bytes_r;
    s3_zero_r <= s2_zero_r;
    s3_write_r <= s2_lookup_r || acc_both_r || (!base_bad && (!acc_scrub_r || base_corrected));
    s3_bad_r <= base_bad;
    s3_corrected_r <= base_corrected;
    s3_syndrome_r <= base_syndrome;
    s3_packet_lo_r <= packet_low_sum[PKT_LO_W-1:0];
    s3_packet_carry_r <= packet_low_sum[PKT_LO_W];
    s3_packet_hi_r <= base.packets[PKT_CNT_W-1:PKT_LO_W];
    s3_packet_hi_up_r <= base.packets[PKT_CNT_W-1:PKT_LO_W] + 1'b1;
    s3_byte_lo_r <= byte_low_sum[BYTE_LO_W-1:0];
    s3_byte_carry_r <= byte_low_sum[BYTE_LO_W];
    s3_byte_mid_r <= base.bytes[BYTE_HI_LO-1:BYTE_LO_W];
    s3_byte_mid_up_r <= base.bytes[BYTE_HI_LO-1:BYTE_LO_W] + 1'b1;
    s3_byte_mid_ones_r <= &base.bytes[BYTE_HI_LO-1:BYTE_LO_W];
    s3_byte_hi_r <= base.bytes[BYTE_CNT_W-1:BYTE_HI_LO];
    s3_byte_hi_up_r <= base.bytes[BYTE_CNT_W-1:BYTE_HI_LO] + 1'b1;
  end

  // Host value of each copy: what the operation read, zero for a word it could
  // not decode in a counter read. An operation of one copy zeroes the other
  // when it reads, so the return adds nothing for it. Nothing is cleared when
  // an operation is taken, to keep the access valid off these registers.
  counter_t [COPIES-1:0]                 host_value_r;
  logic     [COPIES-1:0]                 host_corrected_r;
  logic     [COPIES-1:0]                 host_bad_r;
  logic     [COPIES-1:0][SYNDROME_W-1:0] host_syndrome_r;

  always_ff @(posedge i_clk) begin
    if (s2_host) begin
      host_value_r[s2_copy_r]     <= base_bad && acc_both_r ? '0 : base;
      host_corrected_r[s2_copy_r] <= base_corrected && !base_bad;
      host_bad_r[s2_copy_r]       <= base_bad;
      host_syndrome_r[s2_copy_r]  <= base_syndrome;
      if (!acc_both_r) begin
        host_value_r[!s2_copy_r]     <= '0;
        host_corrected_r[!s2_copy_r] <= 1'b0;
        host_bad_r[!s2_copy_r]       <= 1'b0;
        host_syndrome_r[!s2_copy_r]  <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: carry select and the lookup's count
  // ---------------------------------------------------------------------------
  logic                        s4_valid_r;
  logic                        s4_lookup_r;
  logic                        s4_copy_r;
  logic     [ACTION_IDX_W-1:0] s4_index_r;
  logic                        s4_write_r;
  counter_t                    s4_value_r;
  logic                        s4_bad_r;
  logic                        s4_corrected_r;
  logic     [  SYNDROME_W-1:0] s4_syndrome_r;
  logic                        s4_inject_single_r;
  logic                        s4_inject_double_r;

  // An uncorrectable word restarts a lookup's counter from this hit and
  // reads as zero to the host. A clearing read writes zero.
  always_comb begin
    new_value.packets = {s3_packet_carry_r ? s3_packet_hi_up_r : s3_packet_hi_r, s3_packet_lo_r};
    new_value.bytes = {
      s3_byte_carry_r && s3_byte_mid_ones_r ? s3_byte_hi_up_r : s3_byte_hi_r,
      s3_byte_carry_r ? s3_byte_mid_up_r : s3_byte_mid_r,
      s3_byte_lo_r
    };
    if (s3_bad_r || s3_zero_r) begin
      new_value.packets = s3_lookup_r ? PKT_CNT_W'(1) : '0;
      new_value.bytes   = s3_lookup_r ? BYTE_CNT_W'(s3_bytes_r) : '0;
    end
  end

  assign s3_inject = s3_valid_r && !s3_lookup_r && acc_inject_r != INJECT_NONE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_lookup_r        <= s3_lookup_r;
    s4_copy_r          <= s3_copy_r;
    s4_index_r         <= s3_index_r;
    s4_write_r         <= s3_write_r;
    s4_value_r         <= new_value;
    s4_bad_r           <= s3_bad_r;
    s4_corrected_r     <= s3_corrected_r;
    s4_syndrome_r      <= s3_syndrome_r;
    s4_inject_single_r <= s3_inject && acc_inject_r == INJECT_SINGLE;
    s4_inject_double_r <= s3_inject && acc_inject_r == INJECT_DOUBLE;
  end

  assign o_lk_valid     = s4_valid_r && s4_lookup_r;
  assign o_lk_count     = s4_value_r.packets;
  assign o_lk_corrected = o_lk_valid && s4_corrected_r && !s4_bad_r;
  assign o_lk_error     = o_lk_valid && s4_bad_r;

  always_comb begin
    o_lk_loc           = '0;
    o_lk_loc.table_sel = TBL_COUNTER;
    o_lk_loc.stage     = LEVEL_W'(s4_copy_r);
    o_lk_loc.index     = 16'(s4_index_r);
    o_lk_loc.syndrome  = s4_syndrome_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: encoded word in the write registers of its copy
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] new_word;
  logic [WORD_W-1:0] inject_mask;

  cla_ecc_enc #(
      .DATA_W(COUNTER_W)
  ) u_encode (
      .i_data(s4_value_r),
      .o_word(new_word)
  );

  always_comb begin
    inject_mask    = '0;
    inject_mask[0] = s4_inject_single_r || s4_inject_double_r;
    inject_mask[1] = s4_inject_double_r;
  end

  // The write registers are reset because the clear writes them from the
  // first edge out of reset: zero data and the clear's running index. The
  // word register of a copy loads zero instead of holding, so its heavily
  // loaded output does not feed back into its own input, and the registers of
  // the two copies stay distinct.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_cs_r    <= '1;
      write_index_r <= '0;
      write_word_r  <= '0;
    end else begin
      for (int c = 0; c < COPIES; c++) begin
        write_cs_r[c] <= !clear_done_nxt || (s4_valid_r && s4_write_r && s4_copy_r == 1'(c));
        if (!clear_done_r) begin
          write_index_r[c] <= write_index_r[c] + 1'b1;
        end else if (s4_valid_r && s4_copy_r == 1'(c)) begin
          write_index_r[c] <= s4_index_r;
        end
        write_word_r[c] <= s4_valid_r && s4_copy_r == 1'(c) ? new_word ^ inject_mask : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_lookup_r        <= s4_lookup_r;
    s5_copy_r          <= s4_copy_r;
    s5_index_r         <= s4_index_r;
    s5_write_r         <= s4_write_r;
    s5_value_r         <= s4_value_r;
    s5_inject_single_r <= s4_inject_single_r;
    s5_inject_double_r <= s4_inject_double_r;
  end

  // ---------------------------------------------------------------------------
  // Host return: sum of the copies read, or the reason a scrub was dropped
  // ---------------------------------------------------------------------------
  acc_ret_t                  ret_r;
  counter_t                  part_a;
  counter_t                  part_b;
  logic     [    COPIES-1:0] ret_bad;
  logic     [    COPIES-1:0] ret_corrected;
  logic     [SYNDROME_W-1:0] ret_syndrome;
  logic     [    PKT_LO_W:0] sum_packet_low;
  logic     [   BYTE_LO_W:0] sum_byte_low;
  logic     [  BYTE_MID_W:0] sum_byte_mid;
  // Bit 0 of these sums is the carry-in position and always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [    PKT_HI_W:0] sum_packet_high_up;
  logic     [BYTE_MID_W+1:0] sum_byte_mid_up;
  logic     [   BYTE_HI_W:0] sum_byte_high_up;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      sum_byte_mid_carry;

  logic     [  PKT_LO_W-1:0] sum_packet_lo_r;
  logic                      sum_packet_carry_r;
  logic     [  PKT_HI_W-1:0] sum_packet_hi_r;
  logic     [  PKT_HI_W-1:0] sum_packet_hi_up_r;
  logic     [ BYTE_LO_W-1:0] sum_byte_lo_r;
  logic                      sum_byte_carry_r;
  logic     [  BYTE_MID_W:0] sum_byte_mid_r;
  logic     [  BYTE_MID_W:0] sum_byte_mid_up_r;
  logic     [ BYTE_HI_W-1:0] sum_byte_hi_r;
  logic     [ BYTE_HI_W-1:0] sum_byte_hi_up_r;

  assign part_a = host_value_r[COPY_A];
  assign part_b = host_value_r[COPY_B];
  assign ret_bad = host_bad_r;
  assign ret_corrected = host_corrected_r;

  // The sum runs two cycles behind the captures, split like the lookup add.
  // The last copy is captured four edges before the return, so it is in time.
  assign sum_packet_low = {1'b0, part_a.packets[PKT_LO_W-1:0]} +
      {1'b0, part_b.packets[PKT_LO_W-1:0]};
  assign sum_byte_low = {1'b0, part_a.bytes[BYTE_LO_W-1:0]} + {1'b0, part_b.bytes[BYTE_LO_W-1:0]};

  // The sums plus one take the one as a carry in below bit 0, so each stays
  // a single adder. The middle byte sums keep their carry out for the high part.
  assign sum_packet_high_up = {part_a.packets[PKT_CNT_W-1:PKT_LO_W], 1'b1} +
      {part_b.packets[PKT_CNT_W-1:PKT_LO_W], 1'b1};
  assign sum_byte_mid = {1'b0, part_a.bytes[BYTE_HI_LO-1:BYTE_LO_W]} +
      {1'b0, part_b.bytes[BYTE_HI_LO-1:BYTE_LO_W]};
  assign sum_byte_mid_up = {1'b0, part_a.bytes[BYTE_HI_LO-1:BYTE_LO_W], 1'b1} +
      {1'b0, part_b.bytes[BYTE_HI_LO-1:BYTE_LO_W], 1'b1};
  assign sum_byte_high_up = {part_a.bytes[BYTE_CNT_W-1:BYTE_HI_LO], 1'b1} +
      {part_b.bytes[BYTE_CNT_W-1:BYTE_HI_LO], 1'b1};
  assign sum_byte_mid_carry = sum_byte_carry_r ? sum_byte_mid_up_r[BYTE_MID_W] :
      sum_byte_mid_r[BYTE_MID_W];

  always_ff @(posedge i_clk) begin
    sum_packet_lo_r <= sum_packet_low[PKT_LO_W-1:0];
    sum_packet_carry_r <= sum_packet_low[PKT_LO_W];
    sum_packet_hi_r <= part_a.packets[PKT_CNT_W-1:PKT_LO_W] + part_b.packets[PKT_CNT_W-1:PKT_LO_W];
    sum_packet_hi_up_r <= sum_packet_high_up[PKT_HI_W:1];
    sum_byte_lo_r <= sum_byte_low[BYTE_LO_W-1:0];
    sum_byte_carry_r <= sum_byte_low[BYTE_LO_W];
    sum_byte_mid_r <= sum_byte_mid;
    sum_byte_mid_up_r <= sum_byte_mid_up[BYTE_MID_W+1:1];
    sum_byte_hi_r <= part_a.bytes[BYTE_CNT_W-1:BYTE_HI_LO] + part_b.bytes[BYTE_CNT_W-1:BYTE_HI_LO];
    sum_byte_hi_up_r <= sum_byte_high_up[BYTE_HI_W:1];
  end

  // The first uncorrectable copy, else the first corrected one, gives the syndrome
  always_comb begin
    if (ret_bad[COPY_A]) ret_syndrome = host_syndrome_r[COPY_A];
    else if (ret_bad[COPY_B]) ret_syndrome = host_syndrome_r[COPY_B];
    else if (ret_corrected[COPY_A]) ret_syndrome = host_syndrome_r[COPY_A];
    else if (ret_corrected[COPY_B]) ret_syndrome = host_syndrome_r[COPY_B];
    else ret_syndrome = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= acc_finish || acc_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    ret_r <= '0;
    if (acc_drop) begin
      ret_r.cancelled <= 1'b1;
    end else begin
      ret_r.data[PKT_CNT_W-1:0] <= {
        sum_packet_carry_r ? sum_packet_hi_up_r : sum_packet_hi_r, sum_packet_lo_r
      };
      ret_r.data[COUNTER_W-1:PKT_CNT_W] <= {
        sum_byte_mid_carry ? sum_byte_hi_up_r : sum_byte_hi_r,
        sum_byte_carry_r ? sum_byte_mid_up_r[BYTE_MID_W-1:0] : sum_byte_mid_r[BYTE_MID_W-1:0],
        sum_byte_lo_r
      };
      ret_r.corrected <= |ret_corrected;
      ret_r.uncorrectable <= |ret_bad;
      ret_r.syndrome <= ret_syndrome;
    end
  end

  assign o_ret_valid  = ret_valid_r;
  assign o_ret        = ret_r;
  assign o_clear_done = clear_done_r;

  // Build checks
  if (COUNTER_W != PKT_CNT_W + BYTE_CNT_W) begin : g_bad_counter
    $error("cla_ctr: counter_t is not packets and bytes");
  end

  if (BYTE_MID_W < 1 || BYTE_HI_W < 1) begin : g_bad_byte_split
    $error("cla_ctr: the byte count is too narrow for its three-part add");
  end

  // Assertions
`ifndef SYNTHESIS
  a_no_lookup_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lk_valid |-> clear_done_r);

  a_acc_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> o_acc_ready);

  a_acc_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> i_acc_op.table_sel == TBL_COUNTER && 32'(i_acc_op.index) < ACTIONS);

  a_acc_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> i_acc_op.stage == CTR_COPY_A || i_acc_op.stage == CTR_COPY_B ||
      (i_acc_op.stage == CTR_BOTH && !i_acc_op.scrub));

  a_acc_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> !i_acc_op.write_a && !i_acc_op.write_b);

  a_issue_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !i_lk_valid);

  a_ret_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_ret_valid |=> !o_ret_valid);

  a_ret_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |-> acc_busy_r);

  a_ret_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ret_valid && !o_ret.cancelled |-> acc_need_r == '0 && acc_done_r == acc_want_r);

  a_cancel_scrub_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ret_valid && o_ret.cancelled |-> acc_scrub_r);

  // One read-modify-write per copy every two cycles, in alternate copies
  a_stage_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_done_r |-> s1_copy_r != slot_copy_r && s2_copy_r == slot_copy_r &&
      s3_copy_r != slot_copy_r && s4_copy_r == slot_copy_r && s5_copy_r != slot_copy_r);

  // The write registers follow the clear and then the stage 5 operation
  a_clear_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !clear_done_r |-> write_cs_r == '1 && write_index_r[0] == clear_index_r &&
      write_index_r[1] == clear_index_r && write_word_r == '0);

  for (genvar c = 0; c < COPIES; c++) begin : g_check_copy
    a_read_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read_slot_r[c] == (clear_done_r && slot_copy_r == 1'(c)));

    a_read_own_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ram_cs[c] && !ram_we[c] |-> slot_copy_r == 1'(c) && clear_done_r);

    a_write_other_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ram_cs[c] && ram_we[c] && clear_done_r |-> slot_copy_r != 1'(c));

    a_write_stage5 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        clear_done_r && !read_slot_r[c] |-> write_cs_r[c] ==
        (s5_valid_r && s5_write_r && s5_copy_r == 1'(c)));

    a_write_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        clear_done_r && write_cs_r[c] && !read_slot_r[c] |-> write_index_r[c] == s5_index_r &&
        (write_word_r[c][COUNTER_W-1:0] ^ COUNTER_W'({s5_inject_double_r,
        s5_inject_single_r || s5_inject_double_r})) == s5_value_r);
  end

  // A read misses the writes of the operations read two and four slots before
  // it in its copy, and only those
  a_forward_same_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s3_valid_r || s5_valid_r) |-> s3_copy_r == s1_copy_r &&
      s5_copy_r == s1_copy_r);

  // Shadow of the clean pair of each copy, taken when an operation that writes
  // leaves stage 3. The pair an operation starts from in stage 3, forwarded or
  // read, must equal it.
  counter_t shadow[COPIES][ACTIONS];

  always @(posedge i_clk) begin
    for (int c = 0; c < COPIES; c++) begin
      if (!clear_done_r && ram_cs[c] && ram_we[c]) shadow[c][ram_addr[c][RAM_ADDR_W-1:0]] <= '0;
    end
    if (clear_done_r && s3_valid_r && s3_write_r)
      shadow[s3_copy_r][s3_index_r[RAM_ADDR_W-1:0]] <= new_value;
  end

  a_base_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && clear_done_r && !base_bad |-> base == shadow[s2_copy_r][s2_index_r[RAM_ADDR_W-1:0]]);

  a_lookup_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lk_valid |-> s4_valid_r);

  a_host_one_copy_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_host |-> acc_busy_r && acc_want_r[s2_copy_r] && !acc_done_r[s2_copy_r]);
`endif

endmodule
