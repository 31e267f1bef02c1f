# Layout of every build unit by unit, and the gate-level checks

# Folders that the equivalence targets read (BUILD is nbbo, montage or feed, UNIT a
# module of PNR_UNITS_BUILD)
#   copy of rtl/ that synthesis read   $(call pnr_source_dir,BUILD)/rtl      = $(PNR_DIR)/BUILD/source/rtl
#   netlist with every unit kept       $(call pnr_synth_netlist,BUILD)       = $(PNR_DIR)/BUILD/synth/netlist.v
#   inner stages of that synthesis     $(call pnr_stages_dir,BUILD)          = $(PNR_DIR)/BUILD/synth/stages
#   the unit's modules alone           $(call pnr_unit_netlist,BUILD,UNIT)   = $(PNR_DIR)/BUILD/UNIT/netlist.v
#   routed netlist of the unit         $(call pnr_routed_netlist,BUILD,UNIT) = $(PNR_DIR)/BUILD/UNIT/flow/results/asap7/UNIT/base/6_final.v
# PNR_DIR is build/pnr unless set. make pnr runs pnr-equiv-BUILD-UNIT after
# the layouts, for each unit, where tools/equiv.mk defines that target.


LAYPNR ?= $(shell command -v laypnr)
POPPY ?= poppy
PNR_SYMBOLS ?= 256
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_CORES ?= 6
PNR_UNIT_CORES ?= 2
PNR_SYNTH_THREADS ?= $(PNR_CORES)
PNR_CONFIG ?= pnr/config.mk
PNR_SDC ?= syn/constraints.sdc

# Layout units of each build
# Each unit is a module that synthesis keeps whole, with the ports of its
# text, and holds no other unit. The sequencer is laid out as its two trees,
# its leaves, credit counters and issue stage, and the montage consolidation as
# its op pipeline with candidate forming, sorters, merges and compactions,
# because each whole is far past 40,000 cells. The sequencer and the
# consolidation are kept as modules too (the parents), so that the logic of
# their own that lies in no unit is cut apart from the top's. The own cells of
# the top and of each parent are laid out as one more unit each, its glue
# (MODULE_glue), with a port for every net that joins them to a unit or to a
# port of the module.
PNR_UNITS_COMMON := gz_csr gz_publisher gz_ingress_lane gz_ingress_reserved gz_pool gz_venue_state \
  gz_seq_tree gz_seq_leaf gz_seq_credit gz_issue gz_quote_table
PNR_UNITS_nbbo := $(PNR_UNITS_COMMON) gz_consolidate_nbbo
PNR_UNITS_montage := $(PNR_UNITS_COMMON) gz_montage_op_candidates gz_bitonic_sorter gz_montage_merge \
  gz_montage_compact
PNR_PARENTS_nbbo := gz_sequencer
PNR_PARENTS_montage := gz_sequencer gz_consolidate_montage

# The feed handler is a third build, laid out at its product sizes
# Its units are the receiver, frame buffer and splitter of each input, the
# arbiter, the window with its reorder RAM, recovery with the request
# builder, egress and control. The top's own logic is the only glue.
PNR_UNITS_feed := gz_feed_csr gz_feed_rx gz_feed_buffer gz_feed_split gz_feed_arbiter gz_feed_window \
  gz_feed_recovery gz_feed_egress
PNR_PARENTS_feed :=
PNR_BUILDS ?= $(BUILDS) feed

# Top, file list and parameters of each build
PNR_TOP_nbbo := $(TOP)
PNR_TOP_montage := $(TOP)
PNR_TOP_feed := $(FEED_TOP)
PNR_LIST_nbbo := $(RTL_LIST)
PNR_LIST_montage := $(RTL_LIST)
PNR_LIST_feed := $(FEED_RTL_LIST)
PNR_PARAMS_nbbo = BUILD=$(call build_param,nbbo) NUM_SYMBOLS=$(PNR_SYMBOLS)
PNR_PARAMS_montage = BUILD=$(call build_param,montage) NUM_SYMBOLS=$(PNR_SYMBOLS)
PNR_PARAMS_feed := WINDOW=512 FRAME_WORDS=1024 FRAME_DESCRIPTORS=32

