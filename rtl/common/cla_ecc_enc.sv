// SECDED encoder of one table word
module cla_ecc_enc
  import cla_ecc_pkg::*;
#(
    parameter int unsigned DATA_W = 64
) (
    input  logic [            DATA_W-1:0] i_data,
    output logic [ecc_word_w(DATA_W)-1:0] o_word
);

  localparam int unsigned SEGMENTS = ecc_segments(DATA_W);
  localparam int unsigned CHECK_W = ecc_check_w(DATA_W);

  logic [CHECK_W-1:0] check;

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
    localparam int unsigned SEG_LO = s * ECC_SEG_W;
    localparam int unsigned SEG_DATA_W = ecc_seg_data_w(DATA_W, s);
    localparam int unsigned HAMMING_W = ecc_hamming_w(SEG_DATA_W);
    localparam int unsigned CHECK_LO = ecc_check_off(DATA_W, s);
    localparam logic [ECC_SEG_W-1:0] PARITY_MASK = ecc_parity_mask(SEG_DATA_W);

    logic [SEG_DATA_W-1:0] seg_data;

    assign seg_data = i_data[SEG_LO+:SEG_DATA_W];

    // Hamming bits
    for (genvar j = 0; j < HAMMING_W; j++) begin : g_hamming
      localparam logic [ECC_SEG_W-1:0] MASK = ecc_hamming_mask(SEG_DATA_W, j);
      assign check[CHECK_LO+j] = ^(seg_data & MASK[SEG_DATA_W-1:0]);
    end

    // Overall parity, folded into one tree over the data
    assign check[CHECK_LO+HAMMING_W] = ^(seg_data & PARITY_MASK[SEG_DATA_W-1:0]);
  end

  assign o_word = {check, i_data};

  // Assertions
`ifndef SYNTHESIS
  // Every stored segment has even parity, whatever the folding of the parity mask
  for (genvar s = 0; s < SEGMENTS; s++) begin : g_check_parity
    localparam int unsigned SEG_LO = s * ECC_SEG_W;
    localparam int unsigned SEG_DATA_W = ecc_seg_data_w(DATA_W, s);
    localparam int unsigned SEG_CHECK_W = ecc_seg_check_w(SEG_DATA_W);
    localparam int unsigned CHECK_LO = ecc_check_off(DATA_W, s);

    always_comb begin
      a_segment_parity :
      assert final ((^{i_data[SEG_LO+:SEG_DATA_W], check[CHECK_LO+:SEG_CHECK_W]}) !== 1'b1);
    end
  end
`endif

endmodule
