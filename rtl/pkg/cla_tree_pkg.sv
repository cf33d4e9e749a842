// Walk state of a lookup between the levels of one tree
package cla_tree_pkg;
  import cla_pkg::*;

  typedef enum logic [1:0] {
    WALK_NODE  = 2'd0,
    WALK_LEAF  = 2'd1,
    WALK_MISS  = 2'd2,
    WALK_ERROR = 2'd3
  } walk_e;

  // A node walk names its next internal node by level and index, a leaf walk
  // its leaf by index. Missed and failed lookups pass the rest as no-ops.
  //
  // read_here is set when the walk reads its node at the level it enters. It
  // repeats what valid, kind and level say, but it is decoded a level ahead,
  // because the child select leaves the next level no time to compare.
  typedef struct packed {
    logic                  valid;
    logic                  gen;
    walk_e                 kind;
    logic                  malformed;
    logic                  corrected;
    logic                  read_here;
    logic [LEVEL_W-1:0]    level;
    logic [LEAF_IDX_W-1:0] index;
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

endpackage
