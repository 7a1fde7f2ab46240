# ============================================================================
# config.mk : OpenROAD flow settings of one unit layout
# ============================================================================

export PLATFORM    = asap7
export DESIGN_NAME = $(HV_UNIT)

# ============================================================================
# Sources
# ============================================================================

export VERILOG_FILES        = $(shell cat $(HV_WORK)/sources.txt)
export VERILOG_INCLUDE_DIRS = $(HV_ROOT)/rtl/include
export VERILOG_DEFINES      = -DHV_ASAP7
export VERILOG_TOP_PARAMS   = $(HV_PARAMS)
export SDC_FILE             = $(HV_ROOT)/syn/pnr/constraint.sdc

export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096

# No adder map
export ADDER_MAP_FILE :=

# ============================================================================
# RAM macros
# ============================================================================

HV_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram_256x64

export ADDITIONAL_LEFS  = $(foreach macro,$(HV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(HV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
# Macros keep 5 um from each other and from the core edge, with 2 um of it
# blocked, so the hold buffers of their pins find rows beside them
export MACRO_PLACE_HALO    = 5 5
export MACRO_BLOCKAGE_HALO = 2

# ============================================================================
# Corners
# ============================================================================

# The macro models have one corner only, so both corners read them
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.60

# ============================================================================
# Timing repair
# ============================================================================

export PRE_CTS_TCL          = $(HV_ROOT)/syn/pnr/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HV_ROOT)/syn/pnr/repair.tcl
