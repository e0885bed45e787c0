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

# Fail when the worst setup slack in the log in $(1) is negative or missing
define synth_slack_check
	@slack=$$(sed -n 's/^worst slack \(-\{0,1\}[0-9][0-9.]*\)$$/\1/p' $(1)/synth.log | tail -n 1); \
	case "$$slack" in \
	  "") echo "synth: FAIL, no worst slack in $(1)/synth.log"; exit 1 ;; \
	  -*) echo "synth: FAIL, worst setup slack $$slack ps"; exit 1 ;; \
	  *) echo "synth: PASS, worst setup slack $$slack ps" ;; \
	esac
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
	$(call synth_slack_check,$(SYNTH_DIR))

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: name the module, as in UNIT=ins_rx"; exit 1; }
	@mkdir -p $(SYNTH_UNIT_DIR)
	@echo "synth: $(UNIT) alone at full size, slow corner, log in $(SYNTH_UNIT_DIR)/synth.log"
	set -o pipefail; SYNTH_TOP=$(UNIT) $(SYNTH_CMD) $(SYNTH_UNIT_DIR) 2>&1 | tee $(SYNTH_UNIT_DIR)/synth.log
	$(call synth_check,$(SYNTH_UNIT_DIR),$(UNIT))
	$(call synth_slack_check,$(SYNTH_UNIT_DIR))

# Layout at the size that syn/config.mk gives, on the stock flow, one top at a time. The
# whole switch at that size is far past what one layout run takes, so make pnr lays out
# each unit in PNR_UNITS as its own top, from the same config and SDC.
BUILD          ?= build
PNR_DIR         = $(BUILD)/pnr
PNR_STAGE      ?= finish
PNR_CORES      ?= $(shell nproc)
PNR_UNITS      ?= $(SYNTH_UNITS)
PNR_SOURCES     = syn/config.mk syn/ins_switch.sdc tools/synth.tcl rtl/ins_switch.f $(shell cat rtl/ins_switch.f)
PNR_NETLIST_CHECK ?= netlist-top

# Three units at once keep three detailed routes of the largest units (about 5 GB each) and
# their proofs within 24 GB. The cores are split evenly between them.
PNR_JOBS       ?= 3
pnr_unit_cores  = $(shell cores=$$(( $(PNR_CORES) / $(PNR_JOBS) )); echo $$(( cores > 0 ? cores : 1 )))

# Start the longest layouts first, so that the short ones fill the cores behind them
PNR_LONGEST_FIRST = ins_ibuf ins_reseq ins_tx ins_plane ins_bal ins_seq ins_cfg ins_rx ins_mgmt ins_cong
pnr_order       = $(filter $(PNR_UNITS),$(PNR_LONGEST_FIRST)) $(filter-out $(PNR_LONGEST_FIRST),$(PNR_UNITS))

# The sign-off times each unit at the slow and the fast corner, each alone
PNR_SIGNOFF_CORNERS = WC BC
PNR_SIGNOFF     = python3 tools/pnr_signoff.py

# Parameters of a top at the layout size, as NAME=VALUE words
pnr_params = $(shell MAKEFLAGS= $(MAKE) -s --no-print-directory -f syn/config.mk PNR_TOP=$(1) \
               --eval 'pnr-params: ; @echo $$(VERILOG_TOP_PARAMS)' pnr-params | \
               awk '{for (i = 1; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1)}')

# The stock flow on top $(1), one stage at a time
pnr_flow = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             PNR_TOP=$(1) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(1) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

# Output of a long step: into its log alone under make pnr, else also to the terminal
pnr_log = $(if $(filter 1,$(PNR_QUIET)),> $(1) 2>&1,2>&1 | tee $(1))

# Time the routed top $(1) at each corner with syn/signoff.tcl, then judge its figures
define pnr_signoff_run
	@rm -rf $(PNR_DIR)/$(1)/signoff $(PNR_DIR)/$(1)/signoff.rpt
	@mkdir -p $(PNR_DIR)/$(1)/signoff
	@if [ -f $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.odb ]; then \
	  for corner in $(PNR_SIGNOFF_CORNERS); do \
	    echo "signoff: $(1) timed at $$corner, log in $(PNR_DIR)/$(1)/signoff/$$corner.log"; \
	    SIGNOFF_CORNER=$$corner SIGNOFF_FIGURES=$(CURDIR)/$(PNR_DIR)/$(1)/signoff/$$corner.txt \
	      $(call pnr_flow,$(1)) RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=7_signoff_$$corner run \
	      > $(PNR_DIR)/$(1)/signoff/$$corner.log 2>&1 || echo "signoff: $(1) at $$corner ended with an error"; \
	  done; \
	else \
	  echo "signoff: $(1) has no routed layout in $(PNR_DIR)/$(1)/results"; \
	fi
endef

