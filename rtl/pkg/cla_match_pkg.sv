// Field match types shared by the key layouts
package cla_match_pkg;

  typedef enum logic [1:0] {
    MATCH_PREFIX  = 2'd0,
    MATCH_RANGE   = 2'd1,
    MATCH_VALMASK = 2'd2
  } match_e;

  // Bits of the second operand of a prefix field: the prefix length 0..w
  function automatic int unsigned prefix_len_w(input int unsigned width);
    int unsigned bits;
    bits = 1;
    while ((1 << bits) < (width + 1)) bits++;
    return bits;
  endfunction

endpackage
