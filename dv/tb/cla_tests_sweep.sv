// Host write against one scrub, swept cycle by cycle, included by cla_tb

// ---------------------------------------------------------------------------
// scrub_window_sweep: a host write at every offset of one scrub's window
// ---------------------------------------------------------------------------
// We race a host write against the scrub of one word, for action records
// (ACT_WR) and for visibility words of generation N (RULE_WR with vis only),
// and move the write one cycle at a time from before the scrub is taken to
// after it returns. No key runs during a race, so the unit's memory is free
// in every cycle and the scrub reads and writes back as early as the unit
// allows, which is the narrowest window a scrub has. Two more action races
// hold the scrub behind keys, so that the host write meets it before and
// after its read.
//
// The walk is stopped (SCRUB_CTRL.ENABLE clear) just before each target. The
// target then gets a single-bit error through ECC_INJECT, its new content
// goes on the ring, and the scrubber is enabled a chosen number of cycles
// after the doorbell, or before it. cla_tb_watch sees on the access bus when
// the host write reaches the unit (its offer, or a cancel while the unit
// holds the scrub), when the scrub is taken and returns, and when the host
// write is taken and returns. The offset of a race is the first of these
// less the take. Each race aims at an offset not yet seen, until one host
// write has reached the unit before the take and every offset from SWS_HELD
// to SWS_AFTER past the scrub's return has been seen.
//
// A host write that reaches the unit before the scrub reads must cancel it
// or keep it back, and a later scrub finds the host's clean word. One that
// comes after the read waits for the write-back. Each race is checked on the
// bus, in the error log and by a readback, the ECC counts at the end, and
// then keys of generation N reach every raced word, checked against the
// model.
localparam int SWS_WORDS = 48;
localparam int SWS_FIRST = 4;
localparam int SWS_DP = 200;
localparam int SWS_ACTION = 8;
localparam int SWS_AFTER = 2;
// Offsets of host writes that reached the unit before the scrub was taken,
// which then waits for the write, count as one
localparam int SWS_BEFORE_TAKE = -1;
localparam int SWS_DITHER[7] = '{0, 1, -1, 2, -2, 3, -3};
// The take falls only on some cycles after the enable, which follow the
// scrubber's turn among the units. So a missed aim is tried again with the
// descriptor fetch up to two cycles slower (the host memory's read latency),
// which moves the host write against the take.
localparam int SWS_SLOWER = 3;
localparam int SWS_TRIALS = SWS_WORDS - SWS_FIRST - 2;
// While a target waits, offers are this far apart, so that the test can stop
// the scrubber after the word before it and before the target is offered
localparam int SWS_STOP_INTERVAL = 32;
localparam int SWS_RACE_LIMIT = 4000;
localparam int SWS_OFFSET_MAX = 12;
// A host write that is ready when a scrub would be sent keeps the scrub back.
// The earliest a host write met a held scrub was two cycles after the take
// for actions and three for visibility words, and we ask for every offset
// from three on.
localparam int SWS_HELD = 3;
localparam int SWS_MISS_DP = 60000;
localparam int SWS_SPACING = 64;
localparam int SWS_GAP_LIMIT = 40;

typedef struct {
  int  offset;
  bit  cancelled;
  bit  scrub_first;
  int  scrub_return;
} sws_race_t;

bit sws_vis;
int sws_unit;
int sws_table;
int sws_mark;

function automatic int sws_action(int word);
  return SWS_ACTION + word;
endfunction

function automatic int sws_miss_action();
  return SWS_ACTION + SWS_WORDS;
endfunction

