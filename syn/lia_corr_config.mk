export DESIGN_NAME = lia_corr
export PLATFORM = asap7

export SDC_FILE = $(dir $(DESIGN_CONFIG))lia_corr.sdc

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# floorplan
# The anode and cathode settings are kept. With no RAM macro in the block they
# leave the router room for the wide segment and LCT buses.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# hold margin against the change from estimated to routed wires
export HOLD_SLACK_MARGIN = 10
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))post_cts.tcl

# per-corner timing report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl
