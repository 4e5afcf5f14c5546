# =============================================================================
# coverage.mk : line, branch and cover-point coverage
# =============================================================================

COV_DIR      := $(BUILD)/cov
COV_BIN      := $(COV_DIR)/top/Vtb_dmc
COV_FLAGS    := --coverage-line --coverage-user
COV_SPEED    := --output-groups 0 -MAKEFLAGS OPT_FAST=-O0
COV_LINE     := 90
COV_BRANCH   := 90
COV_PAR      ?= $(JOBS)

# The channel model unit holds no shipped RTL
COV_UNITS    := $(filter-out chan_model,$(UNITS))
# A case listed as a known issue would add no data, so it is not run here.
# The longest runs start first, so that the pool never waits on a long run
# started last.
COV_LONG     := dvfs_reset_one power_refresh_limits dvfs_park_abort dvfs_reset_steps \
                power_bursty starve power_slots dvfs_abort_steps random \
                dvfs_standalone_abort id_order strobes
COV_TOP      := $(filter-out $(TOP_KNOWN),$(filter $(TOP_NAMES),$(COV_LONG)) \
                  $(filter-out $(COV_LONG),$(TOP_NAMES)))
COV_RUNS     := $(addprefix top-,$(COV_TOP)) $(addprefix unit-,$(COV_UNITS))

# Cover module bound into a unit testbench, if the unit has one
cov_module    = $(wildcard rtl/chk/lx_$(if $(filter regs,$(1)),optab,$(1))_cov.sv)

.PHONY: cov-build cov-build-units cov-report
.SECONDEXPANSION:

# The unit builds run one after another beside the top-level build, which
# keeps few cores busy once only its largest files are left. They are started
# as two plain sub-makes, because under a make jobserver Verilator drops its
# own -j and every build would share the parent's job slots.
cov-build:
	@$(MAKE) --no-print-directory cov-build-units & units=$$!; \
	$(MAKE) --no-print-directory $(COV_BIN); top=$$?; \
	wait $$units; units=$$?; [ $$top -eq 0 ] && [ $$units -eq 0 ]

cov-build-units: $(foreach unit,$(COV_UNITS),$(COV_DIR)/unit/$(unit)/Vtb)

# Compiled at -O0 and ungrouped, because the coverage counters slow a run
# about ninefold at either level while -O1 compiles several times slower.
# Grouped, the three 10 MB files of the testbench can share one group.
$(COV_BIN): $(TOP_SRCS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) $(COV_FLAGS) $(COV_SPEED) --timescale 1ps/1ps -f $(RTL_F) -f $(CHK_F) -f $(SIM_F) \
	  -f dv/models/models.f -f dv/tb/tb.f --top-module tb_dmc -Mdir $(@D) -o Vtb_dmc \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(COV_DIR)/unit/%/Vtb: $(TOP_SRCS) $$(wildcard dv/unit/$$*/*)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) $(COV_FLAGS) $(COV_SPEED) -f $(SIM_F) -f dv/unit/$*/tb.f $(call cov_module,$*) \
	  --top-module tb_$* -CFLAGS -I$(CURDIR)/sw -Mdir $(@D) -o Vtb \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# Runs every unit and top-level case on the coverage builds, in parallel.
# Data is kept only from runs that pass, and every run must pass. The figures
# and the count of every cover point follow.
coverage: cov-build
	@rm -rf $(COV_DIR)/data $(COV_DIR)/log $(COV_DIR)/annotate
	@mkdir -p $(COV_DIR)/data $(COV_DIR)/log
	@echo $(COV_RUNS) | tr ' ' '\n' | xargs -P $(COV_PAR) -I{} $(MAKE) --no-print-directory cov-run-{}
	@$(MAKE) --no-print-directory cov-report

# Merges the data of the last runs and writes the report
cov-report:
	@missing=""; for run in $(COV_RUNS); do \
	  [ -s $(COV_DIR)/data/$$run.dat ] || missing="$$missing $$run"; \
	done; [ -z "$$missing" ] || { echo "coverage: no data from$$missing"; exit 1; }
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat
	@verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/log/annotate.log
	@awk -v line_min=$(COV_LINE) -v branch_min=$(COV_BRANCH) -v missed_file=$(COV_DIR)/uncovered.txt \
	  -v known_file=dv/tests/cases/known_issues.txt \
	  -f dv/coverage.awk $(COV_DIR)/merged.dat | tee $(COV_DIR)/report.txt; exit $${PIPESTATUS[0]}

cov-run-unit-%:
	@$(COV_DIR)/unit/$*/Vtb +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(COV_DIR)/data/unit-$*.dat > $(COV_DIR)/log/unit-$*.log 2>&1; \
	  if grep -q "^TEST PASSED" $(COV_DIR)/log/unit-$*.log && \
	    ! grep -qE "^$*: (0 passed|[0-9]+ passed, [1-9][0-9]* failed)" $(COV_DIR)/log/unit-$*.log; \
	  then echo "unit-$*: passed"; \
	  else rm -f $(COV_DIR)/data/unit-$*.dat; echo "unit-$*: FAILED, no data taken"; fi

cov-run-top-%:
	@$(COV_BIN) +TEST=$* $(call top_plusargs,$*) +verilator+seed+$(call top_seed,$*) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(COV_DIR)/data/top-$*.dat \
	  > $(COV_DIR)/log/top-$*.log 2>&1; \
	  if grep -q "^TEST PASSED" $(COV_DIR)/log/top-$*.log; then echo "top-$*: passed"; \
	  else rm -f $(COV_DIR)/data/top-$*.dat; echo "top-$*: FAILED, no data taken"; fi
