// Unit testbench of the shared pieces, +TEST=ecc, ram, fifo, delay or all

module cla_common_tb;

  localparam int REF_W = 512;
  localparam int SEG_W = 64;

  logic clk;
  string test_name;
  int unsigned checks;
  int unsigned errors;
  mailbox #(int) done_box;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic logic [REF_W-1:0] random_bits(input int width);
    logic [REF_W-1:0] value;
    for (int b = 0; b < REF_W; b += 32) value[b+:32] = $urandom;
    for (int b = width; b < REF_W; b++) value[b] = 1'b0;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // ECC reference, written from the description of the code in the
  // documentation and sharing nothing with the RTL package
  // ---------------------------------------------------------------------------
  int ref_pos[SEG_W];

  function automatic void fill_positions();
    int candidate;
    candidate = 3;
    for (int i = 0; i < SEG_W; i++) begin
      while ((candidate & (candidate - 1)) == 0) candidate++;
      ref_pos[i] = candidate;
      candidate++;
    end
  endfunction

  function automatic int ref_segments(input int data_w);
    return (data_w + SEG_W - 1) / SEG_W;
  endfunction

  function automatic int ref_seg_bits(input int data_w, input int seg);
    return seg == ref_segments(data_w) - 1 ? data_w - SEG_W * seg : SEG_W;
  endfunction

  function automatic int ref_hamming_bits(input int k);
    int r;
    r = 0;
    while ((1 << r) < k + r + 1) r++;
    return r;
  endfunction

  function automatic int ref_check_bits(input int data_w);
    int total;
    total = 0;
    for (int s = 0; s < ref_segments(data_w); s++) begin
      total += ref_hamming_bits(ref_seg_bits(data_w, s)) + 1;
    end
    return total;
  endfunction

  // Check field of a data word
  function automatic logic [REF_W-1:0] ref_encode(input logic [REF_W-1:0] data, input int data_w);
    logic [REF_W-1:0] field;
    int off;
    field = '0;
    off   = 0;
    for (int s = 0; s < ref_segments(data_w); s++) begin
      int k;
      int r;
      logic [7:0] hamming;
      logic parity;
      k = ref_seg_bits(data_w, s);
      r = ref_hamming_bits(k);
      hamming = '0;
      parity = 1'b0;
      for (int i = 0; i < k; i++) begin
        if (data[SEG_W*s+i]) begin
          hamming ^= 8'(ref_pos[i]);
          parity = ~parity;
        end
      end
      for (int j = 0; j < r; j++) begin
        field[off+j] = hamming[j];
        parity ^= hamming[j];
      end
      field[off+r] = parity;
      off += r + 1;
    end
    return field;
  endfunction

  // Syndrome of a stored word, laid out like the check field
  function automatic logic [REF_W-1:0] ref_syndrome(input logic [REF_W-1:0] word, input int data_w);
    logic [REF_W-1:0] fresh;
    logic [REF_W-1:0] stored;
    logic [REF_W-1:0] syndrome;
    int off;
    fresh = ref_encode(word & ((REF_W'(1) << data_w) - 1), data_w);
    stored = word >> data_w;
    syndrome = '0;
    off = 0;
    for (int s = 0; s < ref_segments(data_w); s++) begin
      int   k;
      int   r;
      logic parity;
      k = ref_seg_bits(data_w, s);
      r = ref_hamming_bits(k);
      for (int j = 0; j < r; j++) syndrome[off+j] = fresh[off+j] ^ stored[off+j];
      parity = 1'b0;
      for (int i = 0; i < k; i++) parity ^= word[SEG_W*s+i];
      for (int c = 0; c <= r; c++) parity ^= stored[off+c];
      syndrome[off+r] = parity;
      off += r + 1;
    end
    return syndrome;
  endfunction

  // Decoder following the table of results in the documentation
  function automatic void ref_decode(input logic [REF_W-1:0] word, input int data_w,
                                     output logic [REF_W-1:0] data, output bit corrected,
                                     output bit uncorrectable);
    logic [REF_W-1:0] syndrome;
    int off;
    syndrome = ref_syndrome(word, data_w);
    data = word & ((REF_W'(1) << data_w) - 1);
    corrected = 1'b0;
    uncorrectable = 1'b0;
    off = 0;
    for (int s = 0; s < ref_segments(data_w); s++) begin
      int k;
      int r;
      int value;
      bit parity;
      bit named;
      k = ref_seg_bits(data_w, s);
      r = ref_hamming_bits(k);
      value = 0;
      for (int j = 0; j < r; j++) value |= int'(syndrome[off+j]) << j;
      parity = syndrome[off+r];
      if (parity) begin
        named = (value & (value - 1)) == 0;
        for (int i = 0; i < k; i++) begin
          if (ref_pos[i] == value) begin
            data[SEG_W*s+i] = ~data[SEG_W*s+i];
            named = 1'b1;
          end
        end
        if (named) corrected = 1'b1;
        else uncorrectable = 1'b1;
      end else if (value != 0) begin
        uncorrectable = 1'b1;
      end
      off += r + 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ECC: encoder, syndrome and correction at several widths
  // ---------------------------------------------------------------------------
  localparam int ECC_CASES = 6;
  localparam int ECC_WIDTHS[ECC_CASES] = '{1, 37, 64, 65, 123, 411};
  localparam int ECC_WORDS = 24;
  localparam int ECC_DOUBLES = 96;
  localparam int ECC_TRIPLES = 24;

  bit started;
  bit run_ecc;
  bit run_ram;
  bit run_fifo;
  bit run_delay;

  for (genvar w = 0; w < ECC_CASES; w++) begin : g_ecc
    localparam int D = ECC_WIDTHS[w];
    localparam int CHECK_W = ref_check_bits(D);
    localparam int WORD_W = D + CHECK_W;

    logic [      D-1:0] data;
    logic [ WORD_W-1:0] word;
    logic [ WORD_W-1:0] stored;
    logic [CHECK_W-1:0] syndrome;
    logic [      D-1:0] fixed;
    logic               corrected;
    logic               uncorrectable;

    cla_ecc_enc #(
        .DATA_W(D)
    ) u_enc (
        .i_data(data),
        .o_word(word)
    );

    cla_ecc_syn #(
        .DATA_W(D)
    ) u_syn (
        .i_word    (stored),
        .o_syndrome(syndrome)
    );

    cla_ecc_fix #(
        .DATA_W(D)
    ) u_fix (
        .i_word         (stored),
        .i_syndrome     (syndrome),
        .o_data         (fixed),
        .o_corrected    (corrected),
        .o_uncorrectable(uncorrectable)
    );

    // One stored word through the syndrome and correction, against the
    // reference decoder and, for at most one flip per segment, against the
    // original data
    task automatic try_word(input logic [REF_W-1:0] good, input logic [REF_W-1:0] flips,
                            input string what, input bit codeword = 1'b1);
      logic [REF_W-1:0] ref_data;
      bit ref_corrected;
      bit ref_uncorrectable;
      int seg_flips[8];
      bit any_single;
      bit any_double;
      bit all_fixable;

      stored = WORD_W'(good ^ flips);
      #1;
      ref_decode(REF_W'(stored), D, ref_data, ref_corrected, ref_uncorrectable);
      check(REF_W'(syndrome) == ref_syndrome(REF_W'(stored), D), $sformatf(
            "D=%0d %s: syndrome %h, expected %h",
            D,
            what,
            syndrome,
            CHECK_W'(ref_syndrome(
                REF_W'(stored), D
            ))
            ));
      check(
          REF_W'(fixed) == ref_data && corrected == ref_corrected &&
                uncorrectable == ref_uncorrectable,
          $sformatf(
          "D=%0d %s: data %h c%0d u%0d, expected %h c%0d u%0d",
          D,
          what,
          fixed,
          corrected,
          uncorrectable,
          D'(ref_data),
          ref_corrected,
          ref_uncorrectable
          ));

      // Flips per segment: data bits by position, check bits by field offset
      foreach (seg_flips[s]) seg_flips[s] = 0;
      for (int b = 0; b < WORD_W; b++) begin
        if (flips[b]) begin
          if (b < D) begin
            seg_flips[b/SEG_W]++;
          end else begin
            int off;
            off = 0;
            for (int s = 0; s < ref_segments(D); s++) begin
              int width;
              width = ref_hamming_bits(ref_seg_bits(D, s)) + 1;
              if (b - D >= off && b - D < off + width) seg_flips[s]++;
              off += width;
            end
          end
        end
      end
      any_single  = 1'b0;
      any_double  = 1'b0;
      all_fixable = 1'b1;
      foreach (seg_flips[s]) begin
        if (seg_flips[s] == 1) any_single = 1'b1;
        if (seg_flips[s] == 2) any_double = 1'b1;
        if (seg_flips[s] > 1) all_fixable = 1'b0;
      end
      if (codeword && all_fixable) begin
        check(
            fixed == D'(good) && corrected == any_single && !uncorrectable, $sformatf(
            "D=%0d %s: not corrected (data %h c%0d u%0d)", D, what, fixed, corrected, uncorrectable
            ));
      end
      if (codeword && any_double) begin
        check(uncorrectable == 1'b1, $sformatf("D=%0d %s: double error missed", D, what));
      end
    endtask

    // Random flips of distinct bits, all in one segment when one_segment is set
    function automatic logic [REF_W-1:0] random_flips(input int count, input bit one_segment);
      logic [REF_W-1:0] flips;
      int seg;
      int lo;
      int width;
      int check_lo;
      int picked;
      flips = '0;
      seg = $urandom_range(ref_segments(D) - 1);
      lo = SEG_W * seg;
      width = ref_seg_bits(D, seg);
      check_lo = D;
      for (int s = 0; s < seg; s++) check_lo += ref_hamming_bits(ref_seg_bits(D, s)) + 1;
      picked = 0;
      while (picked < count) begin
        int b;
        if (!one_segment) begin
          b = $urandom_range(WORD_W - 1);
        end else begin
          b = $urandom_range(width + ref_hamming_bits(width));
          b = b < width ? lo + b : check_lo + b - width;
        end
        if (!flips[b]) begin
          flips[b] = 1'b1;
          picked++;
        end
      end
      return flips;
    endfunction

    initial begin
      logic [REF_W-1:0] value;
      logic [REF_W-1:0] good;
      logic [REF_W-1:0] expected_check;
      int id;
      id = w;
      data = '0;
      stored = '0;
      wait (started);
      if (run_ecc) begin
        check(WORD_W == cla_ecc_pkg::ecc_word_w(D), $sformatf(
              "D=%0d: word width %0d, expected %0d", D, cla_ecc_pkg::ecc_word_w(D), WORD_W));
        for (int n = 0; n < ECC_WORDS; n++) begin
          case (n)
            0: value = '0;
            1: value = '1;
            default: value = random_bits(D);
          endcase
          value = value & ((REF_W'(1) << D) - 1);
          data  = D'(value);
          #1;
          good = REF_W'(word);
          expected_check = ref_encode(value, D);
          check(good == (value | (expected_check << D)), $sformatf(
                "D=%0d: data %h encoded %h, expected check %h",
                D,
                data,
                word,
                CHECK_W'(expected_check)
                ));

          try_word(good, '0, "clean");
          for (int b = 0; b < WORD_W; b++) begin
            try_word(good, REF_W'(1) << b, $sformatf("flip %0d", b));
          end
          for (int t = 0; t < ECC_DOUBLES; t++) begin
            try_word(good, random_flips(2, t % 2 == 0), "double");
          end
          for (int t = 0; t < ECC_TRIPLES; t++) begin
            try_word(good, random_flips(3, 1'b1), "triple");
          end
        end

        // Every stored word where that is small
        if (WORD_W <= 12) begin
          for (int v = 0; v < (1 << WORD_W); v++) begin
            try_word(REF_W'(v), '0, $sformatf("word %0h", v), 1'b0);
          end
        end
      end
      done_box.put(id);
    end
  end

  // ---------------------------------------------------------------------------
  // RAM wrappers against a behavioral array
  // ---------------------------------------------------------------------------
  localparam int SP_CASES = 8;
  localparam int SP_WIDTHS[SP_CASES] = '{16, 39, 137, 250, 466, 200, 30, 139};
  localparam int SP_DEPTHS[SP_CASES] = '{32, 2048, 436, 1536, 436, 40, 32, 32};
  localparam bit SP_SPLIT[SP_CASES] = '{0, 0, 0, 0, 0, 0, 1, 1};
  localparam int DP_CASES = 5;
  localparam int DP_WIDTHS[DP_CASES] = '{16, 200, 46, 64, 72};
  localparam int DP_DEPTHS[DP_CASES] = '{32, 128, 96, 300, 100};
  localparam int RAM_CYCLES = 4000;

  // Arrays of up to 4,096 bits are flops, which land a write one cycle late
  // and show it on the read data of the word last read
  localparam int FLOP_BITS_MAX = 4096;

  for (genvar n = 0; n < SP_CASES; n++) begin : g_sp
    localparam int W = SP_WIDTHS[n];
    localparam int D = SP_DEPTHS[n];
    localparam int AW = D > 1 ? $clog2(D) : 1;
    localparam bit FLOPS = W * D <= FLOP_BITS_MAX;

    logic          cs;
    logic          we;
    logic [AW-1:0] addr;
    logic [AW-1:0] waddr;
    logic [ W-1:0] wdata;
    logic [ W-1:0] rdata;

    cla_ram_sp #(
        .WIDTH     (W),
        .DEPTH     (D),
        .WRITE_ADDR(SP_SPLIT[n])
    ) u_ram (
        .i_clk  (clk),
        .i_cs   (cs),
        .i_we   (we),
        .i_addr (addr),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    initial begin
      logic [W-1:0] model[D];
      bit known[D];
      logic [W-1:0] landed[D];
      bit landed_known[D];
      logic [W-1:0] expected;
      bit expected_known;
      int read_addr;
      int write_cycle[$];
      int write_addr[$];
      logic [W-1:0] write_data[$];
      int id;
      int hot;
      id = 100 + n;
      cs = 1'b0;
      we = 1'b0;
      addr = '0;
      waddr = '0;
      wdata = '0;
      expected = '0;
      expected_known = 1'b0;
      read_addr = -1;
      foreach (known[a]) known[a] = 1'b0;
      foreach (landed_known[a]) landed_known[a] = 1'b0;
      wait (started);
      if (run_ram) begin
        // Fill half the words, then mix reads, writes and idle cycles
        for (int cycle = 0; cycle < D / 2 + RAM_CYCLES; cycle++) begin
          int op;
          int target;
          @(negedge clk);
          while (write_cycle.size() > 0 && write_cycle[0] <= cycle - 2) begin
            void'(write_cycle.pop_front());
            landed[write_addr[0]] = write_data[0];
            landed_known[write_addr[0]] = 1'b1;
            void'(write_addr.pop_front());
            void'(write_data.pop_front());
          end
          if (FLOPS && read_addr >= 0) begin
            expected = landed[read_addr];
            expected_known = landed_known[read_addr];
          end
          if (expected_known) begin
            check(rdata === expected, $sformatf(
                  "sp %0dx%0d cycle %0d: read %h, expected %h", W, D, cycle, rdata, expected));
          end
          op  = cycle < D / 2 ? 0 : $urandom_range(99);
          hot = $urandom_range(7);
          cs  = op < 85;
          we  = op < 35;
          if (cycle < D / 2) target = 2 * cycle;
          else if ($urandom_range(3) == 0) target = hot;
          else target = $urandom_range(D - 1);
          // The write address port is noise unless the RAM takes it
          addr  = AW'(target);
          waddr = SP_SPLIT[n] ? AW'(target) : AW'($urandom_range(D - 1));
          wdata = W'(random_bits(W));
          if (cs && we) begin
            model[target] = wdata;
            known[target] = 1'b1;
            write_cycle.push_back(cycle);
            write_addr.push_back(target);
            write_data.push_back(wdata);
          end else if (cs) begin
            expected = model[target];
            expected_known = known[target];
            read_addr = target;
          end
        end
        @(negedge clk);
        cs = 1'b0;
      end
      done_box.put(id);
    end
  end

  for (genvar n = 0; n < DP_CASES; n++) begin : g_dp
    localparam int W = DP_WIDTHS[n];
    localparam int D = DP_DEPTHS[n];
    localparam int AW = D > 1 ? $clog2(D) : 1;

    logic          we;
    logic [AW-1:0] waddr;
    logic [ W-1:0] wdata;
    logic          re;
    logic [AW-1:0] raddr;
    logic [ W-1:0] rdata;

    cla_ram_1r1w #(
        .WIDTH(W),
        .DEPTH(D)
    ) u_ram (
        .i_clk  (clk),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata)
    );

    initial begin
      logic [W-1:0] model[D];
      bit known[D];
      logic [W-1:0] expected;
      bit expected_known;
      int id;
      int same;
      id = 200 + n;
      we = 1'b0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      expected = '0;
      expected_known = 1'b0;
      same = 0;
      foreach (known[a]) known[a] = 1'b0;
      wait (started);
      if (run_ram) begin
        for (int cycle = 0; cycle < D + RAM_CYCLES; cycle++) begin
          @(negedge clk);
          if (expected_known) begin
            check(rdata === expected, $sformatf(
                  "1r1w %0dx%0d cycle %0d: read %h, expected %h", W, D, cycle, rdata, expected));
          end
          we = cycle < D || $urandom_range(99) < 50;
          re = cycle >= D / 2 && $urandom_range(99) < 60;
          waddr = cycle < D ? AW'(cycle) : AW'($urandom_range(D - 1));
          raddr = $urandom_range(4) == 0 ? waddr : AW'($urandom_range(D - 1));
          wdata = W'(random_bits(W));
          // A read of the word written in the same cycle returns the old word
          if (re) begin
            expected = model[raddr];
            expected_known = known[raddr];
            if (we && raddr == waddr && known[raddr]) same++;
          end
          if (we) begin
            model[waddr] = wdata;
            known[waddr] = 1'b1;
          end
        end
        @(negedge clk);
        we = 1'b0;
        re = 1'b0;
        check(same > 0, $sformatf("1r1w %0dx%0d: no same-address read and write", W, D));
      end
      done_box.put(id);
    end
  end

  // ---------------------------------------------------------------------------
  // FIFO against a queue
  // ---------------------------------------------------------------------------
  localparam int FIFO_CASES = 5;
  localparam int FIFO_WIDTHS[FIFO_CASES] = '{8, 8, 12, 16, 200};
  localparam int FIFO_DEPTHS[FIFO_CASES] = '{1, 2, 5, 16, 128};

  for (genvar n = 0; n < FIFO_CASES; n++) begin : g_fifo
    localparam int W = FIFO_WIDTHS[n];
    localparam int D = FIFO_DEPTHS[n];
    localparam int COUNT_W = $clog2(D + 1);

    typedef struct {
      logic [W-1:0] data;
      int unsigned  cycle;
    } entry_t;

    logic               rst_n;
    logic               in_valid;
    logic               in_ready;
    logic [      W-1:0] in_data;
    logic               out_valid;
    logic               out_ready;
    logic [      W-1:0] out_data;
    logic [COUNT_W-1:0] count;

    cla_fifo #(
        .WIDTH(W),
        .DEPTH(D)
    ) u_fifo (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_in_valid (in_valid),
        .o_in_ready (in_ready),
        .i_in_data  (in_data),
        .o_out_valid(out_valid),
        .i_out_ready(out_ready),
        .o_out_data (out_data),
        .o_count    (count)
    );

    entry_t model[$];
    int unsigned now;
    int push_percent;
    int pop_percent;
    bit steady;
    int steady_pops;
    bit last_push;

    // One cycle: check the outputs against the model, drive new inputs and
    // take the handshakes of the coming edge into the model
    task automatic step(input string phase);
      bit push;
      bit pop;
      @(negedge clk);
      now++;
      check(32'(count) == model.size(), $sformatf(
            "fifo %0dx%0d %s: count %0d, expected %0d", W, D, phase, count, model.size()));
      check(in_ready == (model.size() < D), $sformatf(
            "fifo %0dx%0d %s: ready %0b with %0d words", W, D, phase, in_ready, model.size()));
      if (model.size() != 0 && model[0].cycle + 2 <= now) begin
        check(out_valid == 1'b1, $sformatf(
              "fifo %0dx%0d %s: word pushed %0d cycles ago not shown",
              W,
              D,
              phase,
              now - model[0].cycle
              ));
      end
      check(out_valid == 1'b0 || model.size() != 0, $sformatf(
            "fifo %0dx%0d %s: valid while empty", W, D, phase));
      if (out_valid && model.size() != 0) begin
        check(out_data === model[0].data, $sformatf(
              "fifo %0dx%0d %s: out %h, expected %h", W, D, phase, out_data, model[0].data));
      end

      // Inputs, holding a word until it is taken
      if (!in_valid || last_push) begin
        in_valid = $urandom_range(99) < push_percent;
        in_data  = W'(random_bits(W));
      end
      out_ready = $urandom_range(99) < pop_percent;

      // Handshakes of the coming edge
      push = in_valid && in_ready;
      pop = out_valid && out_ready;
      if (steady && out_ready) begin
        check(pop, $sformatf("fifo %0dx%0d %s: bubble at full rate", W, D, phase));
        steady_pops++;
      end
      if (steady && in_valid) begin
        check(push, $sformatf("fifo %0dx%0d %s: input stall at full rate", W, D, phase));
      end
      if (pop) void'(model.pop_front());
      if (push) model.push_back('{data: in_data, cycle: now});
      last_push = push;
    endtask

    task automatic phase_run(input string phase, input int cycles, input int push_p,
                             input int pop_p);
      push_percent = push_p;
      pop_percent  = pop_p;
      repeat (cycles) step(phase);
    endtask

    initial begin
      int id;
      id = 300 + n;
      now = 0;
      steady = 1'b0;
      steady_pops = 0;
      last_push = 1'b0;
      rst_n = 1'b0;
      in_valid = 1'b0;
      in_data = '0;
      out_ready = 1'b0;
      wait (started);
      if (run_fifo) begin
        repeat (3) @(negedge clk);
        check(!in_ready && !out_valid, $sformatf("fifo %0dx%0d: ready or valid in reset", W, D));
        rst_n = 1'b1;
        // o_in_ready rises one cycle after reset
        @(negedge clk);

        phase_run("random", 1500, 60, 60);
        phase_run("fill", 300, 90, 20);
        phase_run("drain", 300, 20, 90);

        // Full rate from a partly filled FIFO: no bubble and no stall. A
        // one-word FIFO is full with one word and its ready is registered, so
        // it cannot take a push and a pop in the same cycle.
        if (D > 1) begin
          push_percent = 100;
          pop_percent  = 0;
          while (model.size() < D / 2) step("prime");
          steady = 1'b1;
          phase_run("full rate", 1000, 100, 100);
          steady = 1'b0;
          check(steady_pops >= 999, $sformatf(
                "fifo %0dx%0d: %0d pops at full rate", W, D, steady_pops));
        end

        phase_run("burst", 1500, 50, 95);

        // Reset with words inside, then traffic from the first cycle after it
        phase_run("before reset", 200, 90, 40);
        rst_n = 1'b0;
        @(negedge clk);
        @(negedge clk);
        check(!in_ready && !out_valid && count == '0, $sformatf(
              "fifo %0dx%0d: not empty in reset", W, D));
        model.delete();
        last_push = 1'b0;
        in_valid = 1'b1;
        rst_n = 1'b1;
        phase_run("after reset", 1500, 70, 70);
        check(now > 0, "fifo: no cycles ran");
      end
      done_box.put(id);
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line against a history
  // ---------------------------------------------------------------------------
  localparam int DELAY_CASES = 3;
  localparam int DELAY_DEPTHS[DELAY_CASES] = '{0, 1, 7};
  localparam int DELAY_W = 20;

  for (genvar n = 0; n < DELAY_CASES; n++) begin : g_delay
    localparam int D = DELAY_DEPTHS[n];

    logic [DELAY_W-1:0] data;
    logic [DELAY_W-1:0] taps [D+1];

    cla_delay #(
        .WIDTH(DELAY_W),
        .DEPTH(D)
    ) u_delay (
        .i_clk (clk),
        .i_data(data),
        .o_taps(taps)
    );

    initial begin
      logic [DELAY_W-1:0] history[$];
      int id;
      id   = 400 + n;
      data = '0;
      wait (started);
      if (run_delay) begin
        for (int cycle = 0; cycle < 2000; cycle++) begin
          @(negedge clk);
          data = DELAY_W'($urandom);
          history.push_front(data);
          if (history.size() > D + 1) void'(history.pop_back());
          #1;
          for (int d = 0; d <= D; d++) begin
            if (d < history.size()) begin
              check(taps[d] === history[d], $sformatf(
                    "delay %0d cycle %0d tap %0d: %h, expected %h", D, cycle, d, taps[d], history[d]
                    ));
            end
          end
        end
      end
      done_box.put(id);
    end
  end

  // ---------------------------------------------------------------------------
  // Test selection and verdict
  // ---------------------------------------------------------------------------
  initial begin
    string name;
    int finished;
    int id;
    checks   = 0;
    errors   = 0;
    done_box = new();
    fill_positions();
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    // Test lists may name the tests common_<name>
    if (name.len() > 7 && name.substr(0, 6) == "common_") name = name.substr(7, name.len() - 1);
    run_ecc   = name == "all" || name == "ecc";
    run_ram   = name == "all" || name == "ram";
    run_fifo  = name == "all" || name == "fifo";
    run_delay = name == "all" || name == "delay";
    if (!(run_ecc || run_ram || run_fifo || run_delay)) begin
      $fatal(1, "cla_common_tb: unknown test %s", name);
    end
    test_name = name;
    started   = 1'b1;

    finished  = 0;
    while (finished < ECC_CASES + SP_CASES + DP_CASES + FIFO_CASES + DELAY_CASES) begin
      done_box.get(id);
      finished++;
    end

    if (errors != 0 || checks == 0) begin
      $fatal(1, "FAIL cla_common_tb %s: %0d of %0d checks failed", test_name, errors, checks);
    end
    $display("PASS cla_common_tb %s: %0d checks", test_name, checks);
    $finish;
  end

endmodule
