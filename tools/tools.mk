# team tool commands; the rest of the build names steps only

GATESYN ?= gatesyn
MACRO_OURS := $(foreach model,$(MACRO_FILES),--ours $(model))

# elab: read the whole design as synthesis does, and refuse latches, loops,
# undriven and multiply driven nets
elab:
	$(GATESYN) lint --top mth_top --rules chip --no-latches $(MACRO_OURS) -f rtl/mth.f -G VARIANT=0
	$(GATESYN) lint --top mth_top --rules chip --no-latches $(MACRO_OURS) -f rtl/mth.f -G VARIANT=1
	@echo "elab: clean"

# every tool that CI calls must be present; a missing one fails the run
tools-check:
	@for tool in verilator slang $(GATESYN); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# synth: D at full size; cell area per unit, macro count and timing in build/synth_d
synth:
	$(GATESYN) tools/synth.tcl 0 32768 $(BUILD)/synth_d $(JOBS) > $(BUILD)/synth_d.log 2>&1 || (tail -30 $(BUILD)/synth_d.log; false)
	@grep -E 'FLOW-04[01]' $(BUILD)/synth_d.log; cat $(BUILD)/synth_d/area.txt
