# Register groups of the timing summary: name, start cells, end cells
#
# An empty list means any start or any end. Names are the flattened register
# names of the default build, as the synthesis netlist keeps them.

set tree_cycle1_ends {
  g_tree*.u_tree.g_level*.u_level.node_syndrome_r*
  g_tree*.u_tree.g_level*.u_level.node_word_r*
  g_tree*.u_tree.g_level*.u_level.base_syndrome_r*
  g_tree*.u_tree.g_level*.u_level.base_word_r*
  g_tree*.u_tree.g_level*.u_level.lookup_base_syndrome_r*
  g_tree*.u_tree.g_level*.u_level.lookup_base_word_r*
  g_tree*.u_tree.g_level*.u_level.type_flip_r*
  g_tree*.u_tree.g_level*.u_level.base_syndrome_low_r*
  g_tree*.u_tree.g_level*.u_level.base_syndrome_high_r*
  g_tree*.u_tree.g_level*.u_level.sum_node_low_r*
  g_tree*.u_tree.g_level*.u_level.sum_leaf_low_r*
}
set tree_cycle2_ends {
  g_tree*.u_tree.g_level*.u_level.walk_3_r*
  g_tree*.u_tree.g_level*.u_level.node_fail_r*
  g_tree*.u_tree.g_level*.u_level.node_ecc_r*
  g_tree*.u_tree.g_level*.u_level.child_type_r*
  g_tree*.u_tree.g_level*.u_level.child_over_r*
  g_tree*.u_tree.g_level*.u_level.child_low_r*
  g_tree*.u_tree.g_level*.u_level.child_carry_r*
  g_tree*.u_tree.g_level*.u_level.node_high_r*
  g_tree*.u_tree.g_level*.u_level.node_high_up_r*
  g_tree*.u_tree.g_level*.u_level.leaf_high_r*
  g_tree*.u_tree.g_level*.u_level.leaf_high_up_r*
  g_tree*.u_tree.g_level*.u_level.next_bad_r*
  g_tree*.u_tree.g_level*.u_level.next_following_r*
  g_tree*.u_tree.g_level*.u_level.next_level_r*
  g_tree*.u_tree.g_level*.u_level.fail_loc_r*
  g_tree*.u_tree.g_level*.u_level.node_bad_loc_r*
  g_tree*.u_tree.g_level*.u_level.base_bad_loc_r*
  g_tree*.u_tree.g_level*.u_level.g_child_hot.child_hot_r*
  g_tree*.u_tree.g_level*.u_level.g_child_combine.cut_gt_r*
}
set tree_cycle3_starts $tree_cycle2_ends

set bucket_cycle1_ends {
  g_tree*.u_bkt.g_stage*.u_stage.syndrome_r*
  g_tree*.u_bkt.g_stage*.u_stage.stored_r*
}
set bucket_cycle2_ends {
  g_tree*.u_bkt.g_stage*.u_stage.prio_r*
  g_tree*.u_bkt.g_stage*.u_stage.rule_id_r*
  g_tree*.u_bkt.g_stage*.u_stage.action_r*
  g_tree*.u_bkt.g_stage*.u_stage.valid_r*
  g_tree*.u_bkt.g_stage*.u_stage.corrected_r*
  g_tree*.u_bkt.g_stage*.u_stage.uncorrectable_r*
  g_tree*.u_bkt.g_stage*.u_stage.u_match.*
}
set bucket_cycle3_ends {
  g_tree*.u_bkt.g_stage*.u_stage.best_r*
}

set tree_access_ends {
  g_tree*.u_tree.acc_*
  g_tree*.u_tree.level_node_word_r*
  g_tree*.u_tree.level_base_word_r*
}

set report_paths [list \
  [list "tree level, cycle 1 (read, syndrome)"          {} $tree_cycle1_ends] \
  [list "tree level, cycle 2 (correct, count, add)"     {} $tree_cycle2_ends] \
  [list "tree level, cycle 3 (child select)"            $tree_cycle3_starts {}] \
  [list "tree leaf"                                     {} {g_tree*.u_tree.u_leaf.*}] \
  [list "tree access register"                          {} $tree_access_ends] \
  [list "bucket stage, cycle 1 (read, syndrome)"        {} $bucket_cycle1_ends] \
  [list "bucket stage, cycle 2 (correct, compare)"      {} $bucket_cycle2_ends] \
  [list "bucket stage, cycle 3 (match, merge)"          {} $bucket_cycle3_ends] \
  [list "bucket unit, other"                            {} {g_tree*.u_bkt.*}] \
  [list "engine fetch address add"                      {} {u_upd.u_fetch.ar_addr_r*}] \
  [list "engine completion address adds"                {} {u_upd.u_cpl.aw_addr_r*}] \
  [list "engine readback page"                          {} {u_upd.u_cpl.entry_page_next_r*}] \
  [list "command engine, any"                           {} {u_upd.*}] \
  [list "key extractor"                                 {} {u_key.*}] \
  [list "generation unit"                               {} {u_gen.*}] \
  [list "resolver"                                      {} {u_res.*}] \
  [list "overflow bank"                                 {} {u_ovf.*}] \
  [list "counters"                                      {} {u_ctr.*}] \
  [list "scrubber"                                      {} {u_ecc.*}] \
  [list "register block"                                {} {u_csr.*}] \
]
