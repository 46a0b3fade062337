# mts switch build and sign-off targets

BUILD ?= build
SEED ?= 1
TEST_TIMEOUT ?= 900
MODEL_TIMEOUT ?= 300
TOPS ?= mts_switch_bus mts_switch_payload
# Make's own default for CC is cc, which ?= would keep
ifeq ($(origin CC),default)
CC := gcc
endif

export TEST_TIMEOUT

include tools/tools.mk

.DEFAULT_GOAL := help
.PHONY: help test soak lint elab model synth pnr gatesim clean FORCE
.DELETE_ON_ERROR:

help:
	@echo "make test | test-NAME | lint | elab | formal | mutants | coverage | soak | mutants-prove | model | synth [TOP=MODULE] | pnr | gatesim | clean"
	@echo "units: $(UNITS)"
	@echo "top-level tests: $(TOP_TESTS)"

clean:
	rm -rf $(BUILD)

# Sources
PACKAGES := $(wildcard rtl/mts_pkg.sv) $(filter-out rtl/mts_pkg.sv,$(sort $(wildcard rtl/*_pkg.sv)))
RTL_MODULES := $(sort $(basename $(notdir $(filter-out $(PACKAGES),$(wildcard rtl/*.sv)))))
MACRO_MODELS := $(sort $(wildcard dv/macros/*.sv))
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))
BUILT_TOPS := $(strip $(foreach top,$(TOPS),$(if $(wildcard rtl/$(top).f),$(top))))
LIBRARY_DIRS := +incdir+rtl -y rtl $(if $(MACRO_MODELS),-y dv/macros)

# Tests
#
# Every folder dv/unit/NAME/ is a unit test: testbench tb_NAME.sv with top
# module tb_NAME and sources in files.f (read with -F). It runs twice, as NAME
# (four-state, from X) and as NAME.random (the DUT starts from a random
# two-state value). The DUT modules are the words of dv/unit/NAME/dut, or
# mts_NAME where that file is missing. The random start only counts if they
# are declared in rtl/, because the simulator ignores a module it does not find.
#
# dv/top/tests.list holds the top-level tests, one per line as NAME ARGUMENT...
# (blank lines and lines starting with # are skipped). Each runs dv/top/files.f
# with top module tb_top and passes its arguments (plusargs such as +test=runt,
# or parameters such as -GVARIANT=1) to the simulator. A test named in a
# SHORT.NAME variable gets those arguments too, which thin a long sweep; make
# soak runs these tests again without them, outside CI.
#
# The C files of a testbench (dv/unit/NAME/*.c, or dv/top/*.c and dv/model/*.c
# for the top) are compiled once into a shared library linked with zlib,
# BUILD/lib/unit/NAME.so or BUILD/lib/top.so, which every run of it loads.
#
# Every test runs from the repository root with seed SEED and assertions on,
# gets +out_dir=BUILD/test/NAME for files it writes, and passes when the
# simulator exits 0 and the log BUILD/test/NAME.log has a line starting with
# TEST PASSED. dv/known_failures.txt lists tests known to fail, one per line
# as NAME REASON. They still run and are reported, but do not fail the target.
# The test model runs the reference model's own C tests, and passes when their
# last line shows at least one pass and no failure.
UNITS := $(sort $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/))))
TOP_LIST := dv/top/tests.list
TOP_TESTS := $(if $(wildcard $(TOP_LIST)),$(shell awk 'NF && substr($$1, 1, 1) != "\043" { print $$1 }' $(TOP_LIST)))
MODEL_TESTS := $(if $(wildcard dv/model/Makefile),model)
TESTS := $(strip $(TOP_TESTS) $(foreach unit,$(UNITS),$(unit) $(unit).random) $(MODEL_TESTS))
KNOWN_FAILURES := dv/known_failures.txt
TEST_DIR := $(BUILD)/test
SOAK_DIR := $(BUILD)/soak

dut_of = $(or $(strip $(file < dv/unit/$(1)/dut)),mts_$(1))
RTL_DECLARED := $(shell sed -nE 's/^[[:space:]]*module[[:space:]]+([[:alnum:]_$$]+).*/\1/p' rtl/*.sv 2> /dev/null)
missing_dut = $(filter-out $(RTL_DECLARED),$(call dut_of,$(1)))
top_args = $(shell awk -v name=$(1) '$$1 == name { $$1 = ""; print }' $(TOP_LIST))

# The size sweeps repeat the same states for every length, so make test and
# coverage take every fourth length, and make soak runs the whole sweep.
SHORT.top_sizes := +size_stride=32
SHORT.top_payload_sizes := +size_stride=16
SHORT.top_mm_verify := +verify_short
SHORT.top_payload_mm_verify := +verify_short
SOAK_TESTS := $(filter $(patsubst SHORT.%,%,$(filter SHORT.%,$(.VARIABLES))),$(TOP_TESTS))

TOP_LIB := $(if $(wildcard dv/top/*.c dv/model/*.c),$(BUILD)/lib/top.so)
unit_lib = $(if $(wildcard dv/unit/$(1)/*.c),$(BUILD)/lib/unit/$(1).so)
UNIT_LIBS := $(foreach unit,$(UNITS),$(call unit_lib,$(unit)))

$(TOP_LIB):
	@mkdir -p $(@D)
	$(CC) -O1 -fPIC -shared -o $@ $(filter %.c,$^) -lz
$(UNIT_LIBS):
	@mkdir -p $(@D)
	$(CC) -O1 -fPIC -shared -o $@ $(filter dv/unit/%.c,$^) -lz
$(TOP_LIB): $(wildcard dv/top/*.c dv/model/*.c dv/top/*.h dv/model/*.h)
# A unit's C file may include the reference model or the pcap writer, so those count too
$(foreach unit,$(UNITS),$(eval $(call unit_lib,$(unit)): $(wildcard dv/unit/$(unit)/*.[ch] dv/model/*.[ch] dv/top/*.[ch])))

test: $(foreach test,$(TESTS),$(TEST_DIR)/$(test).result)
	@scripts/test_summary.sh $(TEST_DIR) $(KNOWN_FAILURES) $(TESTS)

soak: $(foreach test,$(SOAK_TESTS),$(SOAK_DIR)/$(test).result)
	@scripts/test_summary.sh $(SOAK_DIR) $(KNOWN_FAILURES) $(SOAK_TESTS)

define test_target
test-$(1): $(foreach test,$(2),$(TEST_DIR)/$(test).result)
	@scripts/test_summary.sh $(TEST_DIR) $(KNOWN_FAILURES) $(2)
.PHONY: test-$(1)
endef
$(foreach unit,$(UNITS),$(eval $(call test_target,$(unit),$(unit) $(unit).random)))
$(foreach unit,$(UNITS),$(eval $(call test_target,$(unit).random,$(unit).random)))
$(foreach test,$(TOP_TESTS) $(MODEL_TESTS),$(eval $(call test_target,$(test),$(test))))

# Run: result file, name, file list, C library, top module, options
define sim_test
$(1): $(4) FORCE
	@scripts/run_test.sh $(2) $$(@D) $$(call sim_run,$(3),$(4),$(5),$(SEED),+out_dir=$$(@D)/$(2) $(6))
endef
unit_test = $(call sim_test,$(TEST_DIR)/$(1).result,$(1),dv/unit/$(2)/files.f,$(call unit_lib,$(2)),tb_$(2),$(3))
top_test = $(call sim_test,$(2)/$(1).result,$(1),dv/top/files.f,$(TOP_LIB),tb_top,$$(call top_args,$(1)) $(3))
DUTLESS := $(foreach unit,$(UNITS),$(if $(call missing_dut,$(unit)),$(unit)))

$(foreach unit,$(UNITS),$(eval $(call unit_test,$(unit),$(unit))))
$(foreach unit,$(filter-out $(DUTLESS),$(UNITS)),$(eval $(call unit_test,$(unit).random,$(unit),$(call sim_random_state,$(SEED),$(call dut_of,$(unit))))))
$(foreach test,$(TOP_TESTS),$(eval $(call top_test,$(test),$(TEST_DIR),$(SHORT.$(test)))))
$(foreach test,$(SOAK_TESTS),$(eval $(call top_test,$(test),$(SOAK_DIR))))

$(DUTLESS:%=$(TEST_DIR)/%.random.result): $(TEST_DIR)/%.random.result: FORCE
	@mkdir -p $(@D)
	@echo "FAIL $*.random, DUT module not in rtl/: $(call missing_dut,$*)" | tee $(TEST_DIR)/$*.random.log
	@echo "fail (no DUT module)" > $@

$(foreach test,$(MODEL_TESTS),$(TEST_DIR)/$(test).result): FORCE
	@scripts/run_test.sh model $(TEST_DIR) bash -c 'set -o pipefail; \
	  $(MAKE) -C dv/model test BUILD=$(abspath $(TEST_DIR)/model) | tee /dev/stderr \
	  | grep -E "^[1-9][0-9]* passed, 0 failed$$" > /dev/null && echo "TEST PASSED"'

# Lint
#
# Verilator and slang, each shipped top from its file list, the packages
# together, and every RTL module alone as top with the packages read first
# and the other modules found in rtl/, so every file is linted before the
# tops exist. Any warning fails.
# Waivers stay in the source, each with its reason.
LINT_NAMES := $(strip $(addprefix top-,$(BUILT_TOPS)) $(if $(PACKAGES),packages) $(RTL_MODULES))

lint: $(foreach name,$(LINT_NAMES),$(BUILD)/lint/$(name).ok)
	@test -n "$(LINT_NAMES)" || { echo "nothing to lint"; exit 1; }
	@echo "lint clean: $(words $(LINT_NAMES)) builds"

lint_sources = $(if $(filter top-%,$(1)),-F rtl/$(1:top-%=%).f,$(PACKAGES) $(if $(filter packages,$(1)),,rtl/$(1).sv))
lint_top = $(1:top-%=%)
lint_top_option = $(if $(filter packages,$(1)),$(3),$(2) $(call lint_top,$(1)))

# A module linted alone leaves most package constants unused, so that
# warning is kept for the packages only in the lint of the tops.
lint_alone = $(if $(filter top-%,$(1)),,$(BUILD)/lint/alone.vlt)

$(BUILD)/lint/alone.vlt: Makefile
	@mkdir -p $(@D)
	@printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"\n' > $@

$(BUILD)/lint/%.ok: $(BUILD)/lint/alone.vlt FORCE
	@rm -f $@
	@if verilator --lint-only -Wall $(call lint_top_option,$*,--top-module) $(call lint_alone,$*) $(call lint_sources,$*) $(LIBRARY_DIRS) +libext+.sv > $(@D)/$*.log 2>&1 \
	  && slang -Werror $(call lint_top_option,$*,--top,--lint-only) $(call lint_sources,$*) $(LIBRARY_DIRS) >> $(@D)/$*.log 2>&1; then \
	  touch $@; \
	else \
	  head -n 40 $(@D)/$*.log; echo "FAIL lint $*"; exit 1; \
	fi

# Elaboration
#
# Synthesis reads each shipped top, and each RTL module alone until the tops
# exist, and refuses latches, combinational loops, undriven and multiply
# driven nets. Only a run record that says pass counts.
ELAB_NAMES := $(strip $(if $(BUILT_TOPS),$(addprefix top-,$(BUILT_TOPS)),$(RTL_MODULES)))

elab: $(foreach name,$(ELAB_NAMES),$(BUILD)/elab/$(name).ok)
	@test -n "$(ELAB_NAMES)" || { echo "nothing to elaborate"; exit 1; }
	@echo "elab clean: $(words $(ELAB_NAMES)) builds"

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/$*.json
	@$(call elab_run,$(@D)/$*.json,$(call lint_top,$*),$(call lint_sources,$*) $(LIBRARY_DIRS) +libext+.sv,$(MACRO_NAMES)) > $(@D)/$*.log 2>&1; \
	status=$$?; \
	if $(call record_passed,$(@D)/$*.json,$$status) 2> /dev/null; then \
	  touch $@; \
	else \
	  head -n 40 $(@D)/$*.log; echo "FAIL elab $* (exit $$status)"; exit 1; \
	fi

# Protocol models
#
# Each formal/murphi/NAME.m is compiled to a checker that must finish
# within MODEL_TIMEOUT seconds with no error and no deadlock.
MODELS := $(sort $(basename $(notdir $(wildcard formal/murphi/*.m))))

model: $(foreach model,$(MODELS),$(BUILD)/model/$(model).ok)
	@test -n "$(MODELS)" || { echo "no models in formal/murphi"; exit 1; }
	@echo "models checked: $(MODELS)"

$(BUILD)/model/%.ok: formal/murphi/%.m FORCE
	@mkdir -p $(@D)
	@rm -f $@
	rumur --output $(@D)/$*.c $<
	$(CC) -std=c11 -O2 -mcx16 -o $(@D)/$* $(@D)/$*.c -lpthread
	@if timeout $(MODEL_TIMEOUT) $(@D)/$* > $(@D)/$*.log 2>&1; then \
	  tail -n 4 $(@D)/$*.log; touch $@; \
	else \
	  status=$$?; tail -n 40 $(@D)/$*.log; \
	  echo "FAIL model $* ($$( [ $$status -eq 124 ] && echo time-out || echo exit $$status))"; exit 1; \
	fi

# Formal proofs
#
# Each formal/NAME/NAME.sby is a SymbiYosys proof, run from a copy of rtl/,
# formal/ and dv/macros/ under BUILD/formal/tree with its tasks in parallel.
# It passes only when every task ends in PASS. A failed or undecided proof,
# or one cut at FORMAL_TIMEOUT seconds, fails the target. Logs go to
# BUILD/formal/NAME.log and the proof folders to BUILD/formal/NAME or
# BUILD/formal/NAME_TASK.
FORMAL_PROOFS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard formal/*/*.sby)))))
FORMAL_DIR = $(BUILD)/formal
FORMAL_TIMEOUT ?= 3000

