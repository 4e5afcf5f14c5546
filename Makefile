# =============================================================================
# Makefile : lint, elaboration, tests, proofs and synthesis
# =============================================================================

SHELL        := /bin/bash
BUILD        := build
JOBS         ?= 4
SEED         ?= 1
export TMPDIR := /tmp

RTL_F        := rtl/lx_dmc.f
TRN_F        := rtl/lx_trn.f
CHK_F        := rtl/chk/lx_dmc_chk.f
SIM_F        := rtl/sim/lx_sim.f
VERILATOR    := verilator
VFLAGS       := --binary --assert --timing -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                -O2 --x-assign unique --x-initial unique
UNITS        := $(notdir $(wildcard dv/unit/*))

.PHONY: all ci lint elab test unit top formal model mutants coverage synth pnr clean format

all: lint elab test

# The test command of the README, run by CI. The coverage target runs every
# unit and top-level test on its instrumented builds and fails if any fails,
# so the plain test builds would only repeat those runs. The regression list
# holds the run of top-dvfs_1000, so that it runs beside the other cases.
# After lint and elaboration the checks run in three streams side by side,
# each check as a plain sub-make with its own log, printed once it ends. The
# mutants follow coverage, so that their builds do not add to the memory of
# the two top-level builds. A jobserver would make Verilator drop its own -j,
# so none is used.
CI_STREAMS   := "coverage mutants" regress formal
CI_CHECKS    := coverage mutants regress formal

ci: lint elab
	@mkdir -p $(BUILD)/ci
	@rm -f $(BUILD)/ci/*.rc
	@for stream in $(CI_STREAMS); do \
	  ( for check in $$stream; do \
	      begin=$$(date +%s); \
	      $(MAKE) --no-print-directory $$check > $(BUILD)/ci/$$check.log 2>&1; rc=$$?; \
	      echo $$rc > $(BUILD)/ci/$$check.rc; \
	      flock $(BUILD)/ci/print.lock sh -c "cat $(BUILD)/ci/$$check.log; \
	        echo '$$check: exit $$rc after $$(( $$(date +%s) - begin )) s'"; \
	    done ) & \
	done; wait
	@failed=""; for check in $(CI_CHECKS); do \
	  [ "$$(cat $(BUILD)/ci/$$check.rc 2>/dev/null)" = 0 ] || failed="$$failed $$check"; \
	done; echo "ci: failed:$${failed:- none}"; [ -z "$$failed" ]

# Compiler cache, for the many builds of one tree and the mutant copies above
# all. The generated headers are new on every build, so their times are not
# checked.
OBJCACHE                 ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR    := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

# -----------------------------------------------------------------------------
# Lint and elaboration
# -----------------------------------------------------------------------------
# slang waiver: case statements over the command enum cover the rest with a
# default branch on purpose, so case-enum-explicit is off.
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(SIM_F) --top-module lx_dmc rtl/lint_waivers.vlt
	slang --top lx_dmc -f $(RTL_F) -f $(SIM_F) -Weverything -Wno-unused -Wno-case-enum-explicit --error-limit 20
	$(VERILATOR) --lint-only -Wall -f $(TRN_F) --top-module lx_trn rtl/lx_trn_waivers.vlt
	slang --top lx_trn -f $(TRN_F) -Weverything -Wno-unused -Wno-case-enum-explicit --error-limit 20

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
