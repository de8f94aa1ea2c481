TOP_CPP := dv/top/tb_top.cpp $(filter-out dv/model/mth_model_test.cpp,$(wildcard dv/model/*.cpp))
TOP_FLAGS := -GVARIANT=0 -GMAX_BINS=512 -GCLOCKS_PER_SECOND=200000 \
  -CFLAGS -I$(CURDIR)/dv/common -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/rtl

# the pairing, frame and event ring properties of the proofs bound in, so
# that their environment rules are checked against the neighbouring units
TOP_PROPS := formal/mth_props_terms.sv formal/mth_pair_stream_props.sv formal/mth_pair_rules_props.sv \
  formal/mth_pair_frame_props.sv formal/mth_pair_bind.sv \
  formal/mth_dma_events_props.sv formal/mth_dma_events_bind.sv

$(eval $(call sim_build,top_d,mth_top,$(RTL_FILES) $(MACRO_FILES) dv/top/tb_top.vlt $(TOP_PROPS),$(TOP_CPP),$(TOP_FLAGS)))
$(BUILD)/top_d/Vmth_top: $(wildcard dv/top/*.h dv/model/*.h)

# top_registers writes EVENT_CONSUMER values outside the host behaviour that
# the event ring proofs assume, so it runs in a build without those properties
TOP_REGISTERS_PROPS := $(filter-out formal/mth_dma_events_%,$(TOP_PROPS))

$(eval $(call sim_build,top_d_registers,mth_top,$(RTL_FILES) $(MACRO_FILES) dv/top/tb_top.vlt $(TOP_REGISTERS_PROPS),$(TOP_CPP),$(TOP_FLAGS)))
$(BUILD)/top_d_registers/Vmth_top: $(wildcard dv/top/*.h dv/model/*.h)

$(eval $(call sim_case,top_launch_grid,top_d,mth_top,+test=launch_grid +seed=1))
$(eval $(call sim_case,top_pps_fault,top_d,mth_top,+test=pps_fault +seed=2))
$(eval $(call sim_case,top_ref_fault,top_d,mth_top,+test=ref_fault +seed=14))
$(eval $(call sim_case,top_registers,top_d_registers,mth_top,+test=registers +seed=3))
$(eval $(call sim_case,top_reflector,top_d,mth_top,+test=reflector +seed=4))
$(eval $(call sim_case,top_strain,top_d,mth_top,+test=strain +seed=5))
$(eval $(call sim_case,top_strain_laser,top_d,mth_top,+test=strain_laser +seed=5))
$(eval $(call sim_case,top_phase_error,top_d,mth_top,+test=phase_error +seed=6))
$(eval $(call sim_case,top_phase_error_bins,top_d,mth_top,+test=phase_error_bins +seed=6))
$(eval $(call sim_case,top_frames,top_d,mth_top,+test=frames +seed=16))
$(eval $(call sim_case,top_random,top_d,mth_top,+test=random +seed=17))
$(eval $(call sim_case,top_bad_burst,top_d,mth_top,+test=bad_burst +seed=7))
$(eval $(call sim_case,top_b_without_a,top_d,mth_top,+test=b_without_a +seed=8))
$(eval $(call sim_case,top_pi_step,top_d,mth_top,+test=pi_step +seed=9))
$(eval $(call sim_case,top_delay_drift,top_d,mth_top,+test=delay_drift +seed=15))
$(eval $(call sim_case,top_ring_full,top_d,mth_top,+test=ring_full +seed=10))
$(eval $(call sim_case,top_fifo_overflow,top_d,mth_top,+test=fifo_overflow +seed=11))
$(eval $(call sim_case,top_write_error,top_d,mth_top,+test=write_error +seed=12))
$(eval $(call sim_case,top_reset,top_d,mth_top,+test=reset +seed=13))
$(eval $(call sim_case,top_reset_one_idle,top_d,mth_top,+test=reset_one_idle +seed=70))
$(eval $(call sim_case,top_reset_one_code,top_d,mth_top,+test=reset_one_code +seed=71))
$(eval $(call sim_case,top_reset_one_bursts,top_d,mth_top,+test=reset_one_bursts +seed=72))
$(eval $(call sim_case,top_reset_one_w_data,top_d,mth_top,+test=reset_one_w_data +seed=73))
$(eval $(call sim_case,top_reset_one_traffic,top_d,mth_top,+test=reset_one_traffic +seed=74))
$(eval $(call sim_case,top_laser_realign,top_d,mth_top,+test=laser_realign +seed=20))
$(eval $(call sim_case,top_laser_acquire,top_d,mth_top,+test=laser_acquire +seed=21))
$(eval $(call sim_case,top_laser_clip_late,top_d,mth_top,+test=laser_clip_late +seed=22))
$(eval $(call sim_case,top_laser_dropout,top_d,mth_top,+test=laser_dropout +seed=23))
$(eval $(call sim_case,top_laser_commit,top_d,mth_top,+test=laser_commit +seed=24))
$(eval $(call sim_case,top_laser_tau_short,top_d,mth_top,+test=laser_tau_short +seed=25))
$(eval $(call sim_case,top_laser_tau_long,top_d,mth_top,+test=laser_tau_long +seed=25))
$(eval $(call sim_case,top_laser_reset,top_d,mth_top,+test=laser_reset +seed=26))
$(eval $(call sim_case,top_laser_frames,top_d,mth_top,+test=laser_frames +seed=27))
$(eval $(call sim_case,top_laser_target,top_d,mth_top,+test=laser_target +seed=28))
$(eval $(call sim_case,top_laser_strain,top_d,mth_top,+test=laser_strain +seed=5))
$(eval $(call sim_case,top_laser_off,top_d,mth_top,+test=laser_off +seed=21))
$(eval $(call sim_case,top_laser_b_without_a,top_d,mth_top,+test=laser_b_without_a +seed=30))
$(eval $(call sim_case,top_laser_settle,top_d,mth_top,+test=laser_settle +seed=31))
$(eval $(call sim_case,top_laser_lock_edge,top_d,mth_top,+test=laser_lock_edge +seed=32))
$(eval $(call sim_case,top_laser_bandwidth_up,top_d,mth_top,+test=laser_bandwidth_up +seed=33))
$(eval $(call sim_case,top_laser_bandwidth_down,top_d,mth_top,+test=laser_bandwidth_down +seed=34))
$(eval $(call sim_case,top_laser_shift_up,top_d,mth_top,+test=laser_shift_up +seed=35))
$(eval $(call sim_case,top_laser_bias_step,top_d,mth_top,+test=laser_bias_step +seed=36))
$(eval $(call sim_case,top_decimate_bins_commit,top_d,mth_top,+test=decimate_bins_commit +seed=40))
$(eval $(call sim_case,top_decimate_pairs_256,top_d,mth_top,+test=decimate_pairs_256 +seed=41))
$(eval $(call sim_case,top_decimate_laser,top_d,mth_top,+test=decimate_laser +seed=45))
$(eval $(call sim_case,top_decimate_mixed,top_d,mth_top,+test=decimate_mixed +seed=42))
$(eval $(call sim_case,top_decimate_accuracy,top_d,mth_top,+test=decimate_accuracy +seed=43))
$(eval $(call sim_case,top_phase_error_cancel,top_d,mth_top,+test=phase_error_cancel +seed=67))
$(eval $(call sim_case,top_decimate_strain,top_d,mth_top,+test=decimate_strain +seed=44))
$(eval $(call sim_case,top_event_basic,top_d,mth_top,+test=event_basic +seed=50))
$(eval $(call sim_case,top_event_limit,top_d,mth_top,+test=event_limit +seed=51))
$(eval $(call sim_case,top_event_fade,top_d,mth_top,+test=event_fade +seed=52))
$(eval $(call sim_case,top_event_threshold_write,top_d,mth_top,+test=event_threshold_write +seed=53))
$(eval $(call sim_case,top_event_error,top_d,mth_top,+test=event_error +seed=54))
$(eval $(call sim_case,top_event_ring_full,top_d,mth_top,+test=event_ring_full +seed=55))
$(eval $(call sim_case,top_event_slow,top_d,mth_top,+test=event_slow +seed=56))
$(eval $(call sim_case,top_event_frame_drop,top_d,mth_top,+test=event_frame_drop +seed=57))
$(eval $(call sim_case,top_event_decimate,top_d,mth_top,+test=event_decimate +seed=58))
$(eval $(call sim_case,top_event_reset,top_d,mth_top,+test=event_reset +seed=59))
$(eval $(call sim_case,top_event_off,top_d,mth_top,+test=event_off +seed=60))
$(eval $(call sim_case,top_event_wrap_16,top_d,mth_top,+test=event_wrap_16 +seed=61))
$(eval $(call sim_case,top_event_wrap_64,top_d,mth_top,+test=event_wrap_64 +seed=62))
$(eval $(call sim_case,top_event_zone_5,top_d,mth_top,+test=event_zone_5 +seed=63))
$(eval $(call sim_case,top_event_zone_15,top_d,mth_top,+test=event_zone_15 +seed=64))
$(eval $(call sim_case,top_event_enable_commit,top_d,mth_top,+test=event_enable_commit +seed=65))
$(eval $(call sim_case,top_event_open_allowance,top_d,mth_top,+test=event_open_allowance +seed=66))
$(eval $(call sim_case,top_origin_in_a,top_d,mth_top,+test=origin_in_a +seed=80))
$(eval $(call sim_case,top_origin_in_b,top_d,mth_top,+test=origin_in_b +seed=81))
$(eval $(call sim_case,top_origin_in_window,top_d,mth_top,+test=origin_in_window +seed=82))
$(eval $(call sim_case,top_origin_in_window_64,top_d,mth_top,+test=origin_in_window_64 +seed=83))
$(eval $(call sim_case,top_origin_enable,top_d,mth_top,+test=origin_enable +seed=84))
$(eval $(call sim_case,top_origin_two,top_d,mth_top,+test=origin_two +seed=85))
$(eval $(call sim_case,top_origin_small,top_d,mth_top,+test=origin_small +seed=86))
$(eval $(call sim_case,top_origin_span,top_d,mth_top,+test=origin_span +seed=87))
$(eval $(call sim_case,top_verdict_later,top_d,mth_top,+test=verdict_later +seed=70))
$(eval $(call sim_case,top_verdict_later_512,top_d,mth_top,+test=verdict_later_512 +seed=71))
$(eval $(call sim_case,top_verdict_earlier,top_d,mth_top,+test=verdict_earlier +seed=72))
$(eval $(call sim_case,top_verdict_earlier_512,top_d,mth_top,+test=verdict_earlier_512 +seed=73))
$(eval $(call sim_case,top_verdict_start,top_d,mth_top,+test=verdict_start +seed=74))
$(eval $(call sim_case,top_grid_outside,top_d,mth_top,+test=grid_outside +seed=75))
$(eval $(call sim_case,top_grid_tolerance,top_d,mth_top,+test=grid_tolerance +seed=76))
$(eval $(call sim_case,top_sidelobe,top_d,mth_top,+test=sidelobe +seed=90))
$(eval $(call sim_case,top_sidelobe_steps,top_d,mth_top,+test=sidelobe_steps +seed=91))
$(eval $(call sim_case,top_repeat,top_d,mth_top,+test=repeat +seed=92))
$(eval $(call sim_case,top_late_start,top_d,mth_top,+test=late_start +seed=93))

# scenes above with the memory taking each address first, after the burst's
# first beat or after its last, chosen at random per burst; the last case
# takes every address after its burst's last beat
$(eval $(call sim_case,top_frames_order,top_d,mth_top,+test=frames +seed=16 +order=mixed))
$(eval $(call sim_case,top_ring_full_order,top_d,mth_top,+test=ring_full +seed=10 +order=mixed))
$(eval $(call sim_case,top_write_error_order,top_d,mth_top,+test=write_error +seed=12 +order=mixed))
$(eval $(call sim_case,top_fifo_overflow_order,top_d,mth_top,+test=fifo_overflow +seed=11 +order=mixed))
$(eval $(call sim_case,top_event_slow_order,top_d,mth_top,+test=event_slow +seed=56 +order=mixed))
$(eval $(call sim_case,top_event_wrap_16_order,top_d,mth_top,+test=event_wrap_16 +seed=61 +order=mixed))
$(eval $(call sim_case,top_event_wrap_64_order,top_d,mth_top,+test=event_wrap_64 +seed=62 +order=mixed))
$(eval $(call sim_case,top_event_zone_5_order,top_d,mth_top,+test=event_zone_5 +seed=63 +order=mixed))
$(eval $(call sim_case,top_event_zone_15_order,top_d,mth_top,+test=event_zone_15 +seed=64 +order=mixed))
$(eval $(call sim_case,top_event_enable_commit_order,top_d,mth_top,+test=event_enable_commit +seed=65 +order=mixed))
$(eval $(call sim_case,top_event_open_allowance_order,top_d,mth_top,+test=event_open_allowance +seed=66 +order=mixed))
$(eval $(call sim_case,top_w3_last_beat,top_d,mth_top,+test=frames +seed=16 +order=last_beat))

# strain at 45 Hz for seeds 1 to 16, each seed a corrected and an uncorrected
# run, outside make test; the logs are removed first so that every figure is
# measured again
STRAIN_SIM := $(BUILD)/$(call sim_dir,top_d,top_laser_strain)/Vmth_top
STRAIN_LOGS := $(foreach seed,$(shell seq 1 16),$(BUILD)/laser-strain/seed_$(seed).log)

$(STRAIN_LOGS): $(BUILD)/laser-strain/seed_%.log: $(STRAIN_SIM)
	@mkdir -p $(@D)
	@timeout 900 $(STRAIN_SIM) +test=laser_strain +seed=$* +verilator+rand+reset+2 \
	  +verilator+seed+$(SEED) > $@.part 2>&1; mv $@.part $@
	@echo "seed $*: $$(grep -o 'corrected [0-9.]* mrad.*' $@ | head -1)"

.PHONY: laser-strain
laser-strain: $(STRAIN_SIM)
	rm -rf $(BUILD)/laser-strain
	@$(MAKE) --no-print-directory -j $(JOBS) $(STRAIN_LOGS)
	python3 dv/top/laser_strain.py $(STRAIN_LOGS)
