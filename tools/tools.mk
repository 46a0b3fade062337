# Simulator, synthesis and elaboration commands for the Makefile

ZLIB_LIB := $(basename $(abspath $(shell $(CC) -print-file-name=libz.so)))

# Options of every simulator run. One build thread per run, because make already runs a test
# per core, and the default build threads cost more CPU time for the same run (35.8 s against
# 25.5 s on top_runt).
SIM_OPTIONS ?= --build-threads 1

# The C code of a run: C sources, which the simulator compiles for each run and links with zlib,
# or shared libraries (.so) built beforehand, which it loads as they are.
sim_c_code = $(filter %.c,$(1)) $(if $(filter %.c,$(1)),-sv_lib $(ZLIB_LIB)) \
  $(foreach library,$(filter %.so,$(1)),-sv_lib $(basename $(abspath $(library))))

# Simulation run: file list, C code (see sim_c_code), top module, seed, extra options.
sim_run = poppy sim $(SIM_OPTIONS) -F $(1) $(call sim_c_code,$(2)) --top $(3) --seed $(4) $(5)

# Random start state of every instance of the named modules, all else four-state
sim_random_state = --two-state=random:$(1) $(foreach module,$(2),--two-state-module $(module))

# Elaboration check of one top: record file, top, sources, macro modules.
# Refuses latches, loops, undriven and multiply driven nets. Macros stay
# black boxes, so their simulation models are not judged as design.
elab_run = gatesyn --run-record $(1) lint --top $(2) --rules chip --no-latches $(foreach macro,$(4),--blackbox $(macro)) $(3)

# A run counts only when its record exists, ends in pass and carries the
# exit code that we saw, so a crash or a cut record is a failure.
record_passed = python3 -c 'import json, sys; r = json.load(open(sys.argv[1])); sys.exit(0 if r.get("end") == "pass" and r.get("exit_code") == 0 == int(sys.argv[2]) else 1)' $(1) $(2)

# Synthesis at the ASAP7 slow corner: output folder, top, sources, macro names.
# Standard cells come first and the macro Liberty files last, because the
# first file read sets the time unit.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS ?= $(shell nproc)

synth_run = SYNTH_TOP='$(2)' SYNTH_SOURCES='$(3)' \
  SYNTH_LIBS='$(SYNTH_CELL_LIBS) $(foreach macro,$(4),$(ASAP7_LIB_DIR)/$(macro).lib)' \
  SYNTH_SDC='$(5)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_OUT='$(1)' \
  TMPDIR=/tmp gatesyn --run-record $(1)/run.json tools/synth.tcl

# Compile check of one testbench without a run: file list, top module
sim_build = poppy sim -F $(1) --top $(2) --lint-only

# Layout of one unit by the stock OpenROAD flow, with laypnr as OpenROAD:
# work folder, unit, synthesized netlist, flow targets and variables.
# The flow's own Makefile runs one job at a time even under make -j,
# because its stage rules race with each other.
PNR_CORES ?= $(shell nproc)
pnr_flow = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/config.mk) \
  WORK_HOME=$(abspath $(1)) PNR_UNIT=$(2) PNR_NETLIST=$(abspath $(3)) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_CORES) $(4)

# Equivalence of a routed netlist to its RTL: work folder, top, netlist,
# synthesis stages, Liberty files (cells and macros), sources.
# The checker gets as many threads as the layout.
equiv_run = EQUIV_THREADS=$(PNR_CORES) tools/equiv.sh $(1) $(2) $(3) $(4) '$(5)' $(6)
EQUIV_LIBS = $(SYNTH_CELL_LIBS) $(foreach macro,$(1),$(ASAP7_LIB_DIR)/$(macro).lib)

# Gate-level run from X: file list, netlist, top, seed, extra options, C code (see sim_c_code).
# The cell models' specify blocks are left out, so the run is zero delay.
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# The top testbench waits on clock edges with iff, which keeps a netlist run of a full top on the
# simulator's slower forms: over 900 s for the smoke test against about 2 minutes without them
# (POPPY_OFF=late-iff-bar), with the same checks passing.
gate_sim_run = env POPPY_OFF=late-iff-bar poppy sim $(SIM_OPTIONS) -F $(1) $(2) $(addprefix -v ,$(ASAP7_CELL_MODELS)) -nospecify $(call sim_c_code,$(6)) \
  --top $(3) --seed $(4) $(5)
