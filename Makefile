# Insular-PCIeSW build targets
SHELL       := /bin/bash
.DEFAULT_GOAL := help

include tools/tools.mk

RTL_F       := rtl/ins_switch.f
BUILD       := build
SEED        ?= 1
SMALL_PARAMS := -GNUM_PORTS=4 -GNUM_PLANES=2
UNIT_MKS    := $(sort $(wildcard dv/units/*/unit.mk))
UNITS       := $(patsubst dv/units/%/unit.mk,%,$(UNIT_MKS))
SIMS        := sim verilator
comma       := ,
space       := $(subst ,, )

.PHONY: help lint lint-verilator-full lint-verilator-small lint-slang-full lint-slang-small test coverage perf elab synth model formal mutants clean

help:
	@echo "targets: lint test coverage perf elab synth model formal mutants clean"

# Lint every shipped build with Verilator and slang; make -j runs the four at once
lint: lint-verilator-full lint-verilator-small lint-slang-full lint-slang-small

lint-verilator-full:
	@echo "lint: Verilator, full size"
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module ins_switch

lint-verilator-small:
	@echo "lint: Verilator, 4 ports and 2 planes"
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module ins_switch $(SMALL_PARAMS)

# Waivers: useless-cast, because width casts written for the parameters are the same
# type only at some sizes; case-redundant-default, because unique cases keep a
# default so that unreachable codes still assign every output
SLANG_FLAGS := -Wextra -Wno-useless-cast -Wno-case-redundant-default -Werror -q

lint-slang-full:
	@echo "lint: slang, full size"
	slang -f $(RTL_F) --top ins_switch $(SLANG_FLAGS)

lint-slang-small:
	@echo "lint: slang, 4 ports and 2 planes"
	slang -f $(RTL_F) --top ins_switch $(SLANG_FLAGS) $(SMALL_PARAMS)

# One rule per unit and simulator; UNIT_SPLIT runs each test module apart. Every run prints
# its wall time and adds it to build/test/times.txt. The Verilator runs of a unit wait for
# its model, which is built once as a job of its own, so that no run holds a make job while
# it waits for another run's build.
define sim_rule
$(1)_$(2)_OKS := $$(foreach run,$$($(1)_RUNS_$(2)),$(BUILD)/test/$(1)/$(2)/$$(run).ok)
$$($(1)_$(2)_OKS): $(BUILD)/test/$(1)/$(2)/%.ok: | $$(if $$(filter verilator,$(2)),$(BUILD)/test/$(1)/verilator/model.ok)
	@mkdir -p $$(dir $$@)
	@start=$$$$(date +%s); \
	if TEST_DIR=dv/units/$(1) SEED=$(SEED) $(COCOTB_RUN) $(2) $$($(1)_TOP) dv/units/$(1)/files.f $$* $(BUILD)/test/$(1)/$(2)/$$* $$($(1)_ARGS) $$($(1)_ARGS_$(2)) > $(BUILD)/test/$(1)/$(2)/$$*.log 2>&1; \
	then result=PASS; touch $$@; else result=FAIL; fi; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	echo "$$$$seconds $$@" >> $(BUILD)/test/times.txt; \
	echo "$$$$result $(1) on $(2): $$* ($$$$seconds s)"; \
	if [ $$$$result = FAIL ]; then tail -n 20 $(BUILD)/test/$(1)/$(2)/$$*.log; fi
UNIT_OKS += $$($(1)_$(2)_OKS)
endef

# The Verilator model of one unit's test bench
define model_rule
$(1)_MODEL := $(BUILD)/test/$(1)/verilator/model.ok
$(BUILD)/test/$(1)/verilator/model.ok:
	@mkdir -p $$(dir $$@)
	@start=$$$$(date +%s); \
	if BUILD_ONLY=1 TEST_DIR=dv/units/$(1) $(COCOTB_RUN) verilator $$($(1)_TOP) dv/units/$(1)/files.f none $(BUILD)/test/$(1)/verilator/model $$($(1)_ARGS) $$($(1)_ARGS_verilator) > $(BUILD)/test/$(1)/verilator/model.log 2>&1; \
	then result=PASS; touch $$@; else result=FAIL; fi; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	echo "$$$$seconds $$@" >> $(BUILD)/test/times.txt; \
	echo "$$$$result $(1) Verilator model built ($$$$seconds s)"; \
	if [ $$$$result = FAIL ]; then tail -n 20 $(BUILD)/test/$(1)/verilator/model.log; fi
MODEL_OKS += $(BUILD)/test/$(1)/verilator/model.ok
endef

# One test of a long module alone, as in make build/perf/top/tb.test_perf/test_read_latency_p99.ok
define perf_test_rule
$(BUILD)/perf/$(1)/$(2)/%.ok:
	@mkdir -p $$(dir $$@)
	@if COCOTB_TEST_FILTER='(^|\.)$$*$$$$' TEST_DIR=dv/units/$(1) SEED=$(SEED) $(COCOTB_RUN) sim $$($(1)_TOP) dv/units/$(1)/files.f $(2) $(BUILD)/perf/$(1)/$(2)/$$* $$($(1)_ARGS) > $(BUILD)/perf/$(1)/$(2)/$$*.log 2>&1; \
	then echo "PASS $(1) measurement: $(2).$$*"; touch $$@; else echo "FAIL $(1) measurement: $(2).$$*"; fi
	@grep -h -E "delivered|latency|line rate|TLPs a cycle|window" $(BUILD)/perf/$(1)/$(2)/$$*/sim.log | grep -v regression | tail -n 12 || true
endef

define unit_rule
UNIT_ARGS :=
UNIT_SPLIT :=
UNIT_SIMS := $(SIMS)
UNIT_LONG_TESTS :=
UNIT_ARGS_sim :=
UNIT_ARGS_verilator :=
UNIT_TESTS_sim :=
UNIT_TESTS_verilator :=
include dv/units/$(1)/unit.mk
$(1)_TOP := $$(UNIT_TOP)
$(1)_ARGS := $$(UNIT_ARGS)
$(1)_ARGS_sim := $$(UNIT_ARGS_sim)
$(1)_ARGS_verilator := $$(UNIT_ARGS_verilator)
ifeq ($$(UNIT_SPLIT),)
$(1)_RUNS := $$(subst $$(space),$$(comma),$$(strip $$(UNIT_TESTS)))
else
$(1)_RUNS := $$(UNIT_TESTS)
endif
$$(foreach sim,$(SIMS),$$(eval $(1)_RUNS_$$(sim) := $$(if $$(UNIT_TESTS_$$(sim)),$$(UNIT_TESTS_$$(sim)),$$($(1)_RUNS))))
$(1)_LONG := $$(UNIT_LONG_TESTS)
$$(foreach sim,$$(UNIT_SIMS),$$(eval $$(call sim_rule,$(1),$$(sim))))
$$(if $$(filter verilator,$$(UNIT_SIMS)),$$(eval $$(call model_rule,$(1))))
LONG_OKS += $$(foreach run,$$($(1)_LONG),$(BUILD)/perf/$(1)/$$(run).ok)
$$(foreach run,$$($(1)_LONG),$(BUILD)/perf/$(1)/$$(run).ok): $(BUILD)/perf/$(1)/%.ok:
	@mkdir -p $$(dir $$@)
	@if TEST_DIR=dv/units/$(1) SEED=$(SEED) $(COCOTB_RUN) sim $$($(1)_TOP) dv/units/$(1)/files.f $$* $(BUILD)/perf/$(1)/$$* $$($(1)_ARGS) > $(BUILD)/perf/$(1)/$$*.log 2>&1; \
	then echo "PASS $(1) measurement: $$*"; touch $$@; else echo "FAIL $(1) measurement: $$*"; fi
	@grep -h -E "delivered|latency|line rate|TLPs a cycle|window" $(BUILD)/perf/$(1)/$$*/sim.log | grep -v regression | tail -n 12 || true
$$(foreach run,$$($(1)_LONG),$$(eval $$(call perf_test_rule,$(1),$$(run))))
endef
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))

