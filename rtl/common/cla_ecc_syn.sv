// SECDED syndrome of one stored word, laid out like its check field
module cla_ecc_syn
  import cla_ecc_pkg::*;
#(
    parameter int unsigned DATA_W = 64
) (
    input  logic [ ecc_word_w(DATA_W)-1:0] i_word,
    output logic [ecc_check_w(DATA_W)-1:0] o_syndrome
);

  localparam int unsigned SEGMENTS = ecc_segments(DATA_W);

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
    localparam int unsigned SEG_LO = s * ECC_SEG_W;
    localparam int unsigned SEG_DATA_W = ecc_seg_data_w(DATA_W, s);
    localparam int unsigned HAMMING_W = ecc_hamming_w(SEG_DATA_W);
    localparam int unsigned SEG_CHECK_W = HAMMING_W + 1;
    localparam int unsigned CHECK_LO = ecc_check_off(DATA_W, s);

    logic [ SEG_DATA_W-1:0] seg_data;
    logic [SEG_CHECK_W-1:0] seg_check;

    assign seg_data  = i_word[SEG_LO+:SEG_DATA_W];
    assign seg_check = i_word[DATA_W+CHECK_LO+:SEG_CHECK_W];

    // Hamming syndrome
    for (genvar j = 0; j < HAMMING_W; j++) begin : g_hamming
      localparam logic [ECC_SEG_W-1:0] MASK = ecc_hamming_mask(SEG_DATA_W, j);
      assign o_syndrome[CHECK_LO+j] = seg_check[j] ^ (^(seg_data & MASK[SEG_DATA_W-1:0]));
    end

    // Overall parity of the stored segment
    assign o_syndrome[CHECK_LO+HAMMING_W] = ^{seg_data, seg_check};
  end

endmodule
