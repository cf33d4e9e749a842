// Walk state of a lookup between the levels of one tree
package cla_tree_pkg;
  import cla_pkg::*;
  import cla_ecc_pkg::*;

  typedef enum logic [1:0] {
    WALK_NODE  = 2'd0,
    WALK_LEAF  = 2'd1,
    WALK_MISS  = 2'd2,
    WALK_ERROR = 2'd3
  } walk_e;

  // Word of a tree that a walk reports, kept short in the walk and widened
  // to err_loc_t at the leaf
  typedef enum logic [1:0] {
    LOC_ROOT = 2'd0,
    LOC_NODE = 2'd1,
    LOC_BASE = 2'd2,
    LOC_LEAF = 2'd3
  } loc_word_e;

  typedef struct packed {
    loc_word_e             word;
    logic [LEVEL_W-1:0]    level;
    logic [LEAF_IDX_W-1:0] index;
    logic [SYNDROME_W-1:0] syndrome;
  } walk_loc_t;

  // A node walk names its next internal node by level and index, a leaf walk
  // its leaf by index. Missed and failed lookups pass the rest as no-ops.
  //
  // read_here is set when the walk reads its node at the level it enters. It
  // repeats what valid, kind and level say, but it is decoded a level ahead,
  // because the child select leaves the next level no time to compare.
  //
  // loc is the failing word of an error walk, else the first corrected word
  // when corrected is set, else zero.
  typedef struct packed {
    logic                  valid;
    logic                  gen;
    walk_e                 kind;
    logic                  malformed;
    logic                  corrected;
    logic                  read_here;
    logic [LEVEL_W-1:0]    level;
    logic [LEAF_IDX_W-1:0] index;
    walk_loc_t             loc;
  } walk_t;

  // Endpoint compare width of one cycle
  localparam int unsigned CHUNK_W = 32;

  // Node words in a level of a build
  function automatic logic [LEAF_IDX_W-1:0] level_size(input int unsigned node_stages,
                                                       input logic [LEVEL_W-1:0] level);
    logic [LEAF_IDX_W-1:0] size;
    size = '0;
    for (int unsigned l = 0; l < MAX_NODE_STAGES; l++) begin
      if (level == LEVEL_W'(l)) size = LEAF_IDX_W'(level_depth(node_stages, l));
    end
    return size;
  endfunction

  // Syndrome of the lowest segment with a nonzero syndrome, from the check
  // field layout of a data_w-bit word
  function automatic logic [SYNDROME_W-1:0] first_syndrome(input int unsigned data_w,
                                                           input logic [63:0] syndrome);
    logic [SYNDROME_W-1:0] first;
    logic [SYNDROME_W-1:0] segment;
    first = '0;
    for (int s = int'(ecc_segments(data_w)) - 1; s >= 0; s--) begin
      segment = SYNDROME_W'((syndrome >> ecc_check_off(data_w, s)) &
                            ((64'd1 << ecc_seg_check_w(ecc_seg_data_w(data_w, s))) - 1));
      if (segment != '0) first = segment;
    end
    return first;
  endfunction

  function automatic err_loc_t err_loc(input walk_loc_t loc, input logic gen);
    err_loc_t wide;
    wide = '0;
    case (loc.word)
      LOC_ROOT: wide.table_sel = TBL_ROOT;
      LOC_NODE: wide.table_sel = TBL_NODE;
      LOC_BASE: wide.table_sel = TBL_BASE;
      default:  wide.table_sel = TBL_LEAF;
    endcase
    wide.gen      = (loc.word == LOC_ROOT || loc.word == LOC_BASE) && gen;
    wide.stage    = loc.level;
    wide.index    = 16'(loc.index);
    wide.syndrome = loc.syndrome;
    return wide;
  endfunction

endpackage
