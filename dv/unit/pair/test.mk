PAIR_FILES := rtl/mth_pkg.sv rtl/mth_ram_sp.sv $(MACRO_FILES) rtl/mth_pair_norm.sv \
  rtl/mth_pair_quant.sv rtl/mth_pair_rules.sv rtl/mth_pair_window.sv rtl/mth_pair_store.sv \
  rtl/mth_pair_sum.sv rtl/mth_pair_d.sv rtl/mth_pair_s.sv rtl/mth_pair.sv

# D at 128 bins, at 8 bins (store in flops) and at full size, with the pairing
# and frame properties of the proofs bound in
PAIR_D_PROPS := formal/mth_props_terms.sv formal/mth_pair_stream_props.sv formal/mth_pair_rules_props.sv \
  formal/mth_pair_frame_props.sv formal/mth_pair_bind.sv
$(eval $(call sim_build,pair,mth_pair,$(PAIR_FILES) $(PAIR_D_PROPS),dv/unit/pair/tb_pair.cpp,-GMAX_BINS=128 -CFLAGS -DTB_MAX_BINS=128 -CFLAGS -I$(CURDIR)/dv/common))
$(eval $(call sim_build,pair_flops,mth_pair,$(PAIR_FILES) $(PAIR_D_PROPS),dv/unit/pair/tb_pair.cpp,-GMAX_BINS=8 -CFLAGS -DTB_MAX_BINS=8 -CFLAGS -I$(CURDIR)/dv/common))

$(eval $(call sim_case,pair_cancel,pair,mth_pair,+case=cancel +seed=31))
$(eval $(call sim_case,pair_random,pair,mth_pair,+case=random +seed=32 +pairs=400))
$(eval $(call sim_case,pair_rules,pair,mth_pair,+case=rules +seed=33))
$(eval $(call sim_case,pair_origin,pair,mth_pair,+case=origin +seed=38))
$(eval $(call sim_case,pair_decimate,pair,mth_pair,+case=decimate +seed=37))
$(eval $(call sim_case,pair_flops_random,pair_flops,mth_pair,+case=random +seed=34 +pairs=400))
$(eval $(call sim_case,pair_flops_rules,pair_flops,mth_pair,+case=rules +seed=35))

# full D size, so the store spans several rows of 2048x39 macros
$(eval $(call sim_build,pair_full,mth_pair,$(PAIR_FILES) $(PAIR_D_PROPS),dv/unit/pair/tb_pair.cpp,-GMAX_BINS=32768 -CFLAGS -DTB_MAX_BINS=32768 -CFLAGS -I$(CURDIR)/dv/common))
$(eval $(call sim_case,pair_full_random,pair_full,mth_pair,+case=random +seed=36 +pairs=12))

# S at 128 bins (store in three 256x32 macros), at 8 bins (store in flops) and at full size
# with the pairing and mark properties of the proofs bound in
PAIR_S_PROPS := formal/mth_props_terms.sv formal/mth_pair_stream_props.sv formal/mth_pair_rules_props.sv \
  formal/mth_pair_marks_props.sv formal/mth_pair_s_bind.sv
PAIR_S_FLAGS := -GVARIANT=1 -CFLAGS -DTB_VARIANT_S -CFLAGS -I$(CURDIR)/dv/common
$(eval $(call sim_build,pair_s,mth_pair,$(PAIR_FILES) $(PAIR_S_PROPS),dv/unit/pair/tb_pair.cpp,-GMAX_BINS=128 -CFLAGS -DTB_MAX_BINS=128 $(PAIR_S_FLAGS)))
$(eval $(call sim_build,pair_s_flops,mth_pair,$(PAIR_FILES) $(PAIR_S_PROPS),dv/unit/pair/tb_pair.cpp,-GMAX_BINS=8 -CFLAGS -DTB_MAX_BINS=8 $(PAIR_S_FLAGS)))
$(eval $(call sim_build,pair_s_full,mth_pair,$(PAIR_FILES) $(PAIR_S_PROPS),dv/unit/pair/tb_pair.cpp,-GMAX_BINS=4096 -CFLAGS -DTB_MAX_BINS=4096 $(PAIR_S_FLAGS)))

$(eval $(call sim_case,pair_s_cancel,pair_s,mth_pair,+case=cancel +seed=41))
$(eval $(call sim_case,pair_s_random,pair_s,mth_pair,+case=random +seed=42 +pairs=300))
$(eval $(call sim_case,pair_s_rules,pair_s,mth_pair,+case=rules +seed=43))
$(eval $(call sim_case,pair_s_origin,pair_s,mth_pair,+case=origin +seed=49))
$(eval $(call sim_case,pair_s_edges,pair_s,mth_pair,+case=edges +seed=44))
$(eval $(call sim_case,pair_s_decimate,pair_s,mth_pair,+case=decimate +seed=48))
$(eval $(call sim_case,pair_s_flops_random,pair_s_flops,mth_pair,+case=random +seed=45 +pairs=300))
$(eval $(call sim_case,pair_s_full_random,pair_s_full,mth_pair,+case=random +seed=46 +pairs=12))
$(eval $(call sim_case,pair_s_full_overflow,pair_s_full,mth_pair,+case=overflow +seed=47))
