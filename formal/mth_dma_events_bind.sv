bind mth_dma mth_dma_events_props u_events_props (.*);
