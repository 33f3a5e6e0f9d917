export DESIGN_NAME ?= bk_cache_reduced
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = asap7

export SDC_FILE = $(dir $(DESIGN_CONFIG))layout.sdc

# slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros of the RAM wrappers
LAYOUT_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_32x46 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The port unit has more pins than every second track of its die edge holds, so its pins take every track.
ifeq ($(DESIGN_NAME),bk_port)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The port clock takes each corner's tree arrival once the tree is built, and the timing is repaired after
# that (layout_cts.tcl). The flow's own repair after the tree is skipped, because it would pad hold on every
# input against a port clock that is still ideal.
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))layout_cts.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# per-corner figures for the layout report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))layout_corners.tcl

# The reset synchronizer is a few cells, far below the smallest core that the power grid fits, so it gets a
# fixed die.
ifeq ($(DESIGN_NAME),bk_rst_sync)
  export DIE_AREA = 0 0 20 20
  export CORE_AREA = 2 2 18 18
else
  export CORE_UTILIZATION ?= 50
endif
