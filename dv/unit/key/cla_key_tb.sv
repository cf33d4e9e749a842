// Unit testbench of the key builder
//
// +TEST=key_random uses random profiles that change under traffic, with a
// reset in mid-traffic. +TEST=key_identity keeps the identity profiles, where
// the key is the header's low bits.
`timescale 1ns / 1ps

module cla_key_tb;
  import cla_pkg::*;
  import cla_layout_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned KEY_DELAY = KEY_LAT;

  typedef struct {
    bit               valid;
    logic [KEY_W-1:0] key;
    logic [31:0]      flow_tag;
    logic [15:0]      pkt_len;
  } expect_t;

  logic                           clk;
  logic                           rst_n;
  logic                           valid;
  logic        [       HDR_W-1:0] hdr;
  logic        [            50:0] user;
  profile_t    [NUM_PROFILES-1:0] profiles;
  logic                           out_valid;
  logic        [       KEY_W-1:0] out_key;
  meta_t                          out_meta;

  string                          test_name;
  bit                             random_profiles;
  int unsigned                    checks;
  int unsigned                    errors;
  int unsigned                    keys_checked;
  expect_t                        history         [$];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cla_key u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (valid),
      .i_hdr    (hdr),
      .i_user   (user),
      .i_profile(profiles),
      .o_valid  (out_valid),
      .o_key    (out_key),
      .o_meta   (out_meta)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // Reference: header bits [offset +: width], zero above bit 511, cut to the field
  function automatic logic [KEY_W-1:0] model_key(input logic [HDR_W-1:0] header,
                                                 input profile_t profile);
    logic [KEY_W-1:0] key;
    int base;
    key  = '0;
    base = 0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      for (int i = 0; i < int'(FIELD_W[f]); i++) begin
        int position;
        position = int'(profile[f].offset) + i;
        if (i < int'(profile[f].width) && position < int'(HDR_W)) key[base+i] = header[position];
      end
      base += int'(FIELD_W[f]);
    end
    return key;
  endfunction

  function automatic profile_t identity_profile();
    profile_t profile;
    int base;
    profile = '0;
    base = 0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      profile[f].offset = 9'(base);
      profile[f].width  = 8'(FIELD_W[f]);
      base += int'(FIELD_W[f]);
    end
    return profile;
  endfunction

  // Offsets and widths weighted toward the edges: zero width, the layout
  // width, wider than the field and windows that run past bit 511
  function automatic profile_t random_profile();
    profile_t profile;
    profile = '0;
    for (int f = 0; f < MAX_FIELDS; f++) begin
      case ($urandom_range(
          7
      ))
        0: profile[f].width = 8'd0;
        1: profile[f].width = 8'(FIELD_W[f]);
        2: profile[f].width = 8'($urandom_range(255, FIELD_W[f]));
        3: profile[f].width = 8'd1;
        default: profile[f].width = 8'($urandom_range(FIELD_W[f] > 0 ? FIELD_W[f] : 1));
      endcase
      case ($urandom_range(
          5
      ))
        0: profile[f].offset = 9'd0;
        1: profile[f].offset = 9'($urandom_range(511, 400));
        2: profile[f].offset = 9'd511;
        default: profile[f].offset = 9'($urandom_range(511));
      endcase
    end
    return profile;
  endfunction

  function automatic logic [HDR_W-1:0] random_header();
    logic [HDR_W-1:0] header;
    for (int b = 0; b < int'(HDR_W); b += 32) header[b+:32] = $urandom;
    return header;
  endfunction

  // Stimulus on the falling edge
  task automatic drive(input int percent);
    @(negedge clk);
    valid = $urandom_range(99) < percent;
    hdr   = random_header();
    user  = {$urandom, 16'($urandom), 3'($urandom)};
    if (random_profiles && $urandom_range(99) < 2) begin
      profiles[$urandom_range(NUM_PROFILES-1)] = random_profile();
    end
  endtask

  // Checker: the output of cycle X belongs to the input of cycle X - KEY_LAT
  always @(posedge clk) begin
    expect_t now;
    now.valid    = rst_n && valid;
    now.key      = model_key(hdr, profiles[user[2:0]]);
    now.flow_tag = user[50:19];
    now.pkt_len  = user[18:3];
    if (!rst_n) begin
      history.delete();
      for (int d = 0; d < int'(KEY_DELAY); d++) history.push_back('{default: '0});
    end else begin
      history.push_back(now);
      if (history.size() > KEY_DELAY) begin
        expect_t old;
        old = history.pop_front();
        check(out_valid === old.valid, $sformatf("valid %b, expected %b", out_valid, old.valid));
        check(out_meta.valid === out_valid, "meta valid differs from valid");
        if (old.valid && out_valid === 1'b1) begin
          keys_checked++;
          check(out_key === old.key, $sformatf("key %h, expected %h", out_key, old.key));
          check(
              out_meta.flow_tag === old.flow_tag && out_meta.pkt_len === old.pkt_len &&
                    out_meta.gen === 1'b0,
              "meta differs");
        end
      end
    end
  end

  initial begin
    checks = 0;
    errors = 0;
    keys_checked = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "key_random";
    random_profiles = test_name != "key_identity";
    if (test_name != "key_random" && test_name != "key_identity") begin
      $fatal(1, "cla_key_tb: unknown test %s", test_name);
    end

    for (int p = 0; p < int'(NUM_PROFILES); p++) begin
      profiles[p] = random_profiles ? random_profile() : identity_profile();
    end
    rst_n = 1'b0;
    valid = 1'b0;
    hdr   = '0;
    user  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Full rate, then random gaps
    for (int cycle = 0; cycle < int'(CYCLES); cycle++) begin
      drive(cycle < int'(CYCLES) / 4 ? 100 : 70);

      // Reset in mid-traffic, with a key in the first cycle after it
      if (random_profiles && cycle == int'(CYCLES) / 2) begin
        rst_n = 1'b0;
        repeat (3) drive(100);
        @(negedge clk);
        rst_n = 1'b1;
        valid = 1'b1;
      end
    end

    @(negedge clk);
    valid = 1'b0;
    repeat (KEY_DELAY + 2) @(negedge clk);

    if (keys_checked < CYCLES / 2) begin
      errors++;
      $error("only %0d keys were checked", keys_checked);
    end
    if (errors != 0 || checks == 0) begin
      $fatal(1, "FAIL cla_key_tb %s: %0d of %0d checks failed", test_name, errors, checks);
    end
    $display("PASS cla_key_tb %s: %0d checks, %0d keys", test_name, checks, keys_checked);
    $finish;
  end

endmodule
