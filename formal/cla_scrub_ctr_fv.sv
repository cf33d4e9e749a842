// Hits, counter reads and scrubs of cla_ctr against a count kept per copy
module cla_scrub_ctr_fv
  import cla_pkg::*;
  import cla_ecc_pkg::*;
#(
    parameter int unsigned NODE_STAGES   = 4,
    parameter int unsigned BUCKET_STAGES = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [ACTION_IDX_W-1:0] i_watch,
    input logic                    i_lk_valid,
    input logic [ACTION_IDX_W-1:0] i_lk_index,
    input logic [   PKT_LEN_W-1:0] i_lk_bytes,
    input logic                    i_acc_valid,
    input logic [             1:0] i_acc_kind,
    input logic                    i_acc_copy,
    input logic                    i_acc_clear,
    input logic [ACTION_IDX_W-1:0] i_acc_index,
    input logic                    i_cancel
);

  localparam int unsigned INDEX_W = $clog2(ACTIONS);
  localparam int unsigned WORD_W = ecc_word_w(COUNTER_W);
  localparam logic FIRST_COPY = 1'(ctr_lookup_delay(NODE_STAGES, BUCKET_STAGES) % 2);
  localparam int unsigned COPIES = 2;

  // Edges from a lookup's request to its count at o_lk_count, and from any
  // read to the edge that writes the copy
  localparam int unsigned COUNT_DELAY = 4;
  localparam int unsigned WRITE_DELAY = 5;

  // Operation kinds: 0 is a scrub, 1 a TBL_RD of one copy, 2 and 3 a CTR_RD
  localparam logic [1:0] KIND_SCRUB = 2'd0;

  // Bits an upset may flip in the proof
  function automatic logic upset_bit_ok(input int unsigned position);
    return position == 3 || position == ECC_SEG_W + 6 || position == COUNTER_W + 2 ||
        position == WORD_W - 1;
  endfunction

  function automatic logic [ACTION_IDX_W-1:0] index_of(input logic [ACTION_IDX_W-1:0] index);
    return ACTION_IDX_W'(index[INDEX_W-1:0]);
  endfunction

  // Reset in the first cycle, and whenever the input asks for it
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && i_rst_n;

  // Watched counter, held from reset
  logic [ACTION_IDX_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) watch_r <= index_of(i_watch);
  end

  // Copy of the slot sampled at the next edge, as the interface numbers them
  logic copy_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) copy_r <= FIRST_COPY;
    else copy_r <= !copy_r;
  end

  // Access bus as cla_gen drives it: one op at a time, taken when ready, and
  // a cancel only while the unit holds a scrub
  logic                       clear_done;
  logic                       acc_ready;
  logic                       acc_load;
  logic                       acc_scrub;
  logic                       acc_ctr_rd;
  acc_op_t                    acc_op;
  logic                       lk_valid;
  logic    [ACTION_IDX_W-1:0] lk_index;
  logic                       cancel;

  logic                       op_busy_r;
  logic                       op_scrub_r;
  logic                       op_clear_r;
  logic                       op_dropped_r;
  logic    [ACTION_IDX_W-1:0] op_index_r;
  logic    [      COPIES-1:0] op_need_r;

  assign lk_valid   = i_lk_valid && clear_done;
  assign lk_index   = index_of(i_lk_index);
  assign acc_load   = i_acc_valid && acc_ready;
  assign acc_scrub  = i_acc_kind == KIND_SCRUB;
  assign acc_ctr_rd = i_acc_kind[1];
  assign cancel     = i_cancel && op_busy_r && op_scrub_r;

  always_comb begin
    acc_op           = '0;
    acc_op.table_sel = TBL_COUNTER;
    acc_op.scrub     = acc_scrub;
    acc_op.read      = !acc_scrub;
    acc_op.clear     = acc_ctr_rd && i_acc_clear;
    acc_op.stage     = acc_ctr_rd ? CTR_BOTH : LEVEL_W'(i_acc_copy);
    acc_op.index     = 16'(index_of(i_acc_index));
  end

  // Design
  logic                     count_valid;
  logic     [PKT_CNT_W-1:0] count;
  logic                     count_corrected;
  logic                     count_error;
  err_loc_t                 count_loc;
  logic                     ret_valid;
  acc_ret_t                 ret;
  logic                     scrub_wait;
  logic                     scrub_copy;

  cla_ctr #(
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES)
  ) u_ctr (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_lk_valid    (lk_valid),
      .i_lk_index    (lk_index),
      .i_lk_bytes    (i_lk_bytes),
      .o_lk_valid    (count_valid),
      .o_lk_count    (count),
      .o_lk_corrected(count_corrected),
      .o_lk_error    (count_error),
      .o_lk_loc      (count_loc),
      .i_acc_valid   (acc_load),
      .i_acc_op      (acc_op),
      .o_acc_ready   (acc_ready),
      .i_acc_cancel  (cancel),
      .o_ret_valid   (ret_valid),
      .o_ret         (ret),
      .o_clear_done  (clear_done),
      .o_scrub_wait  (scrub_wait),
      .o_scrub_copy  (scrub_copy)
  );

  // Our own view of the access register. An op reads each copy it needs in
  // the first slot of that copy with no lookup, and a cancel drops a scrub
  // that has not read.
  logic drop;
  logic op_read;

  assign drop    = cancel && op_need_r != '0;
  assign op_read = op_busy_r && op_need_r[copy_r] && !lk_valid && !drop;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      op_busy_r    <= 1'b0;
      op_scrub_r   <= 1'b0;
      op_clear_r   <= 1'b0;
      op_dropped_r <= 1'b0;
      op_need_r    <= '0;
    end else if (acc_load) begin
      op_busy_r    <= 1'b1;
      op_scrub_r   <= acc_scrub;
      op_clear_r   <= acc_op.clear;
      op_dropped_r <= 1'b0;
      op_need_r    <= acc_ctr_rd ? 2'b11 : 2'(1'b1 << i_acc_copy);
    end else begin
      if (op_read) op_need_r[copy_r] <= 1'b0;
      if (drop) begin
        op_need_r    <= '0;
        op_dropped_r <= 1'b1;
      end
      if (ret_valid) op_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_load) op_index_r <= index_of(i_acc_index);
  end

  // Count of the watched counter in each copy, in slot order: a hit adds at
  // its request, a clearing CTR_RD zeroes the copy at its read. The memory
  // clear after reset starts both copies at zero.
  logic     watched_hit;
  logic     watched_read;
  counter_t count_r      [COPIES];
  counter_t part_r       [COPIES];
  counter_t hit_count;

  assign watched_hit  = lk_valid && lk_index == watch_r;
  assign watched_read = op_read && op_index_r == watch_r;

  always_comb begin
    hit_count.packets = count_r[copy_r].packets + 1'b1;
    hit_count.bytes   = count_r[copy_r].bytes + BYTE_CNT_W'(i_lk_bytes);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      count_r <= '{default: '0};
    end else if (watched_hit) begin
      count_r[copy_r] <= hit_count;
    end else if (watched_read && op_clear_r) begin
      count_r[copy_r] <= '0;
    end
  end

  // Each copy's share of a host read, taken at its read
  always_ff @(posedge i_clk) begin
    if (acc_load) begin
      part_r <= '{default: '0};
    end else if (op_read) begin
      part_r[copy_r] <= count_r[copy_r];
    end
  end

  counter_t part_sum;

  always_comb begin
    part_sum.packets = part_r[0].packets + part_r[1].packets;
    part_sum.bytes   = part_r[0].bytes + part_r[1].bytes;
  end

  // Lookups on their way to o_lk_count, with the count expected for a watched one
  logic [COUNT_DELAY-1:0] count_pipe_r;
  logic [COUNT_DELAY-1:0] count_watched_r;
  logic [  PKT_CNT_W-1:0] count_expected_r[COUNT_DELAY];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      count_pipe_r    <= '0;
      count_watched_r <= '0;
    end else begin
      count_pipe_r    <= {count_pipe_r[COUNT_DELAY-2:0], lk_valid};
      count_watched_r <= {count_watched_r[COUNT_DELAY-2:0], watched_hit};
    end
  end

  always_ff @(posedge i_clk) begin
    count_expected_r[0] <= hit_count.packets;
    for (int d = 1; d < COUNT_DELAY; d++) count_expected_r[d] <= count_expected_r[d-1];
  end

  // Reads of the watched counter whose write has not landed yet, newest in
  // bit 0. Bit k was read k + 1 edges before the next one.
  logic [WRITE_DELAY-1:0] landing_r;
  logic [WRITE_DELAY-1:0] hit_landing_r;
  logic [WRITE_DELAY-1:0] clear_landing_r;
  logic [     COPIES-1:0] in_flight;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      landing_r       <= '0;
      hit_landing_r   <= '0;
      clear_landing_r <= '0;
    end else begin
      landing_r       <= {landing_r[WRITE_DELAY-2:0], watched_hit || watched_read};
      hit_landing_r   <= {hit_landing_r[WRITE_DELAY-2:0], watched_hit};
      clear_landing_r <= {clear_landing_r[WRITE_DELAY-2:0], watched_read && op_clear_r};
    end
  end

  always_comb begin
    in_flight = '0;
    for (int k = 0; k < WRITE_DELAY; k++) begin
      if (landing_r[k]) in_flight[copy_r^!1'(k)] = 1'b1;
    end
  end

  // Stored words of the watched counter. With the bit flipped by an upset
  // since the last write put back, each must be the code word of its count.
  // We check the data bits against the count and the check bits against the
  // code of the data bits, which is the same as comparing with the code of the
  // count but keeps the count out of the encoder for the provers.
  logic [COPIES-1:0][WORD_W-1:0] stored;
  logic [COPIES-1:0][WORD_W-1:0] upset_word;
  logic [COPIES-1:0][WORD_W-1:0] flipped_r;
  logic [COPIES-1:0][WORD_W-1:0] clean_word;
  logic [COPIES-1:0][WORD_W-1:0] code_word;
  logic [COPIES-1:0]             stored_ok;

  assign stored[0] = u_ctr.g_copy[0].u_ram.mem[watch_r[INDEX_W-1:0]];
  assign stored[1] = u_ctr.g_copy[1].u_ram.mem[watch_r[INDEX_W-1:0]];

  // Write and upset of the watched word, seen inside the RAM stand-ins
  assign upset_word[0] = u_ctr.g_copy[0].u_ram.upset &&
      u_ctr.g_copy[0].u_ram.upset_addr == watch_r[INDEX_W-1:0] ?
      u_ctr.g_copy[0].u_ram.upset_mask : '0;
  assign upset_word[1] = u_ctr.g_copy[1].u_ram.upset &&
      u_ctr.g_copy[1].u_ram.upset_addr == watch_r[INDEX_W-1:0] ?
      u_ctr.g_copy[1].u_ram.upset_mask : '0;

  always_ff @(posedge i_clk) begin
    if (u_ctr.g_copy[0].u_ram.write && u_ctr.g_copy[0].u_ram.i_addr == watch_r[INDEX_W-1:0]) begin
      flipped_r[0] <= '0;
    end else begin
      flipped_r[0] <= flipped_r[0] ^ upset_word[0];
    end
    if (u_ctr.g_copy[1].u_ram.write && u_ctr.g_copy[1].u_ram.i_addr == watch_r[INDEX_W-1:0]) begin
      flipped_r[1] <= '0;
    end else begin
      flipped_r[1] <= flipped_r[1] ^ upset_word[1];
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_stored
    assign clean_word[c] = stored[c] ^ flipped_r[c];

    cla_ecc_enc #(
        .DATA_W(COUNTER_W)
    ) u_encode (
        .i_data(clean_word[c][COUNTER_W-1:0]),
        .o_word(code_word[c])
    );

    assign stored_ok[c] = !clear_done || in_flight[c] ||
        (clean_word[c] == code_word[c] && clean_word[c][COUNTER_W-1:0] == count_r[c]);
  end

  // Watched scrub from its read to its return, and what met it there
  logic scrub_read_r;
  logic scrub_copy_r;
  logic scrub_hit_r;
  logic scrub_host_r;
  logic scrub_fixed;

  always_ff @(posedge i_clk) begin
    if (!rst_n || acc_load) begin
      scrub_read_r <= 1'b0;
      scrub_hit_r  <= 1'b0;
      scrub_host_r <= 1'b0;
    end else if (op_busy_r && op_scrub_r) begin
      if (watched_read) begin
        scrub_read_r <= 1'b1;
        scrub_copy_r <= copy_r;
      end
      if (scrub_read_r && watched_hit && copy_r == scrub_copy_r) scrub_hit_r <= 1'b1;
      if (scrub_read_r && i_acc_valid && !acc_scrub && index_of(i_acc_index) == watch_r) begin
        scrub_host_r <= 1'b1;
      end
    end
  end

  assign scrub_fixed = ret_valid && op_scrub_r && scrub_read_r && ret.corrected;

  // A clearing read and a hit on the watched counter at forwarding distance
  logic clear_meets_hit;
  logic hit_meets_clear;

  assign clear_meets_hit = watched_read && op_clear_r && (hit_landing_r[1] || hit_landing_r[3]);
  assign hit_meets_clear = watched_hit && (clear_landing_r[1] || clear_landing_r[3]);

  // Scalar view of the checks
  logic ret_sum_ok;
  logic count_ok;

  assign ret_sum_ok = !(ret_valid && !ret.cancelled && !op_scrub_r && op_index_r == watch_r) ||
      ret.data == DATA_A_W'(part_sum);
  assign count_ok = !(count_valid && count_watched_r[COUNT_DELAY-1]) ||
      count == count_expected_r[COUNT_DELAY-1];

