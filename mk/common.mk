# Shared rules
#
# Every unit adds a fragment mk/<unit>.mk. A fragment only appends to the lists below and adds
# rules for its own targets, because fragments are read in name order.
#
#   TEST_TARGETS += test-<name>
#       A self-checking test. The fragment defines two targets: test-<name>.build compiles
#       everything the test needs, and test-<name> depends on it and runs the test, failing
#       when the test fails. Declare both .PHONY. Both must read RTL only through $(RTL_DIR)
#       and write only under $(BUILD_DIR)/<unit>/, so the mutant runner can point them at a
#       copy of the RTL and a build folder of its own.
#   LINT_TOPS += <top>:<file list>
#   ELAB_TOPS += <top>:<file list>
#       A build top and the .f file that compiles it, for example
#       kn_fex:$(RTL_DIR)/fex/kn_fex.f. File lists are read with -F, so the paths in them
#       are relative to the file list itself. A file list may also carry +define+ and -G options.

VERILATOR ?= verilator
SLANG ?= slang
IVERILOG ?= iverilog
YOSYS ?= yosys
PYTHON ?= python3
KN_BUILD_JOBS ?= 2
KN_TEST_TIMEOUT ?= 1800

# Lint waivers, each with its reason, live in this one file
KN_LINT_WAIVERS = $(wildcard $(RTL_DIR)/lint_waivers.vlt)

# Testbench builds start from random state and run with assertions on. Bound checkers sample
# rst_n in disable iff, which Verilator reports as SYNCASYNCNET against the RTL's asynchronous
# reset, so that warning is off for testbench builds only.
KN_VERILATOR_FLAGS = --cc --exe --build -Wall -Wno-SYNCASYNCNET --assert \
    --x-assign unique --x-initial unique -j $(KN_BUILD_JOBS) -MAKEFLAGS OPT_FAST=-O1 \
    -CFLAGS -I$(abspath $(DV_DIR)/common)

