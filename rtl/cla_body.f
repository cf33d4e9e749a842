rtl/pkg/cla_pkg.sv
rtl/pkg/cla_tree_pkg.sv
rtl/common/cla_ecc_enc.sv
rtl/common/cla_ecc_syn.sv
rtl/common/cla_ecc_fix.sv
rtl/common/cla_ram_sp.sv
rtl/common/cla_ram_1r1w.sv
rtl/common/cla_fifo.sv
rtl/common/cla_delay.sv
rtl/cla_key.sv
rtl/cla_gen.sv
rtl/cla_tree_count.sv
rtl/cla_tree_level.sv
rtl/cla_tree_leaf.sv
rtl/cla_tree.sv
rtl/cla_rule_match.sv
rtl/cla_bkt_stage.sv
rtl/cla_bkt.sv
rtl/cla_ovf_syndrome.sv
rtl/cla_ovf_entry.sv
rtl/cla_ovf.sv
rtl/cla_res_action.sv
rtl/cla_res.sv
rtl/cla_ctr.sv
rtl/cla_upd_fetch.sv
rtl/cla_upd_exec.sv
rtl/cla_upd_cpl.sv
rtl/cla_upd.sv
rtl/cla_csr_count.sv
rtl/cla_csr_log.sv
rtl/cla_csr_events.sv
rtl/cla_csr.sv
rtl/cla_ecc.sv
rtl/cla_top.sv
