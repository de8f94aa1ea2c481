DEROT_FILES := rtl/mth_pkg.sv rtl/mth_cordic_pkg.sv rtl/mth_cordic_stage.sv rtl/mth_cordic.sv rtl/mth_derot.sv

$(eval $(call sim_build,derot_d,mth_derot,$(DEROT_FILES),dv/unit/derot/tb_derot.cpp,-GVARIANT=0 -CFLAGS -DTB_LANES=4 -CFLAGS -I$(CURDIR)/dv/common))
$(eval $(call sim_build,derot_s,mth_derot,$(DEROT_FILES),dv/unit/derot/tb_derot.cpp,-GVARIANT=1 -CFLAGS -DTB_LANES=8 -CFLAGS -I$(CURDIR)/dv/common))
$(eval $(call sim_case,derot_d_random,derot_d,mth_derot,+seed=21 +shots=24))
$(eval $(call sim_case,derot_s_random,derot_s,mth_derot,+seed=22 +shots=24))
$(eval $(call sim_case,derot_d_reset,derot_d,mth_derot,+seed=23 +shots=12 +reset_at=4321))
$(eval $(call sim_case,derot_s_reset,derot_s,mth_derot,+seed=24 +shots=12 +reset_at=5003))
$(eval $(call sim_case,derot_d_angle,derot_d,mth_derot,+seed=27 +shots=24 +angles=1))
$(eval $(call sim_case,derot_s_angle,derot_s,mth_derot,+seed=28 +shots=24 +angles=1))
$(eval $(call sim_case,derot_d_angle_early,derot_d,mth_derot,+seed=29 +shots=12 +angles=1 +angle_latency=1 +reset_at=4321))
$(eval $(call sim_case,derot_s_angle_early,derot_s,mth_derot,+seed=30 +shots=12 +angles=1 +angle_latency=1 +reset_at=5003))

CHAIN_FILES := rtl/mth_pkg.sv rtl/mth_cordic_pkg.sv rtl/mth_cordic_stage.sv rtl/mth_cordic.sv rtl/mth_ram_sp.sv $(MACRO_FILES) \
  rtl/mth_derot.sv rtl/mth_golay_stage.sv rtl/mth_golay.sv dv/unit/derot/tb_derot_golay.sv

$(eval $(call sim_build,chain_d,tb_derot_golay,$(CHAIN_FILES),dv/unit/derot/tb_chain.cpp,-GVARIANT=0 -CFLAGS -DTB_LANES=4 -CFLAGS -I$(CURDIR)/dv/common))
$(eval $(call sim_build,chain_s,tb_derot_golay,$(CHAIN_FILES),dv/unit/derot/tb_chain.cpp,-GVARIANT=1 -CFLAGS -DTB_LANES=8 -CFLAGS -I$(CURDIR)/dv/common))
$(eval $(call sim_case,derot_golay_d_latency,chain_d,tb_derot_golay,+seed=25))
$(eval $(call sim_case,derot_golay_s_latency,chain_s,tb_derot_golay,+seed=26))
