# Included by the Makefile, whose test lists and functions it uses
#
# make coverage: line and branch coverage of rtl/ and the cover points of the testbenches,
# from Verilator, running the tests of make test with the same seed and with
# assertions on: every unit test from X and from a random start, and every
# top-level test, without the tshark check of the pcap files, which make test
# runs. Each testbench, and each set of top-level -G parameters, is built
# once. Every run writes its counts, also when it fails or is cut at
# COV_TIMEOUT seconds (dv/coverage_main.cpp), but only runs that pass are
# merged into BUILD/coverage/merged.dat. The merged counts are annotated in
# BUILD/coverage/annotated/ and summed by RTL file and cover point in
# BUILD/coverage/summary.txt. dv/coverage_waivers.txt lists the code and the
# cover points left out of the count, each with its reason.
#
# The target fails when a build fails, a run writes no counts, a run fails
# and is not in dv/known_failures.txt, lines or branches are under 90%, or a
# cover point is never hit and not waived. The C++ is compiled at -O1,
# because the builds take most of the time.
COV_DIR := $(BUILD)/coverage
COV_WAIVERS := dv/coverage_waivers.txt
COV_BUILD_OPTIONS := --cc --exe --timing --coverage-line --coverage-user \
  --x-initial unique --x-assign unique --prefix Vtb -Wno-fatal -Wno-lint -Wno-style \
  -Wno-TIMESCALEMOD -Wno-ENUMVALUE
COV_MAKE_OPTIONS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COV_ZLIB := $(abspath $(shell $(CC) -print-file-name=libz.so))
COV_RUN_OPTIONS = +verilator+seed+$(SEED) +verilator+error+limit+1000 +no_pcap_check
COV_RANDOM_OPTIONS := +verilator+rand+reset+2
COV_TIMEOUT ?= 1800

top_build = top$(subst =,_,$(subst -G,-,$(filter -G%,$(call top_args,$(1)))))
top_parameters = $(subst _,=,$(subst top-,-G,$(filter-out top,$(1))))
COV_TOP_BUILDS := $(sort $(foreach test,$(TOP_TESTS),$(call top_build,$(test))))
COV_RUNS := $(TOP_TESTS) $(foreach unit,$(UNITS),$(unit) $(unit).random)

.PHONY: coverage
coverage: $(COV_DIR)/summary.txt
	@cat $<

# The summary is written before its verdict, so a failing target still leaves it
$(COV_DIR)/summary.txt: $(foreach run,$(COV_RUNS),$(COV_DIR)/run/$(run).dat) scripts/coverage_summary.sh \
  $(COV_WAIVERS) $(KNOWN_FAILURES) FORCE
	@rm -f $@ $(COV_DIR)/merged.dat
	@passed=$$(for run in $(COV_RUNS); do \
	  grep -qx pass $(COV_DIR)/run/$$run.result 2> /dev/null && echo $(COV_DIR)/run/$$run.dat; done); \
	test -n "$$passed" || { echo "FAIL coverage, no run passed"; exit 1; }; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$passed
	@rm -rf $(COV_DIR)/annotated
	@verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	@scripts/coverage_summary.sh $(COV_DIR)/merged.dat $(COV_DIR)/run $(KNOWN_FAILURES) $(COV_WAIVERS) \
	  $(COV_RUNS) > $@.part; \
	status=$$?; mv $@.part $(COV_DIR)/summary.last; \
	if [ $$status -eq 0 ]; then cp $(COV_DIR)/summary.last $@; \
	else cat $(COV_DIR)/summary.last; exit 1; fi

# The configuration is rewritten only when it changes, because every build depends on it
$(COV_DIR)/waivers.vlt: $(COV_WAIVERS) scripts/coverage_waivers.sh FORCE
	@mkdir -p $(@D)
	@scripts/coverage_waivers.sh $< > $@.part
	@cmp -s $@.part $@ && rm $@.part || mv $@.part $@

# C files are compiled as C, as the simulator does, and linked as objects
$(COV_DIR)/c/%.o: %.c
	@mkdir -p $(@D)
	$(CC) -O2 -c -I$(<D) -Idv/model -o $@ $<

