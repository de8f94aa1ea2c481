MODEL_SOURCES := $(wildcard dv/model/*.cpp)

$(BUILD)/model/Vmth_model_test: $(MODEL_SOURCES) dv/model/mth_model.h dv/model/mth_model_stage.h
	@mkdir -p $(BUILD)/model
	$(CXX) -O2 -std=c++17 -Wall -Wextra -o $@ $(MODEL_SOURCES)

$(eval $(call sim_case,model_selftest,model,mth_model_test,+seed=1 +part=core))
$(eval $(call sim_case,model_accuracy,model,mth_model_test,+seed=1 +part=accuracy))
$(eval $(call sim_case,model_s_selftest,model,mth_model_test,+seed=1 +part=s_core))
$(eval $(call sim_case,model_s_accuracy,model,mth_model_test,+seed=1 +part=s_accuracy))
