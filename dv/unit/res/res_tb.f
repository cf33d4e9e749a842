dv/unit/res/cla_res_tb.sv
