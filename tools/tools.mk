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

# Synthesis of the full-size design, or of one unit alone at its full-size defaults
SYNTH_DIR       = $(BUILD)/synth
SYNTH_UNIT_DIR  = $(BUILD)/synth_unit/$(UNIT)
SYNTH_UNITS     = ins_rx ins_ibuf ins_seq ins_reseq ins_tx ins_plane ins_bal ins_cfg ins_cong ins_mgmt

# The whole switch builds each unit module once and instances it, which keeps sixteen ports
# within one machine's memory; set SYNTH_KEEP empty for a flat build
SYNTH_KEEP     ?= $(SYNTH_UNITS)
SYNTH_PARAMS   ?=

# RAM macro count, macros by kind and RAM bits on a report line
synth_rams      = RAM macros [0-9]+( \([a-z0-9_]+ [0-9]+(, [a-z0-9_]+ [0-9]+)*\))?, RAM bits [0-9]+

# Fail unless the log in $(1) holds the results, and units.rpt a line for each group in $(2)
# and the totals
define synth_check
	@for key in cells registers area "worst slack" "total negative slack"; do \
	  grep -q "^$$key " $(1)/synth.log || { echo "synth: no '$$key' line in $(1)/synth.log"; exit 1; }; \
	done
	@for unit in $(2); do \
	  grep -Eq "^unit $$unit: flop bits [0-9]+, worst slack -?[0-9.]+ ps, $(synth_rams)" $(1)/units.rpt || \
	    { echo "synth: no figures for $$unit in $(1)/units.rpt"; exit 1; }; \
	done
	@grep -Eq "^total: cells [0-9]+, flop bits [0-9]+, +worst slack -?[0-9.]+ ps, $(synth_rams)" $(1)/units.rpt || \
	  { echo "synth: no totals in $(1)/units.rpt"; exit 1; }
	@grep -q "^synth: done" $(1)/synth.log || { echo "synth: the run did not finish"; exit 1; }
	@grep -E "^synth: (unit|total)" $(1)/synth.log
endef

.PHONY: synth-unit

synth:
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(or $(SYNTH_PARAMS),full size), slow corner, log in $(SYNTH_DIR)/synth.log"
	set -o pipefail; SYNTH_KEEP="$(SYNTH_KEEP)" $(SYNTH_CMD) $(SYNTH_DIR) $(SYNTH_PARAMS) 2>&1 | tee $(SYNTH_DIR)/synth.log
	$(call synth_check,$(SYNTH_DIR),$(filter-out $(SYNTH_BLACKBOX),$(SYNTH_UNITS)))
	@grep -Eq "^reset: from i_rst_n worst slack -?[0-9.]+ ps, from the tree's [0-9]+ registers worst slack -?[0-9.]+ ps" \
	  $(SYNTH_DIR)/units.rpt || { echo "synth: no reset path line in $(SYNTH_DIR)/units.rpt"; exit 1; }
	@grep "^reset: " $(SYNTH_DIR)/units.rpt

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: name the module, as in UNIT=ins_rx"; exit 1; }
	@mkdir -p $(SYNTH_UNIT_DIR)
	@echo "synth: $(UNIT) alone at full size, slow corner, log in $(SYNTH_UNIT_DIR)/synth.log"
	set -o pipefail; SYNTH_TOP=$(UNIT) $(SYNTH_CMD) $(SYNTH_UNIT_DIR) 2>&1 | tee $(SYNTH_UNIT_DIR)/synth.log
	$(call synth_check,$(SYNTH_UNIT_DIR),$(UNIT))

# Layout at the size that syn/config.mk gives, on the stock flow, one top at a time. The
# whole switch at that size is far past what one layout run takes, so make pnr lays out
# each unit in PNR_UNITS as its own top, from the same config and SDC.
BUILD          ?= build
PNR_DIR         = $(BUILD)/pnr
PNR_STAGE      ?= finish
PNR_CORES      ?= 2
PNR_UNITS      ?= $(SYNTH_UNITS)
PNR_SOURCES     = syn/config.mk syn/ins_switch.sdc tools/synth.tcl rtl/ins_switch.f $(shell cat rtl/ins_switch.f)

