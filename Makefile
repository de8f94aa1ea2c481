# Methone-DAS build: lint, test and elab run in CI; synth and pnr on demand

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1

RTL_FILES := $(shell cat rtl/mth.f)
MACRO_FILES := $(shell cat rtl/macros.f)

VERILATOR ?= verilator
SLANG ?= slang
SIM_FLAGS := --cc --exe --build --assert --timing -O2 \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
SIM_CFLAGS := -std=c++17 -I$(CURDIR)/dv/common -I$(CURDIR)/dv -I$(CURDIR)/rtl
VERILATOR_SIM_FLAGS := $(SIM_FLAGS) -CFLAGS "-O2 $(SIM_CFLAGS)"
# Verilator builds run without -j, so that the compiles of a model take job
# slots from the make that called them and make -jN holds N jobs in all. The
# code that constructs the model, which runs once and registers every
# coverage point, stays at Verilator's default of no optimization, and the
# rest is compiled at -O2.
VERILATOR_BUILD_FLAGS := $(SIM_FLAGS) -CFLAGS "$(SIM_CFLAGS)" \
  -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2
VARIANT_D := -GVARIANT=0
VARIANT_S := -GVARIANT=1

# the simulator builds the cases from the options above and the C++ harnesses;
# the test.mk files expand its command as they are included, so it comes first
include tools/sim.mk

.PHONY: all lint test elab synth pnr coverage clean
all: lint test elab

# lint: both builds, Verilator -Wall and slang; waivers sit in rtl/lint.vlt
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/mth.f -f rtl/macros.f --top-module mth_top $(VARIANT_D)
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/mth.f -f rtl/macros.f --top-module mth_top $(VARIANT_S)
	$(SLANG) -q --top mth_top -f rtl/mth.f -f rtl/macros.f -G VARIANT=mth_pkg::VARIANT_D
	$(SLANG) -q --top mth_top -f rtl/mth.f -f rtl/macros.f -G VARIANT=mth_pkg::VARIANT_S
	@echo "lint: clean"

# tests: every dv/**/test.mk adds cases through the two templates below
TEST_CASES :=

# Verilator stands in for the simulator in coverage builds and for the builds
# of VERILATOR_BUILDS. A case of VERILATOR_CASES runs a Verilator build of its
# own, in BUILD_NAME-verilator. tools/README.rst gives the reason for each entry.
sim_tool = $(if $(COVERAGE)$(filter $(1),$(VERILATOR_BUILDS)),$(VERILATOR),$(SIMULATOR))
sim_dir = $(1)$(if $(COVERAGE),,$(if $(filter $(2),$(VERILATOR_CASES)),-verilator))

# $(call sim_compile,TOOL,DIR,TOP,FILES,CPP,EXTRA_FLAGS)
define sim_compile
	@mkdir -p $(2)
	@$(1) $(if $(filter $(VERILATOR),$(1)),$(VERILATOR_BUILD_FLAGS),$(VERILATOR_SIM_FLAGS)) --top-module $(3) -Mdir $(2) $(6) $$(call COVERAGE_FLAGS,$(3)) \
	  $(4) $(5) -o V$(3) > $(2)/build.log 2>&1 || (tail -40 $(2)/build.log; false)
endef

