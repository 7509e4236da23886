# Formal proofs

SBY ?= sby
FORMAL_BUILD = $(BUILD_DIR)/formal
FORMAL_DIR = $(DV_DIR)/formal

# Wall-clock limit of one proof in seconds. A proof that reaches it fails.
FORMAL_TIMEOUT ?= 600

# Each proof as name@unit folder@sby file@task@engine@depth
FORMAL_PROOFS = \
    lock@dsp@kn_dsp_lock.sby@@smtbmc-yices-k-induction@unbounded \
    ord4@ord@kn_ord.sby@prove4@abc-pdr@unbounded \
    ord8@ord@kn_ord.sby@prove8@abc-pdr@unbounded

formal_field = $(word $(2),$(subst @, ,$(subst @@,@-@,$(1))))

.PHONY: formal formal-dsp formal-ord

formal:
	@rm -rf $(FORMAL_BUILD) && mkdir -p $(FORMAL_BUILD)
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs, $(FORMAL_TIMEOUT) s limit each"
	@$(MAKE) --no-print-directory $(addprefix formal-one/,$(FORMAL_PROOFS))
	@echo "formal summary:"
	$(call kn_summary,$(FORMAL_BUILD),$(words $(FORMAL_PROOFS)))

# Run one proof and turn the SymbiYosys status into pass or fail. Only PASS passes, so a
# counterexample, an undecided proof, a time-out or a tool error fails.
formal-one/%:
	@name=$(call formal_field,$*,1); task=$(call formal_field,$*,4); \
	[ "$$task" = "-" ] && task=; \
	dir=$(abspath $(FORMAL_BUILD))/$$name; log=$(FORMAL_BUILD)/$$name.log; \
	echo "formal $$name: running $(call formal_field,$*,3) $$task"; \
	KN_RTL_DIR=$(abspath $(RTL_DIR)) KN_FORMAL_DIR=$(abspath $(FORMAL_DIR)/$(call formal_field,$*,2)) \
	  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$dir \
	  $(FORMAL_DIR)/$(call formal_field,$*,2)/$(call formal_field,$*,3) $$task > $$log 2>&1; \
	rc=$$?; \
	result=$$(awk 'NR == 1 {print $$1}' $$dir/status 2>/dev/null); \
	[ $$rc -eq 124 ] && result=TIMEOUT; \
	[ -n "$$result" ] || result=ERROR; \
	seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log | tail -1); \
	echo "formal $$name: engine $(call formal_field,$*,5), depth $(call formal_field,$*,6), $$result ($${seconds:-?} s)"; \
	if [ $$rc -eq 0 ] && [ "$$result" = PASS ]; then \
	  echo pass > $(FORMAL_BUILD)/$$name.status; \
	else \
	  echo fail > $(FORMAL_BUILD)/$$name.status; \
	  grep -E "Assert failed|ERROR|Error" $$log | head -10; \
	fi

# One unit's proofs alone
formal-dsp:
	@$(MAKE) --no-print-directory formal FORMAL_PROOFS="$(filter lock@%,$(FORMAL_PROOFS))"

formal-ord:
	@$(MAKE) --no-print-directory formal FORMAL_PROOFS="$(filter ord%,$(FORMAL_PROOFS))"
