[options]
mode prove
depth 4

[engines]
smtbmc yices
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS --top cla_credit_fv cla_match_pkg.sv cla_layout_min.sv cla_ecc_pkg.sv cla_pkg.sv cla_ram_1r1w.sv cla_fifo.sv cla_gen.sv cla_credit_fv.sv
prep -top cla_credit_fv
# cla_gen's own properties are proved in the interlock set
chformal -remove c:u_gen.*

[files]
../rtl/pkg/cla_match_pkg.sv
../rtl/pkg/cla_layout_min.sv
../rtl/pkg/cla_ecc_pkg.sv
../rtl/pkg/cla_pkg.sv
../rtl/common/cla_ram_1r1w.sv
../rtl/common/cla_fifo.sv
../rtl/cla_gen.sv
cla_credit_fv.sv
