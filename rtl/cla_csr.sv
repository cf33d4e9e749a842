// Control and status registers behind the AXI4-Lite slave
//
// A write is taken when address and data are both offered and no request or
// response is pending, and a read likewise, so each channel holds at most one
// transaction. The accepted request is registered first and carried out in
// the next cycle, which also raises the response, so the port address never
// reaches the register logic in the cycle it arrives. Ready follows i_rst_n
// directly: the port answers in the first cycle after reset and takes nothing
// during it.
module cla_csr
  import cla_pkg::*;
  import cla_layout_pkg::*;
#(
    parameter int unsigned NUM_TREES     = 4,
    parameter int unsigned NODE_STAGES   = 12,
    parameter int unsigned BUCKET_STAGES = 8,
    parameter int unsigned OVF_ENTRIES   = 256,
    parameter int unsigned PROFILE_CODE  = 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Register port
    input  logic                          i_csr_awvalid,
    output logic                          o_csr_awready,
    input  logic       [  CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic                          i_csr_wvalid,
    output logic                          o_csr_wready,
    input  logic       [            31:0] i_csr_wdata,
    input  logic       [             3:0] i_csr_wstrb,
    output logic                          o_csr_bvalid,
    input  logic                          i_csr_bready,
    output logic       [             1:0] o_csr_bresp,
    input  logic                          i_csr_arvalid,
    output logic                          o_csr_arready,
    input  logic       [  CSR_ADDR_W-1:0] i_csr_araddr,
    output logic                          o_csr_rvalid,
    input  logic                          i_csr_rready,
    output logic       [            31:0] o_csr_rdata,
    output logic       [             1:0] o_csr_rresp,
    output logic                          o_irq,
    // Lookup path settings and events
    output profile_t   [NUM_PROFILES-1:0] o_profile,
    output logic       [ACTION_IDX_W-1:0] o_default_action,
    output logic       [    ACTION_W-1:0] o_fail_action,
    output logic       [ACTION_IDX_W-1:0] o_fail_counter,
    output logic       [            15:0] o_upd_share,
    input  logic                          i_clear_done,
    input  logic                          i_gen,
    input  logic       [            15:0] i_live0,
    input  logic       [            15:0] i_live1,
    input  logic                          i_stat_lookup,
    input  logic                          i_stat_hit,
    input  logic                          i_stat_miss,
    input  logic                          i_stat_corr,
    input  logic                          i_stat_uncorr,
    input  logic                          i_log_res_valid,
    input  log_entry_t                    i_log_res,
    input  ecc_event_t                    i_event_lookup,
    // Scrubber
    output logic                          o_scrub_enable,
    output logic       [            15:0] o_scrub_interval,
    input  logic                          i_scrub_pass,
    input  logic       [            31:0] i_scrub_position,
    input  logic                          i_log_scrub_valid,
    input  log_entry_t                    i_log_scrub,
    input  ecc_event_t                    i_event_scrub,
    // Command engine
    output logic                          o_ring_en,
    output logic                          o_resume,
    output logic       [            63:0] o_cmd_base,
    output logic       [            15:0] o_cmd_size,
    output logic       [            15:0] o_cmd_prod,
    output logic       [            15:0] o_cmd_cons,
    output logic       [            63:0] o_cpl_base,
    output logic       [            15:0] o_cpl_size,
    output logic       [            15:0] o_cpl_prod,
    output logic       [            15:0] o_cpl_cons,
    output logic       [             1:0] o_ecc_inject,
    input  logic                          i_inject_clear,
    input  logic                          i_cmd_cons_inc,
    input  logic                          i_cpl_prod_inc,
    input  logic                          i_halt,
    input  logic                          i_halted,
    input  logic       [             7:0] i_halt_code,
    input  logic                          i_busy,
    input  logic       [ CPL_BYTES*8-1:0] i_saved_cpl,
    input  logic                          i_read_corr,
    input  logic                          i_read_uncorr,
    input  logic                          i_log_upd_valid,
    input  log_entry_t                    i_log_upd,
    input  ecc_event_t                    i_event_read
);

  // Word addresses
  localparam int unsigned WORD_W = CSR_ADDR_W - 2;
  localparam logic [WORD_W-1:0] A_ID = WORD_W'('h000 >> 2);
  localparam logic [WORD_W-1:0] A_BUILD0 = WORD_W'('h004 >> 2);
  localparam logic [WORD_W-1:0] A_BUILD1 = WORD_W'('h008 >> 2);
  localparam logic [WORD_W-1:0] A_BUILD2 = WORD_W'('h00C >> 2);
  localparam logic [WORD_W-1:0] A_CTRL = WORD_W'('h010 >> 2);
  localparam logic [WORD_W-1:0] A_STATUS = WORD_W'('h014 >> 2);
  localparam logic [WORD_W-1:0] A_INT_STATUS = WORD_W'('h018 >> 2);
  localparam logic [WORD_W-1:0] A_INT_ENABLE = WORD_W'('h01C >> 2);
  localparam logic [WORD_W-1:0] A_CMD_BASE_LO = WORD_W'('h020 >> 2);
  localparam logic [WORD_W-1:0] A_CMD_BASE_HI = WORD_W'('h024 >> 2);
  localparam logic [WORD_W-1:0] A_CMD_SIZE = WORD_W'('h028 >> 2);
  localparam logic [WORD_W-1:0] A_CMD_PROD = WORD_W'('h02C >> 2);
  localparam logic [WORD_W-1:0] A_CMD_CONS = WORD_W'('h030 >> 2);
  localparam logic [WORD_W-1:0] A_CPL_BASE_LO = WORD_W'('h034 >> 2);
  localparam logic [WORD_W-1:0] A_CPL_BASE_HI = WORD_W'('h038 >> 2);
  localparam logic [WORD_W-1:0] A_CPL_SIZE = WORD_W'('h03C >> 2);
  localparam logic [WORD_W-1:0] A_CPL_PROD = WORD_W'('h040 >> 2);
  localparam logic [WORD_W-1:0] A_CPL_CONS = WORD_W'('h044 >> 2);
  localparam logic [WORD_W-1:0] A_UPD_SHARE = WORD_W'('h048 >> 2);
  localparam logic [WORD_W-1:0] A_DEFAULT_ACTION = WORD_W'('h04C >> 2);
  localparam logic [WORD_W-1:0] A_FAIL_ACTION_LO = WORD_W'('h050 >> 2);
  localparam logic [WORD_W-1:0] A_FAIL_ACTION_HI = WORD_W'('h054 >> 2);
  localparam logic [WORD_W-1:0] A_FAIL_COUNTER = WORD_W'('h058 >> 2);
  localparam logic [WORD_W-1:0] A_ECC_INJECT = WORD_W'('h05C >> 2);
  localparam logic [WORD_W-1:0] A_GEN = WORD_W'('h060 >> 2);
  localparam logic [WORD_W-1:0] A_LIVE0 = WORD_W'('h064 >> 2);
  localparam logic [WORD_W-1:0] A_LIVE1 = WORD_W'('h068 >> 2);
  localparam logic [WORD_W-1:0] A_ERR_LOG_STATUS = WORD_W'('h06C >> 2);
  localparam logic [WORD_W-1:0] A_ERR_LOG_LO = WORD_W'('h070 >> 2);
  localparam logic [WORD_W-1:0] A_ERR_LOG_HI = WORD_W'('h074 >> 2);
  localparam logic [WORD_W-1:0] A_ECC_CORR_CNT = WORD_W'('h078 >> 2);
  localparam logic [WORD_W-1:0] A_ECC_UNCORR_CNT = WORD_W'('h07C >> 2);
  localparam logic [WORD_W-1:0] A_LOOKUP_CNT_LO = WORD_W'('h080 >> 2);
  localparam logic [WORD_W-1:0] A_LOOKUP_CNT_HI = WORD_W'('h084 >> 2);
  localparam logic [WORD_W-1:0] A_HIT_CNT_LO = WORD_W'('h088 >> 2);
  localparam logic [WORD_W-1:0] A_HIT_CNT_HI = WORD_W'('h08C >> 2);
  localparam logic [WORD_W-1:0] A_MISS_CNT_LO = WORD_W'('h090 >> 2);
  localparam logic [WORD_W-1:0] A_MISS_CNT_HI = WORD_W'('h094 >> 2);
  localparam logic [WORD_W-1:0] A_SAVED_CPL0 = WORD_W'('h0A0 >> 2);
  localparam logic [WORD_W-1:0] A_SAVED_CPL3 = WORD_W'('h0AC >> 2);
  localparam logic [WORD_W-1:0] A_SCRUB_CTRL = WORD_W'('h0B0 >> 2);
  localparam logic [WORD_W-1:0] A_SCRUB_PASS = WORD_W'('h0B4 >> 2);
  localparam logic [WORD_W-1:0] A_SCRUB_POS = WORD_W'('h0B8 >> 2);
  localparam logic [WORD_W-1:0] A_ECC_T_FIRST = WORD_W'('h100 >> 2);
  localparam logic [WORD_W-1:0] A_ECC_T_LAST = WORD_W'(('h104 + 8 * (NUM_TABLES - 1)) >> 2);
  localparam logic [WORD_W-1:0] A_PROFILE_FIRST = WORD_W'('h400 >> 2);
  localparam logic [WORD_W-1:0] A_PROFILE_LAST = WORD_W'('h4FC >> 2);

  localparam logic [31:0] BLOCK_ID = 32'h434C_4131;
  localparam logic [31:0] BUILD0 = {
    6'd0, 2'(PROFILE_CODE), 3'd0, 5'(BUCKET_STAGES), 3'd0, 5'(NODE_STAGES), 4'd0, 4'(NUM_TREES)
  };
  localparam logic [31:0] BUILD1 = {
    8'd0, 8'(latency(NODE_STAGES, BUCKET_STAGES)), 6'd0, 10'(OVF_ENTRIES)
  };
  localparam logic [31:0] BUILD2 = {
    16'(result_fifo_depth(NODE_STAGES, BUCKET_STAGES)), 16'(buckets(NUM_TREES, BUCKET_STAGES))
  };
  localparam logic [15:0] UPD_SHARE_RESET = 16'd32;

  // Interrupt bits
  localparam int unsigned INTS = 7;
  localparam int unsigned INT_HALT = 0;
  localparam int unsigned INT_CPL = 1;
  localparam int unsigned INT_ECC_CORR = 2;
  localparam int unsigned INT_ECC_UNCORR = 3;
  localparam int unsigned INT_LOG_OVF = 4;
  localparam int unsigned INT_CLEAR_DONE = 5;
  localparam int unsigned INT_LOG = 6;

  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  // Corrected entries keep the upper half of the log free for the rest
  localparam int unsigned LOG_CORR_LIMIT = 8;
  localparam int unsigned DIRECT_WORDS = 32'(A_SCRUB_POS) + 1;
  localparam int unsigned TABLE_WORDS = 2 * NUM_TABLES;
  localparam int unsigned DIRECT_EVENT_WORDS = 9;
  localparam int unsigned EVENT_WORDS = DIRECT_EVENT_WORDS + TABLE_WORDS;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Identity profile of the layout
  function automatic profile_t identity_profile();
    profile_t profile;
    profile = '0;
    for (int unsigned f = 0; f < NUM_FIELDS; f++) begin
      profile[f].offset = 9'(key_field_off(f));
      profile[f].width  = 8'(FIELD_W[f]);
    end
    return profile;
  endfunction

  localparam profile_t PROFILE_RESET = identity_profile();

  function automatic logic mapped(input logic [WORD_W-1:0] word);
    return word <= A_MISS_CNT_HI || (word >= A_SAVED_CPL0 && word <= A_SCRUB_POS) ||
        (word >= A_ECC_T_FIRST && word <= A_ECC_T_LAST) ||
        (word >= A_PROFILE_FIRST && word <= A_PROFILE_LAST);
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[b*8+:8] = strobe[b] ? data[b*8+:8] : old[b*8+:8];
    return result;
  endfunction

  // Port state
  logic                          bvalid_r;
  logic       [             1:0] bresp_r;
  logic                          rvalid_r;
  logic       [            31:0] rdata_r;
  logic       [             1:0] rresp_r;
  logic                          write;
  logic                          read;
  logic       [      WORD_W-1:0] write_word;
  logic       [      WORD_W-1:0] read_word;
  logic                          write_ok;
  logic                          read_ok;
  logic                          write_reg;
  logic                          read_reg;
  logic       [            31:0] read_data;

  // Requests held for one cycle
  logic                          write_pending_r;
  logic                          write_ok_r;
  logic       [      WORD_W-1:0] write_word_r;
  logic       [            31:0] write_data_r;
  logic       [             3:0] write_strobe_r;
  logic                          read_pending_r;
  logic                          read_ok_r;
  logic       [             5:0] read_field_r;
  logic                          read_log_r;
  logic       [DIRECT_WORDS-1:0] read_direct_r;
  logic       [ TABLE_WORDS-1:0] read_table_r;
  logic                          read_profile_r;

  // Registers
  logic                          ring_en_r;
  logic                          resume_r;
  logic       [        INTS-1:0] int_status_r;
  logic       [        INTS-1:0] int_enable_r;
  logic       [        INTS-1:0] int_set;
  logic       [            63:0] cmd_base_r;
  logic       [            15:0] cmd_size_r;
  logic       [            15:0] cmd_prod_r;
  logic       [            15:0] cmd_cons_r;
  logic       [            63:0] cpl_base_r;
  logic       [            15:0] cpl_size_r;
  logic       [            15:0] cpl_prod_r;
  logic       [            15:0] cpl_cons_r;
  logic       [            15:0] upd_share_r;
  logic       [ACTION_IDX_W-1:0] default_action_r;
  logic       [    ACTION_W-1:0] fail_action_r;
  logic       [ACTION_IDX_W-1:0] fail_counter_r;
  logic       [             1:0] ecc_inject_r;
  logic                          clear_done_r;
  profile_t   [NUM_PROFILES-1:0] profile_r;
  logic                          scrub_enable_r;
  logic       [            15:0] scrub_interval_r;

  // Event counts
  logic       [ EVENT_WORDS-1:0] event_clear;
  logic       [ EVENT_WORDS-1:0] event_select;
  logic       [            31:0] event_data;
  logic                          event_corr;
  logic                          event_uncorr;

  // Error log
  logic                          log_overflow;
  logic                          log_valid;
  log_entry_t                    log_data;
  logic       [ LOG_COUNT_W-1:0] log_count;
  logic                          log_read;
  logic                          log_clear_overflow;
  logic                          log_enter;
  logic                          log_drop;

  // Handshakes
  assign write = i_rst_n && !bvalid_r && !write_pending_r && i_csr_awvalid && i_csr_wvalid;
  assign read = i_rst_n && !rvalid_r && !read_pending_r && i_csr_arvalid;
  assign write_word = i_csr_awaddr[CSR_ADDR_W-1:2];
  assign read_word = i_csr_araddr[CSR_ADDR_W-1:2];

  // An address inside a register is not a register address and answers SLVERR
  assign write_ok = mapped(write_word) && i_csr_awaddr[1:0] == '0;
  assign read_ok = mapped(read_word) && i_csr_araddr[1:0] == '0;

  assign o_csr_awready = write;
  assign o_csr_wready = write;
  assign o_csr_arready = read;

  // Request registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pending_r <= 1'b0;
      read_pending_r  <= 1'b0;
    end else begin
      write_pending_r <= write;
      read_pending_r  <= read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write) begin
      write_ok_r     <= write_ok;
      write_word_r   <= write_word;
      write_data_r   <= i_csr_wdata;
      write_strobe_r <= i_csr_wstrb;
    end
    if (read) begin
      read_ok_r <= read_ok;
      read_field_r <= read_word[5:0];
      read_log_r <= read_ok && read_word == A_ERR_LOG_HI;
      read_direct_r <= 32'(read_word) < DIRECT_WORDS ? DIRECT_WORDS'(1) << read_word : '0;
      read_table_r <= read_word >= A_ECC_T_FIRST && read_word <= A_ECC_T_LAST ?
          TABLE_WORDS'(1) << (read_word - A_ECC_T_FIRST) : '0;
      read_profile_r <= read_word >= A_PROFILE_FIRST && read_word <= A_PROFILE_LAST;
    end
  end

  assign write_reg = write_pending_r && write_ok_r;
  assign read_reg  = read_pending_r && read_ok_r;

  // Responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r  <= RESP_OKAY;
      rvalid_r <= 1'b0;
      rdata_r  <= '0;
      rresp_r  <= RESP_OKAY;
    end else begin
      if (write_pending_r) begin
        bvalid_r <= 1'b1;
        bresp_r  <= write_ok_r ? RESP_OKAY : RESP_SLVERR;
      end else if (i_csr_bready) begin
        bvalid_r <= 1'b0;
      end
      if (read_pending_r) begin
        rvalid_r <= 1'b1;
        rdata_r  <= read_ok_r ? read_data : '0;
        rresp_r  <= read_ok_r ? RESP_OKAY : RESP_SLVERR;
      end else if (i_csr_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_csr_bvalid = bvalid_r;
  assign o_csr_bresp  = bresp_r;
  assign o_csr_rvalid = rvalid_r;
  assign o_csr_rdata  = rdata_r;
  assign o_csr_rresp  = rresp_r;

  // Read mux
  //
  // The read is decoded into one-hot selects when it is taken, so the word
  // address does not fan out to every register in the cycle that reads. The
  // case below has a constant word in every pass of the loop and only picks
  // what each select gates.
  always_comb begin
    read_data = '0;
    for (int unsigned w = 0; w < DIRECT_WORDS; w++) begin
      logic [31:0] value;
      value = '0;
      case (WORD_W'(w))
        A_ID:             value = BLOCK_ID;
        A_BUILD0:         value = BUILD0;
        A_BUILD1:         value = BUILD1;
        A_BUILD2:         value = BUILD2;
        A_CTRL:           value = {31'd0, ring_en_r};
        A_STATUS:         value = {16'd0, i_halt_code, 5'd0, i_busy, i_halted, clear_done_r};
        A_INT_STATUS:     value = 32'(int_status_r);
        A_INT_ENABLE:     value = 32'(int_enable_r);
        A_CMD_BASE_LO:    value = cmd_base_r[31:0];
        A_CMD_BASE_HI:    value = cmd_base_r[63:32];
        A_CMD_SIZE:       value = 32'(cmd_size_r);
        A_CMD_PROD:       value = 32'(cmd_prod_r);
        A_CMD_CONS:       value = 32'(cmd_cons_r);
        A_CPL_BASE_LO:    value = cpl_base_r[31:0];
        A_CPL_BASE_HI:    value = cpl_base_r[63:32];
        A_CPL_SIZE:       value = 32'(cpl_size_r);
        A_CPL_PROD:       value = 32'(cpl_prod_r);
        A_CPL_CONS:       value = 32'(cpl_cons_r);
        A_UPD_SHARE:      value = 32'(upd_share_r);
        A_DEFAULT_ACTION: value = 32'(default_action_r);
        A_FAIL_ACTION_LO: value = fail_action_r[31:0];
        A_FAIL_ACTION_HI: value = fail_action_r[63:32];
        A_FAIL_COUNTER:   value = 32'(fail_counter_r);
        A_ECC_INJECT:     value = 32'(ecc_inject_r);
        A_GEN:            value = 32'(i_gen);
        A_LIVE0:          value = 32'(i_live0);
        A_LIVE1:          value = 32'(i_live1);
        A_ERR_LOG_STATUS: value = {log_overflow, 26'd0, log_count};
        A_ERR_LOG_LO:     value = log_valid ? log_data[31:0] : '0;
        A_ERR_LOG_HI:     value = log_valid ? log_data[63:32] : '0;
        A_SCRUB_CTRL:     value = {scrub_interval_r, 15'd0, scrub_enable_r};
        A_SCRUB_POS:      value = i_scrub_position;
        default: begin
          if (WORD_W'(w) >= A_SAVED_CPL0 && WORD_W'(w) <= A_SAVED_CPL3) begin
            value = i_saved_cpl[32*(w%4)+:32];
          end
        end
      endcase
      read_data = read_data | ({32{read_direct_r[w]}} & value);
    end

    read_data = read_data | event_data;

    if (read_profile_r) begin
      read_data = read_data | {
        8'd0,
        profile_r[read_field_r[5:3]][read_field_r[2:0]].width,
        7'd0,
        profile_r[read_field_r[5:3]][read_field_r[2:0]].offset
      };
    end
  end

  // Interrupt sources
  always_comb begin
    int_set                 = '0;
    int_set[INT_HALT]       = i_halt;
    int_set[INT_CPL]        = i_cpl_prod_inc;
    int_set[INT_ECC_CORR]   = event_corr;
    int_set[INT_ECC_UNCORR] = event_uncorr;
    int_set[INT_LOG_OVF]    = log_drop;
    int_set[INT_CLEAR_DONE] = i_clear_done && !clear_done_r;
    int_set[INT_LOG]        = log_enter;
  end

  // Host writes and engine updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_en_r        <= 1'b0;
      resume_r         <= 1'b0;
      int_status_r     <= '0;
      int_enable_r     <= '0;
      cmd_base_r       <= '0;
      cmd_size_r       <= '0;
      cmd_prod_r       <= '0;
      cmd_cons_r       <= '0;
      cpl_base_r       <= '0;
      cpl_size_r       <= '0;
      cpl_prod_r       <= '0;
      cpl_cons_r       <= '0;
      upd_share_r      <= UPD_SHARE_RESET;
      default_action_r <= '0;
      fail_action_r    <= '0;
      fail_counter_r   <= '0;
      ecc_inject_r     <= '0;
      clear_done_r     <= 1'b0;
      profile_r        <= {NUM_PROFILES{PROFILE_RESET}};
      scrub_enable_r   <= 1'b0;
      scrub_interval_r <= '0;
    end else begin
      resume_r     <= write_reg && write_word_r == A_CTRL && write_strobe_r[0] && write_data_r[1];
      clear_done_r <= clear_done_r || i_clear_done;

      // Engine updates, overridden by a host write in the same cycle
      if (i_cmd_cons_inc) cmd_cons_r <= cmd_cons_r + 16'd1 == cmd_size_r ? '0 : cmd_cons_r + 16'd1;
      if (i_cpl_prod_inc) cpl_prod_r <= cpl_prod_r + 16'd1 == cpl_size_r ? '0 : cpl_prod_r + 16'd1;
      if (i_inject_clear) ecc_inject_r <= '0;
      int_status_r <= int_status_r | int_set;

      if (write_reg) begin
        case (write_word_r)
          A_CTRL: if (write_strobe_r[0]) ring_en_r <= write_data_r[0];
          A_INT_STATUS:
          int_status_r <= (int_status_r & ~INTS'(merge(
              '0, write_data_r, write_strobe_r
          ))) | int_set;
          A_INT_ENABLE:
          int_enable_r <= INTS'(merge(32'(int_enable_r), write_data_r, write_strobe_r));
          A_CMD_BASE_LO:
          cmd_base_r[31:7] <= merge(cmd_base_r[31:0], write_data_r, write_strobe_r) [31:7];
          A_CMD_BASE_HI:
          cmd_base_r[63:32] <= merge(cmd_base_r[63:32], write_data_r, write_strobe_r);
          A_CMD_SIZE: cmd_size_r <= 16'(merge(32'(cmd_size_r), write_data_r, write_strobe_r));
          A_CMD_PROD: cmd_prod_r <= 16'(merge(32'(cmd_prod_r), write_data_r, write_strobe_r));
          A_CMD_CONS: begin
            if (i_halted || !ring_en_r) begin
              cmd_cons_r <= 16'(merge(32'(cmd_cons_r), write_data_r, write_strobe_r));
            end
          end
          A_CPL_BASE_LO:
          cpl_base_r[31:4] <= merge(cpl_base_r[31:0], write_data_r, write_strobe_r) [31:4];
          A_CPL_BASE_HI:
          cpl_base_r[63:32] <= merge(cpl_base_r[63:32], write_data_r, write_strobe_r);
          A_CPL_SIZE: cpl_size_r <= 16'(merge(32'(cpl_size_r), write_data_r, write_strobe_r));
          A_CPL_PROD: begin
            if (!ring_en_r) cpl_prod_r <= 16'(merge(32'(cpl_prod_r), write_data_r, write_strobe_r));
          end
          A_CPL_CONS: cpl_cons_r <= 16'(merge(32'(cpl_cons_r), write_data_r, write_strobe_r));
          A_UPD_SHARE: upd_share_r <= 16'(merge(32'(upd_share_r), write_data_r, write_strobe_r));
          A_DEFAULT_ACTION: begin
            default_action_r <=
                ACTION_IDX_W'(merge(32'(default_action_r), write_data_r, write_strobe_r));
          end
          A_FAIL_ACTION_LO:
          fail_action_r[31:0] <= merge(fail_action_r[31:0], write_data_r, write_strobe_r);
          A_FAIL_ACTION_HI: begin
            fail_action_r[63:32] <= merge(fail_action_r[63:32], write_data_r, write_strobe_r);
          end
          A_FAIL_COUNTER: begin
            fail_counter_r <=
                ACTION_IDX_W'(merge(32'(fail_counter_r), write_data_r, write_strobe_r));
          end
          // The value 3 is not a defined injection and is stored as 0
          A_SCRUB_CTRL: begin
            if (write_strobe_r[0]) scrub_enable_r <= write_data_r[0];
            if (write_strobe_r[2]) scrub_interval_r[7:0] <= write_data_r[23:16];
            if (write_strobe_r[3]) scrub_interval_r[15:8] <= write_data_r[31:24];
          end
          A_ECC_INJECT: begin
            if (write_strobe_r[0])
              ecc_inject_r <= write_data_r[1:0] == 2'd3 ? 2'd0 : write_data_r[1:0];
          end
          default: begin
            if (write_word_r >= A_PROFILE_FIRST && write_word_r <= A_PROFILE_LAST) begin
              if (write_strobe_r[0])
                profile_r[write_word_r[5:3]][write_word_r[2:0]].offset[7:0] <= write_data_r[7:0];
              if (write_strobe_r[1])
                profile_r[write_word_r[5:3]][write_word_r[2:0]].offset[8] <= write_data_r[8];
              if (write_strobe_r[2])
                profile_r[write_word_r[5:3]][write_word_r[2:0]].width <= write_data_r[23:16];
            end
          end
        endcase
      end
    end
  end

  // Event counts
  //
  // Words of the count module in register map order: ECC_CORR_CNT to
  // MISS_CNT_HI, SCRUB_PASS, then the per-table counts. Any write clears.
  function automatic logic [WORD_W-1:0] event_word(input int unsigned w);
    logic [WORD_W-1:0] word;
    case (w)
      0: word = A_ECC_CORR_CNT;
      1: word = A_ECC_UNCORR_CNT;
      2: word = A_LOOKUP_CNT_LO;
      3: word = A_LOOKUP_CNT_HI;
      4: word = A_HIT_CNT_LO;
      5: word = A_HIT_CNT_HI;
      6: word = A_MISS_CNT_LO;
      7: word = A_MISS_CNT_HI;
      8: word = A_SCRUB_PASS;
      default: word = A_ECC_T_FIRST + WORD_W'(w - DIRECT_EVENT_WORDS);
    endcase
    return word;
  endfunction

  always_comb begin
    for (int unsigned w = 0; w < EVENT_WORDS; w++) begin
      event_clear[w] = write_reg && write_word_r == event_word(w);
    end
    for (int unsigned w = 0; w < DIRECT_EVENT_WORDS; w++) begin
      event_select[w] = read_direct_r[32'(event_word(w))];
    end
    event_select[EVENT_WORDS-1:DIRECT_EVENT_WORDS] = read_table_r;
  end

  cla_csr_events u_events (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stat_lookup (i_stat_lookup),
      .i_stat_hit    (i_stat_hit),
      .i_stat_miss   (i_stat_miss),
      .i_stat_corr   (i_stat_corr),
      .i_stat_uncorr (i_stat_uncorr),
      .i_read_corr   (i_read_corr),
      .i_read_uncorr (i_read_uncorr),
      .i_event_lookup(i_event_lookup),
      .i_event_read  (i_event_read),
      .i_event_scrub (i_event_scrub),
      .i_scrub_pass  (i_scrub_pass),
      .i_clear       (event_clear),
      .i_read        (read_reg),
      .i_read_select (event_select),
      .o_read_data   (event_data),
      .o_corr        (event_corr),
      .o_uncorr      (event_uncorr)
  );

  // Error log
  assign log_read = read_pending_r && read_log_r;
  assign log_clear_overflow = write_reg && write_word_r == A_ERR_LOG_STATUS &&
      write_strobe_r[3] && write_data_r[31];

  cla_csr_log #(
      .DEPTH     (LOG_DEPTH),
      .CORR_LIMIT(LOG_CORR_LIMIT)
  ) u_log (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_log_upd_valid  (i_log_upd_valid),
      .i_log_upd        (i_log_upd),
      .i_log_res_valid  (i_log_res_valid),
      .i_log_res        (i_log_res),
      .i_log_scrub_valid(i_log_scrub_valid),
      .i_log_scrub      (i_log_scrub),
      .i_pop            (log_read),
      .i_clear_overflow (log_clear_overflow),
      .o_valid          (log_valid),
      .o_entry          (log_data),
      .o_count          (log_count),
      .o_overflow       (log_overflow),
      .o_enter          (log_enter),
      .o_drop           (log_drop)
  );

  // Outputs
  assign o_irq            = |(int_status_r & int_enable_r);
  assign o_profile        = profile_r;
  assign o_default_action = default_action_r;
  assign o_fail_action    = fail_action_r;
  assign o_fail_counter   = fail_counter_r;
  assign o_upd_share      = upd_share_r;
  assign o_ring_en        = ring_en_r;
  assign o_resume         = resume_r;
  assign o_cmd_base       = cmd_base_r;
  assign o_cmd_size       = cmd_size_r;
  assign o_cmd_prod       = cmd_prod_r;
  assign o_cmd_cons       = cmd_cons_r;
  assign o_cpl_base       = cpl_base_r;
  assign o_cpl_size       = cpl_size_r;
  assign o_cpl_prod       = cpl_prod_r;
  assign o_cpl_cons       = cpl_cons_r;
  assign o_ecc_inject     = ecc_inject_r;
  assign o_scrub_enable   = scrub_enable_r;
  assign o_scrub_interval = scrub_interval_r;

  // Assertions
`ifndef SYNTHESIS
  if (NUM_TREES < 1 || NUM_TREES > MAX_TREES || NODE_STAGES > MAX_NODE_STAGES ||
      BUCKET_STAGES > MAX_BUCKET_STAGES || OVF_ENTRIES > 512 ||
      PROFILE_CODE > 2) begin : g_bad_build
    $error("cla_csr: build parameter out of range");
  end

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_csr_awready && !o_csr_wready && !o_csr_arready);

  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_csr_bvalid && !i_csr_bready |=> o_csr_bvalid && $stable(
      o_csr_bresp
  ));

  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_csr_rvalid && !i_csr_rready |=> o_csr_rvalid && $stable(
      o_csr_rdata
  ));

  a_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq == ((int_status_r & int_enable_r) != '0));

  a_write_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && write |=> ##1 o_csr_bvalid);

  a_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && read |=> ##1 o_csr_rvalid);
`endif

endmodule
