# =============================================================================
# dv.mk : top-level testbench build and tests
# =============================================================================

TOP_DIR      := $(BUILD)/top
TOP_BIN      := $(TOP_DIR)/Vtb_dmc
TOP_SWITCHES ?= 20
TOP_SRCS     := $(wildcard rtl/*.sv rtl/*.f rtl/chk/*.sv rtl/chk/*.f rtl/sim/*.sv rtl/sim/*.f \
                  dv/models/*.sv dv/models/*.f dv/tb/*.sv dv/tb/*.svh dv/tb/*.f dv/tests/*.svh)

# Test and its fixed seed
TOP_CASES    := random:11 same_address:12 id_order:13 rmw_one_bank:14 starve:15 \
                same_cycle:16 refresh_reads:17 strobes:18 errors:19 reset:20 fw_mr:21 \
                util_rd:22 util_mix:23 util_seq:24 dvfs_basic:31 dvfs_abort:32 \
                dvfs_refresh_limit:33 dvfs_corner:34 dvfs_overhead:35 dvfs_stress:36 \
                dvfs_fatal:37 dvfs_abort_steps:38 dvfs_edit_abort:39 dvfs_current:40 \
                dvfs_peer:41 dvfs_park_abort:42 dvfs_reset_steps:43
TOP_CASES    += urgency_toggle:44 power_bursty:45 power_wake:46 power_mr:47 power_change:48 \
                power_refresh_limits:49
TOP_CASES    += dvfs_standalone_abort:60
TOP_CASES    += fw_mr_x4:50 power_reset:51
TOP_CASES    += dvfs_fast_clock:64
TOP_CASES    += power_slots:52
TOP_CASES    += dvfs_reset_one:53
TOP_CASES    += init_txp:54
TOP_CASES    += power_srx_refresh:55

top_seed      = $(patsubst $(1):%,%,$(filter $(1):%,$(TOP_CASES)))
top_plusargs  = $(if $(filter dvfs_stress,$(1)),+SWITCHES=$(TOP_SWITCHES))

.PHONY: top-build top-dvfs_1000

top-build: $(TOP_BIN)

# Compiled at -O1, because the largest generated files take several times as
# long at the default -Os. Ungrouped, because Verilator otherwise joins the
# generated files into as many groups as build jobs, and two jobs would give
# two groups of about 40 MB that each take most of the build.
$(TOP_BIN): $(TOP_SRCS)
	@mkdir -p $(TOP_DIR)
	$(VERILATOR) $(VFLAGS) --output-groups 0 -MAKEFLAGS OPT_FAST=-O1 --timescale 1ps/1ps -f $(RTL_F) -f $(CHK_F) -f $(SIM_F) \
	  -f dv/models/models.f -f dv/tb/tb.f --top-module tb_dmc -Mdir $(TOP_DIR) -o Vtb_dmc \
	  > $(TOP_DIR)/build.log 2>&1 || { tail -30 $(TOP_DIR)/build.log; exit 1; }

# Cases listed as known issues in the README run and report, but do not fail
# the target. Every other case must pass.
TOP_KNOWN    := $(strip $(shell sed -n 's/^known: *//p' dv/tests/cases/known_issues.txt 2>/dev/null))

# Every case runs on one build, JOBS at a time, then the target fails if
# any case failed
TOP_NAMES    := $(foreach case,$(TOP_CASES),$(firstword $(subst :, ,$(case))))

top: $(TOP_BIN)
	@rm -f $(TOP_DIR)/*.status
	@echo $(TOP_NAMES) | tr ' ' '\n' | xargs -P $(JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory top-run-{} > $(TOP_DIR)/{}.status 2>&1; echo "rc=$$?" >> $(TOP_DIR)/{}.status'
	@failed=""; passed=0; known=0; \
	for name in $(TOP_NAMES); do \
	  head -1 $(TOP_DIR)/$$name.status; \
	  if grep -q "^rc=0$$" $(TOP_DIR)/$$name.status; then passed=$$((passed + 1)); \
	  elif echo " $(TOP_KNOWN) " | grep -q " $$name "; then known=$$((known + 1)); \
	    echo "$$name: known issue, not counted"; \
	  else failed="$$failed $$name"; sed -n '2,11{/^rc=/d;p}' $(TOP_DIR)/$$name.status; fi; \
	done; \
	count=$$(echo "$$failed" | wc -w); \
	echo "top: $$passed passed, $$count failed, $$known known issues"; \
	[ -z "$$failed" ]

top-dvfs_1000: $(TOP_BIN)
	$(TOP_BIN) +TEST=dvfs_stress +SWITCHES=1000 +verilator+seed+$(call top_seed,dvfs_stress) \
	  +verilator+rand+reset+2 > $(TOP_DIR)/dvfs_1000.log 2>&1; \
	  grep -E "^(TEST|dvfs_stress)" $(TOP_DIR)/dvfs_1000.log
	@grep -q "^TEST PASSED" $(TOP_DIR)/dvfs_1000.log

top-%: $(TOP_BIN)
	@$(MAKE) --no-print-directory top-run-$*

# Runs a case on the present build without checking it is up to date
top-run-%:
	@$(TOP_BIN) +TEST=$* $(call top_plusargs,$*) +verilator+seed+$(call top_seed,$*) \
	  +verilator+rand+reset+2 > $(TOP_DIR)/$*.log 2>&1; \
	  echo "$*: $$(grep -E '^TEST (PASSED|FAILED)' $(TOP_DIR)/$*.log | tail -1)"
	@grep -q "^TEST PASSED" $(TOP_DIR)/$*.log || \
	  { grep -m 10 -E "ERROR|%Error" $(TOP_DIR)/$*.log; exit 1; }

# -----------------------------------------------------------------------------
# Seeded regression
# -----------------------------------------------------------------------------
# Each line of a seed list is a test, its seed and its plusargs. Cases run in
# parallel on one build, each stopped after REGRESS_LIMIT seconds. A failing
# case listed as "known: <test>:<seed>" or "known: <test>" is reported and not
# counted.
REGRESS_LIST   ?= dv/tests/cases/regress_seeds.txt
REGRESS_JOBS   ?= $(JOBS)
REGRESS_DIR    := $(TOP_DIR)/regress
REGRESS_LIMIT  ?= 1800
REGRESS_KNOWN  := $(strip $(shell sed -n 's/^known: *//p' dv/tests/cases/known_issues.txt 2>/dev/null))

regress_case = test=$$1; seed=$$2; shift 2; log=$(REGRESS_DIR)/$$test-$$seed.log; \
  begin=$$(date +%s); \
  timeout $(REGRESS_LIMIT) $(TOP_BIN) +TEST=$$test +verilator+seed+$$seed +verilator+rand+reset+2 "$$@" > $$log 2>&1; \
  result=$$(grep -q "^TEST PASSED" $$log && echo PASSED || echo FAILED); \
  echo "$$test $$seed $$result $$(( $$(date +%s) - begin ))s"

.PHONY: regress regress-nightly regress-run

regress: $(TOP_BIN)
	@$(MAKE) --no-print-directory regress-run REGRESS_LIST=$(REGRESS_LIST)

# Not run in CI: the same tests on more seeds and longer traffic
regress-nightly: $(TOP_BIN)
	@$(MAKE) --no-print-directory regress-run REGRESS_LIST=dv/tests/cases/regress_nightly.txt

regress-run:
	@mkdir -p $(REGRESS_DIR)
	@begin=$$(date +%s); \
	sed -e 's/#.*//' -e '/^[[:space:]]*$$/d' $(REGRESS_LIST) | \
	  xargs -P $(REGRESS_JOBS) -L 1 sh -c '$(regress_case)' case | sort > $(REGRESS_DIR)/results.txt; \
	cat $(REGRESS_DIR)/results.txt; \
	failed=""; known=0; \
	while read test seed result time; do \
	  [ "$$result" = PASSED ] && continue; \
	  if echo " $(REGRESS_KNOWN) " | grep -q -e " $$test " -e " $$test:$$seed "; then \
	    known=$$((known + 1)); else failed="$$failed $$test:$$seed"; fi; \
	done < $(REGRESS_DIR)/results.txt; \
	cases=$$(wc -l < $(REGRESS_DIR)/results.txt); \
	listed=$$(sed -e 's/#.*//' -e '/^[[:space:]]*$$/d' $(REGRESS_LIST) | wc -l); \
	echo "regress: $$cases of $$listed cases run, $$known known issues, failed:$${failed:- none}," \
	  "$$(( $$(date +%s) - begin ))s"; \
	[ -z "$$failed" ] && [ "$$cases" -eq "$$listed" ]