# Verilator's builds go through ccache when it is on PATH, into a cache inside the build folder,
# so that a mutant's build compiles only the objects that its fault changes. Paths below the
# project folder are hashed relative to the build folder, which a mutant's tree copy repeats.
KN_CCACHE := $(shell command -v ccache 2> /dev/null)
ifneq ($(KN_CCACHE),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

# The system and flow-state models are the longest builds of a test run, and the flow-state
# test is the longest run, so these two builds may take more jobs than the others
KN_SYS_BUILD_JOBS ?= $(KN_BUILD_JOBS)
KN_FS_BUILD_JOBS ?= $(KN_BUILD_JOBS)
$(BUILD_DIR)/sys/obj_top/Vkn_top: KN_BUILD_JOBS := $(KN_SYS_BUILD_JOBS)
$(BUILD_DIR)/fs/obj/Vkn_fs_tb: KN_BUILD_JOBS := $(KN_FS_BUILD_JOBS)

# Checkers and binds for the common modules
KN_COMMON_SVA = -F $(DV_DIR)/sva/common_sva.f

.PHONY: all lint test elab mutants clean

all: lint test elab

# Report the result files in $(1) as one line each and a total; $(2) is the expected count
define kn_summary
	@expected=$(2); passed=0; failed=0; \
	for status in $(1)/*.status; do \
	  [ -e "$$status" ] || continue; \
	  name=$$(basename "$$status" .status); \
	  if grep -qx pass "$$status"; then passed=$$((passed + 1)); echo "  PASS $$name"; \
	  else failed=$$((failed + 1)); echo "  FAIL $$name"; fi; \
	done; \
	missing=$$((expected - passed - failed)); \
	if [ $$missing -gt 0 ]; then echo "  $$missing did not report"; failed=$$((failed + missing)); fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef

# Put the tops that take Yosys or Verilator longest first in a list of top:list entries, so
# that a parallel run does not end waiting on one of them
KN_SLOW_TOPS = kn_top kn_fsc kn_pbuf kn_flk kn_dsp kn_fmo kn_cluster
kn_slow_first = $(foreach top,$(KN_SLOW_TOPS),$(filter $(top):%,$(1))) \
                $(filter-out $(addsuffix :%,$(KN_SLOW_TOPS)),$(1))

kn_top = $(word 1,$(subst @, ,$(1)))
kn_list = $(word 2,$(subst @, ,$(1)))
kn_key = $(subst /,_,$(subst @,-,$(1)))

# Lint. Every top is read by Verilator as Verilog-2005 and by slang, and every shipped .v file
# is parsed once more by Icarus Verilog as Verilog-2005.
lint:
	@rm -rf $(BUILD_DIR)/lint && mkdir -p $(BUILD_DIR)/lint
	@echo "lint: $(words $(LINT_TOPS)) tops and the Verilog-2005 check"
	@$(if $(LINT_TOPS),$(MAKE) --no-print-directory $(foreach top,$(call kn_slow_first,$(LINT_TOPS)),lint-one/$(subst :,@,$(top))) lint-v2005,true)
	@echo "lint summary:"
	$(call kn_summary,$(BUILD_DIR)/lint,$(words $(LINT_TOPS) v2005))

# Parse every .v file under $(RTL_DIR) with Icarus Verilog in its 2005 mode and fail on any
# message, because Icarus only warns about some SystemVerilog forms (a [size] dimension). Only
# the small kn_rst_sync is elaborated, so the parse is what is checked.
KN_RTL_V_FILES = $(sort $(shell find $(RTL_DIR) -name '*.v'))
KN_RTL_INCDIRS = $(addprefix -I,$(sort $(dir $(shell find $(RTL_DIR) -name '*.vh'))))

# Lint every macro model alone too, because a wrapper selects only some of them
KN_MACRO_MODELS = $(basename $(notdir $(wildcard $(RTL_DIR)/common/sim/fake*.v)))
LINT_TOPS += $(foreach model,$(KN_MACRO_MODELS),$(model):$(RTL_DIR)/common/sim/fakeram_sim.f)

.PHONY: lint-v2005
lint-v2005:
	@mkdir -p $(BUILD_DIR)/lint
	@log=$(BUILD_DIR)/lint/v2005.log; \
	$(IVERILOG) -g2005 $(KN_RTL_INCDIRS) -t null -s kn_rst_sync $(KN_RTL_V_FILES) > $$log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ] && [ ! -s $$log ]; then \
	  echo pass > $(BUILD_DIR)/lint/v2005.status; \
	  echo "lint Verilog-2005 parse of $(words $(KN_RTL_V_FILES)) files: pass"; \
	else \
	  echo fail > $(BUILD_DIR)/lint/v2005.status; \
	  echo "lint Verilog-2005 parse of $(words $(KN_RTL_V_FILES)) files: FAIL"; sort -u $$log; \
	fi

lint-one/%:
	@log=$(BUILD_DIR)/lint/$(call kn_key,$*).log; \
	if $(VERILATOR) --lint-only -Wall --quiet --default-language 1364-2005 --top-module $(call kn_top,$*) \
	      -F $(call kn_list,$*) $(KN_LINT_WAIVERS) > $$log 2>&1 && \
	   $(SLANG) -q -Wextra -Werror --top $(call kn_top,$*) -F $(call kn_list,$*) >> $$log 2>&1; then \
	  echo pass > $(BUILD_DIR)/lint/$(call kn_key,$*).status; \
	  echo "lint $(call kn_top,$*) ($(call kn_list,$*)): pass"; \
	else \
	  echo fail > $(BUILD_DIR)/lint/$(call kn_key,$*).status; \
	  echo "lint $(call kn_top,$*) ($(call kn_list,$*)): FAIL"; cat $$log; \
	fi

# Elaboration checks
elab:
	@rm -rf $(BUILD_DIR)/elab && mkdir -p $(BUILD_DIR)/elab
	@echo "elab: $(words $(ELAB_TOPS)) tops"
	@$(if $(ELAB_TOPS),$(MAKE) --no-print-directory $(foreach top,$(call kn_slow_first,$(ELAB_TOPS)),elab-one/$(subst :,@,$(top))),true)
	@echo "elab summary:"
	$(call kn_summary,$(BUILD_DIR)/elab,$(words $(ELAB_TOPS)))

# Fail on any latch after proc, then on loops, undriven and multiply driven nets across the
# flattened design
elab-one/%:
	@log=$(BUILD_DIR)/elab/$(call kn_key,$*).log; \
	if TMPDIR=/tmp $(YOSYS) -q -l $$log -p "read_slang --top $(call kn_top,$*) -F $(call kn_list,$*); \
	      hierarchy -check -top $(call kn_top,$*); proc; \
	      select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	      flatten; check -assert" > /dev/null 2>&1; then \
	  echo pass > $(BUILD_DIR)/elab/$(call kn_key,$*).status; \
	  echo "elab $(call kn_top,$*) ($(call kn_list,$*)): pass"; \
	else \
	  echo fail > $(BUILD_DIR)/elab/$(call kn_key,$*).status; \
	  echo "elab $(call kn_top,$*) ($(call kn_list,$*)): FAIL"; \
	  grep -iE "warning|error|latch" $$log | head -40; \
	fi

# Tests, run in parallel, each into its own log. The longest ones and those with mutants start
# first, so that the run does not end waiting on one of them and the mutants start early.
KN_SLOW_TESTS = test-fs test-sys test-fe test-be test-cluster-smoke test-age test-eng test-mtr test-fex-smoke
KN_TEST_ORDER = $(foreach target,$(KN_SLOW_TESTS),$(filter $(target),$(TEST_TARGETS))) \
                $(filter-out $(KN_SLOW_TESTS),$(TEST_TARGETS))

# The longest tests build and run in a session of their own. Linux schedules each session as
# one group (autogroup) and shares the processors equally between busy groups, so in its own
# session a long single-threaded test keeps a whole processor instead of sharing one group with
# every build, lint and elaboration job of the run.
KN_OWN_SESSION_TESTS = test-fs test-sys
kn_session = $(if $(filter $(1),$(KN_OWN_SESSION_TESTS)),setsid -w)

# Their builds also make their inputs with jobs of their own (make then leaves the shared job
# pool), so that the system test's case generators and model objects do not wait in turn for
# the pool's few free places
KN_SESSION_BUILD_JOBS ?= 4
kn_session_jobs = $(if $(filter $(1),$(KN_OWN_SESSION_TESTS)),-j$(KN_SESSION_BUILD_JOBS))

# When one make call asks for both test and coverage, the tests run once, on the models with
# coverage counters, and coverage reports on that run. Running them twice would double the
# longest part of CI, and the counters change no result.
KN_TEST_WITH_COVERAGE = $(if $(filter test,$(MAKECMDGOALS)),$(if $(filter coverage,$(MAKECMDGOALS)),1))

ifeq ($(KN_TEST_WITH_COVERAGE),1)
test:
	@echo "test: the tests run once, with coverage counters, for both test and coverage"
	@$(MAKE) --no-print-directory coverage-run
else
test:
	@rm -rf $(BUILD_DIR)/tests && mkdir -p $(BUILD_DIR)/tests
	@echo "test: $(words $(TEST_TARGETS)) targets"
	@$(if $(TEST_TARGETS),$(MAKE) --no-print-directory $(addprefix run-test/,$(KN_TEST_ORDER)),true)
	@echo "test summary:"
	$(call kn_summary,$(BUILD_DIR)/tests,$(words $(TEST_TARGETS)))
endif

# A test that shares generated inputs with another test's build starts after that build, because
# two builds side by side would generate or compile the same files at the same time. It waits
# for the other test's .built or .status file, at most for the test time limit.
KN_AFTER_test-parse-model = test-fe
KN_AFTER_test-models-be = test-be
KN_AFTER_test-sysmodel = test-sys
kn_wait = $(if $(KN_AFTER_$(1)),waited=0; \
    while [ ! -e $(BUILD_DIR)/tests/$(KN_AFTER_$(1)).built ] && [ ! -e $(BUILD_DIR)/tests/$(KN_AFTER_$(1)).status ] && \
          [ $$waited -lt $(KN_TEST_TIMEOUT) ]; do sleep 2; waited=$$((waited + 2)); done;)

# The .built file tells the mutant runner that the target's objects are in the compiler cache
run-test/%:
	@echo "test $*: started"
	@log=$(BUILD_DIR)/tests/$*.log; \
	$(call kn_wait,$*) \
	if $(call kn_session,$*) timeout $(KN_TEST_TIMEOUT) $(MAKE) $(call kn_session_jobs,$*) --no-print-directory $*.build \
	     > $$log 2>&1 && \
	   touch $(BUILD_DIR)/tests/$*.built && \
	   $(call kn_session,$*) timeout $(KN_TEST_TIMEOUT) $(MAKE) --no-print-directory $* >> $$log 2>&1; then \
	  echo pass > $(BUILD_DIR)/tests/$*.status; \
	  echo "test $*: pass ($$(tail -n 1 $$log))"; \
	else \
	  echo fail > $(BUILD_DIR)/tests/$*.status; \
	  echo "test $*: FAIL, last lines of $$log:"; tail -n 25 $$log; \
	fi

# Planted test bugs for the units listed in $(DV_DIR)/mutants/enabled_units.txt. When the same
# make also runs the tests, each target's unmodified result is taken from that run instead of a
# second build of the same model.
# When the tests run with counters, the rows are built with counters too, so that they reuse the
# compiled objects of that run from the compiler cache.
mutants:
	@$(if $(KN_TEST_WITH_COVERAGE),KN_COVERAGE=1) $(PYTHON) $(DV_DIR)/mutants/run_mutants.py \
	    --build-dir $(BUILD_DIR)/mutants \
	    $(if $(filter test,$(MAKECMDGOALS)),--baseline-from $(if $(KN_TEST_WITH_COVERAGE),$(COVERAGE_BUILD),$(BUILD_DIR))/tests)

clean:
	rm -rf $(BUILD_DIR)
