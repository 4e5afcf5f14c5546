# =============================================================================
# Makefile : lint, elaboration, tests, proofs and synthesis
# =============================================================================

SHELL        := /bin/bash
BUILD        := build
JOBS         ?= 4
SEED         ?= 1
export TMPDIR := /tmp

RTL_F        := rtl/lx_dmc.f
CHK_F        := rtl/chk/lx_dmc_chk.f
SIM_F        := rtl/sim/lx_sim.f
VERILATOR    := verilator
VFLAGS       := --binary --assert --timing -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                -O2 --x-assign unique --x-initial unique
UNITS        := $(notdir $(wildcard dv/unit/*))

.PHONY: all ci lint elab test unit top formal model mutants coverage synth pnr clean format

all: lint elab test

# The test command of the README, run by CI
ci: lint elab test top-dvfs_1000 regress formal mutants coverage

# -----------------------------------------------------------------------------
# Lint and elaboration
# -----------------------------------------------------------------------------
# slang waiver: case statements over the command enum cover the rest with a
# default branch on purpose, so case-enum-explicit is off.
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(SIM_F) --top-module lx_dmc rtl/lint_waivers.vlt
	slang --top lx_dmc -f $(RTL_F) -f $(SIM_F) -Weverything -Wno-unused -Wno-case-enum-explicit --error-limit 20

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
test: unit top

unit: $(addprefix unit-,$(UNITS))

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VFLAGS) -f $(SIM_F) -f dv/unit/$*/tb.f --top-module tb_$* \
	  -CFLAGS -I$(CURDIR)/sw -Mdir $(BUILD)/unit/$* -o Vtb > $(BUILD)/unit/$*/build.log 2>&1 || \
	  { tail -30 $(BUILD)/unit/$*/build.log; exit 1; }
	$(BUILD)/unit/$*/Vtb +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  | tee $(BUILD)/unit/$*/run.log | tail -5
	@grep -q "^TEST PASSED" $(BUILD)/unit/$*/run.log
	@! grep -qE "^$*: (0 passed|[0-9]+ passed, [1-9][0-9]* failed)" $(BUILD)/unit/$*/run.log

-include dv/dv.mk
-include dv/coverage.mk
-include formal/formal.mk
-include model/model.mk
-include syn/syn.mk
-include dv/gl/gl.mk

mutants:
	MUTANT_JOBS=$$(( $$(nproc) / 2 )) dv/mutants/run.sh dv/mutants/mutants.tsv $(BUILD)/mutants

format:
	verible-verilog-format --flagfile=.verible-format.flags --inplace \
	  $(shell find rtl dv formal -name '*.sv')

clean:
	rm -rf $(BUILD)
