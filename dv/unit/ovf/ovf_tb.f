dv/unit/ovf/cla_ovf_tb.sv
