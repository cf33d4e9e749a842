[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 14

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DCLA_ACTIONS=4 --top cla_scrub_action_fv cla_match_pkg.sv cla_layout_min.sv cla_ecc_pkg.sv cla_pkg.sv cla_ecc_enc.sv cla_ecc_syn.sv cla_ecc_fix.sv cla_ram_sp_upset.sv cla_res_action.sv cla_scrub_action_fv.sv
hierarchy -top cla_scrub_action_fv
proc
# Free upsets of the RAM stand-in
cutpoint w:*upset_request w:*upset_addr w:*upset_bit
cover: chformal -assert -remove
prep -top cla_scrub_action_fv

[files]
../rtl/pkg/cla_match_pkg.sv
../rtl/pkg/cla_layout_min.sv
../rtl/pkg/cla_ecc_pkg.sv
../rtl/pkg/cla_pkg.sv
../rtl/common/cla_ecc_enc.sv
../rtl/common/cla_ecc_syn.sv
../rtl/common/cla_ecc_fix.sv
cla_ram_sp_upset.sv
../rtl/cla_res_action.sv
cla_scrub_action_fv.sv