`ifdef FORMAL
  // The proof keeps the data nearly constant, because every read of a word
  // whose data bits are free costs the SAT solver a parity proof through the
  // encoder and the split syndrome. Packet lengths are 64 or 65535 bytes,
  // so the byte count still carries between the parts of its add, and an
  // upset flips one of four bits: a data bit of each ECC segment, a Hamming
  // bit and a parity bit. The simulation draws every length and every bit.
  always_comb begin
    assume (i_lk_bytes == PKT_LEN_W'(64) || i_lk_bytes == '1);
    assume (upset_bit_ok(32'(u_ctr.g_copy[0].u_ram.upset_bit)));
    assume (upset_bit_ok(32'(u_ctr.g_copy[1].u_ram.upset_bit)));
  end

  // Each copy holds the hits since its last clear, corrected for upsets
  f_stored :
  assert property (@(posedge i_clk) !rst_n || stored_ok == '1);

  // A hit's count is its copy's count after the hit
  f_count :
  assert property (@(posedge i_clk) !rst_n || count_ok);

  f_count_one_per_lookup :
  assert property (@(posedge i_clk) !rst_n || count_valid == count_pipe_r[COUNT_DELAY-1]);

  // A CTR_RD returns the sum of each copy's count at its read, TBL_RD one copy
  f_return_sum :
  assert property (@(posedge i_clk) !rst_n || ret_sum_ok);

  // One error per word at most, so nothing is ever uncorrectable
  f_no_error :
  assert property (@(posedge i_clk) !rst_n || !(count_valid && count_error) &&
      !(ret_valid && ret.uncorrectable));

  f_return_busy :
  assert property (@(posedge i_clk) !rst_n || !ret_valid ||
      (op_busy_r && ret.cancelled == op_dropped_r && (op_dropped_r || op_need_r == '0)));

  f_ready :
  assert property (@(posedge i_clk) !rst_n || acc_ready == (clear_done && !op_busy_r));

  c_hit_in_scrub :
  cover property (@(posedge i_clk) rst_n && scrub_fixed && scrub_hit_r);

  c_host_in_scrub :
  cover property (@(posedge i_clk) rst_n && scrub_fixed && scrub_host_r);

  c_clear_meets_hit :
  cover property (@(posedge i_clk) rst_n && clear_meets_hit);

  c_hit_meets_clear :
  cover property (@(posedge i_clk) rst_n && hit_meets_clear);
`else
  a_stored :
  assert property (@(posedge i_clk) disable iff (!rst_n) stored_ok == '1);

  a_count :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      count_valid && count_watched_r[COUNT_DELAY-1] |-> count == count_expected_r[COUNT_DELAY-1]);

  a_count_one_per_lookup :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      count_valid == count_pipe_r[COUNT_DELAY-1]);

  a_return_sum :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      ret_valid && !ret.cancelled && !op_scrub_r && op_index_r == watch_r |->
      ret.data == DATA_A_W'(part_sum));

  a_no_error :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(count_valid && count_error) && !(ret_valid && ret.uncorrectable));

  a_return_busy :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      ret_valid |-> op_busy_r && ret.cancelled == op_dropped_r && (op_dropped_r || op_need_r == '0));

  a_ready :
  assert property (@(posedge i_clk) disable iff (!rst_n) acc_ready == (clear_done && !op_busy_r));
`endif

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_outputs = count_corrected ^ (^count_loc) ^ scrub_wait ^ scrub_copy;

endmodule
