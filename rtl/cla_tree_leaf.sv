// Leaf read at the end of a tree: SRAM read and syndrome, then correction,
// the bucket range check and the registered tree output
module cla_tree_leaf
  import cla_pkg::*;
  import cla_ecc_pkg::*;
  import cla_tree_pkg::*;
#(
    parameter  int unsigned NUM_TREES     = 4,
    parameter  int unsigned BUCKET_STAGES = 8,
    localparam int unsigned LEAF_WORD_W   = ecc_word_w(LEAF_W)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  walk_t                       i_walk,
    output tree_out_t                   o_out,
    input  logic                        i_clear,
    input  logic      [ LEAF_IDX_W-1:0] i_clear_addr,
    input  logic                        i_acc_valid,
    input  logic                        i_acc_write,
    input  logic      [ LEAF_IDX_W-1:0] i_acc_index,
    input  logic      [LEAF_WORD_W-1:0] i_acc_word,
    output logic                        o_acc_applied,
    output logic      [     LEAF_W-1:0] o_leaf_data,
    output logic                        o_leaf_corrected,
    output logic                        o_leaf_uncorrectable,
    output logic      [ SYNDROME_W-1:0] o_leaf_syndrome
);

  localparam int unsigned BUCKETS = buckets(NUM_TREES, BUCKET_STAGES);
  localparam int unsigned LEAF_CHECK_W = ecc_check_w(LEAF_W);
  localparam int unsigned LEAF_ADDR_W = LEAVES_PER_TREE > 1 ? $clog2(LEAVES_PER_TREE) : 1;
  localparam logic [MASK_W-1:0] STAGE_MASK = MASK_W'((32'd1 << BUCKET_STAGES) - 1);

  // SRAM port
  logic                   lookup_read;
  logic                   leaf_cs;
  logic                   leaf_we;
  // A build with fewer leaves reads only the low bits of the index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ LEAF_IDX_W-1:0] leaf_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LEAF_WORD_W-1:0] leaf_wdata;
  logic [LEAF_WORD_W-1:0] leaf_rdata;

  assign lookup_read = i_walk.valid && i_walk.kind == WALK_LEAF;
  assign o_acc_applied = i_acc_valid && !lookup_read;

  assign leaf_cs = i_clear || lookup_read || o_acc_applied;
  assign leaf_we = i_clear || (o_acc_applied && i_acc_write);
  assign leaf_addr = i_clear ? i_clear_addr : lookup_read ? i_walk.index : i_acc_index;
  assign leaf_wdata = i_clear ? '0 : i_acc_word;

  cla_ram_sp #(
      .WIDTH(LEAF_WORD_W),
      .DEPTH(LEAVES_PER_TREE)
  ) u_leaf_ram (
      .i_clk  (i_clk),
      .i_cs   (leaf_cs),
      .i_we   (leaf_we),
      .i_addr (leaf_addr[LEAF_ADDR_W-1:0]),
      .i_wdata(leaf_wdata),
      .o_rdata(leaf_rdata)
  );

  // Cycle 1: read and syndrome
  logic                     valid_1_r;
  logic                     gen_1_r;
  walk_e                    kind_1_r;
  logic                     malformed_1_r;
  logic                     corrected_1_r;
  logic  [  LEAF_IDX_W-1:0] index_1_r;
  walk_loc_t                loc_1_r;
  logic                     leaf_read_r;
  logic  [LEAF_CHECK_W-1:0] leaf_syndrome;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r     <= 1'b0;
      gen_1_r       <= 1'b0;
      kind_1_r      <= WALK_MISS;
      malformed_1_r <= 1'b0;
      corrected_1_r <= 1'b0;
      leaf_read_r   <= 1'b0;
    end else begin
      valid_1_r     <= i_walk.valid;
      gen_1_r       <= i_walk.gen;
      kind_1_r      <= i_walk.kind;
      malformed_1_r <= i_walk.malformed;
      corrected_1_r <= i_walk.corrected;
      leaf_read_r   <= leaf_cs && !leaf_we;
    end
  end

  always_ff @(posedge i_clk) begin
    index_1_r <= i_walk.index;
    loc_1_r   <= i_walk.loc;
  end

  cla_ecc_syn #(
      .DATA_W(LEAF_W)
  ) u_leaf_syn (
      .i_word    (leaf_rdata),
      .o_syndrome(leaf_syndrome)
  );

  // Cycle 2: correction and bucket check
  logic                     valid_2_r;
  logic                     gen_2_r;
  walk_e                    kind_2_r;
  logic                     malformed_2_r;
  logic                     corrected_2_r;
  logic  [  LEAF_IDX_W-1:0] index_2_r;
  walk_loc_t                loc_2_r;
  logic  [ LEAF_WORD_W-1:0] leaf_word_r;
  logic  [LEAF_CHECK_W-1:0] leaf_syndrome_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_2_r     <= 1'b0;
      gen_2_r       <= 1'b0;
      kind_2_r      <= WALK_MISS;
      malformed_2_r <= 1'b0;
      corrected_2_r <= 1'b0;
    end else begin
      valid_2_r     <= valid_1_r;
      gen_2_r       <= gen_1_r;
      kind_2_r      <= kind_1_r;
      malformed_2_r <= malformed_1_r;
      corrected_2_r <= corrected_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    index_2_r <= index_1_r;
    loc_2_r   <= loc_1_r;
  end

  always_ff @(posedge i_clk) begin
    if (leaf_read_r) begin
      leaf_word_r     <= leaf_rdata;
      leaf_syndrome_r <= leaf_syndrome;
    end
  end

  cla_ecc_fix #(
      .DATA_W(LEAF_W)
  ) u_leaf_fix (
      .i_word         (leaf_word_r),
      .i_syndrome     (leaf_syndrome_r),
      .o_data         (o_leaf_data),
      .o_corrected    (o_leaf_corrected),
      .o_uncorrectable(o_leaf_uncorrectable)
  );

  assign o_leaf_syndrome = first_syndrome(LEAF_W, 64'(leaf_syndrome_r));

  leaf_t     leaf;
  walk_loc_t leaf_loc;
  tree_out_t out;

  assign leaf = leaf_t'(o_leaf_data);

  always_comb begin
    leaf_loc          = '0;
    leaf_loc.word     = LOC_LEAF;
    leaf_loc.index    = index_2_r;
    leaf_loc.syndrome = o_leaf_syndrome;
  end

  always_comb begin
    out = '0;
    if (valid_2_r) begin
      out.valid = 1'b1;
      out.gen = gen_2_r;
      out.corrected = corrected_2_r;
      if (corrected_2_r) out.loc = err_loc(loc_2_r, gen_2_r);
      case (kind_2_r)
        WALK_LEAF: begin
          out.corrected = corrected_2_r || o_leaf_corrected;
          if (!corrected_2_r && o_leaf_corrected) out.loc = err_loc(leaf_loc, 1'b0);
          if (o_leaf_uncorrectable || leaf.bucket >= BUCKET_W'(BUCKETS)) begin
            out.error = 1'b1;
            out.malformed = !o_leaf_uncorrectable;
            out.loc = err_loc(leaf_loc, 1'b0);
            if (!o_leaf_uncorrectable) out.loc.syndrome = '0;
          end else begin
            out.hit = 1'b1;
            out.bucket = leaf.bucket;
            out.slot_mask = leaf.slot_mask & STAGE_MASK;
          end
        end
        WALK_ERROR: begin
          out.error = 1'b1;
          out.malformed = malformed_2_r;
          out.loc = err_loc(loc_2_r, gen_2_r);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_out <= '0;
    end else begin
      o_out <= out;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Every node walk ends at or before the last level
  a_walk_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk.valid |-> i_walk.kind != WALK_NODE);

  // Only node walks carry a level or a read
  a_no_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk.valid |-> i_walk.level == '0 && !i_walk.read_here);

  a_no_clear_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> !lookup_read && !i_acc_valid);

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_out));
`endif

endmodule
