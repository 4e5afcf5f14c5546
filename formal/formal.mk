# =============================================================================
# formal.mk : SymbiYosys proofs
# =============================================================================

FORMAL_TARGETS := formal-sched formal-fsc

.PHONY: formal $(FORMAL_TARGETS)

formal: $(FORMAL_TARGETS)

# Unbounded (abc pdr). Anything but PASS, a timeout included, fails the target.
formal-sched:
	@mkdir -p $(BUILD)/formal
	cd formal/sched && sby -f -d $(abspath $(BUILD))/formal/sched lx_sched.sby > /dev/null || \
	  { tail -20 $(abspath $(BUILD))/formal/sched/logfile.txt; exit 1; }
	@grep -q "^PASS" $(BUILD)/formal/sched/status
	@grep "summary: engine" $(BUILD)/formal/sched/logfile.txt

# Self-refresh entry only when drained, unbounded (abc pdr)
formal-fsc:
	@mkdir -p $(BUILD)/formal
	cd formal/fsc && sby -f -d $(abspath $(BUILD))/formal/fsc lx_fsc.sby > /dev/null || \
	  { tail -20 $(abspath $(BUILD))/formal/fsc/logfile.txt; exit 1; }
	@grep -q "^PASS" $(BUILD)/formal/fsc/status
	@grep "summary: engine" $(BUILD)/formal/fsc/logfile.txt
