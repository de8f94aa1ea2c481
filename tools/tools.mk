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
	@for tool in $(POPPY) verilator slang $(GATESYN) $(EQCHECK); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set, so the platform libraries cannot be found"; exit 1; }

# synth: D at full size; cell area per unit, macro count and timing in build/synth_d
synth:
	$(GATESYN) tools/synth.tcl 0 32768 $(BUILD)/synth_d $(JOBS) > $(BUILD)/synth_d.log 2>&1 || (tail -30 $(BUILD)/synth_d.log; false)
	@grep -E 'FLOW-04[01]' $(BUILD)/synth_d.log; cat $(BUILD)/synth_d/area.txt

# pnr: each variant at 2,048 bins and 64-chip codes in its own folder
# (pnr_d, pnr_s): synthesis, the stock flow under laypnr, eqcheck of the
# routed netlist and a gate-level run of the synthesized netlist from X
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_BINS := 2048
PNR_CODE_LOG2 := 6
PNR_CORES ?= 4
PNR_VARIANTS := d s
PNR_DIR = $(BUILD)/pnr_$*
PNR_TIME = /usr/bin/time -f "$$step %e s" -a -o $(PNR_DIR)/times.txt
PNR_FLOW = env -u MAKEFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/$*/config.mk WORK_HOME=$(abspath $(PNR_DIR))/layout \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR))/synth/mth_top.v
CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: $(addprefix pnr-,$(PNR_VARIANTS))
PNR_SUMMARIES = $(foreach variant,$(PNR_VARIANTS),$(BUILD)/pnr_$(variant)/summary.txt)
pnr: $(addprefix pnr-,$(PNR_VARIANTS))
	@cat $(PNR_SUMMARIES)
	@if grep -hE 'slack -|[1-9][0-9]* (unrouted|router DRC)|endpoints: [1-9]|: fail' $(PNR_SUMMARIES); then \
	  echo "pnr: failed on the lines above"; false; else echo "pnr: clean"; fi

pnr-d: PNR_VARIANT := 0
pnr-s: PNR_VARIANT := 1
$(addprefix pnr-,$(PNR_VARIANTS)): pnr-%:
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	step=synthesis; $(PNR_TIME) $(GATESYN) tools/synth.tcl $(PNR_VARIANT) $(PNR_BINS) $(PNR_DIR)/synth \
	  $(PNR_CORES) $(PNR_CODE_LOG2) > $(PNR_DIR)/synth.log 2>&1 || (tail -30 $(PNR_DIR)/synth.log; false)
	step=layout; $(PNR_TIME) $(PNR_FLOW) > $(PNR_DIR)/layout.log 2>&1 || (tail -30 $(PNR_DIR)/layout.log; false)
	step=signoff; $(PNR_TIME) $(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl run > $(PNR_DIR)/signoff.log 2>&1
	step=eqcheck; EQCHECK=$(EQCHECK) $(PNR_TIME) tools/pnr_eqcheck.sh $(PNR_DIR) && echo pass > $(PNR_DIR)/eqcheck.txt \
	  || echo "fail, exit $$? (see $(PNR_DIR)/eqcheck)" > $(PNR_DIR)/eqcheck.txt
	step=gate; $(PNR_TIME) $(POPPY) sim -nospecify --top tb_gate --seed $(SEED) -GEXPECTED_VARIANT=$(PNR_VARIANT) \
	  -GEXPECTED_BINS=$(PNR_BINS) -GEXPECTED_CODE_LOG2=$(PNR_CODE_LOG2) $(CELL_MODELS) $(MACRO_FILES) \
	  rtl/mth_pkg.sv $(PNR_DIR)/synth/mth_top.v dv/gate/tb_gate.sv > $(PNR_DIR)/gate.log 2>&1 \
	  && echo pass > $(PNR_DIR)/gate.txt || echo "fail (see $(PNR_DIR)/gate.log)" > $(PNR_DIR)/gate.txt
	{ echo "variant $* ($(PNR_BINS) bins, $$((1 << $(PNR_CODE_LOG2)))-chip codes)"; \
	  grep -h FLOW-040 $(PNR_DIR)/synth.log; cat $(PNR_DIR)/layout/reports/asap7/*/base/signoff.txt; \
	  echo "ports without delays, untimed endpoints: $$(grep -c "^Warning" $(PNR_DIR)/layout/reports/asap7/*/base/constraint_gaps.txt)"; \
	  echo "equivalence: $$(cat $(PNR_DIR)/eqcheck.txt)"; echo "gate level from X: $$(cat $(PNR_DIR)/gate.txt)"; \
	  cat $(PNR_DIR)/times.txt; } > $(PNR_DIR)/summary.txt

# mutant-proof: the proof MUTANT_PROOF of dv/mutants/proofs.tsv, run by the
# mutant runner in a row's copy of the tree, the unchanged RTL in gold/
# against rtl/
MUTANT_PROOF_BUDGET ?= 300
.PHONY: mutant-proof
mutant-proof:
	GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) MUTANT_PROOF_BUDGET=$(MUTANT_PROOF_BUDGET) \
	  tools/mutant_eqcheck.sh $(MUTANT_PROOF) gold rtl $(BUILD)/proofs/$(MUTANT_PROOF)