# Parameters of a top at the layout size, as NAME=VALUE words
pnr_params = $(shell MAKEFLAGS= $(MAKE) -s --no-print-directory -f syn/config.mk PNR_TOP=$(1) \
               --eval 'pnr-params: ; @echo $$(VERILOG_TOP_PARAMS)' pnr-params | \
               awk '{for (i = 1; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1)}')

.PHONY: pnr
.SECONDARY: $(foreach top,ins_switch $(SYNTH_UNITS),$(PNR_DIR)/$(top)/netlist.ok)
pnr: $(addprefix pnr-,$(PNR_UNITS))

# Synthesize one top at the layout size
$(PNR_DIR)/%/netlist.ok: $(PNR_SOURCES)
	@mkdir -p $(PNR_DIR)/$*/netlist
	@echo "pnr: $* synthesis at $(call pnr_params,$*)"
	set -o pipefail; SYNTH_TOP=$* $(SYNTH_CMD) $(PNR_DIR)/$*/netlist $(call pnr_params,$*) 2>&1 | \
	  tee $(PNR_DIR)/$*/netlist/synth.log
	$(call synth_check,$(PNR_DIR)/$*/netlist,$*)
	@touch $@

# Run the flow on the netlist up to PNR_STAGE
pnr-%: $(PNR_DIR)/%/netlist.ok
	@echo "pnr: $* through $(PNR_STAGE) on the router, logs in $(PNR_DIR)/$*/logs"
	set -o pipefail; $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk PNR_TOP=$* \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/$*/netlist/$*.v $(PNR_STAGE) 2>&1 | tee $(PNR_DIR)/$*/flow.log

# Equivalence of one unit, synthesized alone at full size, with its RTL
EQUIV_DIR       = $(BUILD)/equiv/$(UNIT)

.PHONY: equiv
equiv:
	@test -n "$(UNIT)" || { echo "equiv: name the module, as in UNIT=ins_rx"; exit 1; }
	tools/equiv.sh $(UNIT) $(EQUIV_DIR)

# Equivalence of one unit's routed netlist from make pnr-<module> with its RTL at the layout size
EQUIV_ROUTED_DIR = $(BUILD)/equiv_routed/$(UNIT)
EQUIV_ROUTED_V   = $(PNR_DIR)/$(UNIT)/results/asap7/$(UNIT)/base/6_final.v

.PHONY: equiv-routed
equiv-routed:
	@test -n "$(UNIT)" || { echo "equiv-routed: name the module, as in UNIT=ins_cong"; exit 1; }
	EQUIV_NETLIST=$(CURDIR)/$(EQUIV_ROUTED_V) tools/equiv.sh $(UNIT) $(EQUIV_ROUTED_DIR) $(call pnr_params,$(UNIT))

# A unit test on the netlist of one unit from make synth-unit, started from X
NETLIST_SIM_DIR = $(BUILD)/netlist_sim/$(UNIT)

.PHONY: netlist-sim
netlist-sim:
	@test -n "$(UNIT)" -a -n "$(TEST)" || { echo "netlist-sim: name the module and its test, as in UNIT=ins_bal TEST=bal"; exit 1; }
	tools/netlist_sim.sh $(TEST) $(UNIT) $(SYNTH_UNIT_DIR)/$(UNIT).v $(NETLIST_SIM_DIR) $(NETLIST_ARGS)

# Proof that a deliberate test bug of dv/mutants/table.csv is equivalent to the design, of its
# whole unit or, with MODULE, of the parameterless module that holds the mutated line
.PHONY: mutant-equiv
mutant-equiv:
	@test -n "$(ID)" || { echo "mutant-equiv: name the row, as in ID=M24"; exit 1; }
	bash tools/mutant_equiv.sh $(ID) $(MODULE)
