bind mth_phase mth_phase_walk_props u_walk_props (
    .*,
    .i_store_en  (g_s.u_phase_s.u_store.i_en),
    .i_store_we  (g_s.u_phase_s.u_store.i_we),
    .i_store_addr(g_s.u_phase_s.u_store.i_addr)
);
