// Key layout: two-field minimum key
package cla_layout_pkg;
  import cla_match_pkg::*;

  localparam string LAYOUT_NAME = "min";
  localparam int unsigned MAX_FIELDS = 8;
  localparam int unsigned NUM_FIELDS = 2;

  // DA, DP
  localparam int unsigned FIELD_W[MAX_FIELDS] = '{32, 16, 0, 0, 0, 0, 0, 0};
  localparam match_e FIELD_MATCH[MAX_FIELDS] = '{
    MATCH_PREFIX,
    MATCH_RANGE,
    MATCH_VALMASK,
    MATCH_VALMASK,
    MATCH_VALMASK,
    MATCH_VALMASK,
    MATCH_VALMASK,
    MATCH_VALMASK
  };

  localparam int unsigned FIELD_MAX_W = 32;
  localparam int unsigned FIELD_ID_MAX = NUM_FIELDS - 1;
endpackage
