# OpenROAD flow configuration shared by every Hakodate-DSM unit.
# DESIGN_NAME and HK_SRC_FILES come from the caller (see syn/run_flow.sh).
export PLATFORM            = asap7
export DESIGN_NICKNAME     = $(DESIGN_NAME)
export VERILOG_FILES       = $(HK_SRC_FILES)
export VERILOG_INCLUDE_DIRS = $(HK_ROOT)/rtl/include
export VERILOG_DEFINES     = -DHK_ASAP7
export SDC_FILE            = $(HK_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
