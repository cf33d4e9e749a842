// Consumer model: result stream sink with backpressure
module cla_tb_consumer
  import cla_tb_pkg::*;
  import cla_tb_env_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_tvalid,
    output logic         o_tready,
    input  logic [191:0] i_tdata
);

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALLS
  } mode_e;

  mode_e mode = READY_ALWAYS;
  int ready_pct = 70;
  int stall_pct = 1;  // chance per cycle of starting a long stall
  int stall_min = 50;
  int stall_max = 400;
  bit hold = 1'b0;  // ready low while set

  longint taken;
  int stall_left;
  bit was_waiting;
  logic [191:0] waiting_data;

  function automatic bit next_ready();
    if (hold) return 1'b0;
    case (mode)
      READY_RANDOM: return $urandom_range(99) < ready_pct;
      READY_STALLS: begin
        if (stall_left > 0) begin
          stall_left--;
          return 1'b0;
        end
        if ($urandom_range(999) < stall_pct * 10) begin
          stall_left = $urandom_range(stall_max, stall_min);
          return 1'b0;
        end
        return $urandom_range(99) < ready_pct;
      end
      default: return 1'b1;
    endcase
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tready <= 1'b0;
      was_waiting = 1'b0;
      stall_left  = 0;
    end else begin
      tb_env::protocol(!$isunknown(i_tvalid), "result tvalid is unknown");
      if (was_waiting)
        tb_env::protocol(i_tvalid && i_tdata == waiting_data,
                         "result changed or dropped while tready was low");
      if (i_tvalid && o_tready) begin
        tb_env::sb.result_seen(i_tdata, tb_env::cycle);
        taken++;
      end
      was_waiting  = i_tvalid && !o_tready;
      waiting_data = i_tdata;
      o_tready <= next_ready();
    end
  end

endmodule
