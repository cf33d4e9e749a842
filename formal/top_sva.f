formal/cla_top_check.sv
formal/cla_top_bind.sv
