dv/unit/key/cla_key_tb.sv
