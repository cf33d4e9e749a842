[tasks]
bounded
reach
prove

[options]
bounded: mode bmc
bounded: depth 16
reach: mode cover
reach: depth 14
# Not in make formal: abc pdr gave no answer, see the formal page
prove: mode prove

[engines]
bounded: abc bmc3
reach: smtbmc yices
prove: abc pdr

[script]
# Two counter pairs per copy, so the memory clear takes two cycles
read_slang -DFORMAL -DSYNTHESIS -DCLA_ACTIONS=2 --top cla_scrub_ctr_fv cla_match_pkg.sv cla_layout_min.sv cla_ecc_pkg.sv cla_pkg.sv cla_ecc_enc.sv cla_ecc_syn.sv cla_ecc_fix.sv cla_ram_sp_upset.sv cla_ctr.sv cla_scrub_ctr_fv.sv
hierarchy -top cla_scrub_ctr_fv
proc
# Free upsets, cut before the first opt pass
cutpoint w:*upset_request w:*upset_addr w:*upset_bit
prep -top cla_scrub_ctr_fv

[files]
../rtl/pkg/cla_match_pkg.sv
../rtl/pkg/cla_layout_min.sv
../rtl/pkg/cla_ecc_pkg.sv
../rtl/pkg/cla_pkg.sv
../rtl/common/cla_ecc_enc.sv
../rtl/common/cla_ecc_syn.sv
../rtl/common/cla_ecc_fix.sv
../rtl/cla_ctr.sv
cla_ram_sp_upset.sv
cla_scrub_ctr_fv.sv