# $(call sim_build,BUILD_NAME,TOP,FILES,CPP,EXTRA_FLAGS)
# the Verilator build depends on every header, because the test.mk files add
# theirs to the first rule only
define sim_build
$(BUILD)/$(1)/V$(2): $(3) $(4) $(RTL_FILES) $(wildcard dv/common/*.h)
$(call sim_compile,$(call sim_tool,$(1)),$(BUILD)/$(1),$(2),$(3),$(4),$(5))

$(BUILD)/$(1)-verilator/V$(2): $(3) $(4) $(RTL_FILES) $(wildcard dv/*/*.h dv/*/*/*.h rtl/*.h)
$(call sim_compile,$(VERILATOR),$(BUILD)/$(1)-verilator,$(2),$(3),$(4),$(5))
endef

# $(call sim_case,CASE,BUILD_NAME,TOP,ARGS); a run is stopped after 900 s of
# wall time, or after TIME_LIMIT_<CASE> seconds where a test.mk sets one
define sim_case
TEST_CASES += $(1)
CASES_OF_$(2) += $(1)
$(BUILD)/results/$(1): $(BUILD)/$(call sim_dir,$(2),$(1))/V$(3)
	@mkdir -p $(BUILD)/results $(BUILD)/logs
	@if timeout $(or $(TIME_LIMIT_$(1)),900) $(BUILD)/$(call sim_dir,$(2),$(1))/V$(3) $(4) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    > $(BUILD)/logs/$(1).log 2>&1; then echo pass > $$@; else echo fail > $$@; fi
	@echo "$(1): $$$$(cat $$@)"
endef

include $(sort $(wildcard dv/*/test.mk dv/unit/*/test.mk))

KNOWN_FAILURES := $(shell sed -e 's/\#.*//' dv/known_failures.txt 2>/dev/null)

# the cases that run longest, longest first, then the cases of the builds
# that take longest, so that make -j starts these chains ahead of the rest;
# the order comes from the run times of a full make test and make coverage
LONG_CASES := refpath_average_count top_s_laser_target top_laser_tau_long top_laser_tau_short \
  top_laser_target top_laser_strain top_s_verdict_later top_s_reset_one_traffic \
  top_verdict_earlier_512 top_verdict_later_512 top_verdict_later top_verdict_earlier \
  top_s_verdict_start top_reset_one_traffic top_verdict_start top_s_reset_one_walk \
  top_laser_settle top_s_laser_full top_s_reset top_s_laser_strain top_s_ring_full \
  top_decimate_pairs_256 top_s_window top_s_strain_laser top_s_strain top_s_decimate \
  top_s_full_load top_s_sensors top_s_adjacent top_s_random top_s_pairing top_s_reflector \
  top_s_laser_frames top_s_pi_step top_s_laser_refused top_laser_lock_edge top_s_commit_slack \
  top_s_commit top_s_frames top_s_drain_write top_s_empty top_s_event_off top_pps_fault \
  top_s_marks top_s_event_limit top_s_event top_s_laser_off top_decimate_strain top_launch_grid \
  top_event_reset top_registers top_event_frame_drop top_decimate_mixed top_laser_dropout \
  laser_acquire_b9 top_decimate_laser top_strain top_strain_laser top_laser_reset \
  top_s_decimate_bins_refused laser_acquire_b8_minus top_phase_error_cancel \
  top_decimate_accuracy laser_acquire_b8 top_laser_frames top_delay_drift top_laser_off \
  top_event_off top_laser_commit model_laser_bit_true
LONG_BUILDS := port_s port_d refpath laser
CASE_ORDER = $(foreach case,$(LONG_CASES),$(filter $(case),$(TEST_CASES))) \
  $(foreach build,$(LONG_BUILDS),$(filter-out $(LONG_CASES),$(CASES_OF_$(build)))) \
  $(filter-out $(LONG_CASES) $(foreach build,$(LONG_BUILDS),$(CASES_OF_$(build))),$(TEST_CASES))

test: $(addprefix $(BUILD)/results/,$(CASE_ORDER))
	@passed=0; failed=0; known=0; \
	for case in $(TEST_CASES); do \
	  result=$$(cat $(BUILD)/results/$$case); \
	  if [ "$$result" = pass ]; then passed=$$((passed+1)); \
	  elif echo " $(KNOWN_FAILURES) " | grep -q " $$case "; then known=$$((known+1)); echo "known issue: $$case"; \
	  else failed=$$((failed+1)); echo "FAILED: $$case (see $(BUILD)/logs/$$case.log)"; fi; \
	done; \
	[ $$known -eq 0 ] || echo "$$known known failures, listed in the README"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD)

