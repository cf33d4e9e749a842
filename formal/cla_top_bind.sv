// Top-level checker in the simulator, on the build of the top-level proofs
// (one tree, four levels, two overflow entries)
bind cla_top cla_top_check u_top_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_key_accept(key_accept),
    .i_key_tag(i_key_tuser[50:19]),
    .i_tag_a('0),
    .i_tag_b('0),
    .i_res_leave(o_res_tvalid && i_res_tready),
    .i_res_tag(o_res_tdata[63:32]),
    .i_res_gen(o_res_tdata[2]),
    .i_stamp_valid(lk_valid),
    .i_stamp_gen(lk_meta.gen),
    .i_gen_write({
      g_tree[0].u_tree.g_level[0].u_level.base_cs[1] && g_tree[0].u_tree.g_level[0].u_level.base_we[1] &&
          !g_tree[0].u_tree.acc_scrub_r ||
      g_tree[0].u_tree.g_level[1].u_level.base_cs[1] && g_tree[0].u_tree.g_level[1].u_level.base_we[1] &&
          !g_tree[0].u_tree.acc_scrub_r ||
      g_tree[0].u_tree.g_level[2].u_level.base_cs[1] && g_tree[0].u_tree.g_level[2].u_level.base_we[1] &&
          !g_tree[0].u_tree.acc_scrub_r ||
      g_tree[0].u_tree.g_level[3].u_level.base_cs[1] && g_tree[0].u_tree.g_level[3].u_level.base_we[1] &&
          !g_tree[0].u_tree.acc_scrub_r ||
      g_tree[0].u_tree.acc_state_r == 3'd2 && g_tree[0].u_tree.acc_table_r == cla_pkg::TBL_ROOT &&
          g_tree[0].u_tree.acc_write_b_r && g_tree[0].u_tree.acc_gen_r && !g_tree[0].u_tree.acc_scrub_r ||
      g_tree[0].u_bkt.g_vis[1].ram_cs && g_tree[0].u_bkt.g_vis[1].ram_we && !g_tree[0].u_bkt.acc_scrub_r ||
      (u_ovf.g_bank.g_entry[0].write_vis[1] || u_ovf.g_bank.g_entry[1].write_vis[1]) &&
          u_ovf.state_r != 3'd4,
      g_tree[0].u_tree.g_level[0].u_level.base_cs[0] && g_tree[0].u_tree.g_level[0].u_level.base_we[0] &&
          !g_tree[0].u_tree.acc_scrub_r ||
      g_tree[0].u_tree.g_level[1].u_level.base_cs[0] && g_tree[0].u_tree.g_level[1].u_level.base_we[0] &&
          !g_tree[0].u_tree.acc_scrub_r ||
      g_tree[0].u_tree.g_level[2].u_level.base_cs[0] && g_tree[0].u_tree.g_level[2].u_level.base_we[0] &&
          !g_tree[0].u_tree.acc_scrub_r ||
      g_tree[0].u_tree.g_level[3].u_level.base_cs[0] && g_tree[0].u_tree.g_level[3].u_level.base_we[0] &&
          !g_tree[0].u_tree.acc_scrub_r ||
      g_tree[0].u_tree.acc_state_r == 3'd2 && g_tree[0].u_tree.acc_table_r == cla_pkg::TBL_ROOT &&
          g_tree[0].u_tree.acc_write_b_r && !g_tree[0].u_tree.acc_gen_r && !g_tree[0].u_tree.acc_scrub_r ||
      g_tree[0].u_bkt.g_vis[0].ram_cs && g_tree[0].u_bkt.g_vis[0].ram_we && !g_tree[0].u_bkt.acc_scrub_r ||
      (u_ovf.g_bank.g_entry[0].write_vis[0] || u_ovf.g_bank.g_entry[1].write_vis[0]) &&
          u_ovf.state_r != 3'd4
    })
);
