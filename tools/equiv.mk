# Equivalence of each laid-out unit with its RTL

EQCHECK ?= eqcheck
GATESYN ?= gatesyn
EQUIV_NETLIST ?= routed
EQUIV_BUDGET ?= 900
EQUIV_THREADS ?= 2
EQUIV_DIR ?= $(PNR_DIR)

equiv_comma := ,
equiv_lib_list = $(subst ' ','$(equiv_comma) ',$(foreach lib,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)'))

# Names of one proof
pnr-equiv-%: equiv_build = $(firstword $(subst -, ,$*))
pnr-equiv-%: equiv_unit = $(patsubst $(equiv_build)-%,%,$*)
pnr-equiv-%: equiv_kept = $(PNR_UNITS_$(equiv_build)) $(PNR_PARENTS_$(equiv_build))
pnr-equiv-%: equiv_source = $(call pnr_source_dir,$(equiv_build))
pnr-equiv-%: equiv_here = $(EQUIV_DIR)/$(equiv_build)/equiv/$(equiv_unit)
pnr-equiv-%: equiv_parent = $(shell awk '$$1 == "$(equiv_unit)" && $$3 == 0 {print $$2}' \
  $(PNR_DIR)/$(equiv_build)/units.txt 2>/dev/null)
pnr-equiv-%: equiv_top = $(or $(equiv_parent),$(equiv_unit))
pnr-equiv-%: equiv_shell = $(call pnr_unit_dir,$(equiv_build),$(equiv_unit))/parent.v
pnr-equiv-%: equiv_netlist = $(strip \
  $(if $(filter routed,$(EQUIV_NETLIST)),$(call pnr_routed_netlist,$(equiv_build),$(equiv_unit))) \
  $(if $(filter unit,$(EQUIV_NETLIST)),$(call pnr_unit_netlist,$(equiv_build),$(equiv_unit))) \
  $(if $(filter synth,$(EQUIV_NETLIST)),$(call pnr_synth_netlist,$(equiv_build))))

# Prove one unit of one build against its RTL
# A glue unit is proved inside its parent: the parent's netlist holds the
# child units and the glue as instances, and the parent's RTL is the
# reference, with the units as boxes.
pnr-equiv-%:
	@test -n "$(filter $(equiv_build),$(PNR_BUILDS))" -a -n "$(equiv_unit)" -a "$(equiv_unit)" != "$*" \
	  || { echo "pnr-equiv: $* is not BUILD-UNIT with BUILD one of $(PNR_BUILDS)"; exit 1; }
	@rm -rf $(equiv_here)
	@test -n "$(strip $(equiv_kept))" || { echo "pnr-equiv: PNR_UNITS_$(equiv_build) names no units"; exit 1; }
	@test -n "$(equiv_netlist)" || { echo "pnr-equiv: EQUIV_NETLIST must be routed, unit or synth"; exit 1; }
	@test -f $(equiv_netlist) || { echo "pnr-equiv: no $(EQUIV_NETLIST) netlist $(equiv_netlist), run make pnr"; exit 1; }
	@test -z "$(equiv_parent)" -o -f "$(equiv_shell)" || { echo "pnr-equiv: no parent netlist $(equiv_shell), run make pnr"; exit 1; }
	@test -z "$(equiv_parent)" -o "$(EQUIV_NETLIST)" != synth || { echo "pnr-equiv: $(equiv_unit) is glue, which the synthesized netlist does not hold"; exit 1; }
	@test -f $(equiv_source)/$(PNR_LIST_$(equiv_build)) || { echo "pnr-equiv: no RTL copy in $(equiv_source), run make pnr"; exit 1; }
	@mkdir -p $(equiv_here)/in

# Elaborate the RTL copy with the modules that synthesis kept
# Each unit then has the parameters that its parent gives it, and its
# interface ports have the names and members of the netlist. A unit read as
# the top would get the interfaces' default parameters instead, which give the
# montage result bus the nbbo width.
	@echo "pnr-equiv: elaborating $(equiv_build) with its units kept"
	@cd $(equiv_source) && $(GATESYN) -e \
	  "$(foreach lib,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS),read_liberty $(lib);)" \
	  "set_keep_hierarchy -ports $(strip $(equiv_kept))" \
	  "read_rtl -top $(PNR_TOP_$(equiv_build)) $(addprefix -parameter ,$(PNR_PARAMS_$(equiv_build))) \
	    $$(sed -e 's|//.*||' -e '/^[[:space:]]*$$/d' $(PNR_LIST_$(equiv_build)) | tr '\n' ' ')" \
	  "write_elaborated_rtl -keep_hier $(abspath $(equiv_here))/elab.v" \
	  > $(abspath $(equiv_here))/elab.log 2>&1 \
	  || { tail -20 $(abspath $(equiv_here))/elab.log; echo "pnr-equiv: elaboration of $(equiv_build) failed"; exit 1; }
	@grep -qE "^module $(equiv_top) ?\(" $(equiv_here)/elab.v \
	  || { echo "pnr-equiv: $(equiv_top) is no kept module of $(equiv_build)"; exit 1; }

# Take the module alone from the whole netlist, or put the glue back into its parent
	@if [ "$(EQUIV_NETLIST)" = synth ]; then \
	  awk '/^module /{split($$2, name, "("); keep = (name[1] == "$(equiv_unit)")} keep; /^endmodule/{keep = 0}' \
	    $(equiv_netlist) > $(equiv_here)/in/netlist.v; \
	elif [ -n "$(equiv_parent)" ]; then \
	  cat $(equiv_shell) $(equiv_netlist) > $(equiv_here)/in/netlist.v; \
	else \
	  cp $(equiv_netlist) $(equiv_here)/in/netlist.v; \
	fi
	@grep -qE "^module $(equiv_top) ?\(" $(equiv_here)/in/netlist.v \
	  || { echo "pnr-equiv: the netlist has no module $(equiv_top)"; exit 1; }

# List the kept modules inside that the netlist leaves out
# Only a parent or the top holds such modules. They become boxes of the
# reference and are compared at their pins, since each has a proof of its own.
	@cd $(equiv_here) && \
	grep -o "^module [A-Za-z0-9_$$]*" elab.v | cut -d' ' -f2 | LC_ALL=C sort -u > elab_modules.txt; \
	grep -o "^module [A-Za-z0-9_$$]*" in/netlist.v | cut -d' ' -f2 | LC_ALL=C sort -u > netlist_modules.txt; \
	grep -oE "^\s+[A-Za-z_][A-Za-z0-9_$$]* " in/netlist.v | tr -d ' ' | LC_ALL=C sort -u \
	  | LC_ALL=C comm -12 - elab_modules.txt | LC_ALL=C comm -23 - netlist_modules.txt > boxes.txt; \
	if [ -s boxes.txt ]; then echo "pnr-equiv: $$(wc -l < boxes.txt) modules inside $(equiv_top) are boxes"; fi

# Write the reference
# Nothing is taken off it. A kept module keeps every port of its text, and
# each unit reads all its macros at its ports, so the netlist lacks no output
# or box of the reference. One that did would fail the proof.
	@echo "pnr-equiv: writing the reference of $(equiv_top)"
	@cd $(equiv_here) && $(GATESYN) ref --top $(equiv_top) $(addprefix --lib ,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)) \
	  $$(sed 's/^/--blackbox /' boxes.txt) --findings findings.txt -o in/ref.v elab.v > ref.log 2>&1 \
	  || { tail -20 ref.log; echo "pnr-equiv: reference of $(equiv_top) failed"; exit 1; }

