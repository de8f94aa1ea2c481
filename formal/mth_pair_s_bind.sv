bind mth_pair_rules mth_pair_rules_props #(.VARIANT(VARIANT)) u_rules_props (.*);

bind mth_pair mth_pair_marks_props #(.MAX_BINS(MAX_BINS)) u_marks_props (
    .*,
    .i_keep(g_s.u_pair_s.keep_r)
);
