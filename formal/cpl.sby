[tasks]
entries2: unit small
entries4: unit
reach: unit small
halt

[options]
entries2: mode bmc
entries2: depth 14
entries4: mode bmc
entries4: depth 13
reach: mode cover
reach: depth 14
halt: mode prove
halt: depth 16

[engines]
entries2: abc bmc3
entries4: abc bmc3
reach: smtbmc yices
halt: smtbmc yices

[script]
entries4: read_slang -DFORMAL -DSYNTHESIS --top cla_cpl_fv cla_match_pkg.sv cla_layout_min.sv cla_ecc_pkg.sv cla_pkg.sv cla_upd_cpl.sv cla_cpl_fv.sv
small: read_slang -DFORMAL -DSYNTHESIS -G ENTRIES=2 --top cla_cpl_fv cla_match_pkg.sv cla_layout_min.sv cla_ecc_pkg.sv cla_pkg.sv cla_upd_cpl.sv cla_cpl_fv.sv
unit: prep -top cla_cpl_fv
halt: read_slang -DFORMAL -DSYNTHESIS --top cla_cpl_halt_fv cla_match_pkg.sv cla_layout_min.sv cla_ecc_pkg.sv cla_pkg.sv cla_upd_exec.sv cla_upd_cpl.sv cla_cpl_halt_fv.sv
halt: prep -top cla_cpl_halt_fv

[files]
../rtl/pkg/cla_match_pkg.sv
../rtl/pkg/cla_layout_min.sv
../rtl/pkg/cla_ecc_pkg.sv
../rtl/pkg/cla_pkg.sv
../rtl/cla_upd_exec.sv
../rtl/cla_upd_cpl.sv
cla_cpl_fv.sv
cla_cpl_halt_fv.sv
