dv/unit/bkt/cla_bkt_tb.sv
