# Basinet-LMON unit layout

# Design
# DESIGN_NAME and SYNTH_NETLIST_FILES are given on the command line, one unit per call.
export PLATFORM = asap7
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))blm_unit.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM macros
# Every macro shape of the design is listed, so one config serves each unit whatever it holds.
# The fakeram Liberty files have one corner, which both corners read.
export ADDITIONAL_LEFS = \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x34.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x28.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x34.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x28.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Timing repair
# Repair hold to 20 ps, because detailed routing takes several picoseconds from paths that the
# global route leaves at zero slack at the fast corner
export HOLD_SLACK_MARGIN = 20

# Hooks
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))reset_timing.tcl
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff_report.tcl
