# Elwha-DBA build and test

BUILD_DIR ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
UNITS := $(notdir $(wildcard dv/unit/*))
VERILATOR ?= verilator

# Every simulation counts RTL lines and branches and the testbench's cover points, so
# make coverage reads the runs of make test. rtl/elw_coverage.vlt leaves out the testbench.
# The run-once construction code is compiled at -O0, because at -O1 the C++ compiler spends
# minutes on it in the dual build for no gain in run time.
COVERAGE_FLAGS := --coverage-line --coverage-user rtl/elw_coverage.vlt
VERILATOR_BASE_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 -j $(JOBS) $(VERILATOR_GROUPS) \
	-MAKEFLAGS OPT_FAST=$(CXX_OPT) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=$(CXX_OPT)
VERILATOR_SIM_FLAGS = $(VERILATOR_BASE_FLAGS) $(COVERAGE_FLAGS)
CXX_OPT = -O1

# Compile the top-level simulations for run time, because make test runs each of them about
# forty times. Clang 14 builds them when it is installed, since its code runs faster than
# GCC's. Clang takes the C++20 switch in place of the -fcoroutines that Verilator keeps for
# GCC, and its own form of the precompiled header. Every delay in the testbench is at least
# 1 ps, so the scheduler can skip its check for zero delays.
TOP_CXX ?= $(if $(shell command -v clang++-14 2> /dev/null),clang++-14)
TOP_CLANG_FLAGS = -MAKEFLAGS CXX=$(TOP_CXX) -MAKEFLAGS LINK=$(TOP_CXX) \
	-MAKEFLAGS CFG_CXXFLAGS_COROUTINES=-std=gnu++20 -MAKEFLAGS CFG_CXXFLAGS_PCH_I=-include-pch \
	-MAKEFLAGS CFG_GCH_IF_CLANG=.gch -CFLAGS -Wno-unknown-warning-option
VERILATOR_TOP_FLAGS = $(VERILATOR_SIM_FLAGS) -O3 --no-sched-zero-delay $(if $(TOP_CXX),$(TOP_CLANG_FLAGS))
$(BUILD_DIR)/top_%/sim: CXX_OPT = -O2

# Concatenate the generated C++ of the top-level builds into one file per build job unless told
# otherwise
VERILATOR_GROUPS ?=

# Share compiled objects between builds when ccache is installed
CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_DIR
export OBJCACHE ?= $(if $(shell command -v ccache 2> /dev/null),ccache)

BUILDS := single dual

.PHONY: all lint test elab unit clean

all: lint test elab

# Lint every shipped build with Verilator and slang
lint:
	@for build in $(BUILDS); do \
	  echo "lint $$build: verilator"; \
	  $(VERILATOR) --lint-only -Wall rtl/elw_lint.vlt -f rtl/elw_$$build.f --top-module elw_top || exit 1; \
	  echo "lint $$build: slang"; \
	  slang -q -f rtl/elw_$$build.f --top elw_top || exit 1; \
	done
	@echo "lint: both builds clean"

# Elaborate every build in Yosys and refuse latches, loops, undriven and multiply driven nets
ELAB_SCRIPT = read_slang -f rtl/elw_$$build.f --top elw_top -DSYNTHESIS; \
	hierarchy -check -top elw_top; proc; flatten; opt_clean; \
	select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	check -assert; stat

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for build in $(BUILDS); do \
	  echo "elab $$build: yosys"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD_DIR)/elab/$$build.log -p "$(ELAB_SCRIPT)" > /dev/null 2>&1 \
	    || (grep -iE "error|warning|assert" $(BUILD_DIR)/elab/$$build.log | head -30; exit 1); \
	done
	@echo "elab: both builds clean"

# Compile one unit testbench with the watchdog bound into its top. Each module keeps its own
# C++ file, so that the compiler cache serves a mutant build every file the mutant leaves alone.
unit-build-%:
	@echo "unit $*: building"
	@mkdir -p $(BUILD_DIR)/unit/$*
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --output-groups 0 -Mdir $(BUILD_DIR)/unit/$* \
		-f dv/unit/$*/tb.f dv/common/elw_unit_watchdog.sv +define+ELW_UNIT_TOP=tb_$* --top-module tb_$* \
		-o sim > $(BUILD_DIR)/unit/$*/build.log 2>&1 || (tail -40 $(BUILD_DIR)/unit/$*/build.log; exit 1)

# Run one built unit testbench, with UNIT_PLUSARGS for example +watchdog_ns=1000000
UNIT_PLUSARGS ?=
unit-run-%:
	@echo "unit $*: running"
	@$(BUILD_DIR)/unit/$*/sim +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+quiet \
		+verilator+coverage+file+$(BUILD_DIR)/unit/$*/coverage.dat $(UNIT_PLUSARGS) | tee $(BUILD_DIR)/unit/$*/run.log
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD_DIR)/unit/$*/run.log | tail -1 | grep -Eq ' 0 failed$$'

# Compile and run one unit testbench
unit-%:
	@$(MAKE) --no-print-directory unit-build-$*
	@$(MAKE) --no-print-directory unit-run-$*

unit: $(addprefix unit-,$(UNITS))

clean:
	rm -rf $(BUILD_DIR)

TOP_SOURCES := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/*.vlt dv/tb/* dv/tests/*.svh)

# Compile the top-level testbench with every test for one build, for example top_single
$(BUILD_DIR)/top_%/sim: $(TOP_SOURCES)
	@echo "top $*: building"
	@mkdir -p $(BUILD_DIR)/top_$*
	@$(VERILATOR) $(VERILATOR_TOP_FLAGS) -Mdir $(BUILD_DIR)/top_$* \
		-f rtl/elw_$*.f -f dv/tb/tb.f --top-module tb_top -o sim \
		> $(BUILD_DIR)/top_$*/build.log 2>&1 || (tail -40 $(BUILD_DIR)/top_$*/build.log; exit 1)
	@echo "top $*: built"

# Run one top-level test, for example make top-test TEST=smoke BUILD=single
TEST ?= smoke
BUILD ?= single
TOP_DIR = $(BUILD_DIR)/top_$(BUILD)
top-test: $(TOP_DIR)/sim
	@echo "top $(BUILD) $(TEST): running"
	@mkdir -p $(TOP_DIR)/coverage
	@$(TOP_DIR)/sim +test=$(TEST) +seed=$(SEED) +verilator+quiet $(PLUSARGS) \
		+verilator+coverage+file+$(TOP_DIR)/coverage/$(TEST)-$(SEED).dat | tee $(TOP_DIR)/$(TEST)-$(SEED).log
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TOP_DIR)/$(TEST)-$(SEED).log | tail -1 | grep -Eq ' 0 failed$$'

