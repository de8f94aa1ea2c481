PAIR_FILES := rtl/mth_pkg.sv rtl/mth_ram_sp.sv $(MACRO_FILES) rtl/mth_pair_norm.sv \
  rtl/mth_pair_quant.sv rtl/mth_pair_rules.sv rtl/mth_pair_d.sv rtl/mth_pair.sv

$(eval $(call sim_build,pair,mth_pair,$(PAIR_FILES),dv/unit/pair/tb_pair.cpp,-GMAX_BINS=128 -CFLAGS -DTB_MAX_BINS=128 -CFLAGS -I$(CURDIR)/dv/common))
$(eval $(call sim_build,pair_flops,mth_pair,$(PAIR_FILES),dv/unit/pair/tb_pair.cpp,-GMAX_BINS=8 -CFLAGS -DTB_MAX_BINS=8 -CFLAGS -I$(CURDIR)/dv/common))

$(eval $(call sim_case,pair_cancel,pair,mth_pair,+case=cancel +seed=31))
$(eval $(call sim_case,pair_random,pair,mth_pair,+case=random +seed=32 +pairs=400))
$(eval $(call sim_case,pair_rules,pair,mth_pair,+case=rules +seed=33))
$(eval $(call sim_case,pair_flops_random,pair_flops,mth_pair,+case=random +seed=34 +pairs=400))
$(eval $(call sim_case,pair_flops_rules,pair_flops,mth_pair,+case=rules +seed=35))

# full D size, so the store spans several rows of 2048x39 macros
$(eval $(call sim_build,pair_full,mth_pair,$(PAIR_FILES),dv/unit/pair/tb_pair.cpp,-GMAX_BINS=32768 -CFLAGS -DTB_MAX_BINS=32768 -CFLAGS -I$(CURDIR)/dv/common))
$(eval $(call sim_case,pair_full_random,pair_full,mth_pair,+case=random +seed=36 +pairs=12))
