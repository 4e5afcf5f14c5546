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
	  STA_NETLIST=$$(ls results/asap7/lx_dmc/base/1_synth.v results/asap7/lx_dmc/base/1_2_yosys.v 2>/dev/null | head -1) \
	  STA_LIBS="$$($(ORFS_MAKE) --no-print-directory print-WC_LIB_FILES | sed 's/^WC_LIB_FILES[:=] *//')" \
	  sta -exit $(CURDIR)/syn/sta.tcl | tee $(SYN_WORK)/sta_wc.log
	@grep -A40 "Number of cells" $(SYN_WORK)/reports/asap7/lx_dmc/base/synth_stat.txt | head -5 || true

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(ORFS_MAKE)
