[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 9

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top cla_scrub_ovf_fv cla_match_pkg.sv cla_layout_min.sv cla_ecc_pkg.sv cla_pkg.sv cla_ecc_enc.sv cla_ecc_syn.sv cla_ecc_fix.sv cla_rule_match.sv cla_ovf_syndrome.sv cla_ovf_entry.sv cla_ovf.sv cla_scrub_ovf_fv.sv
hierarchy -top cla_scrub_ovf_fv
proc
# The entries' storage flops become free words, which the harness ties to its
# own copy of them with the upset on top
cutpoint w:*u_entry.slot_word_r w:*u_entry.vis_word_r
cover: chformal -assert -remove
prep -top cla_scrub_ovf_fv

[files]
../rtl/pkg/cla_match_pkg.sv
../rtl/pkg/cla_layout_min.sv
../rtl/pkg/cla_ecc_pkg.sv
../rtl/pkg/cla_pkg.sv
../rtl/common/cla_ecc_enc.sv
../rtl/common/cla_ecc_syn.sv
../rtl/common/cla_ecc_fix.sv
../rtl/cla_rule_match.sv
../rtl/cla_ovf_syndrome.sv
../rtl/cla_ovf_entry.sv
../rtl/cla_ovf.sv
cla_scrub_ovf_fv.sv