pnr_source_dir = $(PNR_DIR)/$(1)/source
pnr_synth_dir = $(PNR_DIR)/$(1)/synth
pnr_synth_netlist = $(PNR_DIR)/$(1)/synth/netlist.v
pnr_stages_dir = $(PNR_DIR)/$(1)/synth/stages
pnr_unit_dir = $(PNR_DIR)/$(1)/$(2)
pnr_unit_netlist = $(PNR_DIR)/$(1)/$(2)/netlist.v
pnr_layout_build = $(if $(wildcard $(PNR_DIR)/$(1)/$(2)/same_as),$(shell cat $(PNR_DIR)/$(1)/$(2)/same_as),$(1))
pnr_flow_dir = $(PNR_DIR)/$(call pnr_layout_build,$(1),$(2))/$(2)/flow
pnr_routed_netlist = $(call pnr_flow_dir,$(1),$(2))/results/asap7/$(2)/base/6_final.v

pnr_layouts = $(shell cat $(PNR_DIR)/layouts.txt 2>/dev/null)
pnr_synth_threads = $(shell echo $$(( $(PNR_CORES) / $(words $(PNR_BUILDS)) > 0 ? $(PNR_CORES) / $(words $(PNR_BUILDS)) : 1 )))
pnr_jobs = $(shell echo $$(( $(PNR_CORES) / $(PNR_UNIT_CORES) > 0 ? $(PNR_CORES) / $(PNR_UNIT_CORES) : 1 )))

-include tools/equiv.mk

.PHONY: pnr pnr-layouts pnr-equivs $(addprefix pnr-,$(PNR_BUILDS)) $(addprefix pnr-synth-,$(PNR_BUILDS)) \
  $(addprefix pnr-units-,$(PNR_BUILDS))

# Synthesize the builds side by side, lay out their units, read the reports and prove the units
# Each step runs even if an earlier one failed, so that one run gives every figure.
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(words $(PNR_BUILDS)) $(addprefix pnr-synth-,$(PNR_BUILDS)) \
	  PNR_SYNTH_THREADS=$(pnr_synth_threads) || status=1; \
	for build in $(PNR_BUILDS); do $(MAKE) --no-print-directory pnr-units-$$build || status=1; done; \
	python3 pnr/units.py plan $(PNR_DIR) $(PNR_BUILDS) || status=1; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(pnr_jobs) pnr-layouts || status=1; \
	echo "pnr: every layout ended after $$(( $$(date +%s) - start )) s"; \
	python3 pnr/check.py $(PNR_DIR) $(PNR_BUILDS) || status=1; \
	$(MAKE) --no-print-directory pnr-equivs || status=1; \
	exit $$status

# Lay out one build alone
$(addprefix pnr-,$(PNR_BUILDS)): pnr-%:
	@$(MAKE) --no-print-directory pnr PNR_BUILDS=$*

# Synthesize one build at the layout size with every unit kept as a module
# The RTL is copied first and synthesis reads the copy, so that the
# equivalence check compares each routed unit with the text it was built from
# even while rtl/ changes.
$(addprefix pnr-synth-,$(PNR_BUILDS)): pnr-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(call pnr_source_dir,$*) $(call pnr_synth_dir,$*)
	@cp -r rtl $(call pnr_source_dir,$*)/
	@echo "pnr: synthesizing $* with $(PNR_PARAMS_$*), log in $(call pnr_synth_dir,$*)/synth.log"
	@start=$$(date +%s); \
	cd $(call pnr_source_dir,$*) && $(GATESYN) $(abspath tools/synth.tcl) -top $(PNR_TOP_$*) -list $(PNR_LIST_$*) \
	  -sdc $(abspath $(PNR_SDC)) -out $(abspath $(call pnr_synth_dir,$*)) \
	  -libs "$(SYNTH_LIBS)" -macro_libs "$(SYNTH_MACRO_LIBS)" \
	  $(addprefix -param ,$(PNR_PARAMS_$*)) \
	  -memory_limit $(SYNTH_FLOP_MEMORY_BITS) -threads $(PNR_SYNTH_THREADS) \
	  -keep "$(PNR_UNITS_$*) $(PNR_PARENTS_$*)" -same_polarity 1 -stages $(abspath $(call pnr_stages_dir,$*)) \
	  > $(abspath $(call pnr_synth_dir,$*))/synth.log 2>&1 \
	  || { grep -E "ERROR|Error" $(abspath $(call pnr_synth_dir,$*))/synth.log | head -20; echo "pnr: synthesis of $* failed"; exit 1; }; \
	echo "pnr: synthesis of $* done in $$(( $$(date +%s) - start )) s"; \
	grep "FLOW-040" $(abspath $(call pnr_synth_dir,$*))/synth.log
	@if grep -E "SDC-[0-9]+" $(call pnr_synth_dir,$*)/synth.log; then \
	  echo "pnr: synthesis of $* passed over a constraint"; exit 1; \
	fi

