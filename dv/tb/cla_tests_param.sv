// Key-profile tests and the build adaptation of the typed-in cases, included by cla_tb

// The typed-in cases of dv/tests/cases need the ipv4 or ipv6 fields and eight
// bucket stages. Smaller builds take the two-stage versions in the small folder,
// which hold the same four-rule table and a twelve-rule table on DA and DP.
initial begin
  if (LAYOUT_NAME == "min" || BUCKET_STAGES < 8) typed_dir = "dv/tests/cases/small";
end

// Bits of a field that a placement can deliver: the width, cut to the layout
// field and to the end of the header vector
function automatic int profile_reach(int field, int offset, int width);
  int reach;
  reach = width;
  if (reach > field_width(field)) reach = field_width(field);
  if (reach > HDR_BITS - offset) reach = HDR_BITS - offset;
  return reach < 0 ? 0 : reach;
endfunction

function automatic big_t place_value(big_t hdr, field_t value, int offset, int width);
  for (int b = 0; b < width && offset + b < HDR_BITS; b++) hdr[offset+b] = value[b];
  return hdr;
endfunction

// A key for explicit field placements. With biased set the field values come
// from a random rule, otherwise they are random. Header bits that no field
// uses stay random.
function automatic key_item_t placed_key(tb_rule rules[$], int profile, int offsets[MAX_FIELDS],
                                         int widths[MAX_FIELDS], bit biased);
  key_item_t item;
  tb_rule rule;
  rule = (biased && rules.size() > 0) ? rules[$urandom_range(rules.size()-1)] : null;
  for (int b = 0; b < HDR_BITS; b += 32) item.hdr[b+:32] = $urandom;
  for (int f = 0; f < NUM_FIELDS; f++) begin
    field_t value;
    if (rule != null) value = rule.random_inside(f);
    else for (int b = 0; b < 128; b += 32) value[b+:32] = $urandom;
    item.hdr = place_value(item.hdr, value, offsets[f], widths[f]);
  end
  item.tuser = '0;
  item.tuser[2:0] = profile[2:0];
  item.tuser[18:3] = 16'($urandom_range(1518, 64));
  item.expect_rule = -2;
  item.gap = 0;
  return item;
endfunction

// ---------------------------------------------------------------------------
// key_profile_edges: all eight profiles at the edges of the header vector
// ---------------------------------------------------------------------------
task automatic profile_edge_layout(int profile, ref int offsets[MAX_FIELDS],
                                   ref int widths[MAX_FIELDS]);
  int key_width;
  int next;
  key_width = key_offset(NUM_FIELDS);
  next = 0;
  for (int f = 0; f < MAX_FIELDS; f++) begin
    int width;
    width = (f < NUM_FIELDS) ? field_width(f) : 0;
    case (profile)
      // The key packed against bit 511
      0: begin
        offsets[f] = HDR_BITS - key_width + (f < NUM_FIELDS ? key_offset(f) : 0);
        widths[f]  = width;
      end
      // One bit per field, at the bottom of the vector
      1: begin
        offsets[f] = f;
        widths[f]  = 1;
      end
      // One bit short of the field width, packed from bit 0
      2: begin
        offsets[f] = next;
        widths[f]  = width > 1 ? width - 1 : width;
        next += widths[f];
      end
      // WIDTH above the field width: the low bits are kept
      3: begin
        offsets[f] = 3 + 37 * f;
        widths[f]  = $urandom_range(255, width + 1);
      end
      // Only bit 511 lies inside the vector
      4: begin
        offsets[f] = HDR_BITS - 1;
        widths[f]  = width;
      end
      // Every field runs past bit 511 by a random amount
      5: begin
        offsets[f] = HDR_BITS - (width > 1 ? $urandom_range(width - 1, 1) : 1);
        widths[f]  = width;
      end
      // Alternate empty and full fields, all starting at bit 0
      6: begin
        offsets[f] = 0;
        widths[f]  = (f % 2 == 0) ? 0 : width;
      end
      // Random widths from 1 to the field width at random offsets
      default: begin
        offsets[f] = $urandom_range(HDR_BITS - 1);
        widths[f]  = width > 0 ? $urandom_range(width, 1) : $urandom_range(40);
      end
    endcase
  end
