# Top level

LINT_TOPS += kn_top:$(RTL_DIR)/kn_top.f
ELAB_TOPS += kn_top:$(RTL_DIR)/kn_top.f

# Traffic of the host path and control cases of the system test
SYS_HOST_GENERATOR = $(DV_DIR)/tests/cases/sys/gen_host_traffic.py

$(SYS_CASES)/generated-host: $(SYS_HOST_GENERATOR) $(SYS_GENERATOR)
	@mkdir -p $(@D)
	$(SYS_PYTHON) $(SYS_HOST_GENERATOR) $(SYS_CASES)
	@touch $@

test-sys.build: $(SYS_CASES)/generated-host
