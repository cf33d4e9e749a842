// Formal stand-in for the command engine: free operations at its cla_gen port
//
// The script turns every undriven free_ and op_free wire into a free input.
// The AXI side and the register inputs are left unread.
module cla_upd
  import cla_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned OVF_ENTRIES   = 256
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Host memory
    output logic       [            3:0] o_axi_awid,
    output logic       [           63:0] o_axi_awaddr,
    output logic       [            7:0] o_axi_awlen,
    output logic       [            2:0] o_axi_awsize,
    output logic       [            1:0] o_axi_awburst,
    output logic                         o_axi_awvalid,
    input  logic                         i_axi_awready,
    output logic       [          127:0] o_axi_wdata,
    output logic       [           15:0] o_axi_wstrb,
    output logic                         o_axi_wlast,
    output logic                         o_axi_wvalid,
    input  logic                         i_axi_wready,
    input  logic       [            3:0] i_axi_bid,
    input  logic       [            1:0] i_axi_bresp,
    input  logic                         i_axi_bvalid,
    output logic                         o_axi_bready,
    output logic       [            3:0] o_axi_arid,
    output logic       [           63:0] o_axi_araddr,
    output logic       [            7:0] o_axi_arlen,
    output logic       [            2:0] o_axi_arsize,
    output logic       [            1:0] o_axi_arburst,
    output logic                         o_axi_arvalid,
    input  logic                         i_axi_arready,
    input  logic       [            3:0] i_axi_rid,
    input  logic       [          127:0] i_axi_rdata,
    input  logic       [            1:0] i_axi_rresp,
    input  logic                         i_axi_rlast,
    input  logic                         i_axi_rvalid,
    output logic                         o_axi_rready,
    // cla_gen
    output logic                         o_op_valid,
    input  logic                         i_op_ready,
    output host_op_t                     o_op,
    input  logic                         i_done_valid,
    input  acc_ret_t                     i_done,
    output logic                         o_host_pending,
    input  logic                         i_gen,
    input  logic                         i_clear_done,
    // Registers
    input  logic                         i_ring_en,
    input  logic                         i_resume,
    input  logic       [           63:0] i_cmd_base,
    input  logic       [           15:0] i_cmd_size,
    input  logic       [           15:0] i_cmd_prod,
    input  logic       [           15:0] i_cmd_cons,
    input  logic       [           63:0] i_cpl_base,
    input  logic       [           15:0] i_cpl_size,
    input  logic       [           15:0] i_cpl_prod,
    input  logic       [           15:0] i_cpl_cons,
    input  logic       [            1:0] i_ecc_inject,
    output logic                         o_inject_clear,
    output logic                         o_cmd_cons_inc,
    output logic                         o_cpl_prod_inc,
    output logic                         o_halt,
    output logic                         o_halted,
    output logic       [            7:0] o_halt_code,
    output logic                         o_busy,
    output logic       [CPL_BYTES*8-1:0] o_saved_cpl,
    output logic                         o_read_corr,
    output logic                         o_read_uncorr,
    output logic                         o_log_valid,
    output log_entry_t                   o_log,
    output ecc_event_t                   o_event
);

  // Operations: free, held until taken, never a scrub, and a write of
  // per-generation storage tagged with the generation that will be N when
  // it runs, counting the COMMITs handed over before it
  localparam int unsigned NUM_UNITS = num_units(NUM_TREES);

  logic     op_free_valid;
  host_op_t op_free;
  logic     op_valid_r;
  host_op_t op_held_r;
  logic     ring_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) op_valid_r <= 1'b0;
    else if (!op_valid_r || i_op_ready) op_valid_r <= op_free_valid && i_clear_done;
  end

  always_ff @(posedge i_clk) begin
    if (!op_valid_r || i_op_ready) op_held_r <= op_free;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ring_gen_r <= 1'b0;
    else if (op_valid_r && i_op_ready && o_op.commit) ring_gen_r <= ~ring_gen_r;
  end

  always_comb begin
    o_op          = op_held_r;
    o_op.op.scrub = 1'b0;
    if (32'(op_held_r.unit) >= NUM_UNITS) o_op.unit = '0;
    if (op_held_r.op.write_b) o_op.op.gen = ~ring_gen_r;
  end

  assign o_op_valid = op_valid_r;

  // Everything else the engine drives is free too
  logic                         free_pending;
  logic       [           63:0] free_axi_awaddr;
  logic                         free_axi_awvalid;
  logic       [          127:0] free_axi_wdata;
  logic                         free_axi_wlast;
  logic                         free_axi_wvalid;
  logic                         free_axi_bready;
  logic       [           63:0] free_axi_araddr;
  logic                         free_axi_arvalid;
  logic                         free_axi_rready;
  logic       [            7:0] free_strobes;
  logic       [            7:0] free_halt_code;
  logic       [CPL_BYTES*8-1:0] free_saved_cpl;
  logic                         free_log_valid;
  log_entry_t                   free_log;
  ecc_event_t                   free_event;

  assign o_host_pending = free_pending;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = free_axi_awaddr;
  assign o_axi_awlen = '0;
  assign o_axi_awsize = 3'd4;
  assign o_axi_awburst = 2'd1;
  assign o_axi_awvalid = free_axi_awvalid;
  assign o_axi_wdata = free_axi_wdata;
  assign o_axi_wstrb = '1;
  assign o_axi_wlast = free_axi_wlast;
  assign o_axi_wvalid = free_axi_wvalid;
  assign o_axi_bready = free_axi_bready;
  assign o_axi_arid = '0;
  assign o_axi_araddr = free_axi_araddr;
  assign o_axi_arlen = '0;
  assign o_axi_arsize = 3'd4;
  assign o_axi_arburst = 2'd1;
  assign o_axi_arvalid = free_axi_arvalid;
  assign o_axi_rready = free_axi_rready;
  assign {o_inject_clear, o_cmd_cons_inc, o_cpl_prod_inc, o_halt, o_halted, o_busy,
          o_read_corr, o_read_uncorr} = free_strobes;
  assign o_halt_code = free_halt_code;
  assign o_saved_cpl = free_saved_cpl;
  assign o_log_valid = free_log_valid;
  assign o_log = free_log;
  assign o_event = free_event;

endmodule
