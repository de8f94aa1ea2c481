bind mth_dma mth_dma_ring_props #(.RING_SLOTS_MAX(RING_SLOTS_MAX)) u_ring_props (.*);
