+define+CLA_ACTIONS=8
rtl/pkg/cla_match_pkg.sv
rtl/pkg/cla_layout_min.sv
rtl/pkg/cla_ecc_pkg.sv
rtl/pkg/cla_pkg.sv
rtl/pkg/cla_tree_pkg.sv
rtl/common/cla_ram_1r1w.sv
rtl/common/cla_fifo.sv
rtl/cla_gen.sv
rtl/common/cla_ecc_enc.sv
rtl/common/cla_ecc_syn.sv
rtl/common/cla_ecc_fix.sv
rtl/common/cla_delay.sv
formal/cla_ram_sp_upset.sv
rtl/cla_rule_match.sv
rtl/cla_ovf_syndrome.sv
rtl/cla_ovf_entry.sv
rtl/cla_ovf.sv
rtl/cla_res_action.sv
rtl/cla_upd_exec.sv
rtl/cla_upd_cpl.sv
formal/cla_ram_sp_upset.sv
rtl/cla_tree_count.sv
rtl/cla_tree_level.sv
rtl/cla_tree_leaf.sv
rtl/cla_tree.sv
rtl/cla_bkt_stage.sv
rtl/cla_bkt.sv
formal/cla_scrub_word_fv.sv
formal/cla_scrub_tree_fv.sv
formal/cla_scrub_bkt_fv.sv
rtl/cla_ctr.sv
formal/cla_interlock_fv.sv
formal/cla_credit_fv.sv
formal/cla_fifo_fv.sv
formal/cla_cpl_fv.sv
formal/cla_cpl_halt_fv.sv
formal/cla_ovf_order_fv.sv
formal/cla_scrub_ctr_fv.sv
formal/cla_scrub_ovf_fv.sv
formal/cla_scrub_action_fv.sv
formal/cla_fv_tb.sv
