# Protocol models

BUILD_DIR ?= build
MODEL_DIR := $(BUILD_DIR)/model

# The model checks run outside CI
.PHONY: model
model:
	bash dv/murphi/run_models.sh $(MODEL_DIR)