function automatic bit [63:0] sws_record(int word, bit fresh);
  return {fresh ? 16'h5e00 : 16'h01d0, 16'(sws_action(word)), 32'hc0de_0000 | 32'(word)};
endfunction

function automatic string sws_line(int word, bit fresh);
  if (sws_vis)
    return $sformatf("RULE_WR tree=0 stage=0 bucket=%0d vis=0x%0h gen=0", word, fresh ? 1 : 0);
  return $sformatf("ACT_WR index=%0d rec=0x%016h", sws_action(word), sws_record(word, fresh));
endfunction

function automatic int sws_index(int word);
  return sws_vis ? word : sws_action(word);
endfunction

// Rule w sits alone in slot 0 of bucket w and leaf w. The tree cuts DP
// three times a node into four children, as in scrub_action_race.
function automatic int sws_levels();
  int levels;
  levels = 1;
  while (4 ** levels < SWS_WORDS) levels++;
  return levels;
endfunction

function automatic tb_rule sws_rule(int word);
  tb_rule rule;
  rule = new();
  rule.id = word + 1;
  rule.prio = 1;
  rule.act_index = sws_action(word);
  for (int f = 0; f < NUM_FIELDS; f++)
  if (field_name(f) == "DP") begin
    rule.op_a[f] = SWS_DP + word;
    rule.op_b[f] = SWS_DP + word;
  end
  return rule;
endfunction

task automatic sws_tree_shared();
  int levels;
  levels = sws_levels();
  for (int word = 0; word < SWS_WORDS; word++) begin
    submit_text($sformatf("RULE_WR tree=0 stage=0 bucket=%0d id=%0d prio=1 DP=%0d act=%0d", word,
                          word + 1, SWS_DP + word, sws_action(word)));
    submit_text($sformatf("LEAF_WR tree=0 index=%0d bucket=%0d mask=0x1", word, word));
  end
  for (int level = 0; level < levels; level++)
  for (int index = 0; index < 4 ** level; index++) begin
    int span;
    int first;
    span  = 4 ** (levels - level - 1);
    first = 4 * index * span;
    submit_text($sformatf("NODE_WR tree=0 level=%0d index=%0d cut=DP:%0d,DP:%0d,DP:%0d child=%s",
                          level, index, SWS_DP + first + span - 1, SWS_DP + first + 2 * span - 1,
                          SWS_DP + first + 3 * span - 1,
                          level == levels - 1 ? "L,L,E,L,E,E,E,L" : "I,I,E,I,E,E,E,I"));
  end
endtask

task automatic sws_tree_generation(int gen, bit visible);
  int levels;
  levels = sws_levels();
  for (int word = 0; word < SWS_WORDS; word++)
    submit_text($sformatf("RULE_WR tree=0 stage=0 bucket=%0d vis=0x%0h gen=%0d", word, visible, gen
                ));
  for (int level = 0; level < levels; level++)
  for (int index = 0; index < 4 ** level; index++)
    if (level == levels - 1)
      submit_text($sformatf("NODE_WR tree=0 level=%0d index=%0d lbase=%0d gen=%0d", level, index,
                            4 * index, gen));
    else
      submit_text($sformatf("NODE_WR tree=0 level=%0d index=%0d nbase=%0d:%0d gen=%0d", level,
                            index, level + 1, 4 * index, gen));
  submit_text($sformatf("ROOT_WR tree=0 root=0:0 gen=%0d", gen));
endtask

// First event of a kind for a word since the mark, -1 if none
function automatic int sws_find(watch_kind_e kind, int index, int from = -1);
  for (int i = from < 0 ? sws_mark : from; i < tb_watch::events.size(); i++)
    if (tb_watch::events[i].kind == kind && tb_watch::events[i].index == index) return i;
  return -1;
endfunction

task automatic sws_scrub_ctrl(int interval, bit enable);
  csr_write(CSR_SCRUB_CTRL, {16'(interval), 15'd0, enable});
endtask

// Runs the walk to the target, with the scrub of the word before it done and
// the target not yet offered. Not ready if the target was offered before the
// scrubber stopped, or if the walk did not come within the limit.
task automatic sws_walk_to(input int word, input longint limit, output bit ready);
  int index;
  longint start;
  index = sws_index(word);
  start = tb_env::cycle;
  if (sws_find(WATCH_SCRUB_TAKEN, index - 1, 0) < 0) begin
    sws_scrub_ctrl(0, 1'b1);
    while (sws_find(WATCH_SCRUB_TAKEN, index - 3, 0) < 0 && tb_env::cycle - start < limit)
      @(posedge clk);
    sws_scrub_ctrl(SWS_STOP_INTERVAL, 1'b1);
    while (sws_find(WATCH_SCRUB_TAKEN, index - 1, 0) < 0 && tb_env::cycle - start < limit)
      @(posedge clk);
    sws_scrub_ctrl(SWS_STOP_INTERVAL, 1'b0);
  end
  while (sws_find(WATCH_SCRUB_DONE, index - 1, 0) < 0 && tb_env::cycle - start < limit)
    @(posedge clk);
  repeat (2 * SWS_STOP_INTERVAL) @(posedge clk);
  check(tb_env::cycle - start < limit, $sformatf(
        "scrub_window_sweep: the walk did not reach word %0d of table %0d within %0d cycles",
        index, sws_table, limit));
  ready = tb_env::cycle - start < limit && sws_find(WATCH_SCRUB_TAKEN, index, 0) < 0;
endtask

// Wait for the host write of the word and a scrub that read it to return
function automatic bit sws_race_over(int index);
  int done;
  done = sws_find(WATCH_SCRUB_DONE, index);
  while (done >= 0) begin
    if (!tb_watch::events[done].cancelled) return sws_find(WATCH_HOST_DONE, index) >= 0;
    done = sws_find(WATCH_SCRUB_DONE, index, done + 1);
  end
  return 1'b0;
endfunction

// Judges the race on a word from the events since the mark: where the host
// write reached the unit, and what every scrub of the word did. No scrub may
// hold the unit while the host write is taken, one that read before the host
// write must have corrected the old word, and one after it must find the
// host's clean word. The offset is from the first take of a scrub.
function automatic sws_race_t sws_judge(int index, output longint reach_cycle,
                                        output longint take_cycle);
  sws_race_t race;
  int reach;
  int cancel;
  int offer;
  int taken;
  int host_taken;
  int last_done;
  race = '{offset: 0, cancelled: 1'b0, scrub_first: 1'b0, scrub_return: -1};
  reach_cycle = -1;
  take_cycle = -1;
  cancel = sws_find(WATCH_CANCEL, index);
  offer = sws_find(WATCH_HOST_OFFERED, index);
  taken = sws_find(WATCH_SCRUB_TAKEN, index);
  host_taken = sws_find(WATCH_HOST_TAKEN, index);
  reach = offer;
  if (cancel >= 0 && (reach < 0 || tb_watch::events[cancel].cycle < tb_watch::events[reach].cycle))
    reach = cancel;
  if (reach < 0 || taken < 0 || host_taken < 0 || sws_find(WATCH_HOST_DONE, index) < 0) begin
    check(1'b0, $sformatf(
          "scrub_window_sweep: word %0d of table %0d: events missing (reach %0d take %0d host %0d)",
          index, sws_table, reach, taken, host_taken));
    return race;
  end
  reach_cycle = tb_watch::events[reach].cycle;
  take_cycle = tb_watch::events[taken].cycle;
  race.offset = int'(reach_cycle - take_cycle);

  last_done = -1;
  for (int i = sws_mark; i < tb_watch::events.size(); i++) begin
    watch_event_t item;
    int done;
    item = tb_watch::events[i];
    if (item.kind != WATCH_SCRUB_TAKEN || item.index != index) continue;
    done = sws_find(WATCH_SCRUB_DONE, index, i + 1);
    if (done < 0) begin
      check(1'b0, $sformatf("scrub_window_sweep: scrub of word %0d taken at %0d never returned",
                            index, item.cycle));
      continue;
    end
    check(!(tb_watch::events[host_taken].cycle > item.cycle &&
            tb_watch::events[host_taken].cycle <= tb_watch::events[done].cycle), $sformatf(
          "scrub_window_sweep: host write of word %0d taken at %0d inside the scrub taken at %0d",
          index, tb_watch::events[host_taken].cycle, item.cycle));
    if (i == taken) begin
      race.cancelled = tb_watch::events[done].cancelled;
      race.scrub_return = int'(tb_watch::events[done].cycle - item.cycle);
    end
    if (tb_watch::events[done].cancelled) begin
      check(!tb_watch::events[done].corrected, $sformatf(
            "scrub_window_sweep: cancelled scrub of word %0d returned a correction", index));
      continue;
    end
    if (item.cycle < tb_watch::events[host_taken].cycle) begin
      race.scrub_first = 1'b1;
      check(tb_watch::events[done].corrected && !tb_watch::events[done].uncorrectable, $sformatf(
            "scrub_window_sweep: scrub of word %0d before the host write did not correct it",
            index));
    end else begin
      check(!tb_watch::events[done].corrected && !tb_watch::events[done].uncorrectable, $sformatf(
            "scrub_window_sweep: scrub of word %0d after the host write found an error", index));
    end
    last_done = done;
  end
  check(last_done >= 0, $sformatf("scrub_window_sweep: no scrub read word %0d", index));
  return race;
endfunction

// One race with the memory free: the doorbell, then the scrubber after delay
// cycles (before it for a negative delay)
task automatic sws_race(input int word, input int delay, input int slower, output sws_race_t race,
                        output longint latency, output longint enable_gap,
                        output longint enable_at);
  int index;
  longint start;
  longint doorbell;
  longint enabled;
  longint reach_cycle;
  longint take_cycle;
  int read_latency;
  index = sws_index(word);

  // The error, then the new content on the ring, fetched slower by the
  // given cycles
  ecc_submit(sws_line(word, 1'b0), 1);
  submit_text(sws_line(word, 1'b1));
  read_latency = u_mem.read_latency;
  u_mem.read_latency = read_latency + slower;
  sws_mark = tb_watch::events.size();
  if (delay < 0) begin
    enabled = tb_env::cycle;
    sws_scrub_ctrl(0, 1'b1);
    repeat (-delay) @(posedge clk);
  end
  doorbell = tb_env::cycle;
  ring_doorbell();
  if (delay >= 0) begin
    repeat (delay) @(posedge clk);
    enabled = tb_env::cycle;
    sws_scrub_ctrl(0, 1'b1);
  end

  // Stop the scrubber once the target is taken, so that the walk stays on
  // it. A cancelled scrub is offered again, so the scrubber runs once more,
  // with slow offers, until a scrub that reads the word is taken.
  start = tb_env::cycle;
  while (sws_find(WATCH_SCRUB_TAKEN, index) < 0 && tb_env::cycle - start < SWS_RACE_LIMIT)
    @(posedge clk);
  sws_scrub_ctrl(SWS_STOP_INTERVAL, 1'b0);
  while (!sws_race_over(index) && tb_env::cycle - start < SWS_RACE_LIMIT) begin
    int done;
    done = sws_find(WATCH_SCRUB_DONE, index);
    if (sws_find(WATCH_HOST_DONE, index) >= 0 && done >= 0 &&
        sws_find(WATCH_SCRUB_TAKEN, index, done) < 0 && tb_watch::events[done].cancelled) begin
      sws_scrub_ctrl(SWS_STOP_INTERVAL, 1'b1);
      while (sws_find(WATCH_SCRUB_TAKEN, index, done) < 0 && tb_env::cycle - start < SWS_RACE_LIMIT)
        @(posedge clk);
      sws_scrub_ctrl(SWS_STOP_INTERVAL, 1'b0);
    end
    @(posedge clk);
  end
  ring_wait_idle();
  u_mem.read_latency = read_latency;
  check(tb_env::cycle - start < SWS_RACE_LIMIT, $sformatf(
        "scrub_window_sweep: race on word %0d of table %0d not over after %0d cycles", index,
        sws_table, SWS_RACE_LIMIT));
  race = sws_judge(index, reach_cycle, take_cycle);
  latency = reach_cycle < 0 ? -1 : reach_cycle - doorbell;
  enable_gap = take_cycle < 0 ? -1 : take_cycle - enabled;
  enable_at = enabled - doorbell;
endtask

// Picks the delay for the next race from the last one. The offset is the
// latency of the host write less the cycles from the doorbell to the take,
// and the doorbell and the enable are CSR writes, each taking csr_cycles. So
// the enable can follow the doorbell by csr_cycles or more, or lead it by
// as much, and we take the nearer one when the aim falls in between.
function automatic int sws_next_delay(int target, longint latency, longint enable_gap,
                                      longint csr_cycles);
  longint enable_at;
  enable_at = latency - enable_gap - target;
  if (enable_at >= csr_cycles) return int'(enable_at - csr_cycles);
  if (enable_at <= -csr_cycles) return int'(enable_at + csr_cycles);
  return enable_at >= 0 ? 0 : -1;
endfunction

function automatic ecc_loc_t sws_loc(int word);
  return ecc_loc(sws_table, 0, 0, sws_vis ? 0 : -1, sws_index(word), ecc_syndrome(
                 sws_vis ? BUCKET_STAGES : 64, 1));
endfunction

// The scrub that read the old word reports it once, and no other does
task automatic sws_expect_report(int word, bit scrub_first);
  ecc_log_pull();
  check(ecc_log_count(LOGC_SCRUB_CORR, sws_loc(word)) == scrub_first, $sformatf(
        "scrub_window_sweep: %0d SCRUB_CORR entries of word %0d of table %0d, expected %0d",
        ecc_log_count(LOGC_SCRUB_CORR, sws_loc(word)), sws_index(word), sws_table, scrub_first));
endtask

task automatic sws_expect_words(bit used[SWS_WORDS]);
  for (int word = 0; word < SWS_WORDS; word++)
  if (used[word])
    ecc_expect_read(sws_table, 0, 1'b0, 0, sws_index(word), ecc_line_data(
                    sws_line(word, 1'b1), sws_table), 2'b00, $sformatf(
                    "scrub_window_sweep word %0d", sws_index(word)));
endtask

function automatic void sws_show(string name, sws_race_t seen[int], int boundary, int last,
                                 int races);
  $display("scrub_window_sweep: %s: %0d races, host first up to offset %0d, return at offset %0d",
           name, races, boundary, last);
  foreach (seen[offset])
    $display("scrub_window_sweep: %s %s: %s first%s", name, offset == SWS_BEFORE_TAKE ?
             "before the take" : $sformatf("offset %0d", offset), seen[offset].scrub_first ?
             "scrub" : "host", seen[offset].cancelled ? ", scrub cancelled" : "");
endfunction

// One change of order, the host first up to some offset and the scrub after
// it; returns that offset
function automatic int sws_boundary(string name, sws_race_t seen[int]);
  int boundary;
  bit order_ok;
  boundary = -1000;
  order_ok = 1'b1;
  foreach (seen[offset]) if (!seen[offset].scrub_first) boundary = offset;
  foreach (seen[offset]) if (seen[offset].scrub_first == (offset <= boundary)) order_ok = 1'b0;
  check(order_ok, $sformatf("scrub_window_sweep: %s offsets do not change order once", name));
  return boundary;
endfunction

// Keys that miss every rule, the first after a gap of the given cycles
task automatic sws_keys(int count, int gap = 0);
  for (int i = 0; i < count; i++) u_parser.push(ecc_key(SWS_MISS_DP, i == 0 ? gap : 0));
endtask

// Waits until fewer than SWS_SPACING keys are queued. The queue never runs
// dry, so that it makes no gap of its own.
task automatic sws_wait_low();
  while (u_parser.pending() >= SWS_SPACING) @(posedge clk);
endtask

// A one-cycle gap and enough keys behind it for the gap to pass the action
// memory and for what the unit does next to start
task automatic sws_gap();
  sws_keys(LATENCY + 2 * SWS_SPACING, 1);
  sws_wait_low();
endtask

// An action scrub that waits for its read behind keys on every cycle, with
// UPD_SHARE = 0 so that the memory is free only in the gaps we give. The
// host write reaches the unit with no gap since the take, so the scrub has
// not read and must be cancelled, or after one gap that has passed the
// memory long before, so the scrub has read and the write must wait for
// the write-back. Returns whether the scrub read first.
task automatic sws_keyed_race(input int word, input bit read_first, output bit scrub_first);
  int index;
  int gaps;
  longint start;
  longint reach_cycle;
  longint take_cycle;
  sws_race_t race;
  bit ready;
  index = sws_index(word);
  scrub_first = 1'b0;
  sws_walk_to(word, 4 * SWS_RACE_LIMIT, ready);
  if (!ready) begin
    check(1'b0, $sformatf("scrub_window_sweep: action %0d was offered before its keyed race",
                          index));
    return;
  end
  ecc_submit(sws_line(word, 1'b0), 1);
  sws_mark = tb_watch::events.size();

  // Keys first, then the scrub is taken and waits
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  sws_keys(2 * LATENCY + SWS_SPACING);
  sws_wait_low();
  start = tb_env::cycle;
  sws_scrub_ctrl(0, 1'b1);
  while (sws_find(WATCH_SCRUB_TAKEN, index) < 0 && tb_env::cycle - start < SWS_RACE_LIMIT) begin
    sws_keys(1);
    @(posedge clk);
  end
  sws_scrub_ctrl(SWS_STOP_INTERVAL, 1'b0);
  if (read_first) sws_gap();
  sws_keys(2 * LATENCY + SWS_SPACING);

  // The host write, then gaps until it and a scrub that read the word have
  // returned, with the scrubber on again for a cancelled scrub
  submit_text(sws_line(word, 1'b1));
  ring_doorbell();
  start = tb_env::cycle;
  while (sws_find(WATCH_CANCEL, index) < 0 && sws_find(WATCH_HOST_OFFERED, index) < 0 &&
         tb_env::cycle - start < SWS_RACE_LIMIT)
    @(posedge clk);
  repeat (8) @(posedge clk);
  if (read_first)
    check(sws_find(WATCH_SCRUB_DONE, index) < 0 && sws_find(WATCH_HOST_TAKEN, index) < 0,
          $sformatf("scrub_window_sweep: action %0d, %s before the write-back's free cycle",
                    index, sws_find(WATCH_SCRUB_DONE, index) >= 0 ? "the scrub returned" :
                    "the host write was taken"));
  else
    check(sws_find(WATCH_SCRUB_DONE, index) >= 0 &&
          tb_watch::events[sws_find(WATCH_SCRUB_DONE, index)].cancelled, $sformatf(
          "scrub_window_sweep: action %0d, the scrub waiting for its read was not dropped",
          index));
  gaps = 0;
  while (!sws_race_over(index) && gaps < SWS_GAP_LIMIT) begin
    int done;
    done = sws_find(WATCH_SCRUB_DONE, index);
    if (done >= 0 && tb_watch::events[done].cancelled && sws_find(WATCH_HOST_DONE, index) >= 0 &&
        sws_find(WATCH_SCRUB_TAKEN, index, done) < 0) begin
      start = tb_env::cycle;
      sws_scrub_ctrl(SWS_STOP_INTERVAL, 1'b1);
      while (sws_find(WATCH_SCRUB_TAKEN, index, done) < 0 && tb_env::cycle - start < SWS_RACE_LIMIT
             ) begin
        sws_keys(1);
        @(posedge clk);
      end
      sws_scrub_ctrl(SWS_STOP_INTERVAL, 1'b0);
    end
    sws_gap();
    gaps++;
  end
  check(sws_race_over(index), $sformatf(
        "scrub_window_sweep: keyed race on action %0d not over after %0d gaps", index, gaps));
  u_parser.flush();
  wait_drain();
  ring_wait_idle();

  race = sws_judge(index, reach_cycle, take_cycle);
  scrub_first = race.scrub_first;
  $display("scrub_window_sweep: keyed action %0d, host write at offset %0d from the take%s: scrub %s, %s first",
           index, race.offset, read_first ? " after a read gap" : "", race.cancelled ?
           "cancelled" : "not cancelled", race.scrub_first ? "scrub" : "host");
  check(race.cancelled == !read_first && race.scrub_first == read_first, $sformatf(
        "scrub_window_sweep: keyed action %0d %s the read: scrub %s, %s first", index,
        read_first ? "after" : "before", race.cancelled ? "cancelled" : "not cancelled",
        race.scrub_first ? "scrub" : "host"));
  sws_expect_report(word, race.scrub_first);
endtask

// Races one table kind until every offset of its window is seen
task automatic sws_kind(input bit vis, input longint walk_limit, ref bit used[SWS_WORDS],
                        ref int scrub_firsts);
  sws_race_t seen[int];
  int word;
  int target;
  int window;
  int delay;
  int trials;
  int boundary;
  longint latency;
  longint enable_gap;
  longint enable_at;
  longint csr_cycles;
  longint race_latency;
  longint race_gap;
  int aims[int];
  int key;
  int slower;
  string name;
  string line;
  sws_vis = vis;
  sws_unit = vis ? NUM_TREES : 2 * NUM_TREES;
  sws_table = vis ? TBL_VIS : TBL_ACTION;
  name = vis ? "visibility" : "action";
  tb_watch::watch(sws_unit, sws_table, 0, vis ? 0 : -1, sws_index(0), sws_index(SWS_WORDS - 1),
                  vis ? TBL_SLOT : TBL_ACTION, vis);

  // The return of a corrected scrub closes the window. Until one is seen
  // we aim at offsets up to SWS_OFFSET_MAX.
  window = SWS_OFFSET_MAX;
  latency = 30;
  enable_gap = 8;
  csr_cycles = 4;
  delay = 0;
  word = SWS_FIRST;
  trials = 0;
  while (trials < SWS_TRIALS && word < SWS_WORDS - 1) begin
    sws_race_t race;
    bit ready;
    sws_walk_to(word, trials == 0 ? walk_limit : 4 * SWS_RACE_LIMIT, ready);
    if (!ready) begin
      $display("scrub_window_sweep: %s word %0d was offered before the scrubber stopped", name,
               sws_index(word));
      word++;
      continue;
    end

    // The next offset not yet seen: one race with the host write at the unit
    // before the take, then every cycle from SWS_HELD to after the return,
    // the one aimed at least often first. Where an aim misses, the next one
    // at that offset moves by a cycle or more, because the take follows the
    // enable by a varying number of cycles.
    target = SWS_BEFORE_TAKE;
    if (!aims.exists(target)) aims[target] = 0;
    for (int offset = window + SWS_AFTER; offset >= SWS_HELD; offset--) begin
      if (!aims.exists(offset)) aims[offset] = 0;
      if (!seen.exists(offset) && (seen.exists(target) || aims[offset] <= aims[target]))
        target = offset;
    end
    if (!seen.exists(SWS_BEFORE_TAKE)) target = SWS_BEFORE_TAKE;
    if (!aims.exists(target)) aims[target] = 0;
    slower = aims[target] % SWS_SLOWER;
    if (trials > 0)
      delay = sws_next_delay(target == SWS_BEFORE_TAKE ? -3 : target, latency + slower,
                             enable_gap, csr_cycles) +
          SWS_DITHER[(aims[target] / SWS_SLOWER) % $size(SWS_DITHER)];
    aims[target]++;
    sws_race(word, delay, slower, race, race_latency, race_gap, enable_at);
    if (delay >= 0) csr_cycles = enable_at - delay;
    if (race_latency >= 0) latency = race_latency - slower;
    if (race.offset >= 0 && race_gap >= 0) enable_gap = race_gap;
    used[word] = 1'b1;
    trials++;
    if (race.scrub_first) scrub_firsts++;
    if (race.scrub_first && !race.cancelled && race.scrub_return > 0) window = race.scrub_return;
    line = $sformatf("scrub_window_sweep: %s word %0d delay %0d", name, sws_index(word), delay);
    line = {line, $sformatf(" (enable %0d, take %0d, host %0d cycles from the doorbell)", enable_at,
                            enable_at + race_gap, race_latency)};
    line = {line, $sformatf(": host write at offset %0d from the take, scrub %s, %s first",
                            race.offset, race.cancelled ? "cancelled" : $sformatf(
                            "returned after %0d", race.scrub_return),
                            race.scrub_first ? "scrub" : "host")};
    $display("%s", line);
    sws_expect_report(word, race.scrub_first);
    key = race.offset < 0 ? SWS_BEFORE_TAKE : race.offset;
    if (!seen.exists(key)) seen[key] = race;
    else check(seen[key].scrub_first == race.scrub_first, $sformatf(
          "scrub_window_sweep: %s offset %0d gave both orders", name, race.offset));
    word++;

    // Done when every offset of the window has been seen
    begin
      bit all;
      all = seen.exists(SWS_BEFORE_TAKE);
      for (int offset = SWS_HELD; offset <= window + SWS_AFTER; offset++)
      if (!seen.exists(offset)) all = 1'b0;
      if (all) break;
    end
  end

  boundary = sws_boundary(name, seen);
  check(seen.exists(SWS_BEFORE_TAKE), $sformatf(
        "scrub_window_sweep: %s: no host write reached the unit before the take in %0d races",
        name, trials));
  for (int offset = SWS_HELD; offset <= window + SWS_AFTER; offset++)
    check(seen.exists(offset), $sformatf(
          "scrub_window_sweep: %s offset %0d not reached in %0d races", name, offset, trials));
  sws_show(name, seen, boundary, window, trials);

  // Two more action races with the scrub held by keys: the host write before
  // its read, and after it
  if (!vis)
  for (int keyed = 0; keyed < 2 && word < SWS_WORDS; keyed++) begin
    bit keyed_first;
    sws_keyed_race(word, keyed[0], keyed_first);
    used[word] = 1'b1;
    if (keyed_first) scrub_firsts++;
    word++;
  end
  $display("MEASURE scrub_window_%s_races %0d", vis ? "vis" : "action", trials);
  $display("MEASURE scrub_window_%s_return_offset %0d", vis ? "vis" : "action", window);
  sws_expect_words(used);
endtask

task automatic test_scrub_window_sweep();
  tb_rule rules[$];
  bit action_used[SWS_WORDS];
  bit vis_used[SWS_WORDS];
  int action_firsts;
  int vis_firsts;
  longint walk_limit;
  int words;
  string kind;
  start_up();
  ecc_log.delete();
  ecc_log_overflow = 1'b0;
  if ($test$plusargs("SWEEP_TRACE")) tb_watch::trace = 1'b1;

  // Actions and the tree, generation 1 showing every rule and live,
  // generation 0 hiding them
  set_default_action(sws_miss_action());
  submit_text($sformatf("ACT_WR index=%0d rec=0x%016h", sws_miss_action(), sws_record(
                        SWS_WORDS, 1'b1)));
  sws_vis = 1'b0;
  for (int word = 0; word < SWS_WORDS; word++) submit_text(sws_line(word, 1'b0));
  sws_tree_shared();
  rules.delete();
  for (int word = 0; word < SWS_WORDS; word++) rules.push_back(sws_rule(word));
  model.set_rules(rules);
  sws_tree_generation(1, 1'b1);
  submit_text("COMMIT");
  sws_tree_generation(0, 1'b0);
  ring_wait_idle();
  ecc_clear_counts();

  // Actions first, near the start of their walk. The visibility words of
  // generation 0 follow every slot word of bucket unit 0, so the walk gets
  // a limit of twelve cycles a slot word.
  action_firsts = 0;
  vis_firsts = 0;
  if (!$value$plusargs("SWEEP_KIND=%s", kind)) kind = selected == "scrub_window_sweep_short" ?
      "action" : "both";
  if (kind != "vis") sws_kind(1'b0, 100000, action_used, action_firsts);
  walk_limit = 12 * longint'(BUCKETS) * BUCKET_STAGES + 100000;
  if (kind != "action") sws_kind(1'b1, walk_limit, vis_used, vis_firsts);
  tb_watch::on = 1'b0;
  ecc_log_pull();
  ecc_expect_count(CSR_ECC_CORR_CNT, 0, "scrub_window_sweep");
  ecc_expect_count(CSR_ECC_UNCORR_CNT, 0, "scrub_window_sweep");
  for (int k = 0; k <= TBL_COUNTER; k++) begin
    ecc_expect_count(CSR_ECC_CORR_T + 12'(8 * k), k == TBL_ACTION ? action_firsts :
                     k == TBL_VIS ? vis_firsts : 0, $sformatf("scrub_window_sweep: ECC_CORR_T[%0d]",
                                                              k));
    ecc_expect_count(CSR_ECC_UNCORR_T + 12'(8 * k), 0, $sformatf(
                     "scrub_window_sweep: ECC_UNCORR_T[%0d]", k));
  end
  check(ecc_log.size() == action_firsts + vis_firsts && !ecc_log_overflow, $sformatf(
        "scrub_window_sweep: %0d log entries (overflow %0d), expected %0d", ecc_log.size(),
        ecc_log_overflow, action_firsts + vis_firsts));

  // Generation 0 shows the rules of the raced words, then keys reach each one
  // and a few miss
  rules.delete();
  for (int word = 0; word < SWS_WORDS; word++) begin
    if (!vis_used[word] && !action_used[word]) continue;
    rules.push_back(sws_rule(word));
    if (!vis_used[word])
      submit_text($sformatf("RULE_WR tree=0 stage=0 bucket=%0d vis=0x1 gen=0", word));
  end
  model.set_rules(rules);
  submit_text("COMMIT");
  ring_wait_idle();
  u_consumer.mode = u_consumer.READY_ALWAYS;
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  words = 0;
  for (int word = 0; word < SWS_WORDS; word++) begin
    if (!vis_used[word] && !action_used[word]) continue;
    words++;
    for (int i = 0; i < 4; i++) u_parser.push(ecc_key(SWS_DP + word));
  end
  for (int i = 0; i < 16; i++) u_parser.push(ecc_key(SWS_DP + SWS_WORDS + i));
  wait_drain();
  $display("scrub_window_sweep: keys reached %0d raced words", words);
endtask

function automatic bit sweep_test_known(string name);
  return name == "scrub_window_sweep" || name == "scrub_window_sweep_short";
endfunction

initial begin
  wait (started);
  if (sweep_test_known(selected)) begin
    test_scrub_window_sweep();
    finish_test();
  end
end
