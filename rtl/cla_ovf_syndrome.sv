// Syndrome of the lowest failing segment of one word, zero-extended
module cla_ovf_syndrome
  import cla_pkg::*;
  import cla_ecc_pkg::*;
#(
    parameter int unsigned DATA_W = 64
) (
    input  logic [ecc_check_w(DATA_W)-1:0] i_syndrome,
    output logic [         SYNDROME_W-1:0] o_syndrome
);

  localparam int unsigned SEGMENTS = ecc_segments(DATA_W);

  logic [SEGMENTS-1:0]                 failed;
  logic [SEGMENTS-1:0][SYNDROME_W-1:0] segment;

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
    localparam int unsigned OFF = ecc_check_off(DATA_W, s);
    localparam int unsigned WIDTH = ecc_seg_check_w(ecc_seg_data_w(DATA_W, s));

    assign failed[s] = i_syndrome[OFF+:WIDTH] != '0;

    always_comb begin
      segment[s] = '0;
      segment[s][WIDTH-1:0] = i_syndrome[OFF+:WIDTH];
    end
  end

  always_comb begin
    o_syndrome = '0;
    for (int s = int'(SEGMENTS) - 1; s >= 0; s--) begin
      if (failed[s]) o_syndrome = segment[s];
    end
  end

  // Assertions
  if (ecc_seg_check_w(ECC_SEG_W) > SYNDROME_W) begin : g_bad_width
    $error("cla_ovf_syndrome: a segment syndrome is wider than SYNDROME_W");
  end

endmodule
