# =============================================================================
# gl.mk : gate-level checks of the synthesized netlist
# =============================================================================

GL_DIR        := $(BUILD)/gl
GL_NETLIST    ?= $(BUILD)/syn/results/asap7/lx_dmc/base/1_2_yosys.v
GL_CELL_DIR    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_COMB_CELLS  = $(addprefix $(GL_CELL_DIR)/asap7sc7p5t_, \
                   AO_RVT_TT_201020.v OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v \
                   INVBUF_RVT_TT_201020.v)
GL_SEQ_CELLS   = $(GL_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GL_SIM_TEST   ?= random
GL_SIM_SEED   ?= 11
GL_SIM_COUNT  ?= 60

.PHONY: gl-sim gl-reset gl-netlist

gl-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -s $(GL_NETLIST) || { echo "no netlist at $(GL_NETLIST), run make synth"; exit 1; }

# Outside ci. The netlist runs one short random test at the boot point
# (3200 MT/s) with refresh, checked by the reference model. Verilator cannot
# read the library's flop tables, so the platform's plain flop models stand in.
# The C++ is compiled by a separate make at -O0 in small functions and 30
# grouped files. At -O1 the 258 files did not finish on the shared machine, and
# Verilator would hold its 5 GB through a --build compile.
GL_SIM_BIN    := $(GL_DIR)/sim/Vtb_gl
GL_SIM_FLAGS  := --cc --exe --main --timescale 1ps/1ps --stats --output-split 20000 \
                 --output-split-cfuncs 2000 --output-groups 30
GL_SIM_OPT    := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

.PHONY: gl-sim-build

gl-sim-build: gl-netlist
	@mkdir -p $(GL_DIR)/sim
	$(VERILATOR) $(filter-out --binary,$(VFLAGS)) $(GL_SIM_FLAGS) $(GL_COMB_CELLS) $(GL_CELL_DIR)/dff.v \
	  dv/gl/lx_gl_flops.sv $(GL_CELL_DIR)/empty.v -f $(SIM_F) rtl/lx_pkg.sv $(GL_NETLIST) \
	  -f dv/models/models.f -f dv/tb/tb.f --top-module tb_dmc -Mdir $(GL_DIR)/sim -o Vtb_gl \
	  > $(GL_DIR)/sim/build.log 2>&1 || { tail -30 $(GL_DIR)/sim/build.log; exit 1; }
	$(MAKE) -C $(GL_DIR)/sim -f Vtb_dmc.mk -j $(JOBS) $(GL_SIM_OPT) >> $(GL_DIR)/sim/build.log 2>&1 || \
	  { tail -30 $(GL_DIR)/sim/build.log; exit 1; }

gl-sim: gl-sim-build
	$(GL_SIM_BIN) +TEST=$(GL_SIM_TEST) +COUNT=$(GL_SIM_COUNT) \
	  +verilator+seed+$(GL_SIM_SEED) +verilator+rand+reset+2 > $(GL_DIR)/sim/run.log 2>&1; \
	  grep -E "^(TEST|i0:)" $(GL_DIR)/sim/run.log
	@grep -q "^TEST PASSED" $(GL_DIR)/sim/run.log
	@awk '/^i0: /{found=1; if ($$2 > 0 && $$(NF-1) > 0) ok=1} \
	  END{if (!found) print "no result line"; else if (!ok) print "no reads or no refresh"; exit !ok}' \
	  $(GL_DIR)/sim/run.log

# Outside ci. Icarus starts the netlist from X with the library's own cell
# models, holds rst_n low for the specification's two cycles and checks the
# control outputs. A second run without reset must see unknown outputs, so
# the check is shown to catch them.
gl-reset: gl-netlist
	@mkdir -p $(GL_DIR)/reset
	iverilog -g2012 -o $(GL_DIR)/reset/tb.vvp -s tb_gl_reset $(GL_COMB_CELLS) $(GL_SEQ_CELLS) \
	  $(GL_CELL_DIR)/empty.v -f $(SIM_F) rtl/lx_pkg.sv $(GL_NETLIST) dv/gl/tb_gl_reset.sv \
	  > $(GL_DIR)/reset/build.log 2>&1 || { tail -30 $(GL_DIR)/reset/build.log; exit 1; }
	vvp -n $(GL_DIR)/reset/tb.vvp > $(GL_DIR)/reset/run.log 2>&1; tail -5 $(GL_DIR)/reset/run.log
	@grep -q "^TEST PASSED" $(GL_DIR)/reset/run.log
	vvp -n $(GL_DIR)/reset/tb.vvp +NORESET > $(GL_DIR)/reset/noreset.log 2>&1; \
	  sed -n "/^TEST/p" $(GL_DIR)/reset/noreset.log
	@grep -q "^TEST FAILED" $(GL_DIR)/reset/noreset.log || \
	  { echo "no unknown output seen without reset"; exit 1; }
