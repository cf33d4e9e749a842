[tasks]
order: order_props free bmc
write: write_props free bmc
engine_order: order_props engine bmc
engine_write: write_props engine bmc
order_prove: order_props free prove
write_prove: write_props free prove

[options]
bmc: mode bmc
order: depth 40
write: depth 22
engine_order: depth 30
engine_write: depth 22
prove: mode prove

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
engine: read_slang -DFORMAL -DSYNTHESIS --unroll-limit=1000000 -G OVF_ENTRIES=2 --top cla_top_fv -f top.f
free: read_slang -DFORMAL -DSYNTHESIS --unroll-limit=1000000 -G OVF_ENTRIES=2 --top cla_top_fv -f top_free.f
hierarchy -top cla_top_fv
proc
# Free read data of every table RAM, free keys out of the profile extractor,
# and a memory clear that may end in any cycle, since the real one walks
# 24,576 buckets
cutpoint w:*read_free w:u_top.key_value
cutpoint w:*u_tree.clear_addr_r w:*u_bkt.clear_addr_r w:*u_action.clear_index_r w:*u_ctr.clear_index_r
free: cutpoint w:*u_upd.free_* w:*u_upd.op_free*
# cla_gen's own properties are proved in the interlock set
chformal -remove c:u_top.u_gen.*
order_props: chformal -assert -remove c:u_check.f_gen0_write c:u_check.f_gen1_write
write_props: chformal -assert -remove c:u_check.f_no_phantom c:u_check.f_first_once c:u_check.f_second_once c:u_check.f_key_order
prep -top cla_top_fv

[files]
../rtl/pkg/cla_ecc_pkg.sv
../rtl/pkg/cla_match_pkg.sv
../rtl/pkg/cla_layout_min.sv
../rtl/pkg/cla_pkg.sv
../rtl/pkg/cla_tree_pkg.sv
../rtl/common/cla_ecc_enc.sv
../rtl/common/cla_ecc_syn.sv
../rtl/common/cla_ecc_fix.sv
cla_ram_sp_free.sv
cla_ram_1r1w_flops.sv
../rtl/common/cla_fifo.sv
../rtl/common/cla_delay.sv
../rtl/cla_key.sv
../rtl/cla_gen.sv
../rtl/cla_tree_count.sv
../rtl/cla_tree_level.sv
../rtl/cla_tree_leaf.sv
../rtl/cla_tree.sv
../rtl/cla_rule_match.sv
../rtl/cla_bkt_stage.sv
../rtl/cla_bkt.sv
../rtl/cla_ovf_syndrome.sv
../rtl/cla_ovf_entry.sv
../rtl/cla_ovf.sv
../rtl/cla_res_action.sv
../rtl/cla_res.sv
../rtl/cla_ctr.sv
../rtl/cla_upd_fetch.sv
../rtl/cla_upd_exec.sv
../rtl/cla_upd_cpl.sv
../rtl/cla_upd.sv
cla_upd_free.sv
../rtl/cla_csr_count.sv
../rtl/cla_csr_log.sv
../rtl/cla_csr_events.sv
../rtl/cla_csr.sv
../rtl/cla_ecc.sv
../rtl/cla_top.sv
cla_top_check.sv
cla_top_fv.sv

[file top.f]
cla_ecc_pkg.sv
cla_match_pkg.sv
cla_layout_min.sv
cla_pkg.sv
cla_tree_pkg.sv
cla_ecc_enc.sv
cla_ecc_syn.sv
cla_ecc_fix.sv
cla_ram_sp_free.sv
cla_ram_1r1w_flops.sv
cla_fifo.sv
cla_delay.sv
cla_key.sv
cla_gen.sv
cla_tree_count.sv
cla_tree_level.sv
cla_tree_leaf.sv
cla_tree.sv
cla_rule_match.sv
cla_bkt_stage.sv
cla_bkt.sv
cla_ovf_syndrome.sv
cla_ovf_entry.sv
cla_ovf.sv
cla_res_action.sv
cla_res.sv
cla_ctr.sv
cla_upd_fetch.sv
cla_upd_exec.sv
cla_upd_cpl.sv
cla_upd.sv
cla_csr_count.sv
cla_csr_log.sv
cla_csr_events.sv
cla_csr.sv
cla_ecc.sv
cla_top.sv
cla_top_check.sv
cla_top_fv.sv

[file top_free.f]
cla_ecc_pkg.sv
cla_match_pkg.sv
cla_layout_min.sv
cla_pkg.sv
cla_tree_pkg.sv
cla_ecc_enc.sv
cla_ecc_syn.sv
cla_ecc_fix.sv
cla_ram_sp_free.sv
cla_ram_1r1w_flops.sv
cla_fifo.sv
cla_delay.sv
cla_key.sv
cla_gen.sv
cla_tree_count.sv
cla_tree_level.sv
cla_tree_leaf.sv
cla_tree.sv
cla_rule_match.sv
cla_bkt_stage.sv
cla_bkt.sv
cla_ovf_syndrome.sv
cla_ovf_entry.sv
cla_ovf.sv
cla_res_action.sv
cla_res.sv
cla_ctr.sv
cla_upd_free.sv
cla_csr_count.sv
cla_csr_log.sv
cla_csr_events.sv
cla_csr.sv
cla_ecc.sv
cla_top.sv
cla_top_check.sv
cla_top_fv.sv
