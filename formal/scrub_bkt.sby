[tasks]
stage0: stage0_words bmc
stage1: stage1_words bmc
race: stage1_words cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 9

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
stage0_words: read_slang -DFORMAL -DSYNTHESIS -DCLA_RULE_SLOTS=8 --unroll-limit=1000000 -G STAGE=0 --top cla_scrub_bkt_fv -f scrub_bkt.f
stage1_words: read_slang -DFORMAL -DSYNTHESIS -DCLA_RULE_SLOTS=8 --unroll-limit=1000000 -G STAGE=1 --top cla_scrub_bkt_fv -f scrub_bkt.f
hierarchy -top cla_scrub_bkt_fv
proc
# Free upsets, and a memory clear that may end in any cycle
cutpoint w:*upset_request w:*upset_addr w:*upset_bit
cutpoint w:u_bkt.clear_addr_r
# Words read from the slot RAM not watched are free, and the watched words'
# decoders are cut for the assumptions of the harness
stage0_words: cutpoint w:u_bkt.g_stage?1?.u_stage.ram_rdata w:u_bkt.g_stage?0?.u_stage.slot
stage1_words: cutpoint w:u_bkt.g_stage?0?.u_stage.ram_rdata w:u_bkt.g_stage?1?.u_stage.slot
cutpoint w:u_bkt.vis_data
cover: chformal -assert -remove
prep -top cla_scrub_bkt_fv

[files]
../rtl/pkg/cla_match_pkg.sv
../rtl/pkg/cla_layout_min.sv
../rtl/pkg/cla_ecc_pkg.sv
../rtl/pkg/cla_pkg.sv
../rtl/pkg/cla_tree_pkg.sv
../rtl/common/cla_ecc_enc.sv
../rtl/common/cla_ecc_syn.sv
../rtl/common/cla_ecc_fix.sv
cla_ram_sp_upset.sv
../rtl/cla_rule_match.sv
../rtl/cla_bkt_stage.sv
../rtl/cla_bkt.sv
cla_scrub_word_fv.sv
cla_scrub_bkt_fv.sv

[file scrub_bkt.f]
cla_match_pkg.sv
cla_layout_min.sv
cla_ecc_pkg.sv
cla_pkg.sv
cla_tree_pkg.sv
cla_ecc_enc.sv
cla_ecc_syn.sv
cla_ecc_fix.sv
cla_ram_sp_upset.sv
cla_rule_match.sv
cla_bkt_stage.sv
cla_bkt.sv
cla_scrub_word_fv.sv
cla_scrub_bkt_fv.sv