# Test modules that make test runs one test at a time, each named UNIT/SIM/MODULE (as in
# TEST_SPLIT=top/sim/tb.test_cong), so that one long module does not set the length of the
# whole run. Each test then runs in a simulator of its own from the start, which costs a
# compile and a first-test start each (about 20 s at full size), so none is split by default:
# with the long runs started first, the top level's Verilator model and its runs take longer
# than any full-size module. The tests are read from the module's file, and make stops if
# they do not match its count of cocotb.test decorators.
TEST_SPLIT ?=
module_file  = $(firstword $(wildcard dv/units/$(1)/$(2).py dv/$(subst .,/,$(2)).py))
module_tests = $(shell sed -n '/^@cocotb.test/{n;s/^async def \([A-Za-z0-9_]*\).*/\1/p}' $(1))
module_count = $(shell grep -c '^@cocotb.test' $(1))

define split_rule
$(1)_$(2)_TESTS_$(3) := $$(if $$(call module_file,$(1),$(3)),$$(call module_tests,$$(call module_file,$(1),$(3))))
$$(if $$(and $$($(1)_$(2)_TESTS_$(3)),$$(filter $$(words $$($(1)_$(2)_TESTS_$(3))),$$(call module_count,$$(call module_file,$(1),$(3))))),,$$(error TEST_SPLIT: the tests of $(1)/$(2)/$(3) could not be listed))
$(1)_$(2)_OKS := $$(filter-out $(BUILD)/test/$(1)/$(2)/$(3).ok,$$($(1)_$(2)_OKS)) $$(foreach test,$$($(1)_$(2)_TESTS_$(3)),$(BUILD)/test/$(1)/$(2)/$(3)/$$(test).ok)
$(BUILD)/test/$(1)/$(2)/$(3)/%.ok: | $$(if $$(filter verilator,$(2)),$(BUILD)/test/$(1)/verilator/model.ok)
	@mkdir -p $$(dir $$@)
	@start=$$$$(date +%s); \
	if COCOTB_TEST_FILTER='(^|\.)$$*$$$$' TEST_DIR=dv/units/$(1) SEED=$(SEED) $(COCOTB_RUN) $(2) $$($(1)_TOP) dv/units/$(1)/files.f $(3) $(BUILD)/test/$(1)/$(2)/$(3)/$$* $$($(1)_ARGS) $$($(1)_ARGS_$(2)) > $(BUILD)/test/$(1)/$(2)/$(3)/$$*.log 2>&1; \
	then result=PASS; touch $$@; else result=FAIL; fi; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	echo "$$$$seconds $$@" >> $(BUILD)/test/times.txt; \
	echo "$$$$result $(1) on $(2): $(3).$$* ($$$$seconds s)"; \
	if [ $$$$result = FAIL ]; then tail -n 20 $(BUILD)/test/$(1)/$(2)/$(3)/$$*.log; fi
