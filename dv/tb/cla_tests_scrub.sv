// Scrub tests that stop the scrubber before its pass ends, included by cla_tb

// ---------------------------------------------------------------------------
// ecc_scrub_part: the first part of a pass with keys in 119 of 120 cycles
// ---------------------------------------------------------------------------
// Set-up, key pattern and broken counter pair are those of ecc_scrub_pass,
// but we stop the scrubber once both copies of the pair are corrected. The
// counter walk takes copy A of every pair before copy B, so this covers the
// whole of copy A and takes about half the cycles of a pass. Every counter
// word waits for one free cycle in 120, and a corrected one for a second
// one for its write-back, so each copy has a bound of its own.
function automatic int scrub_part_pair();
  return COUNTER_COUNT > 'h600 ? 'h600 : COUNTER_COUNT / 2;
endfunction

// Cycles within which the counter walk scrubs its first words, at one free
// cycle in 120, with the offer slack of the whole-pass bound
function automatic longint scrub_part_bound(longint words);
  return 120 * (words + 4) + 8 * words + 20000;
endfunction

task automatic test_ecc_scrub_part();
  tb_rule none[$];
  int pair;
  longint bound[2];
  longint seen[2];
  longint start;
  longint stalls_start;
  longint keys_start;
  bit [31:0] passes;
  bit [31:0] position;
  ecc_loc_t loc[2];

  start_up();
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  pair = scrub_part_pair();
  set_default_action(ECC_MISS_ACTION);
  submit_text("ACT_WR index=0x41 rec=0x00ecc000c0de0041");
  submit_text("COMMIT");
  ring_wait_idle();
  ecc_submit($sformatf("CTR_RD ctr=0x%0h clear=1", pair), 1);
  ecc_clear_counts();
  for (int c = 0; c < 2; c++) begin
    loc[c]  = ecc_loc(TBL_COUNTER, -1, c, -1, pair, ecc_syndrome(88, 1));
    seen[c] = -1;
  end
  bound[0] = scrub_part_bound(pair + 1);
  bound[1] = scrub_part_bound(COUNTER_COUNT + pair + 1);

  // Keys that miss every tree
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_PATTERN;
  u_parser.pattern_on = 119;
  u_parser.pattern_period = 120;
  ecc_feeding = 1'b1;
  fork
    ecc_feed(none);
  join_none
  repeat (1000) @(posedge clk);
  stalls_start = u_parser.stall_cycles;
  keys_start   = u_parser.sent;

  // Scrub until both copies are reported or copy B's bound has passed
  csr_write(CSR_SCRUB_PASS, 0);
  csr_write(CSR_SCRUB_CTRL, 32'h1);
  start = tb_env::cycle;
  while (seen[1] < 0 && tb_env::cycle - start <= bound[1]) begin
    repeat (256) @(posedge clk);
    ecc_log_pull();
    for (int c = 0; c < 2; c++)
    if (seen[c] < 0 && ecc_log_count(LOGC_SCRUB_CORR, loc[c]) > 0) seen[c] = tb_env::cycle - start;
  end
  csr_write(CSR_SCRUB_CTRL, 0);
  csr_read(CSR_SCRUB_POS, position);
  csr_read(CSR_SCRUB_PASS, passes);
  $display("ecc_scrub_part: stopped after %0d cycles at SCRUB_POS %h, %0d passes",
           tb_env::cycle - start, position, passes);
  $display("ecc_scrub_part: %0d keys while scrubbing", u_parser.sent - keys_start);
  $display("MEASURE scrub_part_copy_a %0d", seen[0]);
  $display("MEASURE scrub_part_copy_b %0d", seen[1]);
  $display("MEASURE scrub_part_stalls %0d", u_parser.stall_cycles - stalls_start);
  for (int c = 0; c < 2; c++)
    check(seen[c] >= 0 && seen[c] <= bound[c], $sformatf(
          "ecc_scrub_part: SCRUB_CORR of counter 0x%0h copy %0d after %0d cycles, bound %0d",
          pair,
          c,
          seen[c],
          bound[c]
          ));
  check(seen[0] < seen[1] || seen[1] < 0, $sformatf(
        "ecc_scrub_part: copy B reported at %0d cycles, before copy A at %0d", seen[1], seen[0]));

  ecc_feeding = 1'b0;
  u_parser.flush();
  wait_drain();
  ecc_log_pull();

  // Exactly the two corrections, and the pair reads clean
  for (int c = 0; c < 2; c++)
    check(ecc_log_count(LOGC_SCRUB_CORR, loc[c]) == 1, $sformatf(
          "ecc_scrub_part: %0d SCRUB_CORR entries for counter 0x%0h copy %0d",
          ecc_log_count(
              LOGC_SCRUB_CORR, loc[c]
          ),
          pair,
          c
          ));
  check(
      ecc_log.size() == 2 && !ecc_log_overflow, $sformatf(
      "ecc_scrub_part: %0d log entries (overflow %0d), expected 2", ecc_log.size(), ecc_log_overflow
      ));
  foreach (ecc_log[i]) $display("ecc_scrub_part: log %s", ecc_entry_text(ecc_log[i]));
  ecc_expect_tables(TBL_COUNTER, 2, 0, "ecc_scrub_part");
  model.counters.set_state(pair, 0, ECC_GOOD);
  model.counters.set_state(pair, 1, ECC_GOOD);
  ecc_expect_read(TBL_COUNTER, 0, 0, 0, pair, '0, 2'b00, "counter copy A after the scrub");
  ecc_expect_read(TBL_COUNTER, 0, 0, 1, pair, '0, 2'b00, "counter copy B after the scrub");
endtask

function automatic bit scrub_test_known(string name);
  return name == "ecc_scrub_part";
endfunction

initial begin
  wait (started);
  if (selected == "ecc_scrub_part") begin
    test_ecc_scrub_part();
    finish_test();
  end
end
