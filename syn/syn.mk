# =============================================================================
# syn.mk : synthesis, timing and layout with the OpenROAD flow
# =============================================================================
SYN_WORK   := $(abspath $(BUILD)/syn)
PNR_WORK   := $(abspath $(BUILD)/pnr)
ORFS_MAKE  := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) LX_ROOT=$(CURDIR)
NUM_CORES  ?= 4
PNR_UNITS  ?= lx_refresh_flat lx_fsc_flat lx_phyif_flat lx_axi_port_flat lx_optab_flat \
              lx_bank_flat lx_sched_reduced_flat

.PHONY: synth pnr flow-home

flow-home:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }

synth: flow-home
	$(ORFS_MAKE) WORK_HOME=$(SYN_WORK) synth
	$(ORFS_MAKE) WORK_HOME=$(SYN_WORK) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta
	@grep -E "^(setup|hold|cells|macros|dvfs_inputs) " $(SYN_WORK)/logs/asap7/$(or $(LX_UNIT),lx_dmc)/base/sta.log

# Every unit in PNR_UNITS is laid out from the same config and SDC, then
# the figures of all of them are checked together.
pnr: $(addprefix pnr-,$(PNR_UNITS))
	python3 syn/pnr_check.py $(PNR_WORK) $(PNR_UNITS)

pnr-%: flow-home
	@mkdir -p $(PNR_WORK)
	/usr/bin/time -f "wall %e s, peak %M KB" -o $(PNR_WORK)/$*.time \
	  $(ORFS_MAKE) WORK_HOME=$(PNR_WORK) LX_UNIT=$* NUM_CORES=$(NUM_CORES)
