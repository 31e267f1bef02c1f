# Simulator command lines for the top-level and unit testbenches

POPPY ?= poppy
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage

SIM_FILES ?= dv/tb/tb.f
SIM_TOP ?= tb_top
DUT_MODULE ?= gz_nbbo_top
SIM_OUT ?= build/tb
BUILD ?= nbbo
SEED ?= 1
TEST_NAME ?= unnamed
TEST_DIR ?= $(SIM_OUT)/run/$(TEST_NAME)
PLUSARGS ?=

# Verilator model of one build or unit testbench
VL_NAME ?= $(BUILD)
VL_DIR ?= $(SIM_OUT)/$(VL_NAME)
VL_JOBS ?= 4
VL_OPT ?= -O1
VL_COVERAGE ?= 0
VERILATOR_EXTRA ?=
COVERAGE_FILES ?=
COVERAGE_MERGED ?= $(SIM_OUT)/merged.dat

NUM_SYMBOLS ?=

sim_defines = $(if $(filter montage,$(BUILD)),+define+BUILD_MONTAGE) \
  $(if $(NUM_SYMBOLS),+define+GZ_NUM_SYMBOLS=$(NUM_SYMBOLS))
sim_plusargs = +BUILD=$(BUILD) +TEST=$(TEST_NAME) +SEED=$(SEED) +OBSERVED=$(TEST_DIR)/observed.txt $(PLUSARGS)

# The generated C++ is split into small files and compiled at -O1, which
# takes the top-level build from about 7 minutes to about 1 on a loaded host.
# Unit testbenches are compiled at -O0, because their unrolled test tasks
# make C++ functions of several megabytes.
verilator_flags = --cc --exe --main --timing --assert --timescale 1ns/1ps \
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  --output-split 4000 --output-split-cfuncs 500 -j $(VL_JOBS) \
  $(if $(filter 1,$(VL_COVERAGE)),--coverage-line --coverage-user)
verilator_binary = $(VL_DIR)/V$(SIM_TOP)
verilator_coverage_args = $(if $(filter 1,$(VL_COVERAGE)),+verilator+coverage+file+$(TEST_DIR)/coverage.dat)

.PHONY: sim-build sim-run verilator-build verilator-run verilator-coverage-merge

# Check that the testbench and design compile; each run compiles again
sim-build:
	$(POPPY) sim --lint-only -f $(SIM_FILES) --top $(SIM_TOP) --timescale 1ns/1ps $(sim_defines)

# Run one test with the design started from random two-state values
sim-run:
	@mkdir -p $(TEST_DIR)
	$(POPPY) sim -f $(SIM_FILES) --top $(SIM_TOP) --timescale 1ns/1ps --seed $(SEED) \
	  --two-state=random:$(SEED) --two-state-module $(DUT_MODULE) $(sim_defines) $(sim_plusargs)

# Compile one model; every run of its tests reuses it. A failed or cut-off
# compile leaves a precompiled header that the next one trips over, so the
# folder is removed on failure.
verilator-build:
	@mkdir -p $(VL_DIR)
	$(VERILATOR) $(verilator_flags) --top-module $(SIM_TOP) $(sim_defines) $(VERILATOR_EXTRA) \
	  -f $(SIM_FILES) -Mdir $(VL_DIR) -o V$(SIM_TOP) || { rm -rf $(VL_DIR); exit 1; }
	$(MAKE) -C $(VL_DIR) -f V$(SIM_TOP).mk -j $(VL_JOBS) OPT_FAST=$(VL_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(VL_OPT) \
	  || { rm -rf $(VL_DIR); exit 1; }

# Run one test with every register and memory started from random values.
# A failed assertion would stop the run at once and lose its coverage, so the
# run goes on and the runner counts the error lines, as with the other simulator.
verilator-run:
	@mkdir -p $(TEST_DIR)
	$(verilator_binary) +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+error+limit+100000 \
	  $(verilator_coverage_args) $(sim_plusargs)

# Merge the coverage of every run
verilator-coverage-merge:
	$(VERILATOR_COVERAGE) --write $(COVERAGE_MERGED) $(COVERAGE_FILES)
