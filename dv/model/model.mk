# REFERENCE MODEL SELF-CHECK

MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Wpedantic -Wshadow
MODEL_SRCS := $(MODEL_DIR)/zvj_model.cpp $(MODEL_DIR)/zvj_gen.cpp $(MODEL_DIR)/model_check.cpp
MODEL_CHECK_EVENTS ?= 200

.PHONY: model-check

$(MODEL_BUILD)/model_check: $(MODEL_SRCS) $(wildcard $(MODEL_DIR)/*.h)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SRCS)

model-check: $(MODEL_BUILD)/model_check
	$(MODEL_BUILD)/model_check --events $(MODEL_CHECK_EVENTS)