.PHONY: formal
formal: $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_DIR)/$(proof).ok)
	@test -n "$(FORMAL_PROOFS)" || { echo "no proofs in formal"; exit 1; }
	@echo "proved: $(FORMAL_PROOFS)"

$(foreach proof,$(FORMAL_PROOFS),formal-$(proof)): formal-%: $(FORMAL_DIR)/%.ok

$(FORMAL_DIR)/tree.ok: FORCE
	@rm -rf $(FORMAL_DIR)/tree $@
	@mkdir -p $(FORMAL_DIR)/tree/dv
	@cp -r rtl formal $(FORMAL_DIR)/tree/
	@cp -r dv/macros $(FORMAL_DIR)/tree/dv/
	@touch $@

$(FORMAL_DIR)/%.ok: $(FORMAL_DIR)/tree.ok FORCE
	@rm -rf $@ $(FORMAL_DIR)/$*_*
	@start=$$(date +%s); \
	cd $(FORMAL_DIR)/tree/formal/$* && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	  sby -f --prefix $(abspath $(FORMAL_DIR))/$* $*.sby > $(abspath $(FORMAL_DIR))/$*.log 2>&1; \
	status=$$?; cd $(CURDIR); \
	grep -h ' DONE (' $(FORMAL_DIR)/$*.log; \
	if [ $$status -eq 0 ]; then \
	  echo "PASS formal $* ($$(( $$(date +%s) - start )) s)"; touch $@; \
	else \
	  tail -n 20 $(FORMAL_DIR)/$*.log; \
	  echo "FAIL formal $* ($$( [ $$status -eq 124 ] && echo time-out || echo exit $$status))"; exit 1; \
	fi

