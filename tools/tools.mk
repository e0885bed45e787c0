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
synth:
	@mkdir -p $(BUILD)/synth
	cd $(CURDIR) && $(SYNTH_CMD) $(BUILD)/synth 2>&1 | tee $(BUILD)/synth/synth.log
	@grep -E "^(cells|registers|area|worst slack|total negative slack)" $(BUILD)/synth/synth.log
