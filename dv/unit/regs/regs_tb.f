dv/unit/regs/cla_regs_events.sv
dv/unit/regs/cla_regs_tb.sv
dv/unit/regs/regs_check.c
