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
endpackage
