// Key layout: IPv4 six-field profile
package cla_layout_pkg;
  import cla_match_pkg::*;

  localparam string LAYOUT_NAME = "ipv4";
  localparam int unsigned MAX_FIELDS = 8;
  localparam int unsigned NUM_FIELDS = 6;

  // SA, DA, protocol, SP, DP, TCP flags
  localparam int unsigned FIELD_W[MAX_FIELDS] = '{32, 32, 8, 16, 16, 8, 0, 0};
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

  localparam int unsigned FIELD_MAX_W = 32;
  localparam int unsigned FIELD_ID_MAX = NUM_FIELDS - 1;
endpackage
