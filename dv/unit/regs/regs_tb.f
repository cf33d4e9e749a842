dv/unit/regs/cla_regs_tb.sv
dv/unit/regs/regs_check.c
