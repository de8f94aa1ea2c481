TIMEBASE_SV := rtl/mth_pkg.sv rtl/mth_timebase.sv

$(eval $(call sim_build,timebase,mth_timebase,$(TIMEBASE_SV),dv/unit/timebase/tb_timebase.cpp,-GCLOCKS_PER_SECOND=20000))
$(eval $(call sim_case,timebase_grid,timebase,mth_timebase,+test=grid +seed=1))
$(eval $(call sim_case,timebase_pps,timebase,mth_timebase,+test=pps +seed=2))
$(eval $(call sim_case,timebase_ref,timebase,mth_timebase,+test=ref +seed=3))
$(eval $(call sim_case,timebase_skip,timebase,mth_timebase,+test=skip +seed=4))
$(eval $(call sim_case,timebase_resync,timebase,mth_timebase,+test=resync +seed=5))
$(eval $(call sim_case,timebase_reset,timebase,mth_timebase,+test=reset +seed=6))
$(eval $(call sim_case,timebase_held_average,timebase,mth_timebase,+test=held_average +seed=7))
$(eval $(call sim_case,timebase_apply_clock,timebase,mth_timebase,+test=apply_clock +seed=8))
$(eval $(call sim_case,timebase_b_without_a,timebase,mth_timebase,+test=b_without_a +seed=9))
$(eval $(call sim_case,timebase_period,timebase,mth_timebase,+test=period +seed=10))
$(eval $(call sim_case,timebase_laser_change,timebase,mth_timebase,+test=laser_change +seed=11))
