// Key builder: cuts the layout's fields out of the 512-bit header vector
//
// Each field is taken from the header at its profile's offset, then cut to
// the profile width and to the layout width. We split the shift in two: the
// first stage moves by whole 16-bit steps into a window 15 bits wider than the
// field, the second moves by the remaining 0 to 15 bits and applies the width
// mask. The profile is selected by the key's profile id in the input stage.
module cla_key
  import cla_pkg::*;
  import cla_layout_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic     [       HDR_W-1:0] i_hdr,
    input  logic     [            50:0] i_user,
    // Profile fields beyond the layout's field count are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  profile_t [NUM_PROFILES-1:0] i_profile,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_valid,
    output logic     [       KEY_W-1:0] o_key,
    output meta_t                       o_meta
);

  localparam int unsigned STEP_W = 4;
  localparam int unsigned STEP = 1 << STEP_W;
  localparam int unsigned OFFSET_W = 9;
  localparam int unsigned WIDTH_W = 8;

  // Header padded with zeros so every window stays inside it
  localparam int unsigned PAD_W = HDR_W + FIELD_MAX_W + STEP;
  localparam int unsigned STEPS = 1 << (OFFSET_W - STEP_W);

  // User sideband
  localparam int unsigned USER_PROFILE_LO = 0;
  localparam int unsigned USER_LEN_LO = USER_PROFILE_LO + PROFILE_W;
  localparam int unsigned USER_FLOW_LO = USER_LEN_LO + PKT_LEN_W;

  // Input stage
  logic                                    in_valid_r;
  logic     [     HDR_W-1:0]               in_hdr_r;
  logic     [FLOW_TAG_W-1:0]               in_flow_r;
  logic     [ PKT_LEN_W-1:0]               in_len_r;
  logic     [ PROFILE_W-1:0]               profile_id;
  profile_t                                profile;
  logic     [NUM_FIELDS-1:0][OFFSET_W-1:0] in_offset_r;
  logic     [NUM_FIELDS-1:0][ WIDTH_W-1:0] in_width_r;

  // Coarse shift stage
  logic                                    coarse_valid_r;
  logic     [FLOW_TAG_W-1:0]               coarse_flow_r;
  logic     [ PKT_LEN_W-1:0]               coarse_len_r;
  logic     [     PAD_W-1:0]               hdr_pad;

  // Output stage
  logic                                    out_valid_r;
  logic     [     KEY_W-1:0]               key_nxt;
  logic     [     KEY_W-1:0]               key_r;
  logic     [FLOW_TAG_W-1:0]               out_flow_r;
  logic     [ PKT_LEN_W-1:0]               out_len_r;

  assign profile_id = i_user[USER_PROFILE_LO+:PROFILE_W];
  assign profile = i_profile[profile_id];

  // Input register and profile select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_hdr_r  <= i_hdr;
    in_flow_r <= i_user[USER_FLOW_LO+:FLOW_TAG_W];
    in_len_r  <= i_user[USER_LEN_LO+:PKT_LEN_W];
    for (int f = 0; f < NUM_FIELDS; f++) begin
      in_offset_r[f] <= profile[f].offset;
      in_width_r[f]  <= profile[f].width;
    end
  end

  assign hdr_pad = {{(PAD_W - HDR_W) {1'b0}}, in_hdr_r};

  // Per-field shifters
  for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field
    localparam int unsigned FIELD_BITS = FIELD_W[f];
    localparam int unsigned WINDOW_W = FIELD_BITS + STEP - 1;
    localparam int unsigned KEY_OFF = key_field_off(f);
    localparam int unsigned WINDOW_IDX_W = $clog2(WINDOW_W);

    logic [OFFSET_W-STEP_W-1:0] step;
    logic [       WINDOW_W-1:0] window;
    logic [       WINDOW_W-1:0] window_r;
    logic [         STEP_W-1:0] fine_r;
    logic [     FIELD_BITS-1:0] keep_r;
    logic [     FIELD_BITS-1:0] shifted;

    // Coarse shift by whole steps, and the width mask
    assign step = in_offset_r[f][OFFSET_W-1:STEP_W];

    // One-hot select of the window, so no read can pass the padded header
    always_comb begin
      window = '0;
      for (int s = 0; s < STEPS; s++) begin
        window = window | ({WINDOW_W{step == (OFFSET_W - STEP_W)'(s)}} & hdr_pad[s*STEP+:WINDOW_W]);
      end
    end

    always_ff @(posedge i_clk) begin
      window_r <= window;
      fine_r   <= in_offset_r[f][STEP_W-1:0];
      for (int i = 0; i < FIELD_BITS; i++) begin
        keep_r[i] <= in_width_r[f] > WIDTH_W'(i);
      end
    end

    // Fine shift and cut
    assign shifted = window_r[WINDOW_IDX_W'(fine_r)+:FIELD_BITS];
    assign key_nxt[KEY_OFF+:FIELD_BITS] = shifted & keep_r;
  end

  always_ff @(posedge i_clk) begin
    coarse_flow_r <= in_flow_r;
    coarse_len_r  <= in_len_r;
    key_r         <= key_nxt;
    out_flow_r    <= coarse_flow_r;
    out_len_r     <= coarse_len_r;
  end

  // Valid pipe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_valid_r <= 1'b0;
      out_valid_r    <= 1'b0;
    end else begin
      coarse_valid_r <= in_valid_r;
      out_valid_r    <= coarse_valid_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_key   = key_r;

  always_comb begin
    o_meta          = '0;
    o_meta.flow_tag = out_flow_r;
    o_meta.pkt_len  = out_len_r;
    o_meta.gen      = 1'b0;
    o_meta.valid    = out_valid_r;
  end

  // Assertions
`ifndef SYNTHESIS
  a_key_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n, 1
  ) && $past(
      i_rst_n, 2
  ) && $past(
      i_rst_n, KEY_LAT
  ) |-> o_valid == $past(
      i_valid, KEY_LAT
  ));

  a_key_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_key));
`endif

  if (KEY_W > KEY_MAX_W) begin : g_key_too_wide
    $error("cla_key: layout key of %0d bits exceeds %0d", KEY_W, KEY_MAX_W);
  end

endmodule