endef
$(foreach entry,$(TEST_SPLIT),$(eval $(call split_rule,$(word 1,$(subst /, ,$(entry))),$(word 2,$(subst /, ,$(entry))),$(word 3,$(subst /, ,$(entry))))))

# make test starts the longest work first (the top level's Verilator model, its runs on
# both simulators, then every other Verilator model), so that the short unit tests fill the
# cores behind it instead of leaving a long run to finish alone
TEST_JOBS  ?= $(shell nproc)
TEST_FIRST_UNITS ?= top
TEST_FIRST := $(foreach u,$(TEST_FIRST_UNITS),$($(u)_MODEL) $($(u)_sim_OKS) $($(u)_verilator_OKS)) $(MODEL_OKS)
TEST_ORDER := $(TEST_FIRST) $(filter-out $(TEST_FIRST),$(UNIT_OKS))

test:
	@rm -rf $(BUILD)/test
	@mkdir -p $(BUILD)/test
	@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) $(TEST_ORDER) || true
	@echo "test: longest runs, in seconds"
	@if [ -f $(BUILD)/test/times.txt ]; then sort -rn $(BUILD)/test/times.txt | head -n 12; fi
	@python3 dv/summary.py $(UNIT_OKS)

# Every Verilator run of the tests counts lines, branches and the cover points of
# dv/tb/tb_cover.sv, so coverage merges the counts that make test left under
# build/test. COVERAGE_UNITS narrows the runs, and then only their own files count.
COVERAGE_UNITS  ?= $(UNITS)
COVERAGE_JOBS   ?= $(shell nproc)
COVERAGE_TARGET := 90
COVERAGE_BUILD  := $(BUILD)/coverage
COVERAGE_OPTS   := --coverage-line --coverage-user
COVERAGE_OKS     = $(foreach u,$(COVERAGE_UNITS),$($(u)_verilator_OKS))
COVERAGE_LISTS   = $(foreach u,$(COVERAGE_UNITS),$(if $($(u)_verilator_OKS),dv/units/$(u)/files.f))
COVERAGE_SCOPE   = $(if $(filter-out $(COVERAGE_UNITS),$(UNITS)),,$(RTL_F))
export VERILATOR_EXTRA = $(COVERAGE_OPTS)

