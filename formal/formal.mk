# =============================================================================
# formal.mk : SymbiYosys proofs
# =============================================================================

FORMAL_TARGETS := formal-sched formal-fsc formal-axi_port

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

# Reorder-buffer order, loss, duplication and idle bound at four slots and two
# IDs, unbounded by induction over 4 steps (smtbmc boolector), about a minute
# here. The cover run must reach a beat of the later visit after every slot has
# been allocated twice.
formal-axi_port:
	@mkdir -p $(BUILD)/formal
	cd formal/axi_port && sby -f -d $(abspath $(BUILD))/formal/axi_port lx_axi_port_rob.sby prove > /dev/null || \
	  { tail -20 $(abspath $(BUILD))/formal/axi_port/logfile.txt; exit 1; }
	@grep -q "^PASS" $(BUILD)/formal/axi_port/status
	@grep "summary: engine\|summary: successful" $(BUILD)/formal/axi_port/logfile.txt
	cd formal/axi_port && sby -f -d $(abspath $(BUILD))/formal/axi_port_cover lx_axi_port_rob.sby cover > /dev/null || \
	  { tail -20 $(abspath $(BUILD))/formal/axi_port_cover/logfile.txt; exit 1; }
	@grep -q "^PASS" $(BUILD)/formal/axi_port_cover/status
	@grep "summary: .*reached cover" $(BUILD)/formal/axi_port_cover/logfile.txt
