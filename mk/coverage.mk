# Coverage
#
# make coverage runs every test of make test once more on models built with Verilator's line
# and user counters, in a build tree of its own, and then merges and reports the counts. The
# tree is separate because make cannot tell a model built with counters from one built without.

COVERAGE_BUILD = $(BUILD_DIR)/coverage
COVERAGE_DATA = $(COVERAGE_BUILD)/data
COVERAGE_DV = $(DV_DIR)/coverage
COVERAGE_PLANS = $(sort $(wildcard doc/*_testplan.rst))

# Add the counters to every testbench model of a coverage build. The counters split
# combinational logic that Verilator otherwise schedules as one, so a coverage build reports
# UNOPTFLAT where the plain build does not. Warnings are not fatal here, because the plain
# builds of make test and lint are where they are judged.
ifeq ($(KN_COVERAGE),1)
KN_VERILATOR_FLAGS += --coverage-line --coverage-user -Wno-fatal
endif

# Split large functions, so that the registration of the top level's counters is spread over
# many small functions and files, which the compiler builds in parallel. Without it the
# coverage model of kn_top spends most of its build in one file.
ifeq ($(KN_COVERAGE),1)
KN_VERILATOR_FLAGS += --output-split-cfuncs 500
endif

# Raise the time limit of each test for the coverage run, because the models with counters
# run slower than the plain ones. On a loaded machine the system test with counters can run past
# the plain limit of make test.
COVERAGE_TEST_TIMEOUT ?= 7200

.PHONY: coverage coverage-run coverage-report

# Run the tests with counters, each model writing its counts into the data folder, and keep the
# run's verdict for the report
coverage-run:
	@rm -rf $(COVERAGE_DATA) $(COVERAGE_BUILD)/run.status && mkdir -p $(COVERAGE_DATA)
	@echo "coverage: running the tests of make test with coverage counters in $(COVERAGE_BUILD)"
	@start=$$(date +%s); \
	KN_COVERAGE_DIR=$(abspath $(COVERAGE_DATA)) $(MAKE) --no-print-directory test \
	    BUILD_DIR=$(COVERAGE_BUILD) KN_COVERAGE=1 KN_TEST_TIMEOUT=$(COVERAGE_TEST_TIMEOUT); \
	status=$$?; \
	echo $$status > $(COVERAGE_BUILD)/run.status; \
	echo "coverage: tests took $$(( $$(date +%s) - start )) s and $$([ $$status -eq 0 ] && echo passed || echo FAILED)"; \
	exit $$status

# Report on the run. A failing test fails the target after the report, because its counts are
# incomplete. With test among the goals the run is the one of make test.
ifeq ($(KN_TEST_WITH_COVERAGE),1)
coverage: test
	@status=0; $(MAKE) --no-print-directory coverage-report || status=1; \
	if [ "$$(cat $(COVERAGE_BUILD)/run.status 2> /dev/null)" != 0 ]; then \
	  echo "coverage: the tests with counters did not pass"; status=1; fi; \
	exit $$status
else
coverage:
	@status=0; $(MAKE) --no-print-directory coverage-run || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status
endif

# Merge and report the data of the last run again, for example after an edit of the gap lists
coverage-report:
	$(PYTHON) $(COVERAGE_DV)/kn_coverage.py --top-list $(RTL_DIR)/kn_top.f --data $(COVERAGE_DATA) \
	    --out $(COVERAGE_BUILD) --exclusions $(COVERAGE_DV)/exclusions.tsv \
	    --known-gaps $(COVERAGE_DV)/known_gaps.tsv $(addprefix --plan ,$(COVERAGE_PLANS))
