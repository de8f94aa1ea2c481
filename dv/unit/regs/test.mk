REGS_SV := rtl/mth_pkg.sv rtl/mth_regs_check.sv rtl/mth_regs.sv

$(eval $(call sim_build,regs,mth_regs,$(REGS_SV),dv/unit/regs/tb_regs.cpp))
$(BUILD)/regs/Vmth_regs: rtl/mth_regs.h
$(eval $(call sim_case,regs_access,regs,mth_regs,+test=access +seed=11))
$(eval $(call sim_case,regs_slverr,regs,mth_regs,+test=slverr +seed=12))
$(eval $(call sim_case,regs_commit,regs,mth_regs,+test=commit +seed=13))
$(eval $(call sim_case,regs_boundary,regs,mth_regs,+test=boundary +seed=14))
$(eval $(call sim_case,regs_meet,regs,mth_regs,+test=meet +seed=15))
$(eval $(call sim_case,regs_reset,regs,mth_regs,+test=reset +seed=16))