.PHONY: top-test

# Run every unit and top-level test
test:
	@BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) dv/bin/regress

# Merge the coverage of the last make test and report RTL lines, branches and cover points
coverage:
	@BUILD_DIR=$(BUILD_DIR) dv/bin/coverage

.PHONY: coverage

# Measure the assured-rate target over 64 frames on both builds: mixed queues, all 1,024 queues at
# their least burst size, and discovery windows of every cadence, as period:frames:offset
ASSURED_SEED ?= 11
ASSURED_FRAMES ?= 64
ASSURED_WINDOWS ?= 3:1:10000 5:2:10000 7:6:0 9:6:10000 16:2:0 16:1:0
assured_run = $(MAKE) --no-print-directory top-test TEST=$(1) BUILD=$$build SEED=$(ASSURED_SEED) \
	PLUSARGS="$(2) +verilator+rand+reset+2 +verilator+seed+$(ASSURED_SEED)" > /dev/null || status=1; \
	echo "assured $$build $(1) $(2): $$(grep -h 'measure assured rate' $(BUILD_DIR)/top_$${build}/$(1)-$(ASSURED_SEED).log \
	  | sed 's/^\[[0-9]*\] //'; grep -hE '^[0-9]+ passed' $(BUILD_DIR)/top_$${build}/$(1)-$(ASSURED_SEED).log)"
assured:
	@status=0; \
	for build in $(BUILDS); do \
	  $(call assured_run,assured,); \
	  $(call assured_run,assured_all,+frames=$(ASSURED_FRAMES)); \
	  for window in $(ASSURED_WINDOWS); do \
	    set -- $$(echo $$window | tr ':' ' '); \
	    $(call assured_run,window_assured,+window_period=$$1 +window_frames=$$2 +window_offset=$$3 +window_after=$(ASSURED_FRAMES)); \
	  done; \
	done; \
	exit $$status

