dv/unit/ctr/cla_ctr_tb.sv
