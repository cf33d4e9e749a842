dv/unit/ecc/cla_ecc_tb.sv
