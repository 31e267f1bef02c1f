# Layout of gz_nbbo_top on ASAP7

# Pick the build
BUILD ?= nbbo

export PLATFORM = asap7
export DESIGN_NAME = gz_nbbo_top
export DESIGN_NICKNAME = $(BUILD)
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
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Report the corners and the wiring at the end
export POST_FINAL_REPORT_TCL = $(PNR_SETTINGS_DIR)finish_report.tcl