endtask

task automatic test_key_profile_edges();
  tb_rule rules[$];
  tb_desc descs[$];
  int widths_seen[int];
  start_up();
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  for (int p = 0; p < NUM_PROFILE_REGS; p++) begin
    int offsets[MAX_FIELDS];
    int widths [MAX_FIELDS];
    profile_edge_layout(p, offsets, widths);
    program_profile(p, offsets, widths);
    for (int f = 0; f < NUM_FIELDS; f++) widths_seen[profile_reach(f, offsets[f], widths[f])] = 1;
  end
  check(widths_seen.exists(1) && widths_seen.exists(0),
        "profiles lack a one-bit or an empty field");
  wait_cycles(4);

  u_consumer.mode = u_consumer.READY_RANDOM;
  u_consumer.ready_pct = 90;
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  push_random_keys(rules, 6000, 50, 1'b1);
  wait_drain();

  // Keys with gaps, so that profiles change from key to key at every spacing
  u_parser.mode = u_parser.MODE_RANDOM;
  u_parser.valid_pct = 60;
  push_random_keys(rules, 6000, 50, 1'b1);
  wait_drain();
endtask

// ---------------------------------------------------------------------------
// key_profile_switch: one profile register rewritten between keys
// ---------------------------------------------------------------------------
// Keys accepted from the second edge after the write response must see the
// new value, and keys in between may see either. The test sends only keys
// that give the same field under both values in that window, and switches
// the model once every result of an earlier key is in.
task automatic profile_switch(tb_rule rules[$], int profile, int field, int new_offset,
                              int new_width, output int differ);
  int old_offsets[MAX_FIELDS];
  int old_widths[MAX_FIELDS];
  int new_offsets[MAX_FIELDS];
  int new_widths[MAX_FIELDS];
  int reach;
  longint before_new;
  longint response_cycle;
  bit [1:0] resp;

  for (int f = 0; f < MAX_FIELDS; f++) begin
    old_offsets[f] = model.prof_offset[profile][f];
    old_widths[f]  = model.prof_width[profile][f];
  end
  new_offsets = old_offsets;
  new_widths = old_widths;
  new_offsets[field] = new_offset;
  new_widths[field] = new_width;

  // Keys under the old value, this profile and others mixed
  for (int i = 0; i < 300; i++)
    u_parser.push(
        random_key(
        rules, (i % 2 == 0) ? profile : $urandom_range(NUM_PROFILE_REGS - 1), $urandom_range(1)));
  while (u_parser.pending() > 0) @(posedge clk);

  // Window keys: the field's value sits at both places
  reach = profile_reach(field, old_offsets[field], old_widths[field]);
  if (profile_reach(field, new_offset, new_width) < reach)
    reach = profile_reach(field, new_offset, new_width);
  for (int i = $urandom_range(6); i > 0; i--) begin
    key_item_t item;
    field_t value;
    item = random_key(rules, profile, $urandom_range(1));
    for (int b = 0; b < 128; b += 32) value[b+:32] = $urandom;
    value &= width_mask(reach);
    item.hdr = place_value(item.hdr, value, old_offsets[field], old_widths[field]);
    item.hdr = place_value(item.hdr, value, new_offset, new_width);
    u_parser.push(item);
  end
  u_csr.write(CSR_PROFILE + 12'(32 * profile + 4 * field), {
              8'd0, 8'(new_width), 7'd0, 9'(new_offset)}, resp);
  check(resp == 2'b00, $sformatf("PROFILE[%0d][%0d] write answered %0d", profile, field, resp));
  response_cycle = tb_env::cycle;
  before_new = sb.keys + u_parser.pending();
  fork
    begin
      while (sb.results < before_new) @(negedge clk);
      for (int f = 0; f < MAX_FIELDS; f++) begin
        model.prof_offset[profile][f] = new_offsets[f];
        model.prof_width[profile][f]  = new_widths[f];
      end
    end
  join_none

  // Keys under the new value, the first one offered for the second edge
  // after the response
  @(posedge clk);
  differ = 0;
  for (int i = 0; i < 300; i++) begin
    key_item_t item;
    bit use_profile;
    use_profile = i < 8 || $urandom_range(1);
    if (use_profile) begin
      result_bits_t old_word;
      result_bits_t new_word;
      int rule_id;
      item = placed_key(rules, profile, new_offsets, new_widths, $urandom_range(1));
      old_word = model.lookup(item.hdr, item.tuser, model.current_epoch(), rule_id);
      for (int f = 0; f < MAX_FIELDS; f++) model.prof_offset[profile][f] = new_offsets[f];
      for (int f = 0; f < MAX_FIELDS; f++) model.prof_width[profile][f] = new_widths[f];
      new_word = model.lookup(item.hdr, item.tuser, model.current_epoch(), rule_id);
      for (int f = 0; f < MAX_FIELDS; f++) model.prof_offset[profile][f] = old_offsets[f];
      for (int f = 0; f < MAX_FIELDS; f++) model.prof_width[profile][f] = old_widths[f];
      if (old_word != new_word) differ++;
    end else begin
      item = random_key(rules, $urandom_range(NUM_PROFILE_REGS - 1), $urandom_range(1));
      if (int'(item.tuser[2:0]) == profile) item.tuser[2:0] = 3'(profile + 1);
    end
    u_parser.push(item);
  end
  wait_drain();
  check(
      model.prof_offset[profile][field] == new_offset &&
        model.prof_width[profile][field] == new_width,
      "the model never took the new profile value");
  $display(
      "key_profile_switch: profile %0d field %0d to offset %0d width %0d, response at %0d, %0d keys tell the values apart",
      profile, field, new_offset, new_width, response_cycle, differ);
endtask

task automatic test_key_profile_switch();
  tb_rule rules[$];
  tb_desc descs[$];
  int differ_total;
  start_up();
  load_files({typed_dir, "/twelve_rule.rules"}, {typed_dir, "/twelve_rule.desc"}, rules, descs);
  u_consumer.mode = u_consumer.READY_RANDOM;
  u_consumer.ready_pct = 90;
  u_parser.mode = u_parser.MODE_CONTINUOUS;
  differ_total = 0;

  // Each field leaves the identity place for the top of the vector and comes
  // back; the two places never overlap
  for (int round = 0; round < 2 * NUM_FIELDS; round++) begin
    int field;
    int profile;
    int differ;
    field   = round / 2;
    profile = (3 * round) % NUM_PROFILE_REGS;
    if (round % 2 == 0) begin
      int width;
      width = $urandom_range(field_width(field), 1);
      profile_switch(rules, profile, field, HDR_BITS - width + (round % 4 == 0 ? 0 : width / 2),
                     width, differ);
    end else begin
      profile = (3 * (round - 1)) % NUM_PROFILE_REGS;
      profile_switch(rules, profile, field, key_offset(field), field_width(field), differ);
    end
    differ_total += differ;
  end
  check(differ_total > 0, "no key told an old profile value from a new one");
endtask

function automatic bit param_test_known(string name);
  case (name)
    "key_profile_edges", "key_profile_switch": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// One process per test, so that each test's inlined tasks become C++ of
// their own rather than one function that the compiler takes minutes on
initial begin
  wait (started);
  if (selected == "key_profile_edges") begin
    test_key_profile_edges();
    finish_test();
  end
end

initial begin
  wait (started);
  if (selected == "key_profile_switch") begin
    test_key_profile_switch();
    finish_test();
  end
end