# gate-top, gate-top-s: the port-only top-level test (dv/port) on the
# synthesized netlist of variant D or S at the layout's sizes, built by poppy
# verilate with the platform's cell models; synthesis runs first when the
# netlist is missing. Cases are given as name:seed.
GATE_TOP_DEFINES := -DPORT_MAX_BINS=$(PNR_BINS) -DPORT_MAX_CODE_LOG2=$(PNR_CODE_LOG2) \
  -DPORT_CLOCKS_PER_SECOND=480000000
.PHONY: gate-top gate-top-s

# $(call gate_top,TARGET,DIR,VARIANT_LETTER,VARIANT,CASES)
define gate_top
$(BUILD)/pnr_$(3)/synth/mth_top.v: $(RTL_FILES) tools/synth.tcl syn/mth.sdc
	@mkdir -p $(BUILD)/pnr_$(3)
	$(GATESYN) tools/synth.tcl $(4) $(PNR_BINS) $(BUILD)/pnr_$(3)/synth $(PNR_CORES) $(PNR_CODE_LOG2) \
	  > $(BUILD)/pnr_$(3)/synth.log 2>&1 || (tail -30 $(BUILD)/pnr_$(3)/synth.log; false)

$(BUILD)/$(2)/Vmth_top: $(BUILD)/pnr_$(3)/synth/mth_top.v $(PORT_CPP) \
    $(wildcard dv/port/*.h dv/model/*.h dv/common/*.h) rtl/mth_regs.h $(MACRO_FILES)
	@mkdir -p $(BUILD)/$(2)
	@$(POPPY) verilate $(VERILATOR_SIM_FLAGS) --top-module mth_top -Mdir $(BUILD)/$(2) \
	  -CFLAGS "$(PORT_INCLUDES) $(GATE_TOP_DEFINES)" $(CELL_MODELS) $(MACRO_FILES) \
	  $(BUILD)/pnr_$(3)/synth/mth_top.v $(PORT_CPP) -o Vmth_top > $(BUILD)/$(2)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/$(2)/build.log; false)

$(1): $(BUILD)/$(2)/Vmth_top
	@failed=0; for entry in $(5); do \
	  name=$$$${entry%%:*}; seed=$$$${entry##*:}; \
	  /usr/bin/time -f "%e s" -o $(BUILD)/$(2)/$$$$name.time timeout 3600 $(BUILD)/$(2)/Vmth_top \
	    +test=$$$$name +seed=$$$$seed +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    > $(BUILD)/$(2)/$$$$name.log 2>&1 && result=pass || { result=fail; failed=$$$$((failed+1)); }; \
	  echo "gate_top_$$$$name: $$$$result ($$$$(tail -1 $(BUILD)/$(2)/$$$$name.time), see $(BUILD)/$(2)/$$$$name.log)"; \
	done; [ $$$$failed -eq 0 ]
endef

$(eval $(call gate_top,gate-top,gate_top,d,0,frames:1 frames_order:1 ring_full:1 reset_states:1 registers:1 decimate:5 event:6))
$(eval $(call gate_top,gate-top-s,gate_top_s,s,1,s_frames:1 s_tables:2 s_registers:1))

# split-proofs: each unit split into submodules, taken at the commit of its
# split, against the same unit at the commit before it; the submodules that
# the split did not touch stay black boxes on both sides
SPLIT_PROOF_BUDGET ?= 900
SPLIT_PROOFS := dma carrier regs_d regs_s
SPLIT_DMA_COMMON := mth_pkg.sv mth_ram_sp.sv mth_fifo.sv mth_dma_events.sv
SPLIT_CARRIER_COMMON := mth_pkg.sv mth_cordic_pkg.sv mth_cordic_stage.sv mth_cordic.sv mth_carrier_fit.sv
SPLIT_REGS_COMMON := mth_pkg.sv mth_ram_sp.sv mth_regs_check.sv mth_regs_thresholds.sv
SPLIT_REGS_NEW := mth_regs_pkg.sv mth_regs_host.sv mth_regs_bank.sv mth_regs_irq.sv mth_regs.sv
# commit, top, parameters, black boxes, sources before, sources after
split_dma := 3e7e76b mth_dma - "mth_ram_sp mth_dma_events" "$(SPLIT_DMA_COMMON) mth_dma.sv" \
  "$(SPLIT_DMA_COMMON) mth_dma_frame.sv mth_dma_channels.sv mth_dma.sv"
split_carrier := 5af5dda mth_carrier - "mth_cordic mth_carrier_fit" "$(SPLIT_CARRIER_COMMON) mth_carrier.sv" \
  "$(SPLIT_CARRIER_COMMON) mth_carrier_clip.sv mth_carrier_segment.sv mth_carrier_ted.sv \
  mth_carrier_average.sv mth_carrier.sv"
split_regs_d := ea92b95 mth_regs VARIANT=0 mth_regs_thresholds "$(SPLIT_REGS_COMMON) mth_regs.sv" \
  "$(SPLIT_REGS_COMMON) $(SPLIT_REGS_NEW)"
split_regs_s := ea92b95 mth_regs VARIANT=1 "mth_regs_tables mth_regs_thresholds" \
  "$(SPLIT_REGS_COMMON) mth_regs_tables.sv mth_regs.sv" "$(SPLIT_REGS_COMMON) mth_regs_tables.sv $(SPLIT_REGS_NEW)"

.PHONY: split-proofs
split-proofs: $(foreach proof,$(SPLIT_PROOFS),$(BUILD)/split_proofs/$(proof)/result)
	@failed=0; for proof in $(SPLIT_PROOFS); do \
	  result=$$(cat $(BUILD)/split_proofs/$$proof/work/result 2>/dev/null || echo "no result"); \
	  echo "split proof $$proof: $$result"; [ "$$result" = equivalent ] || failed=1; \
	done; [ $$failed -eq 0 ]

$(BUILD)/split_proofs/%/result:
	rm -rf $(@D) && mkdir -p $(@D)/before $(@D)/after
	set -- $(split_$*); git archive $$1^ rtl | tar -x -C $(@D)/before && git archive $$1 rtl | tar -x -C $(@D)/after \
	  && GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) EQ_BUDGET=$(SPLIT_PROOF_BUDGET) EQ_THREADS=2 tools/rtl_eqcheck.sh \
	  "$$2" "$$3" "$$4" $(@D)/before/rtl "$$5" $(@D)/after/rtl "$$6" $(@D)/work; echo "exit $$?" > $@
