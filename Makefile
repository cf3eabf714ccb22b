# Kelvin-RTR build, lint and test entry points

SHELL        := /bin/bash
BUILD        ?= build
JOBS         ?= $(shell nproc)
VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys
export TMPDIR := /tmp

RTL_F        := rtl/klv_router.f
TB_F         := dv/tb/tb.f
TOP          := klv_router
TB_TOP       := klv_tb_top
LINT_WAIVERS := rtl/lint_waivers.vlt

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS)
TB_BIN       := $(BUILD)/tb/V$(TB_TOP)
# UNOPTFLAT is off because the hierarchical tile hides its output registers, so the
# row-bus and column-channel feedback between tiles looks combinational to Verilator
TB_FLAGS     := --main --exe --timing --assert --hierarchical --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT --top-module $(TB_TOP) dv/tb/sim.vlt
# The generated makefiles default to -Os, which compiles this code 1.3 to 8 times
# slower than -O1. Construction code runs once, so it is built at -O0.
TB_OPT       := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# The tile library takes nearly all of the simulation time, so clang builds it with a
# profile from a few short training runs. The clocked code is straight-line functions
# of up to 36,000 lines, and the profile most likely lets clang move the branches that
# no cycle takes out of the way. At -O1 it took 53% less CPU than gcc 12 at -O1 on uniform_random
# and hotspot_fair, and -O2 took 11% less again. The top is compiled by gcc as before.
TB_TILE_CXX  ?= clang++-19
TB_PROFDATA  ?= llvm-profdata-19
TB_TILE_PACKAGES := clang-19 llvm-19 libclang-rt-19-dev
TB_TILE_FAST := -O2
TB_PROFILE   := $(abspath $(BUILD))/tb/profile
TB_OBJCACHE  ?= $(if $(shell command -v ccache 2> /dev/null),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# Debian packages that the build and its scripts use, installed by .ci/run
DEBIAN_PACKAGES := make g++ $(TB_TILE_PACKAGES) gawk findutils coreutils ccache perl

.PHONY: all lint lint-full lint-small lint-layout elab elab-full elab-small test tb unit mutants mutants-top \
        regress regress-extra probe age-probe synth pnr gate gate-x gate-rtl formal formal-prove formal-deep formal-sim \
        coverage coverage-tb coverage-small coverage-small-tb tb-small test-small tb-small-narrow \
        test-small-narrow debian-packages clean

all: lint elab test

lint: lint-full lint-small lint-layout

# Verilator flattens all 64 tiles and takes over ten minutes on the full top, so the
# full build is linted by Verilator at tile level and by slang whole; the top's wiring
# gets Verilator -Wall in the reduced build, which has the same generate structure
lint-full:
	$(VERILATOR) --lint-only -Wall --top-module klv_tile $(LINT_WAIVERS) -f $(RTL_F)
	$(SLANG) --top $(TOP) -f $(RTL_F) --quiet

lint-small:
	$(VERILATOR_LINT) +define+KLV_SMALL -f $(RTL_F)
	$(SLANG) --top $(TOP) -D KLV_SMALL -f $(RTL_F) --quiet

# The layout build, with the input buffer in macros as make pnr synthesizes it
LAYOUT_DEFINES := KLV_SMALL KLV_LAYOUT KLV_ASAP7_MACROS
MACRO_MODELS_F := rtl/asap7/klv_asap7_models.f

lint-layout:
	$(VERILATOR_LINT) $(addprefix +define+,$(LAYOUT_DEFINES)) -f $(RTL_F) -f $(MACRO_MODELS_F)
	$(SLANG) --top $(TOP) $(addprefix -D ,$(LAYOUT_DEFINES)) -f $(RTL_F) -f $(MACRO_MODELS_F) --quiet

elab: elab-small elab-full

# Flattening all 64 full-size tiles takes Yosys past 9 GB and many minutes, so the
# full build is elaborated as one tile, which holds every unit at full size; the
# whole router, with the same top-level wiring, is elaborated in the reduced build
elab-full:
	mkdir -p $(BUILD)/elab
	KLV_BUILD=full KLV_TOP=klv_tile $(YOSYS) -q -l $(BUILD)/elab/full.log -c syn/elab.tcl
	scripts/check_elab.sh $(BUILD)/elab/full.log

elab-small:
	mkdir -p $(BUILD)/elab
	KLV_BUILD=small KLV_TOP=klv_router $(YOSYS) -q -l $(BUILD)/elab/small.log -c syn/elab.tcl
	scripts/check_elab.sh $(BUILD)/elab/small.log

tb: $(TB_BIN)

TB_SOURCES   := $(shell cat $(RTL_F) $(TB_F) 2>/dev/null | grep -v '^[-+#]') $(wildcard dv/tests/*.svh)

# Verilation runs first and alone: the generated hierarchical makefile names the
# tile's outputs in one plain rule, so a parallel make would verilate the tile twice
# into the same folder at once. scripts/verilate_tb.sh verilates the tile without the
# testbench packages and has its wrapper evaluate it on clock and reset events only.
# Verilator's own dependency lists are removed after it: with a BUILD given as an
# absolute path, the generated makefiles would look for the sources they name in their
# own folder once the first compile has left its dependency files. The binary takes the
# time the sources were read, so that a source edited during the build makes it out of
# date. Arguments: folder, extra Verilator flags.
define tb_verilate
	mkdir -p $(1)
	touch $(1)/sources_read
	VERILATOR=$(VERILATOR) scripts/verilate_tb.sh $(1) $(TB_TOP) $(TB_FLAGS) $(2) -f $(RTL_F) -f $(TB_F) \
	  > $(1)/build.log 2>&1 || { tail -50 $(1)/build.log; exit 1; }
	rm -f $(1)/*__ver.d $(1)/Vklv_tile/*__ver.d
endef

# The generated top makefile. Arguments: folder, extra make arguments.
define tb_make_top
	$(MAKE) -C $(1) -f V$(TB_TOP).mk -j $(JOBS) $(TB_OPT) OBJCACHE=$(TB_OBJCACHE) $(2) \
	  >> $(1)/build.log 2>&1 || { tail -50 $(1)/build.log; exit 1; }
endef

# The tile library of the full testbench. Argument: the profile flag.
define tb_make_tile
	$(MAKE) -C $(BUILD)/tb/Vklv_tile -f Vklv_tile.mk -j $(JOBS) $(TB_OPT) CXX=$(TB_TILE_CXX) \
	  OPT_FAST="$(TB_TILE_FAST) $(1)" OBJCACHE=$(TB_OBJCACHE) libklv_tile.a \
	  >> $(BUILD)/tb/build.log 2>&1 || { tail -50 $(BUILD)/tb/build.log; exit 1; }
endef

# The tile library is built with instrumentation first, and the top links against it
# with the profile runtime. After the training runs the library is compiled again with
# their profile, and the top, whose objects are up to date, is linked once more.
$(TB_BIN): $(TB_SOURCES) scripts/train_tile.sh scripts/run_tests.sh
	@for tool in $(TB_TILE_CXX) $(TB_PROFDATA); do \
	  command -v $$tool > /dev/null || { echo "make tb: $$tool is missing (Debian packages $(TB_TILE_PACKAGES))"; exit 1; }; \
	done
	$(call tb_verilate,$(BUILD)/tb)
	+$(call tb_make_tile,-fprofile-generate)
	+$(call tb_make_top,$(BUILD)/tb,LINK=$(TB_TILE_CXX) USER_LDFLAGS=-fprofile-generate)
	LLVM_PROFDATA=$(TB_PROFDATA) scripts/train_tile.sh $(BUILD)/tb/V$(TB_TOP) $(TB_PROFILE) $(JOBS) \
	  >> $(BUILD)/tb/build.log 2>&1 || { tail -50 $(BUILD)/tb/build.log; exit 1; }
	rm -f $(BUILD)/tb/Vklv_tile/*.o $(BUILD)/tb/Vklv_tile/*.gch $(BUILD)/tb/Vklv_tile/libklv_tile.a
	+$(call tb_make_tile,-fprofile-use=$(TB_PROFILE)/tile.profdata)
	+$(call tb_make_top,$(BUILD)/tb)
	touch -r $(BUILD)/tb/sources_read $@

# Reduced-build testbench (2 x 2 tiles) and its regression list, for quick turns on a fix.
# A test that fails only here is listed in known_failures_small.list beside the full-size list.
TB_SMALL_BIN := $(BUILD)/tb_small/V$(TB_TOP)

tb-small: $(TB_SMALL_BIN)

$(TB_SMALL_BIN): $(TB_SOURCES)
	$(call tb_verilate,$(BUILD)/tb_small,+define+KLV_SMALL)
	+$(call tb_make_top,$(BUILD)/tb_small)
	touch -r $(BUILD)/tb_small/sources_read $@

test-small: tb-small
	rm -rf $(BUILD)/tests_small
	mkdir -p $(BUILD)/tests_small
	cat dv/tests/cases/known_failures.list dv/tests/cases/known_failures_small.list > $(BUILD)/tests_small/known.list
	scripts/run_tests.sh $(TB_SMALL_BIN) dv/tests/cases/regression_small.list $(BUILD)/tests_small/known.list \
	  $(BUILD)/tests_small $(JOBS)

# The reduced build again with narrow stamps, which wrap within a test, and its own list
TB_NARROW_BIN := $(BUILD)/tb_small_narrow/V$(TB_TOP)

tb-small-narrow: $(TB_NARROW_BIN)

$(TB_NARROW_BIN): $(TB_SOURCES)
	$(call tb_verilate,$(BUILD)/tb_small_narrow,+define+KLV_SMALL +define+KLV_NARROW_STAMP)
	+$(call tb_make_top,$(BUILD)/tb_small_narrow)
	touch -r $(BUILD)/tb_small_narrow/sources_read $@

test-small-narrow: tb-small-narrow
	rm -rf $(BUILD)/tests_small_narrow
	mkdir -p $(BUILD)/tests_small_narrow
	cat dv/tests/cases/known_failures.list dv/tests/cases/known_failures_small.list > $(BUILD)/tests_small_narrow/known.list
	scripts/run_tests.sh $(TB_NARROW_BIN) dv/tests/cases/regression_small_narrow.list \
	  $(BUILD)/tests_small_narrow/known.list $(BUILD)/tests_small_narrow $(JOBS)

# Unit testbenches, then their mutant rows; results go beside the regression's for one tally
unit:
	rm -rf $(BUILD)/tests
	scripts/run_unit.sh $(BUILD)/tests $(JOBS)

mutants: unit
	JOBS=$(JOBS) MUTANT_WORK=$(BUILD)/mutants MUTANT_CLEAN=$(BUILD)/tests \
	  scripts/run_mutants.sh unit $(BUILD)/tests

regress:
	scripts/run_tests.sh $(TB_BIN) dv/tests/cases/regression.list dv/tests/cases/known_failures.list $(BUILD)/tests $(JOBS)

# Extra seeds and adaptive-on copies of tests that measure no adaptive target; outside CI
regress-extra: tb
	rm -rf $(BUILD)/tests_extra
	scripts/run_tests.sh $(TB_BIN) dv/tests/cases/regression_extra.list dv/tests/cases/known_failures.list \
	  $(BUILD)/tests_extra $(JOBS)

test: tb mutants
	$(MAKE) regress

# Mutant rows caught by top-level tests, one full testbench build each (in CI beside the
# regression), and synthesis with timing (outside CI)
mutants-top:
	JOBS=$(JOBS) MUTANT_WORK=$(BUILD)/mutants_top scripts/run_mutants.sh top $(BUILD)/mutants_top/results

synth:
	scripts/synth.sh $(BUILD)/synth

# Layout of the layout build's input port, the unit with the input buffer macros,
# from a clean flow folder each time (outside CI). The flow's make gets none of this
# make's flags.
PNR_WORK     := $(BUILD)/pnr
PNR_CONFIG   := $(abspath syn/pnr/config.mk)
PNR_DESIGN   := klv_input_port

# Trial settings for the flow, given on the command line and never kept in
# config.mk, for example PNR_FLOW_ARGS="ASAP7_USE_VT='RVT LVT'"
PNR_FLOW_ARGS ?=

pnr:
	@[[ -n "$(FLOW_HOME)" && -f "$(FLOW_HOME)/Makefile" ]] || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	rm -rf $(PNR_WORK)/logs $(PNR_WORK)/objects $(PNR_WORK)/reports $(PNR_WORK)/results
	mkdir -p $(PNR_WORK)
	env -u MAKEFLAGS -u MAKELEVEL $(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(PNR_DESIGN) NUM_CORES=$(JOBS) $(PNR_FLOW_ARGS) \
	  > $(PNR_WORK)/flow.log 2>&1 || { tail -40 $(PNR_WORK)/flow.log; exit 1; }
	scripts/pnr_report.py $(PNR_WORK) $(PNR_DESIGN)

# Gate level: the whole reduced router synthesized by the flow as in make pnr, in
# Icarus with the platform's cell models and our macro models, once through reset
# from X with idle links and once with packets on every route. GATE_NETLIST can
# name another netlist of the layout build. gate-rtl runs the testbench on the RTL.
GATE_WORK    := $(BUILD)/gate
GATE_SYNTH   := $(GATE_WORK)/flow/results/asap7/klv_router/base/1_2_yosys.v
GATE_NETLIST ?= $(GATE_SYNTH)
GATE_CELLS   := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TB      := dv/gate/klv_gate_tb.sv
GATE_VVP     := $(GATE_WORK)/klv_gate_tb.vvp

$(GATE_SYNTH): $(shell cat $(RTL_F) rtl/klv_prims.f 2>/dev/null | grep -v '^[-+#]') $(PNR_CONFIG) syn/pnr/klv_layout.sdc
	@[[ -n "$(FLOW_HOME)" && -f "$(FLOW_HOME)/Makefile" ]] || { echo "gate: FLOW_HOME is not set" >&2; exit 1; }
	rm -rf $(GATE_WORK)/flow
	mkdir -p $(GATE_WORK)/flow
	env -u MAKEFLAGS -u MAKELEVEL $(MAKE) -C $(GATE_WORK)/flow -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=klv_router NUM_CORES=$(JOBS) synth \
	  > $(GATE_WORK)/synth.log 2>&1 || { tail -40 $(GATE_WORK)/synth.log; exit 1; }

$(GATE_VVP): $(GATE_NETLIST) $(GATE_TB)
	mkdir -p $(GATE_WORK)
	iverilog -g2012 -o $@ -s klv_gate_tb $(GATE_CELLS) -f $(MACRO_MODELS_F) \
	  $(GATE_NETLIST) $(GATE_TB) > $(GATE_WORK)/build.log 2>&1 || { tail -30 $(GATE_WORK)/build.log; exit 1; }

gate: $(GATE_VVP)
	vvp -n $(GATE_VVP) > $(GATE_WORK)/routes.log 2>&1; tail -3 $(GATE_WORK)/routes.log
	grep -q '^gate_routes: PASS' $(GATE_WORK)/routes.log

gate-x: $(GATE_VVP)
	vvp -n $(GATE_VVP) +x_only > $(GATE_WORK)/reset_x.log 2>&1; tail -3 $(GATE_WORK)/reset_x.log
	grep -q '^gate_reset_x: PASS' $(GATE_WORK)/reset_x.log

gate-rtl:
	mkdir -p $(BUILD)/gate_rtl
	$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
	  +define+KLV_SMALL +define+KLV_LAYOUT --top-module klv_gate_tb -Mdir $(BUILD)/gate_rtl -j $(JOBS) \
	  -f $(RTL_F) $(GATE_TB) > $(BUILD)/gate_rtl/build.log 2>&1 || { tail -30 $(BUILD)/gate_rtl/build.log; exit 1; }
	$(BUILD)/gate_rtl/Vklv_gate_tb +verilator+rand+reset+2 > $(BUILD)/gate_rtl/routes.log 2>&1; \
	  tail -3 $(BUILD)/gate_rtl/routes.log
	grep -q '^gate_routes: PASS' $(BUILD)/gate_rtl/routes.log

# Proofs run three at a time, so the slowest sets the wall time. The same
# properties, as concurrent assertions, get a random run in Verilator. Every proof
# task and the random run leave a result line in $(BUILD)/formal/results for the
# tally, and make -k formal runs the proofs even when the random run fails.
formal: formal-sim formal-prove

formal-prove:
	scripts/run_formal.sh $(BUILD)/formal 3 $(BUILD)/formal/results

# Unbounded proofs and deeper bounds that cost more than CI gives one task, two
# at a time with an hour each. Outside CI, see the README for their last results
formal-deep:
	FORMAL_SET=formal/deep FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-3600} \
	  scripts/run_formal.sh $(BUILD)/formal-deep 2 $(BUILD)/formal-deep/results

formal-sim:
	mkdir -p $(BUILD)/formal/sim $(BUILD)/formal/results
	echo "formal_sim random FAIL 0 s" > $(BUILD)/formal/results/formal_sim__random.result
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
	  --x-initial unique --top-module klv_formal_sim -Mdir $(BUILD)/formal/sim \
	  -f formal/klv_formal_sim.f > $(BUILD)/formal/sim/build.log 2>&1 || \
	  { tail -30 $(BUILD)/formal/sim/build.log; cp $(BUILD)/formal/sim/build.log \
	    $(BUILD)/formal/results/formal_sim__random.log; exit 1; }
	$(BUILD)/formal/sim/Vklv_formal_sim +verilator+rand+reset+2 > $(BUILD)/formal/sim/run.log 2>&1; \
	  status=$$?; cat $(BUILD)/formal/sim/run.log; cp $(BUILD)/formal/sim/run.log \
	  $(BUILD)/formal/results/formal_sim__random.log; \
	  [[ $$status -eq 0 ]] && grep -q PASS $(BUILD)/formal/sim/run.log
	echo "formal_sim random PASS 0 s" > $(BUILD)/formal/results/formal_sim__random.result

# Coverage: the 64-port testbench built once more with line, branch and cover-property
# points in a folder of its own, then the regression list run on it and merged. Outside
# CI, see doc/verification.rst for its cost
COV_BUILD    := $(BUILD)/coverage
COV_BIN      := $(COV_BUILD)/tb/V$(TB_TOP)
COV_FLAGS    := --coverage-line --coverage-user +define+KLV_COVERAGE dv/coverage/coverage.vlt
COV_SOURCES  := $(TB_SOURCES) dv/coverage/coverage.vlt scripts/share_tile_coverage.sh

# The tile library's final call deletes its model, but main() writes the coverage data
# after the final blocks and reads every tile's counters then. The coverage build drops
# the delete, so the tiles live to the end of the process. Arguments: folder, extra flags.
define coverage_build
	$(call tb_verilate,$(1)/tb,$(COV_FLAGS) $(2))
	[[ $$(grep -c '^ *delete handlep__V;$$' $(1)/tb/Vklv_tile/klv_tile.cpp) -eq 1 ]] || \
	  { echo "coverage: the tile library's final call has changed form" >&2; exit 1; }
	sed -i '/^ *delete handlep__V;$$/d' $(1)/tb/Vklv_tile/klv_tile.cpp
	scripts/share_tile_coverage.sh $(1)/tb/Vklv_tile
	$(call tb_make_top,$(1)/tb)
endef

coverage-tb: $(COV_BIN)

$(COV_BIN): $(COV_SOURCES)
	$(call coverage_build,$(COV_BUILD))

coverage: coverage-tb
	scripts/run_coverage.sh $(COV_BIN) $(COV_BUILD) $(JOBS)

# Reduced-build coverage (2 x 2 tiles) on the reduced list. Its figures are not the
# coverage of the design, but its runs show what the counters cost in memory and time.
COV_SMALL_BUILD := $(BUILD)/coverage_small
COV_SMALL_BIN   := $(COV_SMALL_BUILD)/tb/V$(TB_TOP)

coverage-small-tb: $(COV_SMALL_BIN)

$(COV_SMALL_BIN): $(COV_SOURCES)
	$(call coverage_build,$(COV_SMALL_BUILD),+define+KLV_SMALL)

coverage-small: coverage-small-tb
	KLV_COV_LIST=dv/tests/cases/regression_small.list \
	  scripts/run_coverage.sh $(COV_SMALL_BIN) $(COV_SMALL_BUILD) $(JOBS)

# Lost cycles per arbitration point and cause in the uniform random test
probe: tb
	scripts/run_probe.sh $(TB_BIN) $(BUILD)/probe

# Where the longest head waits of the 33-flit minimum-threshold age test are spent
AGE_TRACE    ?= 2100

age-probe: tb
	scripts/run_age_probe.sh $(TB_BIN) $(BUILD)/age_probe $(AGE_TRACE)

debian-packages:
	@echo $(DEBIAN_PACKAGES)

clean:
	rm -rf $(BUILD)
