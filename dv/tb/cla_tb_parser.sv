// Parser model: drives the key stream from a queue of keys
module cla_tb_parser
  import cla_tb_pkg::*;
  import cla_tb_env_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    output logic         o_tvalid,
    input  logic         i_tready,
    output logic [511:0] o_tdata,
    output logic [ 50:0] o_tuser
);

  typedef enum int {
    MODE_CONTINUOUS,
    MODE_PATTERN,
    MODE_BURST,
    MODE_RANDOM
  } mode_e;

  mode_e mode = MODE_CONTINUOUS;
  int pattern_on = 119;
  int pattern_period = 120;
  int burst_min = 1;
  int burst_max = 64;
  int gap_min = 1;
  int gap_max = 16;
  int valid_pct = 50;
  bit enabled = 1'b1;

  key_item_t keys[$];
  int expects[$];
  longint sent;
  longint last_accept_cycle;
  longint stall_cycles;

  bit holding;
  bit gap_served;
  int idle_left;
  int held_expect;
  longint phase;
  int burst_left;
  int gap_left;

  function automatic void push(key_item_t item);
    item.tuser[50:19] = tb_env::next_flow_tag;
    tb_env::next_flow_tag++;
    keys.push_back(item);
  endfunction

  function automatic void flush();
    keys.delete();
  endfunction

  function automatic int pending();
    return keys.size() + (holding ? 1 : 0);
  endfunction

  function automatic bit slot_open();
    case (mode)
      MODE_PATTERN: return (phase % pattern_period) < pattern_on;
      MODE_RANDOM: return $urandom_range(99) < valid_pct;
      MODE_BURST: begin
        if (burst_left > 0) return 1'b1;
        if (gap_left > 0) begin
          gap_left--;
          return 1'b0;
        end
        burst_left = $urandom_range(burst_max, burst_min);
        gap_left   = $urandom_range(gap_max, gap_min);
        return 1'b1;
      end
      default: return 1'b1;
    endcase
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tvalid <= 1'b0;
      holding = 1'b0;
      gap_served = 1'b0;
      idle_left = 0;
      phase = 0;
      burst_left = 0;
      gap_left = 0;
    end else begin
      if (o_tvalid && i_tready) begin
        tb_env::sb.key_accepted(o_tdata, o_tuser, tb_env::cycle, held_expect);
        holding = 1'b0;
        sent++;
        last_accept_cycle = tb_env::cycle;
      end else if (o_tvalid) begin
        stall_cycles++;
      end
      if (!holding) begin
        if (idle_left > 0) begin
          idle_left--;
          o_tvalid <= 1'b0;
        end else if (enabled && keys.size() > 0 && keys[0].gap > 0 && !gap_served) begin
          idle_left  = keys[0].gap - 1;
          gap_served = 1'b1;
          o_tvalid <= 1'b0;
        end else if (enabled && keys.size() > 0 && slot_open()) begin
          key_item_t item;
          item = keys.pop_front();
          gap_served = 1'b0;
          o_tdata  <= item.hdr;
          o_tuser  <= item.tuser;
          o_tvalid <= 1'b1;
          held_expect = item.expect_rule;
          holding = 1'b1;
          if (mode == MODE_BURST) burst_left--;
        end else begin
          o_tvalid <= 1'b0;
        end
      end
      phase++;
    end
  end

endmodule
