LASER_FILES := rtl/mth_pkg.sv rtl/mth_cordic_pkg.sv rtl/mth_laser_shot.sv rtl/mth_laser_vector.sv rtl/mth_laser.sv

$(eval $(call sim_build,laser,mth_laser,$(LASER_FILES),dv/unit/laser/tb_laser.cpp,-CFLAGS -I$(CURDIR)/dv/common -CFLAGS -I$(CURDIR)/dv/model))
$(BUILD)/laser/Vmth_laser: dv/model/mth_model_laser.h

$(eval $(call sim_case,laser_track,laser,mth_laser,+test=track +seed=31))
$(eval $(call sim_case,laser_aid,laser,mth_laser,+test=aid +seed=32))
$(eval $(call sim_case,laser_skip,laser,mth_laser,+test=skip +seed=33))
$(eval $(call sim_case,laser_realign,laser,mth_laser,+test=realign +seed=34))
$(eval $(call sim_case,laser_verdict,laser,mth_laser,+test=verdict +seed=35))
$(eval $(call sim_case,laser_random,laser,mth_laser,+test=random +seed=36))
$(eval $(call sim_case,laser_reset,laser,mth_laser,+test=reset +seed=37))
$(eval $(call sim_case,laser_apply,laser,mth_laser,+test=apply +seed=38))
$(eval $(call sim_case,laser_apply_random,laser,mth_laser,+test=apply_random +seed=39))
$(eval $(call sim_case,laser_dwell,laser,mth_laser,+test=dwell +seed=40))

# acquisition from reset at every BANDWIDTH, +100 kHz, and -100 kHz at 8
LASER_ACQUIRE_SHORT := 2 3 4 5 6 7 8 9
LASER_ACQUIRE_LONG := 10 11 12 13 14
$(foreach b,$(LASER_ACQUIRE_SHORT),$(eval $(call sim_case,laser_acquire_b$(b),laser,mth_laser,\
  +test=acquire +bandwidth=$(b) +seed=$(b)40)))
$(eval $(call sim_case,laser_acquire_b8_minus,laser,mth_laser,+test=acquire +bandwidth=8 +offset=-100000 +seed=841))

# From BANDWIDTH 10 on a case runs 2^(s+3) chips, up to about 20 minutes of
# CPU at 14, so these stay out of make test and have an hour each.
LASER_ACQUIRE_CASES := $(addprefix laser_acquire_b,$(LASER_ACQUIRE_LONG))

define laser_acquire_case
$(BUILD)/results/laser_acquire_b$(1): $(BUILD)/$(call sim_dir,laser,laser_acquire_b$(1))/Vmth_laser
	@mkdir -p $(BUILD)/results $(BUILD)/logs
	@if timeout 3600 $$< +test=acquire +bandwidth=$(1) +seed=$(1)40 +verilator+rand+reset+2 \
	    +verilator+seed+$(SEED) > $(BUILD)/logs/laser_acquire_b$(1).log 2>&1; \
	  then echo pass > $$@; else echo fail > $$@; fi
	@echo "laser_acquire_b$(1): $$$$(cat $$@)"
endef
$(foreach b,$(LASER_ACQUIRE_LONG),$(eval $(call laser_acquire_case,$(b))))

.PHONY: laser-acquire
laser-acquire: $(addprefix $(BUILD)/results/,$(LASER_ACQUIRE_CASES))
	@failed=0; for case in $(LASER_ACQUIRE_CASES); do \
	  [ "$$(cat $(BUILD)/results/$$case)" = pass ] || { failed=$$((failed+1)); echo "FAILED: $$case"; }; \
	done; \
	echo "laser-acquire: $$(($(words $(LASER_ACQUIRE_CASES)) - failed)) passed, $$failed failed"; \
	[ $$failed -eq 0 ]
