[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top cla_ovf_order_fv cla_match_pkg.sv cla_layout_min.sv cla_ecc_pkg.sv cla_pkg.sv cla_ecc_enc.sv cla_ecc_syn.sv cla_ecc_fix.sv cla_delay.sv cla_rule_match.sv cla_ovf_syndrome.sv cla_ovf_entry.sv cla_ovf.sv cla_ovf_order_fv.sv
prep -top cla_ovf_order_fv

[files]
../rtl/pkg/cla_match_pkg.sv
../rtl/pkg/cla_layout_min.sv
../rtl/pkg/cla_ecc_pkg.sv
../rtl/pkg/cla_pkg.sv
../rtl/common/cla_ecc_enc.sv
../rtl/common/cla_ecc_syn.sv
../rtl/common/cla_ecc_fix.sv
../rtl/common/cla_delay.sv
../rtl/cla_rule_match.sv
../rtl/cla_ovf_syndrome.sv
../rtl/cla_ovf_entry.sv
../rtl/cla_ovf.sv
cla_ovf_order_fv.sv
