UNWRAP_FILES := rtl/mth_pkg.sv rtl/mth_ram_sp.sv $(MACRO_FILES) rtl/mth_unwrap.sv

$(eval $(call sim_build,unwrap_d,mth_unwrap,$(UNWRAP_FILES),dv/unit/unwrap/tb_unwrap.cpp,-GVARIANT=0 -GMAX_BINS=64))
$(eval $(call sim_build,unwrap_s,mth_unwrap,$(UNWRAP_FILES),dv/unit/unwrap/tb_unwrap.cpp,-GVARIANT=1))
$(eval $(call sim_case,unwrap_random,unwrap_d,mth_unwrap,+test=random +seed=11))
$(eval $(call sim_case,unwrap_pi,unwrap_d,mth_unwrap,+test=pi +seed=12))
$(eval $(call sim_case,unwrap_highpass,unwrap_d,mth_unwrap,+test=highpass +seed=13))
$(eval $(call sim_case,unwrap_layout,unwrap_d,mth_unwrap,+test=layout +seed=14))
$(eval $(call sim_case,unwrap_s_random,unwrap_s,mth_unwrap,+test=random +variant_s +seed=15))
$(eval $(call sim_case,unwrap_s_pi,unwrap_s,mth_unwrap,+test=pi +variant_s +seed=16))
$(eval $(call sim_case,unwrap_s_highpass,unwrap_s,mth_unwrap,+test=highpass +variant_s +seed=17))
$(eval $(call sim_case,unwrap_s_layout,unwrap_s,mth_unwrap,+test=layout +variant_s +seed=18))
$(eval $(call sim_case,unwrap_s_rate,unwrap_s,mth_unwrap,+test=rate +variant_s +seed=19))
$(eval $(call sim_case,unwrap_s_invalid,unwrap_s,mth_unwrap,+test=invalid +variant_s +seed=20))
