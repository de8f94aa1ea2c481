PORT_BINS := 2048
PORT_CODE_LOG2 := 6
PORT_CLOCKS_PER_SECOND := 480000000
PORT_DEFINES := -DPORT_MAX_BINS=$(PORT_BINS) -DPORT_MAX_CODE_LOG2=$(PORT_CODE_LOG2) \
  -DPORT_CLOCKS_PER_SECOND=$(PORT_CLOCKS_PER_SECOND)
PORT_CPP := dv/port/tb_port.cpp dv/port/tb_port_s.cpp dv/port/tb_port_regs.cpp $(filter-out %_test.cpp,$(wildcard dv/model/*.cpp))
PORT_INCLUDES := -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/dv/port \
  -I$(CURDIR)/rtl
PORT_FLAGS := -GVARIANT=0 -GMAX_BINS=$(PORT_BINS) -GMAX_CODE_LOG2=$(PORT_CODE_LOG2) \
  -GCLOCKS_PER_SECOND=$(PORT_CLOCKS_PER_SECOND) -CFLAGS "$(PORT_INCLUDES) $(PORT_DEFINES)"

$(eval $(call sim_build,port_d,mth_top,$(RTL_FILES) $(MACRO_FILES),$(PORT_CPP),$(PORT_FLAGS)))
$(BUILD)/port_d/Vmth_top: $(wildcard dv/port/*.h dv/model/*.h)

$(eval $(call sim_case,port_frames,port_d,mth_top,+test=frames +seed=1))
$(eval $(call sim_case,port_frames_order,port_d,mth_top,+test=frames_order +seed=1))
$(eval $(call sim_case,port_reset_states,port_d,mth_top,+test=reset_states +seed=1))
$(eval $(call sim_case,port_ring_full,port_d,mth_top,+test=ring_full +seed=3))
$(eval $(call sim_case,port_registers,port_d,mth_top,+test=registers +seed=1))
$(eval $(call sim_case,port_settled,port_d,mth_top,+test=settled +seed=4))
$(eval $(call sim_case,port_decimate,port_d,mth_top,+test=decimate +seed=5))
$(eval $(call sim_case,port_event,port_d,mth_top,+test=event +seed=6))

# variant S at the same sizes
PORT_S_FLAGS := -GVARIANT=1 -GMAX_BINS=$(PORT_BINS) -GMAX_CODE_LOG2=$(PORT_CODE_LOG2) \
  -GCLOCKS_PER_SECOND=$(PORT_CLOCKS_PER_SECOND) -CFLAGS "$(PORT_INCLUDES) $(PORT_DEFINES)"

$(eval $(call sim_build,port_s,mth_top,$(RTL_FILES) $(MACRO_FILES),$(PORT_CPP),$(PORT_S_FLAGS)))
$(BUILD)/port_s/Vmth_top: $(wildcard dv/port/*.h dv/model/*.h)

$(eval $(call sim_case,port_s_frames,port_s,mth_top,+test=s_frames +seed=1))
$(eval $(call sim_case,port_s_tables,port_s,mth_top,+test=s_tables +seed=2))
$(eval $(call sim_case,port_s_registers,port_s,mth_top,+test=s_registers +seed=1))
