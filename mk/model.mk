MODELS += miss_msg miss_pipe

MODEL_BUILD := $(BUILD_DIR)/model

.PHONY: model-miss_msg model-miss_pipe
model-miss_msg model-miss_pipe: model-%: dv/model/%.m dv/model/run_model.sh
	@bash dv/model/run_model.sh $* $(MODEL_BUILD)
