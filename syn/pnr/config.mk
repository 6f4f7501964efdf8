# Layout of one Kenton-PDCCH unit on ASAP7, 450 MHz
#
# DESIGN_NAME, WORK_HOME and the synthesized netlist come from the command
# line, one unit at a time.

export PLATFORM        = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE        = $(dir $(DESIGN_CONFIG))kpd_pnr.sdc

# corners: slow for setup, both for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# fake RAM macros of the RAM wrapper
export ADDITIONAL_LEFS = $(foreach cell,fakeram7_256x32 fakeram_256x64 fakeram_256x128 fakeram7_2048x39,$(PLATFORM_DIR)/lef/$(cell).lef)
export ADDITIONAL_LIBS = $(foreach cell,fakeram7_256x32 fakeram_256x64 fakeram_256x128 fakeram7_2048x39,$(PLATFORM_DIR)/lib/NLDM/$(cell).lib)
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
# The core is twice as tall as wide, so that the 2048-word snapshot RAM
# (166.6 um tall) fits beside the logic of kpd_sched and kpd_crc.
export CORE_UTILIZATION  = 35
export CORE_ASPECT_RATIO = 2
export MACRO_PLACE_HALO = 2 2

# Hold is repaired on estimated wires, and the extracted ones after routing
# can take a few ps off (kpd_sched missed by 0.6 ps at BC into a RAM address
# from a port). Repairs aim 20 ps past the hold check to cover that.
export HOLD_SLACK_MARGIN = 20

# resets are timed once the clock tree exists
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))post_cts.tcl

# figures per corner for the sign-off report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_report.tcl