coverage:
	@rm -rf $(COVERAGE_BUILD)
	@mkdir -p $(COVERAGE_BUILD)
	@test -n "$(COVERAGE_OKS)" || { echo "coverage: no Verilator run in $(COVERAGE_UNITS)"; exit 1; }
	@python3 dv/coverage_runs.py $(COVERAGE_OKS)
	@$(MAKE) --no-print-directory -k -j$(COVERAGE_JOBS) $(COVERAGE_OKS) || true
	@python3 dv/summary.py $(COVERAGE_OKS)
	@for ok in $(COVERAGE_OKS); do \
	  test -s $${ok%.ok}/coverage.dat || { echo "coverage: no $${ok%.ok}/coverage.dat"; exit 1; }; \
	done
	verilator_coverage --write $(COVERAGE_BUILD)/coverage.dat $(COVERAGE_OKS:.ok=/coverage.dat)
	verilator_coverage --write-info $(COVERAGE_BUILD)/coverage.info $(COVERAGE_BUILD)/coverage.dat
	@set -o pipefail; python3 dv/coverage_report.py --info $(COVERAGE_BUILD)/coverage.info \
	  --exclusions dv/coverage_exclusions.txt --target $(COVERAGE_TARGET) \
	  --compiled $(COVERAGE_LISTS) --scope $(COVERAGE_SCOPE) \
	  $(if $(filter top,$(COVERAGE_UNITS)),--points $(COVERAGE_BUILD)/coverage.dat --waivers dv/cover_waivers.txt) \
	  | tee $(COVERAGE_BUILD)/report.txt

# Long measurement runs, outside CI
perf:
	@rm -rf $(BUILD)/perf
	@$(MAKE) --no-print-directory -k -j$$(nproc) $(LONG_OKS) || true
	@python3 dv/summary.py $(LONG_OKS)

elab:
	@echo "elab: whole design, full size"
	$(ELAB_CMD) --top ins_switch -f $(RTL_F)
	@echo "elab: whole design, 4 ports and 2 planes"
	$(ELAB_CMD) --top ins_switch -f $(RTL_F) $(SMALL_PARAMS)

clean:
	rm -rf $(BUILD)

# Model checking of the ordering protocol, outside CI
model:
	bash dv/murphi/run.sh

# Bounded proofs at 4 ports and 2 planes, one make job each; work folders go to build/formal
FORMAL_JOBS := $(sort $(wildcard dv/formal/*/*.sby)) dv/units/cellbuf/cellbuf.sby
FORMAL_OKS  := $(foreach job,$(FORMAL_JOBS),$(BUILD)/formal/$(basename $(notdir $(job))).ok)

formal: $(FORMAL_OKS)

define formal_rule
$(BUILD)/formal/$(basename $(notdir $(1))).ok: $(1)
	@echo "formal: $(1)"
	@rm -rf $(CURDIR)/$(BUILD)/formal/$(basename $(notdir $(1))) $(CURDIR)/$(BUILD)/formal/$(basename $(notdir $(1)))_*
	@mkdir -p $(BUILD)/formal
	cd $(dir $(1)) && sby -f --prefix $(CURDIR)/$(BUILD)/formal/$(basename $(notdir $(1))) $(notdir $(1))
	@touch $$@
endef
$(foreach job,$(FORMAL_JOBS),$(eval $(call formal_rule,$(job))))

# Mutants of the units whose tests pass
MUTANT_UNITS ?=
MUTANT_JOBS  ?= $(shell nproc)
mutants:
	python3 dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS)
