dv/unit/tree/cla_tree_tb.sv
