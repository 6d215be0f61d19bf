export PLATFORM = asap7
export DESIGN_NAME ?= vd_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))vd_top.sdc

# CORNERS
# Setup is closed at the slow corner and hold at the fast one.
export CORNER = WC
export CORNERS = WC BC

# RAM MACROS
RAM_MACROS ?= $(notdir $(basename $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_*.lef)))
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# The register file and SRAM macros have their signal and supply pins on M4 along one
# edge. With a 2 um halo the router could not close the spacing between those pins, the
# macro supply connections and the wires leaving them, so the macros keep 10 um clear.
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.60

# PINS
# Read at the end of the floorplan step, so the pin placer keeps each interface on its edge.
export IO_CONSTRAINTS = $(dir $(DESIGN_CONFIG))vd_top_pins.tcl

# REPAIR
# Hold is repaired with a 30 ps margin so that the fast corner keeps it after routing,
# because the last repair sees global routing parasitics. Those overestimate the long nets
# into RAM macro data pins, which lose 35 to 100 ps of hold to detailed routing, so both
# repairs count 40 ps more of hold uncertainty at the macro clock pins. The written
# constraints and the final timing do not carry it. A 70 ps margin left the worst pin
# worse, so the margin stays at 40 ps. Hold repair inserts no buffer that would break setup.
export HOLD_SLACK_MARGIN = 30
export MACRO_HOLD_MARGIN = 40
export MACRO_HOLD_TCL = $(dir $(DESIGN_CONFIG))macro_hold.tcl
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(MACRO_HOLD_TCL)
export POST_GLOBAL_ROUTE_TCL = $(MACRO_HOLD_TCL)

# REPORTS
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_slack.tcl
