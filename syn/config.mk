# Desert-BPU layout on ASAP7

export PLATFORM      = asap7
export DESIGN_NAME   = dbp_top
export DESIGN_NICKNAME = dbp

export SDC_FILE      = $(DESIGN_DIR)/dbp.sdc

# Register file macros of the tables, checkpoints and training meta
export MACRO_CELLS     = fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach cell,$(MACRO_CELLS),$(PLATFORM_DIR)/lef/$(cell).lef)
export ADDITIONAL_LIBS = $(foreach cell,$(MACRO_CELLS),$(PLATFORM_DIR)/lib/NLDM/$(cell).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, macros' Liberty last for their nanosecond units
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.60
# Leave room beside the macros for their pins, which all lie on one edge
# in M4, about three tracks apart
export MACRO_PLACE_HALO = 10 4

# Write the sign-off figures
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/final_report.tcl
