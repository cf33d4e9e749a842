// Shared types, word formats and derived sizes
package cla_pkg;
  import cla_match_pkg::*;
  import cla_layout_pkg::*;

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_TREES = 8;
  localparam int unsigned MAX_NODE_STAGES = 20;
  localparam int unsigned MAX_BUCKET_STAGES = 16;

  // Table depths. A build define may shrink them for the layout build, and
  // the index widths below stay those of the full depths.
`ifdef CLA_NODES_PER_TREE
  localparam int unsigned NODES_PER_TREE = `CLA_NODES_PER_TREE;
`else
  localparam int unsigned NODES_PER_TREE = 4096;
`endif
`ifdef CLA_LEAVES_PER_TREE
  localparam int unsigned LEAVES_PER_TREE = `CLA_LEAVES_PER_TREE;
`else
  localparam int unsigned LEAVES_PER_TREE = 8192;
`endif
`ifdef CLA_RULE_SLOTS
  localparam int unsigned RULE_SLOTS = `CLA_RULE_SLOTS;
`else
  localparam int unsigned RULE_SLOTS = 49152;
`endif
`ifdef CLA_ACTIONS
  localparam int unsigned ACTIONS = `CLA_ACTIONS;
`else
  localparam int unsigned ACTIONS = 8192;
`endif

  localparam int unsigned NUM_PROFILES = 8;
  localparam int unsigned HDR_W = 512;
  localparam int unsigned KEY_MAX_W = 320;

  localparam int unsigned TREE_W = 3;
  localparam int unsigned LEVEL_W = 5;
  localparam int unsigned NODE_IDX_W = 12;
  localparam int unsigned LEAF_IDX_W = 13;
  localparam int unsigned BUCKET_W = 16;
  localparam int unsigned STAGE_W = 5;
  localparam int unsigned MASK_W = MAX_BUCKET_STAGES;
  localparam int unsigned PRIO_W = 16;
  localparam int unsigned RULE_ID_W = 16;
  localparam int unsigned ACTION_IDX_W = 13;
  localparam int unsigned ACTION_W = 64;
  localparam int unsigned FLOW_TAG_W = 32;
  localparam int unsigned PKT_LEN_W = 16;
  localparam int unsigned PROFILE_W = 3;
  localparam int unsigned FIELD_ID_W = 3;
  localparam int unsigned KEY_USER_W = PROFILE_W + 16 + 32;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned CSR_ADDR_W = 12;
  localparam int unsigned PKT_CNT_W = 40;
  localparam int unsigned BYTE_CNT_W = 48;

  // ---------------------------------------------------------------------------
  // Key layout, derived from the layout package
  // ---------------------------------------------------------------------------
  function automatic int unsigned key_field_off(input int unsigned field);
    int unsigned off;
    off = 0;
    for (int unsigned f = 0; f < field; f++) off += FIELD_W[f];
    return off;
  endfunction

  localparam int unsigned KEY_W = key_field_off(NUM_FIELDS);

  // Second operand width of a slot field: prefix length, range high or mask
  function automatic int unsigned slot_b_w(input int unsigned field);
    if (field >= NUM_FIELDS) return 0;
    if (FIELD_MATCH[field] == MATCH_PREFIX) return prefix_len_w(FIELD_W[field]);
    return FIELD_W[field];
  endfunction

  // Slot field f is {B, A} at slot_field_off(f), A (value or low) in the low bits
  function automatic int unsigned slot_field_off(input int unsigned field);
    int unsigned off;
    off = 0;
    for (int unsigned f = 0; f < field; f++) off += FIELD_W[f] + slot_b_w(f);
    return off;
  endfunction

  localparam int unsigned SLOT_MATCH_W = slot_field_off(NUM_FIELDS);
  localparam int unsigned SLOT_PRIO_OFF = SLOT_MATCH_W;
  localparam int unsigned SLOT_RULE_OFF = SLOT_PRIO_OFF + PRIO_W;
  localparam int unsigned SLOT_ACTION_OFF = SLOT_RULE_OFF + RULE_ID_W;
  localparam int unsigned SLOT_VALID_OFF = SLOT_ACTION_OFF + ACTION_IDX_W;
  localparam int unsigned SLOT_W = SLOT_VALID_OFF + 1;

  // ---------------------------------------------------------------------------
  // Table words (data bits; check bits are added by the SECDED encoder)
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CHILD_EMPTY    = 2'd0,
    CHILD_INTERNAL = 2'd1,
    CHILD_LEAF     = 2'd2,
    CHILD_RSVD     = 2'd3
  } child_e;

  // Internal node content, shared by both generations
  typedef struct packed {
    logic [2:0][FIELD_MAX_W-1:0] endpoint;
    child_e [7:0]                child_type;
    logic [2:0][FIELD_ID_W-1:0]  field_id;
    logic [1:0]                  cuts;
  } node_t;

  localparam int unsigned NODE_W = $bits(node_t);

  // Child bases of one generation
  typedef struct packed {
    logic [LEAF_IDX_W-1:0] leaf_base;
    logic [NODE_IDX_W-1:0] node_index;
    logic [LEVEL_W-1:0]    node_level;
  } base_t;

  localparam int unsigned BASE_W = $bits(base_t);

  typedef struct packed {
    logic [MASK_W-1:0]   slot_mask;
    logic [BUCKET_W-1:0] bucket;
  } leaf_t;

  localparam int unsigned LEAF_W = $bits(leaf_t);

  // Root register of one tree and generation; index is a node index or a leaf index
  typedef struct packed {
    logic                  valid;
    logic                  is_leaf;
    logic [LEVEL_W-1:0]    level;
    logic [LEAF_IDX_W-1:0] index;
  } root_t;

  localparam int unsigned ROOT_W = $bits(root_t);

  typedef struct packed {
    logic [BYTE_CNT_W-1:0] bytes;
    logic [PKT_CNT_W-1:0]  packets;
  } counter_t;

  localparam int unsigned COUNTER_W = $bits(counter_t);

  // ---------------------------------------------------------------------------
  // Derived sizes of a build
  // ---------------------------------------------------------------------------
  // Levels 0 to 2 hold roots and their near descendants; the rest is even.
  function automatic int unsigned level_depth(input int unsigned node_stages,
                                              input int unsigned level);
    int unsigned rest;
    if (level >= node_stages) return 0;
    if (level == 0) return 4;
    if (level == 1) return 32;
    if (level == 2) return 128;
    rest = NODES_PER_TREE - 4 - 32 - 128;
    return rest / (node_stages - 3);
  endfunction

  function automatic int unsigned buckets(input int unsigned num_trees,
                                          input int unsigned bucket_stages);
    return RULE_SLOTS / (num_trees * bucket_stages);
  endfunction

  // Cycles from the stamped lookup at the cla_gen output to the unit outputs
  function automatic int unsigned tree_lat(input int unsigned node_stages);
    return 1 + 3 * node_stages + 2;
  endfunction

  function automatic int unsigned bkt_lat(input int unsigned bucket_stages);
    return bucket_stages + 3;
  endfunction

  localparam int unsigned KEY_LAT = 3;
  localparam int unsigned GEN_LAT = 1;
  localparam int unsigned RES_LAT = 4;
  localparam int unsigned CTR_LAT = 4;
  localparam int unsigned OUT_LAT = 2;

  // Key accepted in cycle t gives its result in cycle t + latency when the FIFO is empty
  function automatic int unsigned latency(input int unsigned node_stages,
                                          input int unsigned bucket_stages);
    return KEY_LAT + GEN_LAT + tree_lat(node_stages) + bkt_lat(bucket_stages) + RES_LAT +
        CTR_LAT + OUT_LAT;
  endfunction

  // Cycles from a key's acceptance edge to the edge at which cla_ctr samples
  // its counter request. The request's copy is the acceptance edge's parity.
  function automatic int unsigned ctr_lookup_delay(input int unsigned node_stages,
                                                   input int unsigned bucket_stages);
    return KEY_LAT + GEN_LAT + tree_lat(node_stages) + bkt_lat(bucket_stages) + RES_LAT;
  endfunction

  // Key pipe taps: tap d holds the key d cycles after the cla_gen output
  function automatic int unsigned tree_key_tap(input int unsigned level);
    return 1 + 3 * level + 1;
  endfunction

  function automatic int unsigned bkt_key_tap(input int unsigned node_stages,
                                              input int unsigned stage);
    return tree_lat(node_stages) + stage + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Table codes of TBL_RD, of the access bus and of the error log
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    TBL_NODE    = 4'd0,
    TBL_BASE    = 4'd1,
    TBL_LEAF    = 4'd2,
    TBL_ROOT    = 4'd3,
    TBL_SLOT    = 4'd4,
    TBL_VIS     = 4'd5,
    TBL_ACTION  = 4'd6,
    TBL_OVF     = 4'd7,
    TBL_COUNTER = 4'd8
  } table_e;

  localparam int unsigned NUM_TABLES = 9;
  localparam int unsigned SYNDROME_W = 8;

  // Where a lookup met its reported table error: the first uncorrectable or
  // malformed word, else the first corrected one. The syndrome is that of the
  // lowest failing segment, zero for a malformed word.
  typedef struct packed {
    table_e                table_sel;
    logic                  gen;
    logic [LEVEL_W-1:0]    stage;
    logic [15:0]           index;
    logic [SYNDROME_W-1:0] syndrome;
  } err_loc_t;

  // ---------------------------------------------------------------------------
  // Lookup metadata carried beside the key
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FLOW_TAG_W-1:0] flow_tag;
    logic [PKT_LEN_W-1:0]  pkt_len;
    logic                  gen;
    logic                  valid;
  } meta_t;

  // Tree output to its bucket unit
  typedef struct packed {
    logic                valid;
    logic                gen;
    logic                hit;
    logic                error;
    logic                malformed;
    logic                corrected;
    err_loc_t            loc;
    logic [BUCKET_W-1:0] bucket;
    logic [MASK_W-1:0]   slot_mask;
  } tree_out_t;

  // Best candidate of one tree (or the overflow bank)
  typedef struct packed {
    logic                    valid;
    logic                    hit;
    logic                    error;
    logic                    malformed;
    logic                    corrected;
    err_loc_t                loc;
    logic [PRIO_W-1:0]       prio;
    logic [RULE_ID_W-1:0]    rule_id;
    logic [ACTION_IDX_W-1:0] action;
  } best_t;

  // ---------------------------------------------------------------------------
  // Result stream word
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [23:0]            reserved_hi;
    logic [PKT_CNT_W-1:0]   hit_count;
    logic [ACTION_W-1:0]    action;
    logic [FLOW_TAG_W-1:0]  flow_tag;
    logic [7:0]             reserved_mid;
    logic [RULE_ID_W-1:0]   rule_id;
    logic [4:0]             reserved_lo;
    logic                   gen;
    logic                   error;
    logic                   match;
  } result_t;

  localparam int unsigned RESULT_W = $bits(result_t);

  // ---------------------------------------------------------------------------
  // Descriptors and completions
  // ---------------------------------------------------------------------------
  localparam int unsigned DESC_BYTES = 128;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned RDBK_BYTES = 64;
  localparam int unsigned DATA_A_W = 512;
  localparam int unsigned DATA_B_W = 64;

  typedef enum logic [7:0] {
    OP_NOP     = 8'h00,
    OP_NODE_WR = 8'h01,
    OP_LEAF_WR = 8'h02,
    OP_RULE_WR = 8'h03,
    OP_ROOT_WR = 8'h04,
    OP_OVF_WR  = 8'h05,
    OP_ACT_WR  = 8'h06,
    OP_COMMIT  = 8'h07,
    OP_CTR_RD  = 8'h08,
    OP_TBL_RD  = 8'h09
  } opcode_e;

  typedef enum logic [7:0] {
    ST_OK        = 8'h00,
    ST_OPCODE    = 8'h01,
    ST_RANGE     = 8'h02,
    ST_LIVE_GEN  = 8'h03,
    ST_NOT_BUILT = 8'h04
  } status_e;

  // Descriptor header, bits [127:0] of the descriptor
  typedef struct packed {
    logic [63:0]          rdbk_addr;
    logic [15:0]          reserved_3;
    logic [15:0]          index;
    logic [6:0]           reserved_2;
    logic [LEVEL_W-1:0]   stage;
    table_e               table_sel;
    logic                 reserved_1;
    logic                 clear;
    logic                 write_b;
    logic                 write_a;
    logic                 gen;
    logic [TREE_W-1:0]    tree;
    opcode_e              opcode;
  } desc_hdr_t;

  // Completion, 16 bytes
  typedef struct packed {
    logic [BYTE_CNT_W-1:0] bytes;
    logic [PKT_CNT_W-1:0]  packets;
    logic [5:0]            reserved;
    logic                  ecc_uncorrectable;
    logic                  ecc_corrected;
    status_e               status;
    opcode_e               opcode;
    logic [15:0]           desc_index;
  } cpl_t;

  // ---------------------------------------------------------------------------
  // Access bus: one table operation to one unit
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    INJECT_NONE   = 2'd0,
    INJECT_SINGLE = 2'd1,
    INJECT_DOUBLE = 2'd2
  } inject_e;

  typedef struct packed {
    logic [DATA_A_W-1:0] data_a;
    logic [DATA_B_W-1:0] data_b;
    inject_e             inject;
    logic [15:0]         index;
    logic [LEVEL_W-1:0]  stage;
    logic                gen;
    logic                write_b;
    logic                write_a;
    logic                read;
    logic                clear;
    logic                scrub;
    table_e              table_sel;
  } acc_op_t;

  // Counter unit: the stage field selects the copy, or both for a CTR_RD
  localparam logic [LEVEL_W-1:0] CTR_COPY_A = LEVEL_W'(0);
  localparam logic [LEVEL_W-1:0] CTR_COPY_B = LEVEL_W'(1);
  localparam logic [LEVEL_W-1:0] CTR_BOTH = LEVEL_W'(2);

  typedef struct packed {
    logic [DATA_A_W-1:0]   data;
    logic [SYNDROME_W-1:0] syndrome;
    logic                  cancelled;
    logic                  uncorrectable;
    logic                  corrected;
  } acc_ret_t;

  // Table unit numbers on the access bus: trees, bucket units, actions,
  // counters, overflow bank
  function automatic int unsigned num_units(input int unsigned num_trees);
    return 2 * num_trees + 3;
  endfunction

  function automatic int unsigned action_unit(input int unsigned num_trees);
    return 2 * num_trees;
  endfunction

  function automatic int unsigned ctr_unit(input int unsigned num_trees);
    return 2 * num_trees + 1;
  endfunction

  function automatic int unsigned ovf_unit(input int unsigned num_trees);
    return 2 * num_trees + 2;
  endfunction

  localparam int unsigned UNIT_W = 5;

  // One host operation handed from the command engine to cla_gen
  typedef struct packed {
    logic               commit;
    logic [UNIT_W-1:0]  unit;
    acc_op_t            op;
  } host_op_t;

  // Result FIFO depth: next power of two at or above latency plus credit loop plus one
  localparam int unsigned CREDIT_LOOP = 3;

  function automatic int unsigned result_fifo_depth(input int unsigned node_stages,
                                                    input int unsigned bucket_stages);
    int unsigned depth;
    depth = 1;
    while (depth < latency(node_stages, bucket_stages) + CREDIT_LOOP + 1) depth = depth * 2;
    return depth;
  endfunction

  // Key profile entry of one layout field
  typedef struct packed {
    logic [7:0] width;
    logic [8:0] offset;
  } profile_field_t;

  typedef profile_field_t [MAX_FIELDS-1:0] profile_t;

  // Error log entry
  typedef enum logic [7:0] {
    LOG_DESC_OPCODE   = 8'h01,
    LOG_DESC_RANGE    = 8'h02,
    LOG_DESC_LIVE_GEN = 8'h03,
    LOG_FETCH_AXI     = 8'h06,
    LOG_CPL_AXI       = 8'h07,
    LOG_RDBK_AXI      = 8'h08,
    LOG_LOOKUP_ECC    = 8'h10,
    LOG_LOOKUP_BAD    = 8'h11,
    LOG_ACTION_ECC    = 8'h12,
    LOG_LOOKUP_CORR   = 8'h13,
    LOG_COUNTER_ECC   = 8'h14,
    LOG_READ_ECC      = 8'h20,
    LOG_READ_CORR     = 8'h21,
    LOG_SCRUB_CORR    = 8'h30,
    LOG_SCRUB_ECC     = 8'h31
  } log_code_e;

  typedef struct packed {
    logic [SYNDROME_W-1:0] syndrome;
    logic [15:0]        desc_index;
    logic [15:0]        index;
    logic [1:0]         reserved_lo;
    logic               gen;
    logic [LEVEL_W-1:0] stage;
    table_e             table_sel;
    logic [3:0]         tree;
    log_code_e          code;
  } log_entry_t;

  // One ECC event for the per-table counts
  typedef struct packed {
    logic   valid;
    logic   uncorrectable;
    table_e table_sel;
  } ecc_event_t;

  // Outcome of one scrub operation, from cla_gen to the scrubber
  typedef struct packed {
    logic [UNIT_W-1:0]     unit;
    logic                  cancelled;
    logic                  corrected;
    logic                  uncorrectable;
    logic [SYNDROME_W-1:0] syndrome;
  } scrub_done_t;

  // Overflow readback: the slot word, then the visibility bits of both generations
  localparam int unsigned OVF_VIS_OFF = SLOT_W;

endpackage
