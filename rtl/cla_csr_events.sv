// Event counts of the register block
//
// We keep the lookup, hit and miss counts here as plain 64-bit counts, and the
// ECC, scrub-pass and per-table counts as saturating cla_csr_count instances.
// The register block decodes each access into one-hot words of this module:
// a write clears the count of its word in the next cycle, keeping the event of
// that cycle, and a read picks the word's value, a _LO read also latching the
// high half of its count. COUNT_W is the width of one register and shrinks
// only in the unit testbench, so that carries and saturation come within reach.
module cla_csr_events
  import cla_pkg::*;
#(
    parameter  int unsigned COUNT_W = 32,
    localparam int unsigned WORDS   = 9 + 2 * NUM_TABLES
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Events
    input  logic                   i_stat_lookup,
    input  logic                   i_stat_hit,
    input  logic                   i_stat_miss,
    input  logic                   i_stat_corr,
    input  logic                   i_stat_uncorr,
    input  logic                   i_read_corr,
    input  logic                   i_read_uncorr,
    input  ecc_event_t             i_event_lookup,
    input  ecc_event_t             i_event_read,
    input  ecc_event_t             i_event_scrub,
    input  logic                   i_scrub_pass,
    // Register access, one bit per word
    input  logic       [WORDS-1:0] i_clear,
    input  logic                   i_read,
    input  logic       [WORDS-1:0] i_read_select,
    output logic       [     31:0] o_read_data,
    // Interrupt sources
    output logic                   o_corr,
    output logic                   o_uncorr
);

  // Words in register map order: ECC_CORR_CNT to MISS_CNT_HI, SCRUB_PASS, then
  // ECC_CORR_T[k] and ECC_UNCORR_T[k] for every table
  localparam int unsigned WORD_CORR = 0;
  localparam int unsigned WORD_UNCORR = 1;
  localparam int unsigned WORD_WIDE = 2;
  localparam int unsigned WORD_PASS = 8;
  localparam int unsigned WORD_TABLE = 9;
  localparam int unsigned WIDE_COUNTS = 3;
  localparam int unsigned EVENT_SOURCES = 3;

  if (COUNT_W < 6 || COUNT_W > 32) begin : g_bad_width
    $error("cla_csr_events: COUNT_W %0d outside 6 to 32", COUNT_W);
  end

  logic       [            1:0]                corr_events;
  logic       [            1:0]                uncorr_events;
  logic       [            1:0]                corr_events_r;
  logic       [            1:0]                uncorr_events_r;
  logic                                        scrub_corr_r;
  logic                                        scrub_uncorr_r;
  logic       [    COUNT_W-1:0]                corr_count;
  logic       [    COUNT_W-1:0]                uncorr_count;
  logic       [    COUNT_W-1:0]                pass_count;
  logic       [    COUNT_W-1:0]                table_corr      [   NUM_TABLES];
  logic       [    COUNT_W-1:0]                table_uncorr    [   NUM_TABLES];
  ecc_event_t                                  table_events    [EVENT_SOURCES];
  logic       [WIDE_COUNTS-1:0]                wide_event;
  logic       [WIDE_COUNTS-1:0][2*COUNT_W-1:0] wide_count_r;
  logic       [WIDE_COUNTS-1:0][  COUNT_W-1:0] wide_high_r;
  logic       [    COUNT_W-1:0]                read_value;

  // ECC events of lookups and reads
  //
  // They arrive late from the engine and the resolver, so they are counted
  // one cycle after they happen.
  assign corr_events   = 2'(i_stat_corr) + 2'(i_read_corr);
  assign uncorr_events = 2'(i_stat_uncorr) + 2'(i_read_uncorr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_events_r   <= '0;
      uncorr_events_r <= '0;
    end else begin
      corr_events_r   <= corr_events;
      uncorr_events_r <= uncorr_events;
    end
  end

  // Scrubs raise the ECC interrupts too, though only lookups and reads count
  // in ECC_CORR_CNT and ECC_UNCORR_CNT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_corr_r   <= 1'b0;
      scrub_uncorr_r <= 1'b0;
    end else begin
      scrub_corr_r   <= i_event_scrub.valid && !i_event_scrub.uncorrectable;
      scrub_uncorr_r <= i_event_scrub.valid && i_event_scrub.uncorrectable;
    end
  end

  assign o_corr   = corr_events_r != '0 || scrub_corr_r;
  assign o_uncorr = uncorr_events_r != '0 || scrub_uncorr_r;

  // Saturating counts
  cla_csr_count #(
      .ADD_W  (2),
      .COUNT_W(COUNT_W)
  ) u_corr_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear[WORD_CORR]),
      .i_add  (corr_events_r),
      .o_count(corr_count)
  );

  cla_csr_count #(
      .ADD_W  (2),
      .COUNT_W(COUNT_W)
  ) u_uncorr_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear[WORD_UNCORR]),
      .i_add  (uncorr_events_r),
      .o_count(uncorr_count)
  );

  cla_csr_count #(
      .ADD_W  (1),
      .COUNT_W(COUNT_W)
  ) u_pass_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear[WORD_PASS]),
      .i_add  (i_scrub_pass),
      .o_count(pass_count)
  );

  // Per-table counts of lookups, readbacks and scrubs, counted one cycle late
  // like the others. The three sources can report one table in one cycle.
  assign table_events[0] = i_event_lookup;
  assign table_events[1] = i_event_read;
  assign table_events[2] = i_event_scrub;

  for (genvar k = 0; k < NUM_TABLES; k++) begin : g_table_count
    logic [1:0] corr_adds;
    logic [1:0] uncorr_adds;
    logic [1:0] corr_adds_r;
    logic [1:0] uncorr_adds_r;

    always_comb begin
      corr_adds   = '0;
      uncorr_adds = '0;
      for (int e = 0; e < EVENT_SOURCES; e++) begin
        if (table_events[e].valid && table_events[e].table_sel == table_e'(k)) begin
          if (table_events[e].uncorrectable) uncorr_adds = uncorr_adds + 1'b1;
          else corr_adds = corr_adds + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        corr_adds_r   <= '0;
        uncorr_adds_r <= '0;
      end else begin
        corr_adds_r   <= corr_adds;
        uncorr_adds_r <= uncorr_adds;
      end
    end

    cla_csr_count #(
        .ADD_W  (2),
        .COUNT_W(COUNT_W)
    ) u_corr (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear[WORD_TABLE+2*k]),
        .i_add  (corr_adds_r),
        .o_count(table_corr[k])
    );

    cla_csr_count #(
        .ADD_W  (2),
        .COUNT_W(COUNT_W)
    ) u_uncorr (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear[WORD_TABLE+2*k+1]),
        .i_add  (uncorr_adds_r),
        .o_count(table_uncorr[k])
    );
  end

  // Lookup, hit and miss counts
  //
  // A count steps in two halves, so neither carry chain is longer than
  // COUNT_W bits, and the late event only selects the stepped value. A write
  // to either half clears the count and keeps the event of its cycle.
  function automatic logic [2*COUNT_W-1:0] count_up(input logic [2*COUNT_W-1:0] count);
    logic [COUNT_W-1:0] high;
    high = &count[COUNT_W-1:0] ? count[2*COUNT_W-1:COUNT_W] + 1'b1 : count[2*COUNT_W-1:COUNT_W];
    return {high, count[COUNT_W-1:0] + 1'b1};
  endfunction

  assign wide_event = {i_stat_miss, i_stat_hit, i_stat_lookup};

  for (genvar c = 0; c < WIDE_COUNTS; c++) begin : g_wide_count
    logic clear;
    logic latch;

    assign clear = i_clear[WORD_WIDE+2*c] || i_clear[WORD_WIDE+2*c+1];
    assign latch = i_read && i_read_select[WORD_WIDE+2*c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wide_count_r[c] <= '0;
      end else if (clear) begin
        wide_count_r[c] <= (2 * COUNT_W)'(wide_event[c]);
      end else if (wide_event[c]) begin
        wide_count_r[c] <= count_up(wide_count_r[c]);
      end
    end

    // The latch wins over a clear in the same cycle, because the read
    // returns the value before the clear
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wide_high_r[c] <= '0;
      end else if (latch) begin
        wide_high_r[c] <= wide_count_r[c][2*COUNT_W-1:COUNT_W];
      end else if (clear) begin
        wide_high_r[c] <= '0;
      end
    end
  end

  // Read-out
  always_comb begin
    read_value = ({COUNT_W{i_read_select[WORD_CORR]}} & corr_count) |
        ({COUNT_W{i_read_select[WORD_UNCORR]}} & uncorr_count) |
        ({COUNT_W{i_read_select[WORD_PASS]}} & pass_count);
    for (int c = 0; c < WIDE_COUNTS; c++) begin
      read_value = read_value |
          ({COUNT_W{i_read_select[WORD_WIDE+2*c]}} & wide_count_r[c][COUNT_W-1:0]) |
          ({COUNT_W{i_read_select[WORD_WIDE+2*c+1]}} & wide_high_r[c]);
    end
    for (int k = 0; k < NUM_TABLES; k++) begin
      read_value = read_value | ({COUNT_W{i_read_select[WORD_TABLE+2*k]}} & table_corr[k]) |
          ({COUNT_W{i_read_select[WORD_TABLE+2*k+1]}} & table_uncorr[k]);
    end
  end

  always_comb begin
    o_read_data = '0;
    o_read_data[COUNT_W-1:0] = read_value;
  end

  // Assertions
`ifndef SYNTHESIS
  a_clear_one_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_clear));

  a_read_one_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> $onehot0(i_read_select));

  a_hit_or_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_stat_hit && i_stat_miss) && i_stat_lookup == (i_stat_hit || i_stat_miss));

  for (genvar c = 0; c < WIDE_COUNTS; c++) begin : g_check_wide
    a_wide_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && !g_wide_count[c].clear |=>
        wide_count_r[c] == $past(
        wide_count_r[c]
    ) + (2 * COUNT_W)'($past(
        wide_event[c]
    )));

    a_wide_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && g_wide_count[c].clear |=> wide_count_r[c] == (2 * COUNT_W)'($past(
        wide_event[c]
    )));

    a_wide_latch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && g_wide_count[c].latch |=> wide_high_r[c] == $past(
        wide_count_r[c][2*COUNT_W-1:COUNT_W]
    ));
  end
`endif

endmodule
