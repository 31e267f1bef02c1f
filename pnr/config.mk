# Layout of one unit on ASAP7

# Pick the unit
# The unit is a module of the synthesized netlist, such as gz_pool or a
# parameter variant of gz_seq_leaf.
PNR_UNIT ?= gz_nbbo_top

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export PNR_SETTINGS_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(abspath $(PNR_SETTINGS_DIR)../syn/constraints.sdc)

# Add the register-file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Time the slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the floorplan
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Place the register files in columns with empty channels on their pin side
export MACRO_PLACE_HALO = 6 6
export MACRO_ROWS_HALO_X = 12
export MACRO_PLACEMENT_TCL = $(PNR_SETTINGS_DIR)macro_place.tcl

# Size each unit's core
# Below about 1,500 cells the utilization rule gives a core of some 20 um,
# too short an edge for the 500 to 700 pins of a sequencer leaf or the issue
# stage, so these get a 40 um square. The montage op pipeline has some 5,500
# ports on 2,200 um2 of cells, mostly op registers, and its die is sized for
# the pins at two tracks apart, a 150 um square. The feed arbiter takes
# three stream heads and passes one message on, 6,706 ports on 1,400 um2 of
# cells, and gets a 170 um square for the same reason. The glue of the
# sequencer and of the montage consolidation, under 600 cells with 255 and
# 1,029 ports, gets the small units' square. The glue of the top has 9,904
# ports on 670 um2 of cells, nearly all on 191-bit buses, so its die is
# sized for the pins at two tracks apart, a 260 um square. Its pins of one
# bit index are kept side by side, with the cells that join them, because
# placed for wire length alone they spread across the die and a pool entry
# passed through a chain of 13 repeaters to the landing selects. The units
# with register files need room for the macro columns and their channels
# beside the cells, and the quote table, with 96 register files, the most.
# Their clock pins are reached late in the tree, after the registers whose
# mean arrival the port clock follows, so an input that goes straight to a
# register file missed hold by a few picoseconds after routing. In the op
# pipeline the candidates pass from input to output ports and missed hold by
# 6 ps after routing. Hold is repaired to 20 ps in these units. The port
# clock of the publisher and the quote table moved later between the repair
# after the clock tree and the routed design, so at 20 ps their output ports
# and register-file data pins missed hold by up to 26 ps. Hold is repaired
# to 70 ps in the publisher.
# Hold is repaired to 40 ps in the quote table, whose ports follow one of its
# own register-file clocks. Endpoints that a repair left near the margin lost
# up to 35 ps of hold by the routed design, from wires shorter than estimated
# and a shift of the clock tree. A larger margin pads the row outputs past
# their share of the period, and at 60 ps they missed setup at WC by up to
# 22.5 ps.
# The feed handler's window and frame buffer have the same register-file
# inputs and outputs, and their ports also follow one of their own registers,
# so they are repaired to 40 ps too. At 60 ps the hold buffers on the window's
# late take_entry inputs made it miss setup at WC by 2.2 ps.
# Every other consolidator unit repairs hold to 10 ps, because the routed
# design lost up to 5 ps of the hold slack that a repair with no margin left,
# which took an input of the nbbo consolidation and of the montage compaction
# below zero at BC. The feed handler's other units repair hold with no
# margin.
ifeq ($(filter gz_feed_%,$(DESIGN_NAME)),)
export HOLD_SLACK_MARGIN = 10
endif
SMALL_UNITS = gz_seq_credit gz_seq_leaf% gz_issue gz_sequencer_glue gz_consolidate_montage_glue
PIN_BOUND_UNITS = gz_montage_op_candidates%
MACRO_UNITS = gz_pool
FEED_MACRO_UNITS = gz_feed_window gz_feed_buffer
ifneq ($(filter $(SMALL_UNITS),$(DESIGN_NAME)),)
export DIE_AREA = 0 0 40 40
export CORE_AREA = 2 2 38 38
else ifneq ($(filter $(PIN_BOUND_UNITS),$(DESIGN_NAME)),)
export DIE_AREA = 0 0 150 150
export CORE_AREA = 2 2 148 148
export HOLD_SLACK_MARGIN = 20
else ifeq ($(DESIGN_NAME),gz_nbbo_top_glue)
export DIE_AREA = 0 0 260 260
export CORE_AREA = 2 2 258 258
export PRE_IO_PLACEMENT_TCL = $(PNR_SETTINGS_DIR)pin_groups.tcl
export PNR_PIN_GROUP_WIDTH = 64
else ifeq ($(DESIGN_NAME),gz_feed_arbiter)
export DIE_AREA = 0 0 170 170
export CORE_AREA = 2 2 168 168
else ifneq ($(filter $(MACRO_UNITS),$(DESIGN_NAME)),)
export CORE_UTILIZATION = 30
export HOLD_SLACK_MARGIN = 20
else ifeq ($(DESIGN_NAME),gz_publisher)
export CORE_UTILIZATION = 30
export HOLD_SLACK_MARGIN = 70
else ifeq ($(DESIGN_NAME),gz_quote_table)
export CORE_UTILIZATION = 25
export HOLD_SLACK_MARGIN = 40
else ifneq ($(filter $(FEED_MACRO_UNITS),$(DESIGN_NAME)),)
export CORE_UTILIZATION = 30
export HOLD_SLACK_MARGIN = 40
else
export CORE_UTILIZATION = 45
endif

# Stop the router after 12 iterations
# The units that close do so within seven, and a unit that does not close
# would otherwise hold the run for up to 64. The publisher, with its hold
# buffers, ended the twelfth with one M6 short that had stood since the
# eighth, so it gets 24.
ifeq ($(DESIGN_NAME),gz_publisher)
export DETAILED_ROUTE_END_ITERATION = 24
else
export DETAILED_ROUTE_END_ITERATION = 12
endif

# Repair hold after the clock tree, and report the corners and the wiring at the end
export POST_CTS_TCL = $(PNR_SETTINGS_DIR)hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SETTINGS_DIR)finish_report.tcl