.PHONY: pnr signoff
.SECONDARY: $(foreach top,ins_switch $(SYNTH_UNITS),$(PNR_DIR)/$(top)/netlist.ok)

# Lay out every unit, going on past a failing one, then run the netlist check and print
# the figures of all units. The targets' reports are removed first, so that a unit that
# stops before its check shows as failing rather than with an older run's figures.
pnr:
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time, PNR_CORES=$(pnr_unit_cores) for each"
	@rm -f $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/signoff.rpt)
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) PNR_CORES=$(pnr_unit_cores) PNR_QUIET=1 \
	  SYNTH_THREADS=$(or $(SYNTH_THREADS),$(pnr_unit_cores)) $(addprefix pnr-,$(pnr_order)) || true
	@mkdir -p $(PNR_DIR)
	@status=none; \
	if [ -n "$(PNR_NETLIST_CHECK)" ]; then \
	  echo "pnr: netlist check $(PNR_NETLIST_CHECK), log in $(PNR_DIR)/netlist_check.log"; \
	  status=0; \
	  $(MAKE) --no-print-directory $(PNR_NETLIST_CHECK) > $(PNR_DIR)/netlist_check.log 2>&1 || status=$$?; \
	  if [ $$status -ne 0 ]; then tail -n 10 $(PNR_DIR)/netlist_check.log; fi; \
	fi; \
	$(PNR_SIGNOFF) summary --dir $(PNR_DIR) --netlist-check "$(PNR_NETLIST_CHECK)" --netlist-status $$status \
	  $(PNR_UNITS)

# Synthesize one top at the layout size
$(PNR_DIR)/%/netlist.ok: $(PNR_SOURCES)
	@mkdir -p $(PNR_DIR)/$*/netlist
	@echo "pnr: $* synthesis at $(call pnr_params,$*), log in $(PNR_DIR)/$*/netlist/synth.log"
	@set -o pipefail; SYNTH_TOP=$* SYNTH_THREADS=$(or $(SYNTH_THREADS),$(PNR_CORES)) \
	  $(SYNTH_CMD) $(PNR_DIR)/$*/netlist $(call pnr_params,$*) $(call pnr_log,$(PNR_DIR)/$*/netlist/synth.log)
	$(call synth_check,$(PNR_DIR)/$*/netlist,$*)
	@touch $@

# Run the flow on the netlist up to PNR_STAGE, time and judge the layout, and prove the
# routed netlist. Each step runs whatever the one before gave, and the last line fails the
# target unless every figure passed. Earlier results are removed first, so that a flow
# that stops early leaves no older layout to be judged.
pnr-%: $(PNR_DIR)/%/netlist.ok
	@rm -rf $(addprefix $(PNR_DIR)/$*/,results logs reports objects flow.log equiv.log)
	@echo "pnr: $* through $(PNR_STAGE) on the router with PNR_CORES=$(PNR_CORES), log in $(PNR_DIR)/$*/flow.log"
	@set -o pipefail; start=$$(date +%s); status=0; \
	$(call pnr_flow,$*) SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/$*/netlist/$*.v $(PNR_STAGE) \
	  $(call pnr_log,$(PNR_DIR)/$*/flow.log) || status=$$?; \
	echo "pnr: $* flow ended with exit $$status after $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then tail -n 8 $(PNR_DIR)/$*/flow.log; fi; \
	echo $$status > $(PNR_DIR)/$*/flow.status
	$(call pnr_signoff_run,$*)
	@$(PNR_SIGNOFF) check --unit $* --dir $(PNR_DIR)/$* --flow-status $$(cat $(PNR_DIR)/$*/flow.status) > /dev/null || true
	@status=none; \
	if [ -f $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v ]; then \
	  echo "pnr: $* routed netlist equivalence, log in $(PNR_DIR)/$*/equiv.log"; \
	  status=0; \
	  $(MAKE) --no-print-directory equiv-routed UNIT=$* SYNTH_THREADS=$(or $(SYNTH_THREADS),$(PNR_CORES)) \
	    > $(PNR_DIR)/$*/equiv.log 2>&1 || status=$$?; \
	  grep "^equiv: " $(PNR_DIR)/$*/equiv.log | tail -n 1; \
	fi; \
	$(PNR_SIGNOFF) equiv --dir $(PNR_DIR)/$* --status $$status --log $(PNR_DIR)/$*/equiv.log
	@$(PNR_SIGNOFF) result --dir $(PNR_DIR)/$*

# Check the finished layout of one unit in build/pnr/<module> alone
signoff:
	@test -n "$(UNIT)" || { echo "signoff: name the module, as in UNIT=ins_cong"; exit 1; }
	$(call pnr_signoff_run,$(UNIT))
	@$(PNR_SIGNOFF) check --unit $(UNIT) --dir $(PNR_DIR)/$(UNIT)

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
