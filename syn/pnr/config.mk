# Layout of one unit at a time. The make include passes the unit's shell as
# DESIGN_NAME, its netlist and its folders.
export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

LAYOUT_DIR := $(dir $(DESIGN_CONFIG))
export SDC_FILE = $(LAYOUT_DIR)tme_layout.sdc

# FLOOR PLAN
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# MACROS
# Arrays over 4,096 bits are register-file macros, which have one Liberty view
# used at both corners and no layout of their own.
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/,\
  fakeregfile_32x46.lef fakeregfile_64x64.lef fakeregfile_128x64.lef)
export ADDITIONAL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/,\
  fakeregfile_32x46.lib fakeregfile_64x64.lib fakeregfile_128x64.lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# HOOKS
export PRE_CTS_TCL = $(LAYOUT_DIR)time_resets.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)unit_summary.tcl