.PHONY: assured

# Measure DBA plus placement on every frame of both builds and report the largest figure
CYCLES_SEED ?= 12
cycles:
	@status=0; \
	for build in $(BUILDS); do \
	  $(MAKE) --no-print-directory top-test TEST=cycles BUILD=$$build SEED=$(CYCLES_SEED) \
	    PLUSARGS="+verilator+rand+reset+2 +verilator+seed+$(CYCLES_SEED)" || status=1; \
	done; \
	for build in $(BUILDS); do \
	  line=$$(grep -h 'measure build cycles' $(BUILD_DIR)/top_$${build}/cycles-$(CYCLES_SEED).log) || status=1; \
	  echo "cycles $$build: $${line#*] }"; \
	done; \
	exit $$status

.PHONY: cycles

include dv/mutants/mutants.mk
include syn/syn.mk
include dv/formal/formal.mk

# Long random run for collision-freedom and bit-exact maps on both builds
PROOF_SEEDS ?= 21 22 23 24
proof:
	@for build in $(BUILDS); do $(MAKE) --no-print-directory $(BUILD_DIR)/top_$${build}/sim || exit 1; done
	@for seed in $(PROOF_SEEDS); do \
	  for build in $(BUILDS); do \
	    for test in load drift; do \
	      echo "$$test $$build $$seed"; \
	    done; \
	  done; \
	done | xargs -P $(JOBS) -L 1 sh -c '$(MAKE) --no-print-directory top-test TEST=$$0 BUILD=$$1 SEED=$$2 > $(BUILD_DIR)/proof-$$0-$$1-$$2.log 2>&1 \
	  && echo "proof $$0 $$1 $$2: pass" || echo "proof $$0 $$1 $$2: fail"' | tee $(BUILD_DIR)/proof.txt
	@echo "$$(grep -c ': pass' $(BUILD_DIR)/proof.txt) passed, $$(grep -c ': fail' $(BUILD_DIR)/proof.txt) failed"
	@! grep -q ': fail' $(BUILD_DIR)/proof.txt

.PHONY: proof

# Measure the cooperative targets on both builds: the long full-load run, verdict latency with
# every occurrence but the earliest full, rate exceeded, a time step and a word reset
COOP_SEED ?= 31
COOP_FRAMES ?= 40
COOP_TESTS := coop_load coop_latency coop_rate coop_step coop_reset
coop:
	@for build in $(BUILDS); do $(MAKE) --no-print-directory $(BUILD_DIR)/top_$${build}/sim || exit 1; done
	@for test in $(COOP_TESTS); do for build in $(BUILDS); do echo "$$test $$build"; done; done \
	  | xargs -P $(JOBS) -L 1 sh -c '$(BUILD_DIR)/top_$${1}/sim +test=$$0 +seed=$(COOP_SEED) \
	  +coop_frames=$(COOP_FRAMES) +verilator+quiet +verilator+rand+reset+2 +verilator+seed+$(COOP_SEED) \
	  +verilator+coverage+file+$(BUILD_DIR)/coop-$$0-$$1.dat \
	  > $(BUILD_DIR)/coop-$$0-$$1.log 2>&1; \
	  if grep -Eq "^[0-9]+ passed, 0 failed$$" $(BUILD_DIR)/coop-$$0-$$1.log && \
	    grep -q "measure coop:" $(BUILD_DIR)/coop-$$0-$$1.log; then echo "coop $$0 $$1: pass"; \
	  else echo "coop $$0 $$1: fail"; fi' | tee $(BUILD_DIR)/coop.txt
	@for test in $(COOP_TESTS); do for build in $(BUILDS); do \
	  echo "$$test $$build:"; \
	  grep -E "measure coop|^[0-9]+ passed" $(BUILD_DIR)/coop-$$test-$$build.log | sed 's/^\[[0-9]*\] /  /'; \
	done; done
	@echo "$$(grep -c ': pass' $(BUILD_DIR)/coop.txt) passed, $$(grep -c ': fail' $(BUILD_DIR)/coop.txt) failed"
	@! grep -q ': fail' $(BUILD_DIR)/coop.txt

.PHONY: coop
