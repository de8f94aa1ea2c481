MODEL_SOURCES := $(wildcard dv/model/*.cpp)
MODEL_HEADERS := $(wildcard dv/model/*.h)
BUDGET_SOURCES := $(filter-out %_test.cpp,$(MODEL_SOURCES)) dv/model/budget/mth_model_budget.cpp

$(BUILD)/model/Vmth_model_test: $(MODEL_SOURCES) $(MODEL_HEADERS) dv/common/golay.h
	@mkdir -p $(BUILD)/model
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Idv/common -o $@ $(MODEL_SOURCES)

$(BUILD)/model/Vmth_model_budget: $(BUDGET_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(BUILD)/model
	$(CXX) -O2 -std=c++17 -Wall -Wextra -o $@ $(BUDGET_SOURCES)

$(eval $(call sim_case,model_selftest,model,mth_model_test,+seed=1 +part=core))
$(eval $(call sim_case,model_accuracy,model,mth_model_test,+seed=1 +part=accuracy))
$(eval $(call sim_case,model_accuracy_output,model,mth_model_test,+seed=1 +part=accuracy +selection=output))
$(eval $(call sim_case,model_s_selftest,model,mth_model_test,+seed=1 +part=s_core))
$(eval $(call sim_case,model_s_accuracy,model,mth_model_test,+seed=1 +part=s_accuracy))
$(eval $(call sim_case,model_s_accuracy_output,model,mth_model_test,+seed=1 +part=s_accuracy +selection=output))
$(eval $(call sim_case,model_events,model,mth_model_test,+seed=1 +part=events))
$(eval $(call sim_case,model_timing_starts,model,mth_model_test,+part=timing_starts))
$(eval $(call sim_case,model_budget,model,mth_model_budget,+seed=1 +scenes=12 +prototypes))
$(eval $(call sim_case,model_budget_output,model,mth_model_budget,+seed=1 +scenes=12 +prototypes +selection=output))
$(eval $(call sim_case,model_budget_output_60,model,mth_model_budget,+seed=7 +scenes=60 +prototypes +selection=output))
$(eval $(call sim_case,model_budget_60,model,mth_model_budget,+seed=7 +scenes=60 +prototypes))

LASER_SOURCES := dv/model/laser/mth_laser_study.cpp $(filter-out %_test.cpp,$(MODEL_SOURCES))
LASER_HEADERS := $(wildcard dv/model/laser/*.h) $(MODEL_HEADERS) dv/common/optics.h dv/common/sim_check.h

$(BUILD)/model/Vmth_laser_study: $(LASER_SOURCES) $(LASER_HEADERS)
	@mkdir -p $(BUILD)/model
	$(CXX) -O2 -std=c++17 -Wall -Wextra -pthread -Idv/model -Idv/common -o $@ $(LASER_SOURCES)

$(eval $(call sim_case,model_laser_study,model,mth_laser_study,+part=quick))
$(eval $(call sim_case,model_laser_target_d,model,mth_laser_study,+part=target_d))
$(eval $(call sim_case,model_laser_target_s,model,mth_laser_study,+part=target_s))
$(eval $(call sim_case,model_laser_bit_true,model,mth_laser_study,+part=bit_true +seeds=2))

# figures of the laser study, outside make test; each part writes its log
LASER_PARTS := reflectors rayleigh isl sensitivity strain quarter bandwidth average block_values \
  dwell full floor
LASER_LOGS := $(addprefix $(BUILD)/laser/,$(addsuffix .log,$(LASER_PARTS)))

# the double model driven by the control values that the S target case wrote
$(BUILD)/laser/block_values.log: $(BUILD)/results/top_s_laser_target
$(BUILD)/laser/block_values.log: LASER_ARGS := +values=$(BUILD)/top_s/laser_target
$(BUILD)/laser/dwell.log: $(BUILD)/results/top_s_laser_target
$(BUILD)/laser/dwell.log: LASER_ARGS := +values=$(BUILD)/top_s/laser_target

$(LASER_LOGS): $(BUILD)/laser/%.log: $(BUILD)/model/Vmth_laser_study
	@mkdir -p $(BUILD)/laser
	$(BUILD)/model/Vmth_laser_study +part=$* $(LASER_ARGS) > $@.part && mv $@.part $@ && cat $@

.PHONY: laser-study laser-full-range
laser-study: $(filter-out %/full.log %/floor.log,$(LASER_LOGS))
laser-full-range: $(BUILD)/laser/full.log $(BUILD)/laser/floor.log