# Synthesis
#
# make synth synthesizes both shipped tops (from rtl/TOP.f), one after the
# other, and make synth TOP=MODULE one top or one RTL module, at the slow
# corner with the constraints in syn/. Results go to BUILD/synth/TOP/
# (netlist, cells, paths, summary.txt). A run fails on negative setup slack.
# Modules marked keep_hierarchy are the TMR copies: they stay apart, and the
# run fails if any group of copies is not three of equal size.
SDC := syn/mts_core.sdc
TMR_MODULES := $(sort $(basename $(notdir $(shell grep -l 'keep_hierarchy' rtl/*.sv 2> /dev/null))))
SYNTH_MACROS = $(sort $(shell grep -ohE '\bfake(ram7?|regfile)_[0-9]+x[0-9]+\b' rtl/*.sv 2> /dev/null))
synth_sources = $(if $(wildcard rtl/$(1).f),-F rtl/$(1).f,$(PACKAGES) rtl/$(1).sv) +incdir+rtl -y rtl +libext+.sv
SYNTH_DIR = $(BUILD)/synth/$(TOP)

ifeq ($(TOP),)
synth:
	@status=0; for top in $(TOPS); do \
	  $(MAKE) --no-print-directory synth TOP=$$top || status=1; \
	done; exit $$status
else
synth:
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@$(call synth_run,$(SYNTH_DIR),$(TOP),$(call synth_sources,$(TOP)),$(SYNTH_MACROS),$(SDC)) > $(SYNTH_DIR)/synth.log 2>&1; \
	status=$$?; \
	if ! $(call record_passed,$(SYNTH_DIR)/run.json,$$status) 2> /dev/null; then \
	  tail -n 30 $(SYNTH_DIR)/synth.log; echo "FAIL synth $(TOP) (exit $$status)"; exit 1; \
	fi
	@cat $(SYNTH_DIR)/summary.txt
	@awk '/^worst setup slack/ { found = 1; if ($$NF + 0 < 0) missed = 1 } END { exit !(found && !missed) }' \
	  $(SYNTH_DIR)/summary.txt || { echo "FAIL synth $(TOP), negative or missing setup slack"; exit 1; }
	@scripts/tmr_copies.py $(SYNTH_DIR)/$(TOP).v $(TOP) $(if $(filter $(TOP),$(TOPS)),required,optional) $(TMR_MODULES) \
	  > $(SYNTH_DIR)/tmr_copies.txt; \
	status=$$?; cat $(SYNTH_DIR)/tmr_copies.txt; exit $$status
	@touch $(SYNTH_DIR)/passed
endif

# Layout
#
# make pnr takes each unit of PNR_UNITS, synthesized alone with the core
# constraints, through the stock OpenROAD flow with pnr/config.mk, times the
# extracted layout at the slow and fast corners (pnr/report.tcl) and proves
# the routed netlist equal to its RTL. A unit passes with every net routed,
# no router DRC violation, no negative setup or hold slack at either corner
# and a proved equivalence. Every unit runs even when another misses, and
# the table of all of them goes to BUILD/pnr/summary.txt.
#
# A plain unit name runs at the unit's default parameters, which are the
# bus variant's. A name ending in .payload runs the unit at the payload
# variant's parameters from pnr/units.mk, for the units whose parameters
# differ between the variants. A unit named there with equivalence parts is
# proved one part at a time, each with its listed inputs held, and passes
# when every part passes. A unit can also be proved with the RTL's unknown
# values open to any netlist value (PNR_EQUIV_UNKNOWNS).
#
# make pnr also runs the routed cell manager in its unit testbench and the
# synthesized netlist of each full top in its smoke test, from unknown
# register values with the ASAP7 cell models, and checks that every control
# output is known from the first edge after each reset (see below). The full
# tops' netlists are those of make synth, which runs first where one is
# missing. make gatesim runs these too, and the upset cases of the routed
# gate control and the upset sweeps of the routed gate control and PTP clock.
include pnr/units.mk

PNR_BUS_UNITS := mts_buffer mts_cell_mgr mts_queue_mgr mts_egress mts_ptp_clock mts_frer \
  mts_lookup mts_gate_ctrl mts_ingress_port mts_csr mts_admission mts_port mts_gcl_store mts_gate_divider
PNR_UNITS ?= $(PNR_BUS_UNITS) $(PNR_PAYLOAD_UNITS)
PNR_TMR_UNITS := mts_gate_ctrl mts_ptp_clock mts_gcl_store mts_queue_mgr mts_egress mts_cell_mgr
PNR_DIR = $(BUILD)/pnr
GATE_DIR = $(BUILD)/gatesim
GATE_UNIT := mts_cell_mgr
pnr_module = $(basename $(1))
pnr_variant = $(or $(patsubst .%,%,$(suffix $(1))),bus)
pnr_parameters = $(foreach parameter,$(PNR_PARAMETERS.$(1)),-G $(parameter))
pnr_netlist = $(PNR_DIR)/$(1)/synth/$(call pnr_module,$(1)).v
pnr_sources = $(PACKAGES:rtl/%=$(PNR_DIR)/$(1)/rtl/%) $(PNR_DIR)/$(1)/rtl/$(call pnr_module,$(1)).sv \
  +incdir+$(PNR_DIR)/$(1)/rtl -y $(PNR_DIR)/$(1)/rtl +libext+.sv $(call pnr_parameters,$(1))
pnr_reports = $(PNR_DIR)/$(1)/flow/reports/asap7/$(call pnr_module,$(1))/base
pnr_results = $(PNR_DIR)/$(1)/flow/results/asap7/$(call pnr_module,$(1))/base
pnr_equiv_parts = $(or $(PNR_EQUIV_PARTS.$(call pnr_module,$(1))),whole)
pnr_macros = $(sort $(shell grep -ohE '\bfake(ram7?|regfile)_[0-9]+x[0-9]+\b' $(call pnr_netlist,$(1)) 2> /dev/null))

PNR_TMR_RUNS = $(filter $(addsuffix %,$(PNR_TMR_UNITS)),$(PNR_UNITS))
PNR_GATE_RESULTS = $(PNR_DIR)/gatesim.result $(foreach top,$(TOPS),$(GATE_DIR)/$(top).result)
PNR_STEPS = $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/equiv.txt) \
  $(foreach unit,$(PNR_TMR_RUNS),$(PNR_DIR)/$(unit)/tmr.txt) $(PNR_GATE_RESULTS)

# The steps run under make -k, so that a miss stops no other unit, and the
# table then judges them all, a step that left no figures included.
pnr:
	@$(MAKE) --no-print-directory -k $(PNR_STEPS) || echo "a layout step failed, see the table"
	@scripts/pnr_summary.py $(PNR_DIR) $(PNR_UNITS) --tmr $(PNR_TMR_RUNS) --gate $(PNR_GATE_RESULTS)

# The TMR copies of the units that hold them (PNR_TMR_UNITS) are counted again
# in the routed netlist, where the flow could have merged what synthesis kept
# apart. A miss leaves its verdict for the table and fails the target.
$(PNR_DIR)/%/tmr.txt: $(PNR_DIR)/%/layout.txt
	@scripts/tmr_copies.py $(call pnr_netlist,$*) $(call pnr_module,$*) required $(TMR_MODULES) \
	  --routed $(call pnr_results,$*)/6_final.v > $@.part 2>&1; \
	status=$$?; cat $@.part; verdict=pass; \
	[ $$status -eq 0 ] && grep -q '^routed ' $@.part || { verdict=fail; echo "FAIL routed TMR copies of $*"; }; \
	echo "tmr $$verdict" >> $@.part; mv $@.part $@; [ $$verdict = pass ]

# The figures of each step stay for the table
.PRECIOUS: $(PNR_DIR)/%/layout.txt $(PNR_DIR)/%/equiv.txt $(PNR_DIR)/%/tmr.txt

# Synthesis and the equivalence reference read one copy of rtl/, so an
# edit made while the layout runs cannot set them apart.
$(PNR_DIR)/%/layout.txt: FORCE
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/synth
	@cp -r rtl $(PNR_DIR)/$*/rtl
	@echo "layout $*"
	@start=$$(date +%s); \
	if { SYNTH_STAGES=$(abspath $(PNR_DIR)/$*/stages) \
	    $(call synth_run,$(PNR_DIR)/$*/synth,$(call pnr_module,$*),$(call pnr_sources,$*),$(SYNTH_MACROS),$(SDC)) > $(PNR_DIR)/$*/synth.log 2>&1; \
	    $(call record_passed,$(PNR_DIR)/$*/synth/run.json,$$?) 2> /dev/null; } \
	  && $(call pnr_flow,$(PNR_DIR)/$*/flow,$(call pnr_module,$*),$(call pnr_netlist,$*),finish PNR_VARIANT=$(call pnr_variant,$*)) > $(PNR_DIR)/$*/flow.log 2>&1 \
	  && $(call pnr_flow,$(PNR_DIR)/$*/flow,$(call pnr_module,$*),$(call pnr_netlist,$*),run RUN_SCRIPT=$(abspath pnr/report.tcl) \
	    RUN_LOG_NAME_STEM=signoff) > $(PNR_DIR)/$*/report.log 2>&1; then \
	  cp $(call pnr_reports,$*)/signoff.txt $@.part; \
	else \
	  echo "FAIL layout $*, see $(PNR_DIR)/$*/*.log"; \
	  : > $@.part; \
	fi; \
	echo "layout_seconds $$(( $$(date +%s) - start ))" >> $@.part; \
	mv $@.part $@

$(PNR_DIR)/%/equiv.txt: $(PNR_DIR)/%/layout.txt
	@start=$$(date +%s); result=pass; \
	for part in $(call pnr_equiv_parts,$*); do \
	  name=$${part%%:*}; \
	  if ! { test -f $(call pnr_results,$*)/6_final.v \
	    && EQUIV_CONSTANTS="$$(echo $$part | cut -s -d: -f2 | tr , ' ')" \
	      EQUIV_UNKNOWNS=$(or $(PNR_EQUIV_UNKNOWNS.$(call pnr_module,$*)),exact) \
	      $(call equiv_run,$(PNR_DIR)/$*/equiv-$$name,$(call pnr_module,$*),$(call pnr_results,$*)/6_final.v,$(PNR_DIR)/$*/stages,$(call EQUIV_LIBS,$(call pnr_macros,$*)),$(call pnr_sources,$*)) \
	      > $(PNR_DIR)/$*/equiv-$$name.log 2>&1; }; then \
	    result=fail; echo "FAIL equivalence $* ($$name), see $(PNR_DIR)/$*/equiv-$$name.log"; \
	  fi; \
	done; \
	printf 'equivalence %s\nequivalence_seconds %s\n' $$result $$(( $$(date +%s) - start )) > $@

gatesim: $(PNR_DIR)/gatesim.result $(PNR_DIR)/gatesim_upset.result \
  $(foreach unit,$(UPSET_SWEEPS),$(call sweep_dir,$(unit))/sweep.result) $(foreach top,$(TOPS),$(GATE_DIR)/$(top).result)
	@for result in $^; do \
	  grep -qx pass $$result || { echo "FAIL gatesim $$result: $$(cat $$result)"; failed=1; }; \
	done; test -z "$$failed"

$(PNR_DIR)/gatesim.result: $(PNR_DIR)/$(GATE_UNIT)/layout.txt
	@rm -f $@
	@sed -E 's/^module $(GATE_UNIT)([ (])/module $(GATE_UNIT)_netlist\1/' $(call pnr_results,$(GATE_UNIT))/6_final.v \
	  > $(PNR_DIR)/gatesim_netlist.v 2> /dev/null \
	  || { echo "fail (no routed netlist)" > $@; echo "FAIL gatesim, no routed netlist of $(GATE_UNIT)"; }
	@test -f $@ || scripts/run_test.sh gatesim $(PNR_DIR) $(call gate_sim_run,dv/gate/files.f,$(PNR_DIR)/gatesim_netlist.v,tb_$(GATE_UNIT:mts_%=%),$(SEED),+out_dir=$(PNR_DIR)/gatesim)
	@if grep -qx pass $@ && ! grep -qE '^gate check: control outputs known for [1-9]' $(PNR_DIR)/gatesim.log; then \
	  echo "fail (no reset check)" > $@; echo "FAIL gatesim, control outputs not checked"; \
	fi

# The routed gate control runs the engine upset cases of its unit test, with
# every port's gate control a copy of the netlist. An upset forces every flop
# of one state bit of one engine copy, clones included, which
# scripts/upset_flops.py finds by name in the netlist. Only UPSET_SITES bits of
# each copy are kept, spread over the state, because every forced net slows
# the simulator down (32 took 44 s, all 1,181 had not finished after 15
# minutes). The run fails when the netlist has no such flops, when no upset was
# applied, or when an instance did not report its checks.
UPSET_UNIT := mts_gate_ctrl
UPSET_DIR = $(PNR_DIR)/gatesim_upset
UPSET_SITES ?= 32
UPSET_TIMEOUT ?= 1800

$(PNR_DIR)/gatesim_upset.result: $(PNR_DIR)/$(UPSET_UNIT)/layout.txt
	@rm -rf $@ $(UPSET_DIR)
	@mkdir -p $(UPSET_DIR)
	@sed -E 's/^module $(UPSET_UNIT)([ (])/module $(UPSET_UNIT)_netlist\1/' $(call pnr_results,$(UPSET_UNIT))/6_final.v \
	  > $(UPSET_DIR)/netlist.v 2> /dev/null \
	  && scripts/upset_flops.py $(UPSET_DIR)/netlist.v 'gen_copy[%d].u_engine' state 3 $(UPSET_SITES) \
	    > $(UPSET_DIR)/$(UPSET_UNIT)_upsets.svh 2> $(UPSET_DIR)/flops.txt \
	  || { echo "fail (no routed netlist or no state flops)" > $@; \
	    echo "FAIL gatesim upsets, no state flops in the routed netlist of $(UPSET_UNIT)"; cat $(UPSET_DIR)/flops.txt; }
	@test -f $@ || TEST_TIMEOUT=$(UPSET_TIMEOUT) scripts/run_test.sh gatesim_upset $(PNR_DIR) \
	  $(call gate_sim_run,dv/gate/gate_ctrl.f,$(UPSET_DIR)/netlist.v,tb_gate_ctrl,$(SEED),+upsets_only +incdir+$(UPSET_DIR) +out_dir=$(UPSET_DIR))
	@if grep -qx pass $@ && ! awk '/^gate check: .*control outputs known for/ { \
	    lines++; for (i = 1; i < NF; i++) { if ($$i == "for" && $$(i + 1) == 0) quiet++; if ($$(i + 1) == "state") upsets += $$i } } \
	    END { exit !(lines > 0 && !quiet && upsets > 0) }' $(PNR_DIR)/gatesim_upset.log; then \
	  echo "fail (no upset or no reset check)" > $@; echo "FAIL gatesim upsets, no upset applied or control outputs not checked"; \
	fi

# Upset sweeps
#
# A sweep flips every state bit of the swept TMR copies once, in the unit's
# own upset cases on its routed netlist, with the checks of the RTL run. The
# bits are dealt round-robin to UPSET_SLICES runs, so that no run forces more
# nets than the simulator handles quickly, and the runs go one after another.
# The sweep passes when every run passes and the bits that the runs report
# flipped are all the bits of the swept copies in the netlist. One run alone is
# make gatesim-slice UPSET_SWEEP=UNIT UPSET_SLICE=K. The gate control sweeps
# the state of engine copy 0, and the PTP clock every count copy of both clocks.
UPSET_SWEEPS := mts_gate_ctrl mts_ptp_clock
UPSET_SWEEP ?= mts_gate_ctrl
UPSET_SLICE ?= 0
UPSET_SLICES.mts_gate_ctrl ?= 12
UPSET_SLICES.mts_ptp_clock ?= 6
sweep_dir = $(PNR_DIR)/upsets_$(1:mts_%=%)
sweep_slices = $(shell seq 0 $$(( $(UPSET_SLICES.$(1)) - 1 )))

# unit, file list, testbench, copy scope, register, copies, swept copies, plusargs
define upset_sweep
$(call sweep_dir,$(1))/netlist.v: $(PNR_DIR)/$(1)/layout.txt
	@rm -rf $$(@D)
	@mkdir -p $$(@D)
	@sed -E 's/^module $(1)([ (])/module $(1)_netlist\1/' $$(call pnr_results,$(1))/6_final.v > $$@ 2> /dev/null || : > $$@

$(call sweep_dir,$(1))/slice%.result: $(call sweep_dir,$(1))/netlist.v
	@rm -rf $$@ $$(@D)/slice$$*
	@mkdir -p $$(@D)/slice$$*
	@scripts/upset_flops.py $$< '$(4)' $(5) $(6) --sweep $(7) --slice $$*/$(UPSET_SLICES.$(1)) --bits $$(@D)/bits.txt \
	    > $$(@D)/slice$$*/$(1)_upsets.svh 2> $$(@D)/slice$$*/flops.txt \
	  || { echo "fail (no routed netlist or no state flops)" > $$@; \
	    echo "FAIL gatesim upsets, no state flops in the routed netlist of $(1)"; cat $$(@D)/slice$$*/flops.txt; }
	@test -f $$@ || TEST_TIMEOUT=$(UPSET_TIMEOUT) scripts/run_test.sh slice$$* $$(@D) \
	  $$(call gate_sim_run,$(2),$$<,$(3),$(SEED),$(8) +incdir+$$(@D)/slice$$* +out_dir=$$(@D)/slice$$*)
	@if grep -qx pass $$@ && ! grep -q '^gate upset: ' $$(@D)/slice$$*.log; then \
	  echo "fail (no upset applied)" > $$@; echo "FAIL gatesim upsets of $(1), no upset applied"; \
	fi

$(call sweep_dir,$(1))/sweep.result: $(foreach slice,$(call sweep_slices,$(1)),$(call sweep_dir,$(1))/slice$(slice).result)
	@failed=; for result in $$^; do grep -qx pass $$$$result || failed="$$$$failed $$$$(basename $$$$result .result)"; done; \
	grep -h '^gate upset: ' $$(^:.result=.log) 2> /dev/null | awk '{ print $$$$4, $$$$6 }' | sort -u > $$(@D)/covered.txt; \
	sort -u $$(@D)/bits.txt > $$(@D)/swept.txt 2> /dev/null; \
	bits=$$$$(wc -l < $$(@D)/swept.txt); \
	covered=$$$$(comm -12 $$(@D)/swept.txt $$(@D)/covered.txt | wc -l); \
	seconds=$$$$(( $$$$(date +%s) - $$$$(stat -c %Y $$(@D)/netlist.v) )); \
	summary="$$$$covered of $$$$bits bits in $(UPSET_SLICES.$(1)) runs, $$$$seconds s"; \
	if [ -z "$$$$failed" ] && [ $$$$bits -gt 0 ] && [ $$$$covered -eq $$$$bits ]; then \
	  printf 'pass\n%s\n' "$$$$summary" > $$@; echo "PASS upset sweep of $(1), $$$$summary"; \
	else \
	  echo "fail ($$$$summary, failed runs:$$$${failed:- none})" > $$@; echo "FAIL upset sweep of $(1), $$$$(cat $$@)"; \
	fi
endef

$(eval $(call upset_sweep,mts_gate_ctrl,dv/gate/gate_ctrl.f,tb_gate_ctrl,gen_copy[%d].u_engine,state,3,0,+upsets_only +upset_sweep))
$(eval $(call upset_sweep,mts_ptp_clock,dv/gate/ptp_clock.f,tb_ptp_clock,gen_clock[%d].gen_copy[%d].u_copy,state,6,0-5,+upsets_only))

gatesim-slice: $(call sweep_dir,$(UPSET_SWEEP))/slice$(UPSET_SLICE).result
	@grep -qx pass $<

.PHONY: gatesim-slice

# The synthesized netlist of each full top runs the top's smoke test from
# unknown register values, with the checks of the RTL run and the control
# outputs checked known after every reset. make synth TOP=MODULE runs first
# when the top has no netlist that passed synthesis, or rtl/ has changed since.
gate_top_test = $(if $(filter mts_switch_payload,$(1)),top_payload_smoke,top_smoke)

$(foreach top,$(TOPS),$(GATE_DIR)/$(top).result): $(GATE_DIR)/%.result: $(TOP_LIB) FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if [ ! -f $(BUILD)/synth/$*/passed ] || [ -n "$$(find rtl -newer $(BUILD)/synth/$*/passed -print -quit)" ]; then \
	  $(MAKE) --no-print-directory synth TOP=$* > $(@D)/$*.synth.log 2>&1 \
	  || { echo "fail (synthesis)" > $@; echo "FAIL gatesim $*, synthesis failed, see $(@D)/$*.synth.log"; }; \
	fi
	@test -f $@ || scripts/run_test.sh $* $(@D) $(call gate_sim_run,dv/gate/top.f,$(BUILD)/synth/$*/$*.v,tb_top,$(SEED),+out_dir=$(@D)/$* $(call top_args,$(call gate_top_test,$*)),$(TOP_LIB))
	@if grep -qx pass $@ && ! grep -qE '^control outputs known for [1-9]' $(@D)/$*.log; then \
	  echo "fail (no reset check)" > $@; echo "FAIL gatesim $*, control outputs not checked"; \
	fi

FORCE:

# Mutants
#
# dv/mutants.tsv lists deliberate one-line RTL faults, each with the unit test
# that must catch it. make mutants applies each one to its own copy of the
# tree under BUILD/mutants and runs that test there. sim-build-NAME only
# compiles the testbench of unit NAME, so that a mutant that does not build
# is never counted as caught.
.PHONY: mutants mutants-prove
mutants:
	scripts/mutants.py --build $(BUILD)/mutants run

# The rows marked equivalent were proved with eqy on their own. make
# mutants-prove proves them again on the present RTL, outside CI, each with the
# settings of dv/mutants/ID.eqy where a row needs more than the defaults.
mutants-prove:
	scripts/mutants.py --build $(BUILD)/mutants prove -j $(or $(PROVE_JOBS),3)

$(foreach unit,$(UNITS),sim-build-$(unit)): sim-build-%: FORCE
	@$(call sim_build,dv/unit/$*/files.f,tb_$*)

# Coverage, outside CI: line, branch and cover point coverage from Verilator
include dv/coverage.mk
