# Layout of both builds at reduced size, and the gate-level checks

LAYPNR ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck
POPPY ?= poppy
PNR_SYMBOLS ?= 256
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_CORES ?= 3
PNR_CONFIG ?= pnr/config.mk
PNR_SDC ?= syn/constraints.sdc
PNR_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

pnr_source_dir = $(PNR_DIR)/$(1)/source
pnr_synth_dir = $(PNR_DIR)/$(1)/synth
pnr_flow_dir = $(PNR_DIR)/$(1)/flow
pnr_equiv_dir = $(PNR_DIR)/$(1)/equiv
pnr_results_dir = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base

.PHONY: pnr $(addprefix pnr-,$(BUILDS)) $(addprefix pnr-synth-,$(BUILDS)) $(addprefix pnr-layout-,$(BUILDS))

# Lay out the builds one after the other, read the reports and prove the netlists
# Each step runs even if an earlier one failed, so that one run gives every figure.
pnr:
	@status=0; \
	for build in $(BUILDS); do $(MAKE) --no-print-directory pnr-$$build || status=1; done; \
	python3 pnr/check.py $(PNR_DIR) $(BUILDS) || status=1; \
	for build in $(BUILDS); do $(MAKE) --no-print-directory pnr-equiv-$$build || status=1; done; \
	exit $$status

# Synthesize and lay out one build
$(addprefix pnr-,$(BUILDS)): pnr-%:
	@$(MAKE) --no-print-directory pnr-synth-$*
	@$(MAKE) --no-print-directory pnr-layout-$*

# Synthesize one build at the layout size
# The RTL is copied first, and the reference and the stages for the
# equivalence check are written from that copy, so that the proof compares the
# routed netlist with the text it was built from even while rtl/ changes.
$(addprefix pnr-synth-,$(BUILDS)): pnr-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(call pnr_source_dir,$*) $(call pnr_synth_dir,$*) $(call pnr_equiv_dir,$*)
	@mkdir -p $(call pnr_source_dir,$*) $(call pnr_synth_dir,$*) $(call pnr_equiv_dir,$*)/in
	@cp -r rtl $(call pnr_source_dir,$*)/
	@echo "pnr: writing the reference of $*"
	@cd $(call pnr_source_dir,$*) && $(GATESYN) ref --top $(TOP) -f $(RTL_LIST) \
	  -G BUILD=$(call build_param,$*) -G NUM_SYMBOLS=$(PNR_SYMBOLS) $(addprefix --lib ,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)) \
	  --findings $(abspath $(call pnr_equiv_dir,$*))/in/findings.txt -o $(abspath $(call pnr_equiv_dir,$*))/in/ref.v \
	  > $(abspath $(call pnr_equiv_dir,$*))/ref.log 2>&1 \
	  || { tail -20 $(call pnr_equiv_dir,$*)/ref.log; echo "pnr: reference of $* failed"; exit 1; }
	@echo "pnr: synthesizing $* at $(PNR_SYMBOLS) symbols"
	@start=$$(date +%s); \
	cd $(call pnr_source_dir,$*) && $(GATESYN) --top $(TOP) -f $(RTL_LIST) \
	  -G BUILD=$(call build_param,$*) -G NUM_SYMBOLS=$(PNR_SYMBOLS) $(addprefix --lib ,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)) \
	  --sdc $(abspath $(PNR_SDC)) $(foreach pattern,$(PNR_DONT_USE),--dont-use '$(pattern)') --same-polarity \
	  --mem-max-bits $(SYNTH_FLOP_MEMORY_BITS) --threads $(PNR_CORES) \
	  --stages $(abspath $(call pnr_equiv_dir,$*))/in/stages --stat $(abspath $(call pnr_synth_dir,$*))/cells.rpt \
	  -o $(abspath $(call pnr_synth_dir,$*))/netlist.v > $(abspath $(call pnr_synth_dir,$*))/synth.log 2>&1 \
	  || { tail -20 $(abspath $(call pnr_synth_dir,$*))/synth.log; echo "pnr: synthesis of $* failed"; exit 1; }; \
	echo "pnr: synthesis of $* done in $$(( $$(date +%s) - start )) s"; \
	grep "FLOW-040" $(abspath $(call pnr_synth_dir,$*))/synth.log

