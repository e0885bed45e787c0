# Tool commands for the project Makefile. Nothing outside tools/ names the tools.

SIMULATOR      ?= poppy
COCOTB_RUN     := tools/cocotb_sim.sh

# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net
ELAB_CMD        = gatesyn lint --rules chip --no-latches -D SYNTHESIS
# Synthesis at the slow corner
SYNTH_CMD       = gatesyn tools/synth.tcl
# Equivalence of a netlist with the RTL
EQUIV_CMD       = eqcheck --config
# Place and route runs the stock flow on the router
PNR_EXE         = /usr/local/bin/laypnr

# Synthesis of the full-size design
SYNTH_DIR       = $(BUILD)/synth

synth:
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: full size, slow corner, log in $(SYNTH_DIR)/synth.log"
	set -o pipefail; $(SYNTH_CMD) $(SYNTH_DIR) 2>&1 | tee $(SYNTH_DIR)/synth.log
	@grep -E "^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) " \
	  $(SYNTH_DIR)/synth.log || { echo "synth: no results in the log"; exit 1; }
	@cat $(SYNTH_DIR)/units.rpt

# Layout at the size that syn/config.mk gives, on the stock flow
BUILD          ?= build
PNR_DIR         = $(BUILD)/synth/pnr
PNR_STAGE      ?= finish
PNR_PARAMS     := $(shell sed -n 's/^export VERILOG_TOP_PARAMS *= *//p' syn/config.mk | \
                    awk '{for (i = 1; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1)}')

PNR_NETLIST     = $(PNR_DIR)/netlist/ins_switch.v

$(PNR_NETLIST): syn/config.mk tools/synth.tcl rtl/ins_switch.f $(shell cat rtl/ins_switch.f)
	@mkdir -p $(dir $@)
	@echo "pnr: synthesis at $(PNR_PARAMS)"
	set -o pipefail; $(SYNTH_CMD) $(dir $@) $(PNR_PARAMS) 2>&1 | tee $(PNR_DIR)/synth.log

.PHONY: pnr
pnr: $(PNR_NETLIST)
	@echo "pnr: flow up to $(PNR_STAGE) on the router, logs in $(PNR_DIR)/logs"
	set -o pipefail; $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(shell nproc) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_NETLIST) $(PNR_STAGE) 2>&1 | tee $(PNR_DIR)/flow.log
