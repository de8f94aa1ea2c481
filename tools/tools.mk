# team tool commands; the rest of the build names steps only

GATESYN ?= gatesyn
MACRO_OURS := $(foreach model,$(MACRO_FILES),--ours $(model))

# elab: read the whole design as synthesis does, and refuse latches, loops,
# undriven and multiply driven nets
elab:
	$(GATESYN) lint --top mth_top --rules chip --no-latches $(MACRO_OURS) -f rtl/mth_d.f -G VARIANT=0
	$(GATESYN) lint --top mth_top --rules chip --no-latches $(MACRO_OURS) -f rtl/mth_s.f -G VARIANT=1
	@echo "elab: clean"

# every tool that CI calls must be present; a missing one fails the run
tools-check:
	@for tool in verilator slang $(GATESYN); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