# Run the flow from the synthesized netlist to the final reports
# The floorplan hook gives the virtual port clock of the constraints the
# clock's arrival at the registers, and the router keeps it so at every later
# step. Setting PNR_ALIGN_VIRTUAL_CLOCKS=1 in the environment was not enough.
$(addprefix pnr-layout-,$(BUILDS)): pnr-layout-%:
	@test -x "$(LAYPNR)" || { echo "pnr: the router is not installed"; exit 1; }
	@rm -rf $(call pnr_flow_dir,$*)
	@mkdir -p $(call pnr_flow_dir,$*)
	@echo "pnr: laying out $*, log in $(call pnr_flow_dir,$*)/flow.log"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) BUILD=$* POST_FLOORPLAN_TCL=$(abspath tools/pnr_ports.tcl) \
	  WORK_HOME=$(abspath $(call pnr_flow_dir,$*)) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  SYNTH_NETLIST_FILES=$(abspath $(call pnr_synth_dir,$*))/netlist.v finish \
	  > $(call pnr_flow_dir,$*)/flow.log 2>&1; \
	status=$$?; \
	echo "wall $$(( $$(date +%s) - start )) s" > $(call pnr_flow_dir,$*)/wall.txt; \
	if [ $$status -ne 0 ]; then \
	  tail -20 $(call pnr_flow_dir,$*)/flow.log; echo "pnr: layout of $* failed with status $$status"; exit 1; \
	fi; \
	echo "pnr: layout of $* done in $$(( $$(date +%s) - start )) s"

