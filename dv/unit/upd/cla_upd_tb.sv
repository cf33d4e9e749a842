// Unit testbench of the command engine with its registers
//
// cla_upd and cla_csr run against an AXI4 memory model with error injection
// and a model of cla_gen's op port that keeps its own copy of the tables and
// counters. Expected statuses, ops and completions come from the reference
// functions below, written from the interface specification. +TEST picks one
// test (the "upd_" prefix is optional) or "all".
//
// The register accesses, descriptor posting and completion checks run in one
// host process that the tests call through small request tasks. Verilator
// inlines every task at each call site, and a test body that called the
// large tasks directly became one C++ function of about 190,000 lines.
`timescale 1ns / 1ps

module cla_upd_tb #(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned OVF_ENTRIES   = 256
);
  import cla_pkg::*;
  import cla_layout_pkg::*;

  localparam longint unsigned CMD_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned CPL_BASE = 64'h0000_0002_0000_0100;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam int unsigned CTR_UNIT_NUM = ctr_unit(NUM_TREES);
  localparam int unsigned OVF_UNIT_NUM = ovf_unit(NUM_TREES);
  localparam int unsigned ACTION_UNIT_NUM = action_unit(NUM_TREES);

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned checks;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("[%0d] %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic [3:0] awid, arid, bid, rid;
  logic [63:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [127:0] wdata, rdata;
  logic [15:0] wstrb;

  logic csr_awvalid, csr_awready, csr_wvalid, csr_wready, csr_bvalid, csr_bready;
  logic csr_arvalid, csr_arready, csr_rvalid, csr_rready;
  logic [11:0] csr_awaddr, csr_araddr;
  logic [31:0] csr_wdata, csr_rdata;
  logic [3:0] csr_wstrb;
  logic [1:0] csr_bresp, csr_rresp;
  logic irq;

  logic op_valid, op_ready, done_valid, host_pending, gen_c, clear_done;
  host_op_t op;
  acc_ret_t done;

  logic ring_en, resume, inject_clear, cmd_cons_inc, cpl_prod_inc, halt, halted, busy;
  logic read_corr, read_uncorr, log_upd_valid;
  logic [63:0] cmd_base, cpl_base;
  logic [15:0] cmd_size, cmd_prod, cmd_cons, cpl_size, cpl_prod, cpl_cons;
  logic [1:0] ecc_inject;
  logic [7:0] halt_code;
  logic [127:0] saved_cpl;
  log_entry_t log_upd;
  ecc_event_t event_read;

  cla_upd #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) dut_upd (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (awready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (wready),
      .i_axi_bid     (bid),
      .i_axi_bresp   (bresp),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (arready),
      .i_axi_rid     (rid),
      .i_axi_rdata   (rdata),
      .i_axi_rresp   (rresp),
      .i_axi_rlast   (rlast),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready),
      .o_op_valid    (op_valid),
      .i_op_ready    (op_ready),
      .o_op          (op),
      .i_done_valid  (done_valid),
      .i_done        (done),
      .o_host_pending(host_pending),
      .i_gen         (gen_c),
      .i_clear_done  (clear_done),
      .i_ring_en     (ring_en),
      .i_resume      (resume),
      .i_cmd_base    (cmd_base),
      .i_cmd_size    (cmd_size),
      .i_cmd_prod    (cmd_prod),
      .i_cmd_cons    (cmd_cons),
      .i_cpl_base    (cpl_base),
      .i_cpl_size    (cpl_size),
      .i_cpl_prod    (cpl_prod),
      .i_cpl_cons    (cpl_cons),
      .i_ecc_inject  (ecc_inject),
      .o_inject_clear(inject_clear),
      .o_cmd_cons_inc(cmd_cons_inc),
      .o_cpl_prod_inc(cpl_prod_inc),
      .o_halt        (halt),
      .o_halted      (halted),
      .o_halt_code   (halt_code),
      .o_busy        (busy),
      .o_saved_cpl   (saved_cpl),
      .o_read_corr   (read_corr),
      .o_read_uncorr (read_uncorr),
      .o_log_valid   (log_upd_valid),
      .o_log         (log_upd),
      .o_event       (event_read)
  );

  // Lookup-side and scrubber outputs are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  profile_t [NUM_PROFILES-1:0] profile;
  logic [ACTION_IDX_W-1:0] default_action, fail_counter;
  logic [ACTION_W-1:0] fail_action;
  logic [15:0] upd_share;
  logic scrub_enable;
  logic [15:0] scrub_interval;
  /* verilator lint_on UNUSEDSIGNAL */

  cla_csr #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES),
      .PROFILE_CODE (1)
  ) dut_csr (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_csr_awvalid    (csr_awvalid),
      .o_csr_awready    (csr_awready),
      .i_csr_awaddr     (csr_awaddr),
      .i_csr_wvalid     (csr_wvalid),
      .o_csr_wready     (csr_wready),
      .i_csr_wdata      (csr_wdata),
      .i_csr_wstrb      (csr_wstrb),
      .o_csr_bvalid     (csr_bvalid),
      .i_csr_bready     (csr_bready),
      .o_csr_bresp      (csr_bresp),
      .i_csr_arvalid    (csr_arvalid),
      .o_csr_arready    (csr_arready),
      .i_csr_araddr     (csr_araddr),
      .o_csr_rvalid     (csr_rvalid),
      .i_csr_rready     (csr_rready),
      .o_csr_rdata      (csr_rdata),
      .o_csr_rresp      (csr_rresp),
      .o_irq            (irq),
      .o_profile        (profile),
      .o_default_action (default_action),
      .o_fail_action    (fail_action),
      .o_fail_counter   (fail_counter),
      .o_upd_share      (upd_share),
      .i_clear_done     (clear_done),
      .i_gen            (gen_c),
      .i_live0          (16'h0),
      .i_live1          (16'h0),
      .i_stat_lookup    (1'b0),
      .i_stat_hit       (1'b0),
      .i_stat_miss      (1'b0),
      .i_stat_corr      (1'b0),
      .i_stat_uncorr    (1'b0),
      .i_log_res_valid  (1'b0),
      .i_log_res        ('0),
      .i_event_lookup   ('0),
      .o_scrub_enable   (scrub_enable),
      .o_scrub_interval (scrub_interval),
      .i_scrub_pass     (1'b0),
      .i_scrub_position (32'h0),
      .i_log_scrub_valid(1'b0),
      .i_log_scrub      ('0),
      .i_event_scrub    ('0),
      .o_ring_en        (ring_en),
      .o_resume         (resume),
      .o_cmd_base       (cmd_base),
      .o_cmd_size       (cmd_size),
      .o_cmd_prod       (cmd_prod),
      .o_cmd_cons       (cmd_cons),
      .o_cpl_base       (cpl_base),
      .o_cpl_size       (cpl_size),
      .o_cpl_prod       (cpl_prod),
      .o_cpl_cons       (cpl_cons),
      .o_ecc_inject     (ecc_inject),
      .i_inject_clear   (inject_clear),
      .i_cmd_cons_inc   (cmd_cons_inc),
      .i_cpl_prod_inc   (cpl_prod_inc),
      .i_halt           (halt),
      .i_halted         (halted),
      .i_halt_code      (halt_code),
      .i_busy           (busy),
      .i_saved_cpl      (saved_cpl),
      .i_read_corr      (read_corr),
      .i_read_uncorr    (read_uncorr),
      .i_log_upd_valid  (log_upd_valid),
      .i_log_upd        (log_upd),
      .i_event_read     (event_read)
  );

  // ---------------------------------------------------------------------------
  // Host memory behind an AXI4 slave
  // ---------------------------------------------------------------------------
  logic [127:0] mem[longint unsigned];
  int unsigned read_latency;
  int unsigned write_latency;
  int unsigned ready_percent;

  // One-shot errors: read burst address -> beat and response; write burst
  // address -> response (the failed write does not change memory)
  int unsigned read_err_beat[longint unsigned];
  logic [1:0] read_err_resp[longint unsigned];
  logic [1:0] write_err_resp[longint unsigned];

  // Read addresses in order, and completed write bursts per address
  longint unsigned read_log[$];
  int unsigned write_count[longint unsigned];

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    longint unsigned due;
  } burst_t;

  burst_t read_q[$];
  burst_t aw_q[$];
  logic [127:0] w_q[$];
  logic w_last_q[$];
  logic [1:0] b_q[$];
  longint unsigned b_due_q[$];
  int unsigned read_beat;

  function automatic logic [127:0] mem_word(input longint unsigned addr);
    return mem.exists(addr >> 4) ? mem[addr>>4] : '0;
  endfunction

  assign rid = '0;
  assign bid = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rlast   <= 1'b0;
      rdata   <= '0;
      rresp   <= OKAY;
      bresp   <= OKAY;
      read_q.delete();
      aw_q.delete();
      w_q.delete();
      w_last_q.delete();
      b_q.delete();
      b_due_q.delete();
      read_beat = 0;
    end else begin
      // Address and data acceptance
      if (arvalid && arready) begin
        burst_t burst;
        check(arlen == 8'd7 && arsize == 3'd4 && arburst == 2'b01 && araddr[6:0] == '0, $sformatf(
              "descriptor read 0x%0h len %0d size %0d burst %0d", araddr, arlen, arsize, arburst));
        burst.addr  = araddr;
        burst.beats = arlen + 1;
        burst.due   = cycle + read_latency;
        read_q.push_back(burst);
        read_log.push_back(araddr);
      end
      if (awvalid && awready) begin
        burst_t burst;
        check(
            awsize == 3'd4 && awburst == 2'b01 && awaddr[3:0] == '0 &&
              32'(awaddr[11:4]) + 32'(awlen) < 256,
            $sformatf("write burst 0x%0h len %0d size %0d burst %0d", awaddr, awlen, awsize, awburst
            ));
        burst.addr  = awaddr;
        burst.beats = awlen + 1;
        burst.due   = 0;
        aw_q.push_back(burst);
      end
      if (wvalid && wready) begin
        check(wstrb == '1, "write strobes not full");
        w_q.push_back(wdata);
        w_last_q.push_back(wlast);
      end
      arready <= ($urandom % 100) < ready_percent;
      awready <= ($urandom % 100) < ready_percent;
      wready  <= ($urandom % 100) < ready_percent;

      // Complete write bursts whose data is all in
      if (aw_q.size() != 0 && w_q.size() >= aw_q[0].beats) begin
        burst_t burst;
        logic [1:0] resp;
        burst = aw_q.pop_front();
        resp  = OKAY;
        if (write_err_resp.exists(burst.addr)) begin
          resp = write_err_resp[burst.addr];
          write_err_resp.delete(burst.addr);
        end
        for (int b = 0; b < burst.beats; b++) begin
          logic [127:0] data;
          logic last;
          data = w_q.pop_front();
          last = w_last_q.pop_front();
          check(last == (b == burst.beats - 1), $sformatf("wlast wrong at beat %0d", b));
          if (resp == OKAY) mem[(burst.addr>>4)+b] = data;
        end
        if (resp == OKAY) begin
          write_count[burst.addr] = write_count.exists(burst.addr) ? write_count[burst.addr] + 1 :
              1;
        end
        b_q.push_back(resp);
        b_due_q.push_back(cycle + write_latency);
      end

      // Write responses
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_q.size() != 0 && b_due_q[0] <= cycle) begin
        bvalid <= 1'b1;
        bresp  <= b_q.pop_front();
        void'(b_due_q.pop_front());
      end

      // Read data, in order, with gaps
      if (rvalid && rready) rvalid <= 1'b0;
      if ((!rvalid || rready) && read_q.size() != 0 && read_q[0].due <= cycle &&
          ($urandom % 100) < ready_percent) begin
        longint unsigned addr;
        addr = read_q[0].addr;
        rvalid <= 1'b1;
        rdata  <= mem_word(addr + 16 * read_beat);
        rresp  <= OKAY;
        if (read_err_beat.exists(addr) && read_err_beat[addr] == read_beat) begin
          rresp <= read_err_resp[addr];
          rdata <= '0;
        end
        rlast <= read_beat == read_q[0].beats - 1;
        if (read_beat == read_q[0].beats - 1) begin
          if (read_err_beat.exists(addr)) read_err_beat.delete(addr);
          void'(read_q.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // cla_gen op port, with the tables and both counter copies
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                    uncorrectable;
    bit                    corrected;
    logic [SYNDROME_W-1:0] syndrome;
  } read_flags_t;

  int unsigned gen_latency;
  int unsigned op_ready_percent;
  logic [DATA_A_W-1:0] tables[string];
  counter_t counter_copy[int];  // index * 2 + copy
  read_flags_t read_flags_q[$];  // flags of the next reads, in op order
  host_op_t ops_seen[$];
  host_op_t op_q[$];
  longint unsigned op_due_q[$];
  int unsigned commits_done;
  int unsigned counter_reads;
  ecc_event_t events_seen[$];

  // Side path of cla_gen: a counter read is held there for ctr_hold cycles
  // while writes and COMMITs behind it are applied, and their completions
  // wait until the read's has gone
  bit ctr_side;
  int unsigned ctr_hold;
  bit side_busy;
  host_op_t side_op;
  longint unsigned side_due;
  acc_ret_t held_q[$];

  function automatic string word_key(input int unsigned unit, input table_e table_sel,
                                     input int unsigned stage, input int unsigned index,
                                     input bit gen);
    return $sformatf("%0d/%0d/%0d/%0d/%0d", unit, table_sel, stage, index, gen);
  endfunction

  // Key of a word the way the tables hold it: per-generation tables keep
  // their gen, shared ones do not, and stage or index are dropped where the
  // table has none
  function automatic string op_key(input int unsigned unit, input table_e table_sel,
                                   input int unsigned stage, input int unsigned index,
                                   input bit gen);
    case (table_sel)
      TBL_NODE:   return word_key(unit, table_sel, stage, index, 0);
      TBL_BASE:   return word_key(unit, table_sel, stage, index, gen);
      TBL_LEAF:   return word_key(unit, table_sel, 0, index, 0);
      TBL_ROOT:   return word_key(unit, table_sel, 0, 0, gen);
      TBL_SLOT:   return word_key(unit, table_sel, stage, index, 0);
      TBL_VIS:    return word_key(unit, table_sel, 0, index, gen);
      TBL_ACTION: return word_key(unit, table_sel, 0, index, 0);
      TBL_OVF:    return word_key(unit, table_sel, 0, index, 0);
      default:    return "bad";
    endcase
  endfunction

  function automatic counter_t counter_value(input int index, input int copy);
    return counter_copy.exists(index * 2 + copy) ? counter_copy[index*2+copy] : '0;
  endfunction

  function automatic counter_t counter_sum(input counter_t a, input counter_t b);
    counter_t sum;
    sum.packets = a.packets + b.packets;
    sum.bytes   = a.bytes + b.bytes;
    return sum;
  endfunction

  // Returned data of a read, as the table unit gives it
  function automatic logic [DATA_A_W-1:0] model_read(input host_op_t head);
    string key;
    if (head.op.table_sel == TBL_COUNTER) begin
      if (head.op.stage == CTR_BOTH) begin
        return DATA_A_W
            '(counter_sum(counter_value(head.op.index, 0), counter_value(head.op.index, 1)));
      end
      return DATA_A_W'(counter_value(head.op.index, head.op.stage));
    end
    key = op_key(head.unit, head.op.table_sel, head.op.stage, head.op.index, head.op.gen);
    return tables.exists(key) ? tables[key] : '0;
  endfunction

  function automatic void model_write(input host_op_t head);
    string key;
    if (head.op.table_sel == TBL_OVF) begin
      logic [DATA_A_W-1:0] word;
      key  = op_key(head.unit, TBL_OVF, 0, head.op.index, 0);
      word = tables.exists(key) ? tables[key] : '0;
      if (head.op.write_a) word[SLOT_W-1:0] = head.op.data_a[SLOT_W-1:0];
      if (head.op.write_b) word[OVF_VIS_OFF+head.op.gen] = head.op.data_b[0];
      tables[key] = word;
      return;
    end
    if (head.op.write_a) begin
      case (head.op.table_sel)
        TBL_NODE:
        tables[op_key(head.unit, TBL_NODE, head.op.stage, head.op.index, 0)] = head.op.data_a;
        TBL_SLOT:
        tables[op_key(head.unit, TBL_SLOT, head.op.stage, head.op.index, 0)] = head.op.data_a;
        default: tables[op_key(head.unit, head.op.table_sel, 0, head.op.index, 0)] = head.op.data_a;
      endcase
    end
    if (head.op.write_b) begin
      case (head.op.table_sel)
        TBL_NODE:
        tables[op_key(head.unit, TBL_BASE, head.op.stage, head.op.index, head.op.gen)] =
            512'(head.op.data_b);
        TBL_SLOT:
        tables[op_key(head.unit, TBL_VIS, 0, head.op.index, head.op.gen)] = 512'(head.op.data_b);
        default: tables[op_key(head.unit, TBL_ROOT, 0, 0, head.op.gen)] = 512'(head.op.data_b);
      endcase
    end
  endfunction

  // One op at its table: a COMMIT switches C, a read returns the table's word
  task automatic model_apply(input host_op_t head, output acc_ret_t ret);
    ret = '0;
    if (head.commit) begin
      gen_c <= !gen_c;
      commits_done++;
    end else if (head.op.read) begin
      ret.data = model_read(head);
      if (read_flags_q.size() != 0) begin
        read_flags_t flags;
        flags = read_flags_q.pop_front();
        ret.uncorrectable = flags.uncorrectable;
        ret.corrected = flags.corrected;
        ret.syndrome = flags.syndrome;
      end
      if (head.op.table_sel == TBL_COUNTER && head.op.stage == CTR_BOTH) begin
        counter_reads++;
        if (head.op.clear) begin
          counter_copy[head.op.index*2]   = '0;
          counter_copy[head.op.index*2+1] = '0;
        end
      end
    end else begin
      model_write(head);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      op_ready   <= 1'b0;
      done_valid <= 1'b0;
      done       <= '0;
      gen_c      <= 1'b0;
      op_q.delete();
      op_due_q.delete();
      side_busy = 1'b0;
      held_q.delete();
    end else begin
      bit emitted;
      if (op_valid && op_ready) begin
        op_q.push_back(op);
        op_due_q.push_back(cycle + gen_latency);
        ops_seen.push_back(op);
      end
      op_ready   <= ($urandom % 100) < op_ready_percent;
      done_valid <= 1'b0;

      // The side read's completion first, then the held ones, one a cycle
      emitted = 1'b0;
      if (side_busy && side_due <= cycle) begin
        acc_ret_t ret;
        model_apply(side_op, ret);
        side_busy = 1'b0;
        emitted = 1'b1;
        done_valid <= 1'b1;
        done <= ret;
      end else if (!side_busy && held_q.size() != 0) begin
        emitted = 1'b1;
        done_valid <= 1'b1;
        done <= held_q.pop_front();
      end

      // A read waits while anything passes the side read
      if (op_q.size() != 0 && op_due_q[0] <= cycle &&
          !((side_busy || held_q.size() != 0) && op_q[0].op.read)) begin
        host_op_t head;
        acc_ret_t ret;
        head = op_q.pop_front();
        void'(op_due_q.pop_front());
        if (ctr_side && head.op.read && head.op.table_sel == TBL_COUNTER &&
            head.op.stage == CTR_BOTH) begin
          side_busy = 1'b1;
          side_op   = head;
          side_due  = cycle + ctr_hold;
        end else begin
          model_apply(head, ret);
          if (emitted || side_busy || held_q.size() != 0) begin
            held_q.push_back(ret);
          end else begin
            done_valid <= 1'b1;
            done       <= ret;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && event_read.valid === 1'b1) events_seen.push_back(event_read);
  end

  // ---------------------------------------------------------------------------
  // Reference: descriptor checks, ops and readback widths from the specification
  // ---------------------------------------------------------------------------
  typedef struct {
    desc_hdr_t hdr;
    logic [DATA_A_W-1:0] data_a;
    logic [DATA_B_W-1:0] data_b;
  } desc_t;

  // Table depths of the specification, shrunk by the layout build's defines
`ifdef CLA_NODES_PER_TREE
  localparam int unsigned SPEC_NODES = `CLA_NODES_PER_TREE;
`else
  localparam int unsigned SPEC_NODES = 4096;
