// Command engine: descriptor ring, table ops to cla_gen, completions
//
// The prefetcher keeps several descriptors in flight on the AXI read
// channel, the executing step checks them one at a time in ring order and
// hands table ops to cla_gen, and the completion writer posts completions
// and readback blocks on the write channel. Halts drop the prefetched
// descriptors. Completions stay queued until their write responses are
// OKAY, so a failed write is repeated after RESUME instead of the op.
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

  localparam int unsigned FETCH_SLOTS = 4;
  localparam int unsigned KEPT_CPLS = 4;
  localparam int unsigned LOG_SOURCES = 3;
  localparam int unsigned LOG_EXEC = 0;
  localparam int unsigned LOG_AXI = 1;
  localparam int unsigned LOG_ECC = 2;

  logic                         run;
  logic                         desc_valid;
  logic                         desc_pop;
  desc_hdr_t                    desc_hdr;
  logic       [   DATA_A_W-1:0] desc_data_a;
  logic       [   DATA_B_W-1:0] desc_data_b;
  logic                         desc_err;
  logic       [           15:0] desc_index;
  logic                         drop_err;
  logic       [           15:0] drop_index;
  logic                         fetch_busy;

  logic                         cpl_room;
  logic                         alloc;
  cpl_t                         alloc_cpl;
  logic                         alloc_wait;
  logic                         alloc_rdbk;
  logic                         alloc_read;
  logic       [           63:0] alloc_rdbk_addr;
  logic       [           51:0] alloc_page_next;
  log_entry_t                   alloc_log;
  logic                         commit_done;
  logic                         cpl_err;
  log_code_e                    cpl_err_code;
  logic                         cpl_err_state;
  logic                         cpl_quiet;
  logic                         restart;
  logic                         exec_busy;
  logic                         cpl_busy;
  logic                         cpl_axi_log_valid;
  log_entry_t                   cpl_axi_log;
  log_entry_t                   drop_log;
  logic                         axi_log_cpl;
  logic                         axi_log_drop;
  logic                         exec_fetch_log;
  logic                         axi_logged_r;

  logic       [LOG_SOURCES-1:0] log_event;
  log_entry_t                   log_event_entry    [LOG_SOURCES];
  logic       [LOG_SOURCES-1:0] log_pending_r;
  log_entry_t                   log_pending_entry_r[LOG_SOURCES];
  logic       [LOG_SOURCES-1:0] log_take;

  // Prefetch
  cla_upd_fetch #(
      .SLOTS(FETCH_SLOTS)
  ) u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (run),
      .i_cmd_base   (i_cmd_base),
      .i_cmd_size   (i_cmd_size),
      .i_cmd_prod   (i_cmd_prod),
      .i_cmd_cons   (i_cmd_cons),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .o_desc_valid (desc_valid),
      .i_desc_pop   (desc_pop),
      .o_desc_hdr   (desc_hdr),
      .o_desc_data_a(desc_data_a),
      .o_desc_data_b(desc_data_b),
      .o_desc_err   (desc_err),
      .o_desc_index (desc_index),
      .o_drop_err   (drop_err),
      .o_drop_index (drop_index),
      .o_busy       (fetch_busy)
  );

  // Checks and ops
  cla_upd_exec #(
      .NUM_TREES    (NUM_TREES),
      .NODE_STAGES  (NODE_STAGES),
      .BUCKET_STAGES(BUCKET_STAGES),
      .OVF_ENTRIES  (OVF_ENTRIES)
  ) u_exec (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ring_en        (i_ring_en),
      .i_clear_done     (i_clear_done),
      .i_resume         (i_resume),
      .i_cmd_size       (i_cmd_size),
      .i_cpl_size       (i_cpl_size),
      .i_gen            (i_gen),
      .i_ecc_inject     (i_ecc_inject),
      .o_inject_clear   (o_inject_clear),
      .o_run            (run),
      .i_desc_valid     (desc_valid),
      .o_desc_pop       (desc_pop),
      .i_desc_hdr       (desc_hdr),
      .i_desc_data_a    (desc_data_a),
      .i_desc_data_b    (desc_data_b),
      .i_desc_err       (desc_err),
      .i_desc_index     (desc_index),
      .o_op_valid       (o_op_valid),
      .i_op_ready       (i_op_ready),
      .o_op             (o_op),
      .i_commit_done    (commit_done),
      .i_cpl_room       (cpl_room),
      .o_alloc          (alloc),
      .o_alloc_cpl      (alloc_cpl),
      .o_alloc_wait     (alloc_wait),
      .o_alloc_rdbk     (alloc_rdbk),
      .o_alloc_read     (alloc_read),
      .o_alloc_rdbk_addr(alloc_rdbk_addr),
      .o_alloc_page_next(alloc_page_next),
      .o_alloc_log      (alloc_log),
      .i_cpl_err        (cpl_err),
      .i_cpl_err_code   (cpl_err_code),
      .i_cpl_err_state  (cpl_err_state),
      .i_cpl_quiet      (cpl_quiet),
      .o_restart        (restart),
      .o_cons_inc       (o_cmd_cons_inc),
      .o_halt           (o_halt),
      .o_halted         (o_halted),
      .o_halt_code      (o_halt_code),
      .o_busy           (exec_busy),
      .o_host_pending   (o_host_pending),
      .o_log_valid      (log_event[LOG_EXEC]),
      .o_log            (log_event_entry[LOG_EXEC])
  );

  // Completions and readback
  cla_upd_cpl #(
      .ENTRIES(KEPT_CPLS),
      .VIS_W  (BUCKET_STAGES)
  ) u_cpl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cpl_base       (i_cpl_base),
      .i_cpl_size       (i_cpl_size),
      .i_cpl_prod       (i_cpl_prod),
      .i_cpl_cons       (i_cpl_cons),
      .o_room           (cpl_room),
      .i_alloc          (alloc),
      .i_alloc_cpl      (alloc_cpl),
      .i_alloc_wait     (alloc_wait),
      .i_alloc_rdbk     (alloc_rdbk),
      .i_alloc_read     (alloc_read),
      .i_alloc_rdbk_addr(alloc_rdbk_addr),
      .i_alloc_page_next(alloc_page_next),
      .i_alloc_log      (alloc_log),
      .i_done_valid     (i_done_valid),
      .i_done           (i_done),
      .o_commit_done    (commit_done),
      .o_err            (cpl_err),
      .o_err_code       (cpl_err_code),
      .o_err_state      (cpl_err_state),
      .o_quiet          (cpl_quiet),
      .i_restart        (restart),
      .o_axi_awid       (o_axi_awid),
      .o_axi_awaddr     (o_axi_awaddr),
      .o_axi_awlen      (o_axi_awlen),
      .o_axi_awsize     (o_axi_awsize),
      .o_axi_awburst    (o_axi_awburst),
      .o_axi_awvalid    (o_axi_awvalid),
      .i_axi_awready    (i_axi_awready),
      .o_axi_wdata      (o_axi_wdata),
      .o_axi_wstrb      (o_axi_wstrb),
      .o_axi_wlast      (o_axi_wlast),
      .o_axi_wvalid     (o_axi_wvalid),
      .i_axi_wready     (i_axi_wready),
      .i_axi_bid        (i_axi_bid),
      .i_axi_bresp      (i_axi_bresp),
      .i_axi_bvalid     (i_axi_bvalid),
      .o_axi_bready     (o_axi_bready),
      .o_cpl_inc        (o_cpl_prod_inc),
      .o_saved_cpl      (o_saved_cpl),
      .o_read_corr      (o_read_corr),
      .o_read_uncorr    (o_read_uncorr),
      .o_ecc_log_valid  (log_event[LOG_ECC]),
      .o_ecc_log        (log_event_entry[LOG_ECC]),
      .o_event          (o_event),
      .o_axi_log_valid  (cpl_axi_log_valid),
      .o_axi_log        (cpl_axi_log),
      .o_busy           (cpl_busy)
  );

  // First AXI error of a halt
  //
  // Only one AXI entry is logged per halt, whichever of the completion
  // writer, the halt on a failed fetch or a discarded fetch burst reports
  // first. Discarded bursts count only while halted, because after RESUME
  // their descriptors are fetched again and a lasting error halts anew.
  always_comb begin
    drop_log            = '0;
    drop_log.code       = LOG_FETCH_AXI;
    drop_log.desc_index = drop_index;
  end

  assign exec_fetch_log = log_event[LOG_EXEC] && log_event_entry[LOG_EXEC].code == LOG_FETCH_AXI;
  assign axi_log_cpl = cpl_axi_log_valid && !axi_logged_r;
  assign axi_log_drop = drop_err && o_halted && !axi_logged_r && !cpl_axi_log_valid;
  assign log_event[LOG_AXI] = axi_log_cpl || axi_log_drop;
  assign log_event_entry[LOG_AXI] = axi_log_cpl ? cpl_axi_log : drop_log;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      axi_logged_r <= 1'b0;
    end else if (restart) begin
      axi_logged_r <= 1'b0;
    end else if (log_event[LOG_AXI] || exec_fetch_log) begin
      axi_logged_r <= 1'b1;
    end
  end

  // Log entries, one per cycle. Each source adds at most one entry every few
  // cycles, so one held entry per source is enough.
  always_comb begin
    log_take = '0;
    for (int s = LOG_SOURCES - 1; s >= 0; s--) begin
      if (log_pending_r[s]) log_take = LOG_SOURCES'(1) << s;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_pending_r <= '0;
    end else begin
      log_pending_r <= (log_pending_r & ~log_take) | log_event;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < LOG_SOURCES; s++) begin
      if (log_event[s]) log_pending_entry_r[s] <= log_event_entry[s];
    end
  end

  always_comb begin
    o_log = '0;
    for (int s = 0; s < LOG_SOURCES; s++) begin
      if (log_take[s]) o_log = log_pending_entry_r[s];
    end
  end

  assign o_log_valid = log_take != '0;

  // Kept completions wait for RESUME, so in its error state the completion
  // unit is busy only while a write or its response is outstanding
  assign o_busy = fetch_busy || exec_busy || (cpl_err_state ? !cpl_quiet : cpl_busy) ||
      (run && i_cmd_cons != i_cmd_prod);

  // Assertions
`ifndef SYNTHESIS
  if (OVF_ENTRIES > 512) begin : g_bad_ovf
    $error("cla_upd: OVF_ENTRIES above 512");
  end

  for (genvar s = 0; s < LOG_SOURCES; s++) begin : g_log_check
    a_log_not_lost :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        log_event[s] |-> !log_pending_r[s] || log_take[s]);
  end

  // AXI entries from every source since the halt began
  logic axi_entry;
  logic axi_entries_r;

  assign axi_entry = log_event[LOG_AXI] || exec_fetch_log;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      axi_entries_r <= 1'b0;
    end else if (o_halt) begin
      axi_entries_r <= axi_entry;
    end else if (axi_entry) begin
      axi_entries_r <= 1'b1;
    end
  end

  a_one_axi_log :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) axi_entry && !o_halt |-> !axi_entries_r);

  // Kept completions are written again after the restart
  a_busy_after_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart && cpl_err_state |=> o_busy);

  a_axi_log_halts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      log_event[LOG_AXI] |-> o_halted || o_halt);

  a_log_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(log_take));
`endif

endmodule
