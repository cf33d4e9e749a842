// Event counts at a narrow register width, run by the register testbench
`timescale 1ns / 1ps

module cla_regs_events #(
    parameter int unsigned COUNT_W = 8
) (
    input  logic        i_clk,
    input  logic        i_start,
    output logic        o_done,
    output int unsigned o_checks,
    output int unsigned o_errors
);
  import cla_pkg::*;

  localparam int unsigned WORDS = 9 + 2 * NUM_TABLES;
  localparam int unsigned WORD_CORR = 0;
  localparam int unsigned WORD_UNCORR = 1;
  localparam int unsigned WORD_WIDE = 2;
  localparam int unsigned WORD_PASS = 8;
  localparam int unsigned WORD_TABLE = 9;
  localparam int unsigned WIDE_COUNTS = 3;
  localparam longint unsigned HALF_MAX = (longint'(1) << COUNT_W) - 1;
  localparam longint unsigned WIDE_MASK = (longint'(1) << (2 * COUNT_W)) - 1;
  localparam longint unsigned SAT_MAX = HALF_MAX;

  logic rst_n;
  logic stat_lookup, stat_hit, stat_miss;
  logic stat_corr, stat_uncorr, read_corr, read_uncorr;
  logic scrub_pass;
  ecc_event_t event_lookup, event_read, event_scrub;
  logic [WORDS-1:0] clear;
  logic read;
  logic [WORDS-1:0] read_select;
  logic [31:0] read_data;
  logic corr_irq, uncorr_irq;

  cla_csr_events #(
      .COUNT_W(COUNT_W)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_stat_lookup (stat_lookup),
      .i_stat_hit    (stat_hit),
      .i_stat_miss   (stat_miss),
      .i_stat_corr   (stat_corr),
      .i_stat_uncorr (stat_uncorr),
      .i_read_corr   (read_corr),
      .i_read_uncorr (read_uncorr),
      .i_event_lookup(event_lookup),
      .i_event_read  (event_read),
      .i_event_scrub (event_scrub),
      .i_scrub_pass  (scrub_pass),
      .i_clear       (clear),
      .i_read        (read),
      .i_read_select (read_select),
      .o_read_data   (read_data),
      .o_corr        (corr_irq),
      .o_uncorr      (uncorr_irq)
  );

  // Stimulus settings
  int unsigned wide_pct;
  bit ecc_on;
  bit ecc_all;
  bit pass_on;
  bit table_on;
  int unsigned table_pick;

  // Model: the 64-bit counts and their latched high halves as the interface
  // specification gives them, plain event sums for the saturating counts
  longint unsigned model_wide[WIDE_COUNTS];
  longint unsigned model_high[WIDE_COUNTS];
  longint unsigned model_corr;
  longint unsigned model_uncorr;
  longint unsigned model_pass;
  longint unsigned model_table_corr[NUM_TABLES];
  longint unsigned model_table_uncorr[NUM_TABLES];
  int unsigned quiet_cycles;

  // What the run reached
  int unsigned carries[WIDE_COUNTS];
  int unsigned wraps[WIDE_COUNTS];
  int unsigned clears_low[WIDE_COUNTS];
  int unsigned clears_high[WIDE_COUNTS];
  int unsigned clear_with_event;
  int unsigned high_reads;
  int unsigned saturated_reads;

  task automatic check(input bit ok, input string what);
    o_checks++;
    if (!ok) begin
      o_errors++;
      $error("events: %s", what);
    end
  endtask

  function automatic longint unsigned saturate(input longint unsigned sum);
    return sum > SAT_MAX ? SAT_MAX : sum;
  endfunction

  function automatic bit table_corr_event(input ecc_event_t event_word, input int unsigned k);
    return event_word.valid && !event_word.uncorrectable && int'(event_word.table_sel) == k;
  endfunction

  function automatic bit table_uncorr_event(input ecc_event_t event_word, input int unsigned k);
    return event_word.valid && event_word.uncorrectable && int'(event_word.table_sel) == k;
  endfunction

  function automatic bit any_event();
    return stat_corr || stat_uncorr || read_corr || read_uncorr || scrub_pass ||
        event_lookup.valid || event_read.valid || event_scrub.valid;
  endfunction

  always @(posedge i_clk) begin
    if (!rst_n) begin
      model_wide = '{default: 0};
      model_high = '{default: 0};
      model_corr = 0;
      model_uncorr = 0;
      model_pass = 0;
      model_table_corr = '{default: 0};
      model_table_uncorr = '{default: 0};
      quiet_cycles = 0;
    end else begin
      logic [WIDE_COUNTS-1:0] events;
      events = {stat_miss, stat_hit, stat_lookup};
      for (int c = 0; c < WIDE_COUNTS; c++) begin
        longint unsigned previous;
        bit clear_c;
        previous = model_wide[c];
        clear_c  = clear[WORD_WIDE+2*c] || clear[WORD_WIDE+2*c+1];
        if (clear_c) begin
          model_wide[c] = longint'(events[c]);
          if (events[c]) clear_with_event++;
        end else begin
          model_wide[c] = (previous + longint'(events[c])) & WIDE_MASK;
          if (events[c] && (previous & HALF_MAX) == HALF_MAX) carries[c]++;
          if (events[c] && previous == WIDE_MASK) wraps[c]++;
        end
        if (read && read_select[WORD_WIDE+2*c]) model_high[c] = previous >> COUNT_W;
        else if (clear_c) model_high[c] = 0;
      end

      // The saturating counts are cleared only after a quiet spell, so that no
      // event is on its way
      if (clear[WORD_CORR]) model_corr = 0;
      if (clear[WORD_UNCORR]) model_uncorr = 0;
      if (clear[WORD_PASS]) model_pass = 0;
      model_corr += longint'(stat_corr) + longint'(read_corr);
      model_uncorr += longint'(stat_uncorr) + longint'(read_uncorr);
      model_pass += longint'(scrub_pass);
      for (int k = 0; k < NUM_TABLES; k++) begin
        if (clear[WORD_TABLE+2*k]) model_table_corr[k] = 0;
        if (clear[WORD_TABLE+2*k+1]) model_table_uncorr[k] = 0;
        model_table_corr[k] += longint'(table_corr_event(
            event_lookup, k
        )) + longint'(table_corr_event(
            event_read, k
        )) + longint'(table_corr_event(
            event_scrub, k
        ));
        model_table_uncorr[k] += longint'(table_uncorr_event(
            event_lookup, k
        )) + longint'(table_uncorr_event(
            event_read, k
        )) + longint'(table_uncorr_event(
            event_scrub, k
        ));
      end
      quiet_cycles = any_event() ? 0 : quiet_cycles + 1;
    end
  end

  // The value a read of word w returns before the coming edge
  function automatic longint unsigned expected(input int unsigned w);
    if (w == WORD_CORR) return saturate(model_corr);
    if (w == WORD_UNCORR) return saturate(model_uncorr);
    if (w == WORD_PASS) return saturate(model_pass);
    if (w >= WORD_TABLE) begin
      if ((w - WORD_TABLE) % 2 == 0) return saturate(model_table_corr[(w-WORD_TABLE)/2]);
      return saturate(model_table_uncorr[(w-WORD_TABLE)/2]);
    end
    if ((w - WORD_WIDE) % 2 == 0) return model_wide[(w-WORD_WIDE)/2] & HALF_MAX;
    return model_high[(w-WORD_WIDE)/2];
  endfunction

  function automatic string word_name(input int unsigned w);
    case (w)
      0: return "ECC_CORR_CNT";
      1: return "ECC_UNCORR_CNT";
      2: return "LOOKUP_CNT_LO";
      3: return "LOOKUP_CNT_HI";
      4: return "HIT_CNT_LO";
      5: return "HIT_CNT_HI";
      6: return "MISS_CNT_LO";
      7: return "MISS_CNT_HI";
      8: return "SCRUB_PASS";
      default:
      return $sformatf(
          "ECC_%0sCORR_T%0d", (w - WORD_TABLE) % 2 == 0 ? "" : "UN", (w - WORD_TABLE) / 2
      );
    endcase
  endfunction

  // An event of one wide count (0 lookup, 1 hit, 2 miss), or events at
  // wide_pct. Every lookup is a hit or a miss.
  task automatic drive_wide(input int forced);
    stat_lookup = 1'b0;
    stat_hit = 1'b0;
    stat_miss = 1'b0;
    case (forced)
      0: begin
        stat_lookup = 1'b1;
        stat_hit = 1'($urandom_range(1));
        stat_miss = !stat_hit;
      end
      1: {stat_lookup, stat_hit} = 2'b11;
      2: {stat_lookup, stat_miss} = 2'b11;
      default: begin
        stat_lookup = $urandom_range(99) < wide_pct;
        stat_hit = stat_lookup && 1'($urandom_range(1));
        stat_miss = stat_lookup && !stat_hit;
      end
    endcase
  endtask

  task automatic quiet_others();
    {stat_corr, read_corr, stat_uncorr, read_uncorr} = '0;
    scrub_pass = 1'b0;
    event_lookup = '0;
    event_read = '0;
    event_scrub = '0;
    clear = '0;
    read = 1'b0;
    read_select = '0;
  endtask

  // One cycle: events from the settings, at most one read and one clear
  // (a word number, or -1 for none). A saturating word is checked only once
  // no event has been on its way for two cycles. The step ends just after
  // the edge, once the model has taken it.
  task automatic step(input int read_word, input int clear_word, input int forced = -1);
    @(negedge i_clk);
    quiet_others();
    drive_wide(forced);
    {stat_corr, read_corr, stat_uncorr, read_uncorr} = ecc_all ? 4'hF : ecc_on ? 4'($urandom) : '0;
    scrub_pass = pass_on && 1'($urandom_range(1));
    if (table_on) begin
      event_lookup.valid = 1'($urandom_range(1));
      event_lookup.uncorrectable = 1'($urandom_range(1));
      event_lookup.table_sel = table_e'(table_pick);
      event_read.valid = 1'($urandom_range(1));
      event_read.uncorrectable = 1'($urandom_range(1));
      event_read.table_sel = table_e'($urandom_range(NUM_TABLES - 1));
      event_scrub.valid = 1'($urandom_range(1));
      event_scrub.uncorrectable = 1'($urandom_range(1));
      event_scrub.table_sel = table_e'(table_pick);
    end
    if (clear_word >= 0) clear[clear_word] = 1'b1;
    if (read_word >= 0) begin
      read = 1'b1;
      read_select[read_word] = 1'b1;
    end
    #1;
    if (read_word >= 0) begin
      bit saturating;
      saturating = read_word < WORD_WIDE || read_word >= WORD_PASS;
      if (!saturating || quiet_cycles >= 2) begin
        check(read_data == 32'(expected(read_word)), $sformatf(
              "%s reads 0x%0h, expected 0x%0h", word_name(read_word), read_data, expected(read_word)
              ));
        if (!saturating && (read_word - WORD_WIDE) % 2 == 1 && read_data != 0) high_reads++;
        if (saturating && read_data == 32'(SAT_MAX)) saturated_reads++;
      end
    end
    @(posedge i_clk);
    #1;
  endtask

  task automatic idle(input int unsigned cycles);
    for (int i = 0; i < cycles; i++) step(-1, -1);
  endtask

  task automatic stop_events();
    wide_pct = 0;
    ecc_on   = 1'b0;
    ecc_all  = 1'b0;
    pass_on  = 1'b0;
    table_on = 1'b0;
  endtask

  // Reads the low half and then the latched high half of a wide count
  task automatic read_wide(input int unsigned c);
    step(WORD_WIDE + 2 * c, -1);
    idle($urandom_range(3));
    step(WORD_WIDE + 2 * c + 1, -1);
  endtask

  task automatic clear_wide(input int unsigned c, input bit high_half, input int forced = -1);
    step(-1, WORD_WIDE + 2 * c + int'(high_half), forced);
    if (high_half) clears_high[c]++;
    else clears_low[c]++;
  endtask

  // Events of one count on every cycle up to a count value, with nothing
  // else going on
  task automatic run_wide_to(input int unsigned c, input longint unsigned value);
    longint unsigned cycles;
    cycles = (value - model_wide[c]) & WIDE_MASK;
    for (longint unsigned i = 0; i < cycles; i++) begin
      @(negedge i_clk);
      quiet_others();
      drive_wide(c);
    end
    @(negedge i_clk);
    quiet_others();
    {stat_lookup, stat_hit, stat_miss} = '0;
    @(posedge i_clk);
    #1;
    check(model_wide[c] == value, $sformatf(
          "%s model at %0d, meant to reach %0d", word_name(WORD_WIDE + 2 * c), model_wide[c], value
          ));
  endtask

  // Carry from the low into the high half at its edge, with and without a
  // clear in the same cycle, and a _LO read that meets a clear
  task automatic check_carry_edges();
    for (int c = 0; c < WIDE_COUNTS; c++) begin
      stop_events();
      idle(2);
      clear_wide(c, 1'b0);

      // The carry itself
      run_wide_to(c, 3 * (HALF_MAX + 1) - 1);
      read_wide(c);
      check(
          model_high[c] == 2, $sformatf(
          "%s model high half %0d before the carry", word_name(WORD_WIDE + 2 * c + 1), model_high[c]
          ));
      run_wide_to(c, 3 * (HALF_MAX + 1));
      read_wide(c);
      check(
          model_high[c] == 3, $sformatf(
          "%s model high half %0d after the carry", word_name(WORD_WIDE + 2 * c + 1), model_high[c]
          ));

      // An event at the carry point in the cycle of a clear counts as 1
      run_wide_to(c, 5 * (HALF_MAX + 1) - 1);
      clear_wide(c, c % 2 == 1, c);
      read_wide(c);

      // A _LO read and a clear of the same count in one cycle
      run_wide_to(c, 7 * (HALF_MAX + 1) + 5);
      step(WORD_WIDE + 2 * c, WORD_WIDE + 2 * c + (c == 2 ? 1 : 0));
      if (c == 2) clears_high[c]++;
      else clears_low[c]++;
      check(model_high[c] == 7, $sformatf(
            "%s model latch %0d after a read in the clear's cycle",
            word_name(
                WORD_WIDE + 2 * c + 1
            ),
            model_high[c]
            ));
      step(WORD_WIDE + 2 * c + 1, -1);
      step(WORD_WIDE + 2 * c, -1);
      step(WORD_WIDE + 2 * c + 1, -1);

      // Up to the wrap of all 2 * COUNT_W bits
      run_wide_to(c, WIDE_MASK);
      read_wide(c);
      run_wide_to(c, 1);
      read_wide(c);
    end
  endtask

  // Random events, reads and clears through either half
  task automatic check_wide_random(input int unsigned cycles);
    stop_events();
    for (int i = 0; i < cycles; i++) begin
      int pick;
      int read_word;
      int clear_word;
      if (i % 500 == 0) wide_pct = $urandom_range(100, 40);
      read_word = -1;
      clear_word = -1;
      pick = $urandom_range(999);
      if (pick < 150) read_word = WORD_WIDE + $urandom_range(2 * WIDE_COUNTS - 1);
      if (pick >= 150 && pick < 154) begin
        clear_word = WORD_WIDE + $urandom_range(2 * WIDE_COUNTS - 1);
        if ((clear_word - WORD_WIDE) % 2 == 1) clears_high[(clear_word-WORD_WIDE)/2]++;
        else clears_low[(clear_word-WORD_WIDE)/2]++;
        if ($urandom_range(1)) read_word = WORD_WIDE + $urandom_range(2 * WIDE_COUNTS - 1);
      end
      step(read_word, clear_word);
    end
  endtask

  // Saturation of the 32-bit counts at all ones, and their clears
  task automatic check_saturation();
    int unsigned words[$];
    for (int w = 0; w < WORDS; w++) begin
      if (w < WORD_WIDE || w >= WORD_PASS) words.push_back(w);
    end

    // Random events to well past saturation, read on the way
    for (int round = 0; round < 8; round++) begin
      stop_events();
      idle(2);
      foreach (words[i]) step(-1, words[i]);
      table_pick = $urandom_range(NUM_TABLES - 1);
      for (int spell = 0; spell < 12; spell++) begin
        ecc_on   = 1'b1;
        ecc_all  = round % 2 == 1;
        pass_on  = 1'b1;
        table_on = 1'b1;
        idle($urandom_range(60, 5));
        stop_events();
        idle(2);
        for (int i = 0; i < 4; i++) step(words[$urandom_range(words.size()-1)], -1);
        step(WORD_CORR, -1);
        step(WORD_PASS, -1);
        step(WORD_TABLE + 2 * table_pick, -1);
        step(WORD_TABLE + 2 * table_pick + 1, -1);
      end
      foreach (words[i]) step(words[i], -1);
    end
  endtask

  initial begin
    o_done = 1'b0;
    o_checks = 0;
    o_errors = 0;
    rst_n = 1'b0;
    stat_lookup = 1'b0;
    stat_hit = 1'b0;
    stat_miss = 1'b0;
    stat_corr = 1'b0;
    stat_uncorr = 1'b0;
    read_corr = 1'b0;
    read_uncorr = 1'b0;
    scrub_pass = 1'b0;
    event_lookup = '0;
    event_read = '0;
    event_scrub = '0;
    clear = '0;
    read = 1'b0;
    read_select = '0;
    table_pick = 0;
    clear_with_event = 0;
    high_reads = 0;
    saturated_reads = 0;
    carries = '{default: 0};
    wraps = '{default: 0};
    clears_low = '{default: 0};
    clears_high = '{default: 0};
    stop_events();
    wait (i_start);
    repeat (3) @(posedge i_clk);
    @(negedge i_clk);
    rst_n = 1'b1;

    for (int w = 0; w < WORDS; w++) step(w, -1);
    check_carry_edges();
    check_wide_random(150000);
    check_saturation();

    // The run must have reached what it is for
    for (int c = 0; c < WIDE_COUNTS; c++) begin
      check(carries[c] > 10 && wraps[c] > 0 && clears_low[c] > 2 && clears_high[c] > 2, $sformatf(
            "count %0d: %0d carries, %0d wraps, %0d and %0d clears through _LO and _HI",
            c,
            carries[c],
            wraps[c],
            clears_low[c],
            clears_high[c]
            ));
    end
    check(clear_with_event > 5 && high_reads > 100 && saturated_reads > 20, $sformatf(
          "%0d clears with an event, %0d nonzero high halves, %0d saturated reads",
          clear_with_event,
          high_reads,
          saturated_reads
          ));
    $display("events: %0d carries and %0d wraps of LOOKUP_CNT, %0d clears with an event",
             carries[0], wraps[0], clear_with_event);
    o_done = 1'b1;
  end

endmodule
