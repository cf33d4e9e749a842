// Segmented SECDED code of the table words
//
// A data word is cut from bit 0 upward into segments of ECC_SEG_W bits, the
// last one taking the remainder. Each segment has its own Hamming bits plus one
// overall parity bit. The stored word is {check of the last segment, ...,
// check of segment 0, data}, so the data sits unchanged in the low bits.
//
// Every check bit is an XOR of data bits, so an all-zero word has all-zero
// check bits. The memory clear after reset writes zero words and relies on it.
package cla_ecc_pkg;

  localparam int unsigned ECC_SEG_W = 64;

  // Segment split
  function automatic int unsigned ecc_segments(input int unsigned data_w);
    return (data_w + ECC_SEG_W - 1) / ECC_SEG_W;
  endfunction

  function automatic int unsigned ecc_seg_data_w(input int unsigned data_w, input int unsigned seg);
    if (seg + 1 < ecc_segments(data_w)) return ECC_SEG_W;
    return data_w - ECC_SEG_W * (ecc_segments(data_w) - 1);
  endfunction

  // Hamming bits r of a k-bit segment: the smallest r with 2**r >= k + r + 1
  function automatic int unsigned ecc_hamming_w(input int unsigned seg_data_w);
    int unsigned r;
    r = 0;
    while ((1 << r) < seg_data_w + r + 1) r++;
    return r;
  endfunction

  function automatic int unsigned ecc_seg_check_w(input int unsigned seg_data_w);
    return ecc_hamming_w(seg_data_w) + 1;
  endfunction

  // Check field
  function automatic int unsigned ecc_check_off(input int unsigned data_w, input int unsigned seg);
    int unsigned off;
    off = 0;
    for (int unsigned s = 0; s < seg; s++) off += ecc_seg_check_w(ecc_seg_data_w(data_w, s));
    return off;
  endfunction

  function automatic int unsigned ecc_check_w(input int unsigned data_w);
    return ecc_check_off(data_w, ecc_segments(data_w));
  endfunction

  function automatic int unsigned ecc_word_w(input int unsigned data_w);
    return data_w + ecc_check_w(data_w);
  endfunction

  // Position code of data bit i of a segment: the i-th integer from 3 upward
  // that is not a power of two (3, 5, 6, 7, 9, 10, ...)
  function automatic int unsigned ecc_position(input int unsigned bit_index);
    int unsigned pos;
    int unsigned seen;
    pos  = 2;
    seen = 0;
    while (seen <= bit_index) begin
      pos++;
      if ((pos & (pos - 1)) != 0) seen++;
    end
    return pos;
  endfunction

  // Data bits that feed Hamming bit j of a k-bit segment
  function automatic logic [ECC_SEG_W-1:0] ecc_hamming_mask(input int unsigned seg_data_w,
                                                            input int unsigned j);
    logic [ECC_SEG_W-1:0] mask;
    int unsigned pos;
    mask = '0;
    for (int unsigned i = 0; i < seg_data_w; i++) begin
      pos = ecc_position(i);
      mask[i] = 1'((pos >> j) & 1);
    end
    return mask;
  endfunction

  // The overall parity bit covers the data and the Hamming bits. Folding the
  // Hamming bits in leaves the data bits whose position code has an even
  // number of ones, which gives the encoder one flat XOR tree per bit.
  function automatic logic [ECC_SEG_W-1:0] ecc_parity_mask(input int unsigned seg_data_w);
    logic [ECC_SEG_W-1:0] mask;
    int unsigned pos;
    mask = '0;
    for (int unsigned i = 0; i < seg_data_w; i++) begin
      pos = ecc_position(i);
      mask[i] = ~^pos;
    end
    return mask;
  endfunction

endpackage