# Write each unit's netlist to a folder of its own, and the glue of the top and the parents
# The libraries give the direction of each cell pin of the glue.
$(addprefix pnr-units-,$(PNR_BUILDS)): pnr-units-%:
	@python3 pnr/units.py split $(call pnr_synth_netlist,$*) $(PNR_DIR)/$* --top $(PNR_TOP_$*) \
	  $(addprefix --parent ,$(PNR_PARENTS_$*)) $(addprefix --lib ,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)) $(PNR_UNITS_$*)

# Time the unit ports of the synthesized consolidator builds and share the period at them
# laypnr times each build's netlist with its units kept, after sizing the
# drivers of wide nets, and writes every unit pin's arrival and required time
# and the window of the net at every glue port. pnr/port_budgets.py then
# writes the budgets that the constraints read, no unit side easier than in
# the committed file. Run it after make pnr-synth-nbbo pnr-synth-montage and
# their pnr-units, and commit the new syn/port_budgets.sdc.
PNR_BUDGET_BUILDS ?= $(BUILDS)
PNR_BUDGETS ?= syn/port_budgets.sdc
PNR_PORT_DRIVER ?= BUFx2_ASAP7_75t_R
PNR_PORT_LOAD ?= 0.51
PNR_PORT_UNCERTAINTY ?= 50
PNR_THROUGH_MARGIN ?= 50
ASAP7_LEF_DIR ?= $(FLOW_HOME)/platforms/asap7/lef
PNR_TIMING_LEFS ?= $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef $(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(ASAP7_LEF_DIR)/fakeregfile_128x64.lef $(ASAP7_LEF_DIR)/fakeregfile_64x64.lef

.PHONY: pnr-budgets $(addprefix pnr-port-times-,$(PNR_BUDGET_BUILDS))

pnr-budgets: $(addprefix pnr-port-times-,$(PNR_BUDGET_BUILDS))
	@python3 pnr/port_budgets.py $(PNR_DIR) $(PNR_BUDGET_BUILDS) --uncertainty $(PNR_PORT_UNCERTAINTY) \
	  --through-margin $(PNR_THROUGH_MARGIN) $(if $(wildcard $(PNR_BUDGETS)),--keep $(PNR_BUDGETS)) --out $(PNR_BUDGETS)

$(addprefix pnr-port-times-,$(PNR_BUDGET_BUILDS)): pnr-port-times-%:
	@test -x "$(LAYPNR)" || { echo "pnr-budgets: the router is not installed"; exit 1; }
	@test -f $(call pnr_synth_netlist,$*) -a -f $(PNR_DIR)/$*/units.txt -a -f $(PNR_DIR)/$*/glue_ports.txt \
	  || { echo "pnr-budgets: no netlist, unit list or glue ports of $*, run make pnr-synth-$* pnr-units-$*"; exit 1; }
	@echo "pnr-budgets: timing the unit ports of $*, log in $(PNR_DIR)/$*/port_times.log"
	@start=$$(date +%s); \
	PORT_TIMES_LEFS="$(PNR_TIMING_LEFS)" PORT_TIMES_LIBS="$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)" \
	PORT_TIMES_NETLIST=$(call pnr_synth_netlist,$*) PORT_TIMES_TOP=$(PNR_TOP_$*) PORT_TIMES_SDC=$(PNR_SDC) \
	PORT_TIMES_UNITS=$(PNR_DIR)/$*/units.txt PORT_TIMES_GLUE=$(PNR_DIR)/$*/glue_ports.txt \
	PORT_TIMES_OUT=$(PNR_DIR)/$*/port_times.txt \
	PORT_TIMES_DRIVER=$(PNR_PORT_DRIVER) PORT_TIMES_LOAD=$(PNR_PORT_LOAD) \
	  $(LAYPNR) -exit pnr/port_times.tcl > $(PNR_DIR)/$*/port_times.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/$*/port_times.log; echo "pnr-budgets: timing of $* failed"; exit 1; }; \
	grep -q "^port_times: [0-9]* unit pins, [0-9]* glue port bits and [0-9]* units written" $(PNR_DIR)/$*/port_times.log \
	  || { tail -n 20 $(PNR_DIR)/$*/port_times.log; echo "pnr-budgets: timing of $* wrote no pins"; exit 1; }; \
	echo "pnr-budgets: $* timed in $$(( $$(date +%s) - start )) s"

