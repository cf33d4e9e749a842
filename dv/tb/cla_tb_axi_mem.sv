// Host memory behind an AXI4 slave: sparse bytes, programmable latency and
// error responses
module cla_tb_axi_mem
  import cla_tb_env_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [  3:0] i_awid,
    input  logic [ 63:0] i_awaddr,
    input  logic [  7:0] i_awlen,
    input  logic [  2:0] i_awsize,
    input  logic [  1:0] i_awburst,
    input  logic         i_awvalid,
    output logic         o_awready,
    input  logic [127:0] i_wdata,
    input  logic [ 15:0] i_wstrb,
    input  logic         i_wlast,
    input  logic         i_wvalid,
    output logic         o_wready,
    output logic [  3:0] o_bid,
    output logic [  1:0] o_bresp,
    output logic         o_bvalid,
    input  logic         i_bready,
    input  logic [  3:0] i_arid,
    input  logic [ 63:0] i_araddr,
    input  logic [  7:0] i_arlen,
    input  logic [  2:0] i_arsize,
    input  logic [  1:0] i_arburst,
    input  logic         i_arvalid,
    output logic         o_arready,
    output logic [  3:0] o_rid,
    output logic [127:0] o_rdata,
    output logic [  1:0] o_rresp,
    output logic         o_rlast,
    output logic         o_rvalid,
    input  logic         i_rready
);

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  typedef struct {
    bit [63:0] addr;
    int beats;
    longint due;
    bit [1:0] resp;
  } burst_t;

  typedef struct {
    bit [63:0] low;
    bit [63:0] high;
    bit is_write;
    bit [1:0] resp;
    int count;  // hits left, -1 for ever
  } error_rule_t;

  // Settings
  int read_latency = 4;
  int write_latency = 2;
  int ready_pct = 100;
  int read_error_burst = 0;  // n-th read burst from now answers read_error_resp
  bit [1:0] read_error_resp = RESP_SLVERR;
  int write_error_burst = 0;
  bit [1:0] write_error_resp = RESP_SLVERR;
  error_rule_t error_rules[$];

  // Contents and statistics
  bit [7:0] mem[bit [63:0]];
  longint read_bursts;
  longint write_bursts;
  longint error_responses;

  burst_t aw_queue[$];
  burst_t b_queue[$];
  burst_t r_queue[$];
  bit [127:0] w_data[$];
  bit w_last[$];
  int r_beat;

  // Backdoor
  function automatic void write_byte(bit [63:0] addr, bit [7:0] value);
    mem[addr] = value;
  endfunction

  function automatic bit [7:0] read_byte(bit [63:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic void write_block(bit [63:0] addr, bit [1023:0] bits, int bytes);
    for (int i = 0; i < bytes; i++) mem[addr+i] = bits[8*i+:8];
  endfunction

  function automatic bit [1023:0] read_block(bit [63:0] addr, int bytes);
    bit [1023:0] bits;
    bits = '0;
    for (int i = 0; i < bytes; i++) bits[8*i+:8] = read_byte(addr + i);
    return bits;
  endfunction

  function automatic void add_error(bit [63:0] low, bit [63:0] high, bit is_write, bit [1:0] resp,
                                    int count);
    error_rule_t rule;
    rule.low = low;
    rule.high = high;
    rule.is_write = is_write;
    rule.resp = resp;
    rule.count = count;
    error_rules.push_back(rule);
  endfunction

  function automatic void clear_errors();
    error_rules.delete();
    read_error_burst  = 0;
    write_error_burst = 0;
  endfunction

  function automatic bit [1:0] burst_resp(bit [63:0] addr, int beats, bit is_write);
    bit [1:0] resp;
    resp = RESP_OKAY;
    if (is_write && write_error_burst > 0) begin
      write_error_burst--;
      if (write_error_burst == 0) resp = write_error_resp;
    end
    if (!is_write && read_error_burst > 0) begin
      read_error_burst--;
      if (read_error_burst == 0) resp = read_error_resp;
    end
    foreach (error_rules[i]) begin
      if (error_rules[i].is_write != is_write || error_rules[i].count == 0) continue;
      if (addr + 16 * beats - 1 < error_rules[i].low || addr > error_rules[i].high) continue;
      resp = error_rules[i].resp;
      if (error_rules[i].count > 0) error_rules[i].count--;
      break;
    end
    if (resp != RESP_OKAY) error_responses++;
    return resp;
  endfunction

  // Master rules of the interface specification
  function automatic void check_request(bit [3:0] id, bit [63:0] addr, bit [7:0] len,
                                        bit [2:0] size, bit [1:0] burst, bit is_write);
    string kind;
    kind = is_write ? "write" : "read";
    tb_env::protocol(id == 0, $sformatf("AXI %s id %0d", kind, id));
    tb_env::protocol(size == 3'd4 && burst == 2'b01, $sformatf(
                     "AXI %s size %0d burst %0d", kind, size, burst));
    tb_env::protocol(addr[3:0] == 0, $sformatf("AXI %s address %h not 16-byte aligned", kind, addr
                     ));
    if (is_write)
      tb_env::protocol(len == 0 || len == 3, $sformatf("AXI write of %0d beats", len + 1));
    else tb_env::protocol(len == 7, $sformatf("AXI read of %0d beats", len + 1));
  endfunction

  // Payload held while valid waits
  bit aw_wait;
  bit w_wait;
  bit ar_wait;
  bit [63:0] aw_addr_held;
  bit [63:0] ar_addr_held;
  bit [127:0] w_data_held;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid <= 1'b0;
      o_rvalid <= 1'b0;
      o_rlast <= 1'b0;
      o_bid <= '0;
      o_rid <= '0;
      o_bresp <= '0;
      o_rresp <= '0;
      o_rdata <= '0;
      aw_queue.delete();
      b_queue.delete();
      r_queue.delete();
      w_data.delete();
      w_last.delete();
      r_beat  = 0;
      aw_wait = 1'b0;
      w_wait  = 1'b0;
      ar_wait = 1'b0;
    end else begin
      // Valid held with stable payload
      if (aw_wait) tb_env::protocol(i_awvalid && i_awaddr == aw_addr_held, "AXI awvalid dropped");
      if (w_wait) tb_env::protocol(i_wvalid && i_wdata == w_data_held, "AXI wvalid dropped");
      if (ar_wait) tb_env::protocol(i_arvalid && i_araddr == ar_addr_held, "AXI arvalid dropped");
      aw_wait = i_awvalid && !o_awready;
      w_wait = i_wvalid && !o_wready;
      ar_wait = i_arvalid && !o_arready;
      aw_addr_held = i_awaddr;
      w_data_held = i_wdata;
      ar_addr_held = i_araddr;

      // Requests
      if (i_awvalid && o_awready) begin
        burst_t burst;
        check_request(i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, 1'b1);
        burst.addr  = i_awaddr;
        burst.beats = int'(i_awlen) + 1;
        burst.due   = 0;
        burst.resp  = RESP_OKAY;
        aw_queue.push_back(burst);
        write_bursts++;
      end
      if (i_wvalid && o_wready) begin
        tb_env::protocol(i_wstrb == 16'hffff, "AXI write strobes not full");
        w_data.push_back(i_wdata);
        w_last.push_back(i_wlast);
      end
      if (i_arvalid && o_arready) begin
        burst_t burst;
        check_request(i_arid, i_araddr, i_arlen, i_arsize, i_arburst, 1'b0);
        burst.addr  = i_araddr;
        burst.beats = int'(i_arlen) + 1;
        burst.due   = tb_env::cycle + read_latency;
        burst.resp  = burst_resp(i_araddr, burst.beats, 1'b0);
        r_queue.push_back(burst);
        read_bursts++;
      end

      // A write burst completes once all its beats are in
      if (aw_queue.size() > 0 && w_data.size() >= aw_queue[0].beats) begin
        burst_t burst;
        burst = aw_queue.pop_front();
        burst.resp = burst_resp(burst.addr, burst.beats, 1'b1);
        for (int beat = 0; beat < burst.beats; beat++) begin
          bit [127:0] data;
          bit last;
          data = w_data.pop_front();
          last = w_last.pop_front();
          tb_env::protocol(last == (beat == burst.beats - 1), "AXI wlast misplaced");
          if (burst.resp == RESP_OKAY)
            for (int i = 0; i < 16; i++) mem[burst.addr+16*beat+i] = data[8*i+:8];
        end
        burst.due = tb_env::cycle + write_latency;
        b_queue.push_back(burst);
      end

      // Write responses
      if (o_bvalid && i_bready) begin
        void'(b_queue.pop_front());
        o_bvalid <= 1'b0;
      end else if (!o_bvalid && b_queue.size() > 0 && b_queue[0].due <= tb_env::cycle) begin
        o_bvalid <= 1'b1;
        o_bresp <= b_queue[0].resp;
        o_bid <= '0;
      end

      // Read data
      if (o_rvalid && i_rready) begin
        r_beat++;
        if (r_beat == r_queue[0].beats) begin
          void'(r_queue.pop_front());
          r_beat = 0;
        end
      end
      if ((!o_rvalid || i_rready) && r_queue.size() > 0 && r_queue[0].due <= tb_env::cycle) begin
        bit [127:0] data;
        for (int i = 0; i < 16; i++) data[8*i+:8] = read_byte(r_queue[0].addr + 16 * r_beat + i);
        o_rvalid <= 1'b1;
        o_rdata <= data;
        o_rresp <= r_queue[0].resp;
        o_rlast <= (r_beat == r_queue[0].beats - 1);
        o_rid <= '0;
      end else if (o_rvalid && i_rready) begin
        o_rvalid <= 1'b0;
        o_rlast  <= 1'b0;
      end

      o_awready <= $urandom_range(99) < ready_pct;
      o_wready  <= $urandom_range(99) < ready_pct;
      o_arready <= $urandom_range(99) < ready_pct;
    end
  end

endmodule
