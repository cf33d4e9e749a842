// cla_top around a netlist of the block (module cla_top_netlist), for the
// top-level testbench, with a check that every control output is known from
// the first clock edge in reset on
module cla_top
  import cla_pkg::*;
  import cla_layout_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned OVF_ENTRIES   = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_key_tvalid,
    output logic                  o_key_tready,
    input  logic [     HDR_W-1:0] i_key_tdata,
    input  logic [KEY_USER_W-1:0] i_key_tuser,

    output logic                o_res_tvalid,
    input  logic                i_res_tready,
    output logic [RESULT_W-1:0] o_res_tdata,

    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,
    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic                  i_csr_wvalid,
    output logic                  o_csr_wready,
    input  logic [          31:0] i_csr_wdata,
    input  logic [           3:0] i_csr_wstrb,
    output logic                  o_csr_bvalid,
    input  logic                  i_csr_bready,
    output logic [           1:0] o_csr_bresp,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,
    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    output logic                  o_csr_rvalid,
    input  logic                  i_csr_rready,
    output logic [          31:0] o_csr_rdata,
    output logic [           1:0] o_csr_rresp,

    output logic o_irq
);

  cla_top_netlist u_netlist (.*);

  // Control outputs. WLAST belongs to the write data beat and is known only
  // with WVALID, because its beat counter has no reset (as in the RTL).
  logic [12:0] controls;
  assign controls = {
    o_key_tready,
    o_res_tvalid,
    o_axi_awvalid,
    o_axi_wvalid,
    o_axi_bready,
    o_axi_arvalid,
    o_axi_rready,
    o_csr_awready,
    o_csr_wready,
    o_csr_bvalid,
    o_csr_arready,
    o_csr_rvalid,
    o_irq
  };

  logic   reset_seen;
  longint checked_edges;
  longint unknown_edges;

  initial begin
    reset_seen    = 1'b0;
    checked_edges = 0;
    unknown_edges = 0;
  end

  // One clock edge in reset sets every control register, so the outputs
  // must be known from the next edge on, in reset and after it
  always @(posedge i_clk) begin
    if (reset_seen) begin
      checked_edges++;
      if ($isunknown(controls) || (o_axi_wvalid && $isunknown(o_axi_wlast))) begin
        unknown_edges++;
        if (unknown_edges <= 10) begin
          $error("control output unknown: %b, wlast %b (rst_n %b)", controls, o_axi_wlast, i_rst_n);
        end
      end
    end
    if (i_rst_n === 1'b0) reset_seen = 1'b1;
  end

  final begin
    $display("control outputs: %0d edges checked, %0d with an unknown value", checked_edges,
             unknown_edges);
    if (checked_edges == 0) $error("control outputs never checked");
  end

endmodule