# Lay out every planned unit, the largest first
pnr-layouts: $(addprefix pnr-layout-,$(pnr_layouts))

# Run the flow from a unit's netlist to the final reports
# The flow's makefile runs one step at a time and stops at the first error,
# because its steps leave files that later rules need but do not name.
# The floorplan hook gives the virtual port clock of the constraints the
# clock's arrival at the registers, and the router keeps it so at every later
# step. Setting PNR_ALIGN_VIRTUAL_CLOCKS=1 in the environment was not enough.
define pnr_layout_rule
pnr-layout-$(1)-%:
	@test -x "$$(LAYPNR)" || { echo "pnr: the router is not installed"; exit 1; }
	@test -f $$(call pnr_unit_netlist,$(1),$$*) || { echo "pnr: no netlist of $(1) $$*, run make pnr"; exit 1; }
	@rm -rf $$(call pnr_unit_dir,$(1),$$*)/flow
	@mkdir -p $$(call pnr_unit_dir,$(1),$$*)/flow
	@echo "pnr: laying out $(1) $$*, log in $$(call pnr_unit_dir,$(1),$$*)/flow/flow.log"
	@start=$$$$(date +%s); \
	$$(MAKE) --no-print-directory -j1 --no-keep-going -f $$(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$$(abspath $$(PNR_CONFIG)) PNR_UNIT=$$* POST_FLOORPLAN_TCL=$$(abspath tools/pnr_ports.tcl) \
	  WORK_HOME=$$(abspath $$(call pnr_unit_dir,$(1),$$*)/flow) OPENROAD_EXE=$$(LAYPNR) NUM_CORES=$$(PNR_UNIT_CORES) \
	  SYNTH_NETLIST_FILES=$$(abspath $$(call pnr_unit_netlist,$(1),$$*)) finish \
	  > $$(call pnr_unit_dir,$(1),$$*)/flow/flow.log 2>&1; \
	status=$$$$?; \
	echo "wall $$$$(( $$$$(date +%s) - start )) s" > $$(call pnr_unit_dir,$(1),$$*)/flow/wall.txt; \
	if [ $$$$status -ne 0 ]; then \
	  tail -n 5 $$(call pnr_unit_dir,$(1),$$*)/flow/flow.log; \
	  echo "pnr: layout of $(1) $$* failed with status $$$$status"; exit 1; \
	fi; \
	echo "pnr: layout of $(1) $$* done in $$$$(( $$$$(date +%s) - start )) s"
endef
$(foreach build,$(PNR_BUILDS),$(eval $(call pnr_layout_rule,$(build))))

# Prove each unit of each build against its RTL, and the logic around them
# The targets come from tools/equiv.mk. A unit laid out once for both builds
# is proved against the RTL of each. A routed glue unit is proved inside its
# parent, and the parents and the top are also proved in the synthesized
# netlist, with the units inside them as boxes. A job without a target
# fails, because its equivalence has not been checked.
pnr_unit_jobs = $(foreach build,$(PNR_BUILDS),$(addprefix $(build)-,$(shell awk '{print $$1}' $(PNR_DIR)/$(build)/units.txt 2>/dev/null)))
pnr_parent_jobs = $(foreach build,$(PNR_BUILDS),$(addprefix $(build)-,$(PNR_PARENTS_$(build)) $(PNR_TOP_$(build))))

pnr-equivs:
	@status=0; \
	for list in "$(pnr_unit_jobs)" "$(pnr_parent_jobs)"; do \
	  test -n "$$list" || { echo "pnr-equiv: no units listed under $(PNR_DIR)"; status=1; }; \
	done; \
	for job in $(pnr_unit_jobs) $(pnr_parent_jobs); do \
	  $(MAKE) --no-print-directory -q pnr-equiv-$$job > /dev/null 2>&1; \
	  if [ $$? -eq 2 ]; then echo "pnr-equiv: no target pnr-equiv-$$job, not proved"; status=1; fi; \
	done; \
	$(MAKE) --no-print-directory -k -j$(pnr_jobs) $(addprefix pnr-equiv-,$(pnr_unit_jobs)) || status=1; \
	$(MAKE) --no-print-directory -k -j$(pnr_jobs) $(addprefix pnr-equiv-,$(pnr_parent_jobs)) EQUIV_NETLIST=synth || status=1; \
	exit $$status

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

.PHONY: gl-test gl-reset $(addprefix gl-test-,$(PNR_BUILDS)) $(addprefix gl-reset-,$(PNR_BUILDS))

gl-test: $(addprefix gl-test-,$(PNR_BUILDS))

gl-reset: $(addprefix gl-reset-,$(PNR_BUILDS))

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

# Run one top-level case on the feed handler's netlist
# The feed testbench instantiates the top without parameters, so it takes the
# netlist as it is. Its bound checkers are left out, as for the consolidator,
# and it reads the register map from the package that synthesis read.
GL_FEED_TEST ?= ab_skew
GL_FEED_WATCHDOG ?= 200000
gl_feed_case = $(call gl_dir,feed)/$(GL_FEED_TEST)

gl-test-feed:
	@test -f $(call gl_netlist,feed) -a -d $(call pnr_source_dir,feed)/rtl/macros \
	  || { echo "gl-test: no netlist of feed, run make pnr-synth-feed"; exit 1; }
	@rm -rf $(gl_feed_case)
	@mkdir -p $(gl_feed_case)
	@echo "gl-test: $(GL_FEED_TEST) on the feed netlist, log in $(gl_feed_case)/sim.log"
	@python3 dv/feed/model/gen.py --case $(GL_FEED_TEST) --build feed --seed 1 --out $(gl_feed_case) \
	  > $(gl_feed_case)/gen.log 2>&1 \
	  || { cat $(gl_feed_case)/gen.log; echo "gl-test: case generation failed"; exit 1; }
	@start=$$(date +%s); \
	$(POPPY) sim $(call pnr_source_dir,feed)/rtl/gz_feed_pkg.sv -f dv/gl/tb_gl_feed.f $(call gl_sources,feed) --top tb_feed --timescale 1ns/1ps -nospecify --seed 1 \
	  --threads $(GL_THREADS) +TEST=$(GL_FEED_TEST) +WATCHDOG_CYCLES=$(GL_FEED_WATCHDOG) \
	  +STIM=$(gl_feed_case)/stim.txt +EXPECT=$(gl_feed_case)/expect.txt +OBSERVED=$(gl_feed_case)/observed.txt \
	  > $(gl_feed_case)/sim.log 2>&1; \
	status=$$?; \
	echo "gl-test: simulation of feed ended with status $$status in $$(( $$(date +%s) - start )) s"; \
	grep -q "^PASS $(GL_FEED_TEST)$$" $(gl_feed_case)/sim.log && [ $$status -eq 0 ] \
	  || { grep -E "^(ERROR|FAIL)" $(gl_feed_case)/sim.log | head -10; echo "gl-test: $(GL_FEED_TEST) failed on the feed netlist"; exit 1; }
	@python3 dv/feed/model/check.py $(gl_feed_case) > $(gl_feed_case)/check.log 2>&1 \
	  || { grep "^FAIL" $(gl_feed_case)/check.log | head -10; echo "gl-test: rules check failed"; exit 1; }
	@echo "gl-test: $(GL_FEED_TEST) passed on the feed netlist"

# Start the feed handler's netlist from X and check its control outputs in and after reset
gl-reset-feed:
	@test -f $(call gl_netlist,feed) -a -d $(call pnr_source_dir,feed)/rtl/macros \
	  || { echo "gl-reset: no netlist of feed, run make pnr-synth-feed"; exit 1; }
	@mkdir -p $(call gl_dir,feed)
	@echo "gl-reset: the feed netlist from X, log in $(call gl_dir,feed)/reset.log"
	@start=$$(date +%s); \
	$(POPPY) sim dv/gl/tb_gl_feed_reset.sv $(call gl_sources,feed) --top tb_gl_feed_reset --timescale 1ns/1ps -nospecify \
	  --threads $(GL_THREADS) > $(call gl_dir,feed)/reset.log 2>&1; \
	status=$$?; \
	grep "^gl-reset:" $(call gl_dir,feed)/reset.log; \
	echo "gl-reset: simulation of feed ended with status $$status in $$(( $$(date +%s) - start )) s"; \
	grep -q "^PASS gl_reset$$" $(call gl_dir,feed)/reset.log && [ $$status -eq 0 ] \
	  || { grep -E "ERROR|Error|FAIL" $(call gl_dir,feed)/reset.log | head -10; echo "gl-reset: feed failed"; exit 1; }
