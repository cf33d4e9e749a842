// Key layout: IPv6 five-tuple
package cla_layout_pkg;
  import cla_match_pkg::*;

  localparam string LAYOUT_NAME = "ipv6";
  localparam int unsigned MAX_FIELDS = 8;
  localparam int unsigned NUM_FIELDS = 5;

  // SA, DA, protocol, SP, DP
  localparam int unsigned FIELD_W[MAX_FIELDS] = '{128, 128, 8, 16, 16, 0, 0, 0};
  localparam match_e FIELD_MATCH[MAX_FIELDS] = '{
    MATCH_PREFIX,
    MATCH_PREFIX,
    MATCH_VALMASK,
    MATCH_RANGE,
    MATCH_RANGE,
    MATCH_VALMASK,
    MATCH_VALMASK,
    MATCH_VALMASK
  };

  localparam int unsigned FIELD_MAX_W = 128;
  localparam int unsigned FIELD_ID_MAX = NUM_FIELDS - 1;
endpackage
