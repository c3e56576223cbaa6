# ============================================================================
# Makefile : lint, elaboration, tests and synthesis of Sirsa-DEMOD
# ============================================================================

SHELL     := /bin/bash
VERILATOR ?= verilator
YOSYS     ?= yosys
SLANG     ?= slang
BUILD     ?= build
TOP       := sir_demod
RTL_F     := rtl/sir_demod.f
UNITS     := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))

SIM_FLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique +incdir+rtl/common
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

RTL_FILES := $(abspath $(filter %.v,$(shell cat rtl/common/files.f \
               $(filter-out rtl/common/files.f,$(wildcard rtl/*/files.f)))) rtl/sir_demod.v)
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
STA_LIBS  := $(wildcard $(ASAP7_LIB)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) \
             $(foreach m,32x46 64x64 128x64,$(ASAP7_LIB)/fakeregfile_$(m).lib)

export TMPDIR := /tmp

.PHONY: all lint elab test unit unit-build synth mutants clean \
        $(addprefix unit-,$(UNITS)) $(addprefix unit-build-,$(UNITS)) \
        $(addprefix unit-run-,$(UNITS))

all: lint elab test

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f $(RTL_F) --top-module $(TOP)
	$(SLANG) -q -f $(RTL_F) --top $(TOP)

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
# opt_clean can overflow an 8 MB stack on this design, so yosys gets the hard limit
elab:
	mkdir -p $(BUILD)
	ulimit -s $$(ulimit -H -s) && $(YOSYS) -q -l $(BUILD)/elab.log syn/elab.ys

# ----------------------------------------------------------------------------
# Unit tests
# ----------------------------------------------------------------------------
unit: $(addprefix unit-,$(UNITS))

unit-build: $(addprefix unit-build-,$(UNITS))

# UNIT_OPT sets the C++ optimization of the unit testbenches, and
# UNIT_OPT_<name> that of one of them. Most of them build for minutes and run
# for seconds, so they build unoptimized. The frame-sync testbench runs for
# minutes and builds at -O1.
UNIT_OPT           ?= -O0
UNIT_OPT_frame_sync ?= -O1
unit_opt = $(if $(UNIT_OPT_$*),$(UNIT_OPT_$*),$(UNIT_OPT))

# UNIT_COV instruments the unit testbenches for line and branch coverage, so
# that the unit runs of make test also feed make coverage.
UNIT_COV ?= 1

# UNIT_VFLAGS holds Verilator options of every unit build. A planted fault
# builds a copy of its unit with the same options and reuses the unit's own
# objects from ccache, where it is installed. The DFG pass renumbers its
# temporaries and the grouping of the C++ files regroups them after a
# one-line change, so both are off to keep the other files unchanged.
UNIT_VFLAGS ?= --output-groups 0 -fno-dfg
UNIT_CCACHE := $(if $(shell command -v ccache),ccache)
CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR    ?= $(CURDIR)
CCACHE_NOHASHDIR  ?= 1
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_DIR CCACHE_BASEDIR CCACHE_NOHASHDIR CCACHE_SLOPPINESS

# UNIT_PCH_FROM is the tree's build folder of the unit, for the build of a
# fault copy. GCC writes a different precompiled header on every build, and
# ccache keys each object on it, so a copy whose generated headers equal the
# tree's takes the tree's precompiled headers before it compiles.
UNIT_PCH_FROM ?=
unit_dir   = $(BUILD)/unit-$*
unit_make  = $(if $(unit_opt),OPT_FAST=$(unit_opt) OPT_SLOW=$(unit_opt) OPT_GLOBAL=$(unit_opt)) \
             $(if $(UNIT_CCACHE),OBJCACHE=$(UNIT_CCACHE))
unit_pch   = same=1; for h in $(unit_dir)/*.h; do \
               cmp -s $$h $(UNIT_PCH_FROM)/$${h\#\#*/} || same=; done; \
             if [ -n "$$same" ]; then for g in $(UNIT_PCH_FROM)/*.gch; do \
               [ ! -e "$$g" ] || cp "$$g" $(unit_dir)/; done; fi

# Verilator writes the C++ and make builds it, so that the precompiled
# headers can be taken in between. --binary is --cc --exe --main --build.
$(addprefix unit-build-,$(UNITS)): unit-build-%:
	mkdir -p $(unit_dir)
	( $(VERILATOR) $(filter-out --binary,$(SIM_FLAGS)) --cc --exe --main \
	    $(if $(UNIT_COV),--coverage-line --coverage-user) $(UNIT_VFLAGS) \
	    -f dv/unit/$*/files.f --top-module tb_$* --Mdir $(unit_dir) -o sim \
	  && $(if $(UNIT_PCH_FROM),{ $(unit_pch); } &&) \
	  $(MAKE) -C $(unit_dir) -f Vtb_$*.mk -j 2 $(unit_make) ) > $(unit_dir)/build.log 2>&1 \
	  || (tail -40 $(unit_dir)/build.log; exit 1)

# unit-run-<name> runs an existing build, so a planted fault is built once.
# UNIT_ARGS adds plusargs, such as +test=<case> of the frame-sync testbench.
UNIT_ARGS ?=
UNIT_RUN = cd dv/unit/$* && $(abspath $(BUILD))/unit-$*/sim $(RUN_FLAGS) $(UNIT_ARGS) \
  $(if $(UNIT_COV),+verilator+coverage+file+$(abspath $(BUILD))/unit-$*/coverage.dat)

# UNIT_BUILT runs the unit testbenches as built, for a run that has built
# them beforehand and starts fault copies from them while it tests.
UNIT_BUILT ?=

$(addprefix unit-,$(UNITS)): unit-%: $(if $(UNIT_BUILT),,unit-build-%)
	$(UNIT_RUN)

$(addprefix unit-run-,$(UNITS)): unit-run-%:
	$(UNIT_RUN)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
-include dv/tb/top.mk
-include formal/formal.mk
-include dv/coverage/coverage.mk

test: unit test-model test-top

# ----------------------------------------------------------------------------
# Synthesis of the full design, timed at the slow corner
# ----------------------------------------------------------------------------
# The area script of ABC maps both the synthesis and the layout runs,
# because the flow's speed script takes far longer on the multipliers.
ABC_AREA ?= 1

SIR_UNITS := regfile mixer_bank cic_bank filter_engine timing acq_ctrl equalizer \
             frame_sync header_dec carrier_rec demapper out_buf

# synth synthesizes every unit, also after one has missed, links the block
# and then fails unless every unit and the block met.
synth:
	-$(MAKE) -k $(addprefix synth-unit-,$(SIR_UNITS))
	$(MAKE) synth-link
	status=0; for u in $(SIR_UNITS); do \
	  $(call sta_met,$(BUILD)/synth-$$u/timing.rpt) || { echo "synth: $$u missed"; status=1; }; done; \
	exit $$status

# sta_met fails unless the report holds exactly one result line of
# syn/sta.tcl with no negative slack.
sta_met = awk '/^sta: worst slack / { lines++; ok = ($$0 ~ /^sta: worst slack -?[0-9]+\.[0-9] ps, (met|missed)$$/); slack = $$4 } \
  END { if (lines != 1 || !ok) { print "sta: no result line in $(1)"; exit 1 } if (slack < 0) { print "sta: negative slack"; exit 1 } }' $(1)

# One unit as the top, flattened, with the same config and SDC.
# synth-units then links the unit netlists under the top level's own netlist
# and times the whole block, paths between units included.
.PHONY: synth-units synth-link $(addprefix synth-unit-,$(SIR_UNITS))
UNIT_NETLISTS = $(foreach u,$(SIR_UNITS),$(BUILD)/synth-$(u)/orfs/results/asap7/sir_$(u)/base/1_2_yosys.v)

synth-units: $(addprefix synth-unit-,$(SIR_UNITS))
	$(MAKE) synth-link

synth-link:
	mkdir -p $(BUILD)/synth-top
	SIR_ROOT=$(CURDIR) SIR_UNITS="$(SIR_UNITS)" SIR_RTL_FILES="$(RTL_FILES)" \
	  SIR_CELL_LIBS="$(filter-out %fakeregfile_32x46.lib %fakeregfile_64x64.lib %fakeregfile_128x64.lib,$(STA_LIBS))" \
	  SIR_SEQ_LIB=$(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	  SIR_TOP_NETLIST=$(BUILD)/synth-top/sir_demod.v \
	  $(YOSYS) -q -l $(BUILD)/synth-top/yosys.log -c syn/top.tcl
	set -o pipefail; for u in $(SIR_UNITS); do tail -n 1 $(BUILD)/synth-$$u/area.rpt | sed "s/^total */$$u /"; done \
	  | tee $(BUILD)/synth-top/area.rpt
	SIR_ROOT=$(CURDIR) SIR_NETLIST="$(UNIT_NETLISTS) $(BUILD)/synth-top/sir_demod.v" SIR_TOP=$(TOP) \
	  SIR_UNITS="$(SIR_UNITS)" SIR_STA_LIBS="$(STA_LIBS)" \
	  sta -exit syn/sta.tcl > $(BUILD)/synth-top/timing.rpt 2>&1 || (tail -20 $(BUILD)/synth-top/timing.rpt; exit 1)
	grep -E "^(sta:|wns|tns)" $(BUILD)/synth-top/timing.rpt
	$(call sta_met,$(BUILD)/synth-top/timing.rpt)

$(addprefix synth-unit-,$(SIR_UNITS)): synth-unit-%:
	mkdir -p $(BUILD)/synth-$*
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/synth-$*/orfs SIR_ROOT=$(CURDIR) SIR_RTL_FILES="$(RTL_FILES)" \
	  SIR_UNITS= DESIGN_NAME=sir_$* DESIGN_NICKNAME=sir_$* ABC_AREA=$(ABC_AREA) synth \
	  > $(BUILD)/synth-$*/flow.log 2>&1 || (tail -20 $(BUILD)/synth-$*/flow.log; exit 1)
	set -o pipefail; python3 tools/synth_area.py \
	  $(BUILD)/synth-$*/orfs/reports/asap7/sir_$*/base/synth_stat.txt | tee $(BUILD)/synth-$*/area.rpt
	SIR_ROOT=$(CURDIR) SIR_NETLIST=$(BUILD)/synth-$*/orfs/results/asap7/sir_$*/base/1_2_yosys.v \
	  SIR_TOP=sir_$* SIR_UNITS= SIR_STA_LIBS="$(STA_LIBS)" \
	  sta -exit syn/sta.tcl > $(BUILD)/synth-$*/timing.rpt 2>&1 || (tail -20 $(BUILD)/synth-$*/timing.rpt; exit 1)
	grep -E "^(sta:|wns|tns)" $(BUILD)/synth-$*/timing.rpt
	$(call sta_met,$(BUILD)/synth-$*/timing.rpt)

# ----------------------------------------------------------------------------
# Layout, one run per unit or submodule
# ----------------------------------------------------------------------------
# The runs and their order are listed in syn/pnr/runs.mk, each with its own
# config in syn/pnr. A run takes hours and many GB, so the runs are outside
# CI and PNR_HOME can point outside the build folder.
include syn/pnr/runs.mk

PNR_HOME  ?= $(BUILD)/pnr
NUM_CORES ?= $(shell nproc)

PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/$*.mk \
  WORK_HOME=$(abspath $(PNR_HOME))/$* SIR_ROOT=$(CURDIR) SIR_RTL_FILES="$(RTL_FILES)" \
  DESIGN_NICKNAME=$* NUM_CORES=$(NUM_CORES) ABC_AREA=$(ABC_AREA)

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_RUNS)) $(addprefix pnr-synth-,$(PNR_RUNS))

# pnr lays out every run, also after one has failed, and then fails unless
# every run has a report and met.
pnr:
	-$(MAKE) -k $(addprefix pnr-,$(PNR_RUNS))
	python3 tools/pnr_report.py $(PNR_HOME) $(PNR_RUNS)

pnr-report:
	python3 tools/pnr_report.py $(PNR_HOME) $(PNR_RUNS)

# pnr-synth-<run> stops after the flow's synthesis, to size a run
$(addprefix pnr-synth-,$(PNR_RUNS)): pnr-synth-%:
	mkdir -p $(PNR_HOME)/$*
	$(PNR_FLOW) synth > $(PNR_HOME)/$*/synth.log 2>&1 || (tail -20 $(PNR_HOME)/$*/synth.log; exit 1)
	python3 tools/synth_area.py $(PNR_HOME)/$*/reports/asap7/$*/base/synth_stat.txt

PNR_BASE = $(PNR_HOME)/$*/$(1)/asap7/$*/base

# pnr-screen-<run> times the run's synthesized netlist with the run's SDC and
# ideal clocks, before any layout, by path group (syn/pnr/screen.tcl)
.PHONY: $(addprefix pnr-screen-,$(PNR_RUNS))
$(addprefix pnr-screen-,$(PNR_RUNS)): pnr-screen-%: pnr-synth-%
	python3 tools/pnr_screen.py $(call PNR_BASE,results)/1_2_yosys.v $* $(PNR_HOME)/$*/screen.rpt

$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	mkdir -p $(PNR_HOME)/$*
	$(PNR_FLOW) synth > $(PNR_HOME)/$*/flow.log 2>&1 || (tail -30 $(PNR_HOME)/$*/flow.log; exit 1)
	python3 syn/pnr/die_area.py $(call PNR_BASE,results)/1_2_yosys.v $(call PNR_BASE,reports)/synth_stat.txt \
	  $$(awk '/^export DESIGN_NAME/ {print $$4}' syn/pnr/$*.mk) $(PNR_HOME)/$*/die.mk
	$(PNR_FLOW) SIR_DIE_MK=$(abspath $(PNR_HOME))/$*/die.mk finish >> $(PNR_HOME)/$*/flow.log 2>&1 \
	  || (tail -30 $(PNR_HOME)/$*/flow.log; exit 1)
	python3 tools/pnr_report.py $(PNR_HOME) $*

# ----------------------------------------------------------------------------
# Timing of the block assembled from the layout runs
# ----------------------------------------------------------------------------
# sta-block links the routed netlist and extraction of every run under the
# top level's own netlist, wrappers for the runs that cut instances out
# included (syn/block.py), and times the whole block at WC and BC for setup,
# hold, recovery and removal. It fails while any run has no routed result.
# BLOCK_TOP=<module> times one unit or run assembled from its runs.
BLOCK_TOP ?= sir_demod
BLOCK_DIR  = $(BUILD)/sta-block/$(BLOCK_TOP)
MACRO_LIBS := $(foreach m,32x46 64x64 128x64,$(ASAP7_LIB)/fakeregfile_$(m).lib)
asap7_libs  = $(foreach l,AO_RVT_$(1)_nldm_211120.lib.gz INVBUF_RVT_$(1)_nldm_220122.lib.gz \
                OA_RVT_$(1)_nldm_211120.lib.gz SIMPLE_RVT_$(1)_nldm_211120.lib.gz \
                SEQ_RVT_$(1)_nldm_220123.lib,$(ASAP7_LIB)/asap7sc7p5t_$(l)) $(MACRO_LIBS)

.PHONY: sta-block

sta-block:
	mkdir -p $(BLOCK_DIR)
	ulimit -s $$(ulimit -H -s) && SIR_ROOT=$(CURDIR) SIR_PNR_HOME=$(abspath $(PNR_HOME)) \
	  SIR_PNR_RUNS="$(PNR_RUNS)" SIR_BLOCK_TOP=$(BLOCK_TOP) SIR_BLOCK_DIR=$(abspath $(BLOCK_DIR)) \
	  SIR_MACRO_LIBS="$(MACRO_LIBS)" SIR_RTL_FILES="$(RTL_FILES)" \
	  $(YOSYS) -q -y syn/block.py > $(BLOCK_DIR)/block.out 2>&1 \
	  || (grep "^block:" $(BLOCK_DIR)/block.out || tail -20 $(BLOCK_DIR)/block.out; exit 1)
	grep "^block:" $(BLOCK_DIR)/block.out
	SIR_ROOT=$(CURDIR) SIR_BLOCK_DIR=$(abspath $(BLOCK_DIR)) \
	  SIR_WC_LIBS="$(call asap7_libs,SS)" SIR_BC_LIBS="$(call asap7_libs,FF)" \
	  sta -exit syn/sta_block.tcl > $(BLOCK_DIR)/timing.rpt 2>&1 || (tail -20 $(BLOCK_DIR)/timing.rpt; exit 1)
	grep -E "^(sta-block:|sta:)" $(BLOCK_DIR)/timing.rpt
	$(call sta_met,$(BLOCK_DIR)/timing.rpt)

# ----------------------------------------------------------------------------
# Gate-level simulation of the synthesized netlists
# ----------------------------------------------------------------------------
# GATE_SYNTH is the build folder of a finished make synth. gate-x starts the
# whole block from unknown state in Icarus and checks that the control
# outputs are known through reset. The whole block is too large for Verilator
# here, so gate-sim runs the unit netlists of GATE_UNITS under their own unit
# testbenches, whose checks use ports only.
GATE_SYNTH ?= $(BUILD)
comma      := ,
GATE_UNITS ?= header:header_dec carrier:carrier_rec
ASAP7_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
ASAP7_VLT   := $(filter-out %_SEQ_RVT_TT_220101.v,$(ASAP7_CELLS)) syn/models/sir_asap7_seq.v
UNIT_NETLIST = $(GATE_SYNTH)/synth-$(1)/orfs/results/asap7/sir_$(1)/base/1_2_yosys.v
GATE_NETLISTS = $(foreach u,$(SIR_UNITS),$(call UNIT_NETLIST,$(u))) $(GATE_SYNTH)/synth-top/sir_demod.v

.PHONY: gate-x gate-sim $(addprefix gate-sim-,$(foreach g,$(GATE_UNITS),$(firstword $(subst :, ,$(g)))))

gate-x:
	mkdir -p $(BUILD)/gate-x
	iverilog -g2012 -o $(BUILD)/gate-x/sim -s gate_x_tb syn/pnr/gate_x_tb.v syn/models/sir_asap7_macros.v \
	  $(ASAP7_CELLS) $(GATE_NETLISTS) > $(BUILD)/gate-x/build.log 2>&1 || (tail -20 $(BUILD)/gate-x/build.log; exit 1)
	vvp -n $(BUILD)/gate-x/sim > $(BUILD)/gate-x/sim.log 2>&1; tail -5 $(BUILD)/gate-x/sim.log
	grep -q "^gate-x: PASS" $(BUILD)/gate-x/sim.log

# The whole block needs more than 15 GB in Icarus, so gate-x-units starts the
# units that drive the control outputs alone, with their inputs idle.
GATE_X_UNITS ?= out_buf:m_axis_tvalid,m_axis_tlast regfile:pready,pslverr,irq
GATE_X_NAMES := $(foreach g,$(GATE_X_UNITS),$(firstword $(subst :, ,$(g))))

.PHONY: gate-x-units $(addprefix gate-x-,$(GATE_X_NAMES))

gate-x-units: $(addprefix gate-x-,$(GATE_X_NAMES))

$(addprefix gate-x-,$(GATE_X_NAMES)): gate-x-%:
	mkdir -p $(BUILD)/gate-x-$*
	python3 syn/pnr/gate_x_unit.py $(call UNIT_NETLIST,$*) sir_$* \
	  $(subst $(comma), ,$(lastword $(subst :, ,$(filter $*:%,$(GATE_X_UNITS))))) > $(BUILD)/gate-x-$*/tb.v
	iverilog -g2012 -o $(BUILD)/gate-x-$*/sim -s gate_x_tb $(BUILD)/gate-x-$*/tb.v syn/models/sir_asap7_macros.v \
	  $(ASAP7_CELLS) $(call UNIT_NETLIST,$*) > $(BUILD)/gate-x-$*/build.log 2>&1 \
	  || (tail -20 $(BUILD)/gate-x-$*/build.log; exit 1)
	vvp -n $(BUILD)/gate-x-$*/sim > $(BUILD)/gate-x-$*/sim.log 2>&1; tail -5 $(BUILD)/gate-x-$*/sim.log
	grep -q "^gate-x: PASS" $(BUILD)/gate-x-$*/sim.log

gate-sim: $(addprefix gate-sim-,$(foreach g,$(GATE_UNITS),$(firstword $(subst :, ,$(g)))))

# gate-sim-<testbench>: the testbench's own files around the unit netlist
GATE_UNIT = $(lastword $(subst :, ,$(filter $*:%,$(GATE_UNITS))))
$(addprefix gate-sim-,$(foreach g,$(GATE_UNITS),$(firstword $(subst :, ,$(g))))): gate-sim-%:
	mkdir -p $(BUILD)/gate-$*
	$(VERILATOR) $(filter-out --coverage%,$(SIM_FLAGS)) \
	  $(filter +incdir% dv/unit/%,$(shell cat dv/unit/$*/files.f)) \
	  syn/models/sir_asap7_macros.v $(ASAP7_VLT) $(call UNIT_NETLIST,$(GATE_UNIT)) --top-module tb_$* \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
	  --Mdir $(BUILD)/gate-$* -o sim > $(BUILD)/gate-$*/build.log 2>&1 || (tail -40 $(BUILD)/gate-$*/build.log; exit 1)
	cd dv/unit/$* && $(abspath $(BUILD))/gate-$*/sim $(RUN_FLAGS)

# ----------------------------------------------------------------------------
# Planted faults
# ----------------------------------------------------------------------------
MUTANT_JOBS    ?= 4

# MUTANT_TIMEOUT is a wall-clock limit on one run of a unit test, which the
# cycle watchdogs should always beat. A run past it fails the target. In
# CI the faults run at the lowest priority and wait while the tests take
# every core, so the limit is the length of the whole CI run. Its default
# (1800 s) is set in dv/mutants/mutants.py, which serves runs without make too.
mutants:
	python3 dv/mutants/mutants.py run --jobs $(MUTANT_JOBS) $(if $(MUTANT_TIMEOUT),--timeout $(MUTANT_TIMEOUT))

clean:
	rm -rf $(BUILD)
