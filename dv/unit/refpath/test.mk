REFPATH_FILES := rtl/mth_pkg.sv rtl/mth_cordic_pkg.sv rtl/mth_cordic_stage.sv rtl/mth_ddc_pkg.sv \
  rtl/mth_ddc.sv rtl/mth_cordic.sv rtl/mth_carrier_fit.sv rtl/mth_carrier_clip.sv \
  rtl/mth_carrier_segment.sv rtl/mth_carrier_ted.sv rtl/mth_carrier_average.sv rtl/mth_timing.sv \
  rtl/mth_carrier.sv \
  dv/unit/refpath/tb_refpath.sv

$(eval $(call sim_build,refpath,tb_refpath,$(REFPATH_FILES),dv/unit/refpath/tb_refpath.cpp,-CFLAGS -I$(CURDIR)/dv/common -CFLAGS -I$(CURDIR)/dv/model))
$(BUILD)/refpath/Vtb_refpath: dv/model/mth_model_timing.h

$(eval $(call sim_case,refpath_acquire_64,refpath,tb_refpath,+case=acquire +code_log2=6 +trials=200 +seed=21))
$(eval $(call sim_case,refpath_acquire_128,refpath,tb_refpath,+case=acquire +code_log2=7 +trials=60 +seed=37))
$(eval $(call sim_case,refpath_acquire_256,refpath,tb_refpath,+case=acquire +code_log2=8 +trials=60 +seed=38))
$(eval $(call sim_case,refpath_acquire_512,refpath,tb_refpath,+case=acquire +code_log2=9 +trials=60 +seed=22))
$(eval $(call sim_case,refpath_bad_bursts,refpath,tb_refpath,+case=bad +seed=23))
$(eval $(call sim_case,refpath_ramp,refpath,tb_refpath,+case=ramp +seed=24))
$(eval $(call sim_case,refpath_reacquire,refpath,tb_refpath,+case=reacquire +seed=25))
$(eval $(call sim_case,refpath_step,refpath,tb_refpath,+case=step +seed=28))
$(eval $(call sim_case,refpath_phasor,refpath,tb_refpath,+case=phasor +seed=26))
$(eval $(call sim_case,refpath_first,refpath,tb_refpath,+case=first +trials=20 +seed=29))
$(eval $(call sim_case,refpath_energy,refpath,tb_refpath,+case=energy +seed=30))
$(eval $(call sim_case,refpath_acquire_64_half,refpath,tb_refpath,+case=acquire +code_log2=6 +trials=200 +fraction=0.5 +seed=27))

# the laser seen over a tap path as long as the modulator delay (64 samples)
$(eval $(call sim_case,refpath_acquire_64_tap,refpath,tb_refpath,+case=acquire +code_log2=6 +trials=200 +tap_delay=64 +seed=21))
$(eval $(call sim_case,refpath_acquire_512_tap,refpath,tb_refpath,+case=acquire +code_log2=9 +trials=60 +tap_delay=64 +seed=22))

$(eval $(call sim_case,refpath_average,refpath,tb_refpath,+case=average +trials=1600 +seed=31))
$(eval $(call sim_case,refpath_average_shift,refpath,tb_refpath,+case=average_shift +seed=32))
# 65,600 bursts take about 15 minutes on one core, close to the usual limit
TIME_LIMIT_refpath_average_count := 2700
$(eval $(call sim_case,refpath_average_count,refpath,tb_refpath,+case=average_count +trials=65600 +seed=33))
$(eval $(call sim_case,refpath_average_restart,refpath,tb_refpath,+case=average_restart +seed=34))

# code starts on whole chips against the loop rules: steps at an A launch and
# MOD_DELAY of 12 to 16 chips from reset
$(eval $(call sim_case,refpath_steps_later_64,refpath,tb_refpath,+case=steps +direction=1 +code_log2=6 +seed=40))
$(eval $(call sim_case,refpath_steps_earlier_64,refpath,tb_refpath,+case=steps +direction=-1 +code_log2=6 +seed=41))
$(eval $(call sim_case,refpath_steps_later_512,refpath,tb_refpath,+case=steps +direction=1 +code_log2=9 +seed=42))
$(eval $(call sim_case,refpath_steps_earlier_512,refpath,tb_refpath,+case=steps +direction=-1 +code_log2=9 +seed=43))
$(eval $(call sim_case,refpath_start_64,refpath,tb_refpath,+case=start +code_log2=6 +seed=44))
$(eval $(call sim_case,refpath_start_512,refpath,tb_refpath,+case=start +code_log2=9 +seed=45))

# starts on whole chips off the predicted chip grid: outside a narrow locked
# window, and steps inside the jump tolerance
$(eval $(call sim_case,refpath_grid_outside,refpath,tb_refpath,+case=grid_outside +seed=46))
$(eval $(call sim_case,refpath_grid_tolerance,refpath,tb_refpath,+case=grid_tolerance +seed=47))

# code starts outside the search window on a sidelobe or on a repeat of the
# first 64 chips, locked and from reset, at the reset thresholds
$(eval $(call sim_case,refpath_sidelobe_64,refpath,tb_refpath,+case=sidelobe +code_log2=6 +seed=48))
$(eval $(call sim_case,refpath_sidelobe_sweep_64,refpath,tb_refpath,+case=sidelobe_sweep +code_log2=6 +seed=49))
$(eval $(call sim_case,refpath_repeat_256,refpath,tb_refpath,+case=repeat +code_log2=8 +seed=50))
$(eval $(call sim_case,refpath_repeat_512,refpath,tb_refpath,+case=repeat +code_log2=9 +seed=51))
$(eval $(call sim_case,refpath_outside_unlocked,refpath,tb_refpath,+case=outside_unlocked +seed=52))

# the last chips of a code on the first dumps of the window, and a start
# late in the widest unlocked window, from reset
$(eval $(call sim_case,refpath_code_end_64,refpath,tb_refpath,+case=code_end +code_log2=6 +snr=20 +trials=200 +seed=53))
$(eval $(call sim_case,refpath_late_in_window,refpath,tb_refpath,+case=late_in_window +seed=54))
