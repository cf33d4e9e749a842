// Halt of the real executor against the completion unit's write error
module cla_cpl_halt_fv
  import cla_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_ring_en,
    input logic             i_resume,
    input logic             i_desc_valid,
    input desc_hdr_t        i_desc_hdr,
    input logic             i_desc_err,
    input logic      [15:0] i_desc_index,
    input logic             i_op_ready,
    input logic             i_done_try,
    /* verilator lint_off UNUSEDSIGNAL */
    input acc_ret_t         i_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             i_cons_step,
    input logic             i_awready,
    input logic             i_wready,
    input logic             i_bvalid_try,
    input logic      [ 1:0] i_bresp
);

  localparam int unsigned NUM_TREES = 1;
  localparam int unsigned NODE_STAGES = 4;
  localparam int unsigned BUCKET_STAGES = 2;
  localparam int unsigned OVF_ENTRIES = 2;
  localparam logic [15:0] CMD_SLOTS = 16'd8;
  localparam logic [15:0] CPL_SLOTS = 16'd5;
  localparam logic [63:0] CPL_BASE = 64'h0000_0000_0001_0000;

  // Reset covers the first cycle
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && i_rst_n;

  // Completion ring registers, as the host and the register block keep them
  logic [15:0] prod_r;
  logic [15:0] cons_r;
  logic        cpl_inc;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      prod_r <= '0;
      cons_r <= '0;
    end else begin
      if (cpl_inc) prod_r <= prod_r + 16'd1 == CPL_SLOTS ? '0 : prod_r + 16'd1;
      if (i_cons_step && cons_r != prod_r)
        cons_r <= cons_r + 16'd1 == CPL_SLOTS ? '0 : cons_r + 16'd1;
    end
  end

  // Op results arrive in order for the reservations that wait for one, and
  // cla_gen switches the generation as each COMMIT is done
  logic           alloc;
  logic           alloc_wait;
  logic           done_valid;
  logic           commit_done;
  logic     [7:0] waiting_r;
  logic           gen_r;
  acc_ret_t       done;

  assign done_valid = i_done_try && waiting_r != '0;

  always_comb begin
    done               = '0;
    done.corrected     = i_done.corrected;
    done.uncorrectable = i_done.uncorrectable;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      waiting_r <= '0;
      gen_r     <= 1'b0;
    end else begin
      waiting_r <= waiting_r + 8'(alloc && alloc_wait) - 8'(done_valid);
      if (commit_done) gen_r <= !gen_r;
    end
  end

  // AXI write slave: a response follows an address and a last beat
  logic       awvalid;
  logic       wvalid;
  logic       wlast;
  logic       bready;
  logic       bvalid;
  logic [7:0] aw_count_r;
  logic [7:0] w_count_r;
  logic [7:0] b_count_r;

  assign bvalid = i_bvalid_try && aw_count_r != b_count_r && w_count_r != b_count_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      aw_count_r <= '0;
      w_count_r  <= '0;
      b_count_r  <= '0;
    end else begin
      aw_count_r <= aw_count_r + 8'(awvalid && i_awready);
      w_count_r  <= w_count_r + 8'(wvalid && i_wready && wlast);
      b_count_r  <= b_count_r + 8'(bvalid && bready);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic                         inject_clear;
  logic                         run;
  logic                         desc_pop;
  logic                         op_valid;
  host_op_t                     op;
  logic                         cons_inc;
  logic                         halt;
  logic       [            7:0] halt_code;
  logic                         exec_busy;
  logic                         host_pending;
  logic                         exec_log_valid;
  log_entry_t                   exec_log;
  logic       [            3:0] awid;
  logic       [           63:0] awaddr;
  logic       [            7:0] awlen;
  logic       [            2:0] awsize;
  logic       [            1:0] awburst;
  logic       [          127:0] wdata;
  logic       [           15:0] wstrb;
  logic       [CPL_BYTES*8-1:0] saved_cpl;
  logic                         read_corr;
  logic                         read_uncorr;
  logic                         ecc_log_valid;
  log_entry_t                   ecc_log;
  ecc_event_t                   event_out;
  logic                         axi_log_valid;
  log_entry_t                   axi_log;
  logic                         cpl_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                         room;
  cpl_t                         alloc_cpl;
  logic                         alloc_rdbk;
  logic                         alloc_read;
  logic       [           63:0] alloc_rdbk_addr;
  logic       [           51:0] alloc_page_next;
  log_entry_t                   alloc_log;
  logic                         err;
  log_code_e                    err_code;
  logic                         err_state;
  logic                         quiet;
  logic                         restart;
  logic                         halted;

  // Connected as in cla_upd
  cla_upd_exec #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) u_exec (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_ring_en        (i_ring_en),
      .i_clear_done     (1'b1),
      .i_resume         (i_resume),
      .i_cmd_size       (CMD_SLOTS),
      .i_cpl_size       (CPL_SLOTS),
      .i_gen            (gen_r),
      .i_ecc_inject     (2'd0),
      .o_inject_clear   (inject_clear),
      .o_run            (run),
      .i_desc_valid     (i_desc_valid),
      .o_desc_pop       (desc_pop),
      .i_desc_hdr       (i_desc_hdr),
      .i_desc_data_a    ('0),
      .i_desc_data_b    ('0),
      .i_desc_err       (i_desc_err),
      .i_desc_index     (i_desc_index),
      .o_op_valid       (op_valid),
      .i_op_ready       (i_op_ready),
      .o_op             (op),
      .i_commit_done    (commit_done),
      .i_cpl_room       (room),
      .o_alloc          (alloc),
      .o_alloc_cpl      (alloc_cpl),
      .o_alloc_wait     (alloc_wait),
      .o_alloc_rdbk     (alloc_rdbk),
      .o_alloc_read     (alloc_read),
      .o_alloc_rdbk_addr(alloc_rdbk_addr),
      .o_alloc_page_next(alloc_page_next),
      .o_alloc_log      (alloc_log),
      .i_cpl_err        (err),
      .i_cpl_err_code   (err_code),
      .i_cpl_err_state  (err_state),
      .i_cpl_quiet      (quiet),
      .o_restart        (restart),
      .o_cons_inc       (cons_inc),
      .o_halt           (halt),
      .o_halted         (halted),
      .o_halt_code      (halt_code),
      .o_busy           (exec_busy),
      .o_host_pending   (host_pending),
      .o_log_valid      (exec_log_valid),
      .o_log            (exec_log)
  );

  cla_upd_cpl #(
      .ENTRIES(4),
      .VIS_W  (BUCKET_STAGES)
  ) u_cpl (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_cpl_base       (CPL_BASE),
      .i_cpl_size       (CPL_SLOTS),
      .i_cpl_prod       (prod_r),
      .i_cpl_cons       (cons_r),
      .o_room           (room),
      .i_alloc          (alloc),
      .i_alloc_cpl      (alloc_cpl),
      .i_alloc_wait     (alloc_wait),
      .i_alloc_rdbk     (alloc_rdbk),
      .i_alloc_read     (alloc_read),
      .i_alloc_rdbk_addr(alloc_rdbk_addr),
      .i_alloc_page_next(alloc_page_next),
      .i_alloc_log      (alloc_log),
      .i_done_valid     (done_valid),
      .i_done           (done),
      .o_commit_done    (commit_done),
      .o_err            (err),
      .o_err_code       (err_code),
      .o_err_state      (err_state),
      .o_quiet          (quiet),
      .i_restart        (restart),
      .o_axi_awid       (awid),
      .o_axi_awaddr     (awaddr),
      .o_axi_awlen      (awlen),
      .o_axi_awsize     (awsize),
      .o_axi_awburst    (awburst),
      .o_axi_awvalid    (awvalid),
      .i_axi_awready    (i_awready),
      .o_axi_wdata      (wdata),
      .o_axi_wstrb      (wstrb),
      .o_axi_wlast      (wlast),
      .o_axi_wvalid     (wvalid),
      .i_axi_wready     (i_wready),
      .i_axi_bid        ('0),
      .i_axi_bresp      (i_bresp),
      .i_axi_bvalid     (bvalid),
      .o_axi_bready     (bready),
      .o_cpl_inc        (cpl_inc),
      .o_saved_cpl      (saved_cpl),
      .o_read_corr      (read_corr),
      .o_read_uncorr    (read_uncorr),
      .o_ecc_log_valid  (ecc_log_valid),
      .o_ecc_log        (ecc_log),
      .o_event          (event_out),
      .o_axi_log_valid  (axi_log_valid),
      .o_axi_log        (axi_log),
      .o_busy           (cpl_busy)
  );

  // The unit takes a restart while it holds a write error
  logic restart_taken;

  assign restart_taken = restart && err_state;

`ifdef FORMAL
  // A write error held by the unit keeps the engine halted
  f_halted_in_error :
  assert property (@(posedge i_clk) !rst_n || !err_state || halted);

  f_no_alloc_in_error :
  assert property (@(posedge i_clk) !rst_n || !(err_state && alloc));

  // No reservation in the cycle of a restart
  f_no_alloc_at_restart :
  assert property (@(posedge i_clk) !rst_n || !(restart_taken && alloc));
`else
  a_halted_in_error :
  assert property (@(posedge i_clk) disable iff (!rst_n) err_state |-> halted);

  a_no_alloc_in_error :
  assert property (@(posedge i_clk) disable iff (!rst_n) err_state |-> !alloc);

  a_no_alloc_at_restart :
  assert property (@(posedge i_clk) disable iff (!rst_n) restart_taken |-> !alloc);
`endif

endmodule
