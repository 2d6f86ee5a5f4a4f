# OpenROAD flow configuration of one unit of the reduced configuration

export PLATFORM          = asap7
export DESIGN_NAME       = bvx_$(PNR_UNIT)
export DESIGN_NICKNAME   = bvx_$(PNR_UNIT)
export VERILOG_FILES     = $(PNR_NETLIST)
export SDC_FILE          = $(PNR_SYN)/constraints.sdc

# Read the unit with slang and map it without the generic ABC pass
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Share the build machine
export NUM_CORES        ?= 2

# Time setup at the slow corner and hold at the fast corner
export CORNER            = WC
export CORNERS           = WC BC

# Add the RAM macros that the wrappers of syn/rtl instantiate
PNR_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
             fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
             fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS   = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS   = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY   = fake.*
export MACRO_PLACE_HALO  = 2 2

# Floorplan. Every unit takes the whole configuration as a port of about 1,500 bits, so pins
# are placed one track apart, and the small units need a low utilization for the pin count.
# Spread the pins of the pause unit, which has about four pins for every cell
ifeq ($(PNR_UNIT),mc_pause)
export CORE_UTILIZATION  ?= 5
endif
export CORE_UTILIZATION  ?= 30
export PLACE_DENSITY     ?= 0.60
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# Report the clock arrival at the flops after the clock tree, and the worst slack of each
# check at each corner at the end
export POST_CTS_TCL          = $(PNR_SYN)/pnr_clock.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SYN)/pnr_corners.tcl
