TOP_S_CPP := dv/top_s/tb_top_s.cpp \
  $(filter-out %_test.cpp,$(wildcard dv/model/*.cpp))
TOP_S_FLAGS := -GVARIANT=1 -GMAX_BINS=1024 -GCLOCKS_PER_SECOND=200000 \
  -CFLAGS -I$(CURDIR)/dv/common -CFLAGS -I$(CURDIR)/dv/top -CFLAGS -I$(CURDIR)/dv/top_s \
  -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/model/laser \
  -CFLAGS -I$(CURDIR)/rtl

# the pairing, mark, walk and event ring properties of the proofs bound in, so that their
# environment rules are checked against the neighbouring units
TOP_S_PROPS := formal/mth_props_terms.sv formal/mth_pair_stream_props.sv formal/mth_pair_rules_props.sv \
  formal/mth_pair_marks_props.sv formal/mth_pair_s_bind.sv formal/mth_phase_walk_props.sv \
  formal/mth_phase_walk_bind.sv \
  formal/mth_dma_events_props.sv formal/mth_dma_events_bind.sv

$(eval $(call sim_build,top_s,mth_top,$(RTL_FILES) $(MACRO_FILES) $(TOP_S_PROPS),$(TOP_S_CPP),$(TOP_S_FLAGS)))
$(BUILD)/top_s/Vmth_top: $(wildcard dv/top_s/*.h dv/top/*.h dv/model/*.h dv/model/laser/*.h)

$(eval $(call sim_case,top_s_tables,top_s,mth_top,+test=tables +seed=1))
$(eval $(call sim_case,top_s_sensors,top_s,mth_top,+test=sensors +seed=2))
$(eval $(call sim_case,top_s_frames,top_s,mth_top,+test=frames +seed=13))
$(eval $(call sim_case,top_s_frames_order,top_s,mth_top,+test=frames +seed=13 +order=mixed))
$(eval $(call sim_case,top_s_random,top_s,mth_top,+test=random +seed=16))
$(eval $(call sim_case,top_s_marks,top_s,mth_top,+test=marks +seed=3))
$(eval $(call sim_case,top_s_adjacent,top_s,mth_top,+test=adjacent +seed=4))
$(eval $(call sim_case,top_s_strain,top_s,mth_top,+test=strain +seed=5))
$(eval $(call sim_case,top_s_strain_laser,top_s,mth_top,+test=strain_laser +seed=5))
$(eval $(call sim_case,top_s_commit,top_s,mth_top,+test=commit +seed=6))
$(eval $(call sim_case,top_s_commit_slack,top_s,mth_top,+test=commit_slack +seed=6))
$(eval $(call sim_case,top_s_drain_write,top_s,mth_top,+test=drain_write +seed=15))
$(eval $(call sim_case,top_s_empty,top_s,mth_top,+test=empty +seed=7))
$(eval $(call sim_case,top_s_full_load,top_s,mth_top,+test=full_load +seed=8))
$(eval $(call sim_case,top_s_pairing,top_s,mth_top,+test=pairing +seed=9))
$(eval $(call sim_case,top_s_pi_step,top_s,mth_top,+test=pi_step +seed=10))
$(eval $(call sim_case,top_s_reflector,top_s,mth_top,+test=reflector +seed=14))
$(eval $(call sim_case,top_s_ring_full,top_s,mth_top,+test=ring_full +seed=11))
$(eval $(call sim_case,top_s_reset,top_s,mth_top,+test=reset +seed=12))
$(eval $(call sim_case,top_s_reset_one_idle,top_s,mth_top,+test=reset_one_idle +seed=70))
$(eval $(call sim_case,top_s_reset_one_walk,top_s,mth_top,+test=reset_one_walk +seed=71))
$(eval $(call sim_case,top_s_reset_one_traffic,top_s,mth_top,+test=reset_one_traffic +seed=72))
$(eval $(call sim_case,top_s_window,top_s,mth_top,+test=window +seed=17))
$(eval $(call sim_case,top_s_laser_refused,top_s,mth_top,+test=laser_refused +seed=18))
$(eval $(call sim_case,top_s_laser_full,top_s,mth_top,+test=laser_full +seed=19))
$(eval $(call sim_case,top_s_laser_strain,top_s,mth_top,+test=laser_strain +seed=5))
$(eval $(call sim_case,top_s_laser_target,top_s,mth_top,+test=laser_target +seed=1 +laser_values=$(BUILD)/top_s/laser_target))
$(eval $(call sim_case,top_s_laser_frames,top_s,mth_top,+test=laser_frames +seed=20))
$(eval $(call sim_case,top_s_laser_off,top_s,mth_top,+test=laser_off +seed=21))
$(eval $(call sim_case,top_s_decimate,top_s,mth_top,+test=decimate +seed=22))
$(eval $(call sim_case,top_s_decimate_bins_refused,top_s,mth_top,+test=decimate_bins_refused +seed=23))
$(eval $(call sim_case,top_s_event,top_s,mth_top,+test=event +seed=24))
$(eval $(call sim_case,top_s_event_limit,top_s,mth_top,+test=event_limit +seed=25))
$(eval $(call sim_case,top_s_event_off,top_s,mth_top,+test=event_off +seed=26))
$(eval $(call sim_case,top_s_origin_in_b,top_s,mth_top,+test=origin_in_b +seed=29))
$(eval $(call sim_case,top_s_origin_in_a,top_s,mth_top,+test=origin_in_a +seed=30))
$(eval $(call sim_case,top_s_origin_enable,top_s,mth_top,+test=origin_enable +seed=31))
$(eval $(call sim_case,top_s_origin_two,top_s,mth_top,+test=origin_two +seed=32))
$(eval $(call sim_case,top_s_verdict_start,top_s,mth_top,+test=verdict_start +seed=27))
$(eval $(call sim_case,top_s_verdict_later,top_s,mth_top,+test=verdict_later +seed=28))
$(eval $(call sim_case,top_s_grid_outside,top_s,mth_top,+test=grid_outside +seed=29))
$(eval $(call sim_case,top_s_grid_tolerance,top_s,mth_top,+test=grid_tolerance +seed=30))
$(eval $(call sim_case,top_s_sidelobe,top_s,mth_top,+test=sidelobe +seed=33))
$(eval $(call sim_case,top_s_repeat,top_s,mth_top,+test=repeat +seed=34))

# the offset case forms its figures against the runs that the target case wrote
$(eval $(call sim_case,top_s_laser_offset,top_s,mth_top,+test=laser_offset +seed=1 +target_values=$(BUILD)/top_s/laser_target))
$(BUILD)/results/top_s_laser_offset: $(BUILD)/results/top_s_laser_target
