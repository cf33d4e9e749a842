// SECDED correction of one stored word from its registered syndrome
//
// Each segment is classified from its own Hamming syndrome and parity bit. Odd
// parity means one flipped bit, which is corrected when the syndrome names a
// data bit and ignored when it names a check bit. Even parity with a nonzero
// syndrome, or odd parity with a syndrome that names no bit of the segment, is
// a double error. Every data bit compares the syndrome with its own constant
// position code, so there is no search.
module cla_ecc_fix
  import cla_ecc_pkg::*;
#(
    parameter int unsigned DATA_W = 64
) (
    // The check bits are consumed by the syndrome stage. The port takes the
    // whole stored word so that units pass one bus.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ ecc_word_w(DATA_W)-1:0] i_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ecc_check_w(DATA_W)-1:0] i_syndrome,
    output logic [             DATA_W-1:0] o_data,
    output logic                           o_corrected,
    output logic                           o_uncorrectable
);

  localparam int unsigned SEGMENTS = ecc_segments(DATA_W);

  logic [SEGMENTS-1:0] seg_single;
  logic [SEGMENTS-1:0] seg_double;

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
    localparam int unsigned SEG_LO = s * ECC_SEG_W;
    localparam int unsigned SEG_DATA_W = ecc_seg_data_w(DATA_W, s);
    localparam int unsigned HAMMING_W = ecc_hamming_w(SEG_DATA_W);
    localparam int unsigned CHECK_LO = ecc_check_off(DATA_W, s);
    localparam int unsigned POS_MAX = ecc_position(SEG_DATA_W - 1);

    logic [HAMMING_W-1:0] syndrome;
    logic parity;
    logic [SEG_DATA_W-1:0] flip;
    logic named;

    assign syndrome = i_syndrome[CHECK_LO+:HAMMING_W];
    assign parity   = i_syndrome[CHECK_LO+HAMMING_W];

    // Data bit correction
    for (genvar i = 0; i < SEG_DATA_W; i++) begin : g_bit
      localparam logic [HAMMING_W-1:0] POS = HAMMING_W'(ecc_position(i));
      assign flip[i] = parity && (syndrome == POS);
    end

    assign o_data[SEG_LO+:SEG_DATA_W] = i_word[SEG_LO+:SEG_DATA_W] ^ flip;

    // The last position of a segment is always a data bit, above every
    // Hamming bit, so every syndrome up to it names a bit of the segment.
    if (POS_MAX + 1 >= (1 << HAMMING_W)) begin : g_all_named
      assign named = 1'b1;
    end else begin : g_named
      assign named = (syndrome <= HAMMING_W'(POS_MAX));
    end

    assign seg_single[s] = parity && named;
    assign seg_double[s] = parity ? !named : (syndrome != '0);
  end

  assign o_corrected     = |seg_single;
  assign o_uncorrectable = |seg_double;

  // Assertions
`ifndef SYNTHESIS
  for (genvar s = 0; s < SEGMENTS; s++) begin : g_check_segment
    localparam int unsigned SEG_LO = s * ECC_SEG_W;
    localparam int unsigned SEG_DATA_W = ecc_seg_data_w(DATA_W, s);

    logic [SEG_DATA_W-1:0] change;

    assign change = o_data[SEG_LO+:SEG_DATA_W] ^ i_word[SEG_LO+:SEG_DATA_W];

    // At most one data bit changes per segment, and only on a single error.
    // Words and syndromes from before the memory clear are unknown in
    // four-state simulation, so the checks skip them.
    always_comb begin
      if (!$isunknown({i_word, i_syndrome})) begin
        a_one_flip : assert final ($onehot0(change));
        a_flip_is_single : assert final (change == '0 || seg_single[s]);
        a_single_or_double : assert final (!(seg_single[s] && seg_double[s]));
      end
    end
  end
`endif

endmodule
