DMA_FILES := rtl/mth_pkg.sv rtl/mth_ram_sp.sv rtl/mth_fifo.sv $(MACRO_FILES) rtl/mth_dma_events.sv rtl/mth_dma_frame.sv rtl/mth_dma_channels.sv rtl/mth_dma.sv

# ring properties of the proofs bound in
DMA_PROPS := formal/mth_props_terms.sv formal/mth_dma_ring_props.sv formal/mth_dma_ring_bind.sv
$(eval $(call sim_build,dma,mth_dma,$(DMA_FILES) $(DMA_PROPS),dv/unit/dma/tb_dma.cpp,-GRING_SLOTS_MAX=16))
$(eval $(call sim_case,dma_sizes,dma,mth_dma,+test=sizes +seed=21))
$(eval $(call sim_case,dma_ring_full,dma,mth_dma,+test=ring_full +seed=22))
$(eval $(call sim_case,dma_overflow,dma,mth_dma,+test=overflow +seed=23))
$(eval $(call sim_case,dma_error,dma,mth_dma,+test=error +seed=24))
$(eval $(call sim_case,dma_random,dma,mth_dma,+test=random +seed=25))
$(eval $(call sim_case,dma_reset,dma,mth_dma,+test=reset +seed=26))
$(eval $(call sim_case,dma_w_stall,dma,mth_dma,+test=w_stall +seed=27))
$(eval $(call sim_case,dma_empty_frames,dma,mth_dma,+test=empty_frames +seed=28))
$(eval $(call sim_case,dma_trailer,dma,mth_dma,+test=trailer +seed=29))
$(eval $(call sim_case,dma_trailer_span,dma,mth_dma,+test=trailer_span +seed=30))

# the memory takes each address first, after the burst's first beat, after
# its last beat, or one of the three at random per burst
$(eval $(call sim_case,dma_random_first_beat,dma,mth_dma,+test=random +seed=31 +order=first_beat))
$(eval $(call sim_case,dma_random_last_beat,dma,mth_dma,+test=random +seed=32 +order=last_beat))
$(eval $(call sim_case,dma_random_mixed,dma,mth_dma,+test=random +seed=33 +order=mixed))
$(eval $(call sim_case,dma_sizes_mixed,dma,mth_dma,+test=sizes +seed=34 +order=mixed))
$(eval $(call sim_case,dma_overflow_mixed,dma,mth_dma,+test=overflow +seed=35 +order=mixed))
$(eval $(call sim_case,dma_error_mixed,dma,mth_dma,+test=error +seed=36 +order=mixed))
$(eval $(call sim_case,dma_reset_mixed,dma,mth_dma,+test=reset +seed=37 +order=mixed))

# a mid-frame drop while a raised burst waits for its address, each order
$(eval $(call sim_case,dma_raised_overflow,dma,mth_dma,+test=raised_overflow +seed=38))
$(eval $(call sim_case,dma_raised_overflow_first_beat,dma,mth_dma,+test=raised_overflow +seed=39 +order=first_beat))
$(eval $(call sim_case,dma_raised_overflow_last_beat,dma,mth_dma,+test=raised_overflow +seed=40 +order=last_beat))
$(eval $(call sim_case,dma_raised_overflow_mixed,dma,mth_dma,+test=raised_overflow +seed=41 +order=mixed))

# event ring
$(eval $(call sim_build,dma_events,mth_dma,$(DMA_FILES),dv/unit/dma/tb_dma_events.cpp,-GRING_SLOTS_MAX=16))
$(BUILD)/dma_events/Vmth_dma: dv/model/mth_model_events.h
$(eval $(call sim_case,dma_event_groups,dma_events,mth_dma,+test=groups +seed=41))
$(eval $(call sim_case,dma_event_full,dma_events,mth_dma,+test=full +seed=42))
$(eval $(call sim_case,dma_event_error,dma_events,mth_dma,+test=error +seed=43))
$(eval $(call sim_case,dma_event_interleave,dma_events,mth_dma,+test=interleave +seed=44))
$(eval $(call sim_case,dma_event_overflow,dma_events,mth_dma,+test=overflow +seed=45))
$(eval $(call sim_case,dma_event_reset,dma_events,mth_dma,+test=reset +seed=46))
$(eval $(call sim_case,dma_event_enable,dma_events,mth_dma,+test=enable +seed=47))

# event groups alone and among frames under each order
$(eval $(call sim_case,dma_event_groups_first_beat,dma_events,mth_dma,+test=groups +seed=48 +order=first_beat))
$(eval $(call sim_case,dma_event_groups_last_beat,dma_events,mth_dma,+test=groups +seed=49 +order=last_beat))
$(eval $(call sim_case,dma_event_groups_mixed,dma_events,mth_dma,+test=groups +seed=50 +order=mixed))
$(eval $(call sim_case,dma_event_interleave_first_beat,dma_events,mth_dma,+test=interleave +seed=51 +order=first_beat))
$(eval $(call sim_case,dma_event_interleave_last_beat,dma_events,mth_dma,+test=interleave +seed=52 +order=last_beat))
$(eval $(call sim_case,dma_event_interleave_mixed,dma_events,mth_dma,+test=interleave +seed=53 +order=mixed))
$(eval $(call sim_case,dma_event_overflow_mixed,dma_events,mth_dma,+test=overflow +seed=54 +order=mixed))
$(eval $(call sim_case,dma_event_error_mixed,dma_events,mth_dma,+test=error +seed=55 +order=mixed))
