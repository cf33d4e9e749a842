// Rule match of one slot against one key, in two cycles
//
// The first cycle compares the corrected slot operands with the key in chunks
// of at most CHUNK_W bits and registers one flag set per chunk. The second
// cycle folds the chunk flags into one match bit per field and ANDs the
// fields, so o_match belongs to the operands presented one cycle earlier. A
// prefix length is turned into a per-bit care mask by comparing it with each
// bit's constant threshold, which keeps the prefix compare as flat as a
// value-mask compare.
module cla_rule_match
  import cla_pkg::*;
  import cla_match_pkg::*;
  import cla_layout_pkg::*;
#(
    parameter int unsigned CHUNK_W = 32
) (
    input  logic                    i_clk,
    input  logic [SLOT_MATCH_W-1:0] i_match,
    input  logic [       KEY_W-1:0] i_key,
    output logic                    o_match
);

  logic [NUM_FIELDS-1:0] field_match;

  for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field
    localparam int unsigned WIDTH = FIELD_W[f];
    localparam int unsigned SECOND_W = slot_b_w(f);
    localparam int unsigned SLOT_OFF = slot_field_off(f);
    localparam int unsigned KEY_OFF = key_field_off(f);
    localparam int unsigned CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;
    localparam int unsigned PAD_W = CHUNKS * CHUNK_W;

    logic [   WIDTH-1:0] key_field;
    logic [   WIDTH-1:0] first;
    logic [SECOND_W-1:0] second;
    logic [   PAD_W-1:0] key_pad;
    logic [   PAD_W-1:0] first_pad;

    assign key_field = i_key[KEY_OFF+:WIDTH];
    assign first     = i_match[SLOT_OFF+:WIDTH];
    assign second    = i_match[SLOT_OFF+WIDTH+:SECOND_W];

    // Zero-extended to whole chunks
    always_comb begin
      key_pad = '0;
      first_pad = '0;
      key_pad[WIDTH-1:0] = key_field;
      first_pad[WIDTH-1:0] = first;
    end

    if (FIELD_MATCH[f] == MATCH_RANGE) begin : g_range
      logic [PAD_W-1:0] second_pad;
      logic [CHUNKS-1:0] low_less;
      logic [CHUNKS-1:0] low_equal;
      logic [CHUNKS-1:0] high_greater;
      logic [CHUNKS-1:0] high_equal;
      logic [CHUNKS-1:0] low_less_r;
      logic [CHUNKS-1:0] low_equal_r;
      logic [CHUNKS-1:0] high_greater_r;
      logic [CHUNKS-1:0] high_equal_r;
      logic above_low;
      logic below_high;

      always_comb begin
        second_pad = '0;
        second_pad[WIDTH-1:0] = second;
      end

      // Chunk compares
      for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
        logic [CHUNK_W-1:0] key_chunk;
        logic [CHUNK_W-1:0] low_chunk;
        logic [CHUNK_W-1:0] high_chunk;

        assign key_chunk       = key_pad[c*CHUNK_W+:CHUNK_W];
        assign low_chunk       = first_pad[c*CHUNK_W+:CHUNK_W];
        assign high_chunk      = second_pad[c*CHUNK_W+:CHUNK_W];
        assign low_less[c]     = low_chunk < key_chunk;
        assign low_equal[c]    = low_chunk == key_chunk;
        assign high_greater[c] = high_chunk > key_chunk;
        assign high_equal[c]   = high_chunk == key_chunk;
      end

      always_ff @(posedge i_clk) begin
        low_less_r     <= low_less;
        low_equal_r    <= low_equal;
        high_greater_r <= high_greater;
        high_equal_r   <= high_equal;
      end

      // Fold from the top chunk down
      always_comb begin
        above_low  = 1'b1;
        below_high = 1'b1;
        for (int c = 0; c < int'(CHUNKS); c++) begin
          above_low  = low_less_r[c] || (low_equal_r[c] && above_low);
          below_high = high_greater_r[c] || (high_equal_r[c] && below_high);
        end
      end

      assign field_match[f] = above_low && below_high;

    end else begin : g_masked
      logic [ PAD_W-1:0] care_pad;
      logic [CHUNKS-1:0] equal;
      logic [CHUNKS-1:0] equal_r;

      // Care bits: the mask itself, or the top bits named by the prefix length
      if (FIELD_MATCH[f] == MATCH_PREFIX) begin : g_prefix
        logic [WIDTH-1:0] care;
        for (genvar i = 0; i < WIDTH; i++) begin : g_bit
          assign care[i] = second >= SECOND_W'(WIDTH - i);
        end
        always_comb begin
          care_pad = '0;
          care_pad[WIDTH-1:0] = care;
        end
      end else begin : g_value_mask
        always_comb begin
          care_pad = '0;
          care_pad[WIDTH-1:0] = second;
        end
      end

      for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
        assign equal[c] = ((key_pad[c*CHUNK_W+:CHUNK_W] ^ first_pad[c*CHUNK_W+:CHUNK_W])
                           & care_pad[c*CHUNK_W+:CHUNK_W]) == '0;
      end

      always_ff @(posedge i_clk) begin
        equal_r <= equal;
      end

      assign field_match[f] = &equal_r;
    end
  end

  assign o_match = &field_match;

  // Assertions
`ifndef SYNTHESIS
  if (CHUNK_W < 1 || CHUNK_W > 64) begin : g_bad_chunk
    $error("cla_rule_match needs CHUNK_W from 1 to 64");
  end

  a_match_known :
  assert property (@(posedge i_clk) !$isunknown(
      i_match
  ) && !$isunknown(
      i_key
  ) |=> !$isunknown(
      o_match
  ));
`endif

endmodule
