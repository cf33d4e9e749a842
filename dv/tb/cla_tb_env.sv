// Handles shared by the testbench modules
package cla_tb_env_pkg;
  import cla_tb_pkg::*;

  class tb_env;
    static tb_model model;
    static tb_scoreboard sb;
    static longint cycle;
    static int protocol_errors;
    static int protocol_checks;
    static bit [31:0] next_flow_tag;

    static function void protocol(bit ok, string what);
      protocol_checks++;
      if (!ok) begin
        protocol_errors++;
        if (protocol_errors <= 20) $display("ERROR protocol: %s", what);
      end
    endfunction
  endclass

  // Access bus events of one watched table word, recorded by cla_tb_watch
  typedef enum int {
    WATCH_SCRUB_TAKEN,
    WATCH_SCRUB_DONE,
    WATCH_CANCEL,
    WATCH_HOST_OFFERED,
    WATCH_HOST_TAKEN,
    WATCH_HOST_DONE
  } watch_kind_e;

  typedef struct {
    longint      cycle;
    watch_kind_e kind;
    int          index;
    bit          corrected;
    bit          uncorrectable;
    bit          cancelled;
  } watch_event_t;

  class tb_watch;
    static bit on;
    static bit trace;
    static int unit;
    static int table_sel;
    static int stage;
    static int gen;
    static int host_table;
    static bit host_second;
    static int first;
    static int last;
    static watch_event_t events[$];

    // Words first to last of one table stage, of one generation or of both
    // (gen_bit -1). Host writes to them come as operations on host_code,
    // with the word as their second data word if second is set.
    static function void watch(int unit_number, int table_code, int stage_number, int gen_bit,
                               int first_word, int last_word, int host_code, bit second);
      unit = unit_number;
      table_sel = table_code;
      host_table = host_code;
      host_second = second;
      stage = stage_number;
      gen = gen_bit;
      first = first_word;
      last = last_word;
      events.delete();
      on = 1'b1;
    endfunction
  endclass
endpackage
