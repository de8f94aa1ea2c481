REGS_SV := rtl/mth_pkg.sv rtl/mth_regs_pkg.sv rtl/mth_ram_sp.sv $(MACRO_FILES) rtl/mth_regs_check.sv \
  rtl/mth_regs_tables.sv rtl/mth_regs_thresholds.sv rtl/mth_regs_host.sv rtl/mth_regs_bank.sv \
  rtl/mth_regs_irq.sv rtl/mth_regs.sv

$(eval $(call sim_build,regs,mth_regs,$(REGS_SV),dv/unit/regs/tb_regs.cpp))
$(BUILD)/regs/Vmth_regs: rtl/mth_regs.h
$(eval $(call sim_case,regs_access,regs,mth_regs,+test=access +seed=11))
$(eval $(call sim_case,regs_slverr,regs,mth_regs,+test=slverr +seed=12))
$(eval $(call sim_case,regs_commit,regs,mth_regs,+test=commit +seed=13))
$(eval $(call sim_case,regs_boundary,regs,mth_regs,+test=boundary +seed=14))
$(eval $(call sim_case,regs_drain_lost,regs,mth_regs,+test=drain_lost +seed=38))
$(eval $(call sim_case,regs_meet,regs,mth_regs,+test=meet +seed=15))
$(eval $(call sim_case,regs_reset,regs,mth_regs,+test=reset +seed=16))
$(eval $(call sim_case,regs_d_tables,regs,mth_regs,+test=d_tables +seed=17))
$(eval $(call sim_case,regs_laser,regs,mth_regs,+test=laser +seed=18))
$(eval $(call sim_case,regs_average,regs,mth_regs,+test=average +seed=19))
$(eval $(call sim_case,regs_bank_map,regs,mth_regs,+test=bank_map +seed=20))
$(eval $(call sim_case,regs_decimate,regs,mth_regs,+test=decimate +seed=32))
$(eval $(call sim_case,regs_event,regs,mth_regs,+test=event +seed=34))
$(eval $(call sim_case,regs_threshold,regs,mth_regs,+test=threshold +seed=35))

# S with a short window, so the bitmap stays in flops
REGS_S_FLAGS := -GVARIANT=1 -GMAX_BINS=256 -CFLAGS -DTB_VARIANT_S=1 -CFLAGS -DTB_MAX_BINS=256
$(eval $(call sim_build,regs_s,mth_regs,$(REGS_SV),dv/unit/regs/tb_regs.cpp,$(REGS_S_FLAGS)))
$(BUILD)/regs_s/Vmth_regs: rtl/mth_regs.h
$(eval $(call sim_case,regs_s_access,regs_s,mth_regs,+test=s_access +seed=21))
$(eval $(call sim_case,regs_s_tables,regs_s,mth_regs,+test=s_tables +seed=22))
$(eval $(call sim_case,regs_s_guard,regs_s,mth_regs,+test=s_guard +seed=23))
$(eval $(call sim_case,regs_s_commit,regs_s,mth_regs,+test=s_commit +seed=24))
$(eval $(call sim_case,regs_s_meet,regs_s,mth_regs,+test=s_meet +seed=25))
$(eval $(call sim_case,regs_s_reset,regs_s,mth_regs,+test=s_reset +seed=26))
$(eval $(call sim_case,regs_s_laser,regs_s,mth_regs,+test=s_laser +seed=29))
$(eval $(call sim_case,regs_s_average,regs_s,mth_regs,+test=average +seed=30))
$(eval $(call sim_case,regs_s_bank_map,regs_s,mth_regs,+test=bank_map +seed=31))
$(eval $(call sim_case,regs_s_decimate,regs_s,mth_regs,+test=decimate +seed=33))
$(eval $(call sim_case,regs_s_event,regs_s,mth_regs,+test=event +seed=36))
$(eval $(call sim_case,regs_s_threshold,regs_s,mth_regs,+test=threshold +seed=37))

# S at full size, both tables on macros
REGS_S_FULL_FLAGS := -GVARIANT=1 -GMAX_BINS=4096 -CFLAGS -DTB_VARIANT_S=1 -CFLAGS -DTB_MAX_BINS=4096
$(eval $(call sim_build,regs_s_full,mth_regs,$(REGS_SV),dv/unit/regs/tb_regs.cpp,$(REGS_S_FULL_FLAGS)))
$(BUILD)/regs_s_full/Vmth_regs: rtl/mth_regs.h
$(eval $(call sim_case,regs_s_full_tables,regs_s_full,mth_regs,+test=s_tables +seed=27))
$(eval $(call sim_case,regs_s_full_access,regs_s_full,mth_regs,+test=s_access +seed=28))
