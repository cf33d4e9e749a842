dv/unit/gen/cla_gen_tb.sv