cov_objects = $(patsubst %.c,$(COV_DIR)/c/%.o,$(1))
COV_SOURCES := $(wildcard rtl/* dv/macros/* dv/bind/*)
COV_TOP_SOURCES := $(wildcard dv/model/*.c dv/model/*.h)

# Verilator's runtime objects are the same for every build with these
# options, so they are compiled once, in a build of an empty module, and
# copied into each build before it starts.
COV_RUNTIME := $(COV_DIR)/runtime

$(COV_RUNTIME)/Vtb: dv/coverage_main.cpp
	@mkdir -p $(@D)
	@printf '%s\n' 'module coverage_runtime;' '  function automatic int probe();' '    return 0;' \
	  '  endfunction' '  export "DPI-C" function probe;' '  initial #1 $$finish;' 'endmodule' \
	  > $(@D)/coverage_runtime.sv
	@{ verilator $(COV_BUILD_OPTIONS) --top-module coverage_runtime --Mdir $(@D)/obj -o $(abspath $@) \
	    $(@D)/coverage_runtime.sv $(abspath dv/coverage_main.cpp) \
	  && $(MAKE) --no-print-directory -C $(@D)/obj -f Vtb.mk $(COV_MAKE_OPTIONS); } > $(@D)/build.log 2>&1 \
	  || { grep -E '%Error|error:' $(@D)/build.log | head -n 20; echo "FAIL coverage runtime build"; exit 1; }

# Build: name, top module, file list, C files, extra options. A build is
# redone when a source, its testbench folder or the waivers change.
define cov_build
$(COV_DIR)/build/$(1)/Vtb: $(COV_DIR)/waivers.vlt dv/coverage_main.cpp $(call cov_objects,$(4)) $(COV_SOURCES) \
  $(if $(filter tb_top,$(2)),$(COV_TOP_SOURCES)) $(wildcard $(dir $(3))*) $(COV_RUNTIME)/Vtb
	@mkdir -p $$(@D)/obj
	@echo "coverage build $(1)"
	@{ verilator $(COV_BUILD_OPTIONS) $(5) --top-module $(2) --Mdir $$(@D)/obj -o $$(abspath $$@) \
	    $$< -F $(3) $$(abspath dv/coverage_main.cpp $(call cov_objects,$(4))) $(COV_ZLIB) \
	  && cp $(COV_RUNTIME)/obj/verilated*.o $$(@D)/obj/ \
	  && $(MAKE) --no-print-directory -C $$(@D)/obj -f Vtb.mk $(COV_MAKE_OPTIONS); } > $$(@D)/build.log 2>&1 \
	  || { grep -E '%Error|error:' $$(@D)/build.log | head -n 20; echo "FAIL coverage build $(1)"; exit 1; }
	@touch $$@
endef
$(foreach unit,$(UNITS),$(eval $(call cov_build,unit-$(unit),tb_$(unit),dv/unit/$(unit)/files.f,$(wildcard dv/unit/$(unit)/*.c))))
$(foreach build,$(COV_TOP_BUILDS),$(eval $(call cov_build,$(build),tb_top,dv/top/files.f,$(wildcard dv/top/*.c dv/model/*.c),$(call top_parameters,$(build)))))

# Run: name, build, options
define cov_run
$(COV_DIR)/run/$(1).dat: $(COV_DIR)/build/$(2)/Vtb
	@rm -f $$@
	@TEST_TIMEOUT=$(COV_TIMEOUT) scripts/run_test.sh $(1) $(COV_DIR)/run $$< $(COV_RUN_OPTIONS) +verilator+coverage+file+$$@.part \
	  +out_dir=$(COV_DIR)/run/$(1) $(3)
	@test -s $$@.part || { echo "FAIL coverage run $(1) wrote no counts"; exit 1; }
	@mv $$@.part $$@
endef
$(foreach unit,$(UNITS),$(eval $(call cov_run,$(unit),unit-$(unit))))
$(foreach unit,$(UNITS),$(eval $(call cov_run,$(unit).random,unit-$(unit),$(COV_RANDOM_OPTIONS))))
$(foreach test,$(TOP_TESTS),$(eval $(call cov_run,$(test),$(call top_build,$(test)),$(filter-out -G%,$(call top_args,$(test))) $(SHORT.$(test)))))
