# Kalocsa-NPU build

# Paths, overridable so a test can run against a copy of the RTL
RTL_DIR ?= rtl
DV_DIR ?= dv
BUILD_DIR ?= build

# Lists that the fragments in mk/ append to
TEST_TARGETS :=
LINT_TOPS :=
ELAB_TOPS :=

.DEFAULT_GOAL := all

include mk/*.mk
