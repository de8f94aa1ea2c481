DDC_FILES := rtl/mth_pkg.sv rtl/mth_ddc_pkg.sv rtl/mth_ddc.sv

$(eval $(call sim_build,ddc,mth_ddc,$(DDC_FILES),dv/unit/ddc/tb_ddc.cpp,-GREFERENCE=0 -CFLAGS -DTB_REFERENCE=0 -CFLAGS -I$(CURDIR)/dv/common))
$(eval $(call sim_build,ddc_ref,mth_ddc,$(DDC_FILES),dv/unit/ddc/tb_ddc.cpp,-GREFERENCE=1 -CFLAGS -DTB_REFERENCE=1 -CFLAGS -I$(CURDIR)/dv/common))

$(eval $(call sim_case,ddc_random,ddc,mth_ddc,+case=random +seed=3 +clocks=400000))
$(eval $(call sim_case,ddc_ref_random,ddc_ref,mth_ddc,+case=random +seed=4 +clocks=400000))
$(eval $(call sim_case,ddc_realign,ddc,mth_ddc,+case=realign +seed=5))
$(eval $(call sim_case,ddc_ref_realign,ddc_ref,mth_ddc,+case=realign +seed=6))
$(eval $(call sim_case,ddc_reset,ddc,mth_ddc,+case=reset +seed=7 +clocks=200000))
$(eval $(call sim_case,ddc_ref_reset,ddc_ref,mth_ddc,+case=reset +seed=8 +clocks=200000))
$(eval $(call sim_case,ddc_response,ddc,mth_ddc,+case=response +seed=9))
$(eval $(call sim_case,ddc_ref_response,ddc_ref,mth_ddc,+case=response +seed=10))
$(eval $(call sim_case,ddc_golay,ddc,mth_ddc,+case=golay +seed=11))
$(eval $(call sim_case,ddc_ref_golay,ddc_ref,mth_ddc,+case=golay +seed=12))
$(eval $(call sim_case,ddc_fullscale,ddc,mth_ddc,+case=fullscale +seed=13))
$(eval $(call sim_case,ddc_ref_fullscale,ddc_ref,mth_ddc,+case=fullscale +seed=14))
$(eval $(call sim_case,ddc_clip,ddc,mth_ddc,+case=clip +seed=15))
$(eval $(call sim_case,ddc_ref_clip,ddc_ref,mth_ddc,+case=clip +seed=16))

$(eval $(call sim_build,ddc_fs4,mth_ddc,$(DDC_FILES),dv/unit/ddc/tb_ddc.cpp,-GREFERENCE=0 -GMIXER=1 -CFLAGS -DTB_REFERENCE=0 -CFLAGS -DTB_MIXER=1 -CFLAGS -I$(CURDIR)/dv/common))

$(eval $(call sim_case,ddc_fs4_response,ddc_fs4,mth_ddc,+case=response +seed=17))
$(eval $(call sim_case,ddc_fs4_golay,ddc_fs4,mth_ddc,+case=golay_offset +seed=18))
$(eval $(call sim_case,ddc_fs4_clip,ddc_fs4,mth_ddc,+case=clip +seed=19))
$(eval $(call sim_case,ddc_fs4_reset,ddc_fs4,mth_ddc,+case=reset +seed=20 +clocks=200000))
$(eval $(call sim_case,ddc_fs4_random,ddc_fs4,mth_ddc,+case=random +seed=21 +clocks=400000))
$(eval $(call sim_case,ddc_fs4_realign,ddc_fs4,mth_ddc,+case=realign +seed=22))
$(eval $(call sim_case,ddc_fs4_fullscale,ddc_fs4,mth_ddc,+case=fullscale +seed=23))
