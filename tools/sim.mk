# Simulator command lines for the top-level testbench

POPPY ?= poppy
VERILATOR ?= verilator

SIM_FILES ?= dv/tb/tb.f
SIM_TOP ?= tb_top
DUT_MODULE ?= gz_nbbo_top
SIM_OUT ?= build/tb
BUILD ?= nbbo
SEED ?= 1
TEST_NAME ?= unnamed
TEST_DIR ?= $(SIM_OUT)/run/$(TEST_NAME)
PLUSARGS ?=
VERILATOR_EXTRA ?=

sim_defines = $(if $(filter montage,$(BUILD)),+define+BUILD_MONTAGE)
sim_plusargs = +BUILD=$(BUILD) +TEST=$(TEST_NAME) +SEED=$(SEED) +OBSERVED=$(TEST_DIR)/observed.txt $(PLUSARGS)
verilator_binary = $(SIM_OUT)/verilator/$(BUILD)/Vtb_top

.PHONY: sim-build sim-run verilator-build verilator-run

# Check that the testbench and design compile; each run compiles again
sim-build:
	$(POPPY) sim --lint-only -f $(SIM_FILES) --top tb_top --timescale 1ns/1ps $(sim_defines)

# Run one test with the design started from random two-state values
sim-run:
	@mkdir -p $(TEST_DIR)
	$(POPPY) sim -f $(SIM_FILES) --top $(SIM_TOP) --timescale 1ns/1ps --seed $(SEED) \
	  --two-state=random:$(SEED) --two-state-module $(DUT_MODULE) $(sim_defines) $(sim_plusargs)

verilator-build:
	@mkdir -p $(SIM_OUT)/verilator/$(BUILD)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -j 0 --top-module tb_top $(sim_defines) $(VERILATOR_EXTRA) \
	  -f $(SIM_FILES) -Mdir $(SIM_OUT)/verilator/$(BUILD) -o Vtb_top

verilator-run:
	@mkdir -p $(TEST_DIR)
	$(verilator_binary) +verilator+rand+reset+2 +verilator+seed+$(SEED) $(sim_plusargs)
