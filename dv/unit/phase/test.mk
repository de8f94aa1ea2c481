PHASE_FILES := rtl/mth_pkg.sv rtl/mth_cordic_pkg.sv rtl/mth_ram_sp.sv rtl/mth_ram_1r1w.sv $(MACRO_FILES) \
  rtl/mth_fifo.sv rtl/mth_cordic_stage.sv rtl/mth_pair_norm.sv rtl/mth_phase_vector.sv rtl/mth_phase_d.sv \
  rtl/mth_phase.sv

$(eval $(call sim_build,phase,mth_phase,$(PHASE_FILES),dv/unit/phase/tb_phase.cpp,-CFLAGS -I$(CURDIR)/dv/common))
$(BUILD)/phase/Vmth_phase: dv/unit/phase/phase_model.h

$(eval $(call sim_case,phase_gauge,phase,mth_phase,+case=gauge +seed=41))
$(eval $(call sim_case,phase_pi,phase,mth_phase,+case=pi +seed=42))
$(eval $(call sim_case,phase_fade,phase,mth_phase,+case=fade +seed=43))
$(eval $(call sim_case,phase_random,phase,mth_phase,+case=random +seed=44 +frames=500))
$(eval $(call sim_case,phase_context,phase,mth_phase,+case=context +seed=45))
