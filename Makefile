# Beaverton-XBAR build and test

BUILD     ?= build
CONFIG    ?= full
CHECK_F   := rtl/bvx_checkers.f
TOP       := bvx_top
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
export TMPDIR ?= /tmp

UNIT_JOBS ?= 4

# Full-size design or the reduced layout configuration
ifeq ($(CONFIG),full)
RTL_F := rtl/bvx_top.f
else ifeq ($(CONFIG),reduced)
RTL_F := rtl/bvx_top_reduced.f
else
$(error CONFIG must be full or reduced, not $(CONFIG))
endif

# Keep Verilator from merging its output into one file per build job, and split its largest
# functions, so that a mutant copy recompiles only the files that its changed line touches
VFLAGS := -Irtl --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
          --x-assign unique --x-initial unique -O2 -j 2 --output-groups 0 --output-split-cfuncs 2000 \
          -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -LDFLAGS "-lz"

# Compile cached unit builds without the precompiled header, because ccache cannot match an
# object built against it from one build to the next
ifeq ($(OBJCACHE),ccache)
VFLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="
endif

UNITS := $(notdir $(wildcard dv/unit/*))

.PHONY: all lint test elab model formal unit top-test top-build perf regress synth pnr mutants coverage clean $(addprefix unit-,$(UNITS))

all: lint test elab

# Lint every shipped build with Verilator and slang
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(CHECK_F) rtl/verilator_waivers.vlt --top-module $(TOP)
	slang -f $(RTL_F) -f $(CHECK_F) --top $(TOP) -Wextra --error-limit=0 -Werror

# Elaborate with Yosys and reject latches, loops and driver faults
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys-$(CONFIG).log -p "read_slang -f $(RTL_F) --top $(TOP); script syn/elab.ys"
	syn/check_elab.sh $(BUILD)/elab/yosys-$(CONFIG).log

# Unit testbenches, several at a time while the top-level testbench builds, then top-level tests
test:
	$(MAKE) --no-print-directory -k -j $$(( $(UNIT_JOBS) + 1 )) top-build unit
	$(MAKE) --no-print-directory top-test

# Start the longest unit builds first
LONG_UNITS := ibm ero ecs vca

unit: $(addprefix unit-,$(filter $(UNITS),$(LONG_UNITS)) $(filter-out $(LONG_UNITS),$(UNITS)))

# Mark a passed unit test for the mutant rows that wait on it
$(addprefix unit-,$(UNITS)): unit-%:
	@echo "== unit $*"
	rm -rf $(BUILD)/unit/$* $(BUILD)/unit-$*.passed
	mkdir -p $(BUILD)/unit
	@date +%s > $(BUILD)/unit-$*.start
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/unit/$* -f rtl/common.f -f dv/unit/$*/files.f \
	  --top-module tb_$* -o tb_$* > $(BUILD)/unit-$*.build.log 2>&1 || (tail -40 $(BUILD)/unit-$*.build.log; exit 1)
	@echo "== unit $* built in $$(( $$(date +%s) - $$(cat $(BUILD)/unit-$*.start) )) s"
	dv/check_result.sh unit-$* $(BUILD)/unit/$*/tb_$* +verilator+rand+reset+2
	@touch $(BUILD)/unit-$*.passed
	@echo "== unit $* done in $$(( $$(date +%s) - $$(cat $(BUILD)/unit-$*.start) )) s"

top-test:
	$(MAKE) -f dv/top.mk BUILD=$(BUILD)

top-build:
	$(MAKE) --no-print-directory -f dv/top.mk BUILD=$(BUILD) top-build

# Throughput tests with seeds 1 to 3, outside CI
perf:
	$(MAKE) --no-print-directory -f dv/top.mk BUILD=$(BUILD) perf

# Random configurations beyond the CI seeds (SEEDS=N), outside CI
regress:
	$(MAKE) --no-print-directory -f dv/top.mk BUILD=$(BUILD) regress

# Synthesis and slow-corner timing of every unit, outside CI
synth:
	SYN_FILES=$(RTL_F) syn/synth.sh $(BUILD)/synth

# Layout of one unit of the reduced configuration with the OpenROAD flow, outside CI
PNR_UNIT ?= hlt

pnr:
	PNR_UNIT=$(PNR_UNIT) syn/pnr.sh $(BUILD)/pnr

# Deliberate RTL faults from the mutant table, each against its own test. The rows share one
# object cache with the unit builds, so that a row recompiles only what its line changes.
MUTANT_JOBS ?=
MUTANT_ARGS ?=
CCACHE_DIR ?= $(abspath $(BUILD))/ccache

mutants:
	OBJCACHE=ccache CCACHE_DIR=$(CCACHE_DIR) CCACHE_BASEDIR=$(CURDIR) CCACHE_NOHASHDIR=true \
	  dv/mutants/run.py --build $(BUILD) $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS)) $(MUTANT_ARGS)

# SymbiYosys proofs at small sizes
FORMAL_JOBS ?= 2

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh $(BUILD)

# Line and functional coverage of the unit tests and a set of top-level tests, outside CI
COVER_JOBS ?= 2

coverage:
	OBJCACHE=ccache CCACHE_DIR=$(abspath $(BUILD))/cover/ccache \
	  $(MAKE) --no-print-directory -f dv/top.mk BUILD=$(BUILD) JOBS=$(COVER_JOBS) coverage

# Protocol models, outside CI
model:
	dv/model/run.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)