# mutants: deliberate one-line faults from dv/mutants/mutants.tsv, each in its own copy
.PHONY: mutants mutants-ci
mutants:
	JOBS=$(JOBS) dv/mutants/run.sh $(BUILD)/mutants

# the rows of the units whose own tests pass
mutants-ci:
	JOBS=$(JOBS) dv/mutants/run.sh --ci $(BUILD)/mutants-ci

# coverage: every test binary rebuilt in its own folder with line, branch and
# user coverage, every case run, the data merged and reported per RTL file
COVERAGE_BUILD ?= $(BUILD)/cov
# a bound module writes the data from its final block, so no harness needs a
# coverage call of its own
COVERAGE_FLAGS = $(if $(COVERAGE),--coverage-line --coverage-user \
  +define+COVERAGE_TOP=$(1) dv/coverage_final.sv dv/coverage_write.cpp)

.PHONY: coverage-cases coverage-report
coverage: coverage-cases
	@$(MAKE) --no-print-directory coverage-report

# the cases alone, which CI runs beside those of make test; under a make -jN
# the sub-make takes its jobs from the same N
coverage-cases:
	rm -rf $(COVERAGE_BUILD)
	@mkdir -p $(COVERAGE_BUILD)/data
	COVERAGE_DATA=$(COVERAGE_BUILD)/data $(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j $(JOBS)) \
	  BUILD=$(COVERAGE_BUILD) COVERAGE=1 $(addprefix $(COVERAGE_BUILD)/results/,$(CASE_ORDER)) \
	  > $(COVERAGE_BUILD)/cases.log 2>&1 || (tail -40 $(COVERAGE_BUILD)/cases.log; false)
	@touch $(COVERAGE_BUILD)/cases.done

coverage-report:
	@[ -f $(COVERAGE_BUILD)/cases.done ] || { echo "coverage: not every coverage case ran"; false; }
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/data/*.dat
	verilator_coverage --annotate $(COVERAGE_BUILD)/annotated $(COVERAGE_BUILD)/merged.dat > /dev/null
	python3 dv/coverage_report.py $(COVERAGE_BUILD)

.PHONY: formal

# formal: one SymbiYosys run per task of formal/*.sby; a failed or undecided
# proof fails the target
SBY ?= sby
# the longest runs are listed first, so that a parallel make starts them first
FORMAL_RUNS := dma_ring.cover pair_marks.prove dma_events.cover \
  dma_ring.pointers dma_ring.start dma_ring.burst dma_ring.alone dma_ring.count \
  dma_ring.address dma_ring.data dma_ring.outcome dma_ring.advance dma_ring.progress dma_ring.drop \
  pair_rules.prove pair_rules.cover pair_frame.frame pair_frame.cover \
  pair_rules.s_prove pair_rules.s_cover phase_walk.prove phase_walk.cover \
  pair_marks.cover pair_marks.limit \
  dma_events.ring dma_events.order dma_events.room dma_events.progress dma_events.shared

formal: $(addprefix $(BUILD)/formal/,$(addsuffix .result,$(FORMAL_RUNS)))
	@failed=0; for run in $(FORMAL_RUNS); do \
	  result=$$(cat $(BUILD)/formal/$$run.result); echo "$$run: $$result"; \
	  [ "$$result" = pass ] || failed=$$((failed+1)); \
	done; \
	[ $$failed -eq 0 ]

$(BUILD)/formal/%.result: $(wildcard formal/*) $(RTL_FILES)
	@mkdir -p $(BUILD)/formal
	@if $(SBY) -f -d $(BUILD)/formal/$* formal/$(basename $*).sby $(subst .,,$(suffix $*)) \
	    > $(BUILD)/formal/$*.log 2>&1; then echo pass > $@; else echo fail > $@; fi
	@echo "$*: $$(cat $@) ($$(grep -o 'DONE (.*' $(BUILD)/formal/$*.log | tail -1))"

# elab, synth and pnr call the team's tools
include tools/tools.mk
