[tasks]
level: level_words bmc
leaf: leaf_words bmc
race: level_words leaf_words cover

[options]
bmc: mode bmc
level: depth 10
leaf: depth 20
cover: mode cover
cover: depth 10

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
# The child counts feed only the walk, which is cut below, and their loops
# took most of the time to read the design
read_slang -DFORMAL -DSYNTHESIS -DCLA_LEAVES_PER_TREE=4 -DCLA_NODES_PER_TREE=168 -DCLA_RULE_SLOTS=8 --unroll-limit=1000000 --blackboxed-module cla_tree_count --top cla_scrub_tree_fv -f scrub_tree.f
hierarchy -top cla_scrub_tree_fv
proc
cutpoint -blackbox
# Free upsets, lookups of any index at every level, and a memory clear that
# may end in any cycle
cutpoint w:*upset_request w:*upset_addr w:*upset_bit
cutpoint w:u_tree.walk_link w:u_tree.clear_addr_r
# Words read from the RAMs not watched are free, and the watched words'
# decoders are cut for the assumptions of the harness
cutpoint w:u_tree.g_level?[123]?.u_level.o_node_* w:u_tree.g_level?[123]?.u_level.o_base_*
level_words: cutpoint w:u_tree.g_level?0?.u_level.o_node_data w:u_tree.g_level?0?.u_level.o_base_data
leaf_words: cutpoint w:u_tree.u_leaf.o_leaf_data
level: cutpoint w:u_tree.u_leaf.o_leaf_*
level: chformal -remove c:u_leaf_word.* c:f_leaf_*
leaf: cutpoint w:u_tree.g_level?0?.u_level.o_node_* w:u_tree.g_level?0?.u_level.o_base_*
leaf: chformal -remove c:u_node_word.* c:u_base?_word.* c:f_level_*
cover: chformal -assert -remove
prep -top cla_scrub_tree_fv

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
../rtl/cla_tree_count.sv
../rtl/cla_tree_level.sv
../rtl/cla_tree_leaf.sv
../rtl/cla_tree.sv
cla_scrub_word_fv.sv
cla_scrub_tree_fv.sv

[file scrub_tree.f]
cla_match_pkg.sv
cla_layout_min.sv
cla_ecc_pkg.sv
cla_pkg.sv
cla_tree_pkg.sv
cla_ecc_enc.sv
cla_ecc_syn.sv
cla_ecc_fix.sv
cla_ram_sp_upset.sv
cla_tree_count.sv
cla_tree_level.sv
cla_tree_leaf.sv
cla_tree.sv
cla_scrub_word_fv.sv
cla_scrub_tree_fv.sv