# Equivalence of each routed netlist with its RTL
# The checker refuses inputs in its working folder, so they sit in in/ below it.
# Where the reference holds x (an unreachable case arm, a read past the end),
# the job lets the netlist take any value there, as gatesyn ref advises.
EQUIV_BUDGET ?= 3600
equiv_comma := ,
equiv_libs = $(subst ' ','$(equiv_comma) ',$(foreach lib,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)'))

.PHONY: pnr-equiv $(addprefix pnr-equiv-,$(BUILDS))

pnr-equiv: $(addprefix pnr-equiv-,$(BUILDS))

$(addprefix pnr-equiv-,$(BUILDS)): pnr-equiv-%:
	@test -f $(call pnr_results_dir,$*)/6_final.v || { echo "pnr-equiv: no routed netlist of $*, run make pnr"; exit 1; }
	@test -d $(call pnr_equiv_dir,$*)/in/stages || { echo "pnr-equiv: no synthesis stages of $*, run make pnr"; exit 1; }
	@test -f $(call pnr_equiv_dir,$*)/in/ref.v || { echo "pnr-equiv: no reference of $*, run make pnr"; exit 1; }
	@rm -f $(call pnr_equiv_dir,$*)/in/routed.v $(call pnr_equiv_dir,$*)/result.txt
	@cp $(call pnr_results_dir,$*)/6_final.v $(call pnr_equiv_dir,$*)/in/routed.v
	@golden_x=free; \
	if grep -qE "^(x|z|undriven|full_case|parallel_case) " $(call pnr_equiv_dir,$*)/in/findings.txt; then \
	  golden_x=dont_care; echo "pnr-equiv: the reference of $* holds x, which may take any value"; \
	fi; \
	sed -e "s|@TOP@|$(TOP)|" -e "s|@LIBS@|$(equiv_libs)|" -e "s|@GOLDEN_X@|$$golden_x|" \
	  -e "s|@THREADS@|$(PNR_CORES)|" -e "s|@BUDGET@|$(EQUIV_BUDGET)|" tools/equiv_job.yaml \
	  > $(call pnr_equiv_dir,$*)/job.yaml
	@echo "pnr-equiv: proving the routed netlist of $* against its RTL, log in $(call pnr_equiv_dir,$*)/eqcheck.log"
	@start=$$(date +%s); \
	cd $(call pnr_equiv_dir,$*) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	status=$$?; \
	echo "exit $$status wall $$(( $$(date +%s) - start )) s" > result.txt; \
	tail -5 eqcheck.log; \
	if [ $$status -ne 0 ]; then echo "pnr-equiv: $* not proved equivalent (exit $$status)"; exit 1; fi; \
	echo "pnr-equiv: $* equivalent in $$(( $$(date +%s) - start )) s"

# Gate-level simulation of the synthesized netlists
# The cell models start every flop at X and the run is four-state, so a
# register that the reset misses shows at the outputs.
GL_TEST ?= single_update
GL_THREADS ?= 2
GL_WATCHDOG ?= 20000
GL_CELL_MODELS ?= $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
gl_dir = $(PNR_DIR)/$(1)/gl
gl_netlist = $(call pnr_synth_dir,$(1))/netlist.v
gl_defines = +define+GZ_NETLIST +define+GZ_NUM_SYMBOLS=$(PNR_SYMBOLS) $(if $(filter montage,$(1)),+define+BUILD_MONTAGE)
gl_sources = $(GL_CELL_MODELS) $(wildcard $(call pnr_source_dir,$(1))/rtl/macros/*.sv) $(call gl_netlist,$(1))

.PHONY: gl-test gl-reset $(addprefix gl-test-,$(BUILDS)) $(addprefix gl-reset-,$(BUILDS))

gl-test: $(addprefix gl-test-,$(BUILDS))

gl-reset: $(addprefix gl-reset-,$(BUILDS))

# Run one top-level case on a netlist
$(addprefix gl-test-,$(BUILDS)): gl-test-%:
	@test -f $(call gl_netlist,$*) -a -d $(call pnr_source_dir,$*)/rtl/macros \
	  || { echo "gl-test: no netlist of $*, run make pnr-synth-$*"; exit 1; }
	@rm -rf $(call gl_dir,$*)/$(GL_TEST)
	@mkdir -p $(call gl_dir,$*)/$(GL_TEST)
	@echo "gl-test: $(GL_TEST) on the $* netlist, log in $(call gl_dir,$*)/$(GL_TEST)/sim.log"
	@python3 dv/model/gen.py --case $(GL_TEST) --build $* --seed 1 --symbols $(PNR_SYMBOLS) \
	  --out $(call gl_dir,$*)/$(GL_TEST) > $(call gl_dir,$*)/$(GL_TEST)/gen.log 2>&1 \
	  || { cat $(call gl_dir,$*)/$(GL_TEST)/gen.log; echo "gl-test: case generation failed"; exit 1; }
	@start=$$(date +%s); \
	$(POPPY) sim -f dv/gl/tb_gl.f $(call gl_sources,$*) --top tb_top --timescale 1ns/1ps -nospecify --seed 1 --threads $(GL_THREADS) \
	  $(call gl_defines,$*) +BUILD=$* +TEST=$(GL_TEST) +WATCHDOG_CYCLES=$(GL_WATCHDOG) +STIM=$(call gl_dir,$*)/$(GL_TEST)/stim.txt \
	  +EXPECT=$(call gl_dir,$*)/$(GL_TEST)/expect.txt +OBSERVED=$(call gl_dir,$*)/$(GL_TEST)/observed.txt \
	  > $(call gl_dir,$*)/$(GL_TEST)/sim.log 2>&1; \
	status=$$?; \
	echo "gl-test: simulation of $* ended with status $$status in $$(( $$(date +%s) - start )) s"; \
	grep -q "^PASS $(GL_TEST)$$" $(call gl_dir,$*)/$(GL_TEST)/sim.log && [ $$status -eq 0 ] \
	  || { grep -E "^(ERROR|FAIL)" $(call gl_dir,$*)/$(GL_TEST)/sim.log | head -10; echo "gl-test: $(GL_TEST) failed on the $* netlist"; exit 1; }
	@if grep -q "^MODE rules" $(call gl_dir,$*)/$(GL_TEST)/expect.txt; then \
	  python3 dv/model/check.py $(call gl_dir,$*)/$(GL_TEST) || { echo "gl-test: rules check failed"; exit 1; }; \
	fi
	@echo "gl-test: $(GL_TEST) passed on the $* netlist"

# Start a netlist from X and check its control outputs after reset
$(addprefix gl-reset-,$(BUILDS)): gl-reset-%:
	@test -f $(call gl_netlist,$*) -a -d $(call pnr_source_dir,$*)/rtl/macros \
	  || { echo "gl-reset: no netlist of $*, run make pnr-synth-$*"; exit 1; }
	@mkdir -p $(call gl_dir,$*)
	@echo "gl-reset: the $* netlist from X, log in $(call gl_dir,$*)/reset.log"
	@start=$$(date +%s); \
	$(POPPY) sim dv/gl/tb_gl_reset.sv $(call gl_sources,$*) --top tb_gl_reset --timescale 1ns/1ps -nospecify --threads $(GL_THREADS) \
	  $(call gl_defines,$*) > $(call gl_dir,$*)/reset.log 2>&1; \
	status=$$?; \
	grep "^gl-reset:" $(call gl_dir,$*)/reset.log; \
	echo "gl-reset: simulation of $* ended with status $$status in $$(( $$(date +%s) - start )) s"; \
	grep -q "^PASS gl_reset$$" $(call gl_dir,$*)/reset.log && [ $$status -eq 0 ] \
	  || { grep -E "ERROR|Error|FAIL" $(call gl_dir,$*)/reset.log | head -10; echo "gl-reset: $* failed"; exit 1; }
