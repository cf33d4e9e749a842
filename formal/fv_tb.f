rtl/pkg/cla_match_pkg.sv
rtl/pkg/cla_layout_min.sv
rtl/pkg/cla_ecc_pkg.sv
rtl/pkg/cla_pkg.sv
rtl/common/cla_ram_1r1w.sv
rtl/common/cla_fifo.sv
rtl/cla_gen.sv
rtl/cla_upd_cpl.sv
formal/cla_interlock_fv.sv
formal/cla_credit_fv.sv
formal/cla_fifo_fv.sv
formal/cla_cpl_fv.sv
formal/cla_fv_tb.sv
