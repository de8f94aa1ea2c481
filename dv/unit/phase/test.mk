PHASE_FILES := rtl/mth_pkg.sv rtl/mth_cordic_pkg.sv rtl/mth_ram_sp.sv rtl/mth_ram_1r1w.sv $(MACRO_FILES) \
  rtl/mth_fifo.sv rtl/mth_cordic_stage.sv rtl/mth_cordic.sv rtl/mth_pair_norm.sv rtl/mth_phase_vector.sv \
  rtl/mth_phase_product.sv rtl/mth_phase_d.sv rtl/mth_phase_s.sv rtl/mth_phase.sv

$(eval $(call sim_build,phase,mth_phase,$(PHASE_FILES),dv/unit/phase/tb_phase.cpp,-CFLAGS -I$(CURDIR)/dv/common))
$(BUILD)/phase/Vmth_phase: dv/unit/phase/phase_model.h

$(eval $(call sim_case,phase_gauge,phase,mth_phase,+case=gauge +seed=41))
$(eval $(call sim_case,phase_pi,phase,mth_phase,+case=pi +seed=42))
$(eval $(call sim_case,phase_fade,phase,mth_phase,+case=fade +seed=43))
$(eval $(call sim_case,phase_random,phase,mth_phase,+case=random +seed=44 +frames=500))
$(eval $(call sim_case,phase_context,phase,mth_phase,+case=context +seed=45))
$(eval $(call sim_case,phase_decimate,phase,mth_phase,+case=decimate +seed=46 +frames=240))
$(eval $(call sim_case,phase_decimate_ties,phase,mth_phase,+case=decimate_ties +seed=47 +frames=48))

# S: reflector store in two 2048x39 macros, sensor table modelled by the testbench,
# walk properties of the proofs bound in
PHASE_WALK_PROPS := formal/mth_props_terms.sv formal/mth_phase_walk_props.sv formal/mth_phase_walk_bind.sv
$(eval $(call sim_build,phase_s,mth_phase,$(PHASE_FILES) $(PHASE_WALK_PROPS),dv/unit/phase/tb_phase_s.cpp,-GVARIANT=1 -CFLAGS -I$(CURDIR)/dv/common))
$(BUILD)/phase_s/Vmth_phase: dv/unit/phase/phase_model.h

$(eval $(call sim_case,phase_s_random,phase_s,mth_phase,+case=s_random +seed=51 +pairs=40))
$(eval $(call sim_case,phase_s_reference,phase_s,mth_phase,+case=s_reference +seed=52))
$(eval $(call sim_case,phase_s_order,phase_s,mth_phase,+case=s_order +seed=53))
$(eval $(call sim_case,phase_s_marks,phase_s,mth_phase,+case=s_marks +seed=54))
$(eval $(call sim_case,phase_s_counts,phase_s,mth_phase,+case=s_counts +seed=55))
$(eval $(call sim_case,phase_s_full,phase_s,mth_phase,+case=s_full +seed=56))
$(eval $(call sim_case,phase_s_stream,phase_s,mth_phase,+case=s_stream +seed=57))
$(eval $(call sim_case,phase_s_reset,phase_s,mth_phase,+case=s_reset +seed=58))
