GOLAY_FILES := rtl/mth_pkg.sv rtl/mth_ram_sp.sv $(MACRO_FILES) rtl/mth_golay_stage.sv rtl/mth_golay.sv
GOLAY_CFLAGS := -CFLAGS -I$(CURDIR)/dv/common

$(eval $(call sim_build,golay_d,mth_golay,$(GOLAY_FILES),dv/unit/golay/tb_golay.cpp,-GVARIANT=0 $(GOLAY_CFLAGS) -CFLAGS -DTB_LANES=4))
$(eval $(call sim_build,golay_s,mth_golay,$(GOLAY_FILES),dv/unit/golay/tb_golay.cpp,-GVARIANT=1 $(GOLAY_CFLAGS) -CFLAGS -DTB_LANES=8))
$(eval $(call sim_build,golay_d_short,mth_golay,$(GOLAY_FILES),dv/unit/golay/tb_golay.cpp,-GVARIANT=0 -GMAX_CODE_LOG2=7 $(GOLAY_CFLAGS) -CFLAGS -DTB_LANES=4 -CFLAGS -DTB_MAX_CODE_LOG2=7))
$(eval $(call sim_case,golay_d_codes,golay_d,mth_golay,+seed=31))
$(eval $(call sim_case,golay_s_codes,golay_s,mth_golay,+seed=32))
$(eval $(call sim_case,golay_d_short_codes,golay_d_short,mth_golay,+seed=33))
$(eval $(call sim_case,golay_d_reset,golay_d,mth_golay,+seed=34 +reset))
$(eval $(call sim_case,golay_s_reset,golay_s,mth_golay,+seed=35 +reset))