`endif
`ifdef CLA_LEAVES_PER_TREE
  localparam int unsigned SPEC_LEAVES = `CLA_LEAVES_PER_TREE;
`else
  localparam int unsigned SPEC_LEAVES = 8192;
`endif
`ifdef CLA_RULE_SLOTS
  localparam int unsigned SPEC_SLOTS = `CLA_RULE_SLOTS;
`else
  localparam int unsigned SPEC_SLOTS = 49152;
`endif
`ifdef CLA_ACTIONS
  localparam int unsigned SPEC_ACTIONS = `CLA_ACTIONS;
`else
  localparam int unsigned SPEC_ACTIONS = 8192;
`endif

  function automatic int unsigned spec_level_depth(input int unsigned level);
    if (level == 0) return 4;
    if (level == 1) return 32;
    if (level == 2) return 128;
    return (SPEC_NODES - 164) / (NODE_STAGES - 3);
  endfunction

  function automatic int unsigned spec_buckets();
    return SPEC_SLOTS / (NUM_TREES * BUCKET_STAGES);
  endfunction

  function automatic bit node_addr_bad(input desc_hdr_t h);
    return h.tree >= NUM_TREES || h.stage >= NODE_STAGES || h.index >= spec_level_depth(h.stage);
  endfunction

  function automatic status_e ref_status(input desc_hdr_t h, input bit current_gen);
    bit bad;
    bit per_gen;
    bad = 0;
    per_gen = 0;
    case (h.opcode)
      OP_NOP: return ST_OK;
      OP_NODE_WR: begin
        bad = node_addr_bad(h) || (!h.write_a && !h.write_b);
        per_gen = h.write_b;
      end
      OP_LEAF_WR: bad = h.tree >= NUM_TREES || h.index >= SPEC_LEAVES;
      OP_RULE_WR: begin
        bad = h.tree >= NUM_TREES || (h.write_a && h.stage >= BUCKET_STAGES) ||
            h.index >= spec_buckets() || (!h.write_a && !h.write_b);
        per_gen = h.write_b;
      end
      OP_ROOT_WR: begin
        bad = h.tree >= NUM_TREES;
        per_gen = 1;
      end
      OP_OVF_WR: begin
        bad = h.index >= OVF_ENTRIES || (!h.write_a && !h.write_b);
        per_gen = h.write_b;
      end
      OP_ACT_WR: bad = h.index >= SPEC_ACTIONS;
      OP_COMMIT: return ST_OK;
      OP_CTR_RD: bad = h.index >= SPEC_ACTIONS;
      OP_TBL_RD: begin
        case (h.table_sel)
          TBL_NODE, TBL_BASE: bad = node_addr_bad(h);
          TBL_LEAF: bad = h.tree >= NUM_TREES || h.index >= SPEC_LEAVES;
          TBL_ROOT: bad = h.tree >= NUM_TREES;
          TBL_SLOT:
          bad = h.tree >= NUM_TREES || h.stage >= BUCKET_STAGES || h.index >= spec_buckets();
          TBL_VIS: bad = h.tree >= NUM_TREES || h.index >= spec_buckets();
          TBL_ACTION: bad = h.index >= SPEC_ACTIONS;
          TBL_OVF: bad = h.index >= OVF_ENTRIES;
          TBL_COUNTER: bad = h.stage > 1 || h.index >= SPEC_ACTIONS;
          default: bad = 1;
        endcase
        bad = bad || h.rdbk_addr[3:0] != 0;
      end
      default: return ST_OPCODE;
    endcase
    if (bad) return ST_RANGE;
    if (per_gen && h.gen == current_gen) return ST_LIVE_GEN;
    return ST_OK;
  endfunction

  function automatic host_op_t ref_op(input desc_t d, input inject_e inject);
    host_op_t o;
    int unsigned tree_unit;
    int unsigned bucket_unit;
    tree_unit = d.hdr.tree;
    bucket_unit = NUM_TREES + d.hdr.tree;
    o = '0;
    o.op.data_a = d.data_a;
    o.op.data_b = d.data_b;
    o.op.index = d.hdr.index;
    o.op.stage = d.hdr.stage;
    o.op.gen = d.hdr.gen;
    o.op.inject = inject;
    case (d.hdr.opcode)
      OP_NODE_WR: begin
        o.unit = 5'(tree_unit);
        o.op.table_sel = TBL_NODE;
        o.op.write_a = d.hdr.write_a;
        o.op.write_b = d.hdr.write_b;
      end
      OP_LEAF_WR: begin
        o.unit = 5'(tree_unit);
        o.op.table_sel = TBL_LEAF;
        o.op.write_a = 1;
      end
      OP_RULE_WR: begin
        o.unit = 5'(bucket_unit);
        o.op.table_sel = TBL_SLOT;
        o.op.write_a = d.hdr.write_a;
        o.op.write_b = d.hdr.write_b;
      end
      OP_ROOT_WR: begin
        o.unit = 5'(tree_unit);
        o.op.table_sel = TBL_ROOT;
        o.op.write_b = 1;
      end
      OP_OVF_WR: begin
        o.unit = 5'(OVF_UNIT_NUM);
        o.op.table_sel = TBL_OVF;
        o.op.write_a = d.hdr.write_a;
        o.op.write_b = d.hdr.write_b;
      end
      OP_ACT_WR: begin
        o.unit = 5'(ACTION_UNIT_NUM);
        o.op.table_sel = TBL_ACTION;
        o.op.write_a = 1;
      end
      OP_COMMIT: o.commit = 1;
      OP_CTR_RD: begin
        o.unit = 5'(CTR_UNIT_NUM);
        o.op.table_sel = TBL_COUNTER;
        o.op.stage = CTR_BOTH;
        o.op.read = 1;
        o.op.clear = d.hdr.clear;
      end
      default: begin
        o.op.table_sel = d.hdr.table_sel;
        o.op.read = 1;
        case (d.hdr.table_sel)
          TBL_SLOT, TBL_VIS: o.unit = 5'(bucket_unit);
          TBL_ACTION: o.unit = 5'(ACTION_UNIT_NUM);
          TBL_OVF: o.unit = 5'(OVF_UNIT_NUM);
          TBL_COUNTER: o.unit = 5'(CTR_UNIT_NUM);
          default: o.unit = 5'(tree_unit);
        endcase
      end
    endcase
    return o;
  endfunction

  function automatic int unsigned spec_read_width(input table_e t);
    case (t)
      TBL_NODE:    return 27 + 3 * FIELD_MAX_W;
      TBL_BASE:    return 30;
      TBL_LEAF:    return 32;
      TBL_ROOT:    return 20;
      TBL_SLOT:    return SLOT_W;
      TBL_VIS:     return BUCKET_STAGES;
      TBL_OVF:     return SLOT_W + 2;
      TBL_COUNTER: return 88;
      default:     return 64;
    endcase
  endfunction

  function automatic logic [DATA_A_W-1:0] width_mask(input table_e t);
    return (512'(1) << spec_read_width(t)) - 1;
  endfunction

  // Log entry of a readback or counter read, without code and syndrome. The
  // location has only the fields that the word's table has. Actions and
  // counters are in tree 0, the bank in tree NUM_TREES, and a CTR_RD is
  // stage 2.
  function automatic log_entry_t spec_read_entry(input desc_hdr_t h, input int unsigned desc_index);
    log_entry_t entry;
    entry            = '0;
    entry.table_sel  = h.opcode == OP_CTR_RD ? TBL_COUNTER : h.table_sel;
    entry.desc_index = 16'(desc_index);
    case (entry.table_sel)
      TBL_NODE, TBL_SLOT: begin
        entry.tree  = 4'(h.tree);
        entry.stage = h.stage;
        entry.index = h.index;
      end
      TBL_BASE: begin
        entry.tree  = 4'(h.tree);
        entry.stage = h.stage;
        entry.gen   = h.gen;
        entry.index = h.index;
      end
      TBL_LEAF: begin
        entry.tree  = 4'(h.tree);
        entry.index = h.index;
      end
      TBL_ROOT: begin
        entry.tree = 4'(h.tree);
        entry.gen  = h.gen;
      end
      TBL_VIS: begin
        entry.tree  = 4'(h.tree);
        entry.gen   = h.gen;
        entry.index = h.index;
      end
      TBL_OVF: begin
        entry.tree  = 4'(NUM_TREES);
        entry.index = h.index;
      end
      TBL_COUNTER: begin
        entry.stage = h.opcode == OP_CTR_RD ? 5'd2 : h.stage;
        entry.index = h.index;
      end
      default: entry.index = h.index;
    endcase
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Host state
  // ---------------------------------------------------------------------------
  int unsigned host_cmd_size;
  int unsigned host_cpl_size;
  int unsigned host_prod;
  bit model_gen;  // C after every COMMIT sent so far that executed
  int unsigned ops_checked;
  int unsigned cpl_checked;  // completions checked, counting from ring start
  cpl_t expected_cpls[$];
  host_op_t expected_ops[$];
  logic [DATA_A_W-1:0] expected_rdbk[$];
  longint unsigned expected_rdbk_addr[$];
  ecc_event_t expected_events[$];
  counter_t expected_counter[int];  // index * 2 + copy, as the posted reads leave them

  function automatic longint unsigned desc_addr(input int unsigned index);
    return CMD_BASE + 128 * index;
  endfunction

  function automatic longint unsigned cpl_addr(input int unsigned index);
    return CPL_BASE + 16 * index;
  endfunction

  // Completion ring index after n completions from the ring start
  function automatic int unsigned cpl_index(input int unsigned n);
    return n % host_cpl_size;
  endfunction

  function automatic desc_t make_desc(input opcode_e opcode, input int unsigned tree,
                                      input int unsigned stage, input int unsigned index,
                                      input bit gen, input bit write_a, input bit write_b);
    desc_t d;
    d.hdr = '0;
    d.hdr.opcode = opcode;
    d.hdr.tree = 3'(tree);
    d.hdr.stage = 5'(stage);
    d.hdr.index = 16'(index);
    d.hdr.gen = gen;
    d.hdr.write_a = write_a;
    d.hdr.write_b = write_b;
    for (int b = 0; b < DATA_A_W; b += 32) d.data_a[b+:32] = $urandom;
    d.data_b = {$urandom, $urandom};
    return d;
  endfunction

  function automatic desc_t make_read(input table_e table_sel, input int unsigned tree,
                                      input int unsigned stage, input int unsigned index,
                                      input bit gen, input longint unsigned rdbk);
    desc_t d;
    d = make_desc(OP_TBL_RD, tree, stage, index, gen, 0, 0);
    d.hdr.table_sel = table_sel;
    d.hdr.rdbk_addr = rdbk;
    return d;
  endfunction

  function automatic desc_t make_counter_read(input int unsigned index, input bit clear);
    desc_t d;
    d = make_desc(OP_CTR_RD, 0, $urandom_range(31), index, 0, 0, 0);
    d.hdr.clear = clear;
    return d;
  endfunction

  // Both copies of a counter, in the op model and in the expectation
  function automatic void set_counter(input int index, input counter_t copy_a,
                                      input counter_t copy_b);
    counter_copy[index*2]       = copy_a;
    counter_copy[index*2+1]     = copy_b;
    expected_counter[index*2]   = copy_a;
    expected_counter[index*2+1] = copy_b;
  endfunction

  function automatic counter_t random_counter();
    counter_t value;
    value.packets = {8'($urandom), $urandom};
    value.bytes   = {16'($urandom), $urandom};
    return value;
  endfunction

  function automatic counter_t expected_copy(input int index, input int copy);
    return expected_counter.exists(index * 2 + copy) ? expected_counter[index*2+copy] : '0;
  endfunction

  function automatic ecc_event_t make_event(input bit uncorrectable, input table_e table_sel);
    ecc_event_t value;
    value.valid         = 1'b1;
    value.uncorrectable = uncorrectable;
    value.table_sel     = table_sel;
    return value;
  endfunction

  function automatic string op_text(input host_op_t o);
    return $sformatf(
        "unit %0d table %0d stage %0d index %0d w%0d%0d r%0d c%0d clr%0d inj %0d",
        o.unit,
        o.op.table_sel,
        o.op.stage,
        o.op.index,
        o.op.write_a,
        o.op.write_b,
        o.op.read,
        o.commit,
        o.op.clear,
        o.op.inject
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Host process bodies
  // ---------------------------------------------------------------------------
  task automatic do_csr_write(input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    csr_awvalid = 1'b1;
    csr_awaddr  = addr;
    csr_wvalid  = 1'b1;
    csr_wdata   = data;
    csr_wstrb   = 4'hF;
    do @(posedge clk); while (!(csr_awready && csr_wready));
    @(negedge clk);
    csr_awvalid = 1'b0;
    csr_wvalid  = 1'b0;
    csr_bready  = 1'b1;
    while (!csr_bvalid) @(negedge clk);
    check(csr_bresp == OKAY, $sformatf("CSR write 0x%03h answered %0d", addr, csr_bresp));
    @(posedge clk);
    @(negedge clk);
    csr_bready = 1'b0;
  endtask

  task automatic do_csr_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    csr_arvalid = 1'b1;
    csr_araddr  = addr;
    do @(posedge clk); while (!csr_arready);
    @(negedge clk);
    csr_arvalid = 1'b0;
    csr_rready  = 1'b1;
    while (!csr_rvalid) @(negedge clk);
    data = csr_rdata;
    check(csr_rresp == OKAY, $sformatf("CSR read 0x%03h answered %0d", addr, csr_rresp));
    @(posedge clk);
    @(negedge clk);
    csr_rready = 1'b0;
  endtask

  task automatic do_expect_reg(input logic [11:0] addr, input logic [31:0] value,
                               input string what);
    logic [31:0] data;
    do_csr_read(addr, data);
    check(data == value, $sformatf(
          "%s: reg 0x%03h = 0x%08h, expected 0x%08h", what, addr, data, value));
  endtask

  task automatic do_wait_reg(input logic [11:0] addr, input logic [31:0] mask,
                             input logic [31:0] value, input string what);
    logic [31:0] data;
    int unsigned tries;
    tries = 0;
    do begin
      do_csr_read(addr, data);
      tries++;
    end while ((data & mask) != value && tries < 400);
    check((data & mask) == value, $sformatf(
          "%s: reg 0x%03h = 0x%08h, waited for 0x%08h", what, addr, data, value));
  endtask

  task automatic do_put_desc(input int unsigned index, input desc_t d);
    longint unsigned word;
    word = desc_addr(index) >> 4;
    mem[word] = 128'(d.hdr);
    for (int b = 0; b < 4; b++) mem[word+1+b] = d.data_a[b*128+:128];
    mem[word+5] = 128'(d.data_b);
    mem[word+6] = {4{32'hA5A5_5A5A}};
    mem[word+7] = {4{32'h5A5A_A5A5}};
  endtask

  // Expected outcome of a descriptor, with the op it hands over
  task automatic do_expect_desc(input desc_t d, input int unsigned index, input inject_e inject);
    status_e status;
    cpl_t cpl;
    status = ref_status(d.hdr, model_gen);
    cpl = '0;
    cpl.desc_index = 16'(index);
    cpl.opcode = d.hdr.opcode;
    cpl.status = status;
    if (status == ST_OK && d.hdr.opcode == OP_CTR_RD) begin
      counter_t sum;
      sum = counter_sum(expected_copy(d.hdr.index, 0), expected_copy(d.hdr.index, 1));
      cpl.packets = sum.packets;
      cpl.bytes = sum.bytes;
      if (d.hdr.clear) begin
        expected_counter[d.hdr.index*2]   = '0;
        expected_counter[d.hdr.index*2+1] = '0;
      end
    end
    expected_cpls.push_back(cpl);
    if (status == ST_OK && d.hdr.opcode != OP_NOP) begin
      expected_ops.push_back(ref_op(d, inject));
      if (d.hdr.opcode == OP_COMMIT) model_gen = !model_gen;
    end
  endtask

  task automatic do_ring_setup(input int unsigned cmd_entries, input int unsigned cpl_entries,
                               input int unsigned start);
    host_cmd_size = cmd_entries;
    host_cpl_size = cpl_entries;
    host_prod = start;
    do_csr_write(12'h010, 32'h0);
    do_csr_write(12'h020, 32'(CMD_BASE));
    do_csr_write(12'h024, 32'(CMD_BASE >> 32));
    do_csr_write(12'h028, cmd_entries);
    do_csr_write(12'h02C, start);
    do_csr_write(12'h030, start);
    do_csr_write(12'h034, 32'(CPL_BASE));
    do_csr_write(12'h038, 32'(CPL_BASE >> 32));
    do_csr_write(12'h03C, cpl_entries);
    do_csr_write(12'h040, 0);
    do_csr_write(12'h044, 0);
    do_csr_write(12'h01C, 32'h1);
    do_csr_write(12'h010, 32'h1);
  endtask

  task automatic do_check_ops(input string what);
    while (expected_ops.size() != 0) begin
      host_op_t want;
      want = expected_ops.pop_front();
      if (ops_checked >= ops_seen.size()) begin
        check(0, $sformatf("%s: op %0d never reached cla_gen", what, ops_checked));
        ops_checked++;
        continue;
      end
      check(ops_seen[ops_checked] == want, $sformatf(
            "%s: op %0d is %s, expected %s",
            what,
            ops_checked,
            op_text(
                ops_seen[ops_checked]
            ),
            op_text(
                want
            )
            ));
      ops_checked++;
    end
    check(ops_seen.size() == ops_checked, $sformatf(
          "%s: %0d unexpected ops", what, ops_seen.size() - ops_checked));
    ops_checked = ops_seen.size();
  endtask

  // Take completions as CPL_PROD shows them, moving CPL_CONS along, until
  // every expected one is in; then compare the ops and the ECC events
  task automatic do_settle(input string what);
    logic [31:0] data;
    int unsigned tries;
    tries = 0;
    while (expected_cpls.size() != 0 && tries < 400) begin
      do_csr_read(12'h040, data);
      while (cpl_index(
          cpl_checked
      ) != data[15:0] && expected_cpls.size() != 0) begin
        cpl_t want;
        cpl_t got;
        want = expected_cpls.pop_front();
        got  = cpl_t'(mem_word(cpl_addr(cpl_index(cpl_checked))));
        check(got == want, $sformatf(
              "%s: completion %0d is %032h, expected %032h", what, cpl_checked, got, want));
        cpl_checked++;
      end
      do_csr_write(12'h044, cpl_index(cpl_checked));
      tries++;
    end
    check(expected_cpls.size() == 0, $sformatf(
          "%s: %0d completions missing", what, expected_cpls.size()));
    expected_cpls.delete();
    repeat (20) @(posedge clk);
    do_expect_reg(12'h040, cpl_index(cpl_checked), {what, ": no extra completion"});
    do_check_ops(what);
    check(events_seen.size() == expected_events.size(), $sformatf(
          "%s: %0d ECC events, expected %0d", what, events_seen.size(), expected_events.size()));
    for (int i = 0; i < events_seen.size() && i < expected_events.size(); i++) begin
      check(events_seen[i] == expected_events[i], $sformatf(
            "%s: ECC event %0d is %p, expected %p", what, i, events_seen[i], expected_events[i]));
    end
    events_seen.delete();
    expected_events.delete();
  endtask

  task automatic do_read_log(output log_entry_t entry);
    logic [31:0] low;
    logic [31:0] high;
    do_csr_read(12'h070, low);
    do_csr_read(12'h074, high);
    entry = log_entry_t'({high, low});
  endtask

  task automatic do_check_log(input log_code_e code, input int unsigned desc_index,
                              input string what);
    log_entry_t entry;
    do_read_log(entry);
    check(entry.code == code && entry.desc_index == desc_index, $sformatf(
          "%s: log entry code 0x%02h desc %0d, expected 0x%02h desc %0d",
          what,
          entry.code,
          entry.desc_index,
          code,
          desc_index
          ));
  endtask

  task automatic do_check_entry(input log_entry_t want, input string what);
    log_entry_t entry;
    do_read_log(entry);
    check(entry == want, $sformatf("%s: log entry %016h, expected %016h", what, entry, want));
  endtask

  task automatic do_expect_halt(input log_code_e code, input int unsigned cons, input string what);
    do_wait_reg(12'h014, 32'h0000_FF02, {16'h0, code, 8'h02}, {what, ": halt"});
    do_expect_reg(12'h030, cons, {what, ": CMD_CONS"});
    check(irq, {what, ": interrupt"});
    do_csr_write(12'h018, 32'h1);
  endtask

  task automatic do_drain_log();
    logic [31:0] data;
    do_csr_read(12'h06C, data);
    for (int i = 0; i < int'(data[4:0]); i++) begin
      do_csr_read(12'h070, data);
      do_csr_read(12'h074, data);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Host process and the request tasks that the tests call
  // ---------------------------------------------------------------------------
  typedef enum int {
    REQ_CSR_WRITE,
    REQ_CSR_READ,
    REQ_EXPECT_REG,
    REQ_WAIT_REG,
    REQ_PUT_DESC,
    REQ_POST,
    REQ_RING_SETUP,
    REQ_SETTLE,
    REQ_CHECK_LOG,
    REQ_CHECK_ENTRY,
    REQ_EXPECT_HALT,
    REQ_DRAIN_LOG
  } request_e;

  typedef struct {
    request_e    kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    int unsigned count_a;
    int unsigned count_b;
    int unsigned count_c;
    desc_t       desc;
    inject_e     inject;
    log_code_e   code;
    log_entry_t  entry;
    string       what;
  } request_t;

  request_t        request;
  logic     [31:0] request_data;
  bit              request_busy;

  initial begin
    request_busy = 1'b0;
    forever begin
      wait (request_busy);
      case (request.kind)
        REQ_CSR_WRITE:   do_csr_write(request.addr, request.data);
        REQ_CSR_READ:    do_csr_read(request.addr, request_data);
        REQ_EXPECT_REG:  do_expect_reg(request.addr, request.data, request.what);
        REQ_WAIT_REG:    do_wait_reg(request.addr, request.mask, request.data, request.what);
        REQ_PUT_DESC:    do_put_desc(request.count_a, request.desc);
        REQ_POST: begin
          do_put_desc(host_prod, request.desc);
          do_expect_desc(request.desc, host_prod, request.inject);
          host_prod = host_prod + 1 == host_cmd_size ? 0 : host_prod + 1;
        end
        REQ_RING_SETUP:  do_ring_setup(request.count_a, request.count_b, request.count_c);
        REQ_SETTLE:      do_settle(request.what);
        REQ_CHECK_LOG:   do_check_log(request.code, request.count_a, request.what);
        REQ_CHECK_ENTRY: do_check_entry(request.entry, request.what);
        REQ_EXPECT_HALT: do_expect_halt(request.code, request.count_a, request.what);
        REQ_DRAIN_LOG:   do_drain_log();
        default:         check(0, "unknown host request");
      endcase
      request_busy = 1'b0;
    end
  end

  task automatic host_call(input request_t value);
    request      = value;
    request_busy = 1'b1;
    wait (!request_busy);
  endtask

  task automatic csr_write(input logic [11:0] addr, input logic [31:0] data);
    request_t value;
    value.kind = REQ_CSR_WRITE;
    value.addr = addr;
    value.data = data;
    host_call(value);
  endtask

  task automatic csr_read(input logic [11:0] addr, output logic [31:0] data);
    request_t value;
    value.kind = REQ_CSR_READ;
    value.addr = addr;
    host_call(value);
    data = request_data;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] data, input string what);
    request_t value;
    value.kind = REQ_EXPECT_REG;
    value.addr = addr;
    value.data = data;
    value.what = what;
    host_call(value);
  endtask

  task automatic put_desc(input int unsigned index, input desc_t d);
    request_t value;
    value.kind    = REQ_PUT_DESC;
    value.count_a = index;
    value.desc    = d;
    host_call(value);
  endtask

  // Place a descriptor at the producer index; the doorbell is separate
  task automatic post(input desc_t d, input inject_e inject = INJECT_NONE);
    request_t value;
    value.kind   = REQ_POST;
    value.desc   = d;
    value.inject = inject;
    host_call(value);
  endtask

  task automatic ring_setup(input int unsigned cmd_entries, input int unsigned cpl_entries,
                            input int unsigned start);
    request_t value;
    value.kind    = REQ_RING_SETUP;
    value.count_a = cmd_entries;
    value.count_b = cpl_entries;
    value.count_c = start;
    host_call(value);
  endtask

  task automatic settle(input string what);
    request_t value;
    value.kind = REQ_SETTLE;
    value.what = what;
    host_call(value);
  endtask

  task automatic check_log(input log_code_e code, input int unsigned desc_index, input string what);
    request_t value;
    value.kind    = REQ_CHECK_LOG;
    value.code    = code;
    value.count_a = desc_index;
    value.what    = what;
    host_call(value);
  endtask

  task automatic check_entry(input log_entry_t entry, input string what);
    request_t value;
    value.kind  = REQ_CHECK_ENTRY;
    value.entry = entry;
    value.what  = what;
    host_call(value);
  endtask

  task automatic expect_halt(input log_code_e code, input int unsigned cons, input string what);
    request_t value;
    value.kind    = REQ_EXPECT_HALT;
    value.code    = code;
    value.count_a = cons;
    value.what    = what;
    host_call(value);
  endtask

  task automatic drain_log();
    request_t value;
    value.kind = REQ_DRAIN_LOG;
    host_call(value);
  endtask

  task automatic doorbell();
    csr_write(12'h02C, host_prod);
  endtask

  task automatic resume_ring();
    csr_write(12'h010, 32'h3);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic logic [DATA_A_W-1:0] rdbk_block(input longint unsigned addr);
    logic [DATA_A_W-1:0] got;
    for (int b = 0; b < 4; b++) got[b*128+:128] = mem_word(addr + 16 * b);
    return got;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int unsigned tree_mid;
  int unsigned tree_last;

  task automatic test_opcodes();
    desc_t d;
    desc_t leaf_edges[$];
    logic [31:0] data;
    longint unsigned rdbk;
    string key;
    int unsigned mid_node;
    int unsigned mid_bucket;

    // Node 100 of level 3 and bucket 77, wrapped into a build with smaller
    // tables
    mid_node   = 100 % spec_level_depth(3);
    mid_bucket = 77 % spec_buckets();

    // Nothing is fetched before the memory clear ends
    ring_setup(16, 16, 0);
    post(make_desc(OP_NOP, 0, 0, 0, 0, 0, 0));
    doorbell();
    wait_cycles(50);
    check(read_log.size() == 0, "descriptor fetched before CLEAR_DONE");
    expect_reg(12'h014, 32'h0000_0000, "STATUS before clear");
    clear_done = 1'b1;
    settle("nop");
    expect_reg(12'h014, 32'h0000_0001, "STATUS after the NOP");

    // Every write opcode and flag combination, at the edges of each table
    post(make_desc(OP_NODE_WR, 1 % NUM_TREES, 0, 3, 1, 1, 0));
    post(make_desc(
         OP_NODE_WR, tree_mid, NODE_STAGES - 1, spec_level_depth(NODE_STAGES - 1) - 1, 1, 0, 1));
    post(make_desc(OP_NODE_WR, tree_last, 3, mid_node, 1, 1, 1));
    post(make_desc(OP_LEAF_WR, tree_last, 0, SPEC_LEAVES - 1, 0, 1, 0));
    post(make_desc(OP_RULE_WR, 1 % NUM_TREES, BUCKET_STAGES - 1, spec_buckets() - 1, 1, 1, 0));
    post(make_desc(OP_RULE_WR, tree_mid, 0, 12, 1, 0, 1));
    post(make_desc(OP_RULE_WR, tree_last, 1, mid_bucket, 1, 1, 1));
    post(make_desc(OP_ROOT_WR, tree_last, 0, 0, 1, 0, 0));
    if (OVF_ENTRIES > 0) begin
      post(make_desc(OP_OVF_WR, 0, 0, 0, 1, 1, 0));
      post(make_desc(OP_OVF_WR, 0, 0, OVF_ENTRIES - 1, 1, 1, 1));
      d = make_desc(OP_OVF_WR, 5, 0, OVF_ENTRIES - 1, 1, 0, 1);
      d.data_b[0] = !d.data_b[0];
      post(d);
    end
    post(make_desc(OP_ACT_WR, 7, 0, SPEC_ACTIONS - 1, 0, 1, 0));
    set_counter(2, random_counter(), random_counter());
    post(make_counter_read(2, 0));
    doorbell();
    settle("writes");

    // Readback of every table, against the table model
    rdbk = 64'h0000_0003_0000_0040;
    for (int t = 0; t <= 8; t++) begin
      if (t == TBL_OVF && OVF_ENTRIES == 0) continue;
      d = make_read(table_e'(t), tree_last, t inside {TBL_SLOT, TBL_COUNTER} ? 1 : 3, mid_node,
                    1, rdbk + 64 * t);
      case (t)
        TBL_LEAF: d.hdr.index = 16'(SPEC_LEAVES - 1);
        TBL_ACTION: d.hdr.index = 16'(SPEC_ACTIONS - 1);
        TBL_VIS, TBL_SLOT: d.hdr.index = 16'(mid_bucket);
        TBL_ROOT: d.hdr.index = 0;
        TBL_OVF: d.hdr.index = 16'(OVF_ENTRIES - 1);
        TBL_COUNTER: d.hdr.index = 2;
        default: ;
      endcase
      post(d);
      if (t == TBL_COUNTER) begin
        expected_rdbk.push_back(DATA_A_W'(counter_value(2, 1)));
      end else begin
        key = op_key(ref_op(d, INJECT_NONE).unit, table_e'(t), d.hdr.stage, d.hdr.index, 1);
        check(tables.exists(key), $sformatf("table model has no word %s", key));
        expected_rdbk.push_back(tables[key] & width_mask(table_e'(t)));
      end
      expected_rdbk_addr.push_back(rdbk + 64 * t);
    end
    doorbell();
    settle("reads");
    while (expected_rdbk.size() != 0) begin
      logic [DATA_A_W-1:0] want;
      longint unsigned addr;
      want = expected_rdbk.pop_front();
      addr = expected_rdbk_addr.pop_front();
      check(rdbk_block(addr) == want, $sformatf("readback at 0x%0h differs", addr));
    end

    // Completion interrupt and CMD_CONS
    csr_read(12'h018, data);
    check(data[1], "INT_STATUS.CPL not set");
    expect_reg(12'h030, host_prod, "CMD_CONS after the reads");
    expect_reg(12'h06C, 32'h0, "log must stay empty");

    // The leaf index one past the last leaf is refused for a write and a read
    leaf_edges.push_back(make_desc(OP_LEAF_WR, tree_last, 0, SPEC_LEAVES, 0, 1, 0));
    leaf_edges.push_back(make_read(TBL_LEAF, 0, 0, SPEC_LEAVES, 0, rdbk));
    foreach (leaf_edges[i]) begin
      string what;
      int unsigned index;
      what = $sformatf("leaf edge %0d", i);
      check(ref_status(leaf_edges[i].hdr, model_gen) == ST_RANGE, {what, ": not a range error"});

      // A good write ahead and one behind that must wait for the restart
      post(make_desc(OP_LEAF_WR, tree_last, 0, SPEC_LEAVES - 1, 0, 1, 0));
      index = host_prod;
      post(leaf_edges[i]);
      put_desc(host_prod, make_desc(OP_LEAF_WR, tree_last, 0, SPEC_LEAVES - 2, 0, 1, 0));
      host_prod = (host_prod + 1) % host_cmd_size;
      doorbell();
      expect_halt(LOG_DESC_RANGE, index, what);
      settle(what);
      check_log(LOG_DESC_RANGE, index, what);

      host_prod = (index + 1) % host_cmd_size;
      csr_write(12'h030, host_prod);
      post(make_desc(OP_LEAF_WR, tree_last, 0, SPEC_LEAVES - 2, 0, 1, 0));
      resume_ring();
      doorbell();
      settle({what, ", after resume"});
      expect_reg(12'h014, 32'h0000_0001, {what, ": running again"});
    end
  endtask

  task automatic test_errors();
    desc_t bad[$];
    bit live[$];
    desc_t d;
    int unsigned index;
    clear_done = 1'b1;
    ring_setup(64, 64, 0);

    // Refused descriptors; the second group is refused for its generation tag
    d = make_desc(OP_NODE_WR, 0, 0, 0, 1, 1, 0);
    d.hdr.opcode = opcode_e'(8'h0A);
    bad.push_back(d);
    d.hdr.opcode = opcode_e'(8'hFF);
    bad.push_back(d);
    if (NUM_TREES < 8) begin
      bad.push_back(make_desc(OP_NODE_WR, NUM_TREES, 0, 0, 1, 1, 0));
      bad.push_back(make_desc(OP_ROOT_WR, NUM_TREES, 0, 0, 1, 0, 1));
    end
    bad.push_back(make_desc(OP_NODE_WR, 0, NODE_STAGES, 0, 1, 1, 0));
    bad.push_back(make_desc(OP_NODE_WR, 0, 1, 32, 1, 1, 0));
    bad.push_back(make_desc(OP_NODE_WR, 0, 3, spec_level_depth(3), 1, 1, 0));
    bad.push_back(make_desc(OP_NODE_WR, 0, 3, 5, 1, 0, 0));
    bad.push_back(make_desc(OP_LEAF_WR, 0, 0, 8192, 1, 1, 0));
    bad.push_back(make_desc(OP_RULE_WR, 0, BUCKET_STAGES, 0, 1, 1, 0));
    bad.push_back(make_desc(OP_RULE_WR, 0, 0, spec_buckets(), 1, 0, 1));
    bad.push_back(make_desc(OP_RULE_WR, 0, 0, 3, 1, 0, 0));
    bad.push_back(make_desc(OP_ACT_WR, 0, 0, 8192, 1, 1, 0));
    bad.push_back(make_desc(OP_OVF_WR, 0, 0, OVF_ENTRIES, 1, 1, 0));
    bad.push_back(make_desc(OP_OVF_WR, 0, 0, 0, 1, 0, 0));
    bad.push_back(make_counter_read(8192, 1));
    bad.push_back(make_read(table_e'(9), 0, 0, 0, 0, 64'h1000));
    bad.push_back(make_read(table_e'(15), 0, 0, 0, 0, 64'h1000));
    bad.push_back(make_read(TBL_NODE, 0, 0, 0, 0, 64'h1008));
    bad.push_back(make_read(TBL_SLOT, 0, 0, spec_buckets(), 0, 64'h1000));
    bad.push_back(make_read(TBL_OVF, 0, 0, OVF_ENTRIES, 0, 64'h1000));
    bad.push_back(make_read(TBL_COUNTER, 0, 2, 0, 0, 64'h1000));
    bad.push_back(make_read(TBL_COUNTER, 0, 0, 8192, 0, 64'h1000));
    while (live.size() < bad.size()) live.push_back(1'b0);
    bad.push_back(make_desc(OP_NODE_WR, 0, 0, 1, 0, 0, 1));
    bad.push_back(make_desc(OP_ROOT_WR, tree_last, 0, 0, 0, 0, 1));
    bad.push_back(make_desc(OP_RULE_WR, 0, 0, 1, 0, 1, 1));
    if (OVF_ENTRIES > 0) bad.push_back(make_desc(OP_OVF_WR, 0, 0, 1, 0, 1, 1));
    while (live.size() < bad.size()) live.push_back(1'b1);

    foreach (bad[i]) begin
      status_e status;
      log_code_e code;
      string what;
      if (live[i]) bad[i].hdr.gen = model_gen;
      status = ref_status(bad[i].hdr, model_gen);
      code   = log_code_e'(status);
      what   = $sformatf("error case %0d (opcode 0x%02h status %0d)", i, bad[i].hdr.opcode, status);
      check(status inside {ST_OPCODE, ST_RANGE, ST_LIVE_GEN}, {what, ": not an error case"});

      // A good descriptor ahead, the bad one, and one behind that must not run
      post(make_desc(OP_ACT_WR, 0, 0, i, 0, 1, 0));
      index = host_prod;
      post(bad[i]);
      put_desc(host_prod, make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
      host_prod = host_prod + 1;
      doorbell();
      expect_halt(code, index, what);
      settle(what);
      check_log(code, index, what);

      // Skip the failed descriptor; the one behind runs once
      csr_write(12'h030, index + 1);
      host_prod = index + 1;
      post(make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
      resume_ring();
      doorbell();
      settle({what, ", after resume"});
      expect_reg(12'h014, 32'h0000_0001, {what, ": running again"});
    end

    // The generation check sees a COMMIT still in flight at cla_gen
    gen_latency = 40;
    post(make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
    post(make_desc(OP_NODE_WR, 0, 0, 1, !model_gen, 0, 1));
    doorbell();
    settle("write to N right behind a COMMIT");
    post(make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
    index = host_prod;
    post(make_desc(OP_NODE_WR, 0, 0, 1, model_gen, 0, 1));
    doorbell();
    expect_halt(LOG_DESC_LIVE_GEN, index, "write to C right behind a COMMIT");
    settle("write to C right behind a COMMIT");
    gen_latency = 3;
    drain_log();
    csr_write(12'h030, host_prod);
    resume_ring();

    // A fetch error with nothing else in flight leaves nothing held, so no
    // STATUS read may show HALTED together with BUSY. The memory answers at
    // a fixed pace and the first poll moves by one cycle per round, so that
    // some read lands on the cycle in which the halt is taken.
    ready_percent = 100;
    for (int phase = 0; phase < 12; phase++) begin
      logic [31:0] status;
      int unsigned polls;
      string what;
      what  = $sformatf("fetch error at phase %0d", phase);
      index = host_prod;
      put_desc(index, make_desc(OP_ACT_WR, 0, 0, 100 + phase, 0, 1, 0));
      read_err_beat[desc_addr(index)] = 3;
      read_err_resp[desc_addr(index)] = SLVERR;
      host_prod = (index + 1) % host_cmd_size;
      doorbell();
      wait_cycles(phase);
      polls = 0;
      do begin
        csr_read(12'h014, status);
        polls++;
      end while (!status[1] && polls < 100);
      check(status[1] && status[15:8] == LOG_FETCH_AXI, {what, ": no FETCH_AXI halt"});
      check(!status[2], $sformatf("%s: STATUS 0x%08h shows BUSY with HALTED", what, status));
      expect_reg(12'h030, index, {what, ": CMD_CONS"});
      csr_write(12'h018, 32'h1);
      check_log(LOG_FETCH_AXI, index, what);

      // The retry fetches the descriptor again and runs it
      host_prod = index;
      post(make_desc(OP_ACT_WR, 0, 0, 100 + phase, 0, 1, 0));
      resume_ring();
      settle({what, ", after resume"});
    end
    ready_percent = 80;
  endtask

  task automatic test_fetch_err();
    int unsigned index;
    clear_done = 1'b1;
    ring_setup(32, 32, 0);
    for (int round = 0; round < 2; round++) begin
      post(make_desc(OP_LEAF_WR, tree_last, 0, round, 0, 1, 0));
      index = host_prod;
      put_desc(index, make_desc(OP_ACT_WR, 0, 0, 5, 0, 1, 0));
      put_desc(index + 1, make_desc(OP_ACT_WR, 0, 0, 6, 0, 1, 0));
      read_err_beat[desc_addr(index)] = round == 0 ? 3 : 0;
      read_err_resp[desc_addr(index)] = round == 0 ? SLVERR : DECERR;
      host_prod = index + 2;
      doorbell();
      expect_halt(LOG_FETCH_AXI, index, $sformatf("fetch error %0d", round));
      settle($sformatf("fetch error %0d", round));
      check_log(LOG_FETCH_AXI, index, "fetch error log");

      // The retry reads both again from memory
      host_prod = index;
      post(make_desc(OP_ACT_WR, 0, 0, 7, 0, 1, 0));
      post(make_desc(OP_ACT_WR, 0, 0, 8, 0, 1, 0));
      resume_ring();
      settle($sformatf("fetch error %0d, after resume", round));
    end
  endtask

  // A failed completion write of a COMMIT, and a failed readback block
  task automatic test_case_a();
    int unsigned k;
    logic [31:0] data;
    clear_done = 1'b1;
    ring_setup(32, 32, 0);
    post(make_desc(OP_NOP, 0, 0, 0, 0, 0, 0));
    doorbell();
    settle("case A start");

    write_latency = 60;
    k = host_prod;
    post(make_desc(OP_NODE_WR, 0, 2, 7, 1, 1, 1));
    post(make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
    write_err_resp[cpl_addr(cpl_index(cpl_checked))] = SLVERR;
    doorbell();
    expect_halt(LOG_CPL_AXI, k + 2, "case A");
    check(commits_done == 1, "case A: COMMIT did not run before the failed response");
    check(gen_c == 1'b1, "case A: C after the COMMIT");

    // The oldest kept completion is k's
    for (int i = 0; i < 4; i++) begin
      csr_read(12'(12'h0A0 + 4 * i), data);
      check(data == expected_cpls[0][32*i+:32], $sformatf("case A: SAVED_CPL%0d", i));
    end
    expect_reg(12'h040, cpl_index(cpl_checked), "case A: CPL_PROD stays at k");
    check_log(LOG_CPL_AXI, k, "case A log");

    write_latency = 4;
    post(make_desc(OP_NODE_WR, tree_last, 2, 8, 0, 0, 1));
    resume_ring();
    doorbell();
    settle("case A after resume");
    check(commits_done == 1, "case A: COMMIT ran twice");
    check(write_count[cpl_addr(k)] == 1 && write_count[cpl_addr(k+1)] == 2,
          "case A: completions of k and k + 1 not written again");

    // A readback write that fails is written again with its completion
    k = host_prod;
    post(make_read(TBL_NODE, 0, 2, 7, 0, 64'h0000_0004_0000_0FC0));
    write_err_resp[64'h0000_0004_0000_0FC0] = SLVERR;
    doorbell();
    expect_halt(LOG_RDBK_AXI, k + 1, "readback error");
    check_log(LOG_RDBK_AXI, k, "readback error log");
    resume_ring();
    settle("readback error after resume");
    check(rdbk_block(64'h0000_0004_0000_0FC0) == (tables[op_key(0, TBL_NODE, 2, 7, 0)] & width_mask(
          TBL_NODE)), "readback after rewrite");

    // A readback block that crosses a 4 KB page
    post(make_read(TBL_NODE, 0, 2, 7, 0, 64'h0000_0004_0000_1FE0));
    doorbell();
    settle("readback across a page");
    check(rdbk_block(64'h0000_0004_0000_1FE0) == (tables[op_key(0, TBL_NODE, 2, 7, 0)] & width_mask(
          TBL_NODE)), "readback across a page");
  endtask

  task automatic test_case_b();
    int unsigned k;
    int unsigned reads_before;
    int unsigned reads_of_next;
    clear_done = 1'b1;
    ring_setup(32, 32, 0);
    read_latency = 12;

    // Fetch of k fails while k + 1 (a COMMIT) is prefetched
    post(make_desc(OP_ACT_WR, 0, 0, 1, 0, 1, 0));
    k = host_prod;
    put_desc(k, make_desc(OP_NODE_WR, 0, 3, 9, 1, 1, 1));
    put_desc(k + 1, make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
    read_err_beat[desc_addr(k)] = 2;
    read_err_resp[desc_addr(k)] = SLVERR;
    host_prod = k + 2;
    doorbell();
    expect_halt(LOG_FETCH_AXI, k, "case B");
    settle("case B halt");
    check(commits_done == 0, "case B: COMMIT ran");
    reads_before  = read_log.size();
    reads_of_next = 0;
    foreach (read_log[i]) if (read_log[i] == desc_addr(k + 1)) reads_of_next++;
    check(reads_of_next == 1, "case B: k + 1 was not prefetched");
    check_log(LOG_FETCH_AXI, k, "case B log");

    // New contents at k; both are read again
    host_prod = k;
    post(make_desc(OP_NODE_WR, 0, 3, 10, 1, 1, 1));
    post(make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
    resume_ring();
    settle("case B after resume");
    check(commits_done == 1, "case B: COMMIT count");
    reads_of_next = 0;
    for (int i = reads_before; i < read_log.size(); i++) begin
      if (read_log[i] == desc_addr(k) || read_log[i] == desc_addr(k + 1)) reads_of_next++;
    end
    check(reads_of_next == 2, "case B: k and k + 1 not read again");

    // Same with a bad address at k
    k = host_prod;
    post(make_desc(OP_NODE_WR, 0, 3, 4000, 1, 1, 1));
    put_desc(host_prod, make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
    host_prod++;
    doorbell();
    expect_halt(LOG_DESC_RANGE, k, "case B range");
    settle("case B range halt");
    check(commits_done == 1, "case B range: COMMIT ran");
    check_log(LOG_DESC_RANGE, k, "case B range log");
    host_prod = k;
    post(make_desc(OP_NODE_WR, 0, 3, 11, 0, 1, 1));
    post(make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
    resume_ring();
    settle("case B range after resume");
    check(commits_done == 2, "case B range: COMMIT count");
  endtask

  task automatic test_wrap();
    int unsigned posted;
    logic [31:0] data;
    clear_done = 1'b1;
    ring_setup(5, 3, 3);
    read_latency = 6;

    // The completion ring of 3 holds 2; the engine stops there
    for (int i = 0; i < 4; i++) post(make_desc(OP_ACT_WR, 0, 0, 100 + i, 0, 1, 0));
    doorbell();
    wait_cycles(300);
    expect_reg(12'h040, 32'd2, "full completion ring: CPL_PROD");
    expect_reg(12'h030, 32'd0, "full completion ring: CMD_CONS");
    check(ops_seen.size() - ops_checked == 2, "full completion ring: ops executed");

    // Disable the ring with two descriptors prefetched, change them in memory
    // and enable it again: the new contents run
    csr_write(12'h010, 32'h0);
    wait_cycles(20);
    void'(expected_cpls.pop_back());
    void'(expected_cpls.pop_back());
    void'(expected_ops.pop_back());
    void'(expected_ops.pop_back());
    host_prod = (host_prod + host_cmd_size - 2) % host_cmd_size;
    post(make_desc(OP_ACT_WR, 0, 0, 150, 0, 1, 0));
    post(make_desc(OP_ACT_WR, 0, 0, 151, 0, 1, 0));
    csr_write(12'h010, 32'h1);
    settle("full completion ring released");

    // Many descriptors over both wraps, doorbells while fetching
    posted = 0;
    while (posted < 24) begin
      int unsigned burst;
      burst = 1 + $urandom % 3;
      for (int i = 0; i < burst && posted < 24; i++) begin
        post(make_desc(OP_ACT_WR, 0, 0, 200 + posted, 0, 1, 0));
        posted++;
      end
      doorbell();
      wait_cycles($urandom % 20);
      if (expected_cpls.size() >= 2 || posted == 24) settle($sformatf("wrap %0d", posted));
    end
    csr_read(12'h014, data);
    check(data[1] == 0, "wrap: halted");
  endtask

  // Every writing opcode takes the injection and disarms it; reads and
  // COMMIT leave it armed
  task automatic test_inject();
    logic [31:0] data;
    clear_done = 1'b1;
    ring_setup(16, 16, 0);

    csr_write(12'h05C, 32'd1);
    post(make_desc(OP_ROOT_WR, 0, 0, 0, 1, 0, 1), INJECT_SINGLE);
    post(make_desc(OP_LEAF_WR, 0, 0, 13, 0, 1, 0));
    doorbell();
    settle("single injection");
    csr_read(12'h05C, data);
    check(data == 0, "ECC_INJECT returns to 0");

    csr_write(12'h05C, 32'd2);
    post(make_read(TBL_LEAF, 0, 0, 13, 0, 64'h0000_0006_0000_0000));
    post(make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
    if (OVF_ENTRIES > 0) begin
      post(make_desc(OP_OVF_WR, 0, 0, OVF_ENTRIES - 1, !model_gen, 1, 1), INJECT_DOUBLE);
    end else begin
      post(make_desc(OP_LEAF_WR, 0, 0, 14, 0, 1, 0), INJECT_DOUBLE);
    end
    post(make_desc(OP_RULE_WR, 0, 0, 5, !model_gen, 0, 1));
    doorbell();
    settle("double injection");

    csr_write(12'h05C, 32'd1);
    post(make_read(TBL_COUNTER, 0, 1, 40, 0, 64'h0000_0006_0000_0040));
    post(make_counter_read(40, 1), INJECT_SINGLE);
    post(make_desc(OP_ACT_WR, 0, 0, 40, 0, 1, 0));
    doorbell();
    settle("counter read injection");

    csr_write(12'h05C, 32'd3);
    post(make_desc(OP_ACT_WR, 0, 0, 41, 0, 1, 0));
    doorbell();
    settle("injection of 3");
  endtask

  // Corrected and uncorrectable readbacks and counter reads: OK completions
  // with the flags, log entries with the location and syndrome, ECC events
  task automatic test_read_ecc();
    logic [31:0] data;
    desc_t d;
    log_entry_t entry;
    counter_t copy_a;
    counter_t copy_b;
    clear_done = 1'b1;
    ring_setup(16, 16, 0);
    drain_log();
    post(make_desc(OP_ACT_WR, 0, 0, 33, 0, 1, 0));
    doorbell();
    settle("read ECC setup");

    read_flags_q.push_back('{uncorrectable: 1'b0, corrected: 1'b1, syndrome: 8'h83});
    read_flags_q.push_back('{uncorrectable: 1'b1, corrected: 1'b1, syndrome: 8'h06});
    d = make_read(TBL_ACTION, 0, 0, 33, 0, 64'h0000_0005_0000_0000);
    post(d);
    expected_cpls[expected_cpls.size()-1].ecc_corrected = 1'b1;
    d.hdr.rdbk_addr = 64'h0000_0005_0000_0040;
    post(d);
    expected_cpls[expected_cpls.size()-1].ecc_uncorrectable = 1'b1;
    expected_events.push_back(make_event(1'b0, TBL_ACTION));
    expected_events.push_back(make_event(1'b1, TBL_ACTION));
    doorbell();
    settle("read ECC");
    expect_reg(12'h078, 32'd1, "ECC_CORR_CNT");
    expect_reg(12'h07C, 32'd1, "ECC_UNCORR_CNT");
    csr_read(12'h018, data);
    check(data[3:2] == 2'b11, "ECC interrupts");

    entry = '0;
    entry.code = LOG_READ_CORR;
    entry.table_sel = TBL_ACTION;
    entry.index = 33;
    entry.desc_index = 1;
    entry.syndrome = 8'h83;
    check_entry(entry, "read correction log");
    entry.code = LOG_READ_ECC;
    entry.desc_index = 2;
    entry.syndrome = 8'h06;
    check_entry(entry, "read ECC log");

    // A per-generation word keeps its generation in the entry; a counter
    // read reports the counter table and both copies
    copy_a = random_counter();
    copy_b = random_counter();
    set_counter(9, copy_a, copy_b);
    read_flags_q.push_back('{uncorrectable: 1'b1, corrected: 1'b0, syndrome: 8'h21});
    read_flags_q.push_back('{uncorrectable: 1'b0, corrected: 1'b1, syndrome: 8'h9A});
    read_flags_q.push_back('{uncorrectable: 1'b1, corrected: 1'b0, syndrome: 8'h44});
    post(make_read(TBL_VIS, tree_last, 0, 5, 1, 64'h0000_0005_0000_0080));
    expected_cpls[expected_cpls.size()-1].ecc_uncorrectable = 1'b1;
    post(make_counter_read(9, 1));
    expected_cpls[expected_cpls.size()-1].ecc_corrected = 1'b1;
    post(make_read(TBL_COUNTER, 0, 1, 9, 0, 64'h0000_0005_0000_00C0));
    expected_cpls[expected_cpls.size()-1].ecc_uncorrectable = 1'b1;
    expected_events.push_back(make_event(1'b1, TBL_VIS));
    expected_events.push_back(make_event(1'b0, TBL_COUNTER));
    expected_events.push_back(make_event(1'b1, TBL_COUNTER));
    doorbell();
    settle("counter read ECC");
    check(rdbk_block(64'h0000_0005_0000_00C0) == '0, "counter copy after the clear");
    expect_reg(12'h078, 32'd2, "ECC_CORR_CNT after the counter read");
    expect_reg(12'h07C, 32'd3, "ECC_UNCORR_CNT after the counter read");

    entry = '0;
    entry.code = LOG_READ_ECC;
    entry.tree = 4'(tree_last);
    entry.table_sel = TBL_VIS;
    entry.gen = 1'b1;
    entry.index = 5;
    entry.desc_index = 3;
    entry.syndrome = 8'h21;
    check_entry(entry, "visibility read log");
    entry = '0;
    entry.code = LOG_READ_CORR;
    entry.table_sel = TBL_COUNTER;
    entry.stage = CTR_BOTH;
    entry.index = 9;
    entry.desc_index = 4;
    entry.syndrome = 8'h9A;
    check_entry(entry, "counter read log");
    entry.code = LOG_READ_ECC;
    entry.stage = 1;
    entry.desc_index = 5;
    entry.syndrome = 8'h44;
    check_entry(entry, "counter copy read log");
    expect_reg(12'h06C, 32'h0, "log empty after the reads");
    csr_read(12'h014, data);
    check(data[1] == 0, "read ECC must not halt");
  endtask

  // Reads of every table with junk in the descriptor fields that the word
  // does not have. Each log entry must carry the word's location only, and a
  // refused descriptor is logged with its own fields.
  task automatic test_read_location();
    desc_t reads[$];
    log_entry_t wanted[$];
    desc_t d;
    log_entry_t entry;
    int unsigned index;
    longint unsigned rdbk;
    int unsigned last_level;
    int unsigned junk_tree;
    int unsigned junk_stage;
    int unsigned junk_index;
    clear_done = 1'b1;
    ring_setup(32, 32, 0);
    rdbk = 64'h0000_0007_0000_0000;
    last_level = NODE_STAGES - 1;

    // Tree, stage and index hold junk unless the table has them. Every read
    // sets gen, which is junk for the shared tables.
    for (int t = 0; t <= 8; t++) begin
      if (t == TBL_OVF && OVF_ENTRIES == 0) continue;
      junk_tree = $urandom_range(1, 7);
      junk_stage = $urandom_range(1, 31);
      junk_index = $urandom_range(1, 16'hFFFF);
      d = make_read(table_e'(t), junk_tree, junk_stage, junk_index, 1, rdbk + 64 * t);
      case (t)
        TBL_NODE, TBL_BASE: begin
          d.hdr.tree  = 3'(tree_last);
          d.hdr.stage = 5'(last_level);
          d.hdr.index = 16'($urandom_range(spec_level_depth(last_level) - 1));
        end
        TBL_LEAF: begin
          d.hdr.tree  = 3'(tree_last);
          d.hdr.index = 16'($urandom_range(SPEC_LEAVES - 1));
        end
        TBL_ROOT: d.hdr.tree = 3'(tree_last);
        TBL_SLOT, TBL_VIS: begin
          d.hdr.tree  = 3'(tree_last);
          d.hdr.index = 16'($urandom_range(spec_buckets() - 1));
          if (t == TBL_SLOT) d.hdr.stage = 5'(BUCKET_STAGES - 1);
        end
        TBL_ACTION: d.hdr.index = 16'($urandom_range(SPEC_ACTIONS - 1));
        TBL_OVF: d.hdr.index = 16'(OVF_ENTRIES - 1);
        default: begin
          d.hdr.stage = 5'd1;
          d.hdr.index = 16'($urandom_range(SPEC_ACTIONS - 1));
        end
      endcase
      reads.push_back(d);
    end
    d = make_counter_read($urandom_range(SPEC_ACTIONS - 1), 1);
    d.hdr.tree = 3'($urandom_range(1, 7));
    d.hdr.gen = 1'b1;
    reads.push_back(d);

    // The first read finds a corrected word, the others uncorrectable ones
    foreach (reads[i]) begin
      bit uncorrectable;
      table_e table_sel;
      uncorrectable = i != 0;
      table_sel = reads[i].hdr.opcode == OP_CTR_RD ? TBL_COUNTER : reads[i].hdr.table_sel;
      entry = spec_read_entry(reads[i].hdr, host_prod);
      entry.code = uncorrectable ? LOG_READ_ECC : LOG_READ_CORR;
      entry.syndrome = 8'(8'h31 + 8'(i));
      wanted.push_back(entry);
      read_flags_q.push_back('{uncorrectable: uncorrectable, corrected: !uncorrectable,
                             syndrome: entry.syndrome});
      check(ref_status(reads[i].hdr, model_gen) == ST_OK, $sformatf(
            "location read %0d: not a legal descriptor", i));
      post(reads[i]);
      expected_cpls[expected_cpls.size()-1].ecc_corrected = !uncorrectable;
      expected_cpls[expected_cpls.size()-1].ecc_uncorrectable = uncorrectable;
      expected_events.push_back(make_event(uncorrectable, table_sel));
    end
    doorbell();
    settle("location reads");
    foreach (wanted[i]) begin
      check_entry(wanted[i], $sformatf("location read %0d (table %0d)", i, wanted[i].table_sel));
    end
    expect_reg(12'h06C, 32'h0, "log empty after the location reads");

    // Refused reads keep tree, stage and index as given
    reads.delete();
    d = make_counter_read(SPEC_ACTIONS, 0);
    d.hdr.tree = 3'($urandom_range(1, 7));
    reads.push_back(d);
    reads.push_back(make_read(TBL_VIS, tree_last, $urandom_range(1, 31), spec_buckets(), 1, rdbk));
    foreach (reads[i]) begin
      string what;
      what = $sformatf("refused location read %0d", i);
      check(ref_status(reads[i].hdr, model_gen) == ST_RANGE, {what, ": not a range error"});
      index = host_prod;
      post(reads[i]);
      doorbell();
      expect_halt(LOG_DESC_RANGE, index, what);
      settle(what);
      entry = '0;
      entry.code = LOG_DESC_RANGE;
      entry.tree = 4'(reads[i].hdr.tree);
      entry.table_sel = reads[i].hdr.opcode == OP_CTR_RD ? TBL_COUNTER : reads[i].hdr.table_sel;
      entry.stage = reads[i].hdr.stage;
      entry.gen = entry.table_sel == TBL_VIS && reads[i].hdr.gen;
      entry.index = reads[i].hdr.index;
      entry.desc_index = 16'(index);
      check_entry(entry, what);

      host_prod = index + 1;
      csr_write(12'h030, host_prod);
      resume_ring();
      expect_reg(12'h014, 32'h0000_0001, {what, ": running again"});
    end
  endtask

  // A read-and-clear whose completion write fails: the sum waits in the kept
  // completion and the read is not repeated after RESUME
  task automatic test_ctr_kept();
    int unsigned k;
    logic [31:0] data;
    cpl_t kept;
    clear_done = 1'b1;
    ring_setup(32, 32, 0);
    post(make_desc(OP_NOP, 0, 0, 0, 0, 0, 0));
    doorbell();
    settle("counter start");

    // Sums that wrap in both fields
    set_counter(77, '{bytes: 48'hFFFF_FFFF_FF00, packets: 40'hFF_FFFF_FFF0},
                '{bytes: 48'h0000_0000_0234, packets: 40'h00_0000_0025});
    write_latency = 40;
    k = host_prod;
    post(make_counter_read(77, 1));
    kept = expected_cpls[expected_cpls.size()-1];
    check(kept.packets == 40'h15 && kept.bytes == 48'h134, "counter sum model does not wrap");
    write_err_resp[cpl_addr(cpl_index(cpl_checked))] = SLVERR;
    doorbell();
    expect_halt(LOG_CPL_AXI, k + 1, "counter read");
    check(counter_reads == 1, "counter read not executed once");
    check(counter_value(77, 0) == '0 && counter_value(77, 1) == '0, "counter not cleared");
    for (int i = 0; i < 4; i++) begin
      csr_read(12'(12'h0A0 + 4 * i), data);
      check(data == kept[32*i+:32], $sformatf("counter read: SAVED_CPL%0d", i));
    end
    check_log(LOG_CPL_AXI, k, "counter read log");

    // Hits after the clear land in the copies and in the next read
    set_counter(77, '{bytes: 48'd640, packets: 40'd5}, '{bytes: 48'd64, packets: 40'd1});
    write_latency = 4;
    resume_ring();
    settle("counter read after resume");
    check(counter_reads == 1, "counter read repeated after RESUME");
    check(write_count[cpl_addr(k)] == 1, "kept completion not written once");
    post(make_counter_read(77, 0));
    doorbell();
    settle("counter read after the clear");
    check(counter_reads == 2, "second counter read");
  endtask

  // A counter read held on the side path while the COMMIT and writes behind
  // it run: the generation check follows the COMMIT at once, completions
  // keep ring order, and a failed completion write of the read keeps every
  // later completion too, so neither the clear nor the COMMIT runs again
  task automatic test_ctr_pass();
    int unsigned k;
    logic [31:0] data;
    cpl_t kept;
    clear_done = 1'b1;
    ring_setup(32, 32, 0);
    post(make_desc(OP_NOP, 0, 0, 0, 0, 0, 0));
    doorbell();
    settle("pass start");
    ctr_side = 1'b1;
    ctr_hold = 400;

    // The write tagged N after the COMMIT is legal only once the engine
    // counts that COMMIT, whose completion is still held
    set_counter(12, '{bytes: 48'd6400, packets: 40'd100}, '{bytes: 48'd640, packets: 40'd10});
    k = host_prod;
    post(make_counter_read(12, 0));
    post(make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
    post(make_desc(OP_NODE_WR, tree_last, 1, 3, !model_gen, 0, 1));
    post(make_desc(OP_ACT_WR, 0, 0, 9, 0, 1, 0));
    doorbell();
    wait_cycles(200);
    check(side_busy, "pass: counter read not held");
    check(commits_done == 1, "pass: COMMIT behind the counter read did not run");
    expect_reg(12'h040, cpl_index(cpl_checked), "pass: completion written ahead of the counter read");
    settle("pass: counter read, COMMIT and writes");
    check(counter_reads == 1, "pass: counter read count");

    // A write tagged with the generation the COMMIT made current is refused
    k = host_prod;
    post(make_counter_read(12, 0));
    post(make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
    post(make_desc(OP_RULE_WR, tree_mid, 0, 4, model_gen, 0, 1));
    doorbell();
    expect_halt(LOG_DESC_LIVE_GEN, k + 2, "pass: write tagged C behind a held counter read");
    settle("pass: write tagged C");
    check(commits_done == 2, "pass: second COMMIT");
    drain_log();
    csr_write(12'h030, host_prod);
    resume_ring();

    // SLVERR on the read-and-clear's completion, with a COMMIT and a write
    // already run behind it
    set_counter(12, '{bytes: 48'd128, packets: 40'd2}, '{bytes: 48'd64, packets: 40'd1});
    k = host_prod;
    post(make_counter_read(12, 1));
    kept = expected_cpls[expected_cpls.size()-1];
    post(make_desc(OP_COMMIT, 0, 0, 0, 0, 0, 0));
    post(make_desc(OP_NODE_WR, 0, 2, 1, !model_gen, 0, 1));
    write_latency = 40;
    write_err_resp[cpl_addr(cpl_index(cpl_checked))] = SLVERR;
    doorbell();
    expect_halt(LOG_CPL_AXI, k + 3, "pass: failed completion of the counter read");
    check(counter_reads == 3 && commits_done == 3, "pass: ops behind the read did not run once");
    check(counter_value(12, 0) == '0 && counter_value(12, 1) == '0, "pass: counter not cleared");
    for (int i = 0; i < 4; i++) begin
      csr_read(12'(12'h0A0 + 4 * i), data);
      check(data == kept[32*i+:32], $sformatf("pass: SAVED_CPL%0d", i));
    end
    check_log(LOG_CPL_AXI, k, "pass: completion error log");
    write_latency = 4;
    resume_ring();
    settle("pass: after resume");
    check(counter_reads == 3, "pass: counter read repeated after RESUME");
    check(commits_done == 3, "pass: COMMIT repeated after RESUME");
    check(write_count[cpl_addr(k)] == 1, "pass: kept completion not written once");
    ctr_side = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  task automatic reset_all();
    rst_n = 1'b0;
    clear_done = 1'b0;
    model_gen = 0;
    commits_done = 0;
    counter_reads = 0;
    ops_seen.delete();
    expected_ops.delete();
    expected_cpls.delete();
    expected_events.delete();
    events_seen.delete();
    ops_checked = 0;
    cpl_checked = 0;
    read_log.delete();
    write_count.delete();
    mem.delete();
    tables.delete();
    counter_copy.delete();
    expected_counter.delete();
    read_err_beat.delete();
    read_err_resp.delete();
    write_err_resp.delete();
    read_flags_q.delete();
    read_latency  = 5;
    write_latency = 4;
    gen_latency   = 3;
    ctr_side      = 1'b0;
    ctr_hold      = 0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  string test_names[] = '{
      "opcodes",
      "errors",
      "fetch_err",
      "case_a",
      "case_b",
      "wrap",
      "inject",
      "read_ecc",
      "ctr_kept",
      "ctr_pass",
      "read_location"
  };

  initial begin
    string name;
    string run_list[$];
    int unsigned seed;
    csr_awvalid = 1'b0;
    csr_wvalid = 1'b0;
    csr_arvalid = 1'b0;
    csr_bready = 1'b0;
    csr_rready = 1'b0;
    csr_awaddr = '0;
    csr_araddr = '0;
    csr_wdata = '0;
    csr_wstrb = '0;
    ready_percent = 80;
    op_ready_percent = 70;
    rst_n = 1'b0;
    clear_done = 1'b0;
    tree_mid = NUM_TREES > 2 ? 2 : NUM_TREES - 1;
    tree_last = NUM_TREES - 1;

    if (!$value$plusargs("TEST=%s", name)) name = "all";
    if (name.len() > 4 && name.substr(0, 3) == "upd_") name = name.substr(4, name.len() - 1);
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    if (name == "all") begin
      foreach (test_names[i]) run_list.push_back(test_names[i]);
    end else begin
      run_list.push_back(name);
    end

    // One call site per test keeps each test body once in the Verilator build
    foreach (run_list[i]) begin
      int unsigned errors_before;
      errors_before = errors;
      reset_all();
      case (run_list[i])
        "opcodes":       test_opcodes();
        "errors":        test_errors();
        "fetch_err":     test_fetch_err();
        "case_a":        test_case_a();
        "case_b":        test_case_b();
        "wrap":          test_wrap();
        "inject":        test_inject();
        "read_ecc":      test_read_ecc();
        "ctr_kept":      test_ctr_kept();
        "ctr_pass":      test_ctr_pass();
        "read_location": test_read_location();
        default:         check(0, {"unknown test ", run_list[i]});
      endcase
      $display("[%0d] %s %s", cycle, errors == errors_before ? "done" : "FAILED", run_list[i]);
    end

    if (errors == 0 && checks > 20) begin
      $display("PASS upd %s: %0d checks", name, checks);
    end else begin
      $error("FAIL upd %s: %0d of %0d checks failed", name, errors, checks);
    end
    $finish;
  end

  initial begin
    #20ms;
    $error("FAIL upd: timeout");
    $finish;
  end

endmodule
