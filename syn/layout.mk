# layout of one synthesized netlist on ASAP7 under the stock flow; the make call names the top, the
# netlist, the folders and the repository root

export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_TOP)
export DESIGN_NICKNAME     = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_ROOT)/syn/alk_unit.sdc

# macros that the RAM wrapper maps to
PNR_MACROS := fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 \
              fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram7_128x64 \
              fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners; the macros have one library, which serves both
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION  ?= 35
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 10 4

# hold is repaired with a margin for the extraction after routing, once more after the tree
export HOLD_SLACK_MARGIN  = 20
export SETUP_SLACK_MARGIN = 0
export POST_CTS_TCL       = $(PNR_ROOT)/syn/layout_hold.tcl

# macro pins are left on M4
export PRE_GLOBAL_ROUTE_TCL = $(PNR_ROOT)/syn/layout_pin_edges.tcl

# the report of every layout
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/layout_signoff.tcl
