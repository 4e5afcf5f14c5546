# =============================================================================
# syn.mk : synthesis and timing with the OpenROAD flow
# =============================================================================
SYN_WORK   := $(abspath $(BUILD)/syn)
ORFS_MAKE  := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
              WORK_HOME=$(SYN_WORK) LX_ROOT=$(CURDIR)

.PHONY: synth pnr

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(ORFS_MAKE) synth
	cd $(SYN_WORK) && LX_ROOT=$(CURDIR) \
	  STA_NETLIST=results/asap7/lx_dmc/base/1_2_yosys.v \
	  STA_LIBS="$$($(ORFS_MAKE) --no-print-directory print-WC_LIB_FILES | sed 's/^WC_LIB_FILES[:=] *//')" \
	  STA_TECH_LEF="$$($(ORFS_MAKE) --no-print-directory print-TECH_LEF | sed 's/^TECH_LEF[:=] *//')" \
	  STA_LEFS="$$($(ORFS_MAKE) --no-print-directory print-SC_LEF | sed 's/^SC_LEF[:=] *//') \
	            $$($(ORFS_MAKE) --no-print-directory print-ADDITIONAL_LEFS | sed 's/^ADDITIONAL_LEFS[:=] *//')" \
	  openroad -exit -no_init $(CURDIR)/syn/sta.tcl | tee $(SYN_WORK)/sta_wc.log
	@grep -A40 "Number of cells" $(SYN_WORK)/reports/asap7/lx_dmc/base/synth_stat.txt | head -5 || true

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(ORFS_MAKE)
