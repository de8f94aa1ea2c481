LASER_FILES := rtl/mth_pkg.sv rtl/mth_cordic_pkg.sv $(sort $(wildcard rtl/mth_laser*.sv))

$(eval $(call sim_build,laser,mth_laser,$(LASER_FILES),dv/unit/laser/tb_laser.cpp,-CFLAGS -I$(CURDIR)/dv/common -CFLAGS -I$(CURDIR)/dv/model))
$(BUILD)/laser/Vmth_laser: dv/model/mth_model_laser.h

$(eval $(call sim_case,laser_track,laser,mth_laser,+test=track +seed=31))
$(eval $(call sim_case,laser_aid,laser,mth_laser,+test=aid +seed=32))
$(eval $(call sim_case,laser_skip,laser,mth_laser,+test=skip +seed=33))
$(eval $(call sim_case,laser_realign,laser,mth_laser,+test=realign +seed=34))
$(eval $(call sim_case,laser_verdict,laser,mth_laser,+test=verdict +seed=35))
$(eval $(call sim_case,laser_random,laser,mth_laser,+test=random +seed=36))
$(eval $(call sim_case,laser_reset,laser,mth_laser,+test=reset +seed=37))
