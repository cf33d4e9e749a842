// Completion order of cla_upd_cpl across write errors and restarts
module cla_cpl_fv
  import cla_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic            i_clk,
    input logic            i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [63:0] i_base,
    input logic     [ 2:0] i_size,
    input logic     [ 2:0] i_prod_start,
    input logic            i_cons_step,
    input logic            i_alloc_try,
    input cpl_t            i_alloc_cpl,
    input logic            i_alloc_wait,
    input logic            i_alloc_rdbk,
    input logic     [63:0] i_alloc_rdbk_addr,
    input logic            i_done_try,
    input acc_ret_t        i_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            i_restart,
    input logic            i_awready,
    input logic            i_wready,
    input logic            i_bvalid_try,
    input logic     [ 1:0] i_bresp,
    input logic            i_watch
);

  localparam int unsigned QUEUE = 16;

  // Ring set-up is taken once, in the second cycle, and the reset covers the first three
  logic [ 1:0] started_r = '0;
  logic        rst_n;
  logic [63:0] base_r;
  logic [15:0] size_r;
  logic [15:0] prod_start_r;

  always_ff @(posedge i_clk) begin
    if (started_r == 2'd1) begin
      base_r       <= {2'b00, {42{i_base[20]}}, i_base[19:4], 4'h0};
      size_r       <= i_size < 3'd2 ? 16'd2 : 16'(i_size);
      prod_start_r <= i_prod_start < (i_size < 3'd2 ? 3'd2 : i_size) ? 16'(i_prod_start) : '0;
    end
    if (started_r != 2'd3) started_r <= started_r + 1'b1;
  end

  assign rst_n = started_r == 2'd3 && i_rst_n;

  // Completion ring registers, as the host and the register block keep them
  logic [15:0] prod_r;
  logic [15:0] cons_r;
  logic        cpl_inc;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      prod_r <= prod_start_r;
      cons_r <= prod_start_r;
    end else begin
      if (cpl_inc) prod_r <= prod_r + 16'd1 == size_r ? '0 : prod_r + 16'd1;
      if (i_cons_step && cons_r != prod_r) cons_r <= cons_r + 16'd1 == size_r ? '0 : cons_r + 16'd1;
    end
  end

  // Legal stimulus from the free inputs. Only the fields that steer the unit or
  // name a descriptor are free, the rest are held at zero to keep the proof small.
  logic            room;
  logic            running_r;
  logic            alloc;
  logic            done_valid;
  cpl_t            alloc_cpl;
  acc_ret_t        done;
  logic            alloc_wait;
  logic            restart;
  logic            err_state;
  logic            quiet;
  logic     [ 7:0] waiting_r;
  logic     [63:0] rdbk_addr;
  logic            halted_r;

  assign alloc      = i_alloc_try && room && running_r && !halted_r;
  assign done_valid = i_done_try && waiting_r != '0;
  assign alloc_wait = i_alloc_wait || i_alloc_rdbk;
  assign restart    = i_restart && (!err_state || quiet);
  assign rdbk_addr  = {1'b1, 51'd0, i_alloc_rdbk_addr[11:4], 4'h0};

  always_comb begin
    alloc_cpl            = '0;
    alloc_cpl.opcode     = i_alloc_cpl.opcode;
    alloc_cpl.desc_index = i_alloc_cpl.desc_index;
    done                 = '0;
    done.corrected       = i_done.corrected;
    done.uncorrectable   = i_done.uncorrectable;
  end

  // CPL_PROD reaches the slot register a cycle after reset. The engine takes
  // far longer than that to fetch its first descriptor. It also executes
  // nothing while it is halted on a write error, and the unit relies on that:
  // a reservation in the cycle of a restart would never be written.
  always_ff @(posedge i_clk) running_r <= rst_n;

  always_ff @(posedge i_clk) begin
    if (!rst_n) waiting_r <= '0;
    else waiting_r <= waiting_r + 8'(alloc && alloc_wait) - 8'(done_valid);
  end

  // AXI write slave
  logic [ 63:0] awaddr;
  logic         awvalid;
  logic [127:0] wdata;
  logic         wlast;
  logic         wvalid;
  logic         bready;
  logic         bvalid;
  logic         aw_fire;
  logic         w_last_fire;
  logic         b_fire;
  logic [  7:0] aw_count_r;
  logic [  7:0] w_count_r;
  logic [  7:0] b_count_r;

  assign aw_fire     = awvalid && i_awready;
  assign w_last_fire = wvalid && i_wready && wlast;
  assign bvalid      = i_bvalid_try && aw_count_r != b_count_r && w_count_r != b_count_r;
  assign b_fire      = bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      aw_count_r <= '0;
      w_count_r  <= '0;
      b_count_r  <= '0;
    end else begin
      aw_count_r <= aw_count_r + 8'(aw_fire);
      w_count_r  <= w_count_r + 8'(w_last_fire);
      b_count_r  <= b_count_r + 8'(b_fire);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic       [            3:0] awid;
  logic       [            7:0] awlen;
  logic       [            2:0] awsize;
  logic       [            1:0] awburst;
  logic       [           15:0] wstrb;
  logic                         commit_done;
  logic                         err;
  log_code_e                    err_code;
  logic       [CPL_BYTES*8-1:0] saved_cpl;
  logic                         read_corr;
  logic                         read_uncorr;
  logic                         ecc_log_valid;
  log_entry_t                   ecc_log;
  ecc_event_t                   event_out;
  logic                         axi_log_valid;
  log_entry_t                   axi_log;
  logic                         busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // The engine halts on the write error that the unit reports and stays
  // halted until its restart
  always_ff @(posedge i_clk) begin
    if (!rst_n) halted_r <= 1'b0;
    else if (err) halted_r <= 1'b1;
    else if (restart) halted_r <= 1'b0;
  end

  cla_upd_cpl #(
      .ENTRIES(ENTRIES)
  ) u_cpl (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_cpl_base       (base_r),
      .i_cpl_size       (size_r),
      .i_cpl_prod       (prod_r),
      .i_cpl_cons       (cons_r),
      .o_room           (room),
      .i_alloc          (alloc),
      .i_alloc_cpl      (alloc_cpl),
      .i_alloc_wait     (alloc_wait),
      .i_alloc_rdbk     (i_alloc_rdbk),
      .i_alloc_read     (alloc_wait),
      .i_alloc_rdbk_addr(rdbk_addr),
      .i_alloc_page_next(rdbk_addr[63:12] + 52'd1),
      .i_alloc_log      ('0),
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
      .o_busy           (busy)
  );

  // Ordinals: descriptors reserved, completions retired, the next completion
  // to be sent and the completions acknowledged in order since the last restart.
  // Readback blocks go above bit 63 and completions below it.
  logic [ 7:0] alloc_n_r;
  logic [ 7:0] retired_n_r;
  logic [ 7:0] sent_n_r;
  logic [15:0] sent_slot_r;
  logic [ 7:0] acked_n_r;
  logic        clean_r;
  logic        is_cpl_aw;
  logic [63:0] slot_addr;
  logic        restart_taken;

  assign is_cpl_aw     = !awaddr[63];
  assign slot_addr     = base_r + {44'd0, sent_slot_r, 4'h0};
  assign restart_taken = restart && err_state;

  // Bursts waiting for their response, in address order
  logic       queue_cpl_r  [QUEUE];
  logic [7:0] queue_ord_r  [QUEUE];
  logic [3:0] queue_head_r;
  logic [3:0] queue_tail_r;
  logic       head_cpl;
  logic [7:0] head_ord;
  logic       b_okay;

  assign head_cpl = queue_cpl_r[queue_head_r];
  assign head_ord = queue_ord_r[queue_head_r];
  assign b_okay   = !i_bresp[1];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      queue_head_r <= '0;
      queue_tail_r <= '0;
    end else begin
      if (aw_fire) begin
        queue_cpl_r[queue_tail_r] <= is_cpl_aw;
        queue_ord_r[queue_tail_r] <= sent_n_r;
        queue_tail_r              <= queue_tail_r + 1'b1;
      end
      if (b_fire) queue_head_r <= queue_head_r + 1'b1;
    end
  end

  logic restarted_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) restarted_r <= 1'b0;
    else if (restart_taken) restarted_r <= 1'b1;
  end

  logic [ 7:0] retired_next;
  logic [15:0] prod_next;

  assign retired_next = retired_n_r + 8'(cpl_inc);
  assign prod_next    = !cpl_inc ? prod_r : prod_r + 16'd1 == size_r ? '0 : prod_r + 16'd1;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      alloc_n_r   <= '0;
      retired_n_r <= '0;
      sent_n_r    <= '0;
      sent_slot_r <= prod_start_r;
      acked_n_r   <= '0;
      clean_r     <= 1'b1;
    end else begin
      alloc_n_r   <= alloc_n_r + 8'(alloc);
      retired_n_r <= retired_next;
      if (restart_taken) begin
        sent_n_r    <= retired_next;
        sent_slot_r <= prod_next;
        acked_n_r   <= retired_next;
        clean_r     <= 1'b1;
      end else begin
        if (aw_fire && is_cpl_aw) begin
          sent_n_r    <= sent_n_r + 1'b1;
          sent_slot_r <= sent_slot_r + 16'd1 == size_r ? '0 : sent_slot_r + 16'd1;
        end
        if (b_fire && !b_okay) clean_r <= 1'b0;
        if (b_fire && b_okay && head_cpl && clean_r) acked_n_r <= head_ord + 1'b1;
      end
    end
  end

  // The watched descriptor, chosen at its reservation and let go as it retires,
  // so that ordinals taken modulo 256 never meet an older one
  logic       watching_r;
  logic [7:0] watch_n_r;
  cpl_t       watch_cpl_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watching_r <= 1'b0;
    end else if (watching_r) begin
      if (cpl_inc && retired_n_r == watch_n_r) watching_r <= 1'b0;
    end else if (alloc && i_watch) begin
      watching_r  <= 1'b1;
      watch_n_r   <= alloc_n_r;
      watch_cpl_r <= alloc_cpl;
    end
  end

  // Pairs the address and the last data beat of each burst, whichever is first
  logic       aw_ahead_r;
  logic       aw_ahead_cpl_r;
  logic [7:0] aw_ahead_ord_r;
  logic       w_ahead_r;
  cpl_t       w_ahead_data_r;
  logic       pair;
  logic       pair_cpl;
  logic [7:0] pair_ord;
  cpl_t       pair_data;

  assign pair      = (aw_fire || aw_ahead_r) && (w_last_fire || w_ahead_r);
  assign pair_cpl  = aw_ahead_r ? aw_ahead_cpl_r : is_cpl_aw;
  assign pair_ord  = aw_ahead_r ? aw_ahead_ord_r : sent_n_r;
  assign pair_data = w_ahead_r ? w_ahead_data_r : cpl_t'(wdata);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      aw_ahead_r <= 1'b0;
      w_ahead_r  <= 1'b0;
    end else if (pair) begin
      aw_ahead_r <= 1'b0;
      w_ahead_r  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_ahead_r     <= 1'b1;
        aw_ahead_cpl_r <= is_cpl_aw;
        aw_ahead_ord_r <= sent_n_r;
      end
      if (w_last_fire) begin
        w_ahead_r      <= 1'b1;
        w_ahead_data_r <= cpl_t'(wdata);
      end
    end
  end

  // Cycles in a row with no burst on the bus while a completion is due and
  // nothing stops it: no op result outstanding and no write error held
  logic [1:0] idle_run_r;
  logic       due_idle;

  assign due_idle = !awvalid && !wvalid && sent_n_r != alloc_n_r && waiting_r == '0 && !err_state;

  always_ff @(posedge i_clk) begin
    if (!rst_n) idle_run_r <= '0;
    else if (!due_idle) idle_run_r <= '0;
    else if (idle_run_r != 2'd3) idle_run_r <= idle_run_r + 1'b1;
  end

  logic data_match;

  assign data_match = pair_data.desc_index == watch_cpl_r.desc_index &&
      pair_data.opcode == watch_cpl_r.opcode;

`ifdef FORMAL
  // Completions go to the ring in reservation order, each after the one before
  f_cpl_slot :
  assert property (@(posedge i_clk) !rst_n || !(aw_fire && is_cpl_aw) || awaddr == slot_addr);

  f_cpl_reserved :
  assert property (@(posedge i_clk) !rst_n || !(aw_fire && is_cpl_aw) ||
      8'(sent_n_r - retired_n_r) < 8'(alloc_n_r - retired_n_r));

  f_cpl_data :
  assert property (@(posedge i_clk) !rst_n || !(pair && pair_cpl && watching_r &&
      pair_ord == watch_n_r) || data_match);

  // Responses arrive in address order, so acknowledged completions stay in order
  f_ack_order :
  assert property (@(posedge i_clk) !rst_n || !(b_fire && b_okay && head_cpl && clean_r) ||
      head_ord == acked_n_r);

  // CPL_PROD moves past a descriptor once, after its completion is acknowledged
  f_retire_acked :
  assert property (@(posedge i_clk) !rst_n || !cpl_inc ||
      8'(acked_n_r - retired_n_r) != '0 && 8'(acked_n_r - retired_n_r) <= 8'(sent_n_r - retired_n_r));

  f_held :
  assert property (@(posedge i_clk) !rst_n || 32'(8'(alloc_n_r - retired_n_r)) <= ENTRIES);

  // Bursts never overlap
  f_one_burst :
  assert property (@(posedge i_clk) !rst_n || !(aw_fire && aw_ahead_r) && !(w_last_fire && w_ahead_r));

  // A due completion starts within two idle cycles
  f_progress :
  assert property (@(posedge i_clk) !rst_n || idle_run_r != 2'd3);

  // No reservation in the cycle of a restart
  f_no_alloc_at_restart :
  assert property (@(posedge i_clk) !rst_n || !(restart_taken && alloc));

  // A completion rewritten after a restart retires within the depth
  c_retire_after_restart :
  cover property (@(posedge i_clk) rst_n && cpl_inc && restarted_r);
`else
  a_cpl_slot :
  assert property (@(posedge i_clk) disable iff (!rst_n) aw_fire && is_cpl_aw |-> awaddr == slot_addr);

  a_cpl_reserved :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      aw_fire && is_cpl_aw |-> 8'(sent_n_r - retired_n_r) < 8'(alloc_n_r - retired_n_r));

  a_cpl_data :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      pair && pair_cpl && watching_r && pair_ord == watch_n_r |-> data_match);

  a_ack_order :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      b_fire && b_okay && head_cpl && clean_r |-> head_ord == acked_n_r);

  a_retire_acked :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      cpl_inc |-> 8'(acked_n_r - retired_n_r) != '0 &&
      8'(acked_n_r - retired_n_r) <= 8'(sent_n_r - retired_n_r));

  a_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(8'(alloc_n_r - retired_n_r)) <= ENTRIES);

  a_one_burst :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(aw_fire && aw_ahead_r) && !(w_last_fire && w_ahead_r));

  a_progress :
  assert property (@(posedge i_clk) disable iff (!rst_n) due_idle [* 3] |-> 1'b0);

  a_no_alloc_at_restart :
  assert property (@(posedge i_clk) disable iff (!rst_n) restart_taken |-> !alloc);
`endif

endmodule
