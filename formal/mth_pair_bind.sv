bind mth_pair_rules mth_pair_rules_props u_rules_props (.*);

bind mth_pair mth_pair_frame_props u_frame_props (
    .*,
    .i_keep(g_d.u_pair_d.keep_r)
);