# Fill in the job
# Where the reference holds x, the netlist may take any value there. The job
# gives no hints, because the stages of synthesis describe the whole top and
# the checker leaves them out of a unit's proof as too large.
	@cd $(equiv_here) && \
	golden_x=free; \
	if grep -qE "^(x|z|undriven|full_case|parallel_case) " findings.txt; then \
	  golden_x=dont_care; echo "pnr-equiv: the reference of $(equiv_top) holds x, which may take any value"; \
	fi; \
	sed -e "s|@TOP@|$(equiv_top)|" -e "s|@LIBS@|$(equiv_lib_list)|" -e "s|@GOLDEN_X@|$$golden_x|" \
	  -e "s|@THREADS@|$(EQUIV_THREADS)|" -e "s|@BUDGET@|$(EQUIV_BUDGET)|" $(abspath tools/equiv_job.yaml) > job.yaml

# Run the checker
	@echo "pnr-equiv: proving the $(EQUIV_NETLIST) netlist of $(equiv_unit) in $(equiv_build), log in $(equiv_here)/eqcheck.log"
	@start=$$(date +%s); \
	cd $(equiv_here) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	status=$$?; \
	echo "$(equiv_build) $(equiv_unit) $(EQUIV_NETLIST) exit $$status wall $$(( $$(date +%s) - start )) s" > result.txt; \
	grep "Verdict" eqcheck.log | tail -1; \
	if [ $$status -ne 0 ]; then echo "pnr-equiv: $(equiv_unit) in $(equiv_build) not proved (exit $$status)"; exit 1; fi; \
	echo "pnr-equiv: $(equiv_unit) in $(equiv_build) equivalent in $$(( $$(date +%s) - start )) s"
