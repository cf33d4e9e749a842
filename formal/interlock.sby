[options]
mode prove
depth 6

[engines]
smtbmc yices
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS --top cla_interlock_fv cla_match_pkg.sv cla_layout_min.sv cla_ecc_pkg.sv cla_pkg.sv cla_gen.sv cla_interlock_fv.sv
prep -top cla_interlock_fv

[files]
../rtl/pkg/cla_match_pkg.sv
../rtl/pkg/cla_layout_min.sv
../rtl/pkg/cla_ecc_pkg.sv
../rtl/pkg/cla_pkg.sv
../rtl/cla_gen.sv
cla_interlock_fv.sv
