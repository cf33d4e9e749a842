dv/unit/upd/cla_upd_tb.sv
