dv/unit/common/cla_common_tb.sv
