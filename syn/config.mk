export DESIGN_NAME = lia_alct
export PLATFORM = asap7

export SDC_FILE = $(dir $(DESIGN_CONFIG))lia_alct.sdc

# ring and event RAMs
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
	$(PLATFORM_DIR)/lef/fakeram7_256x34.lef \
	$(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_256x34.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# hold margin against the change from estimated to routed wires
export HOLD_SLACK_MARGIN = 10
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))post_cts.tcl

# per-corner timing report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl
