// AXI4-Lite master for the CSR port
module cla_tb_csr
  import cla_tb_env_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_awvalid,
    input  logic        i_awready,
    output logic [11:0] o_awaddr,
    output logic        o_wvalid,
    input  logic        i_wready,
    output logic [31:0] o_wdata,
    output logic [ 3:0] o_wstrb,
    input  logic        i_bvalid,
    output logic        o_bready,
    input  logic [ 1:0] i_bresp,
    output logic        o_arvalid,
    input  logic        i_arready,
    output logic [11:0] o_araddr,
    input  logic        i_rvalid,
    output logic        o_rready,
    input  logic [31:0] i_rdata,
    input  logic [ 1:0] i_rresp
);

  localparam int TIMEOUT = 2000;
  localparam bit [1:0] RESP_ABORT = 2'b11;

  bit busy = 1'b0;
  int timeouts;

  initial begin
    o_awvalid = 1'b0;
    o_wvalid  = 1'b0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_rready  = 1'b0;
    o_awaddr  = '0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_araddr  = '0;
  end

  task automatic acquire();
    while (busy) @(posedge i_clk);
    busy = 1'b1;
  endtask

  // The nonblocking assignments of one time step are applied by Verilator in
  // the order of their places in the code, not the order in which they ran. Each
  // pin is therefore assigned at most once per time step: a transfer that
  // ends normally has already dropped its valid at the handshake, and one cut
  // short drops its pins and holds the port for one more clock, so the next
  // caller cannot raise a valid in the same step.
  task automatic release_port(input bit aborted);
    if (aborted) begin
      o_awvalid <= 1'b0;
      o_wvalid  <= 1'b0;
      o_bready  <= 1'b0;
      o_arvalid <= 1'b0;
      o_rready  <= 1'b0;
      @(posedge i_clk);
    end
    busy = 1'b0;
  endtask

  // A transfer cut short by reset or a timeout answers RESP_ABORT
  task automatic write_strb(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                            output bit [1:0] resp);
    bit aw_done;
    bit w_done;
    bit answered;
    int wait_cycles;
    acquire();
    o_awvalid <= 1'b1;
    o_awaddr  <= addr;
    o_wvalid  <= 1'b1;
    o_wdata   <= data;
    o_wstrb   <= strb;
    aw_done = 1'b0;
    w_done = 1'b0;
    answered = 1'b0;
    resp = RESP_ABORT;
    wait_cycles = 0;
    while (!(aw_done && w_done)) begin
      @(posedge i_clk);
      if (!i_rst_n || wait_cycles++ > TIMEOUT) break;
      if (o_awvalid && i_awready) begin
        aw_done = 1'b1;
        o_awvalid <= 1'b0;
      end
      if (o_wvalid && i_wready) begin
        w_done = 1'b1;
        o_wvalid <= 1'b0;
      end
    end
    if (aw_done && w_done) begin
      o_bready <= 1'b1;
      forever begin
        @(posedge i_clk);
        if (!i_rst_n || wait_cycles++ > TIMEOUT) break;
        if (i_bvalid && o_bready) begin
          resp = i_bresp;
          answered = 1'b1;
          break;
        end
      end
    end
    if (wait_cycles > TIMEOUT) begin
      timeouts++;
      tb_env::protocol(1'b0, $sformatf("CSR write to 0x%03h got no answer", addr));
    end
    if (answered) o_bready <= 1'b0;
    release_port(!answered);
  endtask

  task automatic write(input bit [11:0] addr, input bit [31:0] data, output bit [1:0] resp);
    write_strb(addr, data, 4'hf, resp);
  endtask

  // A write and a read offered in the same cycle, so that the block may take
  // both at one edge
  task automatic write_read(input bit [11:0] write_addr, input bit [31:0] write_data,
                            input bit [11:0] read_addr, output bit [31:0] read_data,
                            output bit [1:0] write_resp, output bit [1:0] read_resp);
    bit aw_done;
    bit w_done;
    bit b_done;
    bit r_done;
    int wait_cycles;
    acquire();
    o_awvalid <= 1'b1;
    o_awaddr  <= write_addr;
    o_wvalid  <= 1'b1;
    o_wdata   <= write_data;
    o_wstrb   <= 4'hf;
    o_arvalid <= 1'b1;
    o_araddr  <= read_addr;
    {aw_done, w_done, b_done, r_done} = '0;
    write_resp = RESP_ABORT;
    read_resp = RESP_ABORT;
    read_data = '0;
    wait_cycles = 0;
    while (!(b_done && r_done)) begin
      @(posedge i_clk);
      if (!i_rst_n || wait_cycles++ > TIMEOUT) break;

      // Write channels
      if (o_awvalid && i_awready) begin
        aw_done = 1'b1;
        o_awvalid <= 1'b0;
      end
      if (o_wvalid && i_wready) begin
        w_done = 1'b1;
        o_wvalid <= 1'b0;
      end
      if (o_bready && i_bvalid) begin
        b_done = 1'b1;
        write_resp = i_bresp;
        o_bready <= 1'b0;
      end else if (aw_done && w_done && !b_done && !o_bready) begin
        o_bready <= 1'b1;
      end

      // Read channels
      if (o_arvalid && i_arready) begin
        o_arvalid <= 1'b0;
        o_rready  <= 1'b1;
      end
      if (o_rready && i_rvalid) begin
        r_done = 1'b1;
        read_data = i_rdata;
        read_resp = i_rresp;
        o_rready <= 1'b0;
      end
    end
    if (wait_cycles > TIMEOUT) begin
      timeouts++;
      tb_env::protocol(1'b0, $sformatf("CSR write to 0x%03h and read of 0x%03h got no answer",
                                       write_addr, read_addr));
    end
    release_port(!(b_done && r_done));
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bit answered;
    int wait_cycles;
    acquire();
    o_arvalid <= 1'b1;
    o_araddr  <= addr;
    resp = RESP_ABORT;
    answered = 1'b0;
    data = '0;
    wait_cycles = 0;
    forever begin
      @(posedge i_clk);
      if (!i_rst_n || wait_cycles++ > TIMEOUT) break;
      if (o_arvalid && i_arready) begin
        o_arvalid <= 1'b0;
        o_rready  <= 1'b1;
      end
      if (i_rvalid && o_rready) begin
        data = i_rdata;
        resp = i_rresp;
        answered = 1'b1;
        break;
      end
    end
    if (wait_cycles > TIMEOUT) begin
      timeouts++;
      tb_env::protocol(1'b0, $sformatf("CSR read of 0x%03h got no answer", addr));
    end
    if (answered) o_rready <= 1'b0;
    release_port(!answered);
  endtask

endmodule
